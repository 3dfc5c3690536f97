package cfi_tests_pkg;

  import cfi_pkg::*;
  import cfi_model_pkg::*;
  import cfi_tb_pkg::*;

  `include "cfi_test_smoke.svh"

  function automatic cfi_test_base create(string name);
    case (name)
      "smoke": begin
        cfi_test_smoke test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
