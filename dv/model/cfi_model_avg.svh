class cfi_avg_model;

  // odd windows are centred, even ones reach one further down
  static function int window_low(int kernel);
    return -(kernel / 2);
  endfunction

  static function int window_high(int kernel);
    return (kernel - 1) / 2;
  endfunction

  function void run(int gates, int kernel_axial, int kernel_lateral, int num_lines,
                    cfi_acf_val_t lines[][], bit line_valid[], ref cfi_sum_val_t out[][]);
    out = new[num_lines];
    for (int l = 0; l < num_lines; l++) begin
      out[l] = new[gates];
      for (int g = 0; g < gates; g++) begin
        cfi_sum_val_t sum;
        sum = '{r0: 0, r1_re: 0, r1_im: 0, taps: 0};
        if (line_valid[l]) begin
          for (int dl = window_low(kernel_lateral); dl <= window_high(kernel_lateral); dl++) begin
            int line;
            line = l + dl;
            if (line < 0 || line >= num_lines || !line_valid[line]) continue;
            for (int dg = window_low(kernel_axial); dg <= window_high(kernel_axial); dg++) begin
              int gate;
              gate = g + dg;
              if (gate < 0 || gate >= gates) continue;
              sum.r0 += lines[line][gate].r0;
              sum.r1_re += lines[line][gate].r1_re;
              sum.r1_im += lines[line][gate].r1_im;
              sum.taps++;
            end
          end
        end
        out[l][g] = sum;
      end
    end
  endfunction

endclass
