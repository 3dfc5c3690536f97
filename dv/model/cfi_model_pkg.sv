package cfi_model_pkg;

  import cfi_pkg::*;

  // exact sums reach 73 bits, so every wide value is carried as a 128-bit two's complement number
  localparam int WideW = 128;
  typedef bit signed [WideW-1:0] cfi_wide_t;

  typedef struct {
    cfi_wide_t r0;
    cfi_wide_t r1_re;
    cfi_wide_t r1_im;
  } cfi_acf_val_t;

  typedef struct {
    cfi_wide_t r0;
    cfi_wide_t r1_re;
    cfi_wide_t r1_im;
    int taps;
  } cfi_sum_val_t;

  // numeric stages
  `include "cfi_model_filter.svh"
  `include "cfi_model_acf.svh"
  `include "cfi_model_avg.svh"
  `include "cfi_model_est.svh"
  `include "cfi_model_selftest.svh"

  // system stages
  `include "cfi_model_types.svh"
  `include "cfi_model_regs.svh"
  `include "cfi_model_output.svh"
  `include "cfi_model_system.svh"

endpackage
