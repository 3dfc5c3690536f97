`include "cfi_assert.svh"

module cfi_sram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 120,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [Width-1:0] read_data_o,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [Width-1:0] write_data_i,
    input  logic [Width-1:0] write_mask_i
);

  localparam int unsigned FlopBitsMax = 4096;

  if (Depth * Width <= FlopBitsMax) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= (mem_q[write_addr_i] & ~write_mask_i)
                             | (write_data_i & write_mask_i);
      end
      if (read_i) begin
        read_data_q <= mem_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;

  end else begin : gen_macro

    localparam int unsigned MacroDepth = 64;
    localparam int unsigned MacroAddrW = 6;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0] macro_read_addr;
    logic [MacroAddrW-1:0] macro_write_addr;
    logic [Cols*MacroWidth-1:0] macro_wdata;
    logic [Cols*MacroWidth-1:0] macro_wmask;
    logic [Cols*MacroWidth-1:0] macro_rdata[Rows];
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;

    assign macro_read_addr = MacroAddrW'(read_addr_i);
    assign macro_write_addr = MacroAddrW'(write_addr_i);
    assign macro_wdata = (Cols * MacroWidth)'(write_data_i);
    assign macro_wmask = (Cols * MacroWidth)'(write_mask_i);

    if (Rows == 1) begin : gen_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end else begin : gen_row_addr
      assign read_row  = read_addr_i[AddrW-1:MacroAddrW];
      assign write_row = write_addr_i[AddrW-1:MacroAddrW];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        fakeregfile_64x64 u_regfile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i && (read_row == RowW'(r))),
            .raddr_in (macro_read_addr),
            .rdata_out(macro_rdata[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (write_i && (write_row == RowW'(r))),
            .waddr_in (macro_write_addr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (macro_wmask[c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows == 1) begin : gen_single_read
      assign read_data_o = macro_rdata[0][Width-1:0];
    end else begin : gen_row_read
      logic [RowW-1:0] read_row_q;

      // row select for the read data
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (read_i) begin
          read_row_q <= read_row;
        end
      end

      assign read_data_o = macro_rdata[read_row_q][Width-1:0];
    end

  end

  `CFI_ASSERT_KNOWN(SramReadKnown, read_i)
  `CFI_ASSERT_KNOWN(SramWriteKnown, write_i)
  `CFI_ASSERT(SramReadAddrKnown, read_i |-> !$isunknown(read_addr_i))
  `CFI_ASSERT(SramWriteAddrKnown, write_i |-> !$isunknown(write_addr_i))

  if (Depth < (1 << AddrW)) begin : gen_range_check
    `CFI_ASSERT(SramReadInRange, read_i |-> (32'(read_addr_i) < Depth))
    `CFI_ASSERT(SramWriteInRange, write_i |-> (32'(write_addr_i) < Depth))
  end

endmodule
