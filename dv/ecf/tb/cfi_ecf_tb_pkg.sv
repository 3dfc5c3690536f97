package cfi_ecf_tb_pkg;

  import cfi_ecf_pkg::*;
  import cfi_ecf_model_pkg::*;

  `include "cfi_ecf_tb_util.svh"
  `include "cfi_ecf_tb_cfg.svh"
  `include "cfi_ecf_tb_timing.svh"
  `include "cfi_ecf_tb_coverage.svh"
  `include "cfi_ecf_tb_stream.svh"
  `include "cfi_ecf_tb_apb.svh"
  `include "cfi_ecf_tb_scoreboard.svh"
  `include "cfi_ecf_tb_ready.svh"
  `include "cfi_ecf_tb_env.svh"
  `include "cfi_ecf_test_base.svh"

endpackage
