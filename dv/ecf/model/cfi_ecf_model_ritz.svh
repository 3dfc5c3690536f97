// Rayleigh-Ritz step alone: K x K Hermitian H in, rotation, order, Ritz values and rank out
class cfi_ecf_ritz_model;

  int vectors;
  bit zero[VectorsMax];

  // rotation Q[row][column], s1.22 parts
  longint q_re[VectorsMax][VectorsMax];
  longint q_im[VectorsMax][VectorsMax];

  // sorted column indices, largest Ritz value first, zeroed columns last
  int order[VectorsMax];
  logic [RitzW-1:0] ritz[VectorsMax];
  int zero_count;
  int rank;

  // diagonal of H after the sweeps, in H's own units
  longint lambda[VectorsMax];

  function new();
    vectors = 0;
    zero_count = 0;
    rank = 0;
  endfunction

  // h_re/h_im hold the full Hermitian H in the solver's format, trace the normalized trace
  function void step(cfi_ecf_cfg_t cfg, int vectors, longint h_re[VectorsMax][VectorsMax],
                     longint h_im[VectorsMax][VectorsMax], bit zero_in[VectorsMax], longint trace);
    cfi_ecf_not_implemented("Rayleigh-Ritz step");
  endfunction

  // rank rule alone on sorted Ritz values
  static function int pick_rank(cfi_ecf_cfg_t cfg, int vectors, logic [RitzW-1:0] sorted[VectorsMax],
                                bit sorted_zero[VectorsMax], longint trace);
    cfi_ecf_not_implemented("rank rule");
    return 0;
  endfunction

endclass
