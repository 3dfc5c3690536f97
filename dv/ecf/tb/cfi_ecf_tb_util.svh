class cfi_ecf_tb_report;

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

// start-basis pages as software would load them, s1.14 parts
typedef logic [31:0] cfi_ecf_tb_page_t[VectorsMax][FramesMax];

class cfi_ecf_tb_basis;

  static function logic [15:0] to_fixed(real value);
    int result;
    real scaled;
    scaled = value * real'(1 << StartFrac);
    result = scaled >= 0.0 ? $rtoi(scaled + 0.5) : -$rtoi(-scaled + 0.5);
    if (result > 32767) result = 32767;
    if (result < -32768) result = -32768;
    return result[15:0];
  endfunction

  static function real uniform();
    return real'($urandom_range(0, 2000000)) / 1000000.0 - 1.0;
  endfunction

  // Gram-Schmidt of complex vectors over elements 0..N-1, twice per column
  static function void orthonormalize(int frames, ref real re[VectorsMax][FramesMax],
                                      ref real im[VectorsMax][FramesMax], ref cfi_ecf_tb_page_t page);
    for (int j = 0; j < VectorsMax; j++) begin
      real norm;
      repeat (2) begin
        for (int i = 0; i < j; i++) begin
          real dot_re;
          real dot_im;
          dot_re = 0.0;
          dot_im = 0.0;
          for (int n = 0; n < frames; n++) begin
            dot_re += re[i][n] * re[j][n] + im[i][n] * im[j][n];
            dot_im += re[i][n] * im[j][n] - im[i][n] * re[j][n];
          end
          for (int n = 0; n < frames; n++) begin
            re[j][n] -= dot_re * re[i][n] - dot_im * im[i][n];
            im[j][n] -= dot_re * im[i][n] + dot_im * re[i][n];
          end
        end
      end
      norm = 0.0;
      for (int n = 0; n < frames; n++) norm += re[j][n] * re[j][n] + im[j][n] * im[j][n];
      norm = $sqrt(norm);
      if (norm < 1.0e-9) norm = 1.0;
      for (int n = 0; n < frames; n++) begin
        re[j][n] /= norm;
        im[j][n] /= norm;
      end
    end
    foreach (page[j, n]) page[j][n] = '0;
    for (int j = 0; j < VectorsMax; j++)
      for (int n = 0; n < frames; n++) page[j][n] = {to_fixed(im[j][n]), to_fixed(re[j][n])};
  endfunction

  // Legendre-like polynomials in slow time, real
  static function void polynomial(int frames, ref cfi_ecf_tb_page_t page);
    real re[VectorsMax][FramesMax];
    real im[VectorsMax][FramesMax];
    real centre;
    centre = real'(frames - 1) / 2.0;
    for (int j = 0; j < VectorsMax; j++)
      for (int n = 0; n < FramesMax; n++) begin
        re[j][n] = 1.0;
        im[j][n] = 0.0;
        for (int d = 0; d < j; d++) re[j][n] *= (real'(n) - centre) / centre;
      end
    orthonormalize(frames, re, im, page);
  endfunction

  static function void random_orthonormal(int frames, ref cfi_ecf_tb_page_t page);
    real re[VectorsMax][FramesMax];
    real im[VectorsMax][FramesMax];
    foreach (re[j, n]) begin
      re[j][n] = uniform();
      im[j][n] = uniform();
    end
    orthonormalize(frames, re, im, page);
  endfunction

  // any bit pattern, the store takes what software writes
  static function void raw(ref cfi_ecf_tb_page_t page);
    foreach (page[j, n]) page[j][n] = $urandom;
  endfunction

endclass
