`include "cfi_assert.svh"

module cfi_das_ctrl_pages
  import cfi_das_pkg::*;
#(
    localparam int unsigned StrbW = ApbDataW / 8,
    localparam int unsigned Coords = 3,
    localparam int unsigned CoordIdxW = 2,
    localparam int unsigned WindowAddrW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // register window, written on the edge that ends the access
    input  logic                   position_write_i,
    input  logic                   window_write_i,
    input  logic                   page_i,
    input  logic [ChannelIdxW-1:0] channel_i,
    input  logic [  CoordIdxW-1:0] coord_i,
    input  logic [WindowAddrW-1:0] entry_i,
    input  logic [   ApbDataW-1:0] wdata_i,
    input  logic [      StrbW-1:0] strb_i,
    output logic [   ApbDataW-1:0] position_rdata_o,
    output logic [   ApbDataW-1:0] window_rdata_o,

    // geometry to the lanes
    output cfi_das_pos_t [Pages-1:0][  ChannelsMax-1:0]              positions_o,
    output logic         [Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_o
);

  function automatic logic [ApbDataW-1:0] strobe_merge(
      logic [ApbDataW-1:0] old_value, logic [ApbDataW-1:0] new_value, logic [StrbW-1:0] strb);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrbW; b++) begin
      merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  logic [ CoordW-1:0] coord[Pages][  ChannelsMax] [Coords];
  logic [WindowW-1:0] entry[Pages][WindowEntries];

  // positions, x, z and s of every channel
  for (genvar p = 0; p < Pages; p++) begin : gen_position_page
    for (genvar c = 0; c < ChannelsMax; c++) begin : gen_channel
      for (genvar j = 0; j < Coords; j++) begin : gen_coord
        logic selected;
        logic [CoordW-1:0] merged;
        logic [CoordW-1:0] value_q;

        assign selected = position_write_i && (page_i == 1'(p))
                          && (channel_i == ChannelIdxW'(c)) && (coord_i == CoordIdxW'(j));
        assign merged = CoordW'(strobe_merge(ApbDataW'(value_q), wdata_i, strb_i));

        // geometry is software state and keeps its value through reset
        always_ff @(posedge clk_i) begin
          if (selected) begin
            value_q <= merged;
          end
        end

        assign coord[p][c][j] = value_q;
      end

      assign positions_o[p][c].x = coord[p][c][0];
      assign positions_o[p][c].z = coord[p][c][1];
      assign positions_o[p][c].s = coord[p][c][2];
    end
  end

  // window entries
  for (genvar p = 0; p < Pages; p++) begin : gen_window_page
    for (genvar i = 0; i < WindowEntries; i++) begin : gen_entry
      logic selected;
      logic [WindowW-1:0] merged;
      logic [WindowW-1:0] value_q;

      assign selected = window_write_i && (page_i == 1'(p)) && (entry_i == WindowAddrW'(i));
      assign merged   = WindowW'(strobe_merge(ApbDataW'(value_q), wdata_i, strb_i));

      always_ff @(posedge clk_i) begin
        if (selected) begin
          value_q <= merged;
        end
      end

      assign entry[p][i] = value_q;
      assign window_o[p][i] = value_q;
    end
  end

  // read back, an index past the end reads zero
  logic coord_valid;
  logic entry_valid;

  assign coord_valid = (coord_i < CoordIdxW'(Coords));
  assign entry_valid = (entry_i < WindowAddrW'(WindowEntries));

  always_comb begin
    position_rdata_o = '0;
    window_rdata_o   = '0;
    for (int j = 0; j < Coords; j++) begin
      if (coord_i == CoordIdxW'(j)) begin
        position_rdata_o[CoordW-1:0] = coord[page_i][channel_i][j];
      end
    end
    for (int i = 0; i < WindowEntries; i++) begin
      if (entry_i == WindowAddrW'(i)) begin
        window_rdata_o[WindowW-1:0] = entry[page_i][i];
      end
    end
  end

  `CFI_ASSERT_KNOWN(PageWritesKnown, {position_write_i, window_write_i})
  `CFI_ASSERT(PageWriteOneKind, !(position_write_i && window_write_i))
  `CFI_ASSERT(PositionWriteMapped, position_write_i |-> coord_valid)
  `CFI_ASSERT(WindowWriteMapped, window_write_i |-> entry_valid)
  `CFI_ASSERT(PageWriteKnown, position_write_i || window_write_i |-> !$isunknown
                              ({page_i, channel_i, coord_i, entry_i, strb_i}))

endmodule
