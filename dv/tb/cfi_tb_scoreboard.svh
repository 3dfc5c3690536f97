typedef struct {
  longint unsigned addr;
  logic [31:0] data;
} cfi_obs_record_t;

typedef struct {
  longint unsigned addr;
  int len;
} cfi_obs_burst_t;

class cfi_scoreboard;

  cfi_system_model model;
  cfi_tb_coverage coverage;
  cfi_obs_record_t records[$];
  cfi_obs_burst_t bursts[$];
  longint records_matched;
  longint bursts_matched;
  longint records_observed;
  int mismatches;
  int lines_seen[int];

  function new(cfi_system_model model);
    this.model = model;
  endfunction

  function void flush();
    records_observed = 0;
    records.delete();
    bursts.delete();
    model.records.delete();
    model.bursts.delete();
  endfunction

  function void observe_record(longint unsigned addr, logic [31:0] data);
    records_observed++;
    records.push_back('{addr: addr, data: data});
    compare();
  endfunction

  function void observe_burst(longint unsigned addr, int len);
    bursts.push_back('{addr: addr, len: len});
    compare();
  endfunction

  static function string fields(logic [31:0] record);
    return $sformatf("phase=%0d power=%0d var=%0d flow=%b flash=%b", $signed(record[11:0]),
                     record[21:12], record[29:22], record[30], record[31]);
  endfunction

  function void mismatch(string text);
    mismatches++;
    cfi_tb_report::error($sformatf("scoreboard: %s", text));
  endfunction

  // records and bursts must leave in exactly the order the model expects
  function void compare();
    while (records.size() > 0 && model.records.size() > 0) begin
      cfi_obs_record_t seen;
      cfi_exp_record_t expected;
      seen = records.pop_front();
      expected = model.records.pop_front();
      if (seen.addr != expected.addr || seen.data !== expected.data)
        mismatch($sformatf("frame %0d line %0d gate %0d: expected %0h %s, seen %0h %s", expected.frame,
                           expected.line, expected.gate, expected.addr, fields(expected.data), seen.addr,
                           fields(seen.data)));
      else begin
        records_matched++;
        if (coverage != null) coverage.sample_record(seen.data);
      end
    end
    while (bursts.size() > 0 && model.bursts.size() > 0) begin
      cfi_obs_burst_t seen;
      cfi_exp_burst_t expected;
      seen = bursts.pop_front();
      expected = model.bursts.pop_front();
      if (seen.addr != expected.addr || seen.len != expected.len)
        mismatch($sformatf("frame %0d line %0d: expected burst %0h len %0d, seen %0h len %0d",
                           expected.frame, expected.line, expected.addr, expected.len, seen.addr, seen.len));
      else bursts_matched++;
    end
  endfunction

  function bit settled();
    return records.size() == 0 && model.records.size() == 0 && bursts.size() == 0 &&
        model.bursts.size() == 0;
  endfunction

  function void report_leftovers();
    if (model.records.size() > 0)
      mismatch($sformatf("%0d expected records never written, first frame %0d line %0d gate %0d at %0h",
                         model.records.size(), model.records[0].frame, model.records[0].line,
                         model.records[0].gate, model.records[0].addr));
    if (records.size() > 0)
      mismatch($sformatf("%0d records written beyond the expected ones, first at %0h %s", records.size(),
                         records[0].addr, fields(records[0].data)));
    if (model.bursts.size() > 0)
      mismatch($sformatf("%0d expected bursts never issued", model.bursts.size()));
    if (bursts.size() > 0) mismatch($sformatf("%0d unexpected bursts", bursts.size()));
  endfunction

endclass
