// handshake rules, reset check and input driver shared by the unit benches
`include "cfi_assert.svh"
`CFI_ASSERT_HANDSHAKE(OutHold, m_valid_o, m_ready_i, m_beat_o)
`CFI_ASSERT_KNOWN(OutValidKnown, m_valid_o)
`CFI_ASSERT_KNOWN(InReadyKnown, s_ready_o)

// no port takes or offers a transfer while the unit is in reset, from the second reset edge on because a
// random start state only meets its reset at the first clock edge
bit reset_edge_seen;
always @(posedge clk_i) begin
  if (!rst_ni && reset_edge_seen && (s_ready_o === 1'b1 || m_valid_o === 1'b1)) begin
    $fatal(1, "ready or valid high while in reset");
  end
  reset_edge_seen = !rst_ni;
end

function automatic logic [255:0] random_bits();
  return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
endfunction

// input driver, at least spacing cycles a beat plus random gaps
int gap_percent = 0;

task automatic drive_beat(logic [$bits(s_beat_i)-1:0] beat, int spacing = 1);
  int gap = spacing - 1;
  while (gap > 0 || (gap_percent > 0 && $urandom_range(99) < gap_percent)) begin
    s_valid_i <= 1'b0;
    s_beat_i <= random_bits();
    @(posedge clk_i);
    if (gap > 0) gap--;
  end
  s_valid_i <= 1'b1;
  s_beat_i <= beat;
  // valid stays high after the handshake and is cleared where driving stops, so no variable takes two
  // nonblocking writes in one time step, which Verilator's timing mode resolves in favour of the first
  do @(posedge clk_i); while (!s_ready_o);
endtask
