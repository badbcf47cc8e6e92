// Read comparator assertions

module qtm_read_cmp_checker
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic [NumSlices-1:0] live,
    input logic [NumSlices-1:0] held,
    input logic [NumSlices-1:0] buf_fire,
    input logic [NumSlices-1:0] buf_write,
    input logic [NumSlices-1:0] promote,
    input logic [NumSlices-1:0][SlotWidth-1:0] word_slot,
    input logic [NumSlices-1:0][WordCountWidth-1:0] word_position,
    input logic [NumSlices-1:0][WordCountWidth-1:0] head_stored,
    input logic go,
    input logic verdict_replay,
    // Only the action bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t decision_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumSlots-1:0] open_mask,
    input logic open_valid,
    input logic [SlotWidth-1:0] open_slot,
    input logic replay_take,
    input logic [SlotWidth-1:0] alloc_slot,
    input logic lend_take,
    input logic [SlotWidth-1:0] lend_pick,
    input logic [NumSlots-1:0] holding,
    input logic rsp_valid,
    input logic rsp_ready,
    input tx_req_t rsp_req,
    input logic rsp_port,
    input logic refetch_valid,
    input logic refetch_ready,
    input inb_op_t refetch_op,
    input logic [NumSlices-1:0] ar_valid,
    input logic [NumSlices-1:0] ar_ready,
    input logic [NumSlices-1:0][MemAddrWidth-1:0] ar_addr,
    input logic [NumSlices-1:0][7:0] ar_len,
    input logic [NumSlices-1:0] fetch_ready,
    input logic [NumSlices-1:0] fetch_busy,
    input logic [NumSlices-1:0] flush,
    input logic [NumSlices-1:0] r_flush
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold each request until it is taken
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_req
  ) && $stable(
      rsp_port
  ));

  a_rsp_read_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid |-> (rsp_req.ptype == PKT_READ_RSP) && rsp_req.has_slot);

  a_refetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && refetch_valid && !refetch_ready |=> refetch_valid && $stable(
      refetch_op
  ));

  a_refetch_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refetch_valid |-> (refetch_op.kind == INB_READ) && refetch_op.has_slot);

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    a_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || halt_i || !live[s])
                     rst_ni && ar_valid[s] && !ar_ready[s] |=> !live[s] || halt_i ||
                     (ar_valid[s] && $stable(
        ar_addr[s]
    ) && $stable(
        ar_len[s]
    )));

    // Never cross a 4 KB boundary of the slice address
    a_ar_page :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ar_valid[s] |-> (13'(ar_addr[s][11:0]) + 13'({ar_len[s], 5'b00000})) < 13'h1000);

    // Compare only stored words, and write only the next one
    a_read_stored :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     buf_fire[s] && !buf_write[s] && live[s] |-> word_position[s] < head_stored[s]);

    a_write_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     buf_fire[s] && buf_write[s] && live[s] |-> word_position[s] == head_stored[s]);

    // A slice that has left only finishes the request that waited for its bank
    a_not_live_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && !live[s] && !held[s] && $past(
        rst_ni
    ) |-> !buf_fire[s] && !fetch_busy[s] && fetch_ready[s]);

    a_gone_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rst_ni && !live[s] && !held[s] |=> !held[s]);

    // R ready follows its own copy of the flush flag
    a_flush_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_flush[s] == flush[s]);

    c_promote :
    cover property (@(posedge clk_i) disable iff (!rst_ni) promote[s] && buf_fire[s]);

    for (genvar t = s + 1; t < NumSlices; t++) begin : g_pair
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(buf_fire[s] && buf_write[s] && buf_fire[t] && buf_write[t] &&
                         (word_slot[s] == word_slot[t])));
    end
  end

  // One outcome per verdict; replays never vote out or halt
  a_verdict_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {decision_a.send, decision_a.refetch, decision_a.error, decision_a.halt}
  ));

  a_verdict_only_on_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !go |-> (decision_a == '0));

  a_replay_gentle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   go && verdict_replay |-> (decision_a.voteout == '0) && !decision_a.halt);

  a_first_fetch_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   go && !verdict_replay |-> !decision_a.error);

  // Slots are opened only when free
  a_open_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_valid |-> !open_mask[open_slot]);

  a_replay_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_take |-> !open_mask[alloc_slot] &&
                   !(open_valid && (open_slot == alloc_slot)));

  // A replay borrows only the slot of a decided response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lend_take |-> open_mask[lend_pick] && !holding[lend_pick])
  else $error("%m: a replay borrowed slot %0d, which is not decided", lend_pick);

  c_refetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && decision_a.refetch);

  c_voteout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && (decision_a.voteout != '0));

endmodule
