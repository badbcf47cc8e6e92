// PIO voter assertions

module qtm_pio_voter_checker
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic check_enable,
    input op_num_t head_q,
    input op_num_t tail_q,
    input op_num_t [NumSlices-1:0] done_q,
    input logic [NumSlices-1:0] live,
    input logic [NumSlices-1:0] bad_q,
    input logic [NumSlices-1:0] expired_q,
    input logic [NumSlices-1:0] record,
    input logic [NumSlices-1:0] lead,
    input logic go,
    input logic flush,
    input logic live_changed_q,
    // Only the action bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t decision_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic op_valid_q,
    input logic op_ready,
    input logic [NumSlices-1:0] voteout_q,
    input logic evt_held_valid,
    input logic tx_valid,
    input logic tx_ready,
    input tx_req_t tx_req,
    input logic rdval_valid,
    input logic rdval_ready,
    input inb_op_t rdval,
    input logic local_valid,
    input logic local_ready,
    input logic local_write,
    input logic [PioLocalWidth-1:0] local_addr,
    input logic [DropWidth-1:0] drop_count,
    input logic drop_new,
    input logic drop_taken
);

  localparam op_num_t Depth = op_num_t'(VoterDepth);

  op_num_t held;
  logic [NumSlices-1:0] present;
  int unsigned executed;
  int unsigned consumed;

  assign held = tail_q - head_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      present[s] = (done_q[s] - head_q) != '0;
    end
  end

  // Count executions against ops taken by the execution stage
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      executed <= 0;
      consumed <= 0;
    end else begin
      if (decision_a.execute) begin
        executed <= executed + 1;
      end
      if (op_valid_q && op_ready) begin
        consumed <= consumed + 1;
      end
    end
  end

  // FIFO bounds
  a_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) held <= Depth);

  a_lead_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) (lead != '0) |-> held < Depth);

  a_one_leader :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) $onehot0(lead));

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    a_live_within :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
        $past(rst_ni) && $past(rst_ni, 2) && live[s] && $stable(
        live
    ) && $past(
        $stable(live)
    ) |-> (done_q[s] - head_q) <= held);

    a_bad_stalls :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) bad_q[s] |-> !record[s]);

    a_present_or_timed :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
        decision_a.execute && live[s] |-> present[s] || expired_q[s]);
  end

  a_flush_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) flush |-> live_changed_q);

  // One execution per op
  a_exec_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      rst_ni && decision_a.execute |=> head_q == $past(
      head_q
  ) + op_num_t'(1));

  a_exec_needs_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      (decision_a.execute || decision_a.discard || decision_a.halt) |-> go);

  a_exec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) decision_a.execute |-> held != '0);

  // Every decided op reaches execution once, at most two wait between
  a_exec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      executed >= consumed && executed - consumed <= 2 &&
          ((executed == consumed) == !op_valid_q));

  a_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) $onehot0(
      {decision_a.execute, decision_a.discard, decision_a.halt}
  ));

  // A held miscompare never meets the event of a new outcome
  a_held_event_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      evt_held_valid |-> decision_a.voteout == '0 && !decision_a.halt);

  a_voteout_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      $past(rst_ni) && voteout_q != '0 |-> (voteout_q & ~$past(
      live
  )) == '0);

  // Handshakes hold until taken
  a_tx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      rst_ni && tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_req
  ));

  a_rdval_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      rst_ni && rdval_valid && !rdval_ready |=> rdval_valid && $stable(
      rdval
  ));

  // No discarded response goes uncounted
  a_drop_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      drop_new && !drop_taken |-> drop_count != '1);

  a_local_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable)
      rst_ni && local_valid && !local_ready |=> local_valid && $stable(
      {local_write, local_addr}
  ));

endmodule
