package cfi_ecf_pkg;

  // block limits
  localparam int unsigned SampleW = 16;
  localparam int unsigned FramesMin = 8;
  localparam int unsigned FramesMax = 32;
  localparam int unsigned FramesW = 6;
  localparam int unsigned FrameIdxW = 5;
  localparam int unsigned PixelsMin = 64;
  localparam int unsigned PixelsMax = 2048;
  localparam int unsigned PixelsW = 12;
  localparam int unsigned PixelIdxW = 11;
  localparam int unsigned BlockMax = 16384;
  localparam int unsigned BlockW = 15;
  localparam int unsigned BankAddrW = 14;
  localparam int unsigned VectorsMin = 2;
  localparam int unsigned VectorsMax = 8;
  localparam int unsigned VectorsW = 4;
  localparam int unsigned VectorIdxW = 3;
  localparam int unsigned ItersMin = 1;
  localparam int unsigned ItersMax = 16;
  localparam int unsigned ItersW = 5;
  localparam int unsigned RankW = 4;
  localparam int unsigned TauW = 16;
  localparam int unsigned GainW = 4;
  localparam int unsigned Pages = 2;

  // block store, two samples a word
  localparam int unsigned StoreSamples = 32768;
  localparam int unsigned StoreWords = StoreSamples / 2;
  localparam int unsigned StoreAddrW = 14;

  // correlation sums
  localparam int unsigned CorrW = 44;
  localparam int unsigned TraceW = 46;

  // start basis, s1.14 parts packed as one 32-bit word, real in the low half
  localparam int unsigned StartW = 16;
  localparam int unsigned StartFrac = 14;
  localparam int unsigned StartWordW = 2 * StartW;
  localparam int unsigned StartRowW = VectorsMax * StartWordW;
  localparam int unsigned StartAddrW = 6;

  // published basis, s1.26 parts, one row holds element n of every vector
  localparam int unsigned BasisW = 28;
  localparam int unsigned BasisFrac = 26;
  localparam int unsigned BasisWordW = 2 * BasisW;
  localparam int unsigned BasisRowW = VectorsMax * BasisWordW;
  localparam int unsigned BasisAddrW = 5;

  // filter output, s19.12 parts
  localparam int unsigned FiltW = 32;
  localparam int unsigned FiltFrac = 12;

  // status of the last block
  localparam int unsigned RitzW = 24;
  localparam int unsigned ExpW = 7;

  // apb
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned CounterW = 32;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegControl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegFrames = 12'h020;
  localparam logic [ApbAddrW-1:0] RegPixels = 12'h024;
  localparam logic [ApbAddrW-1:0] RegSubspace = 12'h028;
  localparam logic [ApbAddrW-1:0] RegRank = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegTau = 12'h030;
  localparam logic [ApbAddrW-1:0] RegStart = 12'h034;
  localparam logic [ApbAddrW-1:0] RegGain = 12'h038;
  localparam logic [ApbAddrW-1:0] RegLastBlock = 12'h040;
  localparam logic [ApbAddrW-1:0] RegRitzBase = 12'h060;
  localparam logic [ApbAddrW-1:0] RegBlocksDone = 12'h080;
  localparam logic [ApbAddrW-1:0] RegBlocksDropped = 12'h084;
  localparam logic [ApbAddrW-1:0] RegStrayBeats = 12'h088;
  localparam logic [ApbAddrW-1:0] RegSaturated = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegStartBase = 12'h800;
  localparam logic [ApbAddrW-1:0] RegStartPageStride = 12'h400;
  localparam logic [ApbAddrW-1:0] RegStartVectorStride = 12'h080;

  // id register, block code and release
  localparam logic [15:0] BlockCode = 16'hECF0;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd1;
  localparam int unsigned IdCodeLsb = 16;
  localparam int unsigned IdMajorLsb = 8;
  localparam int unsigned IdMinorLsb = 0;
  localparam logic [31:0] BlockId = {BlockCode, VersionMajor, VersionMinor};

  // control and status bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCommitBit = 1;
  localparam int unsigned StatusEnabledBit = 0;
  localparam int unsigned StatusCommitBit = 1;
  localparam int unsigned StatusBlockOpenBit = 2;
  localparam int unsigned StatusPageLsb = 3;
  localparam int unsigned StatusBusyBit = 5;
  localparam int unsigned StatusWarmBit = 6;

  // shadow register fields
  localparam int unsigned SubspaceItersLsb = 8;
  localparam int unsigned RankAdaptiveBit = 8;
  localparam int unsigned RankMinLsb = 16;
  localparam int unsigned RankMaxLsb = 24;
  localparam int unsigned StartWarmBit = 0;
  localparam int unsigned StartPageBit = 8;

  // last block register fields
  localparam int unsigned LastRankLsb = 0;
  localparam int unsigned LastZeroLsb = 4;
  localparam int unsigned LastExpLsb = 16;
  localparam int unsigned LastValidBit = 31;

  typedef enum logic [2:0] {
    IrqDone = 3'd0,
    IrqStopped = 3'd1,
    IrqDropped = 3'd2,
    IrqSaturated = 3'd3,
    IrqConfig = 3'd4,
    IrqBasis = 3'd5
  } cfi_ecf_irq_e;

  localparam int unsigned IrqW = 6;
  localparam logic [IrqW-1:0] IrqDoneMask = 6'b000011;
  localparam logic [IrqW-1:0] IrqErrorMask = 6'b111100;

  // stream sideband
  localparam int unsigned TuserInW = 2;
  localparam int unsigned TuserOutW = 6;
  localparam int unsigned TuserFrameBit = 0;
  localparam int unsigned TuserBlockBit = 1;
  localparam int unsigned TuserPixelBit = 0;
  localparam int unsigned TuserFirstBit = 1;
  localparam int unsigned TuserRankLsb = 2;

  typedef enum logic {
    RankFixed = 1'b0,
    RankAdaptive = 1'b1
  } cfi_ecf_rank_mode_e;

  typedef enum logic {
    StartLoaded = 1'b0,
    StartWarm = 1'b1
  } cfi_ecf_start_mode_e;

  // configuration set, shadowed and active
  typedef struct packed {
    logic [FramesW-1:0] frames;
    logic [PixelsW-1:0] pixels;
    logic [VectorsW-1:0] vectors;
    logic [ItersW-1:0] iters;
    cfi_ecf_rank_mode_e rank_mode;
    logic [RankW-1:0] rank;
    logic [RankW-1:0] rank_min;
    logic [RankW-1:0] rank_max;
    logic [TauW-1:0] tau;
    cfi_ecf_start_mode_e start_mode;
    logic start_page;
    logic [GainW-1:0] gain;
  } cfi_ecf_cfg_t;

  localparam cfi_ecf_cfg_t CfgReset = '{
      frames: FramesW'(16),
      pixels: PixelsW'(512),
      vectors: VectorsW'(4),
      iters: ItersW'(4),
      rank_mode: RankFixed,
      rank: RankW'(2),
      rank_min: RankW'(0),
      rank_max: RankW'(2),
      tau: TauW'(16'h0100),
      start_mode: StartLoaded,
      start_page: 1'b0,
      gain: '0
  };

  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } cfi_ecf_iq_t;

  // markers on pixel-major sample beats
  typedef struct packed {
    logic block_first;
    logic block_last;
    logic pixel_first;
    logic pixel_last;
  } cfi_ecf_mark_t;

  // corner turn to correlator, correlator to block store, block store to filter
  typedef struct packed {
    cfi_ecf_cfg_t cfg;
    cfi_ecf_mark_t mark;
    cfi_ecf_iq_t iq;
  } cfi_ecf_beat_t;

  // basis published for one block, block store to filter
  typedef struct packed {
    logic page;
    logic [RankW-1:0] rank;
  } cfi_ecf_publish_t;

  typedef struct packed {
    cfi_ecf_publish_t basis;
    cfi_ecf_beat_t beat;
  } cfi_ecf_filt_in_t;

  typedef struct packed {
    logic signed [FiltW-1:0] q;
    logic signed [FiltW-1:0] i;
  } cfi_ecf_filt_t;

  // filter to output
  typedef struct packed {
    logic [GainW-1:0] gain;
    logic [RankW-1:0] rank;
    cfi_ecf_mark_t mark;
    cfi_ecf_filt_t y;
  } cfi_ecf_filt_beat_t;

  // one correlation sum, real diagonal has a zero imaginary part
  typedef struct packed {
    logic signed [CorrW-1:0] im;
    logic signed [CorrW-1:0] re;
  } cfi_ecf_corr_t;

  // block descriptor handed from the ingest to the corner turn
  typedef struct packed {
    cfi_ecf_cfg_t cfg;
    logic bank;
  } cfi_ecf_desc_t;

  // status of the last solved block
  typedef struct packed {
    logic [RankW-1:0] rank;
    logic [VectorsW-1:0] zero_columns;
    logic signed [ExpW-1:0] exponent;
  } cfi_ecf_status_t;

endpackage
