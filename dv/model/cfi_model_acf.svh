class cfi_acf_model;

  static function void run(int ensemble, int yi[], int yq[], output cfi_wide_t r0, output cfi_wide_t r1_re,
                           output cfi_wide_t r1_im);
    r0 = 0;
    r1_re = 0;
    r1_im = 0;
    for (int n = 0; n < ensemble; n++) begin
      r0 += cfi_wide_t'(yi[n]) * cfi_wide_t'(yi[n]) + cfi_wide_t'(yq[n]) * cfi_wide_t'(yq[n]);
      if (n > 0) begin
        // y[n] * conj(y[n-1])
        r1_re += cfi_wide_t'(yi[n]) * cfi_wide_t'(yi[n-1]) + cfi_wide_t'(yq[n]) * cfi_wide_t'(yq[n-1]);
        r1_im += cfi_wide_t'(yq[n]) * cfi_wide_t'(yi[n-1]) - cfi_wide_t'(yi[n]) * cfi_wide_t'(yq[n-1]);
      end
    end
  endfunction

endclass
