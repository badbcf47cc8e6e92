// Action on an expired entry

module qtm_tx_action
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] same_port_retries_i,
    input logic [3:0] other_port_retries_i,
    input logic own_down_i,
    input logic room_i,
    input logic [TxEntries-1:0] ack_ahead_i,
    input logic ho_busy_i,
    input logic rt_busy_i,

    // Heads of the retry and resend queues
    input logic retry_valid_i,
    input logic [TxEntryWidth-1:0] retry_head_i,
    input logic head_blocked_i,
    output logic retry_pop_o,
    input logic resend_valid_i,
    input logic [TxEntryWidth-1:0] resend_head_i,
    output logic resend_pop_o,
    output logic pop_o,
    output logic [TxEntryWidth-1:0] pop_entry_o,

    // Read response state of the entry in the stage
    input  logic rsp_i,
    input  logic hold_i,
    input  logic done_i,
    input  logic peer_i,
    input  logic rq_busy_i,
    input  logic moved_onlink_i,
    input  logic requeue_ready_i,
    output logic requeue_o,

    // Entry fields
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic [SeqWidth-1:0] ent_seq_i[TxEntries],
    input logic [IncWidth-1:0] ent_inc_i[TxEntries],
    input logic ent_acked_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_move_i[TxEntries],
    input logic ent_sync_i[TxEntries],
    input logic ent_pio_i[TxEntries],
    input logic ent_read_i[TxEntries],
    input logic [3:0] ent_retries_i[TxEntries],
    input logic ent_other_i[TxEntries],
    input logic [TxEntries-1:0] ent_relay_i,
    input logic [TxEntries-1:0] ent_first_i,
    input pkt_type_e ptype_i,

    // Entry in the stage
    output logic valid_o,
    output logic [TxEntryWidth-1:0] entry_o,
    output logic [TxEntries-1:0] select_o,
    output logic [3:0] retries_o,
    output logic other_o,
    output logic [NodeWidth-1:0] dst_o,
    output logic [SeqWidth-1:0] seq_o,
    output logic [IncWidth-1:0] inc_o,
    output logic sync_o,
    output logic pio_o,
    output logic read_o,

    // Outcome
    output logic go_o,
    output action_e action_o,
    output logic free_o,
    output logic upd_o,
    output upd_rec_t upd_rec_o,
    output logic evt_o,
    output evt_rec_t evt_rec_o,
    output logic fail_report_o,
    output logic handoff_o,
    output logic to_other_o,
    output logic retry_load_o,
    output logic replay_o
);

  logic c1_valid_q;
  logic [TxEntryWidth-1:0] c1_entry_q;
  logic [TxEntries-1:0] c1_select_q;
  action_e c1_action;
  logic c1_go;
  logic [NodeWidth-1:0] c1_dst;
  logic [SeqWidth-1:0] c1_seq;
  logic [IncWidth-1:0] c1_inc;
  logic [3:0] c1_retries_q;
  logic c1_acked;
  logic c1_fail;
  logic c1_other_q;
  logic c1_relay_q;
  logic c1_first_q;
  logic c1_move;
  logic c1_sync;
  logic c1_pio;
  logic c1_read;
  logic c1_redirect;

  logic c1_replay;
  logic c1_resend_peer;
  logic c1_needs_ho;
  logic c1_needs_rt;
  logic pop;
  logic [TxEntryWidth-1:0] pop_entry;

  // Take replay verdicts ahead of the retries. While this port is down no action loads the
  // retry register, so the stage goes on behind a packet that waits there to be handed over.
  logic rt_blocks;

  assign rt_blocks = rt_busy_i && !own_down_i;
  assign resend_pop_o = resend_valid_i && !c1_valid_q && !rt_blocks;
  assign retry_pop_o = retry_valid_i && !c1_valid_q && !rt_blocks && !resend_valid_i &&
      !head_blocked_i;
  assign pop = resend_pop_o || retry_pop_o;
  assign pop_entry = resend_valid_i ? resend_head_i : retry_head_i;
  assign pop_o = pop;
  assign pop_entry_o = pop_entry;

  // Read the entry through a one-hot copy of its index, which saves the decode on the way to
  // the action
  always_comb begin
    c1_dst   = '0;
    c1_seq   = '0;
    c1_inc   = '0;
    c1_acked = 1'b0;
    c1_fail  = 1'b0;
    c1_move  = 1'b0;
    c1_sync  = 1'b0;
    c1_pio   = 1'b0;
    c1_read  = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (c1_select_q[i]) begin
        c1_dst   = c1_dst | ent_dst_i[i];
        c1_seq   = c1_seq | ent_seq_i[i];
        c1_inc   = c1_inc | ent_inc_i[i];
        c1_acked = c1_acked | ent_acked_i[i];
        c1_fail  = c1_fail | ent_fail_i[i];
        c1_move  = c1_move | ent_move_i[i];
        c1_sync  = c1_sync | ent_sync_i[i];
        c1_pio   = c1_pio | ent_pio_i[i];
        c1_read  = c1_read | ent_read_i[i];
      end
    end
  end

  assign c1_redirect = c1_move || own_down_i;

  always_comb begin
    if (c1_acked) begin
      c1_action = ActFree;
    end else if (c1_fail) begin
      c1_action = ActFail;
    end else if (done_i) begin
      c1_action = ActResend;
    end else if (c1_first_q) begin
      c1_action = c1_redirect ? ActRelay : ActFirst;
    end else if (c1_relay_q) begin
      c1_action = ActRelay;
    end else if (c1_other_q) begin
      c1_action = (c1_retries_q < other_port_retries_i) ? ActForeign : ActDown;
    end else if (!c1_redirect && (c1_retries_q < same_port_retries_i)) begin
      c1_action = ActRetry;
    end else if (other_port_retries_i != '0) begin
      c1_action = c1_redirect ? ActForeign : ActFailover;
    end else begin
      c1_action = ActDown;
    end
  end

  // A read response whose slot was drained is fetched again before any resend. The resend of
  // a replayed response goes to the port chosen when the replay was asked, unless this port went
  // down or the destination moved since.
  assign c1_replay = rsp_i && !hold_i && ((c1_action == ActRetry) ||
      (c1_action == ActForeign) || (c1_action == ActFailover) || (c1_action == ActRelay));
  assign c1_resend_peer = peer_i || c1_redirect;
  assign c1_needs_ho = !c1_replay && ((c1_action == ActForeign) ||
      (c1_action == ActFailover) || (c1_action == ActRelay) ||
      ((c1_action == ActResend) && c1_resend_peer));

  assign c1_needs_rt = ((c1_action == ActRetry) && !c1_replay) || (c1_action == ActFirst) ||
      ((c1_action == ActResend) && !c1_resend_peer);
  // A first send of a rebound destination goes back to the end of the retry queue while a moved
  // packet is still on this link, because that one may be older and is relayed behind it
  logic c1_relay_wait;

  assign c1_relay_wait = (c1_action == ActRelay) && c1_move && moved_onlink_i;
  assign requeue_o = c1_valid_q && c1_relay_wait && requeue_ready_i;

  // Wait a cycle while an ACK for the entry is being applied, and then act on the flags it left.
  // An ACK OK then frees the packet, and a DENIED or RESYNC fails it once, instead of racing a
  // retry, failover or failure decided on the flags of the cycle before.
  logic c1_ack_ahead;

  assign c1_ack_ahead = (ack_ahead_i & c1_select_q) != '0;
  assign c1_go = c1_valid_q && room_i && !(c1_needs_ho && ho_busy_i) &&
      !(c1_replay && rq_busy_i) && !(c1_needs_rt && rt_busy_i) && !c1_relay_wait &&
      !c1_ack_ahead;

  // Copy the retry count and the other-port and relay flags at the pop. They change only when this
  // stage acts on the entry, and the copies keep their lookup off the path to the allocation.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q   <= 1'b0;
      c1_entry_q   <= '0;
      c1_select_q  <= TxEntries'(1);
      c1_retries_q <= '0;
      c1_other_q   <= 1'b0;
      c1_relay_q   <= 1'b0;
      c1_first_q   <= 1'b0;
    end else if (pop) begin
      c1_valid_q   <= 1'b1;
      c1_entry_q   <= pop_entry;
      c1_select_q  <= TxEntries'(1) << pop_entry;
      c1_retries_q <= ent_retries_i[pop_entry];
      c1_other_q   <= ent_other_i[pop_entry];
      c1_relay_q   <= ent_relay_i[pop_entry];
      c1_first_q   <= ent_first_i[pop_entry];
    end else if (c1_go || requeue_o) begin
      c1_valid_q <= 1'b0;
    end
  end

  // Decode the action
  always_comb begin
    free_o = 1'b0;
    upd_o = 1'b0;
    upd_rec_o = '{op: NodeRebind, node: c1_dst, port: !PortIndex};
    evt_o = 1'b0;
    evt_rec_o = make_evt(EVT_RETRY, {11'd0, PortIndex, 4'd0, c1_dst});
    fail_report_o = 1'b0;
    handoff_o = 1'b0;
    to_other_o = 1'b0;
    if (c1_go) begin
      case (c1_action)
        ActFree:  free_o = 1'b1;
        ActFail: begin
          free_o = 1'b1;
          evt_o = 1'b1;
          evt_rec_o = make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, ptype_i, c1_dst});
          fail_report_o = 1'b1;
        end
        ActRetry: begin
          evt_o = 1'b1;
          to_other_o = c1_replay;
        end
        ActForeign: begin
          handoff_o = !c1_replay;
          to_other_o = 1'b1;
          upd_o = own_down_i && !c1_other_q;
          evt_o = 1'b1;
        end
        ActFailover: begin
          handoff_o = !c1_replay;
          to_other_o = 1'b1;
          upd_o = 1'b1;
          evt_o = 1'b1;
          evt_rec_o = make_evt(EVT_FAILOVER, {11'd0, PortIndex, 4'd0, c1_dst});
        end
        ActRelay: begin
          handoff_o  = !c1_replay;
          to_other_o = 1'b1;
        end
        ActResend: begin
          handoff_o  = c1_resend_peer;
          to_other_o = 1'b1;
        end
        ActFirst: to_other_o = 1'b1;
        default: begin
          free_o = 1'b1;
          upd_o = 1'b1;
          upd_rec_o.op = NodeDown;
          evt_o = 1'b1;
          evt_rec_o = make_evt(EVT_DEST_DOWN, {12'd0, 1'b0, ptype_i, c1_dst});
          fail_report_o = 1'b1;
        end
      endcase
    end
  end

  assign valid_o = c1_valid_q;
  assign entry_o = c1_entry_q;
  assign select_o = c1_select_q;
  assign retries_o = c1_retries_q;
  assign other_o = c1_other_q;
  assign dst_o = c1_dst;
  assign seq_o = c1_seq;
  assign inc_o = c1_inc;
  assign sync_o = c1_sync;
  assign pio_o = c1_pio;
  assign read_o = c1_read;
  assign go_o = c1_go;
  assign action_o = c1_action;
  assign replay_o = c1_replay;
  assign retry_load_o = c1_go && (((c1_action == ActRetry) && !c1_replay) ||
      (c1_action == ActFirst) ||
      ((c1_action == ActResend) && !c1_resend_peer));

endmodule
