// latency of counters and status bits at the ports, at most this many edges
localparam int LagMax = 8;

// Events that the block may count up to LagMax edges late, and clears that take effect on their own edge.
// value(d, r) is what a read on edge r sees if every event lands d edges late.
class cfi_das_model_lag;

  longint clear_edge;
  longint settled;
  longint event_edge[$];
  longint event_count[$];

  function new();
    reset_at(0);
  endfunction

  function void reset_at(longint cycle);
    clear_edge = cycle;
    settled = 0;
    event_edge.delete();
    event_count.delete();
  endfunction

  function void event_at(longint cycle, longint count = 1);
    if (event_edge.size() > 0 && event_edge[$] == cycle) event_count[$] += count;
    else begin
      event_edge.push_back(cycle);
      event_count.push_back(count);
    end
  endfunction

  // a write clearing on an edge, whose events of that edge still count
  function void clear_at(longint cycle);
    clear_edge = cycle;
    settled = 0;
    while (event_edge.size() > 0 && event_edge[0] < cycle - LagMax) begin
      void'(event_edge.pop_front());
      void'(event_count.pop_front());
    end
  endfunction

  // events too old to land after any later read's window go into the settled count
  function void prune(longint now);
    while (event_edge.size() > 0 && event_edge[0] < now - 2 * LagMax - 2) begin
      if (event_edge[0] >= clear_edge) settled += event_count[0];
      void'(event_edge.pop_front());
      void'(event_count.pop_front());
    end
  endfunction

  function longint value(int delay, longint read_edge);
    longint total;
    longint landing;
    total = settled;
    foreach (event_edge[i]) begin
      landing = event_edge[i] + delay;
      if (landing >= clear_edge && landing <= read_edge - 1) total += event_count[i];
    end
    if (total > 64'hFFFF_FFFF) total = 64'hFFFF_FFFF;
    return total;
  endfunction

  function bit accepts(longint seen, longint read_edge, bit as_bit);
    longint expected;
    for (int d = 0; d <= LagMax; d++) begin
      expected = value(d, read_edge);
      if (as_bit) expected = expected != 0;
      if (expected == seen) return 1;
    end
    return 0;
  endfunction

endclass
