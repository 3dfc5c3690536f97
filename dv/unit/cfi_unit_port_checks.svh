// handshake rules of a unit's input and output streams, included inside each unit bench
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
