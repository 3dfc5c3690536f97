package cfi_sa_pkg;

  import cfi_pkg::*;

  // axial sums of up to AxialMax inputs of at most 2^66, split near the middle for timing
  localparam int unsigned AxSumW = AcfW + 4;
  localparam int unsigned AxLoW = (AxSumW + 1) / 2;
  localparam int unsigned AxHiW = AxSumW - AxLoW;
  localparam int unsigned SumLoW = SumW / 2;
  localparam int unsigned SumHiW = SumW - SumLoW;
  localparam int unsigned LineBufDepth = GateMax;
  localparam int unsigned StepW = GateW;

  typedef struct packed {
    logic [AxSumW-1:0] r0;
    logic [AxSumW-1:0] r1_re;
    logic [AxSumW-1:0] r1_im;
    logic [AxialW-1:0] taps;
  } cfi_sa_axial_t;

  // line buffer word, newest line first
  typedef struct packed {
    cfi_sa_axial_t newer;
    cfi_sa_axial_t older;
  } cfi_sa_word_t;

  localparam int unsigned LineBufW = $bits(cfi_sa_word_t);

  // attributes of one line of the box
  typedef struct packed {
    logic [LineW-1:0] line;
    logic group_end;
    logic frame_end;
    logic [LateralW-1:0] lateral;
    logic [GateW-1:0] gates;
  } cfi_sa_line_t;

  // axial stage to lateral stage
  typedef struct packed {
    logic token;
    logic close;
    logic first_gate;
    logic last_gate;
    logic [GateIdxW-1:0] gate;
    cfi_sa_line_t line;
    cfi_sa_axial_t axial;
  } cfi_sa_entry_t;

  // lateral stage to output register
  typedef struct packed {
    logic pop;
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_sum_t result;
  } cfi_sa_out_t;

endpackage
