// write port: outstanding bursts, backpressure and error responses
class cfi_test_axi extends cfi_test_base;

  task body();
    cfi_cfg_t cfg;
    string which;
    if (!$value$plusargs("case=%s", which)) which = "outstanding";
    case (which)
      // slow responses, so the ninth burst must wait for a B
      "outstanding": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 1024, 2, 1, 1, 1);
        env.memory.b_delay_min = 1200;
        env.memory.b_delay_max = 1200;
        env.setup(cfg);
        send_groups(cfg, 3);
        env.wait_drained();
        if (env.memory.max_outstanding != AxiMaxOutstanding)
          error($sformatf("at most %0d bursts outstanding, %0d expected", env.memory.max_outstanding,
                          AxiMaxOutstanding));
        expect_records(3 * 2 * 1024);
      end
      // random ready, long stalls and slow responses push back to TREADY
      "backpressure": begin
        cfg = cfi_tb_cfg::fixed(8, 2, 128, 4, 3, 5, 3);
        env.memory.aw_ready_percent = 25;
        env.memory.w_ready_percent = 40;
        env.memory.b_delay_max = 60;
        env.setup(cfg);
        send_groups(cfg, 6);

        // two banks absorb 8,192 beats, so a long hold must reach the input
        env.wait_cycles(2000);
        env.memory.stall = 1;
        env.wait_cycles(15000);
        env.memory.stall = 0;
        repeat (6) begin
          env.wait_cycles($urandom_range(500, 3000));
          env.memory.stall = 1;
          env.wait_cycles($urandom_range(500, 3000));
          env.memory.stall = 0;
        end
        env.wait_stream_idle();
        $display("backpressure: stalls=%0d", env.stream.stalls);
        if (env.stream.stalls == 0) error("the memory stalls never reached TREADY");
        env.wait_drained();
        expect_records(6 * 4 * 128);
      end
      // error responses are counted and change nothing else
      "errors": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 64, 4, 2, 3, 2);
        env.memory.error_percent = 30;
        env.memory.b_delay_max = 20;
        env.setup(cfg);
        send_groups(cfg, 6);
        env.wait_drained();
        if (env.memory.errors_sent == 0) error("no error response was sent");
        expect_records(6 * 4 * 64);
      end
      // frame done waits for the last B response of the frame
      "done": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 64, 2, 1, 1, 1);
        env.memory.b_delay_min = 3000;
        env.memory.b_delay_max = 3000;
        env.setup(cfg);
        repeat (3) begin
          int early;
          int waited;
          env.write_reg(RegIrqStatus, 32'h3F);
          send_group(cfg);
          env.wait_stream_idle();
          early = 0;
          while (env.memory.bursts_done == 0 || !env.memory.idle()) begin
            env.wait_cycles(1);
            if (env.apb_vif.irq_done === 1'b1) early++;
          end
          if (early != 0) error($sformatf("irq_done_o high for %0d cycles before the frame's last B", early));
          waited = 0;
          while (env.apb_vif.irq_done !== 1'b1 && waited < 200) begin
            env.wait_cycles(1);
            waited++;
          end
          $display("done: irq_done_o rose %0d cycles after the last B response", waited);
          if (waited == 200) error("irq_done_o did not rise after the frame's last B response");
          env.memory.bursts_done = 0;
        end
        expect_records(3 * 2 * 64);
      end
      // short lines fill the writer's line queue before its data buffer while only one channel moves
      "short_lines": begin
        cfg = cfi_tb_cfg::fixed(4, 1, arg("gates", 16), 16, 2, 1, 1);
        env.setup(cfg);
        send_groups(cfg, 6);
        repeat (8) begin
          env.memory.aw_ready_percent = 0;
          env.memory.w_ready_percent = 100;
          env.wait_cycles($urandom_range(1000, 3000));
          env.memory.aw_ready_percent = 100;
          env.memory.w_ready_percent = 0;
          env.wait_cycles($urandom_range(1000, 3000));
          env.memory.w_ready_percent = 100;
          env.wait_cycles($urandom_range(50, 400));
        end
        env.wait_stream_idle();
        env.wait_drained();
        expect_records(6 * 16 * longint'(cfg.gates));
      end
      default: error($sformatf("unknown case %s", which));
    endcase
  endtask

endclass
