// Packets of the peer table sent on this port

module qtm_tx_peer
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    qtm_tx_handoff_if.dst handoff_in,
    input logic own_down_i,
    input logic link_dead_i,
    input logic offered_fails_i,
    input logic held_fails_i,
    input logic fr_behind_i,
    output logic fr_valid_o,
    output link_pkt_t fr_pkt_o,
    input logic fr_take_i,
    output logic fr_ok_o,
    output logic fr_par_o,
    output logic fr_drop_o,
    input logic fr_to_nr_i,
    input logic back_valid_i,
    input logic back_drop_i,
    input logic back_push_i,
    input logic [TxEntryWidth-1:0] back_entry_i,
    input logic peer_done_i,
    output logic held_o,
    output logic [LinkPipeCountWidth-1:0] skip_o,
    output logic pipe_valid_o,
    output logic pipe_overflow_o,
    output logic parity_err_o
);

  // Packet of the peer table, sent here. It is dropped while this port is down, so that its own
  // timer retries it, when its destination fails, here or in its own table, so that its own table
  // fails it, and when an ACK retires its entry, so that its own table frees it.
  logic fr_valid_q;
  logic fr_doom_q;
  logic fr_par_q;
  link_pkt_t fr_pkt_q;
  logic fr_drop;
  logic fr_retired;
  logic [TxEntries-1:0] peer_retired;

  assign peer_retired = handoff_in.acked | handoff_in.failed;
  assign fr_retired = peer_retired[fr_pkt_q.entry];

  // A drop waits one cycle behind a peer response scheduled from the response register, which
  // takes the one report back to the peer table in that cycle.
  assign fr_drop = fr_valid_q && (own_down_i || link_dead_i || fr_doom_q || fr_retired) &&
      !back_push_i;
  assign handoff_in.ready = rst_ni && (!fr_valid_q || fr_take_i || fr_drop || fr_to_nr_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fr_valid_q <= 1'b0;
      fr_doom_q  <= 1'b0;
      fr_par_q   <= 1'b0;
      fr_pkt_q   <= '0;
    end else if (handoff_in.valid && handoff_in.ready) begin
      fr_valid_q <= 1'b1;
      fr_doom_q  <= offered_fails_i;
      fr_par_q   <= handoff_in.par;
      fr_pkt_q   <= handoff_in.pkt;
    end else if (fr_take_i || fr_drop || fr_to_nr_i) begin
      fr_valid_q <= 1'b0;
      fr_doom_q  <= 1'b0;
    end else if (fr_valid_q && held_fails_i) begin
      fr_doom_q <= 1'b1;
    end
  end

  // A response with a payload leaves through the response register
  assign fr_valid_o = fr_valid_q && !own_down_i && !link_dead_i && !fr_doom_q && !fr_retired &&
      !fr_pkt_q.has_slot && !fr_behind_i;
  assign fr_ok_o = !link_dead_i && !fr_doom_q && !fr_retired;
  assign fr_par_o = fr_par_q;
  assign fr_drop_o = fr_drop;
  assign fr_pkt_o = fr_pkt_q;
  assign held_o = fr_valid_q;

  // Track packets of the peer table on this link until their last beat, as for own packets
  logic peer_pipe_valid;
  logic peer_done_pop;
  logic peer_down_pop;
  logic [TxEntryWidth-1:0] peer_pipe_head;
  logic [LinkPipeCountWidth-1:0] peer_pipe_count;
  logic peer_pipe_parity_err;
  logic [LinkPipeCountWidth-1:0] peer_skip_q;

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (LinkPipeDepth),
      .Writes(1)
  ) u_peer_pipe_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(fr_take_i || back_push_i),
      .data_i(back_push_i ? back_entry_i : fr_pkt_q.entry),
      .valid_o(peer_pipe_valid),
      .pop_i(peer_done_pop || peer_down_pop),
      .data_o(peer_pipe_head),
      .count_o(peer_pipe_count),
      .overflow_o(pipe_overflow_o),
      .parity_err_o(peer_pipe_parity_err)
  );

  assign peer_done_pop = peer_done_i && (peer_skip_q == '0);
  assign peer_down_pop = peer_pipe_valid && !peer_done_pop && (own_down_i || link_dead_i);

  // Report scheduled, dropped and finished packets back to the peer table
  logic sent_back_q;
  logic sent_back_drop_q;
  logic [TxEntryWidth-1:0] sent_back_entry_q;
  logic done_back_q;
  logic [TxEntryWidth-1:0] done_back_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      peer_skip_q <= '0;
      sent_back_q <= 1'b0;
      sent_back_drop_q <= 1'b0;
      sent_back_entry_q <= '0;
      done_back_q <= 1'b0;
      done_back_entry_q <= '0;
    end else begin
      peer_skip_q <= peer_skip_q - LinkPipeCountWidth'(peer_done_i && (peer_skip_q != '0)) +
          LinkPipeCountWidth'(peer_down_pop);
      sent_back_q <= fr_take_i || fr_drop || back_valid_i;
      sent_back_drop_q <= fr_drop || (back_valid_i && back_drop_i);
      if (back_valid_i) begin
        sent_back_entry_q <= back_entry_i;
      end else if (fr_take_i || fr_drop) begin
        sent_back_entry_q <= fr_pkt_q.entry;
      end
      done_back_q <= peer_done_pop || peer_down_pop;
      if (peer_done_pop || peer_down_pop) begin
        done_back_entry_q <= peer_pipe_head;
      end
    end
  end

  assign handoff_in.sent_valid = sent_back_q;
  assign handoff_in.sent_entry = sent_back_entry_q;
  assign handoff_in.sent_drop = sent_back_drop_q;
  assign handoff_in.done_valid = done_back_q;
  assign handoff_in.done_entry = done_back_entry_q;

  assign skip_o = peer_skip_q;
  assign pipe_valid_o = peer_pipe_valid;
  assign parity_err_o = (fr_valid_q && (pkt_parity(fr_pkt_q) != fr_par_q)) || peer_pipe_parity_err;

  logic unused;
  assign unused = ^peer_pipe_count;

endmodule
