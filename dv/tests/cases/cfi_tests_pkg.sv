package cfi_tests_pkg;

  import cfi_pkg::*;
  import cfi_model_pkg::*;
  import cfi_tb_pkg::*;

  `include "cfi_test_smoke.svh"
  `include "cfi_test_throughput.svh"
  `include "cfi_test_malformed.svh"
  `include "cfi_test_commit.svh"
  `include "cfi_test_abort.svh"
  `include "cfi_test_coef.svh"
  `include "cfi_test_numeric.svh"
  `include "cfi_test_records.svh"
  `include "cfi_test_axi.svh"
  `include "cfi_test_registers.svh"
  `include "cfi_test_reset.svh"
  `include "cfi_test_random.svh"
  `include "cfi_test_writer.svh"
  `include "cfi_test_wide.svh"

  function automatic cfi_test_base create(string name);
    cfi_test_smoke smoke;
    cfi_test_throughput throughput;
    cfi_test_malformed malformed;
    cfi_test_commit_boundary commit_boundary;
    cfi_test_commit_stall commit_stall;
    cfi_test_reconfig_drain reconfig_drain;
    cfi_test_commit_race commit_race;
    cfi_test_abort abort;
    cfi_test_coef coef;
    cfi_test_numeric numeric;
    cfi_test_thresholds thresholds;
    cfi_test_lines lines;
    cfi_test_axi axi;
    cfi_test_registers registers;
    cfi_test_reset reset;
    cfi_test_random random;
    cfi_test_writer writer;
    cfi_test_wide wide;
    case (name)
      "wide": begin
        wide = new();
        return wide;
      end
      "smoke": begin
        smoke = new();
        return smoke;
      end
      "throughput": begin
        throughput = new();
        return throughput;
      end
      "malformed": begin
        malformed = new();
        return malformed;
      end
      "commit_boundary": begin
        commit_boundary = new();
        return commit_boundary;
      end
      "commit_stall": begin
        commit_stall = new();
        return commit_stall;
      end
      "commit_race": begin
        commit_race = new();
        return commit_race;
      end
      "reconfig_drain": begin
        reconfig_drain = new();
        return reconfig_drain;
      end
      "abort": begin
        abort = new();
        return abort;
      end
      "coef": begin
        coef = new();
        return coef;
      end
      "numeric": begin
        numeric = new();
        return numeric;
      end
      "thresholds": begin
        thresholds = new();
        return thresholds;
      end
      "lines": begin
        lines = new();
        return lines;
      end
      "axi": begin
        axi = new();
        return axi;
      end
      "registers": begin
        registers = new();
        return registers;
      end
      "reset": begin
        reset = new();
        return reset;
      end
      "random": begin
        random = new();
        return random;
      end
      "writer": begin
        writer = new();
        return writer;
      end
      default: return null;
    endcase
  endfunction

endpackage
