`include "cfi_assert.svh"

module cfi_sram_1p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned NarrowWidthMax = 39;

  if (Depth * Width <= FlopBitsMax) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if (Width <= NarrowWidthMax) begin : gen_narrow

    localparam int unsigned MacroDepth = 2048;
    localparam int unsigned MacroAddrW = 11;
    localparam int unsigned MacroWidth = 39;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata [Rows];

    assign macro_addr  = MacroAddrW'(addr_i);
    assign macro_wdata = MacroWidth'(wdata_i);

    if (Rows == 1) begin : gen_single

      fakeram7_2048x39 u_ram (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata[0])
      );

      assign rdata_o = macro_rdata[0][Width-1:0];

    end else begin : gen_rows

      localparam int unsigned RowW = $clog2(Rows);

      logic [RowW-1:0] row;
      logic [RowW-1:0] read_row_q;

      assign row = addr_i[AddrW-1:MacroAddrW];

      for (genvar r = 0; r < Rows; r++) begin : gen_row
        fakeram7_2048x39 u_ram (
            .clk    (clk_i),
            .ce_in  (req_i && (row == RowW'(r))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (macro_rdata[r])
        );
      end

      // row select for the read data
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = macro_rdata[read_row_q][Width-1:0];

    end

  end else begin : gen_wide

    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroAddrW = 8;
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0] macro_addr;
    logic [Cols*MacroWidth-1:0] macro_wdata;
    logic [Cols*MacroWidth-1:0] macro_rdata[Rows];
    logic [RowW-1:0] row;

    assign macro_addr  = MacroAddrW'(addr_i);
    assign macro_wdata = (Cols * MacroWidth)'(wdata_i);

    if (Rows == 1) begin : gen_single_row
      assign row = '0;
    end else begin : gen_row_addr
      assign row = addr_i[AddrW-1:MacroAddrW];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        fakeram7_256x256 u_ram (
            .clk    (clk_i),
            .ce_in  (req_i && (row == RowW'(r))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows == 1) begin : gen_single_read
      assign rdata_o = macro_rdata[0][Width-1:0];
    end else begin : gen_row_read
      logic [RowW-1:0] read_row_q;

      // row select for the read data
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = macro_rdata[read_row_q][Width-1:0];
    end

  end

  `CFI_ASSERT_KNOWN(SramReqKnown, req_i)
  `CFI_ASSERT(SramAddrKnown, req_i |-> !$isunknown({we_i, addr_i}))

  if (Depth < (1 << AddrW)) begin : gen_range_check
    `CFI_ASSERT(SramAddrInRange, req_i |-> (32'(addr_i) < Depth))
  end

endmodule
