// one output beat as the port shows it
typedef struct {
  logic [31:0] tdata;
  logic [TuserOutW-1:0] tuser;
  logic tlast;
  bit saturated;
  int firing;
  int line;
  int depth;
} cfi_das_model_out_t;

// every intermediate of one channel at one focal point
typedef struct {
  longint tau;
  longint base;
  longint frac;
  bit inside_record;
  bit enabled;
  longint h;
  longint gm;
  int lead;
  longint offset;
  longint u;
  bit inside_aperture;
  longint w;
  longint phi;
  longint vi;
  longint vq;
  longint x18;
  longint y18;
  longint oi;
  longint oq;
  bit zero;
} cfi_das_model_channel_t;

// stepped values of one line at one depth
typedef struct {
  longint x;
  longint z;
  longint t;
  longint psi20;
  longint a;
  longint r;
  longint h;
  longint gm;
  int lead;
} cfi_das_model_point_t;

// one geometry page
class cfi_das_model_page;

  logic [CoordW-1:0] x[ChannelsMax];
  logic [CoordW-1:0] z[ChannelsMax];
  logic [CoordW-1:0] s[ChannelsMax];
  logic [WindowW-1:0] window[WindowEntries];
  logic [31:0] line[LineEntries][LineFields];

  // bytes written through the register windows since power-up
  bit [3:0] position_written[ChannelsMax][3];
  bit [3:0] window_written[WindowEntries];
  bit [3:0] line_written[LineEntries][LineFields];

  function new();
    foreach (x[c]) begin
      x[c] = 'x;
      z[c] = 'x;
      s[c] = 'x;
    end
    foreach (window[i]) window[i] = 'x;
    foreach (line[e, f]) line[e][f] = 'x;
    foreach (position_written[c, j]) position_written[c][j] = '0;
    foreach (window_written[i]) window_written[i] = '0;
    foreach (line_written[e, f]) line_written[e][f] = '0;
  endfunction

  function void copy_from(cfi_das_model_page other);
    x = other.x;
    z = other.z;
    s = other.s;
    window = other.window;
    line = other.line;
    position_written = other.position_written;
    window_written = other.window_written;
    line_written = other.line_written;
  endfunction

endclass

// one firing's record, kept in arrival order: word n·C + c is channel c at sample n
class cfi_das_model_record;

  int channels;
  int samples;
  logic [31:0] iq[];

  function new(int channels, int samples);
    this.channels = channels;
    this.samples = samples;
    iq = new[channels * samples];
  endfunction

  function void put_beat(int index, logic [127:0] tdata);
    int quads;
    int n;
    int g;
    quads = channels / BeatChannels;
    n = index / quads;
    g = index % quads;
    for (int j = 0; j < BeatChannels; j++) iq[n * channels + BeatChannels * g + j] = tdata[32*j+:32];
  endfunction

  function void set(int c, int n, logic [31:0] value);
    iq[n * channels + c] = value;
  endfunction

  function logic [31:0] get(int c, int n);
    return iq[n * channels + c];
  endfunction

endclass
