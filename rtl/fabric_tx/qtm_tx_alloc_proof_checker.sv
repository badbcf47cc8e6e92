// Entry allocation checks

module qtm_tx_alloc_proof_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input ent_state_e                    ent_state  [TxEntries],
    input logic                          load,
    input logic       [TxEntryWidth-1:0] alloc_entry,
    input logic       [  TxEntryWidth:0] free_count
);

  logic [TxEntryWidth:0] free_entries;

  // Count the free entries
  always_comb begin
    free_entries = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_entries = free_entries + (TxEntryWidth + 1)'(ent_state[i] == EntFree);
    end
  end

  // The count matches the entries, so none is lost or counted twice
  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count == free_entries)
  else $error("%m: free count %0d, %0d entries free", free_count, free_entries);

  // The offered entry is free while any is
  a_offer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_count != '0 |-> ent_state[alloc_entry] == EntFree)
  else $error("%m: entry %0d offered while held", alloc_entry);

  a_load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> free_count != '0)
  else $error("%m: load with no free entry");

endmodule

bind qtm_tx_alloc qtm_tx_alloc_proof_checker u_alloc_proof_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ent_state  (ent_state_i),
    .load       (load_i),
    .alloc_entry(alloc_entry_q),
    .free_count (free_count_q)
);
