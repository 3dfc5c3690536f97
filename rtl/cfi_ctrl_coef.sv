`include "cfi_assert.svh"

module cfi_ctrl_coef
  import cfi_pkg::*;
#(
    localparam int unsigned CoefBytes = CoefW / 8
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 write_i,
    input  logic [CoefAddrW-1:0] write_addr_i,
    input  logic [   OrderW-1:0] write_vector_i,
    input  logic [    CoefW-1:0] write_value_i,
    input  logic [CoefBytes-1:0] write_bytes_i,
    input  logic                 proj_read_i,
    input  logic [CoefAddrW-1:0] proj_addr_i,
    output logic [ CoefRowW-1:0] proj_data_o,
    input  logic                 sub_read_i,
    input  logic [CoefAddrW-1:0] sub_addr_i,
    output logic [ CoefRowW-1:0] sub_data_o
);

  localparam int unsigned CoefDepth = 1 << CoefAddrW;

  logic [CoefRowW-1:0] row_data;
  logic [CoefRowW-1:0] row_mask;
  logic row_write;

  logic [CoefRowW-1:0] proj_macro_data;
  logic [CoefRowW-1:0] sub_macro_data;
  logic proj_read_q;
  logic sub_read_q;
  logic [CoefRowW-1:0] proj_data_q;
  logic [CoefRowW-1:0] sub_data_q;

  // write data and bit mask for one coefficient
  always_comb begin
    row_data = {BasisMax{write_value_i}};
    row_mask = '0;
    for (int k = 0; k < BasisMax; k++) begin
      for (int b = 0; b < CoefBytes; b++) begin
        if (write_vector_i == OrderW'(k)) begin
          row_mask[k*CoefW+b*8+:8] = {8{write_bytes_i[b]}};
        end
      end
    end
  end

  assign row_write = write_i && (|write_bytes_i);

  // both copies are written together, one read port each
  cfi_sram_1r1w #(
      .Depth(CoefDepth),
      .Width(CoefRowW)
  ) u_proj_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (proj_read_i),
      .read_addr_i (proj_addr_i),
      .read_data_o (proj_macro_data),
      .write_i     (row_write),
      .write_addr_i(write_addr_i),
      .write_data_i(row_data),
      .write_mask_i(row_mask)
  );

  cfi_sram_1r1w #(
      .Depth(CoefDepth),
      .Width(CoefRowW)
  ) u_sub_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (sub_read_i),
      .read_addr_i (sub_addr_i),
      .read_data_o (sub_macro_data),
      .write_i     (row_write),
      .write_addr_i(write_addr_i),
      .write_data_i(row_data),
      .write_mask_i(row_mask)
  );

  // read data register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proj_read_q <= 1'b0;
      sub_read_q  <= 1'b0;
    end else begin
      proj_read_q <= proj_read_i;
      sub_read_q  <= sub_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (proj_read_q) begin
      proj_data_q <= proj_macro_data;
    end
    if (sub_read_q) begin
      sub_data_q <= sub_macro_data;
    end
  end

  assign proj_data_o = proj_data_q;
  assign sub_data_o  = sub_data_q;

  `CFI_ASSERT_KNOWN(CoefWriteKnown, write_i)
  `CFI_ASSERT(CoefWriteVector, write_i |-> write_vector_i < OrderW'(BasisMax))
  `CFI_ASSERT_KNOWN(CoefProjReadKnown, proj_read_i)
  `CFI_ASSERT_KNOWN(CoefSubReadKnown, sub_read_i)

endmodule
