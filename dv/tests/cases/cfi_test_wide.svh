// full-scale basis words that are far from orthonormal saturate c and y, so the sums reach their widest
class cfi_test_wide extends cfi_test_base;

  task run_case(cfi_cfg_t cfg, int style, cfi_data_kind_e data, int count);
    cfi_basis_t coef;
    int refused;
    env.disable_block();
    env.wait_drained();
    foreach (coef[k, n]) begin
      case (style)
        0: coef[k][n] = (n + k) % 2 == 0 ? 32'h7FFF_FFFF : 32'h8000_0000;
        1: coef[k][n] = int'($urandom);
        default: coef[k][n] = k == 0 ? 32'h7FFF_FFFF : int'($urandom_range(32'h1FF_FFFF)) - (1 << 24);
      endcase
    end
    env.load_basis(int'(cfg.page), coef, refused);
    if (refused != 0) error("basis refused");
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_groups(cfg, count, data);
    env.wait_drained();
    $display("wide: %s basis style %0d data %s", cfg_label(cfg), style, data.name());
  endtask

  task body();
    env.write_reg(RegIrqEnable, 32'h3F);
    run_case(cfi_tb_cfg::fixed(32, 4, 16, 2, 2, 15, 3), 0, DataFullScale, 2);
    run_case(cfi_tb_cfg::fixed(32, 0, 16, 3, 1, 15, 3), 2, DataFullScale, 1);
    run_case(cfi_tb_cfg::fixed(32, 2, 16, 2, 2, 14, 2), 1, DataRandom, 2);
    run_case(cfi_tb_cfg::fixed(4, 2, 32, 2, 2, 3, 3), 1, DataFullScale, 2);
    run_case(cfi_tb_cfg::fixed(16, 1, 32, 4, 1, 15, 3), 1, DataRandom, 1);
    run_case(cfi_tb_cfg::fixed(16, 3, 32, 2, 2, 1, 1), 0, DataFullScale, 1);
  endtask

endclass
