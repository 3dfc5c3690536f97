interface cfi_ecf_clock_if (
  input logic clk
);
  logic rst_n;
endinterface

interface cfi_ecf_in_if (
  input logic clk,
  input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [31:0] tdata;
  logic [1:0] tuser;
endinterface

interface cfi_ecf_out_if (
  input logic clk,
  input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [31:0] tdata;
  logic [5:0] tuser;
  logic tlast;
endinterface

interface cfi_ecf_apb_if (
  input logic clk,
  input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_done;
  logic irq_error;
endinterface
