// Retired entry checks

module qtm_tx_ack_once_proof_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input ent_state_e                    ent_state      [TxEntries],
    input logic                          ent_acked      [TxEntries],
    input logic                          ent_fail       [TxEntries],
    input logic                          ack_apply,
    input logic       [TxEntryWidth-1:0] ack_entry,
    input logic                          load,
    input logic       [TxEntryWidth-1:0] load_entry,
    input logic                          action_go,
    input action_e                       action,
    input logic       [   TxEntries-1:0] action_select,
    input logic                          action_free,
    input logic                          action_to_other,
    input logic                          action_replay
);

  typedef logic [TxEntries-1:0] mask_t;

  function automatic mask_t one(input logic valid, input logic [TxEntryWidth-1:0] entry);
    return valid ? (mask_t'(1) << entry) : '0;
  endfunction

  mask_t retired_q;
  mask_t unmarked;
  logic  action_retired;

  // Mark every entry that an ACK was applied to since its load
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= (retired_q & ~one(load, load_entry)) | one(ack_apply, ack_entry);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      unmarked[i] = retired_q[i] && (ent_state[i] != EntFree) && !ent_acked[i] && !ent_fail[i];
    end
  end

  assign action_retired = action_go && ((action_select & retired_q) != '0);

  // An ACK is applied once per load of the entry
  a_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_apply |-> !retired_q[ack_entry])
  else $error("%m: ACK applied again to entry %0d", ack_entry);

  // A retired entry that is still held carries the flag that frees it
  a_retired_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unmarked == '0)
  else $error("%m: retired entries %h held without the acked or fail flag", unmarked);

  // The action stage frees a retired entry and sends it nowhere
  a_retired_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   action_retired |-> ((action == ActFree) || (action == ActFail)) &&
                   action_free && !action_to_other && !action_replay)
  else $error("%m: action %0d on retired entries %h", action, action_select & retired_q);

endmodule

bind qtm_tx_table qtm_tx_ack_once_proof_checker u_ack_once_proof_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ent_state      (ent_state_q),
    .ent_acked      (ent_acked_q),
    .ent_fail       (ent_fail_q),
    .ack_apply      (k2_apply),
    .ack_entry      (k2_entry),
    .load           (np_load),
    .load_entry     (alloc_entry_q),
    .action_go      (c1_go),
    .action         (c1_action),
    .action_select  (c1_select_q),
    .action_free    (c1_free),
    .action_to_other(c1_to_other),
    .action_replay  (c1_replay)
);
