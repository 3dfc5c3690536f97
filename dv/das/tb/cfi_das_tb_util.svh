class cfi_das_tb_report;

  static int errors;
  static int limit = 40;

  static function void error(string text);
    errors++;
    if (errors <= limit) $error("%s", text);
    else if (errors == limit + 1) $display("further errors are counted but not printed");
  endfunction

  static function void note(string text);
    $display("%s", text);
  endfunction

endclass

class cfi_das_tb_fixed;

  static function int round_real(real value);
    return value >= 0.0 ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
  endfunction

  // s11.16 coordinate
  static function logic [27:0] coord(real samples);
    int value;
    value = round_real(samples * 65536.0);
    return value[27:0];
  endfunction

  // s3.28 step, clamped to its range
  static function logic [31:0] step(real samples);
    real scaled;
    longint value;
    scaled = samples * 268435456.0;
    if (scaled > 2147483647.0) scaled = 2147483647.0;
    if (scaled < -2147483648.0) scaled = -2147483648.0;
    value = longint'($floor(scaled + 0.5));
    return value[31:0];
  endfunction

  // u0.32 cycles, modulo one cycle
  static function logic [31:0] cycles(real value);
    real fraction;
    longint scaled;
    fraction = value - $floor(value);
    scaled = longint'($floor(fraction * 4294967296.0));
    return scaled[31:0];
  endfunction

  static function real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(0, 1000000)) / 1000000.0;
  endfunction

  static function logic [15:0] clamp16(real value);
    int fixed;
    fixed = round_real(value);
    if (fixed > 32767) fixed = 32767;
    if (fixed < -32768) fixed = -32768;
    return fixed[15:0];
  endfunction

endclass

// what the model holds of the firing at the input
class cfi_das_tb_view;

  static function bit receiving(cfi_das_model model);
    return model.receiving;
  endfunction

  static function int position(cfi_das_model model);
    return model.position;
  endfunction

endclass
