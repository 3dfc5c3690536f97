// write port: W ahead of AW, frames without a line, frame done against the B responses
class cfi_test_writer extends cfi_test_base;

  bit holding;

  // AWREADY low for long spells with short open windows between them
  task hold_aw(int low_min, int low_max, int open_min, int open_max);
    holding = 1;
    fork
      while (holding) begin
        env.memory.aw_ready_percent = 0;
        env.wait_cycles($urandom_range(low_min, low_max));
        env.memory.aw_ready_percent = 70;
        env.wait_cycles($urandom_range(open_min, open_max));
      end
    join_none
  endtask

  task stop_aw_hold();
    holding = 0;
    env.wait_cycles(2000);
    env.memory.aw_ready_percent = 100;
  endtask

  // one frame in which every slot is dropped, the first by a cut-short group when there is a slot behind it
  task empty_frame(cfi_cfg_t cfg);
    int firing;
    int ensemble;
    firing = int'(cfg.gates) * int'(cfg.beams);
    ensemble = int'(cfg.ensemble);
    for (int slot = 0; slot < int'(cfg.groups); slot++) begin
      if (slot == 0 && cfg.groups > 1) send_group(cfg, GroupCutShort, $urandom_range(1, firing * ensemble - 1));
      else if (slot % 2 == 0) send_group(cfg, GroupMissingFiring, firing * $urandom_range(1, ensemble - 1));
      else send_group(cfg, GroupEarlyFiring, firing * $urandom_range(0, ensemble - 1) + $urandom_range(1, firing - 1));
    end
  endtask

  task wait_frames_done(logic [31:0] target, int limit, string label);
    logic [31:0] frames;
    int waited;
    waited = 0;
    forever begin
      env.check_frames_done_count(frames);
      if (frames >= target || waited >= limit) break;
      env.wait_cycles(20);
      waited += 20;
    end
    $display("%s: FRAMES_DONE %0d after %0d cycles", label, frames, waited);
    if (frames != target) error($sformatf("%s: FRAMES_DONE %0d, %0d expected", label, frames, target));
  endtask

  task body();
    cfi_cfg_t cfg;
    string which;
    logic [31:0] frames;
    if (!$value$plusargs("case=%s", which)) which = "aw_hold";
    case (which)
      // W runs ahead while AWREADY is held, and the AW side then meets the outstanding limit
      "aw_hold": begin
        cfg = cfi_tb_cfg::fixed(4, 1, arg("gates", 256), 8, 2, 3, 2);
        cfg.grid_base = 64'h00F0_0000 + 64'(arg("base_offset", 0));
        env.memory.w_ready_percent = 50;
        env.memory.b_delay_min = 200;
        env.memory.b_delay_max = 400;
        env.setup(cfg);
        env.start_done_watch();
        hold_aw(200, 2000, 30, 300);
        send_groups(cfg, 6);
        env.wait_stream_idle();
        stop_aw_hold();
        env.wait_drained();
        env.stop_done_watch();
        $display("aw_hold: max outstanding %0d, at most %0d W beats ahead of their AW, %0d at the limit",
                 env.memory.max_outstanding, env.memory.max_w_ahead, env.memory.max_w_ahead_at_limit);
        if (env.memory.max_outstanding != AxiMaxOutstanding)
          error($sformatf("at most %0d bursts outstanding, %0d expected", env.memory.max_outstanding,
                          AxiMaxOutstanding));
        if (env.memory.max_w_ahead < AxiMaxBurst)
          error($sformatf("W led AW by at most %0d beats, a whole burst expected", env.memory.max_w_ahead));
        if (env.done_rises < 2) error($sformatf("irq_done_o rose %0d times", env.done_rises));
        expect_records(6 * 8 * longint'(cfg.gates));
      end
      // frames without a well-formed line are reported done and write nothing
      "empty_frames": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 64, 4, 3, 3, 2);
        env.memory.w_ready_percent = 60;
        env.memory.b_delay_min = 300;
        env.memory.b_delay_max = 600;
        env.setup(cfg);
        env.start_done_watch();

        // three empty frames behind a frame whose last B responses are held
        send_groups(cfg, 3);
        env.wait_stream_idle();
        while (!(env.scoreboard.settled() && env.memory.b_queue.size() > 0)) env.wait_cycles(1);
        env.memory.stall = 1;
        repeat (3) empty_frame(cfg);
        env.wait_cycles(3000);
        env.check_frames_done_count(frames);
        if (frames != 0) error($sformatf("FRAMES_DONE %0d while the first frame's B responses are held", frames));
        env.memory.stall = 0;
        env.wait_stream_idle();
        wait_frames_done(4, 20000, "behind a held frame");

        // empty frames with the memory stalled and nothing outstanding
        env.wait_drained();
        env.memory.stall = 1;
        for (int frame = 0; frame < 3; frame++) begin
          empty_frame(cfg);
          wait_frames_done(5 + frame, 4 * 1024 * 3 + 3000, "memory stalled");
        end
        env.memory.stall = 0;

        // good and empty frames under stall windows
        holding = 1;
        fork
          while (holding) begin
            env.wait_cycles($urandom_range(200, 1500));
            env.memory.stall = 1;
            env.wait_cycles($urandom_range(200, 1500));
            env.memory.stall = 0;
          end
        join_none
        send_groups(cfg, 3);
        repeat (2) empty_frame(cfg);
        send_groups(cfg, 3);
        repeat (3) empty_frame(cfg);
        env.wait_stream_idle();
        holding = 0;
        env.wait_cycles(1600);
        env.memory.stall = 0;
        env.wait_drained();
        env.stop_done_watch();
        wait_frames_done(14, 0, "under stall windows");
        $display("empty_frames: irq_done_o rose %0d times", env.done_rises);
        if (env.done_rises < 5) error($sformatf("irq_done_o rose %0d times, at least 5 expected", env.done_rises));
        if (env.model.counters[CountDropped] != 11 * 3) error("stimulus did not drop every slot of eleven frames");
        expect_records(3 * 3 * 4 * 64);
      end
      default: error($sformatf("unknown case %s", which));
    endcase
  endtask

endclass
