typedef struct {
  longint unsigned addr;
  logic [31:0] data;
  int frame;
  int line;
  int gate;
} cfi_exp_record_t;

typedef struct {
  longint unsigned addr;
  int len;
  int frame;
  int line;
} cfi_exp_burst_t;

typedef enum int {
  CountAccepted = 0,
  CountDropped = 1,
  CountDiscarded = 2,
  CountFrames = 3,
  CountFlash = 4,
  CountAxi = 5
} cfi_count_e;

localparam int NumCounters = 6;

function automatic bit cfi_cfg_legal(cfi_cfg_t cfg);
  int ensemble;
  int order;
  int gates;
  int beams;
  ensemble = int'(cfg.ensemble);
  order = int'(cfg.order);
  gates = int'(cfg.gates);
  beams = int'(cfg.beams);
  if (ensemble < EnsMin || ensemble > EnsMax) return 0;
  if (order > OrderMax || ensemble < order + 2) return 0;
  if (gates < GateMin || gates > GateMax) return 0;
  if (beams < 1 || beams > BeamMax) return 0;
  if (ensemble * gates * beams > GroupMax) return 0;
  if (cfg.groups < 1) return 0;
  if (cfg.kernel_axial < 1 || cfg.kernel_lateral < 1 || cfg.kernel_lateral > LateralMax) return 0;
  if (longint'(cfg.line_pitch) < 4 * gates) return 0;
  return 1;
endfunction

function automatic string cfi_cfg_string(cfi_cfg_t cfg);
  return $sformatf("E=%0d order=%0d page=%0d G=%0d B=%0d F=%0d Ka=%0d Kl=%0d base=%0h pitch=%0d",
                   cfg.ensemble, cfg.order, cfg.page, cfg.gates, cfg.beams, cfg.groups,
                   cfg.kernel_axial, cfg.kernel_lateral, cfg.grid_base, cfg.line_pitch);
endfunction

typedef enum int {
  EventAccepted,
  EventEarlyFiring,
  EventMissingFiring,
  EventCutShort,
  EventDiscarded,
  EventAbortPartial,
  EventAbortBetween,
  EventCommitIdle,
  EventCommitBoundary,
  EventCommitRefused,
  EventFrameOpen
} cfi_event_e;

// what the model saw, for the testbench's cover points
typedef struct {
  cfi_event_e kind;
  int position;
  int size;
  int slot;
  int groups;
  bit zero_gap;
} cfi_model_event_t;
