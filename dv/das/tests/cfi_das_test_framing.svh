// framing errors at the input, each case with its own counts of firings out, drops and stray beats
class cfi_das_test_framing extends cfi_das_test_base;

  cfi_das_cfg_t cfg;
  int out_expected;
  int dropped_expected;
  int stray_expected;

  task check(string what);
    env.wait_drained();
    if (env.scoreboard.firings_seen != out_expected)
      error($sformatf("%s: %0d firings out, %0d expected", what, env.scoreboard.firings_seen, out_expected));
    expect_counter(RegFiringsDone, out_expected, what);
    expect_counter(RegFiringsDropped, dropped_expected, what);
    expect_counter(RegStrayBeats, stray_expected, what);
    $display("framing: %s, %0d firings out, %0d dropped, %0d stray beats", what, out_expected, dropped_expected,
             stray_expected);
  endtask

  task good(int count = 1);
    send_firings(cfg, count);
    out_expected += count;
  endtask

  // cut short after keep beats, then dropped by the next start
  task cut_short(int keep);
    env.send_firing(cfg, 0, DataRandom, 1'b1, keep);
    dropped_expected++;
  endtask

  task stray(int count);
    send_stray(count);
    stray_expected += count;
  endtask

  // a first line with L + M past the table, all W beats discarded, or only keep of them
  task past_table(int keep = -1);
    env.send_firing(cfg, LineEntries - int'(cfg.lines) + 1 + $urandom_range(0, int'(cfg.lines) - 2), DataRandom,
                    1'b0, keep);
    dropped_expected++;
  endtask

  task body();
    string name;
    int beats;
    if (!$value$plusargs("case=%s", name)) name = "all";
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 8), arg("samples", 64), arg("lines", 2), arg("depth", 16));
    beats = cfi_das_tb_cfg::beats(cfg);
    if (cfg.lines < 2) error("framing: a first line past the table needs M of 2 or more");
    env.sink.ready_percent = arg("ready", 100);
    load(cfg);

    // the entries at the end of the table, for L + M = 512
    load(cfg, GeometryLinear, LineEntries - int'(cfg.lines));
    env.write_reg(RegIrqEnable, 32'h3F);
    env.program_cfg(cfg);
    env.commit();

    case (name)
      "cut_short": begin
        env.enable();
        good();
        cut_short(1);
        cut_short(beats / 2);
        cut_short(beats - 1);
        good(2);

        // a start that cuts a firing short and is itself dropped for its first line drops both
        cut_short(beats / 3);
        past_table();
        good();
        check("cut short after 1, W/2 and W - 1 beats, and by a start past the table");
        expect_irq(IrqDropped, 1, "cut short");
      end
      "stray_after": begin
        env.enable();
        good();
        stray(5);
        good();
        stray(1);
        good();
        stray(beats + 3);
        check("stray beats after complete firings");
        expect_irq(IrqDropped, 0, "stray beats only");
      end
      "stray_before_first": begin
        stray(7);
        env.wait_stream_idle();
        env.enable();
        stray(11);
        good(2);
        check("stray beats while disabled and before the first start");
      end
      "stray_disabled": begin
        // while ENABLE is 0 even a firing start is stray
        env.send_firing(cfg, 0, DataRandom, 1'b1);
        stray_expected += beats;
        env.wait_stream_idle();
        env.enable();
        good();
        env.wait_stream_idle();
        env.disable_block();
        env.send_firing(cfg, 0, DataRandom, 1'b0, beats / 2);
        stray_expected += beats / 2;
        stray(3);
        check("beats while ENABLE is 0");
      end
      "first_line": begin
        env.enable();
        good();
        past_table();
        good();
        // L + M = 512 exactly is still inside the table
        env.send_firing(cfg, LineEntries - int'(cfg.lines), DataRandom, 1'b1);
        out_expected++;
        past_table();
        stray(4);
        good();
        check("first line + M past 512");
        expect_irq(IrqDropped, 1, "first line past the table");
      end
      "start_in_dropped": begin
        // a firing start among the discarded beats opens a new firing, and the drop is counted once
        env.enable();
        past_table(beats / 3);
        good();
        past_table(1);
        good();
        past_table(beats - 1);
        past_table();
        good();
        check("firing start inside a firing dropped for its first line");
      end
      default: begin
        env.enable();
        for (int n = 0; n < arg("firings", 12); n++)
          case ($urandom_range(0, 4))
            0: cut_short($urandom_range(1, beats - 1));
            1: begin
              good();
              stray($urandom_range(1, 9));
            end
            2: past_table($urandom_range(0, 1) ? -1 : $urandom_range(1, beats - 1));
            default: good();
          endcase
        good();
        check("mixed framing errors");
      end
    endcase
  endtask

endclass
