// expected answer to an APB read; a bit outside mask is not decided, and a ranged value (counters) may be
// anything from low to high
typedef struct {
  logic [31:0] data;
  logic [31:0] mask;
  bit ranged;
  longint unsigned low;
  longint unsigned high;
  bit slverr;
} cfi_ecf_read_t;

// one output beat
typedef struct packed {
  logic [31:0] tdata;
  logic [TuserOutW-1:0] tuser;
  logic tlast;
} cfi_ecf_out_beat_t;

typedef enum int {
  CountDone = 0,
  CountDropped = 1,
  CountStray = 2,
  CountSaturated = 3
} cfi_ecf_count_e;

localparam int NumCounters = 4;

// what the model saw, for the testbench's cover points
typedef enum int {
  EcfEventBlockOpen,
  EcfEventBlockComplete,
  EcfEventCutShort,
  EcfEventEarlyFrame,
  EcfEventMissingFrame,
  EcfEventStray,
  EcfEventEnableDrop,
  EcfEventCommitIdle,
  EcfEventCommitBlock,
  EcfEventCommitRefused,
  EcfEventBasisRefused,
  EcfEventWarmStart,
  EcfEventSaturated
} cfi_ecf_event_e;

typedef struct {
  cfi_ecf_event_e kind;
  longint cycle;
  int position;
} cfi_ecf_event_t;

function automatic void cfi_ecf_not_implemented(string what);
  $error("ecf model: %s is not implemented", what);
endfunction

// legality of a shadow set, as the commit checks it
function automatic bit cfi_ecf_cfg_legal(cfi_ecf_cfg_t cfg);
  int frames;
  int pixels;
  int vectors;
  int iters;
  frames = int'(cfg.frames);
  pixels = int'(cfg.pixels);
  vectors = int'(cfg.vectors);
  iters = int'(cfg.iters);
  if (frames < FramesMin || frames > FramesMax) return 0;
  if (pixels < PixelsMin || pixels > PixelsMax) return 0;
  if (frames * pixels > BlockMax) return 0;
  if (vectors < VectorsMin || vectors > VectorsMax || vectors > frames - 2) return 0;
  if (iters < ItersMin || iters > ItersMax) return 0;
  if (int'(cfg.rank) > vectors - 2) return 0;
  if (int'(cfg.rank_min) > vectors - 2 || int'(cfg.rank_max) > vectors - 2) return 0;
  if (cfg.rank_min > cfg.rank_max) return 0;
  return 1;
endfunction

function automatic string cfi_ecf_cfg_string(cfi_ecf_cfg_t cfg);
  return $sformatf("N=%0d P=%0d K=%0d I=%0d %s k=%0d kmin=%0d kmax=%0d tau=%04h %s page=%0d gain=%0d",
                   cfg.frames, cfg.pixels, cfg.vectors, cfg.iters,
                   cfg.rank_mode == RankAdaptive ? "adaptive" : "fixed", cfg.rank, cfg.rank_min,
                   cfg.rank_max, cfg.tau, cfg.start_mode == StartWarm ? "warm" : "loaded",
                   cfg.start_page, cfg.gain);
endfunction

// floor((value + 2^(shift-1)) / 2^shift), plain arithmetic shift for shift <= 0
function automatic cfi_ecf_wide_t cfi_ecf_round_shift(cfi_ecf_wide_t value, int shift);
  if (shift <= 0) return value <<< (-shift);
  return (value + (cfi_ecf_wide_t'(1) <<< (shift - 1))) >>> shift;
endfunction

// floor(value / 2^shift)
function automatic cfi_ecf_wide_t cfi_ecf_floor_shift(cfi_ecf_wide_t value, int shift);
  if (shift <= 0) return value <<< (-shift);
  return value >>> shift;
endfunction

function automatic cfi_ecf_wide_t cfi_ecf_saturate(cfi_ecf_wide_t value, int width, output bit clipped);
  cfi_ecf_wide_t high;
  high = (cfi_ecf_wide_t'(1) <<< (width - 1)) - 1;
  clipped = 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  clipped = 0;
  return value;
endfunction

// two's complement value of the low width bits
function automatic cfi_ecf_wide_t cfi_ecf_sign_extend(cfi_ecf_wide_t value, int width);
  cfi_ecf_wide_t mask;
  mask = (cfi_ecf_wide_t'(1) <<< width) - 1;
  value = value & mask;
  if (value[width-1]) value = value - (cfi_ecf_wide_t'(1) <<< width);
  return value;
endfunction

// number of bits of a non-negative value (0 for 0)
function automatic int cfi_ecf_bit_length(cfi_ecf_wide_t value);
  for (int b = WideW - 2; b >= 0; b--) if (value[b]) return b + 1;
  return 0;
endfunction
