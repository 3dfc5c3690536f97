class cfi_ecf_model_selftest;

  static int failures;

  static function void check_int(string what, longint seen, longint expected);
    if (seen !== expected) begin
      failures++;
      $error("ecf model self-test: %s is %0d, expected %0d", what, seen, expected);
    end
  endfunction

  static function int run();
    failures = 0;
    cfi_ecf_not_implemented("self-test");
    failures++;
    return failures;
  endfunction

endclass
