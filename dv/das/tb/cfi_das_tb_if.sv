interface cfi_das_clock_if (
  input logic clk
);
  logic rst_n;
endinterface

interface cfi_das_in_if (
  input logic clk,
  input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [127:0] tdata;
  logic [10:0] tuser;

  // testbench markers of a firing's own first and last beats, not connected to the block
  logic mark_first;
  logic mark_last;
endinterface

interface cfi_das_out_if (
  input logic clk,
  input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [31:0] tdata;
  logic [1:0] tuser;
  logic tlast;
endinterface

interface cfi_das_apb_if (
  input logic clk,
  input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_done;
  logic irq_error;
endinterface
