package cfi_ecf_model_pkg;

  import cfi_ecf_pkg::*;

  // products of 44-bit sums and 28-bit values pass 64 bits, so wide values are 128-bit two's complement
  localparam int WideW = 128;
  typedef bit signed [WideW-1:0] cfi_ecf_wide_t;

  `include "cfi_ecf_model_types.svh"
  `include "cfi_ecf_model_timing.svh"
  `include "cfi_ecf_model_rsqrt.svh"
  `include "cfi_ecf_model_ritz.svh"
  `include "cfi_ecf_model_solver.svh"
  `include "cfi_ecf_model_corr.svh"
  `include "cfi_ecf_model_filter.svh"
  `include "cfi_ecf_model_regs.svh"
  `include "cfi_ecf_model_lag.svh"
  `include "cfi_ecf_model_block.svh"
  `include "cfi_ecf_model_system.svh"
  `include "cfi_ecf_model_selftest.svh"

endpackage
