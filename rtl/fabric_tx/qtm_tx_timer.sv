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

  localparam int unsigned TickWidth = TimerWidth - TickShift;

  // Shared tick, one every ack_timeout / 8 + 1 cycles
  logic [TickWidth-1:0] tick_left_q;
  logic tick;

  assign tick = (tick_left_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_left_q <= '0;
    end else if (tick) begin
      tick_left_q <= ack_timeout_i[TimerWidth-1:TickShift];
    end else begin
      tick_left_q <= tick_left_q - 1'b1;
    end
  end

  // The timeout's low bits are finer than a tick
  logic unused;
  assign unused = ^ack_timeout_i[TickShift-1:0];

  // Ticks left per entry, zero when the timer is stopped
  logic [TickCountWidth-1:0] ent_ticks_q[TxEntries];
  logic [TxEntries-1:0] ent_due_q;
  logic [TxEntries-1:0] timer_hits;

  // Find the entries whose timers run out. A timer that ran out stays due until its entry is
  // taken for a resend or leaves the sent state.
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      timer_hits[i] = tick && (ent_ticks_q[i] == TickCountWidth'(1)) && (ent_state_i[i] == EntSent);
      due_o[i] = ent_due_q[i] && (ent_state_i[i] == EntSent) && !ent_fail_i[i] &&
          !(ack_apply_i && (ack_entry_i == TxEntryWidth'(i)));
    end
  end

  // Start, count and stop the timers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_due_q <= '0;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_ticks_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (arm_i[i]) begin
          ent_ticks_q[i] <= TickCountWidth'(TimerTicks);
        end else if (sent_i[i]) begin
          ent_ticks_q[i] <= '0;
        end else if (tick && (ent_ticks_q[i] != '0)) begin
          ent_ticks_q[i] <= ent_ticks_q[i] - 1'b1;
        end
        ent_due_q[i] <= ((ent_due_q[i] && !take_i[i]) || timer_hits[i]) &&
            (ent_state_next_i[i] == EntSent);
      end
    end
  end

endmodule
