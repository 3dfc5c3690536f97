// A count fed by port events that the design applies a few cycles late. An event at edge e lands on an
// edge from e to e + window; a clear at edge c drops what landed before c and keeps what lands from c on.
class cfi_ecf_lag_count;

  typedef struct {
    longint cycle;
    bit certain;
  } entry_t;

  int window;
  longint unsigned limit;
  longint unsigned settled;
  longint unsigned settled_maybe;
  entry_t recent[$];

  function new(int window, longint unsigned limit = 64'hFFFF_FFFF);
    this.window = window;
    this.limit = limit;
    clear_all();
  endfunction

  function void clear_all();
    settled = 0;
    settled_maybe = 0;
    recent.delete();
  endfunction

  // preset a landed value, for self-tests of saturation
  function void preset(longint unsigned value);
    clear_all();
    settled = value;
  endfunction

  // an event at edge cycle; certain = 0 when it may not happen at all
  function void event_at(longint cycle, bit certain = 1);
    entry_t entry;
    entry.cycle = cycle;
    entry.certain = certain;
    recent.push_back(entry);
  endfunction

  // events from edge cycle on become uncertain (a cancelled interrupt source)
  function void doubt_from(longint cycle);
    foreach (recent[i]) if (recent[i].cycle >= cycle) recent[i].certain = 0;
  endfunction

  // events from edge cycle on never happen
  function void cancel_from(longint cycle);
    for (int i = recent.size() - 1; i >= 0; i--) if (recent[i].cycle >= cycle) recent.delete(i);
  endfunction

  // clear at edge cycle
  function void clear_at(longint cycle);
    settled = 0;
    settled_maybe = 0;
    for (int i = recent.size() - 1; i >= 0; i--) begin
      if (recent[i].cycle + window < cycle) recent.delete(i);
      else if (recent[i].cycle < cycle) recent[i].certain = 0;
    end
  endfunction

  // fold events that have certainly landed by edge cycle
  function void settle(longint cycle);
    while (recent.size() > 0 && recent[0].cycle + window <= cycle) begin
      if (recent[0].certain) settled = settled == limit ? limit : settled + 1;
      else settled_maybe = settled_maybe == limit ? limit : settled_maybe + 1;
      void'(recent.pop_front());
    end
  endfunction

  // range of the value seen by a read whose access phase follows edge cycle
  function void range(longint cycle, output longint unsigned low, output longint unsigned high);
    settle(cycle);
    low = settled;
    high = settled + settled_maybe;
    foreach (recent[i]) begin
      if (recent[i].cycle + window <= cycle && recent[i].certain) low++;
      if (recent[i].cycle <= cycle) high++;
    end
    if (low > limit) low = limit;
    if (high > limit) high = limit;
  endfunction

endclass

// a status level that follows its source a few cycles late
class cfi_ecf_lag_level;

  int window;
  bit value;
  longint changed;

  function new(int window);
    this.window = window;
    value = 0;
    changed = -1000;
  endfunction

  function void update(bit level, longint cycle);
    if (level != value) changed = cycle;
    value = level;
  endfunction

  // 1 when a read after edge cycle is decided, with the level in level
  function bit known(longint cycle, output bit level);
    level = value;
    return cycle - changed > window;
  endfunction

endclass
