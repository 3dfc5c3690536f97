#!/usr/bin/env bash
set -euo pipefail
mkdir -p build/elab
ours=()
for model in $(grep -v '^\s*#' dv/macros.f | grep -v '^\s*$'); do
  ours+=(--ours "$model")
done
gatesyn lint --top cfi_top --rules chip --no-latches --check-all "${ours[@]}" \
  --lists build/elab/ -f rtl/cfi.f 2>&1 | tee build/elab/elab.log
