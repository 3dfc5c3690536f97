// random legal traffic cut by resets at chosen points, each followed by a new random set
class cfi_ecf_test_reset_random extends cfi_ecf_test_random;

  // points at which rst_ni falls
  localparam int PointInput = 0;
  localparam int PointSolve = 1;
  localparam int PointOutput = 2;
  localparam int PointApb = 3;
  localparam int PointCommit = 4;
  localparam int Points = 5;

  localparam real Period = 2.778;

  cfi_ecf_cfg_t cfg;
  int page;
  int reached[Points];
  int resets;
  bit stop_traffic_noise;
  int ready_base;
  int stall_base;

  // what the first accesses after a reset wrote, so that the reset values they changed are not expected
  bit written[int];

  static function string point_name(int point);
    case (point)
      PointInput: return "mid-block at the input";
      PointSolve: return "in the solve";
      PointOutput: return "mid-output";
      PointApb: return "in an APB transfer";
      default: return "with a commit";
    endcase
  endfunction

  // reset values of the register map
  static function bit reset_value(int offset, output logic [31:0] value);
    value = '0;
    case (offset)
      12'h000: value = 32'hECF0_0101;
      12'h020: value = 32'd16;
      12'h024: value = 32'd512;
      12'h028: value = 32'h0000_0404;
      12'h02C: value = 32'h0200_0002;
      12'h030: value = 32'h0000_0100;
      12'h004, 12'h008, 12'h00C, 12'h010, 12'h034, 12'h038, 12'h040, 12'h080, 12'h084, 12'h088, 12'h08C: ;
      default: begin
        if (offset >= 12'h060 && offset < 12'h080) return 1;
        return 0;
      end
    endcase
    return 1;
  endfunction

  // reads and writes that leave the reset checks alone: no counter clear and no W1C
  task bus_noise();
    int reads[$];
    int read_only[$];
    read_only = '{RegId, RegStatus, RegLastBlock, RegRitzBase};
    reads = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegFrames, RegPixels, RegRank, RegLastBlock,
              RegRitzBase, RegBlocksDone, RegBlocksDropped, RegStrayBeats, RegSaturated};
    while (!stop_traffic_noise) begin
      logic [31:0] data;
      bit slverr;
      env.wait_cycles($urandom_range(40, 900));
      if (stop_traffic_noise) break;
      case ($urandom_range(0, 5))
        0, 1, 2: env.read(reads[$urandom_range(0, reads.size() - 1)], data);
        3: env.write(read_only[$urandom_range(0, read_only.size() - 1)], $urandom, 4'hF, slverr);
        4: env.write(12'h014 + 4 * $urandom_range(0, 2), $urandom, 4'hF, slverr);
        default:
        env.read(cfi_ecf_tb_env::start_addr($urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 31)), data);
      endcase
    end
  endtask

  // one transfer driven while this test holds the bus; waits counts the edges in the access phase with PREADY
  // low, and done_time is the time of the edge that completed it
  task bus_access(bit write, int addr, logic [31:0] data, logic [3:0] strb, int limit, output logic [31:0] rdata,
                  output bit slverr, output int waits, output realtime done_time);
    virtual cfi_ecf_apb_if vif;
    vif = env.apb_vif;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= 12'(addr);
    vif.pwdata <= data;
    vif.pstrb <= write ? strb : 4'b0000;
    vif.pprot <= 3'($urandom_range(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == limit) begin
        error($sformatf("reset: PREADY low for %0d cycles at %03h", waits, addr));
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    done_time = $realtime;
    env.apb.idle();
  endtask

  // every port that can take or offer a transfer is quiet
  function void check_quiet(string where);
    if (env.in_vif.tready !== 1'b0 || env.out_vif.tvalid !== 1'b0 || env.apb_vif.pready !== 1'b0 ||
        env.apb_vif.pslverr !== 1'b0 || env.apb_vif.irq_done !== 1'b0 || env.apb_vif.irq_error !== 1'b0)
      error($sformatf("reset %0d %s: TREADY %b TVALID %b PREADY %b PSLVERR %b irq %b%b", resets, where,
                      env.in_vif.tready, env.out_vif.tvalid, env.apb_vif.pready, env.apb_vif.pslverr,
                      env.apb_vif.irq_done, env.apb_vif.irq_error));
  endfunction

  // just after a clock edge, once the monitor has handed that edge to the model
  task after_edge();
    @(posedge env.clock_vif.clk);
    #0.1;
  endtask

  // rst_ni falls fall_ps after now (a multiple of 100 ps, blocking, so the flops reset at once), after the
  // next clock edge when fall_ps is 0, or after the current edge when it is negative. Reset spans hold + 1
  // clock edges and is released after the last, on which the task returns. The source is emptied in reset.
  task pulse(int fall_ps, int hold, output realtime release_time);
    if (fall_ps < 0) begin
      env.clock_vif.rst_n <= 1'b0;
    end else if (fall_ps == 0) begin
      @(posedge env.clock_vif.clk);
      env.clock_vif.rst_n <= 1'b0;
    end else begin
      repeat (fall_ps / 100) #0.1;
      env.clock_vif.rst_n = 1'b0;
    end
    resets++;
    env.driver.flush();
    #0.01;
    check_quiet("as rst_ni falls");
    repeat (hold) begin
      @(posedge env.clock_vif.clk);
      #1.0;
      check_quiet("in reset");
    end

    // the source drops its item at the next edge, or after a gap it is in
    while (!env.driver.idle()) @(posedge env.clock_vif.clk);
    @(posedge env.clock_vif.clk);
    env.clock_vif.rst_n <= 1'b1;
    release_time = $realtime;
  endtask

  static function int fall_time();
    case ($urandom_range(0, 2))
      0: return 0;
      default: return 100 * $urandom_range(1, 25);
    endcase
  endfunction

  static function int hold_time();
    return $urandom_range(0, 9) == 0 ? $urandom_range(40, 300) : $urandom_range(0, 24);
  endfunction

  // a beat offered from the releasing edge is taken on the second edge after it, when TREADY has risen
  task first_beat();
    cfi_ecf_tb_beat_t beat;
    bit taken;
    beat.tdata = $urandom;
    beat.tuser = 2'($urandom_range(0, 3));
    env.in_vif.tvalid <= 1'b1;
    env.in_vif.tdata <= beat.tdata;
    env.in_vif.tuser <= beat.tuser;
    @(posedge env.clock_vif.clk);
    if (env.in_vif.tready !== 1'b0)
      error($sformatf("reset %0d: TREADY %b before the first edge with rst_ni high", resets, env.in_vif.tready));
    @(posedge env.clock_vif.clk);
    taken = env.in_vif.tready === 1'b1;
    if (!taken) begin
      error($sformatf("reset %0d: beat in the first cycle after reset not taken on the first edge with TREADY high",
                      resets));
      repeat (16) begin
        @(posedge env.clock_vif.clk);
        if (env.in_vif.tready === 1'b1) break;
      end
    end
    env.in_vif.tvalid <= 1'b0;
  endtask

  // a register access of the first cycle after reset, setup phase on the releasing edge or one edge later
  task first_access();
    logic [31:0] data;
    logic [31:0] value;
    bit slverr;
    int waits;
    int offset;
    bit write;
    realtime done_time;
    int choice;
    if ($urandom_range(0, 1)) @(posedge env.clock_vif.clk);
    choice = $urandom_range(0, 9);
    write = choice >= 6;
    case (choice)
      0, 1: offset = RegStatus;
      2: offset = RegControl;
      3: offset = int'(RegFrames) + 4 * $urandom_range(0, 6);
      4: offset = int'(RegRitzBase) + 4 * $urandom_range(0, 7);
      5: offset = int'(RegBlocksDone) + 4 * $urandom_range(0, 3);
      6: offset = RegIrqEnable;
      7: offset = int'(RegFrames) + 4 * $urandom_range(0, 6);
      8: offset = RegControl;
      default: offset = RegLastBlock;
    endcase
    data = offset == int'(RegControl) ? 32'(1 << CtrlEnableBit) : $urandom;
    if (write) written[offset] = 1;
    bus_access(write, offset, data, 4'hF, 4, value, slverr, waits, done_time);
    if (waits != 0) error($sformatf("reset %0d: access to %03h in the first cycle after reset took %0d wait states",
                                    resets, offset, waits));
    if (!write && offset != int'(RegStrayBeats) && reset_value(offset, data) && value !== data)
      error($sformatf("reset %0d: %03h reads %08h in the first cycle after reset, reset value %08h", resets, offset,
                      value, data));
  endtask

  // every register against the reset values of the register map, then the stray beat of the first cycle
  task check_reset_values();
    int offsets[$];
    logic [31:0] expected;
    logic [31:0] value;
    bit slverr;
    int waits;
    realtime done_time;
    offsets = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegFrames, RegPixels, RegSubspace, RegRank,
                RegTau, RegStart, RegGain, RegLastBlock, RegBlocksDone, RegBlocksDropped, RegSaturated};
    for (int j = 0; j < VectorsMax; j++) offsets.push_back(int'(RegRitzBase) + 4 * j);
    if (written.exists(RegControl)) written[RegStatus] = 1;
    foreach (offsets[i]) begin
      bus_access(1'b0, offsets[i], '0, '0, 4, value, slverr, waits, done_time);
      if (written.exists(offsets[i])) continue;
      void'(reset_value(offsets[i], expected));
      if (value !== expected || slverr !== 1'b0)
        error($sformatf("reset %0d: %03h reads %08h (PSLVERR %b) after reset, reset value %08h", resets, offsets[i],
                        value, slverr, expected));
    end
    env.wait_cycles(2 * env.EventLag + 2);
    bus_access(1'b0, RegStrayBeats, '0, '0, 4, value, slverr, waits, done_time);
    if (value !== 32'd1)
      error($sformatf("reset %0d: STRAY_BEATS %0d after the beat of the first cycle, 1 expected", resets, value));
  endtask

  // after reset: first beat and access, the reset values, and the bus handed back
  task after_release();
    written.delete();
    env.coverage.sample_reset(3);
    fork
      first_beat();
      first_access();
    join
    check_reset_values();
    env.apb.lock.put();
  endtask

  // items of random traffic, with the number of their beats
  task mixed(cfi_ecf_cfg_t shape, int count, output int beats);
    int frames;
    int size;
    cfi_ecf_tb_item item;
    frames = int'(shape.frames);
    size = frames * int'(shape.pixels);
    beats = 0;
    repeat (count) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 6) item = cfi_ecf_tb_source::block(frames, int'(shape.pixels), DataRandom, FaultCutShort,
                                                      $urandom_range(1, size - 1));
      else if (choice < 10) item = cfi_ecf_tb_source::block(frames, int'(shape.pixels), DataRandom, FaultEarlyFrame,
                                                            $urandom_range(1, size - 1) | 1);
      else if (choice < 14) item = cfi_ecf_tb_source::block(frames, int'(shape.pixels), DataRandom,
                                                            FaultMissingFrame, $urandom_range(1, frames - 1));
      else if (choice < 20) item = cfi_ecf_tb_source::stray($urandom_range(1, 40));
      else if (choice < 35) item = cfi_ecf_tb_source::block(frames, int'(shape.pixels),
                                                            cfi_ecf_tb_data_e'($urandom_range(0, 5)));
      else item = cfi_ecf_tb_source::block(frames, int'(shape.pixels), DataClutter);
      beats += item.beats.size();
      env.send(item);
    end
  endtask

  task good_block(cfi_ecf_cfg_t shape);
    send_block(shape, DataClutter);
  endtask

  // the source's count of taken beats reaches a mark
  task wait_accepted(longint mark);
    while (env.driver.accepted < mark) env.wait_cycles(1);
  endtask

  // rst_ni at the point, then the first cycle and the reset values
  task reset_at(int point);
    realtime release_time;
    int size;
    longint base;
    int ahead;
    int target;
    logic [31:0] data;
    bit slverr;
    int waits;
    realtime done_time;
    cfi_ecf_exp_block block;
    bit hit;

    size = int'(cfg.frames) * int'(cfg.pixels);
    env.wait_stream_idle();
    base = env.driver.accepted;
    hit = 0;
    case (point)
      PointInput: begin
        mixed(cfg, $urandom_range(0, 2), ahead);
        good_block(cfg);
        target = $urandom_range(1, size - 1);
        wait_accepted(base + ahead + target);
        env.apb.lock.get();
        after_edge();
        hit = env.model.open && env.model.position > 0;
        pulse(fall_time(), hold_time(), release_time);
        after_release();
      end
      PointSolve: begin
        mixed(cfg, $urandom_range(0, 2), ahead);
        good_block(cfg);
        env.wait_stream_idle();
        block = env.model.blocks.size() > 0 ? env.model.blocks[$] : null;
        if (block != null) begin
          longint mark;
          mark = block.complete_cycle + size + $urandom_range(2 * int'(cfg.frames) + 30,
                                                              cfi_ecf_tb_timing::solve_of(cfg) - 1);
          while (env.cycle < mark && block.first_out_cycle < 0) env.wait_cycles(1);
        end
        env.apb.lock.get();
        after_edge();
        hit = block != null && env.model.blocks.size() > 0 && block.first_out_cycle < 0 &&
            block.complete_cycle >= 0;
        pulse(fall_time(), hold_time(), release_time);
        after_release();
      end
      PointOutput: begin
        env.sink.ready_percent = $urandom_range(15, 60);
        env.sink.stall_percent = $urandom_range(0, 8);
        mixed(cfg, $urandom_range(0, 1), ahead);
        good_block(cfg);
        target = $urandom_range(1, size - 1);
        while (env.scoreboard.position < target) env.wait_cycles(1);
        env.apb.lock.get();
        after_edge();
        hit = env.scoreboard.position > 0;
        pulse(fall_time(), hold_time(), release_time);
        env.sink.ready_percent = ready_base;
        env.sink.stall_percent = stall_base;
        after_release();
      end
      PointApb: begin
        int offset;
        logic [31:0] wdata;
        bit write;
        int fall;
        mixed(cfg, $urandom_range(0, 2), ahead);
        good_block(cfg);
        wait_accepted(base + $urandom_range(0, ahead + size - 1));
        case ($urandom_range(0, 5))
          0: offset = RegControl;
          1: offset = int'(RegFrames) + 4 * $urandom_range(0, 6);
          2: offset = RegIrqEnable;
          3: offset = cfi_ecf_tb_env::start_addr(1 - int'(cfg.start_page), $urandom_range(0, 7), $urandom_range(0, 31));
          4: offset = int'(RegBlocksDone) + 4 * $urandom_range(0, 3);
          default: offset = RegStatus;
        endcase
        write = offset != int'(RegStatus) && $urandom_range(0, 2) != 0;
        wdata = offset == int'(RegControl) ? 32'($urandom_range(0, 3)) : $urandom;

        // rst_ni falls in the setup phase, on the edge that ends it, or in the access phase
        fall = $urandom_range(0, 2);
        env.apb.lock.get();
        after_edge();
        written.delete();
        if (write) written[offset] = 1;
        fork
          bus_access(write, offset, wdata, 4'($urandom_range(1, 15)), 400, data, slverr, waits, done_time);
          begin
            if (fall == 0) pulse(100 * $urandom_range(1, 25), hold_time(), release_time);
            else if (fall == 1) pulse(0, hold_time(), release_time);
            else begin
              @(posedge env.clock_vif.clk);
              pulse(100 * $urandom_range(1, 25), hold_time(), release_time);
            end
            first_beat();
          end
        join
        hit = 1;
        if (!write && reset_value(offset, wdata) && data !== wdata)
          error($sformatf("reset %0d: %03h read across reset returns %08h, reset value %08h", resets, offset, data,
                          wdata));
        if (slverr !== 1'b0)
          error($sformatf("reset %0d: transfer to %03h held across reset ends with PSLVERR", resets, offset));
        if (done_time < release_time + 2.0 * Period - 0.01 || done_time > release_time + 2.0 * Period + 0.01)
          error($sformatf("reset %0d: transfer to %03h held across reset completed %.3f ns after the release, %.3f expected",
                          resets, offset, done_time - release_time, 2.0 * Period));
        check_reset_values();
        env.apb.lock.put();
      end
      default: begin
        cfi_ecf_cfg_t next;
        mixed(cfg, $urandom_range(0, 2), ahead);
        good_block(cfg);
        page = 1 - page;
        next = draw(page);
        if ($urandom_range(0, 1)) begin
          // a request pending while enabled and no block start comes
          env.wait_stream_idle();
          load(next);
          env.program_cfg(next);
          env.apb.lock.get();
          bus_access(1'b1, RegControl, 32'h3, 4'hF, 4, data, slverr, waits, done_time);
          env.wait_cycles($urandom_range(1, 60));
          bus_access(1'b0, RegControl, '0, '0, 4, data, slverr, waits, done_time);
          hit = data[CtrlCommitBit] === 1'b1;
          after_edge();
          pulse(fall_time(), hold_time(), release_time);
        end else begin
          // rst_ni falls after the edge that completes the COMMIT write
          load(next);
          env.program_cfg(next);
          env.apb.lock.get();
          bus_access(1'b1, RegControl, 32'h3, 4'hF, 4, data, slverr, waits, done_time);
          hit = 1;
          pulse(-1, hold_time(), release_time);
        end
        after_release();
      end
    endcase
    if (hit) reached[point]++;
    case (point)
      PointInput: env.coverage.sample_reset(1);
      PointOutput: env.coverage.sample_reset(2);
      PointApb: env.coverage.sample_reset(4);
      default: ;
    endcase
    if (cfg.start_mode == StartWarm) env.coverage.sample_reset(5);
    $display("reset %0d %s%s, %0d blocks out so far", resets, point_name(point), hit ? "" : " (point missed)",
             env.scoreboard.blocks_seen);
  endtask

  // a new legal set after reset: the reset set itself, the same warm shape as before, or a new draw
  task restart();
    cfi_ecf_cfg_t next;
    cfi_ecf_tb_item item;
    int choice;
    logic [31:0] data;
    choice = $urandom_range(0, 9);
    if (env.model.enable) env.disable_block();
    env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)));
    if (choice < 2) begin
      // the active set is the reset set
      next = CfgReset;
      page = 0;
      if (env.model.active != CfgReset) error("model: active set after reset is not the reset set");
      env.enable();
    end else begin
      page = 1 - page;
      next = draw(page);
      if (choice < 5) begin
        // same N and K in warm mode, so a warm start would show if the reset left one valid
        next.frames = cfg.frames;
        next.pixels = cfg.pixels;
        next.vectors = cfg.vectors;
        next.start_mode = StartWarm;
        next.rank = next.rank > next.vectors - 2 ? next.vectors - 2 : next.rank;
        next.rank_min = 0;
        next.rank_max = next.vectors - 2;
      end
      if ($urandom_range(0, 1)) load(next);
      env.program_cfg(next);
      env.commit();
      env.enable();
    end
    env.read(RegStatus, data);
    if (data[StatusWarmBit] !== 1'b0) error($sformatf("reset %0d: warm valid in STATUS %08h after reset", resets, data));

    // beats without a block start after ENABLE are stray until the first block start
    if ($urandom_range(0, 1)) begin
      int keep;
      item = cfi_ecf_tb_source::block(int'(cfg.frames), int'(cfg.pixels), DataRandom);
      void'(item.beats.pop_front());
      keep = $urandom_range(1, 200);
      while (item.beats.size() > keep) void'(item.beats.pop_back());
      item.label = "tail of a block after reset";
      env.send(item);
    end
    cfg = next;
    $display("reset %0d: traffic resumes with %s", resets, cfi_ecf_cfg_string(cfg));

    // blocks after the reset, mostly out in full before the next one
    traffic(cfg, $urandom_range(0, 2));
    if ($urandom_range(0, 3) != 0) env.wait_drained();
  endtask

  task body();
    int rounds;
    int order[$];
    int ahead;
    random_cfg = new();
    rounds = arg("rounds", 10);
    ready_base = arg("ready", 100);
    stall_base = arg("stalls", 0);
    env.driver.gap_percent = arg("gaps", $urandom_range(0, 15));
    env.sink.ready_percent = ready_base;
    env.sink.stall_percent = stall_base;
    $display("reset random: %0d rounds, gaps %0d%%, output ready %0d%%, long stalls %0d per mille", rounds,
             env.driver.gap_percent, ready_base, stall_base);

    // both pages loaded, since the store keeps its contents through reset
    page = $urandom_range(0, 1);
    cfg = draw(page);
    env.load_basis(0, 32, $urandom_range(0, 1));
    env.load_basis(1, 32, $urandom_range(0, 1));
    env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    fork
      bus_noise();
    join_none

    // every point once in a random order, then random points
    for (int i = 0; i < rounds; i++) order.push_back(i < Points ? i : $urandom_range(0, Points - 1));
    order.shuffle();
    foreach (order[i]) begin
      $display("reset random: round %0d, %s, reset %s", i, cfi_ecf_cfg_string(cfg), point_name(order[i]));
      reset_at(order[i]);
      restart();
    end
    mixed(cfg, $urandom_range(0, 2), ahead);
    good_block(cfg);
    env.wait_drained();
    stop_traffic_noise = 1;
    for (int point = 0; point < Points; point++) begin
      $display("reset random: %0d resets %s", reached[point], point_name(point));
      if (rounds >= Points && reached[point] == 0) error($sformatf("no reset %s", point_name(point)));
    end
  endtask

endclass
