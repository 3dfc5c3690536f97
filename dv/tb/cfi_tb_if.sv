interface cfi_clock_if (
  input logic clk
);
  logic rst_n;
endinterface

interface cfi_axis_if (
  input logic clk,
  input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [31:0] tdata;
  logic [1:0] tuser;
endinterface

interface cfi_apb_if (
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

interface cfi_axi_if (
  input logic clk,
  input logic rst_n
);
  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
endinterface
