#!/usr/bin/env bash
# words: the block (cfi, ecf or das); builds every testbench of the block's test list in Verilator with line and
# user coverage, runs the list, merges and reports
set -u -o pipefail
block=${1:-cfi}
case $block in
  cfi) list=dv/tests.list rtl_list=rtl/cfi.f skip=dv/coverage/skip.txt exclusions=dv/coverage/exclusions.txt
    out=${COVERAGE_OUT:-build/coverage} ;;
  ecf) list=dv/ecf/tests.list rtl_list=rtl/ecf.f skip=dv/ecf/coverage/skip.txt
    exclusions=dv/ecf/coverage/exclusions.txt out=${COVERAGE_OUT:-build/coverage_ecf} ;;
  das) list=dv/das/tests.list rtl_list=rtl/das.f skip=dv/das/coverage/skip.txt
    exclusions=dv/das/coverage/exclusions.txt out=${COVERAGE_OUT:-build/coverage_das} ;;
  *) echo "coverage: unknown block $block"; exit 1 ;;
esac
# The beamformer's 32 lanes, inlined, took half an hour to compile with the compiler's optimization and take
# about 90 s without it, so its build is left unoptimized and its runs take about five times longer.
build_flags=""
[ "$block" = das ] && build_flags="-CFLAGS -O0"
export build_flags
jobs=${JOBS:-$(nproc)}
export out rtl_list

for tool in verilator verilator_coverage python3; do
  command -v $tool >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done
for file in "$list" "$skip" "$exclusions"; do
  [ -f "$file" ] || { echo "coverage: $file not found"; exit 1; }
done
rm -rf "$out/run" "$out/merged.dat" "$out/report.txt"
mkdir -p "$out/run"
start=$SECONDS

# every pass line of the test list but those skipped, each skip with its reason
awk '$1 ~ /^#/ || NF == 0 {next} NR == FNR && NF < 2 {print "no reason for " $1 > "/dev/stderr"; exit 1}
  NR == FNR {skip[$1] = 1; next} $5 == "pass" && !($1 in skip)' "$skip" "$list" >"$out/selected.txt" || exit 1
[ -s "$out/selected.txt" ] || { echo "coverage: no test selected from $list"; exit 1; }

# one build for each testbench the selected tests use
build_one() {
  local top=${1%%:*} flist=${1#*:}
  if verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/1ps -j "$2" --top-module "$top" -Mdir "$out/$top" -o "V$top" $build_flags \
    -f "$rtl_list" -f dv/macros.f -f "$flist" >"$out/$top.build.log" 2>&1; then
    echo "built $top"
  else
    echo "BUILD FAILED $top, see $out/$top.build.log"
    return 1
  fi
}
export -f build_one
mapfile -t benches < <(awk '{print $2 ":" $3}' "$out/selected.txt" | sort -u)
per_build=$(((jobs + ${#benches[@]} - 1) / ${#benches[@]}))
printf '%s\n' "${benches[@]}" | xargs -P "$jobs" -I{} bash -c "build_one {} $per_build" || exit 1

# runs
run_one() {
  local name=$1 top=$2 seed=$4 status=$5
  shift 5
  local log=$out/run/$name.log begin=$SECONDS
  timeout "${TEST_TIMEOUT:-1200}" "$out/$top/V$top" +verilator+seed+"$seed" "$@" \
    +verilator+coverage+file+"$out/run/$name.dat" >"$log" 2>&1
  local rc=$? verdict=FAIL
  if [ $rc -eq 0 ] && [ -s "$out/run/$name.dat" ] && grep -q '^TEST PASSED' "$log" \
    && ! grep -q '^TEST FAILED' "$log"; then
    verdict=PASS
  fi
  printf '%-6s %-40s %4ds rc=%d\n' "$verdict" "$name" $((SECONDS - begin)) $rc
}
export -f run_one
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/selected.txt" | tee "$out/runs.txt"
selected=$(grep -c . "$out/selected.txt")
passed=$(grep -c '^PASS' "$out/runs.txt")
echo "$passed of $selected runs passed"
[ "$selected" -gt 0 ] && [ "$passed" -eq "$selected" ] || exit 1

# merge and report
verilator_coverage --write "$out/merged.dat" "$out"/run/*.dat || exit 1
python3 dv/coverage/report.py "$out/merged.dat" "$exclusions" | tee "$out/report.txt"
report_rc=${PIPESTATUS[0]}
for section in 'line and branch coverage' 'test plan cover points' 'rtl cover properties' 'result'; do
  grep -q "^== $section" "$out/report.txt" || { echo "coverage: report section '$section' missing"; exit 1; }
done
echo "coverage: $((SECONDS - start)) s"
exit "$report_rc"
