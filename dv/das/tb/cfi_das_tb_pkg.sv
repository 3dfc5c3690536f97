package cfi_das_tb_pkg;

  import cfi_das_pkg::*;
  import cfi_das_model_pkg::*;

  `include "cfi_das_tb_util.svh"
  `include "cfi_das_tb_cfg.svh"
  `include "cfi_das_tb_geometry.svh"
  `include "cfi_das_tb_timing.svh"
  `include "cfi_das_tb_coverage.svh"
  `include "cfi_das_tb_stream.svh"
  `include "cfi_das_tb_apb.svh"
  `include "cfi_das_tb_scoreboard.svh"
  `include "cfi_das_tb_ready.svh"
  `include "cfi_das_tb_env.svh"
  `include "cfi_das_test_base.svh"

endpackage
