`include "cfi_assert.svh"

module cfi_ecf_ctrl
  import cfi_ecf_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        psel_i,
    input  logic                                        penable_i,
    input  logic                                        pwrite_i,
    input  logic            [  ApbAddrW-1:0]            paddr_i,
    input  logic            [  ApbDataW-1:0]            pwdata_i,
    input  logic            [           3:0]            pstrb_i,
    input  logic            [           2:0]            pprot_i,
    output logic            [  ApbDataW-1:0]            prdata_o,
    output logic                                        pready_o,
    output logic                                        pslverr_o,
    output logic                                        irq_done_o,
    output logic                                        irq_error_o,
    output logic                                        enable_o,
    output cfi_ecf_cfg_t                                active_cfg_o,
    output cfi_ecf_cfg_t                                pending_cfg_o,
    output logic                                        commit_pending_o,
    input  logic                                        commit_apply_i,
    input  logic                                        block_open_i,
    input  logic                                        block_accepted_i,
    input  logic                                        block_dropped_i,
    input  logic                                        stray_beat_i,
    input  logic                                        block_done_i,
    input  logic                                        saturated_i,
    input  logic                                        page_hold_i,
    input  logic                                        page_hold_page_i,
    input  logic                                        page_drop_i,
    input  logic                                        page_drop_page_i,
    input  logic                                        start_release_i,
    input  logic                                        start_release_page_i,
    input  logic                                        start_read_i,
    input  logic            [StartAddrW-1:0]            start_addr_i,
    output logic                                        start_grant_o,
    output logic            [ StartRowW-1:0]            start_data_o,
    input  logic                                        status_valid_i,
    input  cfi_ecf_status_t                             status_i,
    input  logic            [VectorsMax-1:0][RitzW-1:0] ritz_i,
    input  logic                                        warm_valid_i
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned HoldW = 5;
  localparam int unsigned FlightW = 6;
  localparam int unsigned SamplesW = PixelsW + FramesW;
  localparam int unsigned RitzIdxW = $clog2(VectorsMax);

  typedef enum logic [1:0] {
    CountDone = 2'd0,
    CountDropped = 2'd1,
    CountStray = 2'd2,
    CountSaturated = 2'd3
  } cfi_ecf_counter_e;

  localparam int unsigned NumCounters = 4;

  function automatic logic [ApbDataW-1:0] strobe_merge(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [StrbW-1:0] strb);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrbW; b++) begin
      merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // tau, start mode, start page and gain take any value, and the rank limits hold in both modes
  function automatic logic cfg_legal(cfi_ecf_cfg_t cfg);
    logic [SamplesW-1:0] samples;
    logic [FramesW:0] frames_needed;
    logic [VectorsW:0] rank_room;
    logic [VectorsW:0] vectors;
    logic ranges;
    logic unused_fields;
    samples = SamplesW'(cfg.pixels) * SamplesW'(cfg.frames);
    frames_needed = (FramesW + 1)'(cfg.vectors) + (FramesW + 1)'(2);
    vectors = (VectorsW + 1)'(cfg.vectors);
    rank_room = (VectorsW + 1)'(2);
    ranges = (cfg.frames >= FramesW'(FramesMin)) && (cfg.frames <= FramesW'(FramesMax))
          && (cfg.pixels >= PixelsW'(PixelsMin)) && (cfg.pixels <= PixelsW'(PixelsMax))
          && (samples <= SamplesW'(BlockMax))
          && (cfg.vectors >= VectorsW'(VectorsMin)) && (cfg.vectors <= VectorsW'(VectorsMax))
          && (frames_needed <= {1'b0, cfg.frames})
          && (cfg.iters >= ItersW'(ItersMin)) && (cfg.iters <= ItersW'(ItersMax))
          && ((VectorsW + 1)'(cfg.rank) + rank_room <= vectors)
          && ((VectorsW + 1)'(cfg.rank_min) + rank_room <= vectors)
          && ((VectorsW + 1)'(cfg.rank_max) + rank_room <= vectors)
          && (cfg.rank_min <= cfg.rank_max);
    unused_fields = ^{cfg.rank_mode, cfg.tau, cfg.start_mode, cfg.start_page, cfg.gain};
    return ranges;
  endfunction

  // apb access
  logic ready_q;
  logic access;
  logic write;
  logic read;
  logic [ApbAddrW-1:2] word_q;
  logic [ApbAddrW-1:0] reg_addr;

  assign access = psel_i && penable_i && ready_q;
  assign write = access && pwrite_i;
  assign read = access && !pwrite_i;
  assign reg_addr = {word_q, 2'b00};

  // the access phase decodes a registered address. it loads in every cycle with PSEL that ends no
  // access, so an access phase held across the end of reset still completes to its own address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      word_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      if (psel_i && !access) begin
        word_q <= paddr_i[ApbAddrW-1:2];
      end
    end
  end

  // start-basis window and ritz values
  logic window_hit;
  logic window_page;
  logic [VectorIdxW-1:0] window_vector;
  logic [FrameIdxW-1:0] window_index;
  logic window_setup_read;
  logic basis_refused;
  logic basis_write;
  logic [StartRowW-1:0] window_row;
  logic ritz_hit;
  logic [RitzIdxW-1:0] ritz_index;

  assign window_hit = reg_addr[ApbAddrW-1];
  assign window_page = reg_addr[ApbAddrW-2];
  assign window_vector = reg_addr[ApbAddrW-3-:VectorIdxW];
  assign window_index = reg_addr[2+:FrameIdxW];
  assign ritz_hit = (reg_addr[ApbAddrW-1:RitzIdxW+2] == RegRitzBase[ApbAddrW-1:RitzIdxW+2]);
  assign ritz_index = reg_addr[2+:RitzIdxW];

  // a window read is looked up in every cycle that can precede its access phase
  assign window_setup_read = psel_i && !access && !pwrite_i && paddr_i[ApbAddrW-1];

  // register state
  cfi_ecf_cfg_t shadow_q;
  cfi_ecf_cfg_t shadow_d;
  cfi_ecf_cfg_t active_q;
  logic enable_q;
  logic enable_d;
  logic enable_write;
  logic pending_q;
  logic pending_d;
  logic legal_q;
  logic stale_q;
  logic shadow_write;
  logic commit_request;
  logic apply;
  logic refuse;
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
  logic [NumCounters-1:0] counter_event;
  logic [NumCounters-1:0] counter_clear;
  logic [HoldW-1:0] hold_count_q[Pages];
  logic [Pages-1:0] page_in_use;
  cfi_ecf_status_t last_q;
  logic last_valid_q;
  logic [RitzW-1:0] ritz_q[VectorsMax];

  // register read image
  logic [ApbDataW-1:0] read_image;
  logic reg_hit;
  logic [ApbDataW-1:0] merged;

  always_comb begin
    read_image = '0;
    reg_hit = 1'b1;
    case (reg_addr)
      RegId: read_image = BlockId;
      RegControl: begin
        read_image[CtrlEnableBit] = enable_q;
        read_image[CtrlCommitBit] = pending_q;
      end
      RegStatus: begin
        read_image[StatusEnabledBit] = enable_q;
        read_image[StatusCommitBit] = pending_q;
        read_image[StatusBlockOpenBit] = block_open_i;
        read_image[StatusPageLsb+:Pages] = page_in_use;
        read_image[StatusBusyBit] = busy;
        read_image[StatusWarmBit] = warm_valid_i;
      end
      RegIrqStatus: read_image[IrqW-1:0] = irq_status_q;
      RegIrqEnable: read_image[IrqW-1:0] = irq_enable_q;
      RegFrames: read_image[FramesW-1:0] = shadow_q.frames;
      RegPixels: read_image[PixelsW-1:0] = shadow_q.pixels;
      RegSubspace: begin
        read_image[VectorsW-1:0] = shadow_q.vectors;
        read_image[SubspaceItersLsb+:ItersW] = shadow_q.iters;
      end
      RegRank: begin
        read_image[RankW-1:0] = shadow_q.rank;
        read_image[RankAdaptiveBit] = shadow_q.rank_mode;
        read_image[RankMinLsb+:RankW] = shadow_q.rank_min;
        read_image[RankMaxLsb+:RankW] = shadow_q.rank_max;
      end
      RegTau: read_image[TauW-1:0] = shadow_q.tau;
      RegStart: begin
        read_image[StartWarmBit] = shadow_q.start_mode;
        read_image[StartPageBit] = shadow_q.start_page;
      end
      RegGain: read_image[GainW-1:0] = shadow_q.gain;
      RegLastBlock: begin
        read_image[LastRankLsb+:RankW] = last_q.rank;
        read_image[LastZeroLsb+:VectorsW] = last_q.zero_columns;
        read_image[LastExpLsb+:ExpW] = last_q.exponent;
        read_image[LastValidBit] = last_valid_q;
      end
      RegBlocksDone: read_image = counter_q[CountDone];
      RegBlocksDropped: read_image = counter_q[CountDropped];
      RegStrayBeats: read_image = counter_q[CountStray];
      RegSaturated: read_image = counter_q[CountSaturated];
      default: begin
        reg_hit = window_hit || ritz_hit;
        if (window_hit) begin
          read_image = window_row[window_vector*StartWordW+:StartWordW];
        end else if (ritz_hit) begin
          read_image[RitzW-1:0] = ritz_q[ritz_index];
        end
      end
    endcase
  end

  assign merged = strobe_merge(read_image, pwdata_i, pstrb_i);

  // shadow writes
  always_comb begin
    shadow_d = shadow_q;
    shadow_write = 1'b0;
    if (write) begin
      shadow_write = 1'b1;
      case (reg_addr)
        RegFrames: shadow_d.frames = merged[FramesW-1:0];
        RegPixels: shadow_d.pixels = merged[PixelsW-1:0];
        RegSubspace: begin
          shadow_d.vectors = merged[VectorsW-1:0];
          shadow_d.iters   = merged[SubspaceItersLsb+:ItersW];
        end
        RegRank: begin
          shadow_d.rank = merged[RankW-1:0];
          shadow_d.rank_mode = cfi_ecf_rank_mode_e'(merged[RankAdaptiveBit]);
          shadow_d.rank_min = merged[RankMinLsb+:RankW];
          shadow_d.rank_max = merged[RankMaxLsb+:RankW];
        end
        RegTau: shadow_d.tau = merged[TauW-1:0];
        RegStart: begin
          shadow_d.start_mode = cfi_ecf_start_mode_e'(merged[StartWarmBit]);
          shadow_d.start_page = merged[StartPageBit];
        end
        RegGain: shadow_d.gain = merged[GainW-1:0];
        default: shadow_write = 1'b0;
      endcase
    end
  end

  // enable and commit
  assign enable_write = write && (reg_addr == RegControl) && pstrb_i[0];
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
      shadow_q  <= CfgReset;
      active_q  <= CfgReset;
      enable_q  <= 1'b0;
      pending_q <= 1'b0;
      legal_q   <= 1'b1;
      stale_q   <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      if (apply) begin
        active_q <= shadow_q;
      end
      enable_q  <= enable_d;
      pending_q <= pending_d;
      legal_q   <= cfg_legal(shadow_q);
      stale_q   <= shadow_write;
    end
  end

  assign enable_o = enable_q;
  assign active_cfg_o = active_q;
  assign pending_cfg_o = shadow_q;
  assign commit_pending_o = pending_q && legal_q && !stale_q;

  // blocks complete and not yet sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (block_accepted_i != block_done_i) begin
      flight_q <= block_accepted_i ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  // the ingest's completion pulse follows the fall of block open by one cycle, so it counts as busy
  assign busy = block_open_i || block_accepted_i || (flight_q != '0);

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

  // start page use
  for (genvar p = 0; p < Pages; p++) begin : gen_page
    logic hold;
    logic drop;
    logic release_page;
    logic named;
    logic [HoldW-1:0] count_d;

    assign hold = page_hold_i && (page_hold_page_i == 1'(p));
    assign drop = page_drop_i && (page_drop_page_i == 1'(p));
    assign release_page = start_release_i && (start_release_page_i == 1'(p));
    assign named = enable_q && ((active_q.start_page == 1'(p))
                                || (pending_q && (shadow_q.start_page == 1'(p))));
    assign page_in_use[p] = (hold_count_q[p] != '0) || hold || named;
    assign count_d = hold_count_q[p] + HoldW'(hold) - HoldW'(drop) - HoldW'(release_page);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_count_q[p] <= '0;
      end else begin
        hold_count_q[p] <= count_d;
      end
    end

    `CFI_ASSERT(HoldCountNoOverflow, hold |-> hold_count_q[p] != '1)
    `CFI_ASSERT(HoldCountNoUnderflow,
                32'(drop) + 32'(release_page) <= 32'(hold_count_q[p]) + 32'(hold))

    // a window write on the edge that lowers the count still finds the page in use
    logic leave_ok;
    assign leave_ok = !(basis_write && (window_page == 1'(p)) && (drop || release_page));
    `CFI_ASSERT(BasisWriteNotAtRelease, leave_ok)

`ifdef FORMAL
    FormalHoldNoOverflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!hold || (hold_count_q[p] != '1)));
    FormalHoldNoUnderflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (32'(drop) + 32'(release_page) <= 32'(hold_count_q[p]) + 32'(hold)));
    FormalBasisWriteNotAtRelease :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (leave_ok));
`endif
  end

  // start-basis store
  assign basis_refused = write && window_hit && page_in_use[window_page];
  assign basis_write   = write && window_hit && !page_in_use[window_page];

  cfi_ecf_ctrl_start u_start (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_read_i        (window_setup_read),
      .apb_read_addr_i   ({paddr_i[ApbAddrW-2], paddr_i[2+:FrameIdxW]}),
      .apb_read_data_o   (window_row),
      .apb_write_i       (basis_write),
      .apb_write_addr_i  ({window_page, window_index}),
      .apb_write_vector_i(window_vector),
      .apb_write_data_i  (pwdata_i),
      .apb_write_strb_i  (pstrb_i),
      .start_read_i      (start_read_i),
      .start_addr_i      (start_addr_i),
      .start_grant_o     (start_grant_o),
      .start_data_o      (start_data_o)
  );

  // status of the last published block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      last_valid_q <= 1'b0;
      ritz_q <= '{default: '0};
    end else if (status_valid_i) begin
      last_q <= status_i;
      last_valid_q <= 1'b1;
      for (int j = 0; j < VectorsMax; j++) begin
        ritz_q[j] <= ritz_i[j];
      end
    end
  end

  // interrupt status, an event wins over a clear of the same bit
  always_comb begin
    irq_set = '0;
    irq_set[IrqDone] = block_done_i;
    irq_set[IrqStopped] = stopped;
    irq_set[IrqDropped] = block_dropped_i;
    irq_set[IrqSaturated] = saturated_i;
    irq_set[IrqConfig] = refuse;
    irq_set[IrqBasis] = basis_refused;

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
  assign counter_event[CountDone] = block_done_i;
  assign counter_event[CountDropped] = block_dropped_i;
  assign counter_event[CountStray] = stray_beat_i;
  assign counter_event[CountSaturated] = saturated_i;

  assign counter_clear[CountDone] = write && (reg_addr == RegBlocksDone);
  assign counter_clear[CountDropped] = write && (reg_addr == RegBlocksDropped);
  assign counter_clear[CountStray] = write && (reg_addr == RegStrayBeats);
  assign counter_clear[CountSaturated] = write && (reg_addr == RegSaturated);

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    logic [CounterW-1:0] count;
    logic [CounterW-1:0] base;
    logic [CounterW-1:0] count_d;

    assign count = counter_q[c];
    assign base = counter_clear[c] ? '0 : count;
    assign count_d = (counter_event[c] && (base != '1)) ? base + 1'b1 : base;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else begin
        counter_q[c] <= count_d;
      end
    end

    `CFI_ASSERT_KNOWN(CounterEventKnown, counter_event[c])
  end

  // apb response
  assign pready_o  = ready_q;
  assign prdata_o  = read ? read_image : '0;
  assign pslverr_o = access && (!reg_hit || basis_refused);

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
  `CFI_ASSERT(ApbAccessEnds, access |=> !penable_i)
  `CFI_ASSERT(ApbReadyAfterReset, rst_ni && !pready_o |-> !$past(rst_ni))
  `CFI_ASSERT_KNOWN(ApbReadyKnown, pready_o)
  `CFI_ASSERT_KNOWN(ApbErrorKnown, pslverr_o)
  `CFI_ASSERT(ApbRegisterDataKnown, read && !window_hit |-> !$isunknown(prdata_o))
  `CFI_ASSERT(ApbDecodeAddress, access |-> word_q == paddr_i[ApbAddrW-1:2])

  // commit and configuration
  `CFI_ASSERT(ApplyOnlyWhenOffered, commit_apply_i |-> commit_pending_o && enable_q)
  `CFI_ASSERT(ApplyOnlyLegal, apply |-> cfg_legal(shadow_q))
  `CFI_ASSERT(ActiveAlwaysLegal, cfg_legal(active_q))
  `CFI_ASSERT(PendingAlwaysLegal, commit_pending_o |-> cfg_legal(pending_cfg_o))
  `CFI_ASSERT(RefuseOnlyIllegal, refuse |-> !cfg_legal(shadow_q))
  `CFI_ASSERT_KNOWN(EnableKnown, enable_o)
  `CFI_ASSERT_KNOWN(PendingKnown, commit_pending_o)
  `CFI_ASSERT_KNOWN(IrqKnown, {irq_done_o, irq_error_o})

  // page use and the store
  `CFI_ASSERT_KNOWN(PageEventKnown, {page_hold_i, page_drop_i, start_release_i})
  `CFI_ASSERT(PageHoldKnown, page_hold_i |-> !$isunknown(page_hold_page_i))
  `CFI_ASSERT(PageDropKnown, page_drop_i |-> !$isunknown(page_drop_page_i))
  `CFI_ASSERT(PageReleaseKnown, start_release_i |-> !$isunknown(start_release_page_i))
  `CFI_ASSERT(BasisWriteOnlyFreePage, basis_write |-> !page_in_use[window_page])
  `CFI_ASSERT(BasisReadAhead, read && window_hit |-> $past(window_setup_read))
  `CFI_ASSERT(SolverReadNotWithApb,
              start_read_i && start_grant_o |-> !window_setup_read && !basis_write)

  // events and status
  `CFI_ASSERT_KNOWN(UnitEventsKnown, {block_open_i, block_accepted_i, block_dropped_i, stray_beat_i,
                                      block_done_i, saturated_i, status_valid_i, warm_valid_i})
  `CFI_ASSERT(FlightNoOverflow, block_accepted_i && !block_done_i |-> flight_q != '1)
  `CFI_ASSERT(FlightNoUnderflow, block_done_i && !block_accepted_i |-> flight_q != '0)
  `CFI_ASSERT(AcceptedNotOpen, block_accepted_i |-> !block_open_i)
  `CFI_ASSERT(StatusKnown, status_valid_i |-> !$isunknown({status_i, ritz_i}))
  `CFI_ASSERT(StoppedOnlyDisabled, stopped |-> !enable_q)
  `CFI_ASSERT(
      IrqFromStatus,
      {irq_done_o, irq_error_o} == {|(irq_status_q & irq_enable_q & IrqDoneMask), |(irq_status_q & irq_enable_q & IrqErrorMask)})

  `CFI_COVER(CoverApplyAtBlockStart, apply && commit_apply_i)
  `CFI_COVER(CoverApplyDisabled, apply && !enable_q)
  `CFI_COVER(CoverRefuse, refuse)
  `CFI_COVER(CoverBasisRefused, basis_refused)
  `CFI_COVER(CoverStopped, stopped)
  `CFI_COVER(CoverStopCancelled, stop_armed_q && enable_write && pwdata_i[CtrlEnableBit])
  `CFI_COVER(CoverPageHeldTwice, hold_count_q[0] > HoldW'(1))

  // counters and page races against the register table, in simulation and in the proof
`ifndef SYNTHESIS
  `define CFI_ECF_CTRL_CHECKS
`elsif FORMAL
  `define CFI_ECF_CTRL_CHECKS
`endif

`ifdef CFI_ECF_CTRL_CHECKS
  localparam logic [ApbAddrW-1:0] CounterReg[NumCounters] = '{
      RegBlocksDone,
      RegBlocksDropped,
      RegStrayBeats,
      RegSaturated
  };

  logic past_valid_q;
  logic basis_write_q;
  logic basis_page_q;
  logic hold_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q  <= 1'b0;
      basis_write_q <= 1'b0;
      basis_page_q  <= 1'b0;
    end else begin
      past_valid_q  <= 1'b1;
      basis_write_q <= basis_write;
      basis_page_q  <= window_page;
    end
  end

  // the ingest holds a page one cycle after the block start that captures it, so a window write
  // on the block start's edge must not have reached that page
  assign hold_ok = !(basis_write_q && page_hold_i && (page_hold_page_i == basis_page_q));

  `CFI_ASSERT(BasisWriteNotAtBlockStart, hold_ok)

`ifdef FORMAL
  FormalBasisWriteNotAtBlockStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold_ok));
  FormalBasisWriteOnlyFreePage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!basis_write || !page_in_use[window_page]));
