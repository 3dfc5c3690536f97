module cfi_wr_formal
  import cfi_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               s_valid_i,
    input logic               token_sel_i,
    input logic               aborted_i,
    input logic [        6:0] gates_sel_i,
    input logic [        3:0] line_sel_i,
    input logic [       15:4] base_sel_i,
    input logic [       11:4] pitch_sel_i,
    input logic [RecordW-1:0] record_i,
    input logic               awready_i,
    input logic               wready_i,
    input logic               bvalid_i,
    input logic [        1:0] bresp_i
);

  localparam int unsigned AddrW = 16;
  localparam int unsigned CountW = 8;
  localparam logic [3:0] Id = 4'd0;

  logic init_q = 1'b1;

  cfi_rec_beat_t s_beat;
  logic s_ready;
  logic awvalid;
  logic [3:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic bready;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // line framing: a token or a line of gates_sel_i gates, 1 to 127
  logic in_line_q;
  logic [GateW-1:0] gate_q;
  logic [GateW-1:0] gates_q;
  logic in_take;
  logic [GateW-1:0] gates;

  assign gates   = in_line_q ? gates_q : GateW'(gates_sel_i);
  assign in_take = s_valid_i && s_ready;

  always_comb begin
    assume (gates_sel_i != '0);
  end

  always_comb begin
    s_beat = '0;
    s_beat.mark.token = !in_line_q && token_sel_i;
    s_beat.mark.first_gate = !in_line_q && !token_sel_i;
    s_beat.mark.last_gate = !s_beat.mark.token && (gate_q + 1'b1 == gates);
    s_beat.line = LineW'(line_sel_i);
    s_beat.ctx.aborted = aborted_i;
    s_beat.ctx.cfg.gates = gates;
    s_beat.ctx.cfg.grid_base = AddrMaxW'({base_sel_i, 4'b0000});
    s_beat.ctx.cfg.line_pitch = PitchW'({pitch_sel_i, 4'b0000});
    s_beat.record = record_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_line_q <= 1'b0;
      gate_q <= '0;
      gates_q <= '0;
    end else if (in_take && !s_beat.mark.token) begin
      in_line_q <= !s_beat.mark.last_gate;
      gate_q <= s_beat.mark.last_gate ? '0 : gate_q + 1'b1;
      gates_q <= gates;
    end
  end

  // memory: B only for a burst whose AW and last W beat were taken, held until taken
  logic [CountW-1:0] aw_count_q;
  logic [CountW-1:0] w_count_q;
  logic [CountW-1:0] b_count_q;
  logic bvalid_q;
  logic bready_q;
  logic aw_take;
  logic w_take;
  logic b_take;

  assign aw_take = awvalid && awready_i;
  assign w_take  = wvalid && wready_i;
  assign b_take  = bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      bvalid_q   <= 1'b0;
      bready_q   <= 1'b0;
    end else begin
      aw_count_q <= aw_count_q + CountW'(aw_take);
      w_count_q  <= w_count_q + CountW'(w_take && wlast);
      b_count_q  <= b_count_q + CountW'(b_take);
      bvalid_q   <= bvalid_i;
      bready_q   <= bready;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!bvalid_i || ((aw_count_q != b_count_q) && (w_count_q != b_count_q)));
      assume (!(bvalid_q && !bready_q) || bvalid_i);
    end
  end

  cfi_axi_writer #(
      .AxiAddrW(AddrW),
      .AxiIdW  (4),
      .AxiId   (Id)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (s_valid_i),
      .s_ready_o      (s_ready),
      .s_beat_i       (s_beat),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awlock_o (),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_awqos_o  (),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (Id),
      .m_axi_bresp_i  (bresp_i),
      .frame_done_o   (),
      .frame_aborted_o(),
      .axi_error_o    ()
  );

  // the memory's counts are the writer's own, which closes the induction
  FormalCountsMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((aw_count_q == u_writer.aw_accepted_q) && (b_count_q == u_writer.b_count_q)
                    && (w_count_q == u_writer.w_bursts_q)));

`ifdef CFI_FORMAL_ORDER
  // the k-th W burst has as many beats as the k-th AW says, with WLAST on its last beat only
  // a register that is never written holds its free initial value, the burst index chosen
  logic [CountW-1:0] pick_burst;
  logic aw_known_q;
  logic [7:0] aw_len_q;
  logic w_done_q;
  logic [7:0] w_beats_q;
  logic w_picked;

  assign w_picked = w_count_q == pick_burst;

  always_ff @(posedge clk_i) begin
    pick_burst <= pick_burst;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_known_q <= 1'b0;
      aw_len_q   <= '0;
      w_done_q   <= 1'b0;
      w_beats_q  <= '0;
    end else begin
      if (aw_take && (aw_count_q == pick_burst)) begin
        aw_known_q <= 1'b1;
        aw_len_q   <= awlen;
      end
      if (w_take && w_picked) begin
        w_beats_q <= w_beats_q + 1'b1;
        w_done_q  <= wlast;
      end
    end
  end

  // the window of bursts in flight stays far below the counter range
  FormalBurstWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((CountW'(aw_count_q - b_count_q) <= CountW'(16))
                    && (CountW'(w_count_q - b_count_q) <= CountW'(16))));
  FormalBurstBeats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(aw_known_q && w_take && w_picked)
                    || (wlast == (w_beats_q == aw_len_q))));
  FormalBurstNotLong :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(aw_known_q && w_picked) || (w_beats_q <= aw_len_q)));
  FormalBurstDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(w_done_q && aw_take && (aw_count_q == pick_burst))
                    || (awlen + 1'b1 == w_beats_q)));
`endif

`ifdef CFI_FORMAL_DATA
  // records leave in strobed W lanes in input order, each once, tracked for one chosen index
  logic [CountW-1:0] pick_record;
  logic [CountW-1:0] in_count_q;
  logic [CountW-1:0] out_count_q;
  logic [RecordW-1:0] picked_q;
  logic [2:0] lanes;
  logic lanes_ok;
  logic [CountW-1:0] pending;

  assign pending = in_count_q - out_count_q;

  always_comb begin
    lanes = '0;
    lanes_ok = 1'b1;
    for (int r = 0; r < RecordsPerBeat; r++) begin
      if (wstrb[r*4]) begin
        lanes = lanes + 1'b1;
        if ((out_count_q + CountW'(r) == pick_record)
            && (wdata[r*RecordW+:RecordW] != picked_q)) begin
          lanes_ok = 1'b0;
        end
      end
      if (wstrb[r*4+:4] != {4{wstrb[r*4]}} || (r > 0 && wstrb[r*4] && !wstrb[r*4-4])) begin
        lanes_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (in_take && !s_beat.mark.token) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (w_take) begin
        out_count_q <= out_count_q + CountW'(lanes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_record <= pick_record;
    if (in_take && !s_beat.mark.token && (in_count_q == pick_record)) begin
      picked_q <= record_i;
    end
  end

  FormalRecordsInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending <= CountW'(160)));
  FormalLanesAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_take || (CountW'(lanes) <= pending)));
  FormalRecordInLane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_take || lanes_ok));
`endif

endmodule
