package cfi_das_pkg;

  // block limits
  localparam int unsigned SampleW = 16;
  localparam int unsigned ChannelsMin = 4;
  localparam int unsigned ChannelsMax = 64;
  localparam int unsigned ChannelsW = 7;
  localparam int unsigned ChannelIdxW = 6;
  localparam int unsigned SamplesMin = 64;
  localparam int unsigned SamplesMax = 2048;
  localparam int unsigned SamplesW = 12;
  localparam int unsigned SampleIdxW = 11;
  localparam int unsigned LinesMin = 1;
  localparam int unsigned LinesMax = 16;
  localparam int unsigned LinesW = 5;
  localparam int unsigned LineIdxW = 4;
  localparam int unsigned DepthMin = 16;
  localparam int unsigned DepthMax = 2048;
  localparam int unsigned DepthW = 12;
  localparam int unsigned DepthIdxW = 11;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned Pages = 2;

  // channel buffers: lane t owns channels t and t + 32, four channels a beat
  localparam int unsigned Lanes = 32;
  localparam int unsigned LaneIdxW = 5;
  localparam int unsigned Slots = 2;
  localparam int unsigned BeatChannels = 4;
  localparam int unsigned QuadIdxW = 3;
  localparam int unsigned BeatsMax = ChannelsMax * SamplesMax / BeatChannels;
  localparam int unsigned BeatCountW = 16;
  localparam int unsigned BufferWords = 2048;
  localparam int unsigned BufferAddrW = 11;

  // line table, 512 entries a page of six stepped fields
  localparam int unsigned LineEntries = 512;
  localparam int unsigned LineAddrW = 9;
  localparam int unsigned LineFields = 12;
  localparam int unsigned LineFieldIdxW = 4;
  localparam int unsigned SteppedFields = 6;

  // geometry: s11.16 coordinates in samples, s3.28 steps, u0.32 phase in cycles
  localparam int unsigned CoordW = 28;
  localparam int unsigned CoordFrac = 16;
  localparam int unsigned StepW = 32;
  localparam int unsigned StepFrac = 28;
  localparam int unsigned StepShift = StepFrac - CoordFrac;
  localparam int unsigned AccW = 44;
  localparam int unsigned PsiW = 32;
  localparam int unsigned PhaseW = 20;

  // per-firing scalars: rho u3.28, alpha u2.14, h_min u11.16
  localparam int unsigned RhoW = 31;
  localparam int unsigned RhoFrac = 28;
  localparam logic [RhoW-1:0] RhoMax = 31'h4000_0000;
  localparam int unsigned AlphaW = 16;
  localparam int unsigned AlphaFrac = 14;
  localparam int unsigned HalfWidthW = 27;
  localparam logic [HalfWidthW-1:0] HalfWidthMin = 27'h000_1000;

  // reciprocal of the half-width: g = gm / 2^(20 + gshift)
  localparam int unsigned RecipW = 21;
  localparam int unsigned RecipShiftW = 5;

  // read position
  localparam int unsigned DiffW = 29;
  localparam int unsigned SquareW = 56;
  localparam int unsigned SumSquareW = 57;
  localparam int unsigned RootW = 29;
  localparam int unsigned TauW = 30;
  localparam int unsigned TauFrac = 16;

  // interpolation, rotation and weight
  localparam int unsigned InterpW = 22;
  localparam int unsigned InterpFrac = 6;
  localparam int unsigned CordicIters = 18;
  localparam int unsigned CordicW = 26;
  localparam int unsigned CordicFrac = 8;
  localparam int unsigned AngleW = 24;
  localparam int unsigned WindowEntries = 33;
  localparam int unsigned WindowW = 17;
  localparam int unsigned WindowIdxW = 5;
  localparam int unsigned WindowFracW = 11;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned WeightW = 17;
  localparam int unsigned LaneOutW = 27;
  localparam int unsigned LaneOutFrac = 8;

  // summation and output scaling
  localparam int unsigned SumW = 33;
  localparam int unsigned GainCorrW = 18;
  localparam logic [GainCorrW-1:0] GainCorr = 18'd159188;
  localparam int unsigned GainCorrFrac = 18;
  localparam int unsigned OutShiftBase = LaneOutFrac + GainCorrFrac;

  // rotation angles atan(2^-i) in units of 2^-24 cycle
  localparam logic [AngleW-1:0] CordicAngle[CordicIters] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20
  };

  // pipeline latencies, in cycles
  localparam int unsigned IssueFanout = 2;
  localparam int unsigned LaneReadLatency = 21;
  localparam int unsigned LaneWriteLatency = 1;
  localparam int unsigned LaneLatency = 37;
  localparam int unsigned SumLatency = 10;
  localparam int unsigned RamLatency = IssueFanout + LaneReadLatency;
  localparam int unsigned IngestWriteDelay = RamLatency - LaneWriteLatency;

  // output credits cover issue to queue, queue to port and the credit return
  localparam int unsigned IssueToQueue = IssueFanout + LaneLatency + SumLatency;
  localparam int unsigned QueueToPort = 4;
  localparam int unsigned CreditReturn = 1;
  localparam int unsigned CreditLoop = IssueToQueue + QueueToPort + CreditReturn;
  localparam int unsigned OutQueueDepth = 128;
  localparam int unsigned OutQueueCountW = 8;

  // firings holding a page at once
  localparam int unsigned PageHoldW = 6;

  // apb
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned CounterW = 32;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegControl = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegChannels = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegSamples = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegLines = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegDepth = 16'h002C;
  localparam logic [ApbAddrW-1:0] RegRho = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegAlpha = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegHalfWidth = 16'h0038;
  localparam logic [ApbAddrW-1:0] RegShift = 16'h003C;
  localparam logic [ApbAddrW-1:0] RegPage = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegMaskLo = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegMaskHi = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegFiringsDone = 16'h0050;
  localparam logic [ApbAddrW-1:0] RegFiringsDropped = 16'h0054;
  localparam logic [ApbAddrW-1:0] RegStrayBeats = 16'h0058;
  localparam logic [ApbAddrW-1:0] RegSaturated = 16'h005C;
  localparam logic [ApbAddrW-1:0] RegLinePage = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegPositionBase = 16'h1000;
  localparam logic [ApbAddrW-1:0] RegPositionPageStride = 16'h0400;
  localparam logic [ApbAddrW-1:0] RegPositionStride = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegWindowBase = 16'h1800;
  localparam logic [ApbAddrW-1:0] RegWindowPageStride = 16'h0100;
  localparam logic [ApbAddrW-1:0] RegLineBase = 16'h8000;
  localparam logic [ApbAddrW-1:0] RegLineStride = 16'h0040;
  localparam int unsigned LineWaitStates = 2;

  // id register, block code and version
  localparam logic [15:0] BlockCode = 16'hDA50;
  localparam logic [7:0] VersionMajor = 8'd0;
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
  localparam int unsigned StatusFiringOpenBit = 2;
  localparam int unsigned StatusPageLsb = 3;
  localparam int unsigned StatusBusyBit = 5;

  typedef enum logic [2:0] {
    IrqDone = 3'd0,
    IrqStopped = 3'd1,
    IrqDropped = 3'd2,
    IrqSaturated = 3'd3,
    IrqConfig = 3'd4,
    IrqPage = 3'd5
  } cfi_das_irq_e;

  localparam int unsigned IrqW = 6;
  localparam logic [IrqW-1:0] IrqDoneMask = 6'b000011;
  localparam logic [IrqW-1:0] IrqErrorMask = 6'b111100;

  // stream sideband
  localparam int unsigned TuserInW = 11;
  localparam int unsigned TuserOutW = 2;
  localparam int unsigned TuserFiringBit = 0;
  localparam int unsigned TuserGroupBit = 1;
  localparam int unsigned TuserLineLsb = 2;

  // line table word order: the six bases, then their steps in the same order
  typedef enum logic [LineFieldIdxW-1:0] {
    FieldX0 = 4'd0,
    FieldZ0 = 4'd1,
    FieldT0 = 4'd2,
    FieldPsi0 = 4'd3,
    FieldA0 = 4'd4,
    FieldR0 = 4'd5,
    FieldSx = 4'd6,
    FieldSz = 4'd7,
    FieldTs = 4'd8,
    FieldPsiStep = 4'd9,
    FieldAs = 4'd10,
    FieldRs = 4'd11
  } cfi_das_field_e;

  // configuration set, shadowed and active
  typedef struct packed {
    logic [ChannelsW-1:0] channels;
    logic [SamplesW-1:0] samples;
    logic [LinesW-1:0] lines;
    logic [DepthW-1:0] depth;
    logic [RhoW-1:0] rho;
    logic [AlphaW-1:0] alpha;
    logic [HalfWidthW-1:0] half_width_min;
    logic [ShiftW-1:0] shift;
    logic page;
    logic [ChannelsMax-1:0] mask;
  } cfi_das_cfg_t;

  localparam cfi_das_cfg_t CfgReset = '{
      channels: ChannelsW'(64),
      samples: SamplesW'(2048),
      lines: LinesW'(16),
      depth: DepthW'(1024),
      rho: RhoW'(31'h1000_0000),
      alpha: AlphaW'(16'h2000),
      half_width_min: HalfWidthW'(27'h001_0000),
      shift: ShiftW'(6),
      page: 1'b0,
      mask: '1
  };

  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } cfi_das_iq_t;

  // firing descriptor, ingest to line generator
  typedef struct packed {
    logic [SamplesW-1:0] samples;
    logic [LinesW-1:0] lines;
    logic [DepthW-1:0] depth;
    logic [RhoW-1:0] rho;
    logic [AlphaW-1:0] alpha;
    logic [HalfWidthW-1:0] half_width_min;
    logic [ShiftW-1:0] shift;
    logic page;
    logic [ChannelsMax-1:0] mask;
    logic paired;
    logic [LineAddrW-1:0] first_line;
    logic group;
    logic half;
  } cfi_das_desc_t;

  // delayed write bus, ingest to the four lanes of one quad
  typedef struct packed {
    logic valid;
    logic half;
    logic slot;
    logic [QuadIdxW-1:0] quad;
    logic [SampleIdxW-1:0] index;
    cfi_das_iq_t [BeatChannels-1:0] data;
  } cfi_das_write_t;

  // markers that travel beside the lanes to the summation and output
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic group;
    logic slot;
    logic paired;
    logic page;
    logic [ShiftW-1:0] shift;
  } cfi_das_tag_t;

  // one issue broadcast to every lane: a focal point of one line at one depth, one channel slot
  typedef struct packed {
    cfi_das_tag_t tag;
    logic half;
    logic [SamplesW-1:0] samples;
    logic [ChannelsMax-1:0] mask;
    logic [RhoW-1:0] rho;
    logic signed [CoordW-1:0] x;
    logic signed [CoordW-1:0] z;
    logic signed [CoordW-1:0] t;
    logic [PhaseW-1:0] psi;
    logic signed [CoordW-1:0] a;
    logic [HalfWidthW-1:0] half_width;
    logic [RecipW-1:0] recip;
    logic [RecipShiftW-1:0] recip_shift;
  } cfi_das_issue_t;

  // element position of one channel
  typedef struct packed {
    logic signed [CoordW-1:0] s;
    logic signed [CoordW-1:0] z;
    logic signed [CoordW-1:0] x;
  } cfi_das_pos_t;

  // weighted, rotated contribution of one lane, s18.8 parts
  typedef struct packed {
    logic signed [LaneOutW-1:0] im;
    logic signed [LaneOutW-1:0] re;
  } cfi_das_lane_out_t;

  // one output sample, summation to output queue
  typedef struct packed {
    logic first;
    logic last;
    logic group;
    logic page;
    logic saturated;
    cfi_das_iq_t iq;
  } cfi_das_sample_t;

  // line table access from the register window
  typedef struct packed {
    logic write;
    logic page;
    logic [LineAddrW-1:0] entry;
    logic [LineFieldIdxW-1:0] field;
    logic [ApbDataW-1:0] wdata;
    logic [3:0] strb;
  } cfi_das_line_access_t;

  // line generator latencies: ram read, stepping, reciprocal
  localparam int unsigned LgStepLatency = 3;
  localparam int unsigned LgRecipLatency = 10;
  localparam int unsigned LgPointLatency = 1 + LgStepLatency + LgRecipLatency;

  // line table entry, the twelve fields in table order with the bases at coordinate width
  typedef struct packed {
    logic signed [CoordW-1:0] x0;
    logic signed [CoordW-1:0] z0;
    logic signed [CoordW-1:0] t0;
    logic [PsiW-1:0] psi0;
    logic signed [CoordW-1:0] a0;
    logic signed [CoordW-1:0] r0;
    logic signed [StepW-1:0] x_step;
    logic signed [StepW-1:0] z_step;
    logic signed [StepW-1:0] t_step;
    logic [PsiW-1:0] psi_step;
    logic signed [StepW-1:0] a_step;
    logic signed [StepW-1:0] r_step;
  } cfi_das_line_t;

  localparam int unsigned LineEntryW = $bits(cfi_das_line_t);

endpackage
