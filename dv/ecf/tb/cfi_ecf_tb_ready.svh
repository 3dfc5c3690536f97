// s_axis_tready_o within blocks and in steady state, decided from the model's state before each edge
class cfi_ecf_tb_ready_check;

  cfi_ecf_model model;

  bit within_block;
  bit steady;
  longint output_low_edge;
  longint within_edges;
  longint steady_edges;
  longint failures;

  function new(cfi_ecf_model model);
    this.model = model;
    clear();
    within_edges = 0;
    steady_edges = 0;
    failures = 0;
  endfunction

  // reset, or an edge in reset
  function void clear();
    within_block = 0;
    steady = 0;
    output_low_edge = -1;
  endfunction

  static function bit same_shape(cfi_ecf_cfg_t a, cfi_ecf_cfg_t b);
    return a.frames == b.frames && a.pixels == b.pixels && a.vectors == b.vectors;
  endfunction

  function bit steady_state(longint edge_cycle);
    cfi_ecf_cfg_t sets[$];
    longint oldest;
    oldest = edge_cycle + 1;
    foreach (model.blocks[i]) begin
      sets.push_back(model.blocks[i].cfg);
      if (model.blocks[i].open_cycle < oldest) oldest = model.blocks[i].open_cycle;
    end
    if (model.open) begin
      sets.push_back(model.building.cfg);
      if (model.building.open_cycle < oldest) oldest = model.building.open_cycle;
    end
    sets.push_back(model.active);
    if (model.pending && cfi_ecf_cfg_legal(model.regs.cfg())) sets.push_back(model.regs.cfg());
    if (output_low_edge >= oldest) return 0;
    foreach (sets[i]) if (!same_shape(sets[i], sets[0]) || !cfi_ecf_tb_timing::unstalled(sets[i])) return 0;
    return 1;
  endfunction

  // the edge edge_cycle as seen at the ports, before the model takes its events; returns an error text or ""
  function string check(longint edge_cycle, logic in_ready, logic out_ready);
    string message;
    message = "";
    if (out_ready !== 1'b1) begin
      output_low_edge = edge_cycle;
      steady = 0;
    end
    if (within_block) begin
      within_edges++;
      if (in_ready !== 1'b1) message = "s_axis_tready_o low within a block";
    end
    if (steady) begin
      steady_edges++;
      if (in_ready !== 1'b1)
        message = $sformatf("s_axis_tready_o low in steady state, %s", cfi_ecf_cfg_string(model.active));
    end
    if (message != "") failures++;
    return message;
  endfunction

  // after the model has taken the events of edge edge_cycle: the rules for the next edge
  function void arm(longint edge_cycle);
    within_block = model.open;
    steady = steady_state(edge_cycle);
  endfunction

endclass
