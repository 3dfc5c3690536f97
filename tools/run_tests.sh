#!/usr/bin/env bash
# words: a test name filter, then one or more LIST:RTL_LIST:RANDOM_INIT_MODULE
set -u
filter=${1:-}
shift || true
[ $# -gt 0 ] || set -- dv/tests.list:rtl/cfi.f:cfi_top
out=${TEST_OUT:-build/test}
mkdir -p "$out"
export TEST_OUT=$out
summary=$(mktemp "$out/summary.XXXXXX")
jobs=${JOBS:-$(nproc)}

run_one() {
  local rtl_list=$1 default_module=$2 name=$3 top=$4 flist=$5 seed=$6 status=$7
  shift 7
  local log=$TEST_OUT/$name.log
  local start=$SECONDS
  # +random_init=N starts the module named by +random_init_module (the block's top by default) from a random state
  local extra=() init="" module=$default_module arg
  for arg in "$@"; do
    case $arg in
      +random_init=*) init=${arg#+random_init=} ;;
      +random_init_module=*) module=${arg#+random_init_module=} ;;
    esac
  done
  if [ -n "$init" ]; then
    extra=(--two-state="random:$init" --two-state-module "$module")
  fi
  timeout "${TEST_TIMEOUT:-1200}" poppy sim --timescale 1ns/1ps -f "$rtl_list" -f dv/macros.f -f "$flist" \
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

# the filter is a regular expression matched against the test name
for spec in "$@"; do
  IFS=: read -r list rtl_list module <<<"$spec"
  [ -f "$list" ] || { echo "FAIL no test list $list"; echo "FAIL $list" >>"$summary"; continue; }
  grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v filter="$filter" 'filter == "" || $1 ~ filter' \
    | sed "s|^|${rtl_list:-rtl/cfi.f} ${module:-cfi_top} |"
done | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee -a "$summary"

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
  [ -f "$out/$f.log" ] && grep -m 5 -E 'TEST FAILED|Error|error|assert' "$out/$f.log"
done
echo "known failures: $xfail expected, $xpass now passing"
echo "$((pass + xpass)) passed, $fail failed"
[ "$fail" -eq 0 ]
