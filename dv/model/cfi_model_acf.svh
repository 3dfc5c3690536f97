class cfi_acf_model;

  static function void run(int ensemble, int yi[], int yq[], output longint r0, output longint r1_re,
                           output longint r1_im);
    r0 = 0;
    r1_re = 0;
    r1_im = 0;
    for (int n = 0; n < ensemble; n++) begin
      r0 += longint'(yi[n]) * yi[n] + longint'(yq[n]) * yq[n];
      if (n > 0) begin
        // y[n] * conj(y[n-1])
        r1_re += longint'(yi[n]) * yi[n-1] + longint'(yq[n]) * yq[n-1];
        r1_im += longint'(yq[n]) * yi[n-1] - longint'(yi[n]) * yq[n-1];
      end
    end
  endfunction

endclass
