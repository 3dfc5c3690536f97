#!/usr/bin/env bash
set -u
list=${1:-dv/tests.list}
filter=${2:-}
out=${TEST_OUT:-build/test}
mkdir -p "$out"
export TEST_OUT=$out
summary=$(mktemp "$out/summary.XXXXXX")
jobs=${JOBS:-$(nproc)}

run_one() {
  local name=$1 top=$2 flist=$3 seed=$4 status=$5
  shift 5
  local log=$TEST_OUT/$name.log
  local start=$SECONDS
  # +random_init=N starts the module named by +random_init_module (cfi_top by default) from a random state
  local extra=() init="" module=cfi_top arg
  for arg in "$@"; do
    case $arg in
      +random_init=*) init=${arg#+random_init=} ;;
      +random_init_module=*) module=${arg#+random_init_module=} ;;
    esac
  done
  if [ -n "$init" ]; then
    extra=(--two-state="random:$init" --two-state-module "$module")
  fi
  timeout "${TEST_TIMEOUT:-1200}" poppy sim --timescale 1ns/1ps -f rtl/cfi.f -f dv/macros.f -f "$flist" \
    --top "$top" --seed "$seed" "${extra[@]}" "$@" 2>&1 | head -c 50000000 >"$log"
  # a log that floods past the cap ends the run, which then fails
  local rc=${PIPESTATUS[0]}
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    verdict=PASS
  fi
  if [ "$status" = xfail ]; then
    [ $verdict = PASS ] && verdict=XPASS || verdict=XFAIL
  fi
  printf '%-6s %-40s %4ds rc=%d\n' "$verdict" "$name" $((SECONDS - start)) $rc
}
export -f run_one

# the optional filter is a regular expression matched against the test name
grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v filter="$filter" 'filter == "" || $1 ~ filter' \
  | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$summary"

pass=$(grep -c '^PASS ' "$summary")
fail=$(grep -c '^FAIL ' "$summary")
xfail=$(grep -c '^XFAIL ' "$summary")
xpass=$(grep -c '^XPASS ' "$summary")
total=$((pass + fail + xfail + xpass))
if [ "$total" -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
for f in $(grep -E '^(FAIL|XFAIL) ' "$summary" | awk '{print $2}'); do
  echo "--- $f"
  grep -m 5 -E 'TEST FAILED|Error|error|assert' "$out/$f.log"
done
echo "known failures: $xfail expected, $xpass now passing"
echo "$((pass + xpass)) passed, $fail failed"
[ "$fail" -eq 0 ]
