`include "cfi_assert.svh"

// Carry-save reduction of a set of words to a sum word and a carry word, modulo 2^Width. It is built from
// full adders only, so no carry runs along a word, and the caller adds the two words in a later stage.
module cfi_ecf_flt_csa #(
    parameter int unsigned Width  = 64,
    parameter int unsigned Inputs = 3
) (
    input  logic [Inputs-1:0][Width-1:0] word_i,
    output logic [ Width-1:0]            sum_o,
    output logic [ Width-1:0]            carry_o
);

  function automatic int unsigned count_after(int unsigned levels);
    int unsigned count;
    count = Inputs;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = Inputs;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  logic [Width-1:0] level_word[Levels+1][Inputs];

  // each level takes the words in threes, and the words left over pass on unchanged
  always_comb begin
    for (int unsigned level = 0; level <= Levels; level++) begin
      for (int unsigned n = 0; n < Inputs; n++) begin
        level_word[level][n] = '0;
      end
    end
    for (int unsigned n = 0; n < Inputs; n++) begin
      level_word[0][n] = word_i[n];
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned group = 0; group < Inputs / 3; group++) begin
        if (group < count_after(level) / 3) begin
          logic [Width-1:0] a;
          logic [Width-1:0] b;
          logic [Width-1:0] c;
          a = level_word[level][3*group];
          b = level_word[level][3*group+1];
          c = level_word[level][3*group+2];
          level_word[level+1][2*group] = a ^ b ^ c;
          level_word[level+1][2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end
      end
      for (int unsigned rest = 0; rest < 2; rest++) begin
        if (rest < count_after(level) % 3) begin
          level_word[level+1][2*(count_after(level)/3)+rest] =
              level_word[level][3*(count_after(level)/3)+rest];
        end
      end
    end
  end

  if (Inputs == 1) begin : gen_single
    assign sum_o   = level_word[Levels][0];
    assign carry_o = '0;
  end else begin : gen_pair
    assign sum_o   = level_word[Levels][0];
    assign carry_o = level_word[Levels][1];
  end

endmodule
