// every framing fault, each followed by a good block that must come out
class cfi_ecf_test_framing extends cfi_ecf_test_base;

  cfi_ecf_cfg_t cfg;
  longint unsigned dropped;
  longint unsigned stray;
  longint unsigned done;

  task check_counts(string what);
    env.wait_stream_idle();
    expect_counter(RegBlocksDropped, dropped, what);
    expect_counter(RegStrayBeats, stray, what);
  endtask

  task good(int count = 1);
    send_blocks(cfg, count);
    done += count;
  endtask

  task run_case(string name);
    int size;
    int pixels;
    int frames;
    pixels = int'(cfg.pixels);
    frames = int'(cfg.frames);
    size = pixels * frames;
    $display("framing: %s", name);
    case (name)
      // block start before N frames: the start opens the next block
      "cut_short": begin
        send_block(cfg, DataClutter, FaultCutShort, size / 2);
        dropped++;

        // a request pending when the cutting start arrives applies on that edge
        env.wait_stream_idle();
        env.commit();
        env.wait_cycles(3);
        good();
        send_block(cfg, DataClutter, FaultCutShort, size - 1);
        dropped++;
        good();
        send_block(cfg, DataClutter, FaultCutShort, 1);
        dropped++;
        good();
      end
      // frame start inside a frame: the block is dropped, that beat and the rest of the block are stray
      "early_frame": begin
        int position;
        position = pixels + pixels / 2;
        send_block(cfg, DataClutter, FaultEarlyFrame, position);
        dropped++;
        stray += size - position;
        good();
        position = size - 1;
        send_block(cfg, DataClutter, FaultEarlyFrame, position);
        dropped++;
        stray += 1;
        good();
      end
      "missing_frame": begin
        send_block(cfg, DataClutter, FaultMissingFrame, 1);
        dropped++;
        stray += size - pixels;
        good();
        send_block(cfg, DataClutter, FaultMissingFrame, frames - 1);
        dropped++;
        stray += pixels;
        good();
      end
      // beats after the P·N-th beat are stray and the block before them is output
      "stray_after": begin
        good();
        send_stray(1, 0);
        good();
        send_stray(17, 1);
        stray += 18;
        good();
      end
      "stray_before_first": begin
        env.wait_stream_idle();
        env.disable_block();
        env.wait_drained();
        env.enable();
        send_stray(25, 1);
        stray += 25;
        good();
      end
      "stray_disabled": begin
        env.wait_stream_idle();
        env.disable_block();
        env.wait_drained();
        send_block(cfg, DataClutter);
        send_stray(9, 1);
        stray += size + 9;
        env.wait_stream_idle();
        env.enable();
        good();
      end
      // a last frame with extra beats: complete, then stray
      "long_last_one": begin
        good();
        send_stray(1, 0);
        stray += 1;
        good();
      end
      "long_last_many": begin
        good();
        send_stray(3 * pixels + 5, 0);
        stray += 3 * pixels + 5;
        good();
      end
      // a middle frame with one extra beat: no frame start where it is due, so a drop
      "long_middle": begin
        send_block(cfg, DataClutter, FaultLongFrame, frames / 2, 1);
        dropped++;
        stray += size + 1 - (frames / 2 + 1) * pixels;
        good();
        send_block(cfg, DataClutter, FaultLongFrame, 0, 1);
        dropped++;
        stray += size + 1 - pixels;
        good();
      end
      // STRAY_BEATS cleared while stray beats arrive every cycle; the model bounds the count that follows
      "clear_under_stray": begin
        logic [31:0] data;
        good();
        env.wait_stream_idle();
        send_stray(400, 1);
        env.wait_cycles(150);
        env.coverage.sample_race(6);
        env.write_reg(RegStrayBeats, 32'h0);
        env.wait_stream_idle();
        env.wait_cycles(2 * env.EventLag + 2);
        env.read(RegStrayBeats, data);
        if (data > 400 || data < 200) error($sformatf("clear under stray beats: %0d counted after the clear", data));
        env.write_reg(RegStrayBeats, 32'h0);
        stray = 0;
        good();
      end
      default: error($sformatf("framing: no case %s", name));
    endcase
    check_counts(name);
  endtask

  task body();
    string name;
    string names[$];
    cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 8), arg("pixels", 64), 4, 2, 2);
    env.driver.gap_percent = arg("gaps", 10);
    env.setup(cfg);
    good();
    if ($value$plusargs("case=%s", name)) names.push_back(name);
    else names = '{"cut_short", "early_frame", "missing_frame", "stray_after", "stray_before_first", "stray_disabled",
                   "long_last_one", "long_last_many", "long_middle", "clear_under_stray"};
    foreach (names[i]) run_case(names[i]);
    env.wait_drained();
    expect_counter(RegBlocksDone, done, "framing");
    if (env.scoreboard.blocks_seen != done)
      error($sformatf("framing: %0d blocks out, %0d expected", env.scoreboard.blocks_seen, done));
  endtask

endclass
