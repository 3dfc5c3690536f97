`include "cfi_assert.svh"

module cfi_ecf_jacobi
  import cfi_ecf_pkg::*;
#(
    localparam int unsigned HW = 38,
    localparam int unsigned TraceNW = 30
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          h_write_i,
    input  logic         [VectorIdxW-1:0]                                 h_row_i,
    input  logic         [VectorIdxW-1:0]                                 h_col_i,
    input  logic signed  [        HW-1:0]                                 h_re_i,
    input  logic signed  [        HW-1:0]                                 h_im_i,
    input  logic                                                          start_i,
    input  logic         [VectorsMax-1:0]                                 zero_i,
    input  logic         [   TraceNW-1:0]                                 trace_i,
    input  cfi_ecf_cfg_t                                                  cfg_i,
    output logic                                                          busy_o,
    output logic                                                          done_o,
    output logic         [VectorsMax-1:0][VectorsMax-1:0][BasisWordW-1:0] q_o,
    output logic         [VectorsMax-1:0][VectorIdxW-1:0]                 order_o,
    output logic         [VectorsMax-1:0][     RitzW-1:0]                 ritz_o,
    output logic         [  VectorsW-1:0]                                 zero_count_o,
    output logic         [     RankW-1:0]                                 rank_o
);

  localparam int unsigned SweepsAbovePairs = 3;
  localparam int unsigned Pairs = VectorsMax / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned Entries = VectorsMax * (VectorsMax + 1) / 2;
  localparam int unsigned QW = 30;
  localparam int unsigned QFrac = 28;
  localparam int unsigned RotW = 29;
  localparam int unsigned RotFrac = 27;
  localparam int unsigned RoundW = 6;
  localparam int unsigned BlocksMax = Pairs * (Pairs + 1) / 2 + Pairs * Pairs;
  localparam int unsigned BlockIdxW = $clog2(BlocksMax);
  localparam int unsigned BlockSlots = 1 << BlockIdxW;
  localparam int unsigned AngleTagW = PairW + 1;
  localparam int unsigned BlockTagW = 2 * PairW + 1;
  localparam int unsigned EngineTagW = BlockTagW + 1;
  localparam logic signed [RotW-1:0] RotOne = RotW'(1) <<< RotFrac;
  localparam logic [QW-1:0] QOne = QW'(1) << QFrac;
  localparam logic signed [QW-1:0] QOutHalf = QW'(1) << (QFrac - BasisFrac - 1);

  // block of the rotation engine, an H block (p <= q) or rows 2p, 2p+1 and columns 2q, 2q+1 of Q
  typedef struct packed {
    logic is_q;
    logic [PairW-1:0] p;
    logic [PairW-1:0] q;
  } block_t;

  // where an entry's new value comes from for one pair count
  typedef struct packed {
    logic valid;
    logic [PairW-1:0] p;
    logic [PairW-1:0] q;
    logic u;
    logic v;
    logic conj;
  } source_t;

  // padded to a power of two so that no block index passes its end
  typedef logic [Pairs-1:0][BlockSlots-1:0][BlockTagW-1:0] block_table_t;

  typedef enum logic [1:0] {
    Idle,
    Sweep,
    Rank
  } state_e;

  // round-robin move of the positions, new position x holds old position perm(x)
  function automatic int unsigned perm(int unsigned pairs, int unsigned x);
    if (pairs < 2 || x == 0 || x >= 2 * pairs) begin
      return x;
    end else if (x == 2) begin
      return 1;
    end else if (x[0] == 1'b0) begin
      return x - 2;
    end else if (x == 2 * pairs - 1) begin
      return x - 1;
    end else begin
      return x + 2;
    end
  endfunction

  function automatic source_t h_source(int unsigned pairs, int unsigned i, int unsigned j);
    source_t source;
    int unsigned a;
    int unsigned b;
    int unsigned low;
    int unsigned high;
    source = '0;
    if (i < 2 * pairs && j < 2 * pairs) begin
      a = perm(pairs, i);
      b = perm(pairs, j);
      low = a < b ? a : b;
      high = a < b ? b : a;
      source.valid = 1'b1;
      source.p = PairW'(low / 2);
      source.q = PairW'(high / 2);
      source.u = low[0];
      source.v = high[0];
      source.conj = a > b;
    end
    return source;
  endfunction

  function automatic source_t q_source(int unsigned pairs, int unsigned r, int unsigned y);
    source_t source;
    int unsigned b;
    source = '0;
    if (r < 2 * pairs && y < 2 * pairs) begin
      b = perm(pairs, y);
      source.valid = 1'b1;
      source.p = PairW'(r / 2);
      source.q = PairW'(b / 2);
      source.u = r[0];
      source.v = b[0];
    end
    return source;
  endfunction

  // H blocks in the order that completes the next round's pivots early, then the Q blocks
  function automatic logic [BlockTagW-1:0] h_block(int unsigned pairs, int unsigned b);
    logic [PairW-1:0] p;
    logic [PairW-1:0] q;
    case (b)
      0: begin
        p = 0;
        q = 0;
      end
      1: begin
        p = 1;
        q = 1;
      end
      2: begin
        p = 0;
        q = 1;
      end
      3: begin
        p = 2;
        q = 2;
      end
      4: begin
        p = 0;
        q = 2;
      end
      5: begin
        p = pairs == 3 ? 1 : 3;
        q = pairs == 3 ? 2 : 3;
      end
      6: begin
        p = 1;
        q = 3;
      end
      7: begin
        p = 2;
        q = 3;
      end
      8: begin
        p = 0;
        q = 3;
      end
      default: begin
        p = 1;
        q = 2;
      end
    endcase
    return {1'b0, p, q};
  endfunction

  function automatic block_table_t block_table();
    block_table_t table_value;
    table_value = '0;
    for (int unsigned pairs = 1; pairs <= Pairs; pairs++) begin
      for (int unsigned b = 0; b < pairs * (pairs + 1) / 2; b++) begin
        table_value[pairs-1][b] = h_block(pairs, b);
      end
      for (int unsigned b = 0; b < pairs * pairs; b++) begin
        table_value[pairs-1][pairs*(pairs+1)/2+b] = {1'b1, PairW'(b / pairs), PairW'(b % pairs)};
      end
    end
    return table_value;
  endfunction

  function automatic int unsigned entry(int unsigned i, int unsigned j);
    return i * VectorsMax - i * (i - 1) / 2 + (j - i);
  endfunction

  localparam block_table_t BlockTable = block_table();

  // m + 3 sweeps of K' - 1 rounds for m pairs, because larger matrices need more sweeps to converge
  function automatic logic [Pairs-1:0][RoundW-1:0] round_table();
    logic [Pairs-1:0][RoundW-1:0] table_value;
    for (int unsigned pairs = 1; pairs <= Pairs; pairs++) begin
      table_value[pairs-1] = RoundW'((pairs + SweepsAbovePairs) * (2 * pairs - 1));
    end
    return table_value;
  endfunction

  localparam logic [Pairs-1:0][RoundW-1:0] Rounds = round_table();

  // m(m+1)/2 + m^2 blocks a round
  localparam logic [Pairs-1:0][BlockIdxW-1:0] BlockLast = {
    BlockIdxW'(25), BlockIdxW'(14), BlockIdxW'(6), BlockIdxW'(1)
  };

  // control
  state_e state_q;
  logic [PairW-1:0] pair_last_q;
  logic [RoundW-1:0] rounds_q;
  logic [BlockIdxW-1:0] block_last_q;
  logic [VectorsW-1:0] vectors_q;
  logic [VectorsMax-1:0] active_q;
  logic [VectorsMax-1:0] position_active_q;
  logic [VectorsMax-1:0][VectorIdxW-1:0] position_index_q;
  logic [TraceNW-1:0] trace_q;
  cfi_ecf_cfg_t cfg_q;

  // angle issue
  logic [RoundW-1:0] angle_round_q;
  logic [PairW-1:0] angle_pair_q;
  logic [VectorsMax-1:0] diag_ready_q;
  logic [Pairs-1:0] off_ready_q;
  logic angle_issue;
  logic angle_valid;
  logic [AngleTagW-1:0] angle_tag;
  logic signed [RotW-1:0] angle_cos;
  logic signed [RotW-1:0] angle_sin_re;
  logic signed [RotW-1:0] angle_sin_im;
  logic signed [HW-1:0] pivot_p;
  logic signed [HW-1:0] pivot_q;
  logic signed [HW-1:0] pivot_re;
  logic signed [HW-1:0] pivot_im;
  logic pivot_conj;
  logic pivot_identity;

  // rotations of the two rounds in flight
  logic [1:0][Pairs-1:0][2:0][RotW-1:0] rotation_q;
  logic [1:0][Pairs-1:0] rotation_valid_q;

  // block issue
  logic [RoundW-1:0] issue_round_q;
  logic [BlockIdxW-1:0] issue_index_q;
  block_t issue_block;
  logic issue_ready;
  logic issue;
  logic issue_bank;
  logic [1:0][1:0][2*HW-1:0] issue_data;
  logic [2:0][RotW-1:0] issue_right;
  logic [2:0][RotW-1:0] issue_left;
  logic engine_busy;
  logic engine_valid;
  block_t engine_block;
  logic engine_page;
  logic [1:0][1:0][2*HW-1:0] engine_data;
  logic sweeps_done;

  // matrix stores, H upper triangle by position, Q by row and position
  logic signed [HW-1:0] h_re_q[2][Entries];
  logic signed [HW-1:0] h_im_q[2][Entries];
  logic h_conj_q[2][Entries];
  logic signed [QW-1:0] q_re_q[VectorsMax][VectorsMax];
  logic signed [QW-1:0] q_im_q[VectorsMax][VectorsMax];

  logic start;
  logic [VectorsW-1:0] start_vectors;
  logic [VectorsMax-1:0] start_active;
  logic [PairW-1:0] start_pair_last;
  logic rank_start;
  logic rank_done;
  logic [VectorsMax-1:0][HW-1:0] diagonal;

  assign start = start_i && state_q == Idle;
  assign start_vectors = cfg_i.vectors;

  // active columns and the last pair for this K
  always_comb begin
    for (int unsigned j = 0; j < VectorsMax; j++) begin
      start_active[j] = VectorsW'(j) < start_vectors && !zero_i[j];
    end
    start_pair_last = PairW'((start_vectors - 1'b1) >> 1);
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      pair_last_q <= '0;
      rounds_q <= '0;
      block_last_q <= '0;
      vectors_q <= '0;
      active_q <= '0;
      position_active_q <= '0;
      position_index_q <= '0;
      trace_q <= '0;
      cfg_q <= CfgReset;
      zero_count_o <= '0;
      angle_round_q <= '0;
      angle_pair_q <= '0;
      diag_ready_q <= '0;
      off_ready_q <= '0;
      rotation_valid_q <= '0;
      issue_round_q <= '0;
      issue_index_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;

      // capture
      if (start) begin
        state_q <= Sweep;
        pair_last_q <= start_pair_last;
        rounds_q <= Rounds[start_pair_last];
        block_last_q <= BlockLast[start_pair_last];
        vectors_q <= start_vectors;
        active_q <= start_active;
        position_active_q <= start_active;
        for (int unsigned x = 0; x < VectorsMax; x++) begin
          position_index_q[x] <= VectorIdxW'(x);
        end
        trace_q <= trace_i;
        cfg_q <= cfg_i;
        zero_count_o <= count_ones(zero_i & ~start_active & ~(~VectorsMax'(0) << start_vectors));
        angle_round_q <= '0;
        angle_pair_q <= '0;
        diag_ready_q <= '1;
        off_ready_q <= '1;
        rotation_valid_q <= '0;
        issue_round_q <= '0;
        issue_index_q <= '0;
      end

      // angle issue, one pair a cycle once its pivot entries are final
      if (angle_issue) begin
        diag_ready_q[2*angle_pair_q] <= 1'b0;
        diag_ready_q[2*angle_pair_q+1] <= 1'b0;
        off_ready_q[angle_pair_q] <= 1'b0;
        if (angle_pair_q == pair_last_q) begin
          angle_pair_q  <= '0;
          angle_round_q <= angle_round_q + 1'b1;
          for (int unsigned x = 0; x < VectorsMax; x++) begin
            for (int unsigned pairs = 1; pairs <= Pairs; pairs++) begin
              if (pair_last_q == PairW'(pairs - 1)) begin
                position_active_q[x] <= position_active_q[perm(pairs, x)];
                position_index_q[x]  <= position_index_q[perm(pairs, x)];
              end
            end
          end
        end else begin
          angle_pair_q <= angle_pair_q + 1'b1;
        end
      end

      // pivot entries written back
      if (engine_valid && !engine_block.is_q) begin
        for (int unsigned x = 0; x < VectorsMax; x++) begin
          for (int unsigned pairs = 1; pairs <= Pairs; pairs++) begin
            if (pair_last_q == PairW'(pairs - 1) && h_hit(
                    engine_block, h_source(pairs, x, x)
                )) begin
              diag_ready_q[x] <= 1'b1;
            end
          end
        end
        for (int unsigned i = 0; i < Pairs; i++) begin
          for (int unsigned pairs = 1; pairs <= Pairs; pairs++) begin
            if (pair_last_q == PairW'(pairs - 1) && h_hit(
                    engine_block, h_source(pairs, 2 * i, 2 * i + 1)
                )) begin
              off_ready_q[i] <= 1'b1;
            end
          end
        end
      end

      // rotations
      if (angle_valid) begin
        rotation_valid_q[angle_tag[PairW]][angle_tag[PairW-1:0]] <= 1'b1;
      end

      // block issue
      if (issue) begin
        if (issue_index_q == block_last_q) begin
          issue_index_q <= '0;
          issue_round_q <= issue_round_q + 1'b1;
          rotation_valid_q[issue_bank] <= '0;
        end else begin
          issue_index_q <= issue_index_q + 1'b1;
        end
      end

      // end of the sweeps, sort and rank
      if (state_q == Sweep && sweeps_done) begin
        state_q <= Rank;
      end
      if (state_q == Rank && rank_done) begin
        state_q <= Idle;
        done_o  <= 1'b1;
      end
    end
  end

  // a count in four states, so that an unknown flag is not read as 0
  function automatic logic [VectorsW-1:0] count_ones(logic [VectorsMax-1:0] flags);
    logic [VectorsW-1:0] count;
    count = '0;
    for (int j = 0; j < VectorsMax; j++) begin
      count = count + VectorsW'(flags[j]);
    end
    return count;
  endfunction

  // the orientation and the entry within the block do not decide the hit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic h_hit(block_t block, source_t source);
    return source.valid && block.p == source.p && block.q == source.q;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pivot read
  always_comb begin
    pivot_p = '0;
    pivot_q = '0;
    pivot_re = '0;
    pivot_im = '0;
    pivot_conj = 1'b0;
    pivot_identity = 1'b1;
    for (int unsigned i = 0; i < Pairs; i++) begin
      if (angle_pair_q == PairW'(i)) begin
        pivot_p = h_re_q[angle_round_q[0]][entry(2*i, 2*i)];
        pivot_q = h_re_q[angle_round_q[0]][entry(2*i+1, 2*i+1)];
        pivot_re = h_re_q[angle_round_q[0]][entry(2*i, 2*i+1)];
        pivot_im = h_im_q[angle_round_q[0]][entry(2*i, 2*i+1)];
        pivot_conj = h_conj_q[angle_round_q[0]][entry(2*i, 2*i+1)];
        pivot_identity = !position_active_q[2*i] || !position_active_q[2*i+1];
      end
    end
  end

  assign angle_issue = state_q == Sweep && angle_round_q != rounds_q
      && diag_ready_q[2*angle_pair_q] && diag_ready_q[2*angle_pair_q+1] && off_ready_q[angle_pair_q];

  cfi_ecf_jac_angle #(
      .TagW   (AngleTagW),
      .HW     (HW),
      .RotW   (RotW),
      .RotFrac(RotFrac)
  ) u_angle (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (angle_issue),
      .tag_i     ({angle_round_q[0], angle_pair_q}),
      .identity_i(pivot_identity),
      .diag_p_i  (pivot_p),
      .diag_q_i  (pivot_q),
      .off_re_i  (pivot_re),
      .off_im_i  (pivot_im),
      .off_conj_i(pivot_conj),
      .valid_o   (angle_valid),
      .tag_o     (angle_tag),
      .cos_o     (angle_cos),
      .sin_re_o  (angle_sin_re),
      .sin_im_o  (angle_sin_im)
  );

  always_ff @(posedge clk_i) begin
    if (angle_valid) begin
      rotation_q[angle_tag[PairW]][angle_tag[PairW-1:0]] <= {angle_sin_im, angle_sin_re, angle_cos};
    end
  end

  // block issue, a round starts once the round before it has drained
  assign issue_block = BlockTable[pair_last_q][issue_index_q];
  assign issue_bank = issue_round_q[0];
  assign issue_ready = rotation_valid_q[issue_bank][issue_block.q]
      && (issue_block.is_q || rotation_valid_q[issue_bank][issue_block.p])
      && (issue_index_q != '0 || !engine_busy);
  assign issue = state_q == Sweep && issue_round_q != rounds_q && issue_ready;
  assign sweeps_done = issue_round_q == rounds_q && !engine_busy;

  always_comb begin
    issue_data = '0;
    for (int unsigned p = 0; p < Pairs; p++) begin
      for (int unsigned q = 0; q < Pairs; q++) begin
        if (issue_block.p == PairW'(p) && issue_block.q == PairW'(q)) begin
          for (int unsigned u = 0; u < 2; u++) begin
            for (int unsigned v = 0; v < 2; v++) begin
              if (issue_block.is_q) begin
                issue_data[u][v] = {HW'(q_im_q[2*p+u][2*q+v]), HW'(q_re_q[2*p+u][2*q+v])};
              end else if (p < q || (p == q && u <= v)) begin
                issue_data[u][v] = {
                  h_conj_q[issue_bank][entry(
                    2*p+u, 2*q+v
                  )] ? -h_im_q[issue_bank][entry(
                    2*p+u, 2*q+v
                  )] : h_im_q[issue_bank][entry(
                    2*p+u, 2*q+v
                  )],
                  h_re_q[issue_bank][entry(2*p+u, 2*q+v)]
                };
              end else begin
                // the lower entry of a diagonal block, the only block entry below the diagonal
                issue_data[u][v] = {
                  h_conj_q[issue_bank][entry(
                    2*p, 2*p+1
                  )] ? h_im_q[issue_bank][entry(
                    2*p, 2*p+1
                  )] : -h_im_q[issue_bank][entry(
                    2*p, 2*p+1
                  )],
                  h_re_q[issue_bank][entry(2*p, 2*p+1)]
                };
              end
            end
          end
        end
      end
    end
  end

  assign issue_right = rotation_q[issue_bank][issue_block.q];
  assign issue_left = issue_block.is_q ? {RotW'(0), RotW'(0), RotOne}
                                       : rotation_q[issue_bank][issue_block.p];

  cfi_ecf_jac_rotate #(
      .TagW   (EngineTagW),
      .HW     (HW),
      .RotW   (RotW),
      .RotFrac(RotFrac)
  ) u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue),
      .tag_i  ({issue_bank, issue_block}),
      .diag_i (!issue_block.is_q && issue_block.p == issue_block.q),
      .block_i(issue_data),
      .right_i(issue_right),
      .left_i (issue_left),
      .busy_o (engine_busy),
      .valid_o(engine_valid),
      .tag_o  ({engine_page, engine_block}),
      .block_o(engine_data)
  );

  // H store, loaded by the solver, masked at the start and rewritten by the engine into the next positions
  for (genvar i = 0; i < VectorsMax; i++) begin : gen_h_row
    for (genvar j = i; j < VectorsMax; j++) begin : gen_h_col
      localparam int unsigned E = entry(i, j);
      localparam source_t Source[Pairs] = '{
          h_source(1, i, j),
          h_source(2, i, j),
          h_source(3, i, j),
          h_source(4, i, j)
      };
      source_t source;
      logic write;
      logic signed [HW-1:0] re_q[2];
      logic signed [HW-1:0] im_q[2];
      logic conj_q[2];

      assign source = Source[pair_last_q];
      assign write  = engine_valid && !engine_block.is_q && h_hit(engine_block, source);

      // the solver loads page 0, and round r reads page r mod 2 and writes the other
      always_ff @(posedge clk_i) begin
        if (h_write_i && !busy_o && h_row_i == VectorIdxW'(i) && h_col_i == VectorIdxW'(j)) begin
          re_q[0]   <= h_re_i;
          im_q[0]   <= i == j ? '0 : h_im_i;
          conj_q[0] <= 1'b0;
        end
        if (start && !(start_active[i] && start_active[j])) begin
          re_q[0]   <= '0;
          im_q[0]   <= '0;
          conj_q[0] <= 1'b0;
        end
        if (start) begin
          re_q[1]   <= '0;
          im_q[1]   <= '0;
          conj_q[1] <= 1'b0;
        end
        for (int unsigned page = 0; page < 2; page++) begin
          if (write && engine_page != page[0]) begin
            re_q[page]   <= engine_data[source.u][source.v][HW-1:0];
            im_q[page]   <= engine_data[source.u][source.v][2*HW-1:HW];
            conj_q[page] <= source.conj;
          end
        end
      end

      for (genvar page = 0; page < 2; page++) begin : gen_page
        assign h_re_q[page][E]   = re_q[page];
        assign h_im_q[page][E]   = im_q[page];
        assign h_conj_q[page][E] = conj_q[page];
      end
    end
  end

  // Q store
  for (genvar r = 0; r < VectorsMax; r++) begin : gen_q_row
    for (genvar y = 0; y < VectorsMax; y++) begin : gen_q_col
      localparam source_t Source[Pairs] = '{
          q_source(1, r, y),
          q_source(2, r, y),
          q_source(3, r, y),
          q_source(4, r, y)
      };
      // a column of Q is never conjugated by the move
      /* verilator lint_off UNUSEDSIGNAL */
      source_t source;
      /* verilator lint_on UNUSEDSIGNAL */
      logic write;

      assign source = Source[pair_last_q];
      assign write = engine_valid && engine_block.is_q && source.valid && engine_block.p == source.p
          && engine_block.q == source.q;

      always_ff @(posedge clk_i) begin
        if (start) begin
          q_re_q[r][y] <= r == y && VectorsW'(r) < start_vectors ? QOne : '0;
          q_im_q[r][y] <= '0;
        end else if (write) begin
          q_re_q[r][y] <= engine_data[source.u][source.v][QW-1:0];
          q_im_q[r][y] <= engine_data[source.u][source.v][HW+QW-1:HW];
        end
      end

      assign q_o[r][y] = {
        BasisW'((q_im_q[r][y] + QOutHalf) >>> (QFrac - BasisFrac)),
        BasisW'((q_re_q[r][y] + QOutHalf) >>> (QFrac - BasisFrac))
      };
    end
  end

  // sort and rank
  assign rank_start = state_q == Sweep && sweeps_done;

  always_comb begin
    for (int unsigned j = 0; j < VectorsMax; j++) begin
      diagonal[j] = h_re_q[rounds_q[0]][entry(j, j)];
    end
  end

  cfi_ecf_rank #(
      .HW     (HW),
      .TraceNW(TraceNW)
  ) u_rank (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (rank_start),
      .diag_i  (diagonal),
      .active_i(active_q),
      .trace_i (trace_q),
      .cfg_i   (cfg_q),
      .done_o  (rank_done),
      .order_o (order_o),
      .ritz_o  (ritz_o),
      .rank_o  (rank_o)
  );

  assign busy_o = state_q != Idle;

`ifndef SYNTHESIS
  // largest |(Q^H Q)[a][b] - δ(a, b)| over the columns of the solve, in double precision
  function automatic real unitary_error();
    real worst;
    worst = 0.0;
    for (int unsigned a = 0; a < VectorsMax; a++) begin
      for (int unsigned b = 0; b < VectorsMax; b++) begin
        real sum_re;
        real sum_im;
        real error;
        sum_re = (a == b) ? -1.0 : 0.0;
        sum_im = 0.0;
        for (int unsigned r = 0; r < VectorsMax; r++) begin
          sum_re += (real'(q_re_q[r][a]) * real'(q_re_q[r][b]) + real'(q_im_q[r][a]) * real'(q_im_q[r][b]))
              * 2.0 ** (-2.0 * QFrac);
          sum_im += (real'(q_re_q[r][a]) * real'(q_im_q[r][b]) - real'(q_im_q[r][a]) * real'(q_re_q[r][b]))
              * 2.0 ** (-2.0 * QFrac);
        end
        error = sum_re * sum_re + sum_im * sum_im;
        if (VectorsW'(a) < vectors_q && VectorsW'(b) < vectors_q && error > worst) begin
          worst = error;
        end
      end
    end
    return $sqrt(worst);
  endfunction

  // simulation only, the Q of every solve is unitary within 2^-19
  `CFI_ASSERT(JacobiUnitary, done_o |-> unitary_error() <= 2.0 ** (-19))
`endif

  `CFI_ASSERT_KNOWN(JacobiStateKnown, {state_q, busy_o, done_o})
  `CFI_ASSERT_KNOWN(JacobiStartKnown, start_i)
  `CFI_ASSERT_KNOWN(JacobiWriteKnown, h_write_i)
  `CFI_ASSERT_KNOWN(JacobiWriteDataKnown, h_write_i ? {h_row_i, h_col_i, h_re_i, h_im_i} : '0)
  `CFI_ASSERT_KNOWN(JacobiStartDataKnown, start_i ? {zero_i, trace_i, cfg_i} : '0)
  `CFI_ASSERT(JacobiStartIdle, start_i |-> !busy_o)
  `CFI_ASSERT(JacobiWriteIdle, h_write_i |-> !busy_o)
  `CFI_ASSERT(
      JacobiVectorsRange,
      start_i |-> cfg_i.vectors >= VectorsW'(VectorsMin) && cfg_i.vectors <= VectorsW'(VectorsMax))
  `CFI_ASSERT(JacobiRotationFree,
              angle_valid |-> !rotation_valid_q[angle_tag[PairW]][angle_tag[PairW-1:0]])
  `CFI_ASSERT(JacobiIssueInSweep, issue |-> state_q == Sweep)
  `CFI_ASSERT(
      JacobiRankLimit,
      done_o && cfg_q.rank <= RankW'(vectors_q - 2) && cfg_q.rank_max <= RankW'(vectors_q - 2) |-> rank_o <= RankW'(vectors_q - 2))
  `CFI_ASSERT(JacobiPositionsRestored,
              rank_start |-> position_index_q == {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0})

endmodule
