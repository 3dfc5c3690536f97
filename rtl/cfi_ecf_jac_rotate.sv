`include "cfi_assert.svh"

module cfi_ecf_jac_rotate #(
    parameter int unsigned TagW = 5,
    parameter int unsigned HW = 38,
    parameter int unsigned RotW = 29,
    parameter int unsigned RotFrac = 27
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                valid_i,
    input  logic [TagW-1:0]                     tag_i,
    input  logic                                diag_i,
    input  logic [     1:0][     1:0][2*HW-1:0] block_i,
    input  logic [     2:0][RotW-1:0]           right_i,
    input  logic [     2:0][RotW-1:0]           left_i,
    output logic                                busy_o,
    output logic                                valid_o,
    output logic [TagW-1:0]                     tag_o,
    output logic [     1:0][     1:0][2*HW-1:0] block_o
);

  localparam int unsigned ProdW = HW + RotW;
  localparam int unsigned SumW = ProdW + 2;
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (RotFrac - 1);
  localparam int unsigned Products = 12;
  localparam int unsigned RotCos = 0;
  localparam int unsigned RotSinRe = 1;
  localparam int unsigned RotSinIm = 2;

  // the twelve products of one pair of entries x, y under one rotation
  localparam int unsigned CosXRe = 0;
  localparam int unsigned CosXIm = 1;
  localparam int unsigned SinReYRe = 2;
  localparam int unsigned SinReYIm = 3;
  localparam int unsigned SinImYIm = 4;
  localparam int unsigned SinImYRe = 5;
  localparam int unsigned SinReXRe = 6;
  localparam int unsigned SinReXIm = 7;
  localparam int unsigned SinImXIm = 8;
  localparam int unsigned SinImXRe = 9;
  localparam int unsigned CosYRe = 10;
  localparam int unsigned CosYIm = 11;

  typedef logic signed [ProdW-1:0] prod_t;

  logic [3:0] valid_q;
  logic [TagW-1:0] tag_q[4];
  logic diag_q[4];
  logic signed [HW-1:0] in_re_q[2][2];
  logic signed [HW-1:0] in_im_q[2][2];
  logic signed [RotW-1:0] right_q[3];
  logic signed [RotW-1:0] left_q[3][3];
  prod_t right_prod_q[2][Products];
  logic signed [HW-1:0] mid_re_q[2][2];
  logic signed [HW-1:0] mid_im_q[2][2];
  prod_t left_prod_q[2][Products];
  logic signed [HW-1:0] mid_re[2][2];
  logic signed [HW-1:0] mid_im[2][2];
  logic signed [HW-1:0] out_re[2][2];
  logic signed [HW-1:0] out_im[2][2];

  function automatic logic signed [HW-1:0] round_sum(logic signed [SumW-1:0] sum);
    // the sum wraps to HW bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SumW-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = (sum + Half) >>> RotFrac;
    return rounded[HW-1:0];
  endfunction

  function automatic logic signed [SumW-1:0] widen(prod_t value);
    return SumW'(value);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag_q[0]  <= tag_i;
      diag_q[0] <= diag_i;
      for (int unsigned u = 0; u < 2; u++) begin
        for (int unsigned v = 0; v < 2; v++) begin
          in_re_q[u][v] <= block_i[u][v][HW-1:0];
          in_im_q[u][v] <= block_i[u][v][2*HW-1:HW];
        end
      end
      for (int unsigned r = 0; r < 3; r++) begin
        right_q[r]   <= right_i[r];
        left_q[0][r] <= left_i[r];
      end
    end
  end

  // right products, row u holds x = B[u][0] and y = B[u][1]
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      tag_q[1]  <= tag_q[0];
      diag_q[1] <= diag_q[0];
      for (int unsigned r = 0; r < 3; r++) begin
        left_q[1][r] <= left_q[0][r];
      end
      for (int unsigned u = 0; u < 2; u++) begin
        right_prod_q[u][CosXRe]   <= right_q[RotCos] * in_re_q[u][0];
        right_prod_q[u][CosXIm]   <= right_q[RotCos] * in_im_q[u][0];
        right_prod_q[u][SinReYRe] <= right_q[RotSinRe] * in_re_q[u][1];
        right_prod_q[u][SinReYIm] <= right_q[RotSinRe] * in_im_q[u][1];
        right_prod_q[u][SinImYIm] <= right_q[RotSinIm] * in_im_q[u][1];
        right_prod_q[u][SinImYRe] <= right_q[RotSinIm] * in_re_q[u][1];
        right_prod_q[u][SinReXRe] <= right_q[RotSinRe] * in_re_q[u][0];
        right_prod_q[u][SinReXIm] <= right_q[RotSinRe] * in_im_q[u][0];
        right_prod_q[u][SinImXIm] <= right_q[RotSinIm] * in_im_q[u][0];
        right_prod_q[u][SinImXRe] <= right_q[RotSinIm] * in_re_q[u][0];
        right_prod_q[u][CosYRe]   <= right_q[RotCos] * in_re_q[u][1];
        right_prod_q[u][CosYIm]   <= right_q[RotCos] * in_im_q[u][1];
      end
    end
  end

  // T = B J, x' = c x - conj(s) y and y' = s x + c y
  for (genvar u = 0; u < 2; u++) begin : gen_right_sum
    assign mid_re[u][0] = round_sum(
        widen(
            right_prod_q[u][CosXRe]
        ) - widen(
            right_prod_q[u][SinReYRe]
        ) - widen(
            right_prod_q[u][SinImYIm])
    );
    assign mid_im[u][0] = round_sum(
        widen(
            right_prod_q[u][CosXIm]
        ) - widen(
            right_prod_q[u][SinReYIm]
        ) + widen(
            right_prod_q[u][SinImYRe])
    );
    assign mid_re[u][1] = round_sum(
        widen(
            right_prod_q[u][SinReXRe]
        ) - widen(
            right_prod_q[u][SinImXIm]
        ) + widen(
            right_prod_q[u][CosYRe])
    );
    assign mid_im[u][1] = round_sum(
        widen(
            right_prod_q[u][SinReXIm]
        ) + widen(
            right_prod_q[u][SinImXRe]
        ) + widen(
            right_prod_q[u][CosYIm])
    );
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      tag_q[2]  <= tag_q[1];
      diag_q[2] <= diag_q[1];
      for (int unsigned r = 0; r < 3; r++) begin
        left_q[2][r] <= left_q[1][r];
      end
      mid_re_q <= mid_re;
      mid_im_q <= mid_im;
    end
  end

  // left products, column v holds x = T[0][v] and y = T[1][v]
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      tag_q[3]  <= tag_q[2];
      diag_q[3] <= diag_q[2];
      for (int unsigned v = 0; v < 2; v++) begin
        left_prod_q[v][CosXRe]   <= left_q[2][RotCos] * mid_re_q[0][v];
        left_prod_q[v][CosXIm]   <= left_q[2][RotCos] * mid_im_q[0][v];
        left_prod_q[v][SinReYRe] <= left_q[2][RotSinRe] * mid_re_q[1][v];
        left_prod_q[v][SinReYIm] <= left_q[2][RotSinRe] * mid_im_q[1][v];
        left_prod_q[v][SinImYIm] <= left_q[2][RotSinIm] * mid_im_q[1][v];
        left_prod_q[v][SinImYRe] <= left_q[2][RotSinIm] * mid_re_q[1][v];
        left_prod_q[v][SinReXRe] <= left_q[2][RotSinRe] * mid_re_q[0][v];
        left_prod_q[v][SinReXIm] <= left_q[2][RotSinRe] * mid_im_q[0][v];
        left_prod_q[v][SinImXIm] <= left_q[2][RotSinIm] * mid_im_q[0][v];
        left_prod_q[v][SinImXRe] <= left_q[2][RotSinIm] * mid_re_q[0][v];
        left_prod_q[v][CosYRe]   <= left_q[2][RotCos] * mid_re_q[1][v];
        left_prod_q[v][CosYIm]   <= left_q[2][RotCos] * mid_im_q[1][v];
      end
    end
  end

  // J^H T, x' = c x - s y and y' = conj(s) x + c y
  for (genvar v = 0; v < 2; v++) begin : gen_left_sum
    assign out_re[0][v] = round_sum(
        widen(
            left_prod_q[v][CosXRe]
        ) - widen(
            left_prod_q[v][SinReYRe]
        ) + widen(
            left_prod_q[v][SinImYIm])
    );
    assign out_im[0][v] = round_sum(
        widen(
            left_prod_q[v][CosXIm]
        ) - widen(
            left_prod_q[v][SinReYIm]
        ) - widen(
            left_prod_q[v][SinImYRe])
    );
    assign out_re[1][v] = round_sum(
        widen(
            left_prod_q[v][SinReXRe]
        ) + widen(
            left_prod_q[v][SinImXIm]
        ) + widen(
            left_prod_q[v][CosYRe])
    );
    assign out_im[1][v] = round_sum(
        widen(
            left_prod_q[v][SinReXIm]
        ) - widen(
            left_prod_q[v][SinImXRe]
        ) + widen(
            left_prod_q[v][CosYIm])
    );
  end

  // the pivot entry of a diagonal block is set to zero and its diagonal made real
  always_comb begin
    for (int unsigned u = 0; u < 2; u++) begin
      for (int unsigned v = 0; v < 2; v++) begin
        block_o[u][v] = {out_im[u][v], out_re[u][v]};
      end
    end
    if (diag_q[3]) begin
      block_o[0][1] = '0;
      block_o[1][0] = '0;
      block_o[0][0][2*HW-1:HW] = '0;
      block_o[1][1][2*HW-1:HW] = '0;
    end
  end

  assign valid_o = valid_q[3];
  assign tag_o   = tag_q[3];
  assign busy_o  = |valid_q;

  `CFI_ASSERT_KNOWN(RotateValidKnown, valid_o)
  `CFI_ASSERT_KNOWN(RotateInKnown, valid_i ? {tag_i, diag_i, block_i, right_i, left_i} : '0)
  `CFI_ASSERT_KNOWN(RotateOutKnown, valid_o ? {tag_o, block_o} : '0)

endmodule
