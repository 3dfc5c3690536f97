`include "cfi_assert.svh"

module cfi_ecf_rank
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned HW = 38,
    parameter int unsigned TraceNW = 30
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic         [VectorsMax-1:0][        HW-1:0] diag_i,
    input  logic         [VectorsMax-1:0]                 active_i,
    input  logic         [   TraceNW-1:0]                 trace_i,
    input  cfi_ecf_cfg_t                                  cfg_i,
    output logic                                          done_o,
    output logic         [VectorsMax-1:0][VectorIdxW-1:0] order_o,
    output logic         [VectorsMax-1:0][     RitzW-1:0] ritz_o,
    output logic         [     RankW-1:0]                 rank_o
);

  localparam int unsigned DiagFrac = 6;
  localparam int unsigned ValueW = 30;
  localparam int unsigned ValueFrac = 6;
  localparam int unsigned KeyW = ValueW + 1;
  localparam int unsigned Layers = VectorsMax;
  localparam int unsigned LayerW = $clog2(Layers + 1);
  localparam int unsigned ThresholdW = TauW + TraceNW;
  localparam int unsigned CountW = VectorIdxW + 1;
  localparam logic signed [HW-1:0] ValueMax = (HW'(1) <<< ValueW) - 1;

  typedef enum logic [1:0] {
    Idle,
    Sort,
    Compare,
    Count
  } state_e;

  state_e state_q;
  logic [LayerW-1:0] layer_q;
  logic [VectorsMax-1:0][KeyW-1:0] key_q;
  logic [VectorsMax-1:0][VectorIdxW-1:0] index_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [VectorsMax-1:0] pass_q;

  logic [VectorsMax-1:0][KeyW-1:0] key_start;
  logic [VectorsMax-1:0][KeyW-1:0] key_next;
  logic [VectorsMax-1:0][VectorIdxW-1:0] index_next;
  logic [CountW-1:0] leading;
  logic [VectorsMax-1:0][RitzW:0] ritz;
  logic [RankW-1:0] adaptive;

  // key {active, ritz}, ritz = min(max(R(diag, 6), 0), 2^30 - 1)
  always_comb begin
    for (int unsigned j = 0; j < VectorsMax; j++) begin
      logic signed [HW-1:0] rounded;
      rounded = ($signed(diag_i[j]) + HW'(1 << (DiagFrac - 1))) >>> DiagFrac;
      if (!active_i[j] || rounded < 0) begin
        key_start[j] = {active_i[j], ValueW'(0)};
      end else if (rounded > ValueMax) begin
        key_start[j] = {1'b1, ValueMax[ValueW-1:0]};
      end else begin
        key_start[j] = {1'b1, rounded[ValueW-1:0]};
      end
    end
  end

  // one layer of odd-even transposition, larger key first, lower index first on a tie
  always_comb begin
    key_next   = key_q;
    index_next = index_q;
    for (int unsigned a = 0; a + 1 < VectorsMax; a++) begin
      if (a[0] == layer_q[0]) begin
        if (key_q[a] < key_q[a+1] || (key_q[a] == key_q[a+1] && index_q[a] > index_q[a+1])) begin
          key_next[a]     = key_q[a+1];
          key_next[a+1]   = key_q[a];
          index_next[a]   = index_q[a+1];
          index_next[a+1] = index_q[a];
        end
      end
    end
  end

  // leading passes
  always_comb begin
    leading = CountW'(VectorsMax);
    for (int j = VectorsMax - 1; j >= 0; j--) begin
      if (!pass_q[j]) begin
        leading = CountW'(j);
      end
    end
    if (leading < CountW'(cfg_i.rank_min)) begin
      adaptive = cfg_i.rank_min;
    end else begin
      adaptive = RankW'(leading);
    end
    if (adaptive > cfg_i.rank_max) begin
      adaptive = cfg_i.rank_max;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      layer_q <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        Idle: begin
          if (start_i) begin
            state_q <= Sort;
            layer_q <= '0;
          end
        end
        Sort: begin
          layer_q <= layer_q + 1'b1;
          if (layer_q == LayerW'(Layers - 1)) begin
            state_q <= Compare;
          end
        end
        Compare: begin
          state_q <= Count;
        end
        Count: begin
          state_q <= Idle;
          done_o  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Idle && start_i) begin
      key_q <= key_start;
      for (int unsigned j = 0; j < VectorsMax; j++) begin
        index_q[j] <= VectorIdxW'(j);
      end
      threshold_q <= cfg_i.tau * trace_i;
    end else if (state_q == Sort) begin
      key_q   <= key_next;
      index_q <= index_next;
    end
  end

  // λ · 2^16 >= tau · trace_n on the active positions
  always_ff @(posedge clk_i) begin
    if (state_q == Compare) begin
      for (int unsigned j = 0; j < VectorsMax; j++) begin
        pass_q[j] <= key_q[j][KeyW-1] && {key_q[j][ValueW-1:0], TauW'(0)} >= threshold_q;
      end
    end
  end

  // RITZ = min(R(ritz, 6), 2^24 - 1)
  always_comb begin
    for (int unsigned j = 0; j < VectorsMax; j++) begin
      // the low bits only carry the rounding
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ValueW:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      rounded = (ValueW + 1)'(key_q[j][ValueW-1:0]) + (ValueW + 1)'(1 << (ValueFrac - 1));
      ritz[j] = rounded[ValueW:ValueFrac];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Count) begin
      order_o <= index_q;
      for (int unsigned j = 0; j < VectorsMax; j++) begin
        ritz_o[j] <= ritz[j][RitzW] ? '1 : ritz[j][RitzW-1:0];
      end
      if (trace_i == '0) begin
        rank_o <= '0;
      end else if (cfg_i.rank_mode == RankFixed) begin
        rank_o <= cfg_i.rank;
      end else begin
        rank_o <= adaptive;
      end
    end
  end

  function automatic logic is_permutation(logic [VectorsMax-1:0][VectorIdxW-1:0] order);
    logic [VectorsMax-1:0] seen;
    seen = '0;
    for (int unsigned p = 0; p < VectorsMax; p++) begin
      seen[order[p]] = 1'b1;
    end
    return &seen;
  endfunction

  `CFI_ASSERT_KNOWN(RankStateKnown, {state_q, done_o})
  `CFI_ASSERT(RankPermutation, done_o |-> is_permutation(order_o))
  `CFI_ASSERT_KNOWN(RankInKnown, start_i ? {diag_i, active_i, trace_i, cfg_i} : '0)
  `CFI_ASSERT(RankStartIdle, start_i |-> state_q == Idle)
  `CFI_ASSERT(
      RankSorted,
      done_o |-> key_q[0] >= key_q[1] && key_q[1] >= key_q[2] && key_q[2] >= key_q[3] && key_q[3] >= key_q[4] && key_q[4] >= key_q[5] && key_q[5] >= key_q[6] && key_q[6] >= key_q[7])

endmodule
