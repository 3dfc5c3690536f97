// the geometry pages with their contents left out: read data and the lanes' copies are free
module cfi_das_ctrl_pages
  import cfi_das_pkg::*;
#(
    localparam int unsigned StrbW = ApbDataW / 8,
    localparam int unsigned CoordIdxW = 2,
    localparam int unsigned WindowAddrW = 6
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    position_write_i,
    input  logic                                                    window_write_i,
    input  logic                                                    page_i,
    input  logic         [ChannelIdxW-1:0]                          channel_i,
    input  logic         [  CoordIdxW-1:0]                          coord_i,
    input  logic         [WindowAddrW-1:0]                          entry_i,
    input  logic         [   ApbDataW-1:0]                          wdata_i,
    input  logic         [      StrbW-1:0]                          strb_i,
    output logic         [   ApbDataW-1:0]                          position_rdata_o,
    output logic         [   ApbDataW-1:0]                          window_rdata_o,
    output cfi_das_pos_t [      Pages-1:0][  ChannelsMax-1:0]              positions_o,
    output logic         [      Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_o
);

  (* anyseq *) logic [ApbDataW-1:0] position_word;
  (* anyseq *) logic [ApbDataW-1:0] window_word;

  assign position_rdata_o = position_word;
  assign window_rdata_o = window_word;
  assign positions_o = '0;
  assign window_o = '0;

endmodule
