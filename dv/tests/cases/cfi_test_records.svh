// thresholds and flash at their boundaries, on replayed data
class cfi_test_thresholds extends cfi_test_base;

  cfi_tb_group groups[$];

  task replay(cfi_cfg_t cfg);
    env.program_cfg(cfg);
    env.commit();
    env.model.history.delete();
    foreach (groups[i]) env.send(groups[i]);
    env.wait_drained();
  endtask

  function int field(int index, int lsb, int width);
    logic [31:0] data;
    data = env.model.history[index].data;
    return int'((data >> lsb) & ((1 << width) - 1));
  endfunction

  task body();
    cfi_cfg_t cfg;
    int flashed;
    int counted;
    int power;
    int phase;
    cfg = cfi_tb_cfg::fixed(8, 1, 64, 1, 1, 3, 1);
    env.model.keep_history = 1;
    env.setup(cfg);
    groups.push_back(cfi_tb_source::make(cfg, GroupGood, 0, DataDoppler));
    replay(cfg);

    // power, variance, velocity limit and tissue power equal to the values of chosen gates
    for (int gate = 3; gate < 60; gate += 11) begin
      power = field(gate, 12, 10);
      phase = int'($signed(env.model.history[gate].data[11:0]));
      cfg.power_thresh = PowerW'(power);
      cfg.var_thresh = VarW'(field(gate + 1, 22, 8));
      cfg.vel_limit = VelLimitW'(phase < 0 ? -phase : phase);
      cfg.tissue_power = PowerW'(field(gate + 2, 12, 10));
      replay(cfg);
      cfg.power_thresh = PowerW'(power + 1);
      cfg.vel_limit = VelLimitW'((phase < 0 ? -phase : phase) - 1);
      replay(cfg);
    end

    // flash gate count at count - 1, count, count + 1 and off
    cfg.power_thresh = 0;
    cfg.var_thresh = 255;
    cfg.vel_limit = 0;
    cfg.tissue_power = 1023;
    // the flash power whose gate count lies nearest the middle of the line
    counted = 0;
    foreach (env.model.history[i]) begin
      int candidate;
      candidate = 0;
      foreach (env.model.history[j]) if (field(j, 12, 10) >= field(i, 12, 10)) candidate++;
      if (counted == 0 || (candidate - 32) * (candidate - 32) < (counted - 32) * (counted - 32)) begin
        counted = candidate;
        cfg.flash_power = PowerW'(field(i, 12, 10));
      end
    end
    if (counted < 2) error("flash case: fewer than two gates above any power");
    flashed = 0;
    for (int delta = -1; delta <= 1; delta++) begin
      cfg.flash_count = GateW'(counted + delta);
      replay(cfg);
      if (env.model.history[0].data[31]) flashed++;
    end
    cfg.flash_count = 0;
    replay(cfg);
    if (env.model.history[0].data[31]) error("model: flash with the gate count at 0");
    if (flashed != 2) error($sformatf("model: %0d of the three flash counts flagged, 2 expected", flashed));
    expect_records(64 * 16);
  endtask

endclass

// line lengths and addresses: G not a multiple of four, 4 KB splits
class cfi_test_lines extends cfi_test_base;

  task run_case(cfi_cfg_t cfg, int count);
    env.disable_block();
    env.wait_drained();
    env.load_polynomial(int'(cfg.page), int'(cfg.ensemble), int'(cfg.order));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_groups(cfg, count);
    env.wait_drained();
  endtask

  task body();
    cfi_cfg_t cfg;
    string which;
    if (!$value$plusargs("case=%s", which)) which = "gates";
    env.write_reg(RegIrqEnable, 32'h3F);
    case (which)
      "gates": begin
        for (int gates = 17; gates <= 19; gates++) begin
          cfg = cfi_tb_cfg::fixed(4, 1, gates, 3, 2, 3, 2);
          cfg.grid_base = 64'h00AB_CDE0 + 64'(gates) * 64'h1000;
          cfg.line_pitch = PitchW'(((4 * gates + 15) / 16) * 16);
          run_case(cfg, 2);
        end
        expect_records(2 * 3 * (17 + 18 + 19));
      end
      // lines crossing 4 KB at several offsets, one line longer than 4 KB
      "split": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 1024, 2, 2, 1, 1);
        cfg.grid_base = 64'h12_3456_7F10;
        cfg.line_pitch = 4096 + 16 * 37;
        run_case(cfg, 2);
        cfg = cfi_tb_cfg::fixed(4, 1, 100, 8, 1, 1, 1);
        cfg.grid_base = 64'h0000_0FD0;
        cfg.line_pitch = 400 + 16 * 3;
        run_case(cfg, 2);
        cfg = cfi_tb_cfg::fixed(4, 1, 16, 16, 2, 1, 1);
        cfg.grid_base = 64'hFF_FFF0_0FE0;
        cfg.line_pitch = 4096 - 16;
        run_case(cfg, 2);
        expect_records(2 * 2 * 1024 + 2 * 8 * 100 + 2 * 16 * 16);
      end
      // the largest frame: 4,080 lines at the largest pitch, base bits above the bus width set
      "large": begin
        cfg = cfi_tb_cfg::fixed(4, 1, 16, 16, 255, 3, 3);
        cfg.grid_base = 64'hABCD_EF01_2345_6780;
        cfg.line_pitch = 24'hFF_FFF0;
        run_case(cfg, 255);
        cfg = cfi_tb_cfg::fixed(4, 0, 16, 1, 255, 2, 2);
        cfg.grid_base = 64'h0000_00F0_0000_0000;
        cfg.line_pitch = 24'h00_1000;
        run_case(cfg, 255);
        expect_records(255 * 16 * 16 + 255 * 16);
      end
      // pitches above 16 KB with unlike patterns in the pitch's upper and lower ten beat bits, thousands of lines
      "pitch": begin
        longint unsigned expected;
        cfg = cfi_tb_cfg::fixed(4, 1, 16, 16, 255, 3, 3);
        cfg.grid_base = 64'h80_1234_5670;
        cfg.line_pitch = 24'h5A_5A50;
        run_case(cfg, 255);
        cfg = cfi_tb_cfg::fixed(4, 0, 16, 13, 200, 2, 2);
        cfg.grid_base = 64'h0000_0FF0;
        cfg.line_pitch = 24'h00_4010;
        run_case(cfg, 200);
        cfg = cfi_tb_cfg::fixed(4, 1, 16, 16, 255, 1, 1);
        cfg.grid_base = 64'h0;
        cfg.line_pitch = 24'h80_0000;
        run_case(cfg, 255);
        cfg = cfi_tb_cfg::fixed(5, 2, 48, 11, 220, 5, 2);
        cfg.grid_base = 64'h12_3456_7890;
        cfg.line_pitch = PitchW'(32'($urandom_range(24'h00_0401, 24'h0F_FFFF)) << 4);
        run_case(cfg, 220);
        $display("pitch: last case pitch %06h", cfg.line_pitch);
        expected = 255 * 16 * 16 + 200 * 13 * 16 + 255 * 16 * 16 + 220 * 11 * 48;
        expect_records(expected);
      end
      default: error($sformatf("unknown case %s", which));
    endcase
  endtask

endclass
