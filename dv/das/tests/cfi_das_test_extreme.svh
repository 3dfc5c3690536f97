// Sets, pages and data at the ends of their ranges: coordinates at the corners of s11.16, steps at the ends of
// s3.28 so that stepped values wrap, the half-width at both clamps, rho of 0 and 4, full-scale data, every
// shift. Half of the lines put channel 0's read position inside the record at k = 0, so some channels count.
class cfi_das_test_extreme extends cfi_das_test_base;

  static function logic [27:0] coordinate();
    case ($urandom_range(0, 5))
      0: return 28'h7FF_FFFF;
      1: return 28'h800_0000;
      2: return 28'h000_0000;
      3: return 28'hFFF_FFFF;
      default: return cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-300.0, 300.0));
    endcase
  endfunction

  static function logic [31:0] step();
    case ($urandom_range(0, 5))
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return 32'h0000_0001;
      3: return 32'hFFFF_FFFF;
      default: return $urandom;
    endcase
  endfunction

  static function real value(logic [27:0] coordinate);
    return real'($signed(coordinate)) / 65536.0;
  endfunction

  function cfi_das_tb_page page_for(cfi_das_cfg_t cfg, int first);
    cfi_das_tb_page page;
    page = new();
    page.kind = GeometryRandom;
    page.window_kind = WindowRandom;
    for (int c = 0; c < ChannelsMax; c++) begin
      page.x[c] = coordinate();
      page.z[c] = coordinate();
      page.s[c] = coordinate();
    end
    cfi_das_tb_geometry::windows($urandom_range(0, 1) ? WindowRandom : WindowRect, page);
    for (int m = 0; m < int'(cfg.lines); m++) begin
      logic [31:0] fields[LineFields];
      foreach (fields[f]) fields[f] = f >= FieldSx ? step() : 32'(coordinate());
      fields[FieldPsi0] = $urandom;
      fields[FieldPsiStep] = $urandom;
      if (m % 2 == 0) begin
        real dx;
        real dz;
        real target;
        // small steps, and T placed so that channel 0 reads the middle of its record at k = 0
        fields[FieldX0] = 32'(cfi_das_tb_fixed::coord(value(page.x[0]) + cfi_das_tb_fixed::uniform(-50.0, 50.0)));
        fields[FieldZ0] = 32'(cfi_das_tb_fixed::coord(value(page.z[0]) + cfi_das_tb_fixed::uniform(0.0, 50.0)));
        dx = value(fields[FieldX0][27:0]) - value(page.x[0]);
        dz = value(fields[FieldZ0][27:0]) - value(page.z[0]);
        target = real'(cfg.samples) / 2.0 - $sqrt(dx * dx + dz * dz);
        fields[FieldT0] = 32'(cfi_das_tb_fixed::coord(target));
        fields[FieldA0] = 32'(page.s[0]);
        fields[FieldSx] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 0.5));
        fields[FieldSz] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 0.5));
        fields[FieldTs] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 0.5));
      end
      page.set_line((first + m) % LineEntries, fields);
    end
    return page;
  endfunction

  task body();
    cfi_das_tb_cfg random_cfg;
    random_cfg = new();
    random_cfg.max_beats = arg("max_beats", 1024);
    random_cfg.max_reads = arg("max_reads", 1024);
    env.write_reg(RegIrqEnable, 32'h3F);
    for (int round = 0; round < arg("rounds", 6); round++) begin
      cfi_das_cfg_t cfg;
      cfi_das_tb_page page;
      int first;
      env.wait_drained();
      if (!random_cfg.randomize()) error("extreme: configuration randomize failed");
      cfg = random_cfg.value();
      case ($urandom_range(0, 2))
        0: cfg.rho = 0;
        1: cfg.rho = RhoMax;
        default: ;
      endcase
      case ($urandom_range(0, 2))
        0: cfg.alpha = '1;
        1: cfg.alpha = 0;
        default: ;
      endcase
      case ($urandom_range(0, 2))
        0: cfg.half_width_min = '1;
        1: cfg.half_width_min = HalfWidthMin;
        default: ;
      endcase
      cfg.shift = round == 0 ? ShiftW'(15) : ShiftW'($urandom_range(0, 15));
      first = $urandom_range(0, LineEntries - int'(cfg.lines));
      page = page_for(cfg, first);
      $display("extreme: round %0d %s, lines from %0d", round, cfi_das_tb_cfg::text(cfg), first);
      env.disable_block();
      env.load_for(cfg, page, first);
      env.program_cfg(cfg);
      env.commit();
      env.enable();
      repeat ($urandom_range(1, 3))
        env.send_firing(cfg, first, $urandom_range(0, 1) ? DataFullScale : DataRandom, 1'($urandom_range(0, 1)));
    end
  endtask

endclass
