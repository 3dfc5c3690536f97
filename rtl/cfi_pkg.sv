package cfi_pkg;

  // acquisition limits
  localparam int unsigned SampleW = 16;
  localparam int unsigned EnsMin = 4;
  localparam int unsigned EnsMax = 32;
  localparam int unsigned EnsW = 6;
  localparam int unsigned EnsIdxW = 5;
  localparam int unsigned OrderMax = 4;
  localparam int unsigned OrderW = 3;
  localparam int unsigned BasisMax = OrderMax + 1;
  localparam int unsigned GateMin = 16;
  localparam int unsigned GateMax = 1024;
  localparam int unsigned GateW = 11;
  localparam int unsigned GateIdxW = 10;
  localparam int unsigned BeamMax = 16;
  localparam int unsigned BeamW = 5;
  localparam int unsigned BeamIdxW = 4;
  localparam int unsigned SlotMax = 255;
  localparam int unsigned SlotW = 8;
  localparam int unsigned LineW = 12;
  localparam int unsigned GroupMax = 32768;
  localparam int unsigned GroupW = 16;
  localparam int unsigned BankAddrW = 15;
  localparam int unsigned FiringW = 14;

  // spatial kernel
  localparam int unsigned AxialMax = 15;
  localparam int unsigned AxialW = 4;
  localparam int unsigned LateralMax = 3;
  localparam int unsigned LateralW = 2;
  localparam int unsigned TapW = 6;

  // number formats
  localparam int unsigned CoefW = 32;
  localparam int unsigned CoefFrac = 30;
  localparam int unsigned CoefPages = 2;
  localparam int unsigned CoefAddrW = 6;
  localparam int unsigned CoefRowW = BasisMax * CoefW;
  localparam int unsigned CoefReadLatency = 2;
  localparam int unsigned ProjW = 35;
  localparam int unsigned ProjFrac = 16;
  localparam int unsigned FiltW = 31;
  localparam int unsigned FiltFrac = 12;
  localparam int unsigned AcfW = 67;
  localparam int unsigned AcfFrac = 24;
  localparam int unsigned SumW = 73;
  localparam int unsigned PhaseW = 12;
  localparam int unsigned PowerW = 10;
  localparam int unsigned VarW = 8;
  localparam int unsigned VelLimitW = 12;

  // output
  localparam int unsigned RecordW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned RecordsPerBeat = AxiDataW / RecordW;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxiMaxOutstanding = 8;
  localparam int unsigned AddrMaxW = 64;
  localparam int unsigned PitchW = 24;

  // apb
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned CounterW = 32;

  // record fields
  localparam int unsigned RecPhaseLsb = 0;
  localparam int unsigned RecPowerLsb = 12;
  localparam int unsigned RecVarLsb = 22;
  localparam int unsigned RecFlowBit = 30;
  localparam int unsigned RecFlashBit = 31;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegControl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegEnsemble = 12'h020;
  localparam logic [ApbAddrW-1:0] RegFilter = 12'h024;
  localparam logic [ApbAddrW-1:0] RegGates = 12'h028;
  localparam logic [ApbAddrW-1:0] RegBeams = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegGroups = 12'h030;
  localparam logic [ApbAddrW-1:0] RegKernel = 12'h034;
  localparam logic [ApbAddrW-1:0] RegPowerThresh = 12'h038;
  localparam logic [ApbAddrW-1:0] RegVarThresh = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegReject = 12'h040;
  localparam logic [ApbAddrW-1:0] RegFlash = 12'h044;
  localparam logic [ApbAddrW-1:0] RegGridBaseLo = 12'h048;
  localparam logic [ApbAddrW-1:0] RegGridBaseHi = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegLinePitch = 12'h050;
  localparam logic [ApbAddrW-1:0] RegGroupsAccepted = 12'h080;
  localparam logic [ApbAddrW-1:0] RegGroupsDropped = 12'h084;
  localparam logic [ApbAddrW-1:0] RegBeatsDiscarded = 12'h088;
  localparam logic [ApbAddrW-1:0] RegFramesDone = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegFlashLines = 12'h090;
  localparam logic [ApbAddrW-1:0] RegAxiErrors = 12'h094;
  localparam logic [ApbAddrW-1:0] RegCoefBase = 12'h800;
  localparam logic [ApbAddrW-1:0] RegCoefPageStride = 12'h400;
  localparam logic [ApbAddrW-1:0] RegCoefVectorStride = 12'h080;

  // id register, block code and release
  localparam logic [15:0] BlockCode = 16'hCF1D;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd1;
  localparam int unsigned IdCodeLsb = 16;
  localparam int unsigned IdMajorLsb = 8;
  localparam int unsigned IdMinorLsb = 0;
  localparam logic [31:0] BlockId = {BlockCode, VersionMajor, VersionMinor};

  // control and interrupt bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCommitBit = 1;
  localparam int unsigned StatusEnabledBit = 0;
  localparam int unsigned StatusCommitBit = 1;
  localparam int unsigned StatusFrameBit = 2;
  localparam int unsigned StatusPageLsb = 3;

  // shadow register fields
  localparam int unsigned FilterPageBit = 8;
  localparam int unsigned KernelLateralLsb = 8;
  localparam int unsigned RejectTissueLsb = 16;
  localparam int unsigned FlashCountLsb = 16;
  localparam int unsigned AlignLsb = 4;

  typedef enum logic [2:0] {
    IrqDone = 3'd0,
    IrqAborted = 3'd1,
    IrqDropped = 3'd2,
    IrqConfig = 3'd3,
    IrqCoef = 3'd4,
    IrqAxi = 3'd5
  } cfi_irq_e;

  localparam int unsigned IrqW = 6;
  localparam logic [IrqW-1:0] IrqDoneMask = 6'b000001;
  localparam logic [IrqW-1:0] IrqErrorMask = 6'b111100;

  // axi response codes
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } cfi_axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize16 = 3'd4;

  // configuration set, shadowed and active
  typedef struct packed {
    logic [EnsW-1:0] ensemble;
    logic [OrderW-1:0] order;
    logic page;
    logic [GateW-1:0] gates;
    logic [BeamW-1:0] beams;
    logic [SlotW-1:0] groups;
    logic [AxialW-1:0] kernel_axial;
    logic [LateralW-1:0] kernel_lateral;
    logic [PowerW-1:0] power_thresh;
    logic [VarW-1:0] var_thresh;
    logic [VelLimitW-1:0] vel_limit;
    logic [PowerW-1:0] tissue_power;
    logic [PowerW-1:0] flash_power;
    logic [GateW-1:0] flash_count;
    logic [AddrMaxW-1:0] grid_base;
    logic [PitchW-1:0] line_pitch;
  } cfi_cfg_t;

  localparam cfi_cfg_t CfgReset = '{
      ensemble: EnsW'(8),
      order: OrderW'(1),
      page: 1'b0,
      gates: GateW'(256),
      beams: BeamW'(4),
      groups: SlotW'(1),
      kernel_axial: AxialW'(1),
      kernel_lateral: LateralW'(1),
      power_thresh: '0,
      var_thresh: VarW'(255),
      vel_limit: '0,
      tissue_power: PowerW'(1023),
      flash_power: PowerW'(1023),
      flash_count: '0,
      grid_base: '0,
      line_pitch: PitchW'(1024)
  };

  // group context, travels with the first beat of a group
  typedef struct packed {
    cfi_cfg_t cfg;
    logic [SlotW-1:0] slot;
    logic first_slot;
    logic last_slot;
    logic dropped;
    logic aborted;
  } cfi_ctx_t;

  // descriptor queue entry
  typedef struct packed {
    cfi_ctx_t ctx;
    logic bank;
  } cfi_desc_t;

  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } cfi_iq_t;

  // markers on sample beats (reader to autocorrelation input)
  typedef struct packed {
    logic token;
    logic first_line;
    logic last_line;
    logic first_gate;
    logic last_gate;
    logic first_sample;
    logic last_sample;
  } cfi_sample_mark_t;

  // markers on ensemble beats (autocorrelation to averaging input)
  typedef struct packed {
    logic token;
    logic first_line;
    logic last_line;
    logic first_gate;
    logic last_gate;
  } cfi_ens_mark_t;

  // markers on line beats (averaging output to writer)
  typedef struct packed {
    logic token;
    logic first_gate;
    logic last_gate;
  } cfi_line_mark_t;

  typedef struct packed {
    cfi_sample_mark_t mark;
    cfi_ctx_t ctx;
    cfi_iq_t iq;
  } cfi_sample_beat_t;

  typedef struct packed {
    logic signed [FiltW-1:0] q;
    logic signed [FiltW-1:0] i;
  } cfi_filt_t;

  typedef struct packed {
    cfi_sample_mark_t mark;
    cfi_ctx_t ctx;
    cfi_filt_t y;
  } cfi_filt_beat_t;

  typedef struct packed {
    logic [AcfW-1:0] r0;
    logic signed [AcfW-1:0] r1_re;
    logic signed [AcfW-1:0] r1_im;
  } cfi_acf_t;

  typedef struct packed {
    cfi_ens_mark_t mark;
    cfi_ctx_t ctx;
    cfi_acf_t acf;
  } cfi_acf_beat_t;

  typedef struct packed {
    logic [SumW-1:0] r0;
    logic signed [SumW-1:0] r1_re;
    logic signed [SumW-1:0] r1_im;
    logic [TapW-1:0] taps;
  } cfi_sum_t;

  typedef struct packed {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_ctx_t ctx;
    cfi_sum_t sum;
  } cfi_sum_beat_t;

  typedef struct packed {
    logic signed [PhaseW-1:0] phase;
    logic [PowerW-1:0] power;
    logic [VarW-1:0] variance;
  } cfi_est_t;

  typedef struct packed {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_ctx_t ctx;
    cfi_est_t est;
  } cfi_est_beat_t;

  typedef struct packed {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_ctx_t ctx;
    logic [RecordW-1:0] record;
  } cfi_rec_beat_t;

endpackage
