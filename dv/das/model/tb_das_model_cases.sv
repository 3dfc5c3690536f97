module tb_das_model_cases;

  import cfi_das_pkg::*;
  import cfi_das_model_pkg::*;

  int failures;

  function automatic void fail(string text);
    failures++;
    $display("FAIL %s", text);
  endfunction

  function automatic void tick(cfi_das_model model, int edges = 1);
    repeat (edges) model.end_edge();
  endfunction

  function automatic void write(cfi_das_model model, logic [15:0] addr, logic [31:0] data);
    if (model.write(addr, data, 4'hF)) fail($sformatf("write %04h refused", addr));
    tick(model, 2);
  endfunction

  // the case through the block model: registers, page and beats in, output compared beat by beat
  function automatic void run_case(string path);
    cfi_das_model_case test;
    cfi_das_model model;
    logic [31:0] seen[$];
    string why;
    string error;
    int page;
    int mismatches;
    int at_line;
    int at_depth;
    int double_line;
    int double_depth;
    real db;

    test = new();
    error = test.load(path);
    if (error != "") begin
      fail(error);
      return;
    end
    model = new();
    tick(model, 2);
    page = int'(test.cfg.page);
    write(model, RegChannels, 32'(test.cfg.channels));
    write(model, RegSamples, 32'(test.cfg.samples));
    write(model, RegLines, 32'(test.cfg.lines));
    write(model, RegDepth, 32'(test.cfg.depth));
    write(model, RegRho, 32'(test.cfg.rho));
    write(model, RegAlpha, 32'(test.cfg.alpha));
    write(model, RegHalfWidth, 32'(test.cfg.half_width_min));
    write(model, RegShift, 32'(test.cfg.shift));
    write(model, RegPage, 32'(page));
    write(model, RegMaskLo, test.cfg.mask[31:0]);
    write(model, RegMaskHi, test.cfg.mask[63:32]);
    for (int c = 0; c < ChannelsMax; c++) begin
      write(model, 16'(RegPositionBase + 'h400 * page + 'h10 * c), 32'(test.page.x[c]));
      write(model, 16'(RegPositionBase + 'h400 * page + 'h10 * c + 4), 32'(test.page.z[c]));
      write(model, 16'(RegPositionBase + 'h400 * page + 'h10 * c + 8), 32'(test.page.s[c]));
    end
    for (int i = 0; i < WindowEntries; i++)
    write(model, 16'(RegWindowBase + 'h100 * page + 4 * i), 32'(test.page.window[i]));
    write(model, RegLinePage, 32'(page));
    for (int e = test.first_line; e < test.first_line + int'(test.cfg.lines); e++)
    for (int f = 0; f < LineFields; f++) write(model, 16'(RegLineBase + 'h40 * e + 4 * f), test.page.line[e][f]);
    write(model, RegControl, 3);

    foreach (test.beats[b]) begin
      model.beat(test.beats[b], b == 0 ? {9'(test.first_line), test.group, 1'b1} : 11'd0);
      tick(model);
    end
    if (model.outputs_pending() != test.expected.size())
      fail($sformatf("%s: model expects %0d outputs, the case %0d", test.name, model.outputs_pending(),
                     test.expected.size()));

    // the case's bit-exact output comes from the NumPy model, so a mismatch is a fault in one of the two
    mismatches = 0;
    foreach (test.expected[i]) begin
      if (!model.take(test.expected[i].tdata, test.expected[i].tuser, test.expected[i].tlast, why)) begin
        mismatches++;
        if (mismatches <= 5) fail($sformatf("%s: %s", test.name, why));
      end
      seen.push_back(test.expected[i].tdata);
      tick(model);
    end
    if (mismatches > 5) fail($sformatf("%s: %0d mismatches in all", test.name, mismatches));
    tick(model, LagMax + 2);
    if (model.counter(0) != 1) fail($sformatf("%s: FIRINGS_DONE %0d", test.name, model.counter(0)));

    db = test.error_db(seen);
    if (db > -60.0) fail($sformatf("%s: error %.1f dB against the double-precision output", test.name, db));
    foreach (test.point_line[p]) begin
      test.peak(seen, 0, test.point_depth[p], test.point_half[p], at_line, at_depth);
      test.peak(seen, 1, test.point_depth[p], test.point_half[p], double_line, double_depth);
      if (at_line != double_line || at_depth != double_depth)
        fail($sformatf("%s: target (%0d, %0d) peaks at (%0d, %0d), double (%0d, %0d)", test.name,
                       test.point_line[p], test.point_depth[p], at_line, at_depth, double_line, double_depth));
    end
    $display("case %s: C %0d M %0d N_out %0d, %0d samples, %0d mismatches, error %.1f dB", test.name,
             test.cfg.channels, test.cfg.lines, test.cfg.depth, test.expected.size(), mismatches, db);
  endfunction

  initial begin
    string folder;
    string name;
    int fd;
    int count;
    failures = 0;
    if (!$value$plusargs("cases=%s", folder)) folder = "dv/das/tests/cases";
    fd = $fopen({folder, "/das_cases.list"}, "r");
    if (fd == 0) begin
      fail({"no case list in ", folder});
      count = 0;
    end else if ($fscanf(fd, "generated %s %d", name, count) != 2 || count == 0) begin
      fail("empty case list");
      count = 0;
    end
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%s", name) != 1) begin
        fail("case list shorter than its count");
        break;
      end
      run_case({folder, "/", name});
    end
    if (fd != 0) $fclose(fd);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  end

endmodule
