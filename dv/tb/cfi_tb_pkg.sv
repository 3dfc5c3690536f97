package cfi_tb_pkg;

  import cfi_pkg::*;
  import cfi_model_pkg::*;

  localparam int unsigned TbAxiAddrW = 40;
  localparam logic [3:0] TbAxiId = 4'hA;

  `include "cfi_tb_util.svh"
  `include "cfi_tb_cfg.svh"
  `include "cfi_tb_coverage.svh"
  `include "cfi_tb_stream.svh"
  `include "cfi_tb_apb.svh"
  `include "cfi_tb_scoreboard.svh"
  `include "cfi_tb_memory.svh"
  `include "cfi_tb_env.svh"
  `include "cfi_test_base.svh"

endpackage
