`include "cfi_assert.svh"

// reciprocal of a normalised mantissa, table read, slope product, interpolation
module cfi_est_recip
  import cfi_est_tables_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    // the leading one is implied, and a zero mantissa reads segment 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     MantW-1:0] mant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [RecipBaseW-1:0] recip_o
);

  localparam int unsigned FracW = MantW - 1 - RecipSegW;
  localparam int unsigned ProdW = RecipSlopeW + FracW;

  logic [RecipSegW-1:0] segment;
  logic [RecipBaseW-1:0] read_base_q;
  logic [RecipSlopeW-1:0] read_slope_q;
  logic [FracW-1:0] read_frac_q;
  logic [RecipBaseW-1:0] prod_base_q;
  logic [ProdW-1:0] prod_q;
  logic [ProdW-1:0] prod_rounded;

  assign segment = mant_i[MantW-2-:RecipSegW];

  // table read
  always_ff @(posedge clk_i) begin
    read_base_q  <= RecipBase[segment];
    read_slope_q <= RecipSlope[segment];
    read_frac_q  <= mant_i[FracW-1:0];
  end

  // slope times fraction
  always_ff @(posedge clk_i) begin
    prod_base_q <= read_base_q;
    prod_q <= read_slope_q * read_frac_q;
  end

  // the reciprocal falls across a segment
  assign prod_rounded = prod_q + ProdW'(1 << (FracW - 1));

  always_ff @(posedge clk_i) begin
    recip_o <= prod_base_q - RecipBaseW'(prod_rounded >> FracW);
  end

  `CFI_ASSERT(RecipRange,
              valid_i |-> recip_o >= RecipBaseW'(1 << 16) && recip_o <= RecipBaseW'(1 << 17))

endmodule
