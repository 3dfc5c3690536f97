package cfi_ecf_sv_pkg;

  import cfi_ecf_pkg::*;

  // lanes, one for each row of the vectors
  localparam int unsigned Lanes = FramesMax;
  localparam int unsigned LaneIdxW = FrameIdxW;

  // number formats
  localparam int unsigned CnW = 31;
  localparam int unsigned VecW = BasisW;
  localparam int unsigned WorkW = 29;
  localparam int unsigned CoefW = 32;
  localparam int unsigned ProdHW = 33;
  localparam int unsigned HW = 38;
  localparam int unsigned NormW = 61;
  localparam int unsigned RsqrtInW = 66;
  localparam int unsigned RsqrtMantW = 26;
  localparam int unsigned RsqrtExpW = 8;
  localparam int unsigned RsqrtLatency = 10;
  localparam int unsigned ColExpW = 10;
  localparam int unsigned TraceNW = 30;
  localparam int unsigned BlockExpMin = 29;
  localparam int unsigned ReportExpMin = 23;

  // multiplier operands
  localparam int unsigned OpAW = 31;
  localparam int unsigned OpBW = 33;
  localparam int unsigned ProdW = OpAW + OpBW + 1;
  localparam int unsigned AccW = 64;
  localparam int unsigned ShiftW = AccW + 2;
  localparam int unsigned ShiftAmtW = 6;
  localparam int unsigned SumW = ProdW + LaneIdxW;

  // fixed shifts of the roundings
  localparam int unsigned CoefShift = 26;
  localparam int unsigned ProdHShift = 24;
  localparam int unsigned HShift = 22;
  localparam int unsigned RotShift = 26;
  localparam int unsigned ColTarget = 27;
  localparam int signed FloorBase = 74;

  // schedule
  localparam int unsigned GsSubOffset = 9;
  localparam int unsigned GsPassExtra = 6;
  localparam int unsigned GsScaleOffset = 19;
  localparam int unsigned GsNextGap = 7;
  localparam int unsigned HProdTail = 6;
  localparam int unsigned HDotTail = 10;
  localparam int unsigned RotTail = 7;
  localparam int unsigned TickW = 8;

  typedef enum logic [3:0] {
    SeqIdle     = 4'd0,
    SeqLoad     = 4'd1,
    SeqProd     = 4'd2,
    SeqGs       = 4'd3,
    SeqHProd    = 4'd4,
    SeqHDot     = 4'd5,
    SeqJacStart = 4'd6,
    SeqJacobi   = 4'd7,
    SeqRot      = 4'd8,
    SeqRows     = 4'd9,
    SeqRowsEnd  = 4'd10,
    SeqPublish  = 4'd11
  } cfi_ecf_sv_state_e;

  // pipeline depth of an operation, issue is stage 0
  localparam int unsigned Stages = 9;

  typedef enum logic [2:0] {
    OpNone  = 3'd0,
    OpProd  = 3'd1,
    OpDot   = 3'd2,
    OpSub   = 3'd3,
    OpNorm  = 3'd4,
    OpScale = 3'd5,
    OpHDot  = 3'd6,
    OpRot   = 3'd7
  } cfi_ecf_sv_kind_e;

  // one lane operation; row is the column of C, col the written or worked column, index the column of V
  typedef struct packed {
    cfi_ecf_sv_kind_e kind;
    logic ritz;
    logic first;
    logic last;
    logic [LaneIdxW-1:0] row;
    logic [VectorIdxW-1:0] col;
    logic [VectorIdxW-1:0] index;
  } cfi_ecf_sv_op_t;

  localparam cfi_ecf_sv_op_t OpIdle = '{kind: OpNone, default: '0};

  // rounding at the end of an accumulation
  typedef enum logic [1:0] {
    SatVec   = 2'd0,
    SatWork  = 2'd1,
    SatProdH = 2'd2
  } cfi_ecf_sv_sat_e;

  typedef struct packed {
    logic left;
    logic [ShiftAmtW-1:0] amount;
  } cfi_ecf_sv_shift_t;

  typedef struct packed {
    logic signed [VecW-1:0] im;
    logic signed [VecW-1:0] re;
  } cfi_ecf_sv_vec_t;

  typedef struct packed {
    logic signed [ProdHW-1:0] im;
    logic signed [ProdHW-1:0] re;
  } cfi_ecf_sv_wide_t;

  typedef struct packed {
    logic signed [CnW-1:0] im;
    logic signed [CnW-1:0] re;
  } cfi_ecf_sv_cn_t;

  typedef struct packed {
    logic signed [OpAW-1:0] im;
    logic signed [OpAW-1:0] re;
  } cfi_ecf_sv_opa_t;

  typedef struct packed {
    logic signed [OpBW-1:0] im;
    logic signed [OpBW-1:0] re;
  } cfi_ecf_sv_opb_t;

  typedef struct packed {
    logic signed [ProdW-1:0] im;
    logic signed [ProdW-1:0] re;
  } cfi_ecf_sv_prod_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } cfi_ecf_sv_acc_t;

endpackage
