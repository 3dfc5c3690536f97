class cfi_ecf_corr_model;

  // exact upper triangle of C[n][m] = sum of x[n] conj(x[m]) and the trace; x is the block in arrival
  // order, frame-major
  static function void run(int frames, int pixels, int xi[], int xq[], output longint c_re[32][32],
                           output longint c_im[32][32], output longint trace);
    foreach (c_re[n, m]) begin
      c_re[n][m] = 0;
      c_im[n][m] = 0;
    end
    trace = 0;
    for (int p = 0; p < pixels; p++) begin
      for (int m = 0; m < frames; m++) begin
        longint bi;
        longint bq;
        bi = longint'(xi[m * pixels + p]);
        bq = longint'(xq[m * pixels + p]);
        for (int n = 0; n <= m; n++) begin
          longint ai;
          longint aq;
          ai = longint'(xi[n * pixels + p]);
          aq = longint'(xq[n * pixels + p]);
          c_re[n][m] += ai * bi + aq * bq;
          c_im[n][m] += aq * bi - ai * bq;
        end
      end
    end
    for (int n = 0; n < frames; n++) trace += c_re[n][n];
  endfunction

endclass
