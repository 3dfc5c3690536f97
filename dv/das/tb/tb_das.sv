module tb_das;

  import cfi_das_pkg::*;
  import cfi_das_tb_pkg::*;
  import cfi_das_tests_pkg::*;

  logic clk;

  cfi_das_clock_if clock_if (.clk(clk));
  cfi_das_in_if in_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_das_out_if out_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_das_apb_if apb_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );

  // 360 MHz
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // reset falls before the first clock edge, so a random start state is reset at once
  initial begin
    int start_seed;
    clock_if.rst_n = 1'b1;
    #0.2;
    if ($value$plusargs("random_init=%d", start_seed)) begin
      if ($isunknown({apb_if.irq_done, apb_if.irq_error, in_if.tready, out_if.tvalid}))
        cfi_das_tb_report::error("random start state asked for, but the design starts unknown");
      else $display("random start state %0d", start_seed);
    end
    #0.3;
    clock_if.rst_n = 1'b0;
  end

  cfi_das_tb_dut u_dut (
    .clk     (clk),
    .clock_if(clock_if),
    .in_if   (in_if),
    .out_if  (out_if),
    .apb_if  (apb_if)
  );

  initial begin
    string name;
    cfi_das_tb_env env;
    cfi_das_test_base test;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = cfi_das_tests_pkg::create(name);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $finish;
    end
    env = new(clock_if, in_if, out_if, apb_if);
    env.test_name = name;
    test.attach(env);
    $display("test %s", name);
    #1;
    test.run();
  end

endmodule
