module cfi_ecf_ctrl_formal
  import cfi_ecf_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [  ApbAddrW-1:0] paddr_i,
    input logic [  ApbDataW-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [           2:0] pprot_i,
    input logic                  s_axis_tvalid_i,
    input logic [  TuserInW-1:0] s_axis_tuser_i,
    input logic [           1:0] write_ready_i,
    input logic                  block_done_i,
    input logic                  saturated_i,
    input logic                  start_release_i,
    input logic                  start_release_page_i,
    input logic                  start_read_i,
    input logic [StartAddrW-1:0] start_addr_i
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned HeldMax = 6;

  logic init_q = 1'b1;
  logic setup_q;
  logic [ApbAddrW-1:0] setup_addr_q;
  logic setup_write_q;

  logic pready;
  logic pslverr;
  logic enable;
  cfi_ecf_cfg_t active_cfg;
  cfi_ecf_cfg_t pending_cfg;
  logic commit_pending;
  logic commit_apply;
  logic block_open;
  logic block_accepted;
  logic block_dropped;
  logic stray_beat;
  logic page_hold;
  logic page_hold_page;
  logic page_drop;
  logic page_drop_page;
  logic s_axis_tready;
  logic desc_valid;
  cfi_ecf_desc_t desc;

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

  // apb protocol: an access phase follows its setup phase with the same address and direction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      setup_addr_q <= '0;
      setup_write_q <= 1'b0;
    end else begin
      setup_q <= psel_i && !penable_i;
      setup_addr_q <= paddr_i;
      setup_write_q <= pwrite_i;
    end
  end

  always_comb begin
    assume (!penable_i || psel_i);
    assume (setup_q == (psel_i && penable_i));
    if (setup_q) begin
      assume (paddr_i == setup_addr_q);
      assume (pwrite_i == setup_write_q);
    end
  end

  // blocks complete and not yet released by the solver, per start page
  logic [HeldW-1:0] complete_q[Pages];
  logic [31:0] complete_total;

  assign complete_total = 32'(complete_q[0]) + 32'(complete_q[1]) + 32'(desc_valid);

  always_comb begin
    if (start_release_i) begin
      assume (complete_q[start_release_page_i] != '0);
    end
    if (s_axis_tuser_i[TuserBlockBit]) begin
      assume (complete_total < HeldMax);
    end
  end

  for (genvar p = 0; p < Pages; p++) begin : gen_complete
    logic pushed;
    logic released;

    assign pushed   = desc_valid && (desc.cfg.start_page == 1'(p));
    assign released = start_release_i && (start_release_page_i == 1'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        complete_q[p] <= '0;
      end else begin
        complete_q[p] <= complete_q[p] + HeldW'(pushed) - HeldW'(released);
      end
    end
  end

  cfi_ecf_ingest u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  ('0),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .enable_i        (enable),
      .active_cfg_i    (active_cfg),
      .pending_cfg_i   (pending_cfg),
      .commit_pending_i(commit_pending),
      .commit_apply_o  (commit_apply),
      .block_open_o    (block_open),
      .block_accepted_o(block_accepted),
      .block_dropped_o (block_dropped),
      .stray_beat_o    (stray_beat),
      .page_hold_o     (page_hold),
      .page_hold_page_o(page_hold_page),
      .page_drop_o     (page_drop),
      .page_drop_page_o(page_drop_page),
      .write_o         (),
      .write_addr_o    (),
      .write_data_o    (),
      .write_release_o (),
      .write_ready_i   (write_ready_i),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (1'b1),
      .desc_o          (desc)
  );

  cfi_ecf_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .irq_done_o          (),
      .irq_error_o         (),
      .enable_o            (enable),
      .active_cfg_o        (active_cfg),
      .pending_cfg_o       (pending_cfg),
      .commit_pending_o    (commit_pending),
      .commit_apply_i      (commit_apply),
      .block_open_i        (block_open),
      .block_accepted_i    (block_accepted),
      .block_dropped_i     (block_dropped),
      .stray_beat_i        (stray_beat),
      .block_done_i        (block_done_i),
      .saturated_i         (saturated_i),
      .page_hold_i         (page_hold),
      .page_hold_page_i    (page_hold_page),
      .page_drop_i         (page_drop),
      .page_drop_page_i    (page_drop_page),
      .start_release_i     (start_release_i),
      .start_release_page_i(start_release_page_i),
      .start_read_i        (start_read_i),
      .start_addr_i        (start_addr_i),
      .start_grant_o       (),
      .start_data_o        (),
      .status_valid_i      (1'b0),
      .status_i            ('0),
      .ritz_i              ('0),
      .warm_valid_i        (1'b0)
  );

  // page use at the ports: a block holds its start page from the edge that accepts its block start,
  // a dropped block up to the edge after the one that accepts the dropping beat, and a complete block
  // up to the edge of its release
  logic block_start;
  logic start_page;
  logic window_write;
  logic window_page;
  logic [HeldW-1:0] held_q[Pages];
  logic [Pages-1:0] held;
  logic [Pages-1:0] named;
  logic [Pages-1:0] dropped_q;

  assign block_start  = s_axis_tvalid_i && s_axis_tready && enable && s_axis_tuser_i[TuserBlockBit];
  assign start_page   = commit_pending ? pending_cfg.start_page : active_cfg.start_page;
  assign window_write = psel_i && penable_i && pready && pwrite_i && paddr_i[ApbAddrW-1];
  assign window_page  = paddr_i[ApbAddrW-2];

  for (genvar p = 0; p < Pages; p++) begin : gen_held
    logic captured;
    logic dropped;
    logic released;

    assign captured = block_start && (start_page == 1'(p));
    assign dropped = page_drop && (page_drop_page == 1'(p));
    assign released = start_release_i && (start_release_page_i == 1'(p));
    assign held[p] = (held_q[p] != '0) || captured;
    assign named[p] = enable && ((active_cfg.start_page == 1'(p)) || (pending_cfg.start_page == 1'(p)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[p] <= '0;
        dropped_q[p] <= 1'b0;
      end else begin
        held_q[p] <= held_q[p] + HeldW'(captured) - HeldW'(dropped) - HeldW'(released);
        dropped_q[p] <= dropped;
      end
    end
  end

  // the ingest drops a block on an accepted beat, or in the first cycle that ENABLE reads 0, and tells
  // the control on the next edge
  logic drop_beat_q;
  logic drop_beat_page_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_beat_q <= 1'b0;
      drop_beat_page_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      drop_beat_q <= u_ingest.drop;
      drop_beat_page_q <= u_ingest.cfg_q.start_page;
      enable_q <= enable;
    end
  end

  FormalDropCause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.drop || (enable && s_axis_tvalid_i && s_axis_tready) || (!enable && enable_q)));

  FormalDropOneEdgeLater :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((page_drop == drop_beat_q) && (!page_drop || (page_drop_page == drop_beat_page_q))));

  // a window write to a page a block holds is refused, whatever else happens on that edge
  FormalHeldRefused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(window_write && held[window_page]) || pslverr));

  // a window write to a page that no block holds and no set names goes through
  FormalFreeWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(window_write && !held[window_page] && !named[window_page]) || !pslverr));

  // the races by name
  FormalWriteAtBlockStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(window_write && block_start && (start_page == window_page)) || pslverr));
  FormalWriteAtRelease :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(window_write && start_release_i && (start_release_page_i == window_page)) || pslverr));
  FormalWriteAfterDropBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(window_write && page_drop && (page_drop_page == window_page)) || pslverr));

  // invariants that close the induction: the control's hold count lags the port rule by the ingest's
  // hold register, and every held block is open, complete or being dropped
  logic open_page;
  logic [31:0] blocks_held;

  assign open_page = u_ingest.cfg_q.start_page;
  assign blocks_held = 32'(complete_q[0]) + 32'(complete_q[1]) + 32'(u_ingest.open_q) + 32'(desc_valid);

  FormalBlocksBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (blocks_held <= HeldMax));

  for (genvar p = 0; p < Pages; p++) begin : gen_invariant
    logic [31:0] control_count;
    logic [31:0] port_count;

    assign control_count = 32'(u_ctrl.hold_count_q[p]) + 32'(page_hold && (page_hold_page == 1'(p)));
    assign port_count = 32'(complete_q[p]) + 32'(u_ingest.open_q && (open_page == 1'(p)))
                        + 32'(desc_valid && (desc.cfg.start_page == 1'(p)))
                        + 32'(page_drop && (page_drop_page == 1'(p)));

    FormalControlCount :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (control_count == 32'(held_q[p])));
    FormalPortCount :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (port_count == 32'(held_q[p])));
  end

  // the page is free for a write two edges after the dropping beat
  FormalFreeAfterDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && !pslverr && dropped_q[window_page]));
  FormalRefusedAfterDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && pslverr && page_drop && (page_drop_page == window_page) && !named[window_page]));
  FormalRefusedAtStart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (window_write && block_start && (start_page == window_page)));

endmodule
