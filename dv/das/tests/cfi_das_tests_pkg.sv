package cfi_das_tests_pkg;

  import cfi_das_pkg::*;
  import cfi_das_model_pkg::*;
  import cfi_das_tb_pkg::*;

  `include "cfi_das_test_smoke.svh"
  `include "cfi_das_test_random.svh"
  `include "cfi_das_test_framing.svh"
  `include "cfi_das_test_disable.svh"
  `include "cfi_das_test_commit.svh"
  `include "cfi_das_test_pages.svh"
  `include "cfi_das_test_registers.svh"
  `include "cfi_das_test_reset.svh"
  `include "cfi_das_test_throughput.svh"
  `include "cfi_das_test_latency.svh"
  `include "cfi_das_test_findings.svh"
  `include "cfi_das_test_accuracy.svh"
  `include "cfi_das_test_extreme.svh"
  `include "cfi_das_test_apod.svh"

  function automatic cfi_das_test_base create(string name);
    cfi_das_test_smoke smoke;
    cfi_das_test_random random;
    cfi_das_test_framing framing;
    cfi_das_test_disable disable_test;
    cfi_das_test_commit commit;
    cfi_das_test_pages pages;
    cfi_das_test_registers registers;
    cfi_das_test_reset reset;
    cfi_das_test_throughput throughput;
    cfi_das_test_latency latency;
    cfi_das_test_findings findings;
    cfi_das_test_accuracy accuracy;
    cfi_das_test_extreme extreme;
    cfi_das_test_apod apod;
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
      "pages": begin
        pages = new();
        return pages;
      end
      "registers": begin
        registers = new();
        return registers;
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
      "findings": begin
        findings = new();
        return findings;
      end
      "accuracy": begin
        accuracy = new();
        return accuracy;
      end
      "extreme": begin
        extreme = new();
        return extreme;
      end
      "apod": begin
        apod = new();
        return apod;
      end
      default: return null;
    endcase
  endfunction

endpackage
