module cfi_das_order_formal
  import cfi_das_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              issue_i,
    input logic              paired_i,
    input logic              last_i,
    input logic [       1:0] mark_slot_i,
    input logic              page_i,
    input logic [ShiftW-1:0] shift_i,
    input logic              m_axis_tready_i,
    input logic              watch_i
);

  localparam int unsigned Delay = 2;
  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Transit = IssueFanout + Delay + SumLatency + QueueToPort;
  localparam int unsigned AgeW = 6;

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // issue source in place of the line generator: credits, slot pairs, firings of any length
  logic [CountW-1:0] credits_q;
  logic [CountW-1:0] outstanding_q;
  logic second_q;
  logic open_q;
  cfi_das_tag_t pair_tag_q;
  logic [1:0] pair_slot_q;
  logic issue_new;
  logic watched;
  cfi_das_tag_t tag;
  cfi_das_tag_t [IssueFanout-1:0] fanout_q;
  logic credit;
  logic taken;

  // one watched sample, the first of a firing, the only one issued with the group bit
  logic watch_used_q;
  logic watch_pending_q;
  logic [CountW-1:0] ahead_q;

  assign issue_new = !second_q && issue_i && (credits_q != '0);
  assign watched   = issue_new && watch_i && !watch_used_q && !open_q;

  always_comb begin
    tag = '0;
    if (second_q) begin
      tag = pair_tag_q;
      tag.valid = 1'b1;
      tag.slot = 1'b1;
      if (pair_slot_q == 2'd1) begin
        tag.first = 1'b0;
        tag.last  = 1'b0;
      end
    end else if (issue_new) begin
      tag.valid  = 1'b1;
      tag.first  = !open_q;
      tag.last   = last_i;
      tag.group  = watched;
      tag.paired = paired_i;
      tag.page   = page_i;
      tag.shift  = shift_i;
      if (paired_i && mark_slot_i[1]) begin
        tag.first = 1'b0;
        tag.last  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CountW'(Depth);
      outstanding_q <= '0;
      second_q <= 1'b0;
      open_q <= 1'b0;
      pair_tag_q <= '0;
      pair_slot_q <= '0;
      fanout_q <= '0;
    end else begin
      credits_q <= credits_q - CountW'(issue_new) + CountW'(credit);
      outstanding_q <= outstanding_q + CountW'(issue_new) - CountW'(taken);
      second_q <= issue_new && paired_i;
      if (issue_new) begin
        open_q <= !last_i;
        pair_tag_q <= tag;
        pair_tag_q.first <= !open_q;
        pair_tag_q.last <= last_i;
        pair_slot_q <= mark_slot_i;
      end
      fanout_q <= {fanout_q[IssueFanout-2:0], tag};
    end
  end

  // lanes as a fixed delay, their data left at zero
  cfi_das_lane_out_t [Lanes-1:0] lane_out;
  logic sum_valid;
  cfi_das_sample_t sum_sample;

  assign lane_out = '0;

  cfi_das_sum #(
      .TagDelay(Delay)
  ) u_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tag_i   (fanout_q[IssueFanout-1]),
      .lane_i  (lane_out),
      .valid_o (sum_valid),
      .sample_o(sum_sample)
  );

  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [TuserOutW-1:0] m_axis_tuser;
  logic m_axis_tlast;
  logic firing_done;
  logic firing_done_page;
  logic saturated;

  cfi_das_output #(
      .Depth(Depth),
      .Loop (Depth)
  ) u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (sum_valid),
      .sample_i          (sum_sample),
      .m_axis_tvalid_o   (m_axis_tvalid),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (m_axis_tdata),
      .m_axis_tuser_o    (m_axis_tuser),
      .m_axis_tlast_o    (m_axis_tlast),
      .credit_o          (credit),
      .firing_done_o     (firing_done),
      .firing_done_page_o(firing_done_page),
      .saturated_o       (saturated)
  );

  assign taken = m_axis_tvalid && m_axis_tready_i;

  // the watched sample and the samples ahead of it, with its age while the port is held ready
  logic [AgeW-1:0] age_q;
  logic ready_held_q;
  logic watch_taken;

  assign watch_taken = taken && m_axis_tuser[TuserGroupBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_used_q <= 1'b0;
      watch_pending_q <= 1'b0;
      ahead_q <= '0;
      age_q <= '0;
      ready_held_q <= 1'b0;
    end else begin
      if (watched) begin
        watch_used_q <= 1'b1;
        watch_pending_q <= 1'b1;
        ahead_q <= outstanding_q - CountW'(taken);
        age_q <= '0;
        ready_held_q <= 1'b1;
      end else if (watch_pending_q) begin
        ahead_q <= ahead_q - CountW'(taken && (ahead_q != '0));
        age_q <= age_q + AgeW'(age_q != '1);
        ready_held_q <= ready_held_q && m_axis_tready_i;
      end
      if (watch_taken) begin
        watch_pending_q <= 1'b0;
      end
    end
  end

  logic unused_port;
  assign unused_port = ^{m_axis_tdata, firing_done, firing_done_page, saturated, m_axis_tlast};

  // the watched sample leaves exactly when every sample issued before it has left, and only once
  OrderWatchedInTurn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!watch_taken || (watch_pending_q && (ahead_q == '0))));
  OrderWatchedNotPassed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(taken && watch_pending_q && (ahead_q == '0)) || m_axis_tuser[TuserGroupBit]));
  OrderWatchedFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!watch_taken || m_axis_tuser[TuserFiringBit]));
  OrderNotAhead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!taken || (outstanding_q != '0)));
  OrderCredits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(outstanding_q) + 32'(credits_q) + 32'(credit) == Depth));

  // the samples the harness has issued and not seen taken are exactly those held in the pipeline: one
  // token a sample, carried by its slot 0 up to the pairing and by the single output after it
  logic [7:0] tokens;

  always_comb begin
    tokens = '0;
    for (int s = 0; s < IssueFanout; s++) begin
      tokens += 8'(fanout_q[s].valid && !fanout_q[s].slot);
    end
    for (int s = 0; s < Delay; s++) begin
      tokens += 8'(u_sum.tag_valid_q[s] && !u_sum.tag_line_q[s].slot);
    end
    for (int s = 0; s < $clog2(Lanes); s++) begin
      tokens += 8'(u_sum.tree_valid_q[s] && !u_sum.tree_tag_q[s].slot);
    end
    tokens += 8'(u_sum.held_valid_q) + 8'(u_sum.sum_valid_q) + 8'(u_sum.scale_valid_q[0])
        + 8'(u_sum.scale_valid_q[1]) + 8'(u_sum.scale_valid_q[2]) + 8'(u_sum.valid_q);
    tokens += 8'(u_output.stored_q) + 8'(u_output.read_pending_q) + 8'(u_output.prefetch_count)
        + 8'(u_output.valid_q);
  end

  OrderCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (8'(outstanding_q) == tokens));
  OrderPendingPair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (second_q == (fanout_q[0].valid && fanout_q[0].paired && !fanout_q[0].slot)));

  // every sample held between the issue and the port, in order from the port back to the issue
  localparam int unsigned PrefetchSlots = 4;
  localparam int unsigned Places = 1 + PrefetchSlots + 1 + Depth + 1 + 3 + 1 + 1 + $clog2(
      Lanes
  ) + Delay + IssueFanout;
  localparam int unsigned QueuePlaces = 1 + PrefetchSlots + 1 + Depth;

  // tags from the end of the adder tree back to the issue, the last one being presented now
  localparam int unsigned PipeTags = $clog2(Lanes) + Delay + IssueFanout + 1;

  cfi_das_tag_t pipe_tag[PipeTags];

  always_comb begin
    int n;
    n = 0;
    for (int i = $clog2(Lanes) - 1; i >= 0; i--) begin
      pipe_tag[n] = u_sum.tree_tag_q[i];
      pipe_tag[n].valid = u_sum.tree_valid_q[i];
      n++;
    end
    for (int i = Delay - 1; i >= 0; i--) begin
      pipe_tag[n] = u_sum.tag_line_q[i];
      pipe_tag[n].valid = u_sum.tag_valid_q[i];
      n++;
    end
    for (int i = IssueFanout - 1; i >= 0; i--) begin
      pipe_tag[n] = fanout_q[i];
      n++;
    end
    pipe_tag[n] = tag;
  end

  logic [Places-1:0] place_valid;
  logic [Places-1:0] place_first;
  logic [Places-1:0] place_last;
  logic [Places-1:0] place_group;

  always_comb begin
    int n;
    cfi_das_sample_t entry;
    n = 0;

    // port register
    place_valid[n] = u_output.valid_q;
    place_first[n] = u_output.user_q[TuserFiringBit];
    place_last[n] = u_output.last_q;
    place_group[n] = u_output.user_q[TuserGroupBit];
    n++;

    // prefetch buffer, oldest first
    for (int i = 0; i < PrefetchSlots; i++) begin
      entry = u_output.u_prefetch.entry_q[2'(u_output.u_prefetch.rd_ptr_q+2'(i))];
      place_valid[n] = 32'(i) < 32'(u_output.prefetch_count);
      place_first[n] = entry.first;
      place_last[n] = entry.last;
      place_group[n] = entry.group;
      n++;
    end

    // read in flight
    entry = u_output.u_queue.gen_flops.read_data_q;
    place_valid[n] = u_output.read_pending_q;
    place_first[n] = entry.first;
    place_last[n] = entry.last;
    place_group[n] = entry.group;
    n++;

    // queue memory, oldest first
    for (int i = 0; i < Depth; i++) begin
      int address;
      address = 32'(u_output.read_addr_q) + i;
      if (address >= Depth) begin
        address -= Depth;
      end
      entry = u_output.u_queue.gen_flops.mem_q[address];
      place_valid[n] = 32'(i) < 32'(u_output.stored_q);
      place_first[n] = entry.first;
      place_last[n] = entry.last;
      place_group[n] = entry.group;
      n++;
    end

    // summation output and scaling stages
    place_valid[n] = u_sum.valid_q;
    place_first[n] = u_sum.sample_q.first;
    place_last[n]  = u_sum.sample_q.last;
    place_group[n] = u_sum.sample_q.group;
    n++;
    for (int i = 2; i >= 0; i--) begin
      place_valid[n] = u_sum.scale_valid_q[i];
      place_first[n] = u_sum.scale_mark_q[i].first;
      place_last[n]  = u_sum.scale_mark_q[i].last;
      place_group[n] = u_sum.scale_mark_q[i].group;
      n++;
    end
    place_valid[n] = u_sum.sum_valid_q;
    place_first[n] = u_sum.sum_mark_q.first;
    place_last[n]  = u_sum.sum_mark_q.last;
    place_group[n] = u_sum.sum_mark_q.group;
    n++;

    // slot 0 of a pair waiting for its slot 1, which carries the group bit
    place_valid[n] = u_sum.held_valid_q;
    place_first[n] = u_sum.held_first_q || u_sum.partial_tag.first;
    place_last[n]  = u_sum.held_last_q || u_sum.partial_tag.last;
    place_group[n] = u_sum.partial_tag.group;
    n++;

    // adder tree, tag delay and fan-out, where a sample is carried by its slot 0 and its markers may sit
    // on either slot
    for (int i = 0; i < PipeTags - 1; i++) begin
      place_valid[n] = pipe_tag[i].valid && !pipe_tag[i].slot;
      place_first[n] = pipe_tag[i].first || (pipe_tag[i].paired && pipe_tag[i+1].first);
      place_last[n]  = pipe_tag[i].last || (pipe_tag[i].paired && pipe_tag[i+1].last);
      place_group[n] = pipe_tag[i].group;
      n++;
    end
  end

  // the samples held frame whole firings, from the port's open firing through the queue input's to the
  // issue's
  logic queue_framed;

  always_comb begin
    logic firing_open;
    firing_open  = u_output.out_open_q;
    queue_framed = 1'b1;
    for (int p = 0; p < QueuePlaces; p++) begin
      if (place_valid[p]) begin
        queue_framed &= (place_first[p] == !firing_open);
        firing_open = !place_last[p];
      end
    end
    queue_framed &= (firing_open == u_output.in_open_q);
    for (int p = QueuePlaces; p < Places; p++) begin
      if (place_valid[p]) begin
        queue_framed &= (place_first[p] == !firing_open);
        firing_open = !place_last[p];
      end
    end
    queue_framed &= (firing_open == open_q);
  end

  // the watched sample is held in one place, with ahead_q samples between it and the port
  logic watch_placed;
  logic [7:0] samples_held;

  always_comb begin
    logic seen;
    logic [7:0] placed_ahead;
    seen = 1'b0;
    placed_ahead = '0;
    watch_placed = 1'b1;
    for (int p = 0; p < Places; p++) begin
      if (place_valid[p]) begin
        if (place_group[p]) begin
          watch_placed &= !seen && place_first[p] && (8'(ahead_q) == placed_ahead);
          seen = 1'b1;
        end else if (!seen) begin
          placed_ahead += 8'd1;
        end
      end
    end
    watch_placed &= (seen == watch_pending_q) && (watch_used_q || !watch_pending_q);
    samples_held = '0;
    for (int p = 0; p < Places; p++) begin
      samples_held += 8'(place_valid[p]);
    end
  end

  // pointers agree with the counts in the queue memory and in the prefetch buffer
  logic pointers_agree;

  always_comb begin
    int tail;
    tail = 32'(u_output.read_addr_q) + 32'(u_output.stored_q);
    if (tail >= Depth) begin
      tail -= Depth;
    end
    pointers_agree = (32'(u_output.write_addr_q) == tail)
        && (u_output.u_prefetch.wr_ptr_q == 2'(u_output.u_prefetch.rd_ptr_q + 2'(u_output.prefetch_count)))
        && (32'(u_output.prefetch_count) <= PrefetchSlots) && (32'(u_output.read_addr_q) < Depth)
        && (32'(u_output.write_addr_q) < Depth);
  end

  OrderPointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pointers_agree));
  OrderPlaces :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (samples_held == tokens));
  OrderQueueFramed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_framed));
  OrderWatchPlaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (watch_placed));

  // progress: with the port ready from its issue, the watched sample leaves after its transit through the
  // pipeline, one cycle more for a pair, whatever was queued ahead of it
  OrderProgress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(watch_pending_q && ready_held_q) || (32'(age_q) <= Transit)));

  // reach: a paired watched sample taken after the credits ran out, and one that left with the port ready
  // while samples issued before it were still held
  logic credits_out_q;
  logic watch_paired_q;
  logic [CountW-1:0] ahead_at_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_out_q <= 1'b0;
      watch_paired_q <= 1'b0;
      ahead_at_issue_q <= '0;
    end else begin
      if (credits_q == '0) begin
        credits_out_q <= 1'b1;
      end
      if (watched) begin
        watch_paired_q   <= paired_i;
        ahead_at_issue_q <= outstanding_q;
      end
    end
  end

  OrderReachPaired :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (watch_taken && watch_paired_q && credits_out_q));
  OrderReachReady :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (watch_taken && credits_out_q && ready_held_q && (ahead_at_issue_q != '0)));

endmodule
