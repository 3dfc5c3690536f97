#!/usr/bin/env bash
# words: top module, file list (cfi_top and rtl/cfi.f by default)
set -euo pipefail
top=${1:-cfi_top}
list=${2:-rtl/cfi.f}
out=build/elab/$top
mkdir -p "$out"
ours=()
for model in $(grep -v '^\s*#' dv/macros.f | grep -v '^\s*$'); do
  ours+=(--ours "$model")
done
gatesyn lint --top "$top" --rules chip --no-latches --check-all "${ours[@]}" \
  --lists "$out/" -f "$list" 2>&1 | tee "$out/elab.log"
