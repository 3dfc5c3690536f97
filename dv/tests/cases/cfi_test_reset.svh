// reset in mid-traffic, and an access on every port in the first cycle after reset
class cfi_test_reset extends cfi_test_base;

  // the first cycle after reset carries an APB read and an offered group start
  task release_with_access(int offset);
    logic [31:0] data;
    env.clock_vif.rst_n <= 1'b0;
    env.stream.flush();
    env.wait_cycles(6);
    env.send(cfi_tb_source::stray(1));
    env.wait_cycles(2);
    env.clock_vif.rst_n <= 1'b1;
    env.read(offset, data);
  endtask

  task body();
    cfi_cfg_t cfg;
    logic [31:0] data;
    cfg = cfi_tb_cfg::fixed(8, 1, 64, 4, 2, 3, 2);

    // mid-frame, with bursts outstanding
    env.memory.b_delay_max = 50;
    env.memory.aw_ready_percent = 60;
    env.setup(cfg);
    send_groups(cfg, 6);
    wait_model(1, 0, 100);
    release_with_access(RegGates);
    env.check_registers();
    if (env.axis_vif.tready !== 1'b0) error("TREADY high after reset with ENABLE clear");

    // the coefficient store keeps page 0, so no reload
    env.program_cfg(cfg);
    env.commit();
    env.write_reg(RegIrqEnable, 32'h3F);
    env.stream.flush();
    env.wait_cycles(4);
    env.enable();
    send_groups(cfg, 4);
    env.wait_drained();
    expect_records(4 * 4 * 64);

    // a reset while the memory holds every burst
    env.memory.stall = 1;
    send_groups(cfg, 2);
    env.wait_cycles(3000);
    release_with_access(RegId);
    env.memory.stall = 0;
    env.check_registers();

    // reset in the first cycles of a frame, then an offered beat in the first cycle
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_groups(cfg, 1);
    env.wait_cycles(5);
    release_with_access(RegControl);
    env.wait_cycles(50);
    if (env.stream.accepted == 0) error("no beat accepted");
    env.stream.flush();
    env.wait_cycles(4);
    env.read(RegStatus, data);
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_groups(cfg, 2);
    env.wait_drained();
    expect_records(6 * 4 * 64);
  endtask

endclass
