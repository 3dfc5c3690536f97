class cfi_ecf_filter_model;

  // y of one pixel in s19.12 from its ensemble x and the first rank vectors of the published basis rows
  static function void run(int frames, int rank, logic [BasisRowW-1:0] basis_rows[FramesMax], int xi[],
                           int xq[], output int yi[FramesMax], output int yq[FramesMax]);
    foreach (yi[n]) begin
      yi[n] = 0;
      yq[n] = 0;
    end
    cfi_ecf_not_implemented("projection filter");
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
