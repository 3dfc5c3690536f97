// s_axis_tready_o within firings, from the model's state before each edge, and on every edge of a run that
// must not stall
class cfi_das_tb_ready_check;

  cfi_das_model model;

  bit within_firing;
  bit whole_run;
  longint within_edges;
  longint whole_run_edges;
  longint failures;

  function new(cfi_das_model model);
    this.model = model;
    clear();
    within_edges = 0;
    whole_run_edges = 0;
    failures = 0;
    whole_run = 0;
  endfunction

  function void clear();
    within_firing = 0;
  endfunction

  // the edge as seen at the ports, before the model takes its events; returns an error text or ""
  function string check(logic in_ready);
    string message;
    message = "";
    if (within_firing) begin
      within_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low within a firing";
    end
    if (whole_run) begin
      whole_run_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low in a run that must not stall";
    end
    if (message != "") failures++;
    return message;
  endfunction

  // after the model has taken the events of an edge: the rule for the next edge
  function void arm();
    within_firing = cfi_das_tb_view::receiving(model);
  endfunction

endclass
