typedef struct {
  longint unsigned addr;
  int len;
  logic [3:0] id;
} cfi_aw_t;

typedef struct {
  logic [127:0] data;
  logic [15:0] strb;
  logic last;
} cfi_w_t;

typedef struct {
  longint due;
  logic [1:0] resp;
  logic [3:0] id;
} cfi_b_t;

class cfi_axi_memory;

  virtual cfi_axi_if vif;
  cfi_scoreboard scoreboard;
  cfi_system_model model;
  cfi_tb_coverage coverage;
  logic [3:0] expected_id;

  // knobs
  int aw_ready_percent;
  int w_ready_percent;
  int b_delay_min;
  int b_delay_max;
  int error_percent;
  bit stall;
  bit bready_first_cycle;

  // state
  cfi_aw_t aw_queue[$];
  cfi_w_t w_queue[$];
  cfi_b_t b_queue[$];
  int beat_in_burst;
  int outstanding;
  int max_outstanding;
  longint cycle;
  int cycles_out_of_reset;
  longint bursts_done;
  longint b_cycles[$];
  longint error_cycles[$];
  int max_w_ahead;
  int max_w_ahead_at_limit;
  int errors_sent;
  bit b_active;
  bit aw_was_stalled;
  bit w_was_stalled;
  bit w_in_burst;
  cfi_aw_t aw_held;
  cfi_w_t w_held;

  function new(virtual cfi_axi_if vif, logic [3:0] expected_id);
    this.vif = vif;
    this.expected_id = expected_id;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_min = 0;
    b_delay_max = 0;
    error_percent = 0;
    stall = 0;
    clear();
  endfunction

  function void clear();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_cycles.delete();
    error_cycles.delete();
    beat_in_burst = 0;
    outstanding = 0;
    b_active = 0;
    aw_was_stalled = 0;
    w_was_stalled = 0;
    w_in_burst = 0;
  endfunction

  function bit idle();
    return outstanding == 0 && aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  function void error(string text);
    cfi_tb_report::error($sformatf("axi: %s", text));
  endfunction

  function void check_aw(cfi_aw_t aw);
    if (vif.awsize !== AxiSize16) error($sformatf("AWSIZE %0d", vif.awsize));
    if (vif.awburst !== AxiBurstIncr) error($sformatf("AWBURST %0d", vif.awburst));
    if (vif.awid !== expected_id) error($sformatf("AWID %0h", vif.awid));
    if (vif.awlock !== 1'b0) error("AWLOCK set");
    if (vif.awcache !== 4'b0011) error($sformatf("AWCACHE %b", vif.awcache));
    if (vif.awprot !== 3'b000) error($sformatf("AWPROT %b", vif.awprot));
    if (vif.awqos !== 4'b0000) error($sformatf("AWQOS %b", vif.awqos));
    if (aw.len > AxiMaxBurst - 1) error($sformatf("AWLEN %0d", aw.len));
    if (aw.addr % 16 != 0) error($sformatf("AWADDR %0h not 16-byte aligned", aw.addr));
    if (aw.addr % 4096 + 16 * (aw.len + 1) > 4096)
      error($sformatf("burst at %0h of %0d beats crosses 4 KB", aw.addr, aw.len + 1));
  endfunction

  // pairs W beats with their AW in order and passes the records on
  function void match();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      cfi_aw_t aw;
      cfi_w_t w;
      longint unsigned addr;
      aw = aw_queue[0];
      w = w_queue.pop_front();
      addr = aw.addr + 16 * beat_in_burst;
      if (w.last !== (beat_in_burst == aw.len))
        error($sformatf("WLAST %b on beat %0d of a %0d-beat burst at %0h", w.last, beat_in_burst,
                        aw.len + 1, aw.addr));
      for (int lane = 0; lane < RecordsPerBeat; lane++) begin
        logic [3:0] nibble;
        nibble = w.strb[4*lane+:4];
        if (nibble == 4'hF) scoreboard.observe_record(addr + 4 * lane, w.data[32*lane+:32]);
        else if (nibble != 4'h0) error($sformatf("WSTRB %h splits a record at %0h", w.strb, addr));
      end
      beat_in_burst++;
      if (beat_in_burst > aw.len) begin
        cfi_b_t response;
        void'(aw_queue.pop_front());
        beat_in_burst = 0;
        response.due = cycle + $urandom_range(b_delay_min, b_delay_max);
        response.resp = RespOkay;
        if (error_percent > 0 && $urandom_range(0, 99) < error_percent)
          case ($urandom_range(0, 2))
            0: response.resp = RespSlverr;
            1: response.resp = RespDecerr;
            default: response.resp = RespExokay;
          endcase
        response.id = aw.id;
        b_queue.push_back(response);
        bursts_done++;
      end
    end
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        if (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 || vif.bready !== 1'b0)
          error("AWVALID, WVALID or BREADY not low in reset");
        clear();
        cycles_out_of_reset = 0;
        vif.awready <= 1'b0;
        vif.wready <= 1'b0;
        vif.bvalid <= 1'b0;
        continue;
      end
      cycles_out_of_reset++;
      sample();
      drive();
    end
  endtask

  function void sample();
    if ($isunknown(vif.awvalid) || $isunknown(vif.wvalid) || $isunknown(vif.bready))
      error("X on AWVALID, WVALID or BREADY");
    // BREADY rises on the first edge after reset, so it is low in the first cycle and high from the second
    if (vif.bready !== 1'b1 && cycles_out_of_reset > 1)
      error($sformatf("BREADY low in cycle %0d out of reset", cycles_out_of_reset));
    if (bready_first_cycle && cycles_out_of_reset == 1 && vif.bready !== 1'b0)
      error("BREADY high in the first cycle out of reset");

    // address channel
    if (aw_was_stalled) begin
      if (vif.awvalid !== 1'b1) error("AWVALID dropped before AWREADY");
      else if (vif.awaddr !== aw_held.addr[39:0] || vif.awlen !== 8'(aw_held.len))
        error("AW payload changed while stalled");
    end
    aw_was_stalled = 0;
    if (vif.awvalid === 1'b1) begin
      cfi_aw_t aw;
      aw.addr = vif.awaddr;
      aw.len = vif.awlen;
      aw.id = vif.awid;
      if (vif.awready === 1'b1) begin
        check_aw(aw);
        aw_queue.push_back(aw);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AxiMaxOutstanding) error($sformatf("%0d bursts outstanding", outstanding));
        scoreboard.observe_burst(aw.addr, aw.len);
        if (coverage != null) coverage.sample_burst(aw.addr, aw.len, outstanding);
      end else begin
        aw_was_stalled = 1;
        aw_held = aw;
      end
    end

    // data channel
    if (w_was_stalled) begin
      if (vif.wvalid !== 1'b1) error("WVALID dropped before WREADY");
      else if (vif.wdata !== w_held.data || vif.wstrb !== w_held.strb || vif.wlast !== w_held.last)
        error("W payload changed while stalled");
    end else if (w_in_burst && vif.wvalid !== 1'b1) begin
      error("WVALID dropped inside a burst");
    end
    w_was_stalled = 0;
    if (vif.wvalid === 1'b1) begin
      cfi_w_t w;
      w.data = vif.wdata;
      w.strb = vif.wstrb;
      w.last = vif.wlast;
      if (vif.wready === 1'b1) begin
        w_queue.push_back(w);
        w_in_burst = !w.last;
        if (coverage != null) coverage.sample_beat(w.strb);
      end else begin
        w_was_stalled = 1;
        w_held = w;
      end
    end

    // response channel
    if (b_active && vif.bready === 1'b1) begin
      cfi_b_t response;
      response = b_queue.pop_front();
      outstanding--;
      b_cycles.push_back(cycle);
      if (model != null) model.b_response(response.resp);
      if (coverage != null) coverage.sample_response(response.resp);
      if (response.resp != RespOkay) begin
        errors_sent++;
        error_cycles.push_back(cycle);
      end
      b_active = 0;
    end
    match();

    // W beats still waiting for their AW
    if (w_queue.size() > max_w_ahead) max_w_ahead = w_queue.size();
    if (outstanding == AxiMaxOutstanding && w_queue.size() > max_w_ahead_at_limit)
      max_w_ahead_at_limit = w_queue.size();
  endfunction

  function void drive();
    vif.awready <= !stall && $urandom_range(0, 99) < aw_ready_percent;
    vif.wready <= !stall && $urandom_range(0, 99) < w_ready_percent;
    if (!b_active && b_queue.size() > 0 && b_queue[0].due <= cycle && !stall) begin
      b_active = 1;
      vif.bvalid <= 1'b1;
      vif.bresp <= b_queue[0].resp;
      vif.bid <= b_queue[0].id;
    end else if (!b_active) begin
      vif.bvalid <= 1'b0;
      vif.bresp <= RespOkay;
    end
  endfunction

endclass
