// numeric corner cases through the whole chain
class cfi_test_numeric extends cfi_test_base;

  function void check_expected(string which, cfi_exp_record_t record);
    int phase;
    int power;
    int variance;
    phase = int'($signed(record.data[11:0]));
    power = int'(record.data[21:12]);
    variance = int'(record.data[29:22]);
    if (which == "zero" && (phase != 0 || power != 0 || variance != 0))
      error($sformatf("model: all-zero ensemble gives phase %0d power %0d variance %0d", phase, power, variance));
    if (which == "negative" && phase != -2048)
      error($sformatf("model: alternating ensemble gives phase %0d, -2048 expected", phase));
  endfunction

  task run_case(cfi_cfg_t cfg, cfi_data_kind_e data, string which, int count);
    env.disable_block();
    env.wait_drained();
    env.model.keep_history = 1;
    env.model.history.delete();
    env.load_polynomial(int'(cfg.page), int'(cfg.ensemble), int'(cfg.order));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_groups(cfg, count, data);
    env.wait_drained();
    foreach (env.model.history[i]) check_expected(which, env.model.history[i]);
    $display("%s: E=%0d order=%0d, %0d records", which, cfg.ensemble, cfg.order, env.model.history.size());
    if (env.model.history.size() == 0) error($sformatf("%s: no records", which));
  endtask

  task body();
    string which;
    if (!$value$plusargs("case=%s", which)) which = "order";
    env.write_reg(RegIrqEnable, 32'h3F);
    case (which)
      // E equal to order plus two, every order that allows it, then the extremes of E
      "order": begin
        run_case(cfi_tb_cfg::fixed(4, 2, 32, 2, 2, 3, 2), DataDoppler, which, 2);
        run_case(cfi_tb_cfg::fixed(5, 3, 32, 2, 2, 3, 2), DataDoppler, which, 2);
        run_case(cfi_tb_cfg::fixed(6, 4, 32, 2, 2, 3, 2, 1), DataDoppler, which, 2);
        run_case(cfi_tb_cfg::fixed(12, 2, 32, 2, 1, 5, 2), DataDoppler, which, 1);
        run_case(cfi_tb_cfg::fixed(32, 0, 16, 2, 1, 15, 3), DataDoppler, which, 2);
        run_case(cfi_tb_cfg::fixed(32, 4, 16, 1, 2, 2, 1), DataFullScale, which, 2);
      end
      // R1 on the negative real axis, with and without averaging
      "negative": begin
        run_case(cfi_tb_cfg::fixed(8, 0, 32, 2, 1, 1, 1), DataAlternating, which, 2);
        run_case(cfi_tb_cfg::fixed(16, 0, 32, 2, 2, 5, 3), DataAlternating, which, 2);
      end
      "zero": begin
        run_case(cfi_tb_cfg::fixed(4, 1, 32, 2, 2, 3, 3), DataZero, which, 2);
        run_case(cfi_tb_cfg::fixed(32, 4, 16, 1, 1, 1, 1), DataZero, which, 1);
      end
      default: error($sformatf("unknown case %s", which));
    endcase
  endtask

endclass
