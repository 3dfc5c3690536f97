package cfi_ecf_tests_pkg;

  import cfi_ecf_pkg::*;
  import cfi_ecf_model_pkg::*;
  import cfi_ecf_tb_pkg::*;

  `include "cfi_ecf_test_smoke.svh"
  `include "cfi_ecf_test_random.svh"
  `include "cfi_ecf_test_framing.svh"
  `include "cfi_ecf_test_disable.svh"
  `include "cfi_ecf_test_commit.svh"
  `include "cfi_ecf_test_basis.svh"
  `include "cfi_ecf_test_reset.svh"
  `include "cfi_ecf_test_throughput.svh"
  `include "cfi_ecf_test_latency.svh"
  `include "cfi_ecf_test_zero.svh"
  `include "cfi_ecf_test_warm.svh"
  `include "cfi_ecf_test_corner.svh"
  `include "cfi_ecf_test_reset_random.svh"
  `include "cfi_ecf_test_illegal.svh"

  function automatic cfi_ecf_test_base create(string name);
    cfi_ecf_test_smoke smoke;
    cfi_ecf_test_random random;
    cfi_ecf_test_framing framing;
    cfi_ecf_test_disable disable_test;
    cfi_ecf_test_commit commit;
    cfi_ecf_test_basis basis;
    cfi_ecf_test_reset reset;
    cfi_ecf_test_throughput throughput;
    cfi_ecf_test_latency latency;
    cfi_ecf_test_zero zero;
    cfi_ecf_test_warm warm;
    cfi_ecf_test_corner corner;
    cfi_ecf_test_reset_random reset_random;
    cfi_ecf_test_illegal illegal;
    case (name)
      "smoke": begin
        smoke = new();
        return smoke;
      end
      "random": begin
        random = new();
        return random;
      end
      "framing": begin
        framing = new();
        return framing;
      end
      "disable": begin
        disable_test = new();
        return disable_test;
      end
      "commit": begin
        commit = new();
        return commit;
      end
      "basis": begin
        basis = new();
        return basis;
      end
      "reset": begin
        reset = new();
        return reset;
      end
      "throughput": begin
        throughput = new();
        return throughput;
      end
      "latency": begin
        latency = new();
        return latency;
      end
      "zero": begin
        zero = new();
        return zero;
      end
      "warm": begin
        warm = new();
        return warm;
      end
      "corner": begin
        corner = new();
        return corner;
      end
      "reset_random": begin
        reset_random = new();
        return reset_random;
      end
      "illegal": begin
        illegal = new();
        return illegal;
      end
      default: return null;
    endcase
  endfunction

endpackage
