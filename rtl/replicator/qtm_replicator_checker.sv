// Replicator assertions

module qtm_replicator_checker
  import qtm_pkg::*;
  import qtm_repl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic halt_i,
    input logic [NumSlices-1:0] active,
    input logic [PtrWidth-1:0] head_q,
    input logic [PtrWidth-1:0] tail_q,
    input logic room,
    input logic data_room,
    input logic take_refetch,
    input logic take_acc,
    input logic [NumSlices-1:0] read_valid,
    input logic [NumSlices-1:0] read_ready,
    input logic [NumSlices-1:0] read_busy,
    input logic [NumSlices-1:0][SlotWidth-1:0] read_slot,
    input logic [NumSlices-1:0][MemAddrWidth-1:0] read_addr,
    input logic [NumSlices-1:0][LenWidth-1:0] read_len,
    input logic [NumSlices-1:0][PtrWidth-1:0] fetch_ptr,
    input logic [NumSlices-1:0][PtrWidth-1:0] aw_ptr,
    input logic [NumSlices-1:0][PtrWidth-1:0] begun_ptr,
    input logic [NumSlices-1:0][PtrWidth-1:0] w_ptr,
    input logic [NumSlices-1:0] w_plan_valid,
    input beat_plan_t [NumSlices-1:0] w_plan,
    input entry_ctl_t ctl_mem[QueueDepth],
    input logic [MemAddrWidth-1:0] addr_mem[QueueDepth],
    input logic [NumSlices-1:0][PtrWidth-1:0] done_ptr,
    input logic [NumSlices-1:0] aw_valid,
    input logic [NumSlices-1:0] aw_ready,
    input logic [NumSlices-1:0][MemAddrWidth-1:0] aw_addr,
    input logic [NumSlices-1:0][7:0] aw_len,
    input logic [NumSlices-1:0] w_valid,
    input logic [NumSlices-1:0] w_ready,
    input logic [NumSlices-1:0][MemDataWidth-1:0] w_data,
    input logic [NumSlices-1:0][MemStrbWidth-1:0] w_strb,
    input logic [NumSlices-1:0] w_last,
    input logic [NumSlices-1:0] rv_valid,
    input logic [NumSlices-1:0] rv_ready,
    input logic [NumSlices-1:0][PioDataWidth-1:0] rv_data,
    input logic [NumSlices-1:0] rv_err,
    input logic retire,
    input logic rsp_unexpected,
    input logic logic_fault,
    input logic stage_valid_q,
    input logic stage_has_slot,
    input logic stage_is_read,
    input logic [SlotWidth-1:0] stage_slot,
    input logic free_valid_q,
    input logic [SlotWidth-1:0] free_slot_q,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic buf_req_valid,
    input logic buf_req_ready,
    input logic buf_req_write,
    input logic [BufAddrWidth-1:0] buf_req_addr,
    input logic [MemDataWidth-1:0] buf_req_wdata,
    input logic [MemStrbWidth-1:0] buf_req_wpar
);

  function automatic logic [PtrWidth-1:0] span(input logic [PtrWidth-1:0] from,
                                               input logic [PtrWidth-1:0] to);
    return to - from;
  endfunction

  // What the data walker needs of an op queue entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_plan_t plan_of(input logic [PtrWidth-1:0] position,
                                         input entry_ctl_t entry,
                                         input logic [MemAddrWidth-1:0] addr);
    beat_plan_t plan;
    plan.position = position;
    plan.has_slot = entry.has_slot;
    plan.words = entry.words;
    plan.beats = entry.beats;
    plan.first_beats = entry.first_beats;
    plan.split = entry.split;
    plan.offset = addr[ByteIndexWidth-1:0];
    plan.end_byte = entry.end_byte;
    plan.has_data = entry.has_data;
    plan.data_index = entry.data_index;
    return plan;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue bounds
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span(
      head_q, tail_q
  ) <= PtrWidth'(QueueDepth));
  a_one_producer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_refetch, take_acc}));
  a_take_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_refetch || take_acc) |-> room);

  // Repeated fetches go first, and ops without a slot need a data word
  a_refetch_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_acc |-> !take_refetch && data_room);
  a_retire_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> head_q != tail_q);
  a_buffer_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_unexpected);
  a_no_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !logic_fault);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Buffer request holds until granted
  a_buf_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && buf_req_valid && !buf_req_ready |=> buf_req_valid && $stable(
      {buf_req_write, buf_req_addr, buf_req_wdata, buf_req_wpar}
  ));

  // Track each entry's slot outside the op queue
  logic shadow_has_slot[QueueDepth];
  logic shadow_is_read[QueueDepth];
  logic [SlotWidth-1:0] shadow_slot[QueueDepth];
  logic expect_free_q;
  logic [SlotWidth-1:0] expect_slot_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      shadow_has_slot[tail_q[PtrWidth-2:0]] <= stage_has_slot;
      shadow_is_read[tail_q[PtrWidth-2:0]] <= stage_is_read;
      shadow_slot[tail_q[PtrWidth-2:0]] <= stage_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_free_q <= 1'b0;
      expect_slot_q <= '0;
    end else begin
      expect_free_q <= retire && shadow_has_slot[head_q[PtrWidth-2:0]] &&
          !shadow_is_read[head_q[PtrWidth-2:0]];
      expect_slot_q <= shadow_slot[head_q[PtrWidth-2:0]];
    end
  end

  // Free exactly the retired entry's slot, and never take one
  a_free_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_q |-> !$isunknown(
      free_slot_q
  ));
  a_free_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_q == expect_free_q);
  a_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_q |-> free_slot_q == expect_slot_q);
  a_never_take_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_valid && alloc_ready));

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    // Walkers stay in order between the head and the tail. The data walker can finish a split
    // write before its second address is offered, so it is bounded by the begun pointer.
    a_walk_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s]) span(
        head_q, done_ptr[s]
    ) <= span(
        head_q, w_ptr[s]
    ) && span(
        head_q, w_ptr[s]
    ) <= span(
        head_q, begun_ptr[s]
    ) && span(
        head_q, aw_ptr[s]
    ) <= span(
        head_q, begun_ptr[s]
    ) && span(
        head_q, begun_ptr[s]
    ) <= span(
        head_q, tail_q
    ) && span(
        head_q, fetch_ptr[s]
    ) <= span(
        head_q, tail_q
    ));

    // The data walker's plan is the write at its pointer
    a_plan_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s])
                     w_plan_valid[s] |-> (w_plan[s] == plan_of(
        w_ptr[s], ctl_mem[w_ptr[s][PtrWidth-2:0]], addr_mem[w_ptr[s][PtrWidth-2:0]]
    )) && !(ctl_mem[w_ptr[s][PtrWidth-2:0]].kind inside {INB_RDVAL, INB_READ}));

    // Handshakes hold until taken
    a_aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s])
                     rst_ni && aw_valid[s] && !aw_ready[s] |=> aw_valid[s] && $stable(
        {aw_addr[s], aw_len[s]}
    ));
    a_w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s])
                     rst_ni && w_valid[s] && !w_ready[s] |=> w_valid[s] && $stable(
        {w_data[s], w_strb[s], w_last[s]}
    ));
    a_rdval_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s] || halt_i)
                     rst_ni && rv_valid[s] && !rv_ready[s] |=> rv_valid[s] && $stable(
        {rv_data[s], rv_err[s]}
    ));

    // A read is offered until taken, and no write runs beside it
    a_read_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s] || halt_i)
                     rst_ni && read_valid[s] && !read_ready[s] |=> read_valid[s] && $stable(
        {read_slot[s], read_addr[s], read_len[s]}
    ));
    a_read_after_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_valid[s] |-> !aw_valid[s] && !w_valid[s]);
    a_no_write_beside_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !active[s])
                     read_busy[s] |-> !aw_valid[s] && !w_valid[s]);

    // A burst never crosses a 4 KB page and data beats carry a strobe
    a_page :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     aw_valid[s] |-> (aw_addr[s][4:0] == '0) &&
                     (9'(aw_addr[s][11:5]) + 9'(aw_len[s]) < 9'd128));
    a_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid[s] |-> w_strb[s] != '0);
  end

endmodule
