`include "cfi_assert.svh"

module cfi_das_ctrl
  import cfi_das_pkg::*;
(
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                psel_i,
    input  logic                                                                penable_i,
    input  logic                                                                pwrite_i,
    input  logic                 [ApbAddrW-1:0]                                 paddr_i,
    input  logic                 [ApbDataW-1:0]                                 pwdata_i,
    input  logic                 [         3:0]                                 pstrb_i,
    input  logic                 [         2:0]                                 pprot_i,
    output logic                 [ApbDataW-1:0]                                 prdata_o,
    output logic                                                                pready_o,
    output logic                                                                pslverr_o,
    output logic                                                                irq_done_o,
    output logic                                                                irq_error_o,
    output logic                                                                enable_o,
    output cfi_das_cfg_t                                                        active_cfg_o,
    output cfi_das_cfg_t                                                        pending_cfg_o,
    output logic                                                                commit_pending_o,
    input  logic                                                                commit_apply_i,
    input  logic                                                                firing_open_i,
    input  logic                                                                firing_start_i,
    input  logic                                                                firing_start_page_i,
    input  logic                                                                firing_complete_i,
    input  logic                                                                firing_drop_i,
    input  logic                                                                firing_drop_page_i,
    input  logic                                                                firing_cut_i,
    input  logic                                                                firing_cut_page_i,
    input  logic                                                                stray_beat_i,
    input  logic                                                                firing_done_i,
    input  logic                                                                firing_done_page_i,
    input  logic                                                                saturated_i,
    output logic                                                                line_req_o,
    output cfi_das_line_access_t                                                line_access_o,
    input  logic                                                                line_ack_i,
    input  logic                 [ApbDataW-1:0]                                 line_rdata_i,
    output cfi_das_pos_t         [   Pages-1:0][  ChannelsMax-1:0]              positions_o,
    output logic                 [   Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_o
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned FlightW = PageHoldW;
  localparam int unsigned WaitW = 2;
  localparam int unsigned CoordIdxW = 2;
  localparam int unsigned Coords = 3;
  localparam int unsigned WindowAddrW = 6;

  // window decode, from the strides of the register map
  localparam int unsigned PositionPageBit = $clog2(RegPositionPageStride);
  localparam int unsigned PositionChannelLsb = $clog2(RegPositionStride);
  localparam int unsigned PositionSpanLsb = PositionPageBit + 1;
  localparam int unsigned WindowPageBit = $clog2(RegWindowPageStride);
  localparam int unsigned WindowSpanLsb = WindowPageBit + 1;
  localparam int unsigned LineEntryLsb = $clog2(RegLineStride);
  localparam int unsigned LineSpanLsb = ApbAddrW - 1;

  typedef enum logic [1:0] {
    CountDone = 2'd0,
    CountDropped = 2'd1,
    CountStray = 2'd2,
    CountSaturated = 2'd3
  } cfi_das_counter_e;

  localparam int unsigned NumCounters = 4;
  localparam int unsigned AmountW = 2;

  function automatic logic [ApbDataW-1:0] strobe_merge(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [StrbW-1:0] strb);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrbW; b++) begin
      merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // alpha, the shift, the page and the mask take any value
  function automatic logic cfg_legal(cfi_das_cfg_t cfg);
    logic ranges;
    logic unused_fields;
    ranges = (cfg.channels[1:0] == 2'b00)
          && (cfg.channels >= ChannelsW'(ChannelsMin)) && (cfg.channels <= ChannelsW'(ChannelsMax))
          && (cfg.samples >= SamplesW'(SamplesMin)) && (cfg.samples <= SamplesW'(SamplesMax))
          && (cfg.lines >= LinesW'(LinesMin)) && (cfg.lines <= LinesW'(LinesMax))
          && (cfg.depth >= DepthW'(DepthMin)) && (cfg.depth <= DepthW'(DepthMax))
          && (cfg.rho <= RhoMax)
          && (cfg.half_width_min >= HalfWidthMin);
    unused_fields = ^{cfg.alpha, cfg.shift, cfg.page, cfg.mask};
    return ranges;
  endfunction

  // apb access
  logic ready_q;
  logic phase;
  logic access;
  logic write;
  logic read;
  logic [WaitW-1:0] wait_q;
  logic [ApbAddrW-1:2] word_q;
  logic [ApbAddrW-1:0] reg_addr;

  assign reg_addr = {word_q, 2'b00};
  assign phase = psel_i && penable_i && ready_q;

  // the access phase decodes a registered address. it loads in every cycle with PSEL outside an
  // access phase, so an access phase held across the end of reset still completes to its own address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      word_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      if (psel_i && !phase) begin
        word_q <= paddr_i[ApbAddrW-1:2];
      end
    end
  end

  // window decode
  logic position_hit;
  logic position_mapped;
  logic position_page;
  logic [ChannelIdxW-1:0] position_channel;
  logic [CoordIdxW-1:0] position_coord;
  logic window_hit;
  logic window_mapped;
  logic window_page;
  logic [WindowAddrW-1:0] window_entry;
  logic line_hit;
  logic line_mapped;
  logic [LineAddrW-1:0] line_entry;
  logic [LineFieldIdxW-1:0] line_field;

  assign position_hit = (reg_addr[ApbAddrW-1:PositionSpanLsb]
                         == RegPositionBase[ApbAddrW-1:PositionSpanLsb]);
  assign position_page = reg_addr[PositionPageBit];
  assign position_channel = reg_addr[PositionChannelLsb+:ChannelIdxW];
  assign position_coord = reg_addr[2+:CoordIdxW];
  assign position_mapped = position_hit && (position_coord < CoordIdxW'(Coords));

  assign window_hit = (reg_addr[ApbAddrW-1:WindowSpanLsb] == RegWindowBase[ApbAddrW-1:WindowSpanLsb]);
  assign window_page = reg_addr[WindowPageBit];
  assign window_entry = reg_addr[2+:WindowAddrW];
  assign window_mapped = window_hit && (window_entry < WindowAddrW'(WindowEntries));

  assign line_hit = reg_addr[LineSpanLsb];
  assign line_entry = reg_addr[LineEntryLsb+:LineAddrW];
  assign line_field = reg_addr[2+:LineFieldIdxW];
  assign line_mapped = line_hit && (line_field < LineFieldIdxW'(LineFields));

  // line table accesses wait two cycles, the line generator's ram is reached in the second
  logic line_phase;
  logic line_issue;
  logic line_refused_q;

  assign line_phase = phase && line_hit;
  assign line_issue = line_phase && (wait_q == WaitW'(LineWaitStates - 1));
  assign access = phase && (!line_hit || (wait_q == WaitW'(LineWaitStates)));
  assign write = access && pwrite_i;
  assign read = access && !pwrite_i;

  // PREADY comes from a flop, so no path runs from the port's inputs to it. The hold is loaded with
  // the address of the setup phase and kept to the second cycle of a line table access.
  logic hold_q;
  logic hold_d;

  assign hold_d = (psel_i && !phase && paddr_i[LineSpanLsb])
                  || (line_phase && (wait_q < WaitW'(LineWaitStates - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
      if (line_phase && !access) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // register state
  cfi_das_cfg_t shadow_q;
  cfi_das_cfg_t shadow_d;
  cfi_das_cfg_t active_q;
  logic enable_q;
  logic enable_d;
  logic control_write;
  logic enable_write;
  logic pending_q;
  logic pending_d;
  logic legal_q;
  logic stale_q;
  logic shadow_write;
  logic commit_request;
  logic commit_refused;
  logic apply;
  logic refuse;
  logic line_page_q;
  logic stop_armed_q;
  logic stop_armed_d;
  logic stopped;
  logic busy;
  logic [FlightW-1:0] flight_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_status_d;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_enable_d;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [CounterW-1:0] counter_q[NumCounters];
  logic [AmountW-1:0] counter_amount[NumCounters];
  logic [NumCounters-1:0] counter_clear;
  logic [PageHoldW-1:0] hold_count_q[Pages];
  logic [Pages-1:0] named;
  logic [Pages-1:0] page_in_use;

  // register read image
  logic [ApbDataW-1:0] reg_image;
  logic reg_hit;
  logic [ApbDataW-1:0] merged;

  always_comb begin
    reg_image = '0;
    reg_hit   = 1'b1;
    case (reg_addr)
      RegId: reg_image = BlockId;
      RegControl: begin
        reg_image[CtrlEnableBit] = enable_q;
        reg_image[CtrlCommitBit] = pending_q;
      end
      RegStatus: begin
        reg_image[StatusEnabledBit] = enable_q;
        reg_image[StatusCommitBit] = pending_q;
        reg_image[StatusFiringOpenBit] = firing_open_i;
        reg_image[StatusPageLsb+:Pages] = page_in_use;
        reg_image[StatusBusyBit] = busy;
      end
      RegIrqStatus: reg_image[IrqW-1:0] = irq_status_q;
      RegIrqEnable: reg_image[IrqW-1:0] = irq_enable_q;
      RegChannels: reg_image[ChannelsW-1:0] = shadow_q.channels;
      RegSamples: reg_image[SamplesW-1:0] = shadow_q.samples;
      RegLines: reg_image[LinesW-1:0] = shadow_q.lines;
      RegDepth: reg_image[DepthW-1:0] = shadow_q.depth;
      RegRho: reg_image[RhoW-1:0] = shadow_q.rho;
      RegAlpha: reg_image[AlphaW-1:0] = shadow_q.alpha;
      RegHalfWidth: reg_image[HalfWidthW-1:0] = shadow_q.half_width_min;
      RegShift: reg_image[ShiftW-1:0] = shadow_q.shift;
      RegPage: reg_image[0] = shadow_q.page;
      RegMaskLo: reg_image = shadow_q.mask[ApbDataW-1:0];
      RegMaskHi: reg_image = shadow_q.mask[ChannelsMax-1:ApbDataW];
      RegFiringsDone: reg_image = counter_q[CountDone];
      RegFiringsDropped: reg_image = counter_q[CountDropped];
      RegStrayBeats: reg_image = counter_q[CountStray];
      RegSaturated: reg_image = counter_q[CountSaturated];
      RegLinePage: reg_image[0] = line_page_q;
      default: reg_hit = 1'b0;
    endcase
  end

  assign merged = strobe_merge(reg_image, pwdata_i, pstrb_i);

  // shadow writes
  always_comb begin
    shadow_d = shadow_q;
    shadow_write = 1'b0;
    if (write) begin
      shadow_write = 1'b1;
      case (reg_addr)
        RegChannels: shadow_d.channels = merged[ChannelsW-1:0];
        RegSamples: shadow_d.samples = merged[SamplesW-1:0];
        RegLines: shadow_d.lines = merged[LinesW-1:0];
        RegDepth: shadow_d.depth = merged[DepthW-1:0];
        RegRho: shadow_d.rho = merged[RhoW-1:0];
        RegAlpha: shadow_d.alpha = merged[AlphaW-1:0];
        RegHalfWidth: shadow_d.half_width_min = merged[HalfWidthW-1:0];
        RegShift: shadow_d.shift = merged[ShiftW-1:0];
        RegPage: shadow_d.page = merged[0];
        RegMaskLo: shadow_d.mask[ApbDataW-1:0] = merged;
        RegMaskHi: shadow_d.mask[ChannelsMax-1:ApbDataW] = merged;
        default: shadow_write = 1'b0;
      endcase
    end
  end

  // enable and commit
  assign control_write = write && (reg_addr == RegControl) && pstrb_i[0];
  assign commit_refused = control_write && pwdata_i[CtrlCommitBit] && !legal_q;
  assign enable_write = control_write && !commit_refused;
  assign commit_request = enable_write && pwdata_i[CtrlCommitBit];
  assign apply = pending_q && legal_q && !stale_q && (!enable_q || commit_apply_i);
  assign refuse = pending_q && !legal_q && !stale_q;

  always_comb begin
    enable_d = enable_q;
    if (enable_write) begin
      enable_d = pwdata_i[CtrlEnableBit];
    end

    pending_d = pending_q;
    if (apply || refuse) begin
      pending_d = 1'b0;
    end
    if (commit_request) begin
      pending_d = 1'b1;
    end
  end

  // the legal flag lags the shadow by one cycle, so no commit applies or is refused in the cycle
  // after a shadow write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= CfgReset;
      active_q <= CfgReset;
      enable_q <= 1'b0;
      pending_q <= 1'b0;
      legal_q <= 1'b1;
      stale_q <= 1'b0;
      line_page_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      if (apply) begin
        active_q <= shadow_q;
      end
      enable_q  <= enable_d;
      pending_q <= pending_d;
      legal_q   <= cfg_legal(shadow_q);
      stale_q   <= shadow_write;
      if (write && (reg_addr == RegLinePage)) begin
        line_page_q <= merged[0];
      end
    end
  end

  assign enable_o = enable_q;
  assign active_cfg_o = active_q;
  assign pending_cfg_o = shadow_q;
  assign commit_pending_o = pending_q && legal_q && !stale_q;

  // complete firings not yet sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (firing_complete_i != firing_done_i) begin
      flight_q <= firing_complete_i ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  assign busy = firing_open_i || (flight_q != '0);

  // stop after ENABLE is cleared, once the pipeline is empty
  assign stopped = stop_armed_q && !busy;

  always_comb begin
    stop_armed_d = stop_armed_q && !stopped;
    if (enable_write) begin
      stop_armed_d = !pwdata_i[CtrlEnableBit] && (enable_q || stop_armed_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_armed_q <= 1'b0;
    end else begin
      stop_armed_q <= stop_armed_d;
    end
  end

  // page use, a dropped or cut firing lets go of its page one edge late
  logic drop_q;
  logic drop_page_q;
  logic cut_q;
  logic cut_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      drop_page_q <= 1'b0;
      cut_q <= 1'b0;
      cut_page_q <= 1'b0;
    end else begin
      drop_q <= firing_drop_i;
      drop_page_q <= firing_drop_page_i;
      cut_q <= firing_cut_i;
      cut_page_q <= firing_cut_page_i;
    end
  end

  for (genvar p = 0; p < Pages; p++) begin : gen_page
    logic hold;
    logic done;
    logic drop;
    logic cut;
    logic [PageHoldW-1:0] count_d;

    assign hold = firing_start_i && (firing_start_page_i == 1'(p));
    assign done = firing_done_i && (firing_done_page_i == 1'(p));
    assign drop = drop_q && (drop_page_q == 1'(p));
    assign cut = cut_q && (cut_page_q == 1'(p));
    assign named[p] = enable_q && ((active_q.page == 1'(p))
                                   || (pending_q && (shadow_q.page == 1'(p))));
    assign page_in_use[p] = (hold_count_q[p] != '0) || named[p];
    assign count_d = hold_count_q[p] + PageHoldW'(hold) - PageHoldW'(done) - PageHoldW'(drop)
                     - PageHoldW'(cut);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_count_q[p] <= '0;
      end else begin
        hold_count_q[p] <= count_d;
      end
    end

    `CFI_ASSERT(HoldCountNoOverflow, hold |-> hold_count_q[p] != '1)
    `CFI_ASSERT(HoldCountNoUnderflow,
                32'(done) + 32'(drop) + 32'(cut) <= 32'(hold_count_q[p]) + 32'(hold))

`ifdef FORMAL
    FormalHoldNoOverflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!hold || (hold_count_q[p] != '1)));
    FormalHoldNoUnderflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (32'(done) + 32'(drop) + 32'(cut) <= 32'(hold_count_q[p]) + 32'(hold)));
`endif
  end

  // geometry windows, a write to a page in use is refused in its access phase
  logic position_write;
  logic window_write;
  logic geometry_refused;
  logic line_refused;
  logic [ApbDataW-1:0] position_rdata;
  logic [ApbDataW-1:0] window_rdata;

  assign geometry_refused = write && ((position_mapped && page_in_use[position_page])
                                      || (window_mapped && page_in_use[window_page]));
  assign position_write = write && position_mapped && !page_in_use[position_page];
  assign window_write = write && window_mapped && !page_in_use[window_page];

  cfi_das_ctrl_pages u_pages (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .position_write_i(position_write),
      .window_write_i  (window_write),
      .page_i          (position_hit ? position_page : window_page),
      .channel_i       (position_channel),
      .coord_i         (position_coord),
      .entry_i         (window_entry),
      .wdata_i         (pwdata_i),
      .strb_i          (pstrb_i),
      .position_rdata_o(position_rdata),
      .window_rdata_o  (window_rdata),
      .positions_o     (positions_o),
      .window_o        (window_o)
  );

  // line table window, decided in the cycle of the request and answered on the next
  assign line_refused = pwrite_i && page_in_use[line_page_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_refused_q <= 1'b0;
    end else if (line_issue) begin
      line_refused_q <= line_mapped && line_refused;
    end
  end

  assign line_req_o = line_issue && line_mapped && !line_refused;
  assign line_access_o.write = pwrite_i;
  assign line_access_o.page = line_page_q;
  assign line_access_o.entry = line_entry;
  assign line_access_o.field = line_field;
  assign line_access_o.wdata = pwdata_i;
  assign line_access_o.strb = pstrb_i;

  // interrupt status, an event wins over a clear of the same bit
  logic page_refused;

  assign page_refused = geometry_refused || (write && line_hit && line_refused_q);

  always_comb begin
    irq_set = '0;
    irq_set[IrqDone] = firing_done_i;
    irq_set[IrqStopped] = stopped;
    irq_set[IrqDropped] = firing_drop_i || firing_cut_i;
    irq_set[IrqSaturated] = saturated_i;
    irq_set[IrqConfig] = refuse || commit_refused;
    irq_set[IrqPage] = page_refused;

    irq_clear = '0;
    if (write && (reg_addr == RegIrqStatus) && pstrb_i[0]) begin
      irq_clear = pwdata_i[IrqW-1:0];
    end
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

    irq_enable_d = irq_enable_q;
    if (write && (reg_addr == RegIrqEnable)) begin
      irq_enable_d = merged[IrqW-1:0];
    end
  end

  logic irq_done_q;
  logic irq_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_done_q   <= 1'b0;
      irq_error_q  <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_done_q   <= |(irq_status_d & irq_enable_d & IrqDoneMask);
      irq_error_q  <= |(irq_status_d & irq_enable_d & IrqErrorMask);
    end
  end

  assign irq_done_o = irq_done_q;
  assign irq_error_o = irq_error_q;

  // counters, a clearing write takes effect before the event of the same cycle
  assign counter_amount[CountDone] = AmountW'(firing_done_i);
  assign counter_amount[CountDropped] = AmountW'(firing_drop_i) + AmountW'(firing_cut_i);
  assign counter_amount[CountStray] = AmountW'(stray_beat_i);
  assign counter_amount[CountSaturated] = AmountW'(saturated_i);

  assign counter_clear[CountDone] = write && (reg_addr == RegFiringsDone);
  assign counter_clear[CountDropped] = write && (reg_addr == RegFiringsDropped);
  assign counter_clear[CountStray] = write && (reg_addr == RegStrayBeats);
  assign counter_clear[CountSaturated] = write && (reg_addr == RegSaturated);

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    logic [CounterW-1:0] base;
    logic [  CounterW:0] sum;
    logic [CounterW-1:0] count_d;

    // two firings can drop on one edge, so the step is up to two and saturates
    assign base = counter_clear[c] ? '0 : counter_q[c];
    assign sum = {1'b0, base} + (CounterW + 1)'(counter_amount[c]);
    assign count_d = sum[CounterW] ? '1 : sum[CounterW-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else begin
        counter_q[c] <= count_d;
      end
    end

    `CFI_ASSERT_KNOWN(CounterEventKnown, counter_amount[c])
  end

  // apb response
  logic mapped;
  logic refused;
  logic [ApbDataW-1:0] read_data;

  assign mapped  = reg_hit || position_mapped || window_mapped || line_mapped;
  assign refused = commit_refused || geometry_refused || (line_hit && line_refused_q);

  always_comb begin
    read_data = reg_image;
    if (position_hit) begin
      read_data = position_rdata;
    end else if (window_hit) begin
      read_data = window_rdata;
    end else if (line_hit) begin
      read_data = line_mapped ? line_rdata_i : '0;
    end
  end

  assign pready_o  = ready_q && !hold_q;
  assign prdata_o  = (read && mapped) ? read_data : '0;
  assign pslverr_o = access && (!mapped || refused);

  logic unused_apb;
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // apb protocol
  `CFI_ASSERT_KNOWN(ApbSelectKnown, psel_i)
  `CFI_ASSERT(ApbControlKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `CFI_ASSERT(ApbWriteDataKnown, psel_i && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}))
  `CFI_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `CFI_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `CFI_ASSERT(ApbStableInAccess, psel_i && !penable_i |=> $stable({paddr_i, pwrite_i}))
  `CFI_ASSERT(ApbStableWriteData, psel_i && !penable_i && pwrite_i |=> $stable({pwdata_i, pstrb_i}))
  `CFI_ASSERT(ApbHeldWhileWaiting,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
              ({paddr_i, pwrite_i}))
  `CFI_ASSERT(ApbAccessEnds, access |=> !penable_i)
  `CFI_ASSERT(ApbReadyAfterReset, rst_ni && !pready_o |-> !$past(rst_ni) || line_phase)
  `CFI_ASSERT_KNOWN(ApbReadyKnown, pready_o)
  `CFI_ASSERT_KNOWN(ApbErrorKnown, pslverr_o)
  `CFI_ASSERT(ApbRegisterDataKnown, read && reg_hit |-> !$isunknown(prdata_o))
  `CFI_ASSERT(ApbDecodeAddress, phase |-> word_q == paddr_i[ApbAddrW-1:2])
  `CFI_ASSERT(CommitNotStale, control_write |-> !stale_q)

  // line table window: one request in the second cycle, its answer in the third
  `CFI_ASSERT(LineWaitBound, wait_q <= WaitW'(LineWaitStates))
  `CFI_ASSERT(ReadyEndsAccess, phase |-> pready_o == access)
  `CFI_ASSERT(LineRequestInAccess, line_req_o |-> line_phase && !access)
  `CFI_ASSERT(LineAckFollowsRequest, line_req_o |=> line_ack_i)
  `CFI_ASSERT(LineAckOnlyAfterRequest, line_ack_i |-> $past(line_req_o))
  `CFI_ASSERT(LineAckEndsAccess, line_ack_i |-> access && line_hit)
  `CFI_ASSERT(LineRequestKnown, line_req_o |-> !$isunknown(line_access_o))
  `CFI_ASSERT(LineWriteOnlyFreePage, line_req_o && pwrite_i |-> !page_in_use[line_page_q])

  // commit and configuration
  `CFI_ASSERT(ApplyOnlyWhenOffered, commit_apply_i |-> commit_pending_o && enable_q)
  `CFI_ASSERT(ApplyAtFiringStart, commit_apply_i |-> firing_start_i)
  `CFI_ASSERT(ApplyOnlyLegal, apply |-> cfg_legal(shadow_q))
  `CFI_ASSERT(ActiveAlwaysLegal, cfg_legal(active_q))
  `CFI_ASSERT(PendingAlwaysLegal, commit_pending_o |-> cfg_legal(pending_cfg_o))
  `CFI_ASSERT(RefuseOnlyIllegal, refuse |-> !cfg_legal(shadow_q))
  `CFI_ASSERT(RefusedCommitChangesNothing, commit_refused |=> enable_q == $past(enable_q))
  `CFI_ASSERT_KNOWN(EnableKnown, enable_o)
  `CFI_ASSERT_KNOWN(PendingKnown, commit_pending_o)
  `CFI_ASSERT_KNOWN(IrqKnown, {irq_done_o, irq_error_o})

  // unit events
  `CFI_ASSERT_KNOWN(UnitEventsKnown, {firing_open_i, firing_start_i, firing_complete_i,
                                      firing_drop_i, firing_cut_i, stray_beat_i, firing_done_i,
                                      saturated_i, commit_apply_i, line_ack_i})
  `CFI_ASSERT(StartPageKnown, firing_start_i |-> !$isunknown(firing_start_page_i))
  `CFI_ASSERT(DropPageKnown, firing_drop_i |-> !$isunknown(firing_drop_page_i))
  `CFI_ASSERT(CutPageKnown, firing_cut_i |-> !$isunknown(firing_cut_page_i))
  `CFI_ASSERT(CutOnlyAtStart, firing_cut_i |-> firing_start_i)
  `CFI_ASSERT(CutWhileOpen, firing_cut_i |-> firing_open_i)
  `CFI_ASSERT(DonePageKnown, firing_done_i |-> !$isunknown(firing_done_page_i))
  `CFI_ASSERT(StartWhileEnabled, firing_start_i |-> enable_q)
  `CFI_ASSERT(StartPageNamed, firing_start_i |-> named[firing_start_page_i])
  `CFI_ASSERT(
      StartPageCaptured,
      firing_start_i |-> firing_start_page_i == (commit_pending_o ? shadow_q.page : active_q.page))
  `CFI_ASSERT(CompleteNotWithStart, firing_complete_i |-> !firing_start_i)
  `CFI_ASSERT(FlightNoOverflow, firing_complete_i && !firing_done_i |-> flight_q != '1)
  `CFI_ASSERT(FlightNoUnderflow, firing_done_i && !firing_complete_i |-> flight_q != '0)
  `CFI_ASSERT(StoppedOnlyDisabled, stopped |-> !enable_q)
  `CFI_ASSERT(
      IrqFromStatus,
      {irq_done_o, irq_error_o} == {|(irq_status_q & irq_enable_q & IrqDoneMask), |(irq_status_q & irq_enable_q & IrqErrorMask)})

  // page windows
  `CFI_ASSERT(PositionWriteOnlyFreePage, position_write |-> !page_in_use[position_page])
  `CFI_ASSERT(WindowWriteOnlyFreePage, window_write |-> !page_in_use[window_page])

  `CFI_COVER(CoverApplyAtFiringStart, apply && commit_apply_i)
  `CFI_COVER(CoverApplyDisabled, apply && !enable_q)
  `CFI_COVER(CoverRefusePending, refuse)
  `CFI_COVER(CoverCommitRefused, commit_refused)
  `CFI_COVER(CoverGeometryRefused, geometry_refused)
  `CFI_COVER(CoverLineRefused, page_refused && line_hit)
  `CFI_COVER(CoverStopped, stopped)
  `CFI_COVER(CoverStopCancelled, stop_armed_q && enable_write && pwdata_i[CtrlEnableBit])
  `CFI_COVER(CoverPageHeldTwice, hold_count_q[0] > PageHoldW'(1))
  `CFI_COVER(CoverFirstLineDrop, firing_start_i && firing_drop_i)
  `CFI_COVER(CoverCutAndDrop, firing_cut_i && firing_drop_i)

  // counters and the page rule against the register map, in simulation and in the proof
`ifndef SYNTHESIS
  `define CFI_DAS_CTRL_CHECKS
`elsif FORMAL
  `define CFI_DAS_CTRL_CHECKS
`endif

`ifdef CFI_DAS_CTRL_CHECKS
  localparam logic [ApbAddrW-1:0] CounterReg[NumCounters] = '{
      RegFiringsDone,
      RegFiringsDropped,
      RegStrayBeats,
      RegSaturated
  };

  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter_check
    logic addressed;
    logic port_clear;
    logic port_read;
    logic [CounterW-1:0] value;
    logic past_clear_q;
    logic [AmountW-1:0] past_amount_q;
    logic [CounterW-1:0] past_value_q;
    logic [CounterW:0] past_sum;
    logic cleared_ok;
    logic counts_ok;
    logic saturates_ok;
    logic holds_ok;
    logic read_ok;

    assign addressed = psel_i && penable_i && pready_o
                       && (paddr_i[ApbAddrW-1:2] == CounterReg[c][ApbAddrW-1:2]);
    assign port_clear = addressed && pwrite_i;
    assign port_read = addressed && !pwrite_i;
    assign value = counter_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        past_clear_q  <= 1'b0;
        past_amount_q <= '0;
        past_value_q  <= '0;
      end else begin
        past_clear_q  <= port_clear;
        past_amount_q <= counter_amount[c];
        past_value_q  <= value;
      end
    end

    // a clear meeting an event leaves the event's count
    assign past_sum = {1'b0, past_value_q} + (CounterW + 1)'(past_amount_q);
    assign cleared_ok = !past_valid_q || !past_clear_q || (value == CounterW'(past_amount_q));
    assign counts_ok = !past_valid_q || past_clear_q || (past_amount_q == '0) || past_sum[CounterW]
                       || (value == past_sum[CounterW-1:0]);
    assign saturates_ok = !past_valid_q || past_clear_q || !past_sum[CounterW] || (value == '1);
    assign holds_ok = !past_valid_q || past_clear_q || (past_amount_q != '0)
                      || (value == past_value_q);
    assign read_ok = !port_read || (prdata_o == value);

    `CFI_ASSERT(CounterCleared, cleared_ok)
    `CFI_ASSERT(CounterCounts, counts_ok)
    `CFI_ASSERT(CounterSaturates, saturates_ok)
    `CFI_ASSERT(CounterHolds, holds_ok)
    `CFI_ASSERT(CounterReadBack, read_ok)

`ifdef FORMAL
    FormalCounterCleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (cleared_ok));
    FormalCounterCounts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (counts_ok));
    FormalCounterSaturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (saturates_ok));
    FormalCounterHolds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (holds_ok));
    FormalCounterReadBack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (read_ok));

    // saturation and a clear meeting an event, reached from a free start
    FormalCounterSaturateSeen :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ((value == '1) && (counter_amount[c] != '0) && !port_clear));
    FormalCounterClearSeen :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ((value == '1) && (counter_amount[c] != '0) && port_clear));
`endif
  end

  // the page rule from the port events: a firing holds its page from the edge of its start through
  // the edge of its last sample, or through the edge after its drop
  logic [PageHoldW-1:0] started_q[Pages];
  logic [PageHoldW-1:0] ended_q[Pages];
  logic [Pages-1:0] dropped_q;
  logic [Pages-1:0] cut_ended_q;

  // a refused line table write answers with an error in its last cycle
  `CFI_ASSERT(LineRefusalAnswered,
              line_phase && access && pwrite_i && line_mapped |-> pslverr_o == $past
              (line_issue && !line_req_o))

  for (genvar p = 0; p < Pages; p++) begin : gen_page_check
    logic geometry_write;
    logic line_write;
    logic held;
    logic free;
    logic refused_ok;
    logic written_ok;
    logic count_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q[p] <= '0;
        ended_q[p] <= '0;
        dropped_q[p] <= 1'b0;
        cut_ended_q[p] <= 1'b0;
      end else begin
        started_q[p] <= started_q[p] + PageHoldW'(firing_start_i && (firing_start_page_i == 1'(p)));
        ended_q[p] <= ended_q[p] + PageHoldW'(firing_done_i && (firing_done_page_i == 1'(p)))
                      + PageHoldW'(dropped_q[p]) + PageHoldW'(cut_ended_q[p]);
        dropped_q[p] <= firing_drop_i && (firing_drop_page_i == 1'(p));
        cut_ended_q[p] <= firing_cut_i && (firing_cut_page_i == 1'(p));
      end
    end

    // position and window writes at the port, to page p and completing on this edge
    assign geometry_write = psel_i && penable_i && pready_o && pwrite_i
                            && ((paddr_i[ApbAddrW-1:PositionSpanLsb]
                                 == RegPositionBase[ApbAddrW-1:PositionSpanLsb])
                                && (paddr_i[PositionPageBit] == 1'(p))
                                && (paddr_i[2+:CoordIdxW] < CoordIdxW'(Coords))
                             || (paddr_i[ApbAddrW-1:WindowSpanLsb]
                                 == RegWindowBase[ApbAddrW-1:WindowSpanLsb])
                                && (paddr_i[WindowPageBit] == 1'(p))
                                && (paddr_i[2+:WindowAddrW] < WindowAddrW'(WindowEntries)));

    // line table writes are decided in the cycle that would carry the request
    assign line_write = line_issue && pwrite_i && line_mapped && (line_page_q == 1'(p));

    assign held = (started_q[p] != ended_q[p]);
    assign free = !held && !(enable_q && (active_q.page == 1'(p)))
                  && !(enable_q && pending_q && (shadow_q.page == 1'(p)));
    assign refused_ok = !(geometry_write && !free) || pslverr_o;
    assign written_ok = !(geometry_write && free) || !pslverr_o;
    assign count_ok = (32'(hold_count_q[p]) == 32'(PageHoldW'(started_q[p] - ended_q[p])));

    `CFI_ASSERT(PageHeldRefused, refused_ok)
    `CFI_ASSERT(PageFreeWritten, written_ok)
    `CFI_ASSERT(PageLineHeldRefused, !(line_write && !free) || !line_req_o)
    `CFI_ASSERT(PageLineFreeWritten, !(line_write && free) || line_req_o)
    `CFI_ASSERT(PageCountMatches, count_ok)

`ifdef FORMAL
    FormalPageHeldRefused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (refused_ok));
    FormalPageFreeWritten :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (written_ok));
    FormalPageLineHeldRefused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(line_write && !free) || !line_req_o));
    FormalPageLineFreeWritten :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(line_write && free) || line_req_o));
    FormalPageCountMatches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (count_ok));
`endif
  end

`ifdef FORMAL
  FormalApbDecodeAddress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!phase || (word_q == paddr_i[ApbAddrW-1:2])));
`endif
`endif

  `undef CFI_DAS_CTRL_CHECKS

endmodule
