// Destination table assertions

module qtm_tx_node_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter int unsigned HoldDepth = 4,
    parameter int unsigned RspHoldPlaces = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [$clog2(HoldDepth+1)-1:0] hold_count_q,
    input logic [NodeWidth-1:0] hold_node[HoldDepth],
    input logic [HoldDepth-1:0] hold_pio_read,
    input logic [HoldDepth-1:0] hold_doom,
    input logic rsp_fire,
    input logic [NodeWidth-1:0] rsp_dst,
    input logic b_new_req,
    input logic b_req,
    input logic b_replay,
    input logic [$clog2(HoldDepth)-1:0] b_index,
    input logic b_pio_read,
    input logic b_target,
    input logic b_fail,
    input logic b_dispatch,
    input logic b_own_wait,
    input logic [1:0] txq_reg_pio_read,
    input logic b_posted,
    input logic pio_take,
    input tx_req_t pio_take_req,
    input logic [2:0] done_push,
    input logic [2:0] done_from_pio,
    input tx_req_t [2:0] done_req,
    input logic b_push,
    input logic b_pop,
    input logic done_overflow,
    input logic [1:0] txq_reg_valid_q,
    input logic txq0_valid,
    input logic txq0_ready,
    input logic [SeqWidth-1:0] txq0_seq,
    input tx_req_t txq0_req,
    input logic txq1_valid,
    input logic txq1_ready,
    input logic [SeqWidth-1:0] txq1_seq,
    input tx_req_t txq1_req,
    input logic [IncWidth-1:0] txq0_inc,
    input logic [IncWidth-1:0] txq1_inc,
    input logic enable_i,
    input logic wr_valid_q,
    input logic [NodeWidth-1:0] wr_node_q,
    input logic [NodeWidth-1:0] b_node,
    input logic bypass_hit_q,
    input logic old_hit_q,
    input logic [1:0] flush_q,
    input logic [1:0] reset_valid,
    input logic [1:0][NodeWidth-1:0] reset_node
);

  a_hold_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(hold_count_q) <= HoldDepth) && !(b_push && (32'(hold_count_q) == HoldDepth)) &&
      !(b_pop && (hold_count_q == '0)));

  // Find older held requests to the node being decided, and older PIO reads not yet taken
  logic node_in_hold;
  logic pio_pending;

  always_comb begin
    node_in_hold = 1'b0;
    pio_pending  = txq_reg_pio_read != '0;
    for (int unsigned i = 0; i < HoldDepth; i++) begin
      if ((i < 32'(hold_count_q)) && (!b_replay || (i < 32'(b_index)))) begin
        node_in_hold = node_in_hold || (hold_node[i] == b_node);
        pio_pending  = pio_pending || hold_pio_read[i];
      end
    end
  end

  // A request waits for the register of its own port, an older held request of its own node or a
  // reason of its own node, never for the other port's register or a held request to another node
  a_other_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_req && !txq_reg_valid_q[b_target] && !(b_pio_read && pio_pending) && !node_in_hold &&
      !b_own_wait) |-> (b_fail || b_dispatch));

  // A request pushed to the hold queue behind others names a node that is already held there,
  // or waits for a reason of its own
  a_hold_own_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_push && !txq_reg_valid_q[b_target] && !b_own_wait && !b_pio_read) |-> node_in_hold);

  // A held request of a destination that went down or was reset is never sent
  a_doomed_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_req && b_replay && hold_doom[b_index]) |-> !b_dispatch);

  // Both transmitters take a reset in the same cycle, never with a rebind notice, and a request
  // to the node offered with it waits in a queue register, so it was decided before the reset
  a_reset_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (reset_valid[0] == reset_valid[1]) && (!reset_valid[0] || (reset_node[0] == reset_node[1])));

  a_reset_no_notice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reset_valid[0] |-> (flush_q == '0));

  a_reset_old_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_valid[0] |-> (!txq0_valid || (txq0_req.dst != reset_node[0]) || txq_reg_valid_q[0]) &&
      (!txq1_valid || (txq1_req.dst != reset_node[0]) || txq_reg_valid_q[1]));

  // Read responses leave places for the voter and wait in the comparator behind a held request
  // to their node
  logic rsp_in_hold;

  always_comb begin
    rsp_in_hold = b_new_req && (b_node == rsp_dst);
    for (int unsigned i = 0; i < HoldDepth; i++) begin
      if ((i < 32'(hold_count_q)) && (hold_node[i] == rsp_dst)) begin
        rsp_in_hold = 1'b1;
      end
    end
  end

  a_rsp_places :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_fire |-> ((32'(hold_count_q) + 32'(b_new_req)) < RspHoldPlaces) && !rsp_in_hold);

  // A PIO read leaves the table after every older PIO read
  a_pio_read_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_req && b_pio_read && (b_fail || b_dispatch)) |-> !pio_pending);

  // Keep the PIO requests not yet reported to the voter, in the order they were taken
  localparam int unsigned ReportDepth = 32;
  localparam int unsigned ReportPtrWidth = $clog2(ReportDepth);

  tx_req_t report_q[ReportDepth];
  logic [ReportDepth-1:0] reported_q;
  logic [ReportDepth-1:0] reported_now;
  logic [ReportDepth-1:0] reported;
  logic [ReportPtrWidth-1:0] report_head_q;
  logic [ReportPtrWidth-1:0] report_tail_q;
  logic [ReportPtrWidth:0] report_count_q;
  logic [ReportPtrWidth-1:0] report_head;
  logic [ReportPtrWidth:0] report_count;
  logic [ReportPtrWidth-1:0] report_at[ReportDepth];
  logic [2:0] report_found;
  logic [2:0] report_older_open;
  logic report_unknown;
  logic report_early;

  always_comb begin
    for (int unsigned i = 0; i < ReportDepth; i++) begin
      report_at[i] = report_head_q + ReportPtrWidth'(i);
    end
  end

  // Find each PIO report of this cycle among the requests not yet reported. A read must be the
  // oldest of them.
  always_comb begin
    reported_now = reported_q;
    report_found = '0;
    report_older_open = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned i = 0; i < ReportDepth; i++) begin
        if (done_push[k] && done_from_pio[k] && !report_found[k] &&
            (i < 32'(report_count_q)) && !reported_now[report_at[i]]) begin
          if ((done_req[k].dst == report_q[report_at[i]].dst) &&
              (done_req[k].ptype == report_q[report_at[i]].ptype) &&
              (done_req[k].addr == report_q[report_at[i]].addr)) begin
            report_found[k] = 1'b1;
            reported_now[report_at[i]] = 1'b1;
          end else begin
            report_older_open[k] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    report_unknown = 1'b0;
    report_early   = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (done_push[k] && done_from_pio[k]) begin
        report_unknown = report_unknown || !report_found[k];
        report_early = report_early ||
            (report_found[k] && report_older_open[k] && (done_req[k].ptype == PKT_READ_REQ));
      end
    end
  end

  // Drop the reported requests at the head
  always_comb begin
    reported = reported_now;
    report_head = report_head_q;
    report_count = report_count_q;
    for (int unsigned i = 0; i < ReportDepth; i++) begin
      if ((report_count != '0) && reported[report_head]) begin
        reported[report_head] = 1'b0;
        report_head = report_head + 1'b1;
        report_count = report_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reported_q     <= '0;
      report_head_q  <= '0;
      report_tail_q  <= '0;
      report_count_q <= '0;
    end else begin
      reported_q    <= reported;
      report_head_q <= report_head;
      if (pio_take) begin
        report_q[report_tail_q] <= pio_take_req;
        report_tail_q <= report_tail_q + 1'b1;
      end
      report_count_q <= report_count + (ReportPtrWidth + 1)'(pio_take);
    end
  end

  // Every PIO report names a request not yet reported, and a read is never reported ahead of
  // an older PIO request
  a_pio_report_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !report_early && !report_unknown);

  a_pio_report_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pio_take && (32'(report_count) == ReportDepth)));

  // A write or interrupt is reported at its first decision and never again when it is tried
  // again or taken by its transmitter
  a_posted_report_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(b_req && b_posted) || (done_push[2] == !b_replay)) &&
      !(done_push[0] && done_from_pio[0] && (done_req[0].ptype != PKT_READ_REQ)) &&
      !(done_push[1] && done_from_pio[1] && (done_req[1].ptype != PKT_READ_REQ)));

  // The registered bypass hits match the write register and the one before it
  a_bypass_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_hit_q == (wr_valid_q && (wr_node_q == b_node)));

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  a_old_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> old_hit_q == ($past(
      wr_valid_q
  ) && ($past(
      wr_node_q
  ) == b_node)));

  a_done_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_overflow);

  // Port queues hold their request until taken
  a_txq0_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (txq0_valid && !txq0_ready) |=> txq0_valid && $stable(
      txq0_seq
  ) && $stable(
      txq0_req
  ));

  a_txq1_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (txq1_valid && !txq1_ready) |=> txq1_valid && $stable(
      txq1_seq
  ) && $stable(
      txq1_req
  ));

  // Requests of one node leave the table in sequence order, over both port queues. A read
  // response failed in the table carries a number that it does not use.
  logic [NumPorts-1:0] seq_taken;
  logic [SeqWidth-1:0] taken_seq[NumPorts];
  logic [IncWidth-1:0] taken_inc[NumPorts];
  tx_req_t taken_req[NumPorts];
  logic [NumNodes-1:0] node_seen_q;
  logic [SeqWidth-1:0] node_seq_q[NumNodes];
  logic [IncWidth-1:0] node_inc_q[NumNodes];

  assign taken_req[0] = txq0_req;
  assign taken_req[1] = txq1_req;
  assign taken_seq[0] = txq0_seq;
  assign taken_seq[1] = txq1_seq;
  assign taken_inc[0] = txq0_inc;
  assign taken_inc[1] = txq1_inc;

  always_comb begin
    seq_taken[0] = txq0_valid && txq0_ready;
    seq_taken[1] = txq1_valid && txq1_ready;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if ((taken_req[p].ptype == PKT_NONE) || ((taken_req[p].ptype == PKT_READ_RSP) &&
          taken_req[p].has_slot && taken_req[p].data[RspFailBit])) begin
        seq_taken[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !enable_i) begin
      node_seen_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (seq_taken[p]) begin
          node_seen_q[taken_req[p].dst] <= 1'b1;
          node_seq_q[taken_req[p].dst]  <= taken_seq[p];
          node_inc_q[taken_req[p].dst]  <= taken_inc[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_node_order
    a_node_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (seq_taken[p] && node_seen_q[taken_req[p].dst] &&
        (node_inc_q[taken_req[p].dst] == taken_inc[p])) |->
        (taken_seq[p] == node_seq_q[taken_req[p].dst] + 1'b1));
  end

  a_node_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_taken == 2'b11) |-> (taken_req[0].dst != taken_req[1].dst));

endmodule
