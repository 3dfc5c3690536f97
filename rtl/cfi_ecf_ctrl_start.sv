`include "cfi_assert.svh"

module cfi_ecf_ctrl_start
  import cfi_ecf_pkg::*;
#(
    localparam int unsigned StrbW = StartWordW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // apb port, reads issued in the setup phase and writes on the access edge
    input  logic                  apb_read_i,
    input  logic [StartAddrW-1:0] apb_read_addr_i,
    output logic [ StartRowW-1:0] apb_read_data_o,
    input  logic                  apb_write_i,
    input  logic [StartAddrW-1:0] apb_write_addr_i,
    input  logic [VectorIdxW-1:0] apb_write_vector_i,
    input  logic [StartWordW-1:0] apb_write_data_i,
    input  logic [     StrbW-1:0] apb_write_strb_i,

    // solver port
    input  logic                  start_read_i,
    input  logic [StartAddrW-1:0] start_addr_i,
    output logic                  start_grant_o,
    output logic [ StartRowW-1:0] start_data_o
);

  localparam int unsigned StoreRows = 1 << StartAddrW;

  logic read;
  logic [StartAddrW-1:0] read_addr;
  logic [StartRowW-1:0] read_data;
  logic row_write;
  logic [StartRowW-1:0] row_data;
  logic [StartRowW-1:0] row_mask;

  // the apb port goes first, the solver's request waits for a cycle the apb leaves free
  assign start_grant_o = !apb_read_i && !apb_write_i;
  assign read = apb_read_i || (start_read_i && start_grant_o);
  assign read_addr = apb_read_i ? apb_read_addr_i : start_addr_i;

  // one word of the row and its selected bytes
  always_comb begin
    row_data = {VectorsMax{apb_write_data_i}};
    row_mask = '0;
    for (int j = 0; j < VectorsMax; j++) begin
      for (int b = 0; b < StrbW; b++) begin
        if (apb_write_vector_i == VectorIdxW'(j)) begin
          row_mask[j*StartWordW+b*8+:8] = {8{apb_write_strb_i[b]}};
        end
      end
    end
  end

  assign row_write = apb_write_i && (|apb_write_strb_i);

  cfi_sram_1r1w #(
      .Depth(StoreRows),
      .Width(StartRowW)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_data),
      .write_i     (row_write),
      .write_addr_i(apb_write_addr_i),
      .write_data_i(row_data),
      .write_mask_i(row_mask)
  );

  // both ports see the macro output in the cycle after their read
  assign apb_read_data_o = read_data;
  assign start_data_o = read_data;

  `CFI_ASSERT_KNOWN(StartPortsKnown, {apb_read_i, apb_write_i, start_read_i})
  `CFI_ASSERT(StartApbOneSide, !(apb_read_i && apb_write_i))
  `CFI_ASSERT(StartGrantFree, start_read_i && start_grant_o |-> !apb_read_i && !apb_write_i)
  `CFI_ASSERT(StartAddrKnown, start_read_i |-> !$isunknown(start_addr_i))
  `CFI_COVER(StartSolverWaits, start_read_i && !start_grant_o)

endmodule
