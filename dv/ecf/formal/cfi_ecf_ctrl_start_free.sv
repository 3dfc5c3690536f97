// the start-basis store with its contents left out: read data and grant are free
module cfi_ecf_ctrl_start
  import cfi_ecf_pkg::*;
#(
    localparam int unsigned StrbW = StartWordW / 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  apb_read_i,
    input  logic [StartAddrW-1:0] apb_read_addr_i,
    output logic [ StartRowW-1:0] apb_read_data_o,
    input  logic                  apb_write_i,
    input  logic [StartAddrW-1:0] apb_write_addr_i,
    input  logic [VectorIdxW-1:0] apb_write_vector_i,
    input  logic [StartWordW-1:0] apb_write_data_i,
    input  logic [     StrbW-1:0] apb_write_strb_i,
    input  logic                  start_read_i,
    input  logic [StartAddrW-1:0] start_addr_i,
    output logic                  start_grant_o,
    output logic [ StartRowW-1:0] start_data_o
);

  (* anyseq *) logic [StartRowW-1:0] row;

  assign apb_read_data_o = row;
  assign start_data_o = row;
  assign start_grant_o = !apb_read_i && !apb_write_i;

endmodule
