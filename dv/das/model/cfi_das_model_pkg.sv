package cfi_das_model_pkg;

  import cfi_das_pkg::*;

  `include "cfi_das_model_types.svh"
  `include "cfi_das_model_arith.svh"
  `include "cfi_das_model_lag.svh"
  `include "cfi_das_model_block.svh"
  `include "cfi_das_model_cases.svh"
  `include "cfi_das_model_selftest.svh"

endpackage
