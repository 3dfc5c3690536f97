`include "cfi_assert.svh"

module cfi_ctrl
  import cfi_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic     [ ApbAddrW-1:0] paddr_i,
    input  logic     [ ApbDataW-1:0] pwdata_i,
    input  logic     [          3:0] pstrb_i,
    input  logic     [          2:0] pprot_i,
    output logic     [ ApbDataW-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_done_o,
    output logic                     irq_error_o,
    output logic                     enable_o,
    output cfi_cfg_t                 active_cfg_o,
    output cfi_cfg_t                 pending_cfg_o,
    output logic                     commit_pending_o,
    input  logic                     commit_apply_i,
    input  logic                     frame_active_i,
    input  logic                     group_accepted_i,
    input  logic                     group_dropped_i,
    input  logic                     beat_discarded_i,
    input  logic                     page_hold_i,
    input  logic                     page_hold_page_i,
    input  logic                     page_release_i,
    input  logic                     page_release_page_i,
    input  logic                     proj_coef_read_i,
    input  logic     [CoefAddrW-1:0] proj_coef_addr_i,
    output logic     [ CoefRowW-1:0] proj_coef_data_o,
    input  logic                     sub_coef_read_i,
    input  logic     [CoefAddrW-1:0] sub_coef_addr_i,
    output logic     [ CoefRowW-1:0] sub_coef_data_o,
    input  logic                     flash_line_i,
    input  logic                     frame_done_i,
    input  logic                     frame_aborted_i,
    input  logic                     axi_error_i
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned HoldW = 5;
  localparam int unsigned SampleCountW = EnsW + GateW + BeamW;

  typedef enum logic [2:0] {
    CountAccepted = 3'd0,
    CountDropped = 3'd1,
    CountDiscarded = 3'd2,
    CountFrames = 3'd3,
    CountFlash = 3'd4,
    CountAxi = 3'd5
  } cfi_counter_e;

  localparam int unsigned NumCounters = 6;

  function automatic logic [ApbDataW-1:0] strobe_merge(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [StrbW-1:0] strb);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrbW; b++) begin
      merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // thresholds, flash settings and the grid base take any value
  function automatic logic cfg_legal(cfi_cfg_t cfg);
    logic [SampleCountW-1:0] samples;
    logic [EnsW:0] order_min;
    logic ranges;
    logic unused_fields;
    samples = SampleCountW'(cfg.ensemble) * SampleCountW'(cfg.gates) * SampleCountW'(cfg.beams);
    order_min = (EnsW + 1)'(cfg.order) + (EnsW + 1)'(2);
    ranges = (cfg.ensemble >= EnsW'(EnsMin)) && (cfg.ensemble <= EnsW'(EnsMax))
          && (cfg.order <= OrderW'(OrderMax)) && ({1'b0, cfg.ensemble} >= order_min)
          && (cfg.gates >= GateW'(GateMin)) && (cfg.gates <= GateW'(GateMax))
          && (cfg.beams >= BeamW'(1)) && (cfg.beams <= BeamW'(BeamMax))
          && (cfg.groups != '0) && (cfg.kernel_axial != '0) && (cfg.kernel_lateral != '0);
    unused_fields = ^{cfg.page, cfg.power_thresh, cfg.var_thresh, cfg.vel_limit, cfg.tissue_power,
                      cfg.flash_power, cfg.flash_count, cfg.grid_base};
    return ranges && (samples <= SampleCountW'(GroupMax))
        && (cfg.line_pitch >= PitchW'({cfg.gates, 2'b00}));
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

  // the access phase decodes a registered address. it is loaded in every cycle that does not end an
  // access, so an access phase held across the end of reset, which had its setup phase in reset, still
  // completes to its own address after its one wait state.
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

  // coefficient window
  logic coef_hit;
  logic coef_page;
  logic [OrderW-1:0] coef_vector;
  logic [EnsIdxW-1:0] coef_index;
  logic coef_refused;
  logic coef_write;

  assign coef_page = reg_addr[ApbAddrW-2];
  assign coef_vector = reg_addr[ApbAddrW-3-:OrderW];
  assign coef_index = reg_addr[2+:EnsIdxW];
  assign coef_hit = reg_addr[ApbAddrW-1] && (coef_vector < OrderW'(BasisMax));

  // register state
  cfi_cfg_t shadow_q;
  cfi_cfg_t shadow_d;
  cfi_cfg_t active_q;
  logic enable_q;
  logic enable_d;
  logic pending_q;
  logic pending_d;
  logic legal_q;
  logic stale_q;
  logic shadow_write;
  logic commit_request;
  logic apply;
  logic refuse;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_status_d;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_enable_d;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [CounterW-1:0] counter_q[NumCounters];
  logic [NumCounters-1:0] counter_event;
  logic [NumCounters-1:0] counter_clear;
  logic [HoldW-1:0] hold_count_q[CoefPages];
  logic [CoefPages-1:0] page_in_use;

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
        read_image[StatusFrameBit] = frame_active_i;
        read_image[StatusPageLsb+:CoefPages] = page_in_use;
      end
      RegIrqStatus: read_image[IrqW-1:0] = irq_status_q;
      RegIrqEnable: read_image[IrqW-1:0] = irq_enable_q;
      RegEnsemble: read_image[EnsW-1:0] = shadow_q.ensemble;
      RegFilter: begin
        read_image[OrderW-1:0] = shadow_q.order;
        read_image[FilterPageBit] = shadow_q.page;
      end
      RegGates: read_image[GateW-1:0] = shadow_q.gates;
      RegBeams: read_image[BeamW-1:0] = shadow_q.beams;
      RegGroups: read_image[SlotW-1:0] = shadow_q.groups;
      RegKernel: begin
        read_image[AxialW-1:0] = shadow_q.kernel_axial;
        read_image[KernelLateralLsb+:LateralW] = shadow_q.kernel_lateral;
      end
      RegPowerThresh: read_image[PowerW-1:0] = shadow_q.power_thresh;
      RegVarThresh: read_image[VarW-1:0] = shadow_q.var_thresh;
      RegReject: begin
        read_image[VelLimitW-1:0] = shadow_q.vel_limit;
        read_image[RejectTissueLsb+:PowerW] = shadow_q.tissue_power;
      end
      RegFlash: begin
        read_image[PowerW-1:0] = shadow_q.flash_power;
        read_image[FlashCountLsb+:GateW] = shadow_q.flash_count;
      end
      RegGridBaseLo: read_image = shadow_q.grid_base[ApbDataW-1:0];
      RegGridBaseHi: read_image = shadow_q.grid_base[AddrMaxW-1:ApbDataW];
      RegLinePitch: read_image[PitchW-1:0] = shadow_q.line_pitch;
      RegGroupsAccepted: read_image = counter_q[CountAccepted];
      RegGroupsDropped: read_image = counter_q[CountDropped];
      RegBeatsDiscarded: read_image = counter_q[CountDiscarded];
      RegFramesDone: read_image = counter_q[CountFrames];
      RegFlashLines: read_image = counter_q[CountFlash];
      RegAxiErrors: read_image = counter_q[CountAxi];
      default: reg_hit = coef_hit;
    endcase
  end

  assign merged = strobe_merge(read_image, pwdata_i, pstrb_i);

  // shadow writes, low address bits of base and pitch stay zero
  always_comb begin
    shadow_d = shadow_q;
    shadow_write = 1'b0;
    if (write) begin
      shadow_write = 1'b1;
      case (reg_addr)
        RegEnsemble: shadow_d.ensemble = merged[EnsW-1:0];
        RegFilter: begin
          shadow_d.order = merged[OrderW-1:0];
          shadow_d.page  = merged[FilterPageBit];
        end
        RegGates: shadow_d.gates = merged[GateW-1:0];
        RegBeams: shadow_d.beams = merged[BeamW-1:0];
        RegGroups: shadow_d.groups = merged[SlotW-1:0];
        RegKernel: begin
          shadow_d.kernel_axial   = merged[AxialW-1:0];
          shadow_d.kernel_lateral = merged[KernelLateralLsb+:LateralW];
        end
        RegPowerThresh: shadow_d.power_thresh = merged[PowerW-1:0];
        RegVarThresh: shadow_d.var_thresh = merged[VarW-1:0];
        RegReject: begin
          shadow_d.vel_limit = merged[VelLimitW-1:0];
          shadow_d.tissue_power = merged[RejectTissueLsb+:PowerW];
        end
        RegFlash: begin
          shadow_d.flash_power = merged[PowerW-1:0];
          shadow_d.flash_count = merged[FlashCountLsb+:GateW];
        end
        RegGridBaseLo:
        shadow_d.grid_base[ApbDataW-1:0] = {merged[ApbDataW-1:AlignLsb], AlignLsb'(0)};
        RegGridBaseHi: shadow_d.grid_base[AddrMaxW-1:ApbDataW] = merged;
        RegLinePitch: shadow_d.line_pitch = {merged[PitchW-1:AlignLsb], AlignLsb'(0)};
        default: shadow_write = 1'b0;
      endcase
    end
  end

  // commit
  assign commit_request = write && (reg_addr == RegControl) && pstrb_i[0]
                       && pwdata_i[CtrlCommitBit];
  assign apply = pending_q && legal_q && !stale_q && (!enable_q || commit_apply_i);
  assign refuse = pending_q && !legal_q;

  always_comb begin
    enable_d = enable_q;
    if (write && (reg_addr == RegControl) && pstrb_i[0]) begin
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

  // the legal flag lags the shadow by one cycle, so no commit applies in the cycle after a shadow write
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

  // page use
  for (genvar p = 0; p < CoefPages; p++) begin : gen_page
    logic hold;
    logic release_page;
    logic named;

    assign hold = page_hold_i && (page_hold_page_i == 1'(p));
    assign release_page = page_release_i && (page_release_page_i == 1'(p));
    assign named = enable_q && ((active_q.page == 1'(p)) || (pending_q && (shadow_q.page == 1'(p))));
    assign page_in_use[p] = (hold_count_q[p] != '0) || hold || named;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_count_q[p] <= '0;
      end else if (hold && !release_page) begin
        hold_count_q[p] <= hold_count_q[p] + 1'b1;
      end else if (release_page && !hold) begin
        hold_count_q[p] <= hold_count_q[p] - 1'b1;
      end
    end

    `CFI_ASSERT(HoldCountNoOverflow, hold && !release_page |-> hold_count_q[p] != '1)
    `CFI_ASSERT(HoldCountNoUnderflow, release_page && !hold |-> hold_count_q[p] != '0)
  end

  // coefficient store
  assign coef_refused = write && coef_hit && page_in_use[coef_page];
  assign coef_write   = write && coef_hit && !page_in_use[coef_page];

  cfi_ctrl_coef u_coef (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (coef_write),
      .write_addr_i  ({coef_page, coef_index}),
      .write_vector_i(coef_vector),
      .write_value_i (pwdata_i[CoefW-1:0]),
      .write_bytes_i (pstrb_i[CoefW/8-1:0]),
      .proj_read_i   (proj_coef_read_i),
      .proj_addr_i   (proj_coef_addr_i),
      .proj_data_o   (proj_coef_data_o),
      .sub_read_i    (sub_coef_read_i),
      .sub_addr_i    (sub_coef_addr_i),
      .sub_data_o    (sub_coef_data_o)
  );

  // interrupt status, an event wins over a clear of the same bit
  always_comb begin
    irq_set = '0;
    irq_set[IrqDone] = frame_done_i;
    irq_set[IrqAborted] = frame_aborted_i;
    irq_set[IrqDropped] = group_dropped_i;
    irq_set[IrqConfig] = refuse;
    irq_set[IrqCoef] = coef_refused;
    irq_set[IrqAxi] = axi_error_i;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign irq_done_o = |(irq_status_q & irq_enable_q & IrqDoneMask);
  assign irq_error_o = |(irq_status_q & irq_enable_q & IrqErrorMask);

  // counters, a clearing write takes effect before the event of the same cycle
  assign counter_event[CountAccepted] = group_accepted_i;
  assign counter_event[CountDropped] = group_dropped_i;
  assign counter_event[CountDiscarded] = beat_discarded_i;
  assign counter_event[CountFrames] = frame_done_i;
  assign counter_event[CountFlash] = flash_line_i;
  assign counter_event[CountAxi] = axi_error_i;

  assign counter_clear[CountAccepted] = write && (reg_addr == RegGroupsAccepted);
  assign counter_clear[CountDropped] = write && (reg_addr == RegGroupsDropped);
  assign counter_clear[CountDiscarded] = write && (reg_addr == RegBeatsDiscarded);
  assign counter_clear[CountFrames] = write && (reg_addr == RegFramesDone);
  assign counter_clear[CountFlash] = write && (reg_addr == RegFlashLines);
  assign counter_clear[CountAxi] = write && (reg_addr == RegAxiErrors);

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
  assign pslverr_o = access && (!reg_hit || coef_refused);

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
  `CFI_ASSERT(ApbResponseKnown, access |-> !$isunknown({pslverr_o, prdata_o}))

  // commit and configuration
  `CFI_ASSERT(ApplyOnlyWhenOffered, commit_apply_i |-> commit_pending_o && enable_q)
  `CFI_ASSERT(ApplyOnlyLegal, apply |-> cfg_legal(shadow_q))
  `CFI_ASSERT(ActiveAlwaysLegal, cfg_legal(active_q))
  `CFI_ASSERT(PendingAlwaysLegal, commit_pending_o |-> cfg_legal(pending_cfg_o))
  `CFI_ASSERT_KNOWN(EnableKnown, enable_o)
  `CFI_ASSERT_KNOWN(PendingKnown, commit_pending_o)
  `CFI_ASSERT_KNOWN(IrqKnown, {irq_done_o, irq_error_o})
  `CFI_ASSERT_KNOWN(PageEventKnown, {page_hold_i, page_release_i})
  `CFI_ASSERT(PageHoldKnown, page_hold_i |-> !$isunknown(page_hold_page_i))
  `CFI_ASSERT(PageReleaseKnown, page_release_i |-> !$isunknown(page_release_page_i))
  `CFI_ASSERT(CoefWriteOnlyFreePage, coef_write |-> !page_in_use[coef_page])
  `CFI_ASSERT(AbortedWithDone, frame_aborted_i |-> frame_done_i)
  `CFI_ASSERT(ApbDecodeAddress, access |-> word_q == paddr_i[ApbAddrW-1:2])

  // counters against the register table, from the port events and the access address
`ifndef SYNTHESIS
  `define CFI_CTRL_CHECKS
`elsif FORMAL
  `define CFI_CTRL_CHECKS
`endif

`ifdef CFI_CTRL_CHECKS
  localparam logic [ApbAddrW-1:0] CounterReg[NumCounters] = '{
      RegGroupsAccepted,
      RegGroupsDropped,
      RegBeatsDiscarded,
      RegFramesDone,
      RegFlashLines,
      RegAxiErrors
  };

  logic [NumCounters-1:0] port_event;
  logic [NumCounters-1:0] port_clear;
  logic [NumCounters-1:0] port_read;
  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  assign port_event = {
    axi_error_i, flash_line_i, frame_done_i, beat_discarded_i, group_dropped_i, group_accepted_i
  };

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter_check
    logic addressed;
    logic [CounterW-1:0] value;

    assign addressed = psel_i && penable_i && pready_o
                       && (paddr_i[ApbAddrW-1:2] == CounterReg[c][ApbAddrW-1:2]);
    assign port_clear[c] = addressed && pwrite_i;
    assign port_read[c] = addressed && !pwrite_i;
    assign value = counter_q[c];

    // previous cycle, held in flops so that simulation and proof read the same values
    logic past_clear_q;
    logic past_event_q;
    logic [CounterW-1:0] past_value_q;
    logic cleared_ok;
    logic counts_ok;
    logic saturates_ok;
    logic holds_ok;
    logic read_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        past_clear_q <= 1'b0;
        past_event_q <= 1'b0;
        past_value_q <= '0;
      end else begin
        past_clear_q <= port_clear[c];
        past_event_q <= port_event[c];
        past_value_q <= value;
      end
    end

    assign cleared_ok = !past_valid_q || !past_clear_q || (value == CounterW'(past_event_q));
    assign counts_ok = !past_valid_q || past_clear_q || !past_event_q || (past_value_q == '1)
                       || (value == past_value_q + 1'b1);
    assign saturates_ok = !past_valid_q || past_clear_q || (past_value_q != '1) || (value == '1);
    assign holds_ok = !past_valid_q || past_clear_q || past_event_q || (value == past_value_q);
    assign read_ok = !port_read[c] || (prdata_o == value);

    `CFI_ASSERT(CounterCleared, cleared_ok)
    `CFI_ASSERT(CounterCounts, counts_ok)
    `CFI_ASSERT(CounterSaturates, saturates_ok)
    `CFI_ASSERT(CounterHolds, holds_ok)
    `CFI_ASSERT(CounterReadBack, read_ok)

`ifdef FORMAL
    FormalCounterCleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cleared_ok);
    FormalCounterCounts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok);
    FormalCounterSaturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni) saturates_ok);
    FormalCounterHolds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) holds_ok);
    FormalCounterReadBack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok);

    // saturation and a clear meeting an event are reached from a free start
    FormalCounterSaturateSeen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    ((value == '1) && port_event[c] && !port_clear[c]));
    FormalCounterClearSeen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    ((value == '1) && port_event[c] && port_clear[c]));
`endif
  end
`endif

`ifdef FORMAL
  FormalApbDecodeAddress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!access || (word_q == paddr_i[ApbAddrW-1:2])));
`endif

  `undef CFI_CTRL_CHECKS

endmodule
