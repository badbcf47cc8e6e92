// ACK timer assertions

module qtm_tx_timer_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimerWidth-1:0] ack_timeout,
    input logic tick,
    input logic [TxEntries-1:0] arm,
    input logic [TxEntries-1:0] timer_hits,
    input logic [TxEntries-1:0] ent_due,
    input logic [TickCountWidth-1:0] ent_ticks[TxEntries],
    input ent_state_e ent_state[TxEntries]
);

  longint unsigned cycle;
  longint unsigned last_tick;
  longint unsigned tick_now;
  longint unsigned tick_length;
  longint unsigned arm_cycle[TxEntries];
  longint unsigned shortest[TxEntries];
  longint unsigned longest[TxEntries];
  logic ticked;

  // Length of a tick that starts now
  longint unsigned timeout_now;
  assign timeout_now = longint'(ack_timeout);
  assign tick_now = (timeout_now >> TickShift) + 1;

  // Follow the length of each tick and the shortest and longest tick of each count
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle <= 0;
      last_tick <= 0;
      tick_length <= 1;
      ticked <= 1'b0;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        arm_cycle[i] <= 0;
        shortest[i]  <= 0;
        longest[i]   <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      if (tick) begin
        last_tick <= cycle;
        tick_length <= tick_now;
        ticked <= 1'b1;
      end
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (arm[i]) begin
          arm_cycle[i] <= cycle;
          shortest[i]  <= tick ? tick_now : tick_length;
          longest[i]   <= tick ? tick_now : tick_length;
        end else if (tick) begin
          shortest[i] <= (tick_now < shortest[i]) ? tick_now : shortest[i];
          longest[i]  <= (tick_now > longest[i]) ? tick_now : longest[i];
        end
      end
    end
  end

  // Check each timer against the ticks of its count
  logic [TxEntries-1:0] early;
  logic [TxEntries-1:0] late;
  logic [TxEntries-1:0] over;
  logic [TxEntries-1:0] due_unsent;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      early[i] = timer_hits[i] &&
          (cycle - arm_cycle[i] < (longint'(TimerTicks) - 1) * shortest[i] + 1);
      late[i] = (ent_ticks[i] != '0) && (cycle - arm_cycle[i] > longint'(TimerTicks) * longest[i]);
      over[i] = ent_ticks[i] > TickCountWidth'(TimerTicks);
      due_unsent[i] = ent_due[i] && (ent_state[i] != EntSent);
    end
  end

  // A timer never runs out before eight ticks and a cycle, nor runs past nine ticks
  a_timer_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early == '0)
  else $error("%m: timers %h ran out early", $sampled(early));

  a_timer_not_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late == '0)
  else $error("%m: timers %h still run past nine ticks", $sampled(late));

  a_timer_ticks_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) over == '0);

  // A due timer belongs to a sent entry
  a_timer_due_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_unsent == '0);

  // Each tick lasts the length set at the tick before it
  a_tick_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tick && ticked) |-> (cycle - last_tick == tick_length))
  else $error("%m: tick after %0d cycles", $sampled(cycle - last_tick));

endmodule

bind qtm_tx_timer qtm_tx_timer_checker u_timer_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ack_timeout(ack_timeout_i),
    .tick       (tick),
    .arm        (arm_i),
    .timer_hits (timer_hits),
    .ent_due    (ent_due_q),
    .ent_ticks  (ent_ticks_q),
    .ent_state  (ent_state_i)
);