`endif

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter_check
    logic addressed;
    logic port_clear;
    logic port_read;
    logic [CounterW-1:0] value;
    logic past_clear_q;
    logic past_event_q;
    logic [CounterW-1:0] past_value_q;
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
        past_clear_q <= 1'b0;
        past_event_q <= 1'b0;
        past_value_q <= '0;
      end else begin
        past_clear_q <= port_clear;
        past_event_q <= counter_event[c];
        past_value_q <= value;
      end
    end

    // a clear meeting an event leaves 1
    assign cleared_ok = !past_valid_q || !past_clear_q || (value == CounterW'(past_event_q));
    assign counts_ok = !past_valid_q || past_clear_q || !past_event_q || (past_value_q == '1)
                       || (value == past_value_q + 1'b1);
    assign saturates_ok = !past_valid_q || past_clear_q || (past_value_q != '1) || (value == '1);
    assign holds_ok = !past_valid_q || past_clear_q || past_event_q || (value == past_value_q);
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
    cover property (@(posedge clk_i) disable iff (!rst_ni) ((value == '1) && counter_event[c] && !port_clear));
    FormalCounterClearSeen :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ((value == '1) && counter_event[c] && port_clear));
`endif
  end

`ifdef FORMAL
  FormalApbDecodeAddress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!access || (word_q == paddr_i[ApbAddrW-1:2])));
`endif
`endif

  `undef CFI_ECF_CTRL_CHECKS

endmodule
