package cfi_model_pkg;

  import cfi_pkg::*;

  typedef struct {
    longint r0;
    longint r1_re;
    longint r1_im;
  } cfi_acf_val_t;

  typedef struct {
    longint r0;
    longint r1_re;
    longint r1_im;
    int taps;
  } cfi_sum_val_t;

  // numeric stages
  `include "cfi_model_filter.svh"
  `include "cfi_model_acf.svh"
  `include "cfi_model_avg.svh"
  `include "cfi_model_est.svh"

  // system stages
  `include "cfi_model_types.svh"
  `include "cfi_model_regs.svh"
  `include "cfi_model_output.svh"
  `include "cfi_model_system.svh"

endpackage
