// Interrupt unit assertions

module qtm_rdv_irq_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic out_valid,
    input logic out_ready,
    input inb_op_t out_op,
    input logic out_ring,
    input logic in_ready,
    input logic [RingIndexWidth-1:0] ring_mask,
    input logic [RingIndexWidth-1:0] alloc,
    input logic [RingIndexWidth-1:0] prod,
    input logic [RingIndexWidth-1:0] cons,
    input logic [NumSlices-1:0][RingIndexWidth-1:0] comp,
    input logic [NumSlices-1:0] done,
    input logic [NumSlices-1:0] live,
    input logic [NumSlices-1:0] joining,
    input logic [NumSlices-1:0] irq,
    input logic proposal_we,
    input logic round_busy,
    input logic block_active,
    input logic inserted,
    input logic block_taken,
    input logic held_first,
    input logic passed,
    input logic overdue
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Output handshake holds its op
  a_out_stable :
  assert property (rst_ni && out_valid && !out_ready |=> out_valid && $stable(out_op) &&
                  $stable(out_ring));

  // At most one entry sits between allocation and hand-over
  a_alloc_ahead :
  assert property ((alloc - prod) == RingIndexWidth'(out_valid && out_ring));

  // The ring never holds more than its size, and the consumer never passes the producer
  a_ring_bound :
  assert property ((RingIndexWidth + 1)'(prod - cons) <= (RingIndexWidth + 1)'(ring_mask) + 1);

  // Ring entries carry their own index at their own place
  a_entry_index :
  assert property (out_valid && out_ring |->
      out_op.data[127:112] == prod && out_op.len == LenWidth'(RingEntryBytes) && !out_op.has_slot);

  // A slice completes only entries already handed over
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    a_done_handed :
    assert property (done[s] |-> comp[s] != prod);

    a_irq_member :
    assert property ($past(rst_ni) && irq[s] |-> $past(live[s] || joining[s]));

    a_irq_pending :
    assert property ($past(rst_ni) && irq[s] |-> $past(comp[s] != cons));
  end

  // Rendezvous words wait while a round is open
  a_no_write_in_round :
  assert property (proposal_we |-> !round_busy);

  // Reflection beats come eight in a row
  a_block_run :
  assert property (rst_ni && $past(rst_ni) && $rose(block_active) |-> block_active [* 8]);

  // Acceptance is never taken in reset
  a_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> !in_ready);

  // A nearly full input queue goes ahead of inserted entries
  a_held_first :
  assert property (held_first && (!out_valid || out_ready) |-> !inserted && !block_taken);

  // A waiting insert is passed by at most the bound of held ops
  a_wait_bound :
  assert property (overdue |-> !passed);

endmodule
