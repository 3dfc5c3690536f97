`include "cfi_assert.svh"

module cfi_das_linegen
  import cfi_das_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // firing descriptors and the half handover
    input  logic          desc_valid_i,
    output logic          desc_ready_o,
    input  cfi_das_desc_t desc_i,
    input  logic          fill_release_i,
    input  logic          fill_drop_i,
    output logic          read_release_o,

    // line table window
    input  logic                                line_req_i,
    input  cfi_das_line_access_t                line_access_i,
    output logic                                line_ack_o,
    output logic                 [ApbDataW-1:0] line_rdata_o,

    // output credits and the issue broadcast
    input  logic           credit_i,
    output cfi_das_issue_t issue_o
);

  localparam int unsigned Sets = 2;
  localparam int unsigned SetCountW = 2;
  localparam int unsigned FetchCountW = LinesW;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueuePtrW = 4;
  localparam int unsigned ReserveW = 5;
  localparam int unsigned CreditW = OutQueueCountW;
  localparam int unsigned BaseFieldW = CoordW;

  // sideband of one point on its way through the stepping and reciprocal stages
  typedef struct packed {
    logic busy;
    logic live;
    logic set;
    logic first;
    logic last;
  } point_tag_t;

  // one stepped focal point waiting for issue
  typedef struct packed {
    point_tag_t tag;
    logic signed [CoordW-1:0] x;
    logic signed [CoordW-1:0] z;
    logic signed [CoordW-1:0] t;
    logic signed [CoordW-1:0] a;
    logic [PhaseW-1:0] psi;
    logic [HalfWidthW-1:0] half_width;
    logic [RecipW-1:0] recip;
    logic [RecipShiftW-1:0] recip_shift;
  } point_t;

  // line-state sets, oldest firing first
  cfi_das_desc_t desc_q[Sets];
  logic [Sets-1:0] fetched_q;
  logic [Sets-1:0] produced_q;
  logic [Sets-1:0] readable_q;
  logic head_q;
  logic [SetCountW-1:0] count_q;
  logic newest;
  logic push_set;
  logic [Sets-1:0] set_valid;
  logic [Sets-1:0] readable_now;
  logic firing_pop;
  logic drop;

  // fetch from the line table into the line-state ram
  logic fetch_set;
  logic fetch_want;
  logic fetch_go;
  logic fetch_page;
  logic [LineAddrW-1:0] fetch_entry;
  logic [FetchCountW-1:0] fetch_count_q;
  logic fetch_read_q;
  logic fetch_read_set_q;
  logic [LineIdxW-1:0] fetch_read_line_q;
  logic fetch_read_last_q;
  logic fetch_read_page_q;
  logic fetch_write_q;
  logic fetch_write_set_q;
  logic [LineIdxW-1:0] fetch_write_line_q;
  logic fetch_write_last_q;
  cfi_das_line_t fetch_write_data_q;

  // line table pages and the register window
  logic [Pages-1:0] table_req;
  logic [Pages-1:0] table_we;
  logic [LineAddrW-1:0] table_addr[Pages];
  cfi_das_line_t table_wdata;
  cfi_das_line_t table_rdata[Pages];
  logic [Pages-1:0] apb_read;
  logic [Pages-1:0] apb_write;
  logic ack_q;
  cfi_das_line_access_t access_q;
  cfi_das_line_t access_entry;
  logic [2**LineFieldIdxW-1:0][ApbDataW-1:0] access_fields;
  // words 12 to 15 only pad the field index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2**LineFieldIdxW-1:0][ApbDataW-1:0] merged_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ApbDataW-1:0] access_word;
  logic [ApbDataW-1:0] merged_word;

  // producer of focal points
  logic produce_set;
  logic produce_ok;
  logic launch;
  logic [LineIdxW-1:0] line_q;
  logic [DepthIdxW-1:0] depth_q;
  logic [DepthIdxW-1:0] read_depth_q;
  logic line_end;
  logic depth_end;
  point_tag_t launch_tag;
  cfi_das_line_t state_rdata;
  logic [ReserveW-1:0] reserve_q;

  // point pipeline
  point_tag_t tag_q[LgPointLatency];
  logic signed [CoordW-1:0] step_x;
  logic signed [CoordW-1:0] step_z;
  logic signed [CoordW-1:0] step_t;
  logic signed [CoordW-1:0] step_a;
  logic signed [CoordW-1:0] step_r;
  logic [PhaseW-1:0] step_psi;
  logic signed [CoordW-1:0] delay_x_q[LgRecipLatency];
  logic signed [CoordW-1:0] delay_z_q[LgRecipLatency];
  logic signed [CoordW-1:0] delay_t_q[LgRecipLatency];
  logic signed [CoordW-1:0] delay_a_q[LgRecipLatency];
  logic [PhaseW-1:0] delay_psi_q[LgRecipLatency];
  logic [HalfWidthW-1:0] half_width;
  logic [RecipW-1:0] recip;
  logic [RecipShiftW-1:0] recip_shift;
  logic recip_set;
  logic [AlphaW-1:0] recip_alpha_q;
  logic [HalfWidthW-1:0] recip_half_width_min_q;
  point_t point_in;
  point_tag_t exit_tag;

  // point queue
  point_t queue_q[QueueDepth];
  logic [QueueDepth-1:0] queue_live_q;
  logic [QueuePtrW-1:0] queue_write_q;
  logic [QueuePtrW-1:0] queue_read_q;
  logic [ReserveW-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  point_t head_point;
  logic queue_nonempty;

  // issue
  logic [CreditW-1:0] credits_q;
  logic credit_ok;
  logic slot_one_q;
  logic pair_last_q;
  logic issue_first;
  logic issue_second;
  logic discard;
  // the issue takes only the per-firing fields that the lanes and the summation use
  /* verilator lint_off UNUSEDSIGNAL */
  cfi_das_desc_t issue_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  cfi_das_issue_t issue_q;
  logic issue_valid_q;

  // sets
  assign newest = head_q ^ (count_q == SetCountW'(2));
  assign drop = fill_drop_i;
  assign push_set = head_q ^ (count_q[0] ^ drop);

  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      set_valid[s] = (count_q == SetCountW'(2)) || ((count_q == SetCountW'(1)) && (head_q == 1'(s)));
      readable_now[s] = readable_q[s] || (fill_release_i && (newest == 1'(s)));
    end
  end

  assign desc_ready_o = (count_q != SetCountW'(2)) || drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= 1'b0;
      count_q <= '0;
      fetched_q <= '0;
      produced_q <= '0;
      readable_q <= '0;
    end else begin
      head_q  <= head_q ^ firing_pop;
      count_q <= count_q - SetCountW'(firing_pop) - SetCountW'(drop) + SetCountW'(desc_valid_i);
      if (fill_release_i) begin
        readable_q[newest] <= 1'b1;
      end
      if (drop) begin
        fetched_q[newest]  <= 1'b0;
        produced_q[newest] <= 1'b0;
        readable_q[newest] <= 1'b0;
      end
      if (fetch_write_q && fetch_write_last_q) begin
        fetched_q[fetch_write_set_q] <= 1'b1;
      end
      if (launch && line_end && depth_end) begin
        produced_q[produce_set] <= 1'b1;
      end
      if (firing_pop) begin
        readable_q[head_q] <= 1'b0;
      end
      if (desc_valid_i) begin
        fetched_q[push_set]  <= 1'b0;
        produced_q[push_set] <= 1'b0;
        readable_q[push_set] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i) begin
      desc_q[push_set] <= desc_i;
    end
  end

  // fetch the oldest set still missing its entries
  assign fetch_set = (set_valid[head_q] && !fetched_q[head_q]) ? head_q : newest;
  assign fetch_want = set_valid[fetch_set] && !fetched_q[fetch_set]
                      && (fetch_count_q < desc_q[fetch_set].lines);
  assign fetch_page = desc_q[fetch_set].page;
  assign fetch_entry = desc_q[fetch_set].first_line + LineAddrW'(fetch_count_q);
  assign fetch_go = fetch_want && !apb_read[fetch_page] && !apb_write[fetch_page]
                    && !(drop && (fetch_set == newest));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_count_q <= '0;
      fetch_read_q  <= 1'b0;
      fetch_write_q <= 1'b0;
    end else begin
      if ((drop && (fetch_set == newest)) || (fetch_write_q && fetch_write_last_q)) begin
        fetch_count_q <= '0;
      end else if (fetch_go) begin
        fetch_count_q <= fetch_count_q + 1'b1;
      end
      fetch_read_q  <= fetch_go;
      fetch_write_q <= fetch_read_q && !(drop && (fetch_read_set_q == newest));
      if (drop && (fetch_read_set_q == newest)) begin
        fetch_read_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_read_set_q   <= fetch_set;
    fetch_read_line_q  <= LineIdxW'(fetch_count_q);
    fetch_read_last_q  <= (fetch_count_q == desc_q[fetch_set].lines - 1'b1);
    fetch_read_page_q  <= fetch_page;
    fetch_write_set_q  <= fetch_read_set_q;
    fetch_write_line_q <= fetch_read_line_q;
    fetch_write_last_q <= fetch_read_last_q;
    fetch_write_data_q <= table_rdata[fetch_read_page_q];
  end

  // register window: read in the request cycle, write back on the acknowledge edge
  always_comb begin
    for (int p = 0; p < Pages; p++) begin
      apb_read[p]  = line_req_i && (line_access_i.page == 1'(p));
      apb_write[p] = ack_q && access_q.write && (access_q.page == 1'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= line_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_req_i) begin
      access_q <= line_access_i;
    end
  end

  assign access_entry = table_rdata[access_q.page];

  // the entry as sixteen words, fields 12 to 15 reading zero, so the field index needs no range check
  always_comb begin
    access_fields = '0;
    access_fields[FieldX0] = ApbDataW'($unsigned(access_entry.x0));
    access_fields[FieldZ0] = ApbDataW'($unsigned(access_entry.z0));
    access_fields[FieldT0] = ApbDataW'($unsigned(access_entry.t0));
    access_fields[FieldPsi0] = access_entry.psi0;
    access_fields[FieldA0] = ApbDataW'($unsigned(access_entry.a0));
    access_fields[FieldR0] = ApbDataW'($unsigned(access_entry.r0));
    access_fields[FieldSx] = access_entry.x_step;
    access_fields[FieldSz] = access_entry.z_step;
    access_fields[FieldTs] = access_entry.t_step;
    access_fields[FieldPsiStep] = access_entry.psi_step;
    access_fields[FieldAs] = access_entry.a_step;
    access_fields[FieldRs] = access_entry.r_step;
  end

  assign access_word = access_fields[access_q.field];

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      merged_word[b*8+:8] = access_q.strb[b] ? access_q.wdata[b*8+:8] : access_word[b*8+:8];
    end
  end

  always_comb begin
    merged_fields = access_fields;
    merged_fields[access_q.field] = merged_word;
    table_wdata.x0 = BaseFieldW'(merged_fields[FieldX0]);
    table_wdata.z0 = BaseFieldW'(merged_fields[FieldZ0]);
    table_wdata.t0 = BaseFieldW'(merged_fields[FieldT0]);
    table_wdata.psi0 = merged_fields[FieldPsi0];
    table_wdata.a0 = BaseFieldW'(merged_fields[FieldA0]);
    table_wdata.r0 = BaseFieldW'(merged_fields[FieldR0]);
    table_wdata.x_step = merged_fields[FieldSx];
    table_wdata.z_step = merged_fields[FieldSz];
    table_wdata.t_step = merged_fields[FieldTs];
    table_wdata.psi_step = merged_fields[FieldPsiStep];
    table_wdata.a_step = merged_fields[FieldAs];
    table_wdata.r_step = merged_fields[FieldRs];
  end

  assign line_ack_o   = ack_q;
  assign line_rdata_o = access_word;

  for (genvar p = 0; p < Pages; p++) begin : gen_page
    always_comb begin
      table_req[p] = apb_read[p] || apb_write[p] || (fetch_go && (fetch_page == 1'(p)));
      table_we[p]  = apb_write[p];
      if (apb_read[p]) begin
        table_addr[p] = line_access_i.entry;
      end else if (apb_write[p]) begin
        table_addr[p] = access_q.entry;
      end else begin
        table_addr[p] = fetch_entry;
      end
    end

    cfi_sram_1p #(
        .Depth(LineEntries),
        .Width(LineEntryW)
    ) u_table (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (table_req[p]),
        .we_i   (table_we[p]),
        .addr_i (table_addr[p]),
        .wdata_i(table_wdata),
        .rdata_o(table_rdata[p])
    );
  end

  // line-state sets, written by the fetch and read once a point
  cfi_sram_1r1w #(
      .Depth(Sets * LinesMax),
      .Width(LineEntryW)
  ) u_state (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (launch),
      .read_addr_i ({produce_set, line_q}),
      .read_data_o (state_rdata),
      .write_i     (fetch_write_q),
      .write_addr_i({fetch_write_set_q, fetch_write_line_q}),
      .write_data_i(fetch_write_data_q),
      .write_mask_i('1)
  );

  // producer: depth-major, line-minor, oldest unfinished set first
  assign produce_set = (set_valid[head_q] && !produced_q[head_q]) ? head_q : newest;
  assign produce_ok = set_valid[produce_set] && fetched_q[produce_set] && !produced_q[produce_set];
  assign launch = produce_ok && (reserve_q < ReserveW'(QueueDepth));
  assign line_end = (line_q == LineIdxW'(desc_q[produce_set].lines - 1'b1));
  assign depth_end = (depth_q == DepthIdxW'(desc_q[produce_set].depth - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      depth_q <= '0;
    end else if (drop && (produce_set == newest)) begin
      line_q  <= '0;
      depth_q <= '0;
    end else if (launch) begin
      line_q <= line_end ? '0 : line_q + 1'b1;
      if (line_end) begin
        depth_q <= depth_end ? '0 : depth_q + 1'b1;
      end
    end
  end

  always_comb begin
    launch_tag.busy  = launch;
    launch_tag.live  = launch && !(drop && (produce_set == newest));
    launch_tag.set   = produce_set;
    launch_tag.first = (line_q == '0) && (depth_q == '0);
    launch_tag.last  = line_end && depth_end;
  end

  // points in flight; a drop kills the points of its set where they stand
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LgPointLatency; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= launch_tag;
      for (int s = 1; s < LgPointLatency; s++) begin
        tag_q[s] <= tag_q[s-1];
        tag_q[s].live <= tag_q[s-1].live && !(drop && (tag_q[s-1].set == newest));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_depth_q <= depth_q;
  end

  cfi_das_lg_step u_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (state_rdata),
      .depth_i(read_depth_q),
      .x_o    (step_x),
      .z_o    (step_z),
      .t_o    (step_t),
      .a_o    (step_a),
      .r_o    (step_r),
      .psi_o  (step_psi)
  );

  // half-width and reciprocal, with the other values delayed alongside; the firing's alpha and h_min are
  // chosen a cycle ahead, so the set select stays off the product
  assign recip_set = tag_q[LgStepLatency-1].set;

  always_ff @(posedge clk_i) begin
    recip_alpha_q <= desc_q[recip_set].alpha;
    recip_half_width_min_q <= desc_q[recip_set].half_width_min;
  end

  cfi_das_lg_recip u_recip (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .range_i         (step_r),
      .alpha_i         (recip_alpha_q),
      .half_width_min_i(recip_half_width_min_q),
      .half_width_o    (half_width),
      .recip_o         (recip),
      .recip_shift_o   (recip_shift)
  );

  always_ff @(posedge clk_i) begin
    delay_x_q[0]   <= step_x;
    delay_z_q[0]   <= step_z;
    delay_t_q[0]   <= step_t;
    delay_a_q[0]   <= step_a;
    delay_psi_q[0] <= step_psi;
    for (int s = 1; s < LgRecipLatency; s++) begin
      delay_x_q[s]   <= delay_x_q[s-1];
      delay_z_q[s]   <= delay_z_q[s-1];
      delay_t_q[s]   <= delay_t_q[s-1];
      delay_a_q[s]   <= delay_a_q[s-1];
      delay_psi_q[s] <= delay_psi_q[s-1];
    end
  end

  assign exit_tag = tag_q[LgPointLatency-1];

  always_comb begin
    point_in.tag = exit_tag;
    point_in.tag.live = exit_tag.live && !(drop && (exit_tag.set == newest));
    point_in.x = delay_x_q[LgRecipLatency-1];
    point_in.z = delay_z_q[LgRecipLatency-1];
    point_in.t = delay_t_q[LgRecipLatency-1];
    point_in.a = delay_a_q[LgRecipLatency-1];
    point_in.psi = delay_psi_q[LgRecipLatency-1];
    point_in.half_width = half_width;
    point_in.recip = recip;
    point_in.recip_shift = recip_shift;
  end

  // point queue; every launched point holds an entry from launch to its issue or discard
  assign queue_push = exit_tag.busy;
  assign queue_nonempty = (queue_count_q != '0);
  always_comb begin
    head_point = queue_q[queue_read_q];
    head_point.tag.live = queue_live_q[queue_read_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
      reserve_q <= '0;
      queue_live_q <= '0;
    end else begin
      queue_write_q <= queue_write_q + QueuePtrW'(queue_push);
      queue_read_q <= queue_read_q + QueuePtrW'(queue_pop);
      queue_count_q <= queue_count_q + ReserveW'(queue_push) - ReserveW'(queue_pop);
      reserve_q <= reserve_q + ReserveW'(launch) - ReserveW'(queue_pop);
      for (int e = 0; e < QueueDepth; e++) begin
        if (drop && (queue_q[e].tag.set == newest)) begin
          queue_live_q[e] <= 1'b0;
        end
      end
      if (queue_push) begin
        queue_live_q[queue_write_q] <= point_in.tag.live;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= point_in;
    end
  end

  // issue: slot 0 of a point against a credit once its half is readable, slot 1 on the next cycle
  assign credit_ok = (credits_q != '0) || credit_i;
  assign discard = queue_nonempty && !head_point.tag.live;
  assign issue_first = queue_nonempty && head_point.tag.live && !slot_one_q && credit_ok
                       && readable_now[head_point.tag.set];
  assign issue_second = slot_one_q;
  assign queue_pop = issue_first || discard;
  assign issue_desc = desc_q[head_point.tag.set];

  // the firing leaves its set on the edge that loads its last issue
  assign firing_pop = (issue_first && head_point.tag.last && !issue_desc.paired)
                      || (issue_second && pair_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(OutQueueDepth);
      slot_one_q <= 1'b0;
      pair_last_q <= 1'b0;
      issue_valid_q <= 1'b0;
    end else begin
      credits_q  <= credits_q + CreditW'(credit_i) - CreditW'(issue_first);
      slot_one_q <= issue_first && issue_desc.paired;
      if (issue_first) begin
        pair_last_q <= head_point.tag.last;
      end
      issue_valid_q <= issue_first || issue_second;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_first) begin
      issue_q.tag.first <= head_point.tag.first;
      issue_q.tag.last <= head_point.tag.last && !issue_desc.paired;
      issue_q.tag.group <= issue_desc.group;
      issue_q.tag.slot <= 1'b0;
      issue_q.tag.paired <= issue_desc.paired;
      issue_q.tag.page <= issue_desc.page;
      issue_q.tag.shift <= issue_desc.shift;
      issue_q.half <= issue_desc.half;
      issue_q.samples <= issue_desc.samples;
      issue_q.mask <= issue_desc.mask;
      issue_q.rho <= issue_desc.rho;
      issue_q.x <= head_point.x;
      issue_q.z <= head_point.z;
      issue_q.t <= head_point.t;
      issue_q.psi <= head_point.psi;
      issue_q.a <= head_point.a;
      issue_q.half_width <= head_point.half_width;
      issue_q.recip <= head_point.recip;
      issue_q.recip_shift <= head_point.recip_shift;
    end else if (issue_second) begin
      issue_q.tag.first <= 1'b0;
      issue_q.tag.last  <= pair_last_q;
      issue_q.tag.slot  <= 1'b1;
    end
  end

  always_comb begin
    issue_o = issue_q;
    issue_o.tag.valid = issue_valid_q;
  end

  assign read_release_o = issue_valid_q && issue_q.tag.last;

  // gm is 2^19 for every hn above 2^46 / (2^19 + 1)
  logic recip_in_range;
  assign recip_in_range = (point_in.recip >= RecipW'(1 << 19)) && (point_in.recip <= RecipW'(1 << 20))
                          && (point_in.recip_shift >= 5'd12) && (point_in.recip_shift <= 5'd26);

  // handover and queues
  `CFI_ASSERT(LgIssueReadable, issue_first |-> readable_now[head_point.tag.set])
  `CFI_ASSERT(LgIssueOldest, issue_first |-> head_point.tag.set == head_q && count_q != '0)
  `CFI_ASSERT(LgSecondReadable, issue_second |-> readable_q[head_q] || firing_pop)
  `CFI_ASSERT(LgPopOnce, firing_pop |=> !firing_pop)
  `CFI_ASSERT(LgPopReadable, firing_pop |-> readable_now[head_q])
  `CFI_ASSERT(LgReleaseOnce, fill_release_i |-> count_q != '0 && !readable_q[newest])
  `CFI_ASSERT(LgDropUnread, drop |-> count_q != '0 && !readable_q[newest])
  `CFI_ASSERT(LgDescQueue, desc_valid_i |-> desc_ready_o)
  `CFI_ASSERT(LgSetCount, count_q <= SetCountW'(Sets))
  `CFI_ASSERT(LgCredits, credits_q <= CreditW'(OutQueueDepth))
  `CFI_ASSERT(LgCreditReturn, credit_i |-> credits_q < CreditW'(OutQueueDepth) || issue_first)
  `CFI_ASSERT(LgReserve, reserve_q <= ReserveW'(QueueDepth))
  `CFI_ASSERT(LgQueueCount, queue_count_q <= reserve_q)
  `CFI_ASSERT(LgQueueLatency, QueueDepth >= LgPointLatency + 2)
  `CFI_ASSERT(LgLineRequestGap, line_req_i |=> !line_req_i)
  `CFI_ASSERT(LgLineField, line_req_i |-> line_access_i.field < LineFieldIdxW'(LineFields))
  `CFI_ASSERT(LgFetchInTable, fetch_go |-> 32'(fetch_entry) < LineEntries)
  `CFI_ASSERT(LgRecipRange, point_in.tag.live |-> recip_in_range)
  `CFI_ASSERT(LgHalfWidthLead,
              point_in.tag.live |-> (point_in.half_width >> point_in.recip_shift) == 1)
  `CFI_ASSERT(LgStateDisjoint, !(launch && fetch_write_q && (produce_set == fetch_write_set_q)))
  `CFI_ASSERT_KNOWN(LgIssueValidKnown, issue_o.tag.valid)
  `CFI_ASSERT(LgIssueKnown, issue_o.tag.valid |-> !$isunknown(issue_o))
  `CFI_ASSERT_KNOWN(LgEventsKnown, {read_release_o, line_ack_o, desc_ready_o})

  // cases worth seeing
  `CFI_COVER(LgSpeculativeDrop, drop && tag_q[LgPointLatency-1].live)
  `CFI_COVER(LgDiscard, discard)
  `CFI_COVER(LgCreditStall, queue_nonempty && head_point.tag.live && !slot_one_q && !credit_ok)
  `CFI_COVER(LgIssueOnRelease, issue_first && !readable_q[head_point.tag.set])
  `CFI_COVER(LgBackToBack, firing_pop ##1 issue_first)
  `CFI_COVER(LgFetchWaits, fetch_want && !fetch_go)

endmodule
