// Outstanding table entry harness

module qtm_tx_entries_harness
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,

    input logic    [   TxEntries-1:0] own_sent_i,
    input logic    [   TxEntries-1:0] peer_sent_i,
    input logic    [   TxEntries-1:0] drop_i,
    input logic    [   TxEntries-1:0] expire_i,
    input logic                       relay_i,
    input logic    [TxEntryWidth-1:0] relay_entry_i,
    input logic                       moved_i,
    input logic    [TxEntryWidth-1:0] moved_entry_i,
    input logic                       ack_valid_i,
    input logic                       ack_ok_i,
    input logic    [TxEntryWidth-1:0] ack_entry_i,
    input logic                       action_go_i,
    input action_e                    action_i,
    input logic    [TxEntryWidth-1:0] action_entry_i,
    input logic                       action_to_other_i,
    input logic                       action_free_i,
    input logic                       queued_fail_i,
    input logic    [TxEntryWidth-1:0] queued_fail_entry_i,
    input logic                       handoff_fail_i,
    input logic    [TxEntryWidth-1:0] handoff_fail_entry_i,
    input logic                       reap_i,
    input logic    [TxEntryWidth-1:0] reap_entry_i,
    input logic                       load_i,
    input logic                       load_relay_i
);

  ent_state_e ent_state[TxEntries];
  ent_state_e ent_state_next[TxEntries];
  logic [TxEntryWidth-1:0] alloc_entry;
  logic [TxEntryWidth-1:0] alloc_entry_next;
  logic [TxEntryWidth:0] free_count;
  logic [TxEntries-1:0] action_select;
  logic ack_sent;
  logic ack_apply;

  // Drive the two modules as the table does
  assign action_select = action_go_i ? (TxEntries'(1) << action_entry_i) : '0;
  assign ack_apply = ack_valid_i && (ent_state[ack_entry_i] != EntFree);
  assign ack_sent = (ent_state[ack_entry_i] == EntSent);

  qtm_tx_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ent_state_i       (ent_state),
      .load_i            (load_i),
      .ack_free_i        (ack_apply && ack_sent),
      .ack_entry_i       (ack_entry_i),
      .queued_free_i     (queued_fail_i),
      .queued_entry_i    (queued_fail_entry_i),
      .action_free_i     ((action_go_i && action_free_i) || handoff_fail_i),
      .action_entry_i    ((action_go_i && action_free_i) ? action_entry_i : handoff_fail_entry_i),
      .reap_free_i       (reap_i),
      .reap_entry_i      (reap_entry_i),
      .alloc_entry_o     (alloc_entry),
      .alloc_entry_next_o(alloc_entry_next),
      .free_count_o      (free_count)
  );

  qtm_tx_entries u_entries (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .own_sent_i          (own_sent_i),
      .peer_sent_i         (peer_sent_i),
      .drop_i              (drop_i),
      .expire_i            (expire_i),
      .relay_i             (relay_i),
      .relay_entry_i       (relay_entry_i),
      .moved_i             (moved_i),
      .moved_entry_i       (moved_entry_i),
      .ack_apply_i         (ack_apply),
      .ack_sent_i          (ack_sent),
      .ack_ok_i            (ack_ok_i),
      .ack_entry_i         (ack_entry_i),
      .action_go_i         (action_go_i),
      .action_i            (action_i),
      .action_select_i     (action_select),
      .action_to_other_i   (action_go_i && action_to_other_i),
      .action_free_i       (action_go_i && action_free_i),
      .queued_fail_i       (queued_fail_i),
      .queued_fail_entry_i (queued_fail_entry_i),
      .handoff_fail_i      (handoff_fail_i),
      .handoff_fail_entry_i(handoff_fail_entry_i),
      .reap_i              (reap_i),
      .reap_entry_i        (reap_entry_i),
      .load_i              (load_i),
      .load_entry_i        (alloc_entry),
      .load_dst_i          ('0),
      .load_type_i         (PKT_WRITE),
      .load_seq_i          ('0),
      .load_inc_i          ('0),
      .load_sync_i         (1'b0),
      .load_pio_i          (1'b0),
      .load_fails_i        (1'b0),
      .load_relay_i        (load_relay_i),
      .load_move_i         (1'b0),
      .notice_i            (1'b0),
      .notice_node_i       ('0),
      .notice_rebind_i     (1'b0),
      .notice_port_i       (1'b0),
      .own_upd_i           (1'b0),
      .own_upd_op_i        ('0),
      .own_upd_node_i      ('0),
      .own_upd_port_i      (1'b0),
      .peer_upd_i          (1'b0),
      .peer_upd_op_i       ('0),
      .peer_upd_node_i     ('0),
      .peer_upd_port_i     (1'b0),
      .ent_state_o         (ent_state),
      .ent_state_next_o    (ent_state_next),
      .ent_dst_o           (),
      .ent_seq_o           (),
      .ent_inc_o           (),
      .ent_par_o           (),
      .ent_sync_o          (),
      .ent_pio_o           (),
      .ent_read_o          (),
      .ent_type_o          (),
      .ent_other_o         (),
      .ent_retries_o       (),
      .ent_acked_o         (),
      .ent_fail_o          (),
      .ent_move_o          (),
      .ent_lane_o          (),
      .ent_relay_o         (),
      .ent_gen_o           ()
  );

  // Gather the frees and the other events of each entry
  logic [TxEntries-1:0] freed;
  logic [TxEntries-1:0] touched;
  logic [TxEntries-1:0] held_now;
  logic [TxEntryWidth:0] free_entries;
  logic overlap;

  always_comb begin
    overlap = 1'b0;
    free_entries = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      logic [2:0] ways;
      ways = 3'(ack_apply && ack_sent && (ack_entry_i == TxEntryWidth'(i))) +
          3'(queued_fail_i && (queued_fail_entry_i == TxEntryWidth'(i))) +
          3'(action_go_i && action_free_i && (action_entry_i == TxEntryWidth'(i))) +
          3'(handoff_fail_i && (handoff_fail_entry_i == TxEntryWidth'(i))) +
          3'(reap_i && (reap_entry_i == TxEntryWidth'(i)));
      freed[i] = (ways != '0);
      overlap = overlap || (ways > 3'd1);
      touched[i] = own_sent_i[i] || peer_sent_i[i] || drop_i[i] || expire_i[i] ||
          (relay_i && (relay_entry_i == TxEntryWidth'(i))) ||
          (moved_i && (moved_entry_i == TxEntryWidth'(i))) ||
          (action_go_i && (action_entry_i == TxEntryWidth'(i)));
      held_now[i] = (ent_state[i] != EntFree);
      free_entries = free_entries + (TxEntryWidth + 1)'(!held_now[i]);
    end
  end

  // Follow every entry from its load to its free
  logic started_q = 1'b0;
  logic [TxEntries-1:0] shadow_held_q;
  logic [TxEntries-1:0] loaded;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      loaded[i] = load_i && (alloc_entry == TxEntryWidth'(i));
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      shadow_held_q <= '0;
    end else begin
      shadow_held_q <= (shadow_held_q & ~freed) | loaded;
    end
  end

  // Count the free entries below every index. Each count moves by the frees and loads of the
  // entries below it, so the step from one index to the next involves one entry, and the solver
  // never has to add up all the entries of two states to show that the free count is right.
  logic [TxEntryWidth:0] free_below_q[TxEntries+1];
  logic [TxEntryWidth:0] free_below_d[TxEntries+1];

  always_comb begin
    for (int unsigned k = 0; k <= TxEntries; k++) begin
      free_below_d[k] = free_below_q[k] +
          (TxEntryWidth + 1)'(ack_apply && ack_sent && (ack_entry_i < k)) +
          (TxEntryWidth + 1)'(queued_fail_i && (queued_fail_entry_i < k)) +
          (TxEntryWidth + 1)'(action_go_i && action_free_i && (action_entry_i < k)) +
          (TxEntryWidth + 1)'(handoff_fail_i && (handoff_fail_entry_i < k)) +
          (TxEntryWidth + 1)'(reap_i && (reap_entry_i < k)) -
          (TxEntryWidth + 1)'(load_i && (alloc_entry < k));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k <= TxEntries; k++) begin
      if (!rst_ni) begin
        free_below_q[k] <= (TxEntryWidth + 1)'(k);
      end else begin
        free_below_q[k] <= free_below_d[k];
      end
    end
  end

  // The stages of the table act as the table's own gating lets them
  always_comb begin
    if (!started_q) assume (!rst_ni);

    // An event names a held entry, a free names it once, and a freed entry has no other event.
    // A failed handoff and the action stage share one free port of the allocator.
    assume (!overlap);
    assume ((freed & ~held_now) == '0);
    assume ((touched & ~held_now) == '0);
    assume ((freed & touched & ~(action_select &{TxEntries{action_free_i}})) == '0);
    if (handoff_fail_i) assume (!(action_go_i && action_free_i));

    // A packet is loaded only while the free count shows room
    if (load_i) assume (free_count != '0);
  end

  // Show a reuse of an entry, and an ACK, a reap and a load in one cycle
  logic [TxEntries-1:0] reused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reused_q <= '0;
    end else begin
      reused_q <= reused_q | (shadow_held_q & freed);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (load_i && reused_q[alloc_entry]);
      cover (load_i && ack_apply && ack_sent && reap_i);
    end
  end

  // Never load a held entry, keep the free count exact and know what every entry holds
  always_comb begin
    if (started_q && rst_ni) begin
      assert (free_count == free_entries);
      if (free_count != '0) assert (ent_state[alloc_entry] == EntFree);
      if (load_i) assert (ent_state[alloc_entry] == EntFree);
      assert (shadow_held_q == held_now);
    end
  end

  // Keep the induction to one step
  always_comb begin
    if (started_q && rst_ni) begin
      if (held_now != '1) assert (ent_state[alloc_entry] == EntFree);
      assert (free_below_q[0] == '0);
      for (int unsigned k = 0; k < TxEntries; k++) begin
        assert (free_below_q[k+1] == free_below_q[k] + (TxEntryWidth + 1)'(!held_now[k]));
      end
      assert (free_count == free_below_q[TxEntries]);
    end
  end

endmodule
