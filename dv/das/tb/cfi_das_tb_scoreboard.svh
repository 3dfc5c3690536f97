// Output beats against the model, bit for bit and in order, and the firing's markers from the testbench's
// own count of its samples.
class cfi_das_tb_scoreboard;

  cfi_das_model model;
  cfi_das_tb_coverage coverage;

  int position;
  int firing_total;
  longint beats_seen;
  longint beats_matched;
  int firings_seen;
  int mismatches;
  longint saturated_seen;
  longint nonzero_seen;

  // samples and markers of every firing out
  int lengths[$];
  bit groups[$];

  // samples of each firing, kept when a test asks for them
  bit keep;
  logic [31:0] kept[$];
  int kept_firings[$];

  function new(cfi_das_model model);
    this.model = model;
    flush();
  endfunction

  function void flush();
    position = 0;
    firing_total = 0;
  endfunction

  function void mismatch(string text);
    mismatches++;
    cfi_das_tb_report::error($sformatf("scoreboard: %s", text));
  endfunction

  // samples the model still expects of the firing at the head of its queue, counted from its first sample
  function int firing_length();
    int length;
    int firing;
    if (model.expected.size() == 0) return 0;
    firing = model.expected[0].firing;
    length = 0;
    foreach (model.expected[i]) begin
      if (model.expected[i].firing != firing) break;
      length++;
    end
    return length;
  endfunction

  // output beat taken on the current edge
  function void observe(logic [31:0] tdata, logic [TuserOutW-1:0] tuser, logic tlast);
    string why;
    bit saturated;
    beats_seen++;
    if (position == 0) firing_total = firing_length();
    if (model.expected.size() == 0) begin
      mismatch($sformatf("output beat tdata %08h tuser %b tlast %b with no sample expected", tdata, tuser, tlast));
      return;
    end
    saturated = model.expected[0].saturated;
    if (!model.take(tdata, tuser, tlast, why))
      mismatch($sformatf("firing %0d sample %0d: seen tdata %08h tuser %b tlast %b, %s", firings_seen, position,
                         tdata, tuser, tlast, why));
    else beats_matched++;

    // markers from the position within the firing
    if (tuser[TuserFiringBit] !== (position == 0) || (position != 0 && tuser[TuserGroupBit] !== 1'b0) ||
        tlast !== (position == firing_total - 1))
      mismatch($sformatf("firing %0d sample %0d of %0d: markers tuser %b tlast %b", firings_seen, position,
                         firing_total, tuser, tlast));
    if (position == 0) groups.push_back(tuser[TuserGroupBit]);
    if (saturated) saturated_seen++;
    if (tdata != '0) nonzero_seen++;
    if (coverage != null) coverage.sample_out(tdata, saturated);
    if (keep) begin
      kept.push_back(tdata);
      kept_firings.push_back(firings_seen);
    end
    position++;
    if (position >= firing_total || tlast === 1'b1) begin
      lengths.push_back(position);
      position = 0;
      firings_seen++;
    end
  endfunction

  function bit idle();
    return position == 0;
  endfunction

  function void report_leftovers();
    if (position != 0) mismatch($sformatf("firing %0d ended after %0d samples", firings_seen, position));
    if (model.outputs_pending() > 0)
      mismatch($sformatf("%0d expected samples never came out", model.outputs_pending()));
  endfunction

endclass
