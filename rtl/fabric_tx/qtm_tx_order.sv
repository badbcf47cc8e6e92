// Destination order, timers and resend rounds

module qtm_tx_order
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimerWidth-1:0] ack_timeout_i,

    // Entry state
    input ent_state_e ent_state_i[TxEntries],
    input ent_state_e ent_state_next_i[TxEntries],
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic [TxEntries-1:0] ent_rsp_i,
    input logic load_i,
    input logic [TxEntryWidth-1:0] load_entry_i,
    input logic [NodeWidth-1:0] load_dst_i,
    input logic load_park_i,

    // Sends, drops and ACKs
    input logic [TxEntries-1:0] sent_i,
    input logic [TxEntries-1:0] drop_i,
    input logic [TxEntries-1:0] arm_i,
    input logic ack_apply_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,
    input logic [TxEntries-1:0] stuck_due_i,

    // First sends in the new packet, response and retry registers
    input logic [NewPackets-1:0] np_loaded_i,
    input logic [TxEntryWidth-1:0] np_entry_i[NewPackets],
    input logic [NewPackets-1:0] np_park_i,
    input logic nr_valid_i,
    input logic [TxEntryWidth-1:0] nr_held_entry_i,
    input logic nr_park_i,
    input logic [TxEntryWidth-1:0] nr_entry_i,
    input logic rt_park_i,
    input logic [TxEntryWidth-1:0] rt_entry_i,

    // Resends and parked first sends, one a cycle
    output logic push_valid_o,
    output logic [TxEntryWidth-1:0] push_entry_o,
    output logic [TxEntries-1:0] push_hits_o,
    output logic [FirstSends-1:0] first_blocked_o,

    output logic [TxEntries-1:0] due_o,
    output logic [TxEntries-1:0] prior_o  [TxEntries],
    output logic [TxEntries-1:0] pending_o,
    output logic [TxEntries-1:0] parked_o,
    output logic [TxEntries-1:0] first_o,
    output logic [TxEntries-1:0] in_np_o
);

  // Timers
  qtm_tx_timer u_timer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ack_timeout_i(ack_timeout_i),
      .ent_state_i(ent_state_i),
      .ent_state_next_i(ent_state_next_i),
      .ent_fail_i(ent_fail_i),
      .arm_i(arm_i),
      .sent_i(sent_i),
      .ack_apply_i(ack_apply_i),
      .ack_entry_i(ack_entry_i),
      .take_i(push_hits_o),
      .due_o(due_o)
  );

  // Gather the first send registers
  logic [TxEntryWidth-1:0] first_entry[FirstSends];

  always_comb begin
    for (int unsigned n = 0; n < NewPackets; n++) begin
      first_entry[n] = np_entry_i[n];
    end
    first_entry[NewPackets]   = nr_entry_i;
    first_entry[NewPackets+1] = rt_entry_i;
  end

  // Mark entries held in registers and those parked now
  logic [TxEntries-1:0] in_cp;
  logic [TxEntries-1:0] park_now;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      in_cp[i]   = nr_valid_i && (nr_held_entry_i == TxEntryWidth'(i));
      in_np_o[i] = 1'b0;
      for (int unsigned n = 0; n < NewPackets; n++) begin
        if (np_loaded_i[n] && (np_entry_i[n] == TxEntryWidth'(i))) begin
          in_np_o[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      park_now[i] = (nr_park_i && (nr_entry_i == TxEntryWidth'(i))) ||
          (rt_park_i && (rt_entry_i == TxEntryWidth'(i))) ||
          (load_i && load_park_i && (load_entry_i == TxEntryWidth'(i)));
      for (int unsigned n = 0; n < NewPackets; n++) begin
        if (np_park_i[n] && (np_entry_i[n] == TxEntryWidth'(i))) begin
          park_now[i] = 1'b1;
        end
      end
    end
  end

  // Resend rounds
  qtm_tx_round u_round (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_state_i(ent_state_i),
      .ent_state_next_i(ent_state_next_i),
      .ent_dst_i(ent_dst_i),
      .ent_fail_i(ent_fail_i),
      .load_i(load_i),
      .load_entry_i(load_entry_i),
      .load_dst_i(load_dst_i),
      .sent_i(sent_i | drop_i),
      .due_i(due_o | stuck_due_i),
      .park_i(park_now),
      .rsp_i(ent_rsp_i),
      .in_np_i(in_np_o),
      .in_cp_i(in_cp),
      .push_valid_o(push_valid_o),
      .push_entry_o(push_entry_o),
      .push_hits_o(push_hits_o),
      .first_entry_i(first_entry),
      .first_blocked_o(first_blocked_o),
      .prior_o(prior_o),
      .pending_o(pending_o),
      .parked_o(parked_o),
      .first_o(first_o)
  );

endmodule
