// Outstanding entry ownership checks

module qtm_tx_entries_proof_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input ent_state_e                    ent_state         [TxEntries],
    input logic       [   TxEntries-1:0] own_sent,
    input logic       [   TxEntries-1:0] peer_sent,
    input logic       [   TxEntries-1:0] drop,
    input logic       [   TxEntries-1:0] expire,
    input logic                          relay,
    input logic       [TxEntryWidth-1:0] relay_entry,
    input logic                          moved,
    input logic       [TxEntryWidth-1:0] moved_entry,
    input logic                          ack_free,
    input logic       [TxEntryWidth-1:0] ack_entry,
    input logic                          action_go,
    input logic       [   TxEntries-1:0] action_select,
    input logic                          action_free,
    input logic                          queued_fail,
    input logic       [TxEntryWidth-1:0] queued_fail_entry,
    input logic                          handoff_fail,
    input logic       [TxEntryWidth-1:0] handoff_fail_entry,
    input logic                          reap,
    input logic       [TxEntryWidth-1:0] reap_entry,
    input logic                          load,
    input logic       [TxEntryWidth-1:0] load_entry
);

  typedef logic [TxEntries-1:0] mask_t;

  function automatic mask_t one(input logic valid, input logic [TxEntryWidth-1:0] entry);
    return valid ? (mask_t'(1) << entry) : '0;
  endfunction

  mask_t held;
  mask_t freed;
  mask_t touched;
  logic  overlap;

  // Gather the frees and the other events of each entry
  always_comb begin
    mask_t ways[5];
    ways[0] = one(ack_free, ack_entry);
    ways[1] = one(queued_fail, queued_fail_entry);
    ways[2] = action_free ? action_select : '0;
    ways[3] = one(handoff_fail, handoff_fail_entry);
    ways[4] = one(reap, reap_entry);
    freed   = '0;
    overlap = 1'b0;
    for (int unsigned w = 0; w < 5; w++) begin
      overlap = overlap || ((freed & ways[w]) != '0);
      freed   = freed | ways[w];
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      held[i] = (ent_state[i] != EntFree);
    end
    touched = own_sent | peer_sent | drop | expire | one(relay, relay_entry) |
        one(moved, moved_entry) | (action_go ? action_select : '0);
  end

  // What the entry proof assumes of the table's stages
  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overlap)
  else $error("%m: one entry freed twice in a cycle");

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (freed & ~held) == '0)
  else $error("%m: free entries %h freed again", freed & ~held);

  a_event_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (touched & ~held) == '0)
  else $error("%m: event on free entries %h", touched & ~held);

  a_freed_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (freed & touched & ~(action_free ? action_select : '0)) == '0)
  else $error("%m: entries %h freed and moved in one cycle", freed & touched);

  // The allocator takes one free from the action stage and the handoff together
  a_one_action_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(handoff_fail && action_free))
  else $error("%m: handoff and action stage free in one cycle");

  // What it proves, also checked here: a load takes a free entry
  a_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !held[load_entry])
  else $error("%m: entry %0d loaded while held", load_entry);

endmodule

bind qtm_tx_entries qtm_tx_entries_proof_checker u_entries_proof_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ent_state         (ent_state_q),
    .own_sent          (own_sent_i),
    .peer_sent         (peer_sent_i),
    .drop              (drop_i),
    .expire            (expire_i),
    .relay             (relay_i),
    .relay_entry       (relay_entry_i),
    .moved             (moved_i),
    .moved_entry       (moved_entry_i),
    .ack_free          (ack_apply_i && ack_sent_i),
    .ack_entry         (ack_entry_i),
    .action_go         (action_go_i),
    .action_select     (action_select_i),
    .action_free       (action_free_i),
    .queued_fail       (queued_fail_i),
    .queued_fail_entry (queued_fail_entry_i),
    .handoff_fail      (handoff_fail_i),
    .handoff_fail_entry(handoff_fail_entry_i),
    .reap              (reap_i),
    .reap_entry        (reap_entry_i),
    .load              (load_i),
    .load_entry        (load_entry_i)
);
