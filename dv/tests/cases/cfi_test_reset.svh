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

  // An access whose setup phase and first access cycles fall in reset, with PSEL and PENABLE held through
  // the release. PREADY rises on the first edge after reset, so the access takes exactly one wait state.
  task access_across_reset(bit write, int offset, logic [31:0] wdata, output logic [31:0] rdata,
                           output bit slverr);
    virtual cfi_apb_if vif;
    int waits;
    vif = env.apb_vif;
    env.clock_vif.rst_n <= 1'b0;
    env.stream.flush();
    env.wait_cycles(4);
    env.apb.lock.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= 12'(offset);
    vif.pwdata <= wdata;
    vif.pstrb <= write ? 4'hF : 4'h0;
    vif.pprot <= 3'd0;
    env.wait_cycles(1);
    vif.penable <= 1'b1;
    env.wait_cycles(3);
    env.clock_vif.rst_n <= 1'b1;
    waits = 0;
    forever begin
      env.wait_cycles(1);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == 16) break;
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    env.apb.idle();
    env.apb.lock.put();
    if (waits != 1)
      error($sformatf("access to %03h held across reset: %0d wait states after the release, expected 1", offset,
                      waits));
    if (slverr !== 1'b0) error($sformatf("access to %03h held across reset: PSLVERR %b", offset, slverr));
  endtask

  // a CONTROL write and a register read, each held across the end of reset
  task held_body();
    cfi_cfg_t cfg;
    logic [31:0] data;
    bit slverr;
    bit enabled;
    cfg = CfgReset;
    env.load_polynomial(int'(cfg.page), int'(cfg.ensemble), int'(cfg.order));

    access_across_reset(1'b1, RegControl, 32'h0000_0001, data, slverr);
    env.read(RegControl, data);
    enabled = data[CtrlEnableBit] === 1'b1;
    if (!enabled) error($sformatf("CONTROL %08h after a write held across reset", data));
    env.read(RegStatus, data);
    if (data[StatusEnabledBit] !== 1'b1) error($sformatf("STATUS %08h after a write held across reset", data));
    if (env.axis_vif.tready !== 1'b1) error("TREADY low after ENABLE was written across reset");

    // a group through the block, if it came up enabled
    if (enabled) begin
      send_groups(cfg, 1);
      env.wait_drained();
      expect_records(int'(cfg.gates) * int'(cfg.beams));
    end

    access_across_reset(1'b0, RegGates, '0, data, slverr);
    if (data !== 32'(cfg.gates))
      error($sformatf("GATES read across reset returned %08h, expected %08h", data, 32'(cfg.gates)));
    env.read(RegControl, data);
    if (data[CtrlEnableBit] !== 1'b0) error($sformatf("CONTROL %08h after a read held across reset", data));
  endtask

  task body();
    cfi_cfg_t cfg;
    logic [31:0] data;
    if ($test$plusargs("apb_held")) begin
      held_body();
      return;
    end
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
