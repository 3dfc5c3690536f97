class cfi_ecf_rsqrt_model;

  // x^(-1/2) = mant * 2^exp, as the reciprocal square root unit gives it
  static function void rsqrt(bit [63:0] x, output longint unsigned mant, output int exp);
    mant = 0;
    exp = 0;
    cfi_ecf_not_implemented("rsqrt");
  endfunction

endclass
