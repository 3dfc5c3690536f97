module tb;

  import cfi_pkg::*;
  import cfi_tb_pkg::*;
  import cfi_tests_pkg::*;

  logic clk;

  cfi_clock_if clock_if (.clk(clk));
  cfi_axis_if axis_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_apb_if apb_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_axi_if axi_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );

  // 360 MHz
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // a falling reset edge before the first clock, so a random start state is reset at once
  initial begin
    int start_seed;
    clock_if.rst_n = 1'b1;
    #0.2;

    // a random start state shows as known register outputs before reset
    if ($value$plusargs("random_init=%d", start_seed)) begin
      if ($isunknown({apb_if.irq_done, apb_if.irq_error}))
        cfi_tb_report::error("random start state asked for, but the design starts unknown");
      else $display("random start state %0d", start_seed);
    end
    #0.3;
    clock_if.rst_n = 1'b0;
  end

  cfi_tb_dut #(
    .AxiAddrW(TbAxiAddrW),
    .AxiId   (TbAxiId)
  ) u_dut (
    .clk     (clk),
    .clock_if(clock_if),
    .axis_if (axis_if),
    .axi_if  (axi_if),
    .apb_if  (apb_if)
  );

  initial begin
    string name;
    cfi_env env;
    cfi_test_base test;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = cfi_tests_pkg::create(name);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $finish;
    end
    env = new(clock_if, axis_if, apb_if, axi_if, TbAxiId);
    env.test_name = name;
    test.attach(env);
    $display("test %s", name);

    // the start state is looked at before the first reset
    #1;
    test.run();
  end

endmodule
