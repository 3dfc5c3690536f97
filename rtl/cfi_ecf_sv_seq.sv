`include "cfi_assert.svh"

module cfi_ecf_sv_seq
  import cfi_ecf_pkg::*;
  import cfi_ecf_sv_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic              [   FramesW-1:0] frames_i,
    input  logic              [  VectorsW-1:0] vectors_i,
    input  logic              [    ItersW-1:0] iters_i,
    input  logic                               load_done_i,
    input  logic                               jacobi_done_i,
    input  logic                               rows_done_i,
    input  logic                               publish_done_i,
    output cfi_ecf_sv_state_e                  state_o,
    output cfi_ecf_sv_op_t                     op_o,
    output logic                               work_load_o,
    output logic              [VectorIdxW-1:0] work_col_o,
    output logic                               jacobi_start_o
);

  cfi_ecf_sv_state_e state_q;
  logic [ItersW-1:0] iter_q;
  logic [VectorIdxW-1:0] col_q;
  logic [VectorIdxW-1:0] index_q;
  logic [LaneIdxW-1:0] row_q;
  logic [TickW-1:0] tick_q;
  logic tail_q;

  logic [VectorIdxW-1:0] last_col;
  logic [LaneIdxW-1:0] last_row;
  logic last_iter;

  assign last_col  = VectorIdxW'(vectors_i - VectorsW'(1));
  assign last_row  = LaneIdxW'(frames_i - FramesW'(1));
  assign last_iter = iter_q == ItersW'(iters_i - ItersW'(1));

  // gram-schmidt column schedule
  logic [TickW-1:0] pass_len;
  logic [TickW-1:0] passes_len;
  logic in_passes;
  logic second_pass;
  logic [TickW-1:0] pass_tick;
  logic gs_dot;
  logic gs_sub;
  logic gs_norm;
  logic gs_scale;
  logic gs_end;
  logic [TickW-1:0] next_gap;

  assign pass_len = TickW'(GsSubOffset + GsPassExtra) + TickW'(col_q);
  assign passes_len = (col_q == '0) ? '0 : TickW'(pass_len << 1);
  assign in_passes = tick_q < passes_len;
  assign second_pass = tick_q >= pass_len;
  assign pass_tick = second_pass ? tick_q - pass_len : tick_q;
  assign gs_dot = in_passes && (pass_tick < TickW'(col_q));
  assign gs_sub      = in_passes && (pass_tick >= TickW'(GsSubOffset)) &&
                       (pass_tick < TickW'(GsSubOffset) + TickW'(col_q));
  assign gs_norm = tick_q == passes_len;
  assign gs_scale = tick_q == passes_len + TickW'(GsScaleOffset);
  // the next column may start before this one's vector is written, as its last product needs it last
  assign next_gap    = (TickW'(col_q) < TickW'(GsNextGap - 1)) ? TickW'(GsNextGap) - TickW'(col_q) : TickW'(1);
  assign gs_end      = (col_q == last_col) ? gs_scale :
                       (tick_q == passes_len + TickW'(GsScaleOffset) + next_gap - TickW'(1));

  // operation of this cycle
  always_comb begin
    op_o = OpIdle;
    unique case (state_q)
      SeqProd, SeqHProd: begin
        if (!tail_q) begin
          op_o.kind  = OpProd;
          op_o.ritz  = state_q == SeqHProd;
          op_o.first = row_q == '0;
          op_o.last  = row_q == last_row;
          op_o.row   = row_q;
          op_o.col   = col_q;
        end
      end
      SeqGs: begin
        op_o.col = col_q;
        if (gs_dot) begin
          op_o.kind  = OpDot;
          op_o.index = VectorIdxW'(pass_tick);
        end else if (gs_sub) begin
          op_o.kind  = OpSub;
          op_o.index = VectorIdxW'(pass_tick - TickW'(GsSubOffset));
          op_o.first = pass_tick == TickW'(GsSubOffset);
          op_o.last  = pass_tick == TickW'(GsSubOffset) + TickW'(col_q) - TickW'(1);
        end else if (gs_norm) begin
          op_o.kind = OpNorm;
        end else if (gs_scale) begin
          op_o.kind  = OpScale;
          op_o.first = 1'b1;
          op_o.last  = 1'b1;
        end
      end
      SeqHDot: begin
        if (!tail_q) begin
          op_o.kind  = OpHDot;
          op_o.col   = col_q;
          op_o.index = index_q;
        end
      end
      SeqRot: begin
        if (!tail_q) begin
          op_o.kind  = OpRot;
          op_o.col   = col_q;
          op_o.index = index_q;
          op_o.first = index_q == '0;
          op_o.last  = index_q == last_col;
        end
      end
      default: begin
      end
    endcase
  end

  assign work_load_o    = (state_q == SeqGs) && (tick_q == '0);
  assign work_col_o     = col_q;
  assign jacobi_start_o = state_q == SeqJacStart;
  assign state_o        = state_q;

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      iter_q  <= '0;
      col_q   <= '0;
      index_q <= '0;
      row_q   <= '0;
      tick_q  <= '0;
      tail_q  <= 1'b0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (start_i) begin
            state_q <= SeqLoad;
          end
        end
        SeqLoad: begin
          iter_q <= '0;
          col_q  <= '0;
          row_q  <= '0;
          tick_q <= '0;
          tail_q <= 1'b0;
          if (load_done_i) begin
            state_q <= SeqProd;
          end
        end
        SeqProd, SeqHProd: begin
          if (tail_q) begin
            tick_q <= tick_q + TickW'(1);
            if (tick_q == TickW'(HProdTail - 1)) begin
              tail_q  <= 1'b0;
              tick_q  <= '0;
              col_q   <= '0;
              index_q <= '0;
              state_q <= SeqHDot;
            end
          end else begin
            row_q <= row_q + LaneIdxW'(1);
            if (row_q == last_row) begin
              row_q <= '0;
              col_q <= col_q + VectorIdxW'(1);
              if (col_q == last_col) begin
                col_q  <= '0;
                tick_q <= '0;
                if (state_q == SeqProd) begin
                  state_q <= SeqGs;
                end else begin
                  tail_q <= 1'b1;
                end
              end
            end
          end
        end
        SeqGs: begin
          tick_q <= tick_q + TickW'(1);
          if (gs_end) begin
            tick_q <= '0;
            col_q  <= col_q + VectorIdxW'(1);
            if (col_q == last_col) begin
              col_q   <= '0;
              row_q   <= '0;
              iter_q  <= iter_q + ItersW'(1);
              state_q <= last_iter ? SeqHProd : SeqProd;
            end
          end
        end
        SeqHDot: begin
          if (tail_q) begin
            tick_q <= tick_q + TickW'(1);
            if (tick_q == TickW'(HDotTail - 1)) begin
              tail_q  <= 1'b0;
              state_q <= SeqJacStart;
            end
          end else begin
            index_q <= index_q + VectorIdxW'(1);
            if (index_q == col_q) begin
              index_q <= '0;
              col_q   <= col_q + VectorIdxW'(1);
              if (col_q == last_col) begin
                tail_q <= 1'b1;
                tick_q <= '0;
              end
            end
          end
        end
        SeqJacStart: begin
          state_q <= SeqJacobi;
        end
        SeqJacobi: begin
          col_q   <= '0;
          index_q <= '0;
          tail_q  <= 1'b0;
          if (jacobi_done_i) begin
            state_q <= SeqRot;
          end
        end
        SeqRot: begin
          if (tail_q) begin
            tick_q <= tick_q + TickW'(1);
            if (tick_q == TickW'(RotTail - 1)) begin
              tail_q  <= 1'b0;
              state_q <= SeqRows;
            end
          end else begin
            index_q <= index_q + VectorIdxW'(1);
            if (index_q == last_col) begin
              index_q <= '0;
              col_q   <= col_q + VectorIdxW'(1);
              if (col_q == last_col) begin
                tail_q <= 1'b1;
                tick_q <= '0;
              end
            end
          end
        end
        SeqRows: begin
          if (rows_done_i) begin
            state_q <= SeqRowsEnd;
          end
        end
        SeqRowsEnd: begin
          state_q <= SeqPublish;
        end
        SeqPublish: begin
          if (publish_done_i) begin
            state_q <= start_i ? SeqLoad : SeqIdle;
          end
        end
        default: begin
          state_q <= SeqIdle;
        end
      endcase
    end
  end

  `CFI_ASSERT_KNOWN(SeqStateKnown, state_q)
  `CFI_ASSERT(SeqStartWhenFree,
              start_i |-> (state_q == SeqIdle) || ((state_q == SeqPublish) && publish_done_i))
  `CFI_ASSERT(SeqLoadDoneInLoad, load_done_i |-> state_q == SeqLoad)
  `CFI_ASSERT(SeqRowsDoneInRows, rows_done_i |-> state_q == SeqRows)

endmodule
