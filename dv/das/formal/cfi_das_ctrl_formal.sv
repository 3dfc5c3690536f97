module cfi_das_ctrl_formal
  import cfi_das_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    input logic [         2:0] pprot_i,
    input logic                firing_start_i,
    input logic                firing_complete_i,
    input logic                firing_drop_i,
    input logic                stray_beat_i,
    input logic                firing_done_i,
    input logic                firing_done_page_i,
    input logic                saturated_i,
    input logic [ApbDataW-1:0] line_rdata_i
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned HeldMax = 6;

  logic init_q = 1'b1;
  logic held_q;
  logic [ApbAddrW-1:0] addr_q;
  logic write_q;
  logic [ApbDataW-1:0] wdata_q;
  logic [3:0] strb_q;

  logic pready;
  logic pslverr;
  logic enable;
  cfi_das_cfg_t active_cfg;
  cfi_das_cfg_t pending_cfg;
  logic commit_pending;
  logic commit_apply;
  logic start_page;
  logic drop_page;
  logic firing_cut;
  logic line_req;
  cfi_das_line_access_t line_access;
  logic line_ack_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

`ifdef CFI_FORMAL_FREE_START
  // no reset, so every register starts from any value and a counter can start at its limit
  always_comb begin
    assume (rst_ni);
    if (init_q) begin
      assume (!psel_i);
    end
  end
`else
  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end
`endif

  // apb protocol: the access phase follows its setup phase and is held until PREADY, with the
  // address, direction, data and strobes of the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else begin
      held_q  <= psel_i && (!penable_i || !pready);
      addr_q  <= paddr_i;
      write_q <= pwrite_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
    end
  end

  always_comb begin
    assume (!penable_i || psel_i);
    assume (held_q == (psel_i && penable_i));
    if (held_q) begin
      assume (paddr_i == addr_q);
      assume (pwrite_i == write_q);
      assume (pwdata_i == wdata_q);
      assume (pstrb_i == strb_q);
    end
  end

  // the line generator answers one cycle after every request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_ack_q <= 1'b0;
    end else begin
      line_ack_q <= line_req;
    end
  end

  // firings as the ingest and output report them: one open firing, complete firings per page, a
  // firing start while one is open cuts that one short, and a drop names the firing started in the
  // same cycle (its first line) or else the open one (ENABLE cleared)
  logic open_q;
  logic open_page_q;
  logic [HeldW-1:0] complete_q[Pages];
  logic [Pages-1:0] dropped_q;
  logic [Pages-1:0] cut_q;
  logic [Pages-1:0] released_q;
  logic [31:0] firings_held;
  logic open_next;

  assign start_page = commit_pending ? pending_cfg.page : active_cfg.page;
  assign commit_apply = firing_start_i && commit_pending;
  assign drop_page = firing_start_i ? start_page : open_page_q;
  assign firing_cut = firing_start_i && open_q;
  assign firings_held = 32'(complete_q[0]) + 32'(complete_q[1]) + 32'(open_q);

  always_comb begin
    if (firing_start_i) begin
      assume (enable);
      assume (firings_held < HeldMax);
    end
    if (firing_drop_i && !firing_start_i) begin
      assume (open_q && !enable);
    end
    if (firing_complete_i) begin
      assume (open_q && !firing_start_i && !firing_drop_i);
    end
    if (firing_done_i) begin
      assume (complete_q[firing_done_page_i] != '0);
    end
  end

  assign open_next = firing_start_i ? !firing_drop_i
                                    : open_q && !firing_complete_i && !firing_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_page_q <= 1'b0;
    end else begin
      open_q <= open_next;
      if (firing_start_i) begin
        open_page_q <= start_page;
      end
    end
  end

  for (genvar p = 0; p < Pages; p++) begin : gen_complete
    logic completed;
    logic done;

    assign completed = firing_complete_i && (open_page_q == 1'(p));
    assign done = firing_done_i && (firing_done_page_i == 1'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        complete_q[p] <= '0;
        dropped_q[p]  <= 1'b0;
        cut_q[p]      <= 1'b0;
        released_q[p] <= 1'b0;
      end else begin
        complete_q[p] <= complete_q[p] + HeldW'(completed) - HeldW'(done);
        dropped_q[p]  <= firing_drop_i && (drop_page == 1'(p));
        cut_q[p]      <= firing_cut && (open_page_q == 1'(p));
        released_q[p] <= dropped_q[p] || cut_q[p];
      end
    end
  end

  cfi_das_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .irq_done_o         (),
      .irq_error_o        (),
      .enable_o           (enable),
      .active_cfg_o       (active_cfg),
      .pending_cfg_o      (pending_cfg),
      .commit_pending_o   (commit_pending),
      .commit_apply_i     (commit_apply),
      .firing_open_i      (open_q),
      .firing_start_i     (firing_start_i),
      .firing_start_page_i(start_page),
      .firing_complete_i  (firing_complete_i),
      .firing_drop_i      (firing_drop_i),
      .firing_drop_page_i (drop_page),
      .firing_cut_i       (firing_cut),
      .firing_cut_page_i  (open_page_q),
      .stray_beat_i       (stray_beat_i),
      .firing_done_i      (firing_done_i),
      .firing_done_page_i (firing_done_page_i),
      .saturated_i        (saturated_i),
      .line_req_o         (line_req),
      .line_access_o      (line_access),
      .line_ack_i         (line_ack_q),
      .line_rdata_i       (line_rdata_i),
      .positions_o        (),
      .window_o           ()
  );

  // the page rule from the firings themselves: a page is held by the open firing, by a complete
  // firing up to the edge of its last sample, and by a dropped firing through the next edge
  logic window_write;
  logic window_page;
  logic line_write;

  assign window_write = psel_i && penable_i && pready && pwrite_i
                        && (paddr_i[ApbAddrW-1:11] == RegPositionBase[ApbAddrW-1:11])
                        && (paddr_i[3:2] != 2'd3);
  assign window_page = paddr_i[10];
  assign line_write = line_req && line_access.write;

  for (genvar p = 0; p < Pages; p++) begin : gen_rule
    logic held;
    logic [31:0] firing_count;
    logic refused_ok;
    logic line_ok;

    assign firing_count = 32'(open_q && (open_page_q == 1'(p))) + 32'(complete_q[p])
                          + 32'(dropped_q[p]) + 32'(cut_q[p]);
    assign held = (firing_count != 0) || (firing_start_i && (start_page == 1'(p)));
    assign refused_ok = !(window_write && (window_page == 1'(p)) && held) || pslverr;
    assign line_ok = !(line_write && (line_access.page == 1'(p)) && held);

    FormalHeldPositionRefused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (refused_ok));
    FormalHeldLineRefused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (line_ok));

    // the unit's count is the number of firings that hold the page
    FormalHoldCount :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(u_ctrl.hold_count_q[p]) == firing_count));
  end

  // keeps the firing counts in range for the induction
  FormalFiringsBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (firings_held <= HeldMax));

  // the open firing lets ENABLE fall, so its page may be free of every set while it is held
  FormalHeldAfterDisable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && pslverr && !enable && open_q && (window_page == open_page_q)));
  FormalWriteAfterDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && !pslverr && released_q[window_page]));
  FormalCutAndDropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (firing_cut && firing_drop_i && (open_page_q != start_page)));
  FormalRefusedOnEdgeAfterDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && pslverr && !enable && dropped_q[window_page]));

  logic unused_flight;
  assign unused_flight = ^{u_ctrl.flight_q};

endmodule
