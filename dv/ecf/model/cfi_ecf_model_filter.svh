class cfi_ecf_filter_model;

  // coefficient C_j of one pixel, s19.16 parts
  static function void project(int frames, int vector, logic [BasisRowW-1:0] basis_rows[FramesMax], int xi[],
                               int xq[], output longint c_re, output longint c_im);
    cfi_ecf_wide_t sum_re;
    cfi_ecf_wide_t sum_im;
    bit clipped;
    sum_re = 0;
    sum_im = 0;
    for (int n = 0; n < frames; n++) begin
      cfi_ecf_wide_t vr;
      cfi_ecf_wide_t vi;
      vr = cfi_ecf_wide_t'($signed(basis_rows[n][BasisWordW*vector+:BasisW]));
      vi = cfi_ecf_wide_t'($signed(basis_rows[n][BasisWordW*vector+BasisW+:BasisW]));
      sum_re += vr * xi[n] + vi * xq[n];
      sum_im += vr * xq[n] - vi * xi[n];
    end
    c_re = longint'(cfi_ecf_saturate(cfi_ecf_round_shift(sum_re, BasisFrac - 16), 36, clipped));
    c_im = longint'(cfi_ecf_saturate(cfi_ecf_round_shift(sum_im, BasisFrac - 16), 36, clipped));
  endfunction

  // y of one pixel in s19.12 from its ensemble x and the first rank vectors of the published basis rows
  static function void run(int frames, int rank, logic [BasisRowW-1:0] basis_rows[FramesMax], int xi[],
                           int xq[], output int yi[FramesMax], output int yq[FramesMax]);
    longint c_re[VectorsMax];
    longint c_im[VectorsMax];
    bit clipped;
    for (int j = 0; j < rank; j++) project(frames, j, basis_rows, xi, xq, c_re[j], c_im[j]);
    foreach (yi[n]) begin
      yi[n] = 0;
      yq[n] = 0;
    end
    for (int n = 0; n < frames; n++) begin
      cfi_ecf_wide_t sum_re;
      cfi_ecf_wide_t sum_im;
      sum_re = (cfi_ecf_wide_t'(xi[n]) <<< (BasisFrac + 16)) + (cfi_ecf_wide_t'(1) <<< (BasisFrac + 3));
      sum_im = (cfi_ecf_wide_t'(xq[n]) <<< (BasisFrac + 16)) + (cfi_ecf_wide_t'(1) <<< (BasisFrac + 3));
      for (int j = 0; j < rank; j++) begin
        cfi_ecf_wide_t vr;
        cfi_ecf_wide_t vi;
        vr = cfi_ecf_wide_t'($signed(basis_rows[n][BasisWordW*j+:BasisW]));
        vi = cfi_ecf_wide_t'($signed(basis_rows[n][BasisWordW*j+BasisW+:BasisW]));
        sum_re -= vr * c_re[j] - vi * c_im[j];
        sum_im -= vr * c_im[j] + vi * c_re[j];
      end
      yi[n] = int'(cfi_ecf_saturate(sum_re >>> (BasisFrac + 4), FiltW, clipped));
      yq[n] = int'(cfi_ecf_saturate(sum_im >>> (BasisFrac + 4), FiltW, clipped));
    end
  endfunction

  // one part of an output sample: y (s19.12 integer) times 2^gain, rounded half up and saturated
  static function logic [SampleW-1:0] output_part(int y, int gain, output bit clipped);
    cfi_ecf_wide_t value;
    value = cfi_ecf_round_shift(cfi_ecf_wide_t'(y) <<< gain, FiltFrac);
    return SampleW'(cfi_ecf_saturate(value, SampleW, clipped));
  endfunction

  // output tdata of one sample, I in the low half; saturated when either part clips
  static function logic [31:0] output_sample(int yi, int yq, int gain, output bit saturated);
    bit clip_i;
    bit clip_q;
    logic [31:0] tdata;
    tdata[15:0] = output_part(yi, gain, clip_i);
    tdata[31:16] = output_part(yq, gain, clip_q);
    saturated = clip_i | clip_q;
    return tdata;
  endfunction

endclass
