class cfi_ecf_solver_model;

  // results of the last solve
  logic [BasisRowW-1:0] basis_rows[FramesMax];
  int rank;
  cfi_ecf_status_t status;
  logic [RitzW-1:0] ritz[VectorsMax];
  bit warm_valid;

  // how the last solve started, for the scoreboard and cover points
  bit started_warm;

  // warm result: the last published K sorted vectors, s1.22, and the block before it
  longint warm_re[VectorsMax][FramesMax];
  longint warm_im[VectorsMax][FramesMax];
  bit warm_zero[VectorsMax];
  bit previous_valid;
  cfi_ecf_cfg_t previous_cfg;

  cfi_ecf_ritz_model ritz_step;

  function new();
    ritz_step = new();
    reset();
  endfunction

  // reset clears the warm-valid flag and forgets the previous block
  function void reset();
    warm_valid = 0;
    previous_valid = 0;
    started_warm = 0;
    rank = 0;
    status = '0;
    foreach (ritz[j]) ritz[j] = '0;
    foreach (basis_rows[n]) basis_rows[n] = '0;
  endfunction

  // a cycle with ENABLE low between two solves
  function void clear_warm();
    warm_valid = 0;
  endfunction

  // one block: c_re/c_im the exact upper triangle (n <= m), start_rows the start page, enable the ENABLE
  // bit at publication; the warm-valid flag is the one kept here (named solve_block, solve is a keyword)
  function void solve_block(cfi_ecf_pkg::cfi_ecf_cfg_t cfg, longint c_re[32][32], longint c_im[32][32],
                            longint trace, logic [cfi_ecf_pkg::StartRowW-1:0] start_rows[32], bit enable);
    cfi_ecf_not_implemented("solver");
  endfunction

endclass
