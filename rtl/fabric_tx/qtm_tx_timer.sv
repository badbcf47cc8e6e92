// ACK timers of the outstanding entries

module qtm_tx_timer
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimerWidth-1:0] ack_timeout_i,
    input ent_state_e ent_state_i[TxEntries],
    input ent_state_e ent_state_next_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic [TxEntries-1:0] arm_i,
    input logic [TxEntries-1:0] sent_i,
    input logic ack_apply_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,
    input logic [TxEntries-1:0] take_i,
    output logic [TxEntries-1:0] due_o
);

  logic [TimerWidth-1:0] now_q;
  logic [TimerWidth-1:0] target_q;
  logic [TimerWidth-1:0] ent_ts_q[TxEntries];
  logic [TxEntries-1:0] ent_armed_q;
  logic [TxEntries-1:0] ent_due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
      target_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      target_q <= now_q + 1'b1 - ack_timeout_i;
    end
  end

  // Find the entries whose timers ran out. A timer that ran out stays due until its entry is
  // taken for a resend or leaves the sent state.
  logic [TxEntries-1:0] timer_hits;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      timer_hits[i] = ent_armed_q[i] && (ent_state_i[i] == EntSent) && (ent_ts_q[i] == target_q);
      due_o[i] = ent_due_q[i] && (ent_state_i[i] == EntSent) && !ent_fail_i[i] &&
          !(ack_apply_i && (ack_entry_i == TxEntryWidth'(i)));
    end
  end

  // Start the timer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_armed_q <= '0;
      ent_due_q   <= '0;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_ts_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (arm_i[i]) begin
          ent_ts_q[i] <= now_q;
        end
        ent_armed_q[i] <= arm_i[i] || (ent_armed_q[i] && !sent_i[i]);
        ent_due_q[i] <= ((ent_due_q[i] && !take_i[i]) || timer_hits[i]) &&
            (ent_state_next_i[i] == EntSent);
      end
    end
  end

endmodule
