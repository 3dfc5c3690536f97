// s_axis_tready_o within firings, from the model's state before each edge, and on every edge of a run that
// must not stall
class cfi_das_tb_ready_check;

  cfi_das_model model;

  bit within_firing;
  bit within_own;
  bit whole_run;
  longint within_edges;
  longint own_edges;
  longint whole_run_edges;
  longint failures;

  function new(cfi_das_model model);
    this.model = model;
    clear();
    within_edges = 0;
    own_edges = 0;
    whole_run_edges = 0;
    failures = 0;
    whole_run = 0;
  endfunction

  function void clear();
    within_firing = 0;
    within_own = 0;
  endfunction

  // the edge as seen at the ports, before the model takes its events; returns an error text or ""
  function string check(logic in_ready);
    string message;
    message = "";
    if (within_firing) begin
      within_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low within a firing";
    end
    if (within_own) begin
      own_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low between a firing's own first and last beat";
    end
    if (whole_run) begin
      whole_run_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low in a run that must not stall";
    end
    if (message != "") failures++;
    return message;
  endfunction

  // After the model has taken the events of an edge: the rules for the next edge. The second rule is the
  // testbench's own, from the beats the source marked: a firing start taken while ENABLE is 1 keeps TREADY
  // high up to the firing's last beat, a cut by the next start, or ENABLE cleared.
  function void arm(bit taken, bit first, bit last);
    within_firing = cfi_das_tb_view::receiving(model);
    if (taken && first) within_own = model.enable;
    if (taken && last) within_own = 0;
    if (!model.enable) within_own = 0;
  endfunction

endclass
