// one way a block can come out, with the solver state it leaves behind
class cfi_ecf_block_result;

  bit started_warm;
  int rank;
  cfi_ecf_status_t status;
  logic [RitzW-1:0] ritz[VectorsMax];
  logic [BasisRowW-1:0] basis_rows[FramesMax];
  cfi_ecf_out_beat_t beats[];
  bit saturated[];
  cfi_ecf_solver_model solver_after;

endclass

// a complete block on its way to the output
class cfi_ecf_exp_block;

  int index;
  cfi_ecf_cfg_t cfg;
  int xi[];
  int xq[];
  logic [StartRowW-1:0] start_rows[FramesMax];
  bit start_known;

  // edges of its block start, its last input beat, its first and last output beats (-1 until seen)
  longint open_cycle;
  longint complete_cycle;
  longint first_out_cycle;
  longint last_out_cycle;

  // candidates; two while the warm-start decision is open, narrowed by the beats seen
  bit computed;
  bit data_known;
  cfi_ecf_block_result results[$];
  int taken;

  function new(int index, cfi_ecf_cfg_t cfg, longint complete_cycle);
    this.index = index;
    this.cfg = cfg;
    this.complete_cycle = complete_cycle;
    open_cycle = complete_cycle;
    first_out_cycle = -1;
    last_out_cycle = -1;
    computed = 0;
    data_known = 1;
    taken = 0;
    start_known = 1;
  endfunction

  function int beats_total();
    return int'(cfg.frames) * int'(cfg.pixels);
  endfunction

  // Earliest edge of the publication: the corner turn reads the block after its last beat at one sample a
  // cycle, the last column is written after that, and the solve takes at least T(N, K, I) from that edge.
  function longint publish_earliest();
    return complete_cycle + beats_total() + cfi_ecf_timing::solve_of(cfg);
  endfunction

  // the beat expected at position, from the first candidate
  function cfi_ecf_out_beat_t expected(int position);
    return results[0].beats[position];
  endfunction

endclass
