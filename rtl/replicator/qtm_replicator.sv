// Inbound replicator

module qtm_replicator
  import qtm_pkg::*;
  import qtm_repl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable bit is used here
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic halt_i,
    qtm_inb_op_if.dst refetch_op,
    qtm_inb_op_if.dst acc_op,
    qtm_buf_if.client buf_port,
    qtm_slot_if.client slot,
    qtm_memw_if.mgr memw0,
    qtm_memw_if.mgr memw1,
    qtm_memw_if.mgr memw2,
    qtm_rdval_if.src rdval0,
    qtm_rdval_if.src rdval1,
    qtm_rdval_if.src rdval2,
    qtm_fetch_if.src fetch0,
    qtm_fetch_if.src fetch1,
    qtm_fetch_if.src fetch2,
    qtm_ring_if.src ring,
    output logic [NumSlices-1:0] join_start_o,
    output logic [RingIndexWidth-1:0] join_ring_skip_o,
    output logic [NumSlices-1:0] join_started_o,
    qtm_member_if.view member,
    qtm_voteout_if.src voteout,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  localparam int unsigned IndexWidth = PtrWidth - 1;
  localparam int unsigned PageBeats = 128;
  localparam int unsigned PageBeatBits = $clog2(PageBeats);
  localparam logic [LenWidth:0] MaxLen = (LenWidth + 1)'(MaxPayloadBytes);

  typedef logic [PtrWidth-1:0] ptr_t;

  logic [NumSlices-1:0] active;
  logic [NumSlices-1:0] joined_q;
  logic join_wait;

  assign active = member.live | (joined_q & member.joining);

  // Take no read value or accepted op while a joining writer waits for its start, so that no
  // ring entry is staged when it starts. Repeated fetches still go in.
  assign join_wait = (member.joining & ~joined_q) != '0;

  // ---------------------------------------------------------------------------
  // Merge the producers: repeated fetches, then the ordered stream of read values and acceptance
  // ---------------------------------------------------------------------------

  ptr_t head_q;
  ptr_t tail_q;
  ptr_t occupancy;
  logic [DataPtrWidth-1:0] data_head_q;
  logic [DataPtrWidth-1:0] data_tail_q;
  logic [DataPtrWidth-1:0] data_occupancy;
  logic room;
  logic data_room;
  logic take_refetch;
  logic take_acc;
  logic take_any;
  inb_op_t in_op;

  logic stage_valid_q;
  entry_ctl_t stage_ctl_q;
  logic [MemAddrWidth-1:0] stage_addr_q;
  entry_data_t stage_data_q;
  logic stage_bad_q;

  entry_ctl_t in_ctl;
  logic in_bad;
  logic [LenWidth:0] byte_end;
  logic [LenWidth:0] beat_total;
  logic [PageBeatBits:0] page_room;

  // No entry is held in reserve: ops retire without waiting for any verdict, so a full queue
  // always drains, and a repeated fetch goes first
  assign occupancy = tail_q - head_q + ptr_t'(stage_valid_q);
  assign room = occupancy != ptr_t'(QueueDepth);
  assign data_occupancy = data_tail_q - data_head_q +
      DataPtrWidth'(stage_valid_q && stage_ctl_q.has_data);
  assign data_room = data_occupancy < DataPtrWidth'(DataDepth);

  assign refetch_op.ready = rst_ni && room;
  assign acc_op.ready = rst_ni && room && data_room && !refetch_op.valid && !join_wait;
  assign take_refetch = refetch_op.valid && refetch_op.ready;
  assign take_acc = acc_op.valid && acc_op.ready;
  assign take_any = take_refetch || take_acc;

  always_comb begin
    if (take_refetch) begin
      in_op = refetch_op.op;
    end else begin
      in_op = acc_op.op;
    end
  end

  // Work out beats and the 4 KB split once, on entry
  assign byte_end = (LenWidth + 1)'(in_op.addr[ByteIndexWidth-1:0]) + (LenWidth + 1)'(in_op.len);
  assign beat_total = (byte_end + (LenWidth + 1)'(MemStrbWidth - 1)) >> ByteIndexWidth;
  assign page_room = (PageBeatBits + 1)'(PageBeats) -
      (PageBeatBits + 1)'(in_op.addr[ByteIndexWidth+:PageBeatBits]);

  always_comb begin
    in_ctl.kind = in_op.kind;
    in_ctl.has_slot = in_op.has_slot;
    in_ctl.slot = in_op.slot;
    in_ctl.len = in_op.len;
    in_ctl.words = BeatCountWidth'(((LenWidth + 1)'(in_op.len) + (LenWidth + 1)'(MemStrbWidth - 1)) >>
                                   ByteIndexWidth);
    in_ctl.beats = BeatCountWidth'(beat_total);
    in_ctl.split = beat_total > (LenWidth + 1)'(page_room);
    in_ctl.first_beats = in_ctl.split ? BeatCountWidth'(page_room) : BeatCountWidth'(beat_total);
    in_ctl.end_byte = byte_end[ByteIndexWidth-1:0];
    in_ctl.has_data = (in_op.kind != INB_READ) && !in_op.has_slot;
    in_ctl.data_index = '0;
    // Hand a read only to the slices live when it is taken, as the comparator records them
    in_ctl.fetchers = member.live;
  end

  // Flag an op this unit cannot carry out
  always_comb begin
    in_bad = 1'b0;
    case (in_op.kind)
      INB_RDVAL: in_bad = 1'b0;
      INB_READ: begin
        in_bad = (in_op.len == '0) || ((LenWidth + 1)'(in_op.len) > MaxLen) || !in_op.has_slot;
      end
      INB_WRITE, INB_IRQ, INB_REFLECT, INB_EVENT: begin
        in_bad = (in_op.len == '0) || ((LenWidth + 1)'(in_op.len) > MaxLen) ||
            (!in_op.has_slot && (in_op.len > LenWidth'(ShortBytes)));
      end
      default:   in_bad = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= take_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_any) begin
      stage_ctl_q  <= in_ctl;
      stage_addr_q <= in_op.addr;
      stage_data_q <= {in_op.data, in_op.err};
      stage_bad_q  <= in_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Op queue with parity per field group, and the data words of the entries that have one
  // ---------------------------------------------------------------------------

  // Ring entries written before each entry, modulo the queue size, so that a joining slice can
  // tell how many of the ring entries ahead of its start it skips
  typedef logic [PtrWidth-1:0] ring_ord_t;

  ring_ord_t ring_count_q;
  ring_ord_t ring_ord_mem[QueueDepth];
  logic ring_ord_par_mem[QueueDepth];
  logic stage_ring;

  assign stage_ring = stage_ctl_q.kind inside {INB_IRQ, INB_EVENT};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_count_q <= '0;
    end else if (stage_valid_q && stage_ring) begin
      ring_count_q <= ring_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      ring_ord_mem[tail_q[IndexWidth-1:0]] <= ring_count_q;
      ring_ord_par_mem[tail_q[IndexWidth-1:0]] <= ^ring_count_q;
    end
  end

  entry_ctl_t ctl_mem[QueueDepth];
  logic [MemAddrWidth-1:0] addr_mem[QueueDepth];
  logic [1:0] parity_mem[QueueDepth];
  entry_data_t data_mem[DataDepth];
  logic data_parity_mem[DataDepth];
  entry_ctl_t stage_entry;

  always_comb begin
    stage_entry = stage_ctl_q;
    stage_entry.data_index = data_tail_q[DataIndexWidth-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      ctl_mem[tail_q[IndexWidth-1:0]] <= stage_entry;
      addr_mem[tail_q[IndexWidth-1:0]] <= stage_addr_q;
      parity_mem[tail_q[IndexWidth-1:0]] <= {^stage_addr_q, ^stage_entry};
    end
    if (stage_valid_q && stage_ctl_q.has_data) begin
      data_mem[data_tail_q[DataIndexWidth-1:0]] <= stage_data_q;
      data_parity_mem[data_tail_q[DataIndexWidth-1:0]] <= ^stage_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Writers
  // ---------------------------------------------------------------------------

  ptr_t [NumSlices-1:0] fetch_ptr;
  ptr_t [NumSlices-1:0] aw_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bound checker reads the data walkers' state
  ptr_t [NumSlices-1:0] w_ptr;
  logic [NumSlices-1:0] w_plan_valid;
  beat_plan_t [NumSlices-1:0] w_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  ptr_t [NumSlices-1:0] done_ptr;
  ptr_t [NumSlices-1:0] begun_ptr;
  ptr_t [NumSlices-1:0] start_ptr;
  logic [NumSlices-1:0] fetch_req;
  logic [NumSlices-1:0][BufAddrWidth-1:0] fetch_addr;
  logic [NumSlices-1:0] fetch_take;
  logic [NumSlices-1:0] word_push;
  logic [NumSlices-1:0] writer_fault;
  logic [NumSlices-1:0] writer_par_err;
  logic [NumSlices-1:0] entry_parity_err;
  logic [NumSlices-1:0] read_valid;
  logic [NumSlices-1:0] read_ready;
  logic [NumSlices-1:0] read_busy;
  logic [NumSlices-1:0][SlotWidth-1:0] read_slot;
  logic [NumSlices-1:0][MemAddrWidth-1:0] read_addr;
  logic [NumSlices-1:0][LenWidth-1:0] read_len;
  logic [NumSlices-1:0] ring_done;

  logic [NumSlices-1:0] aw_valid;
  logic [NumSlices-1:0] aw_ready;
  logic [NumSlices-1:0][MemAddrWidth-1:0] aw_addr;
  logic [NumSlices-1:0][7:0] aw_len;
  logic [NumSlices-1:0] w_valid;
  logic [NumSlices-1:0] w_ready;
  logic [NumSlices-1:0][MemDataWidth-1:0] w_data;
  logic [NumSlices-1:0][MemStrbWidth-1:0] w_strb;
  logic [NumSlices-1:0] w_last;
  logic [NumSlices-1:0] b_valid;
  logic [NumSlices-1:0] b_ready;
  logic [NumSlices-1:0] rv_valid;
  logic [NumSlices-1:0] rv_ready;
  logic [NumSlices-1:0][PioDataWidth-1:0] rv_data;
  logic [NumSlices-1:0] rv_err;

  for (genvar s = 0; s < NumSlices; s++) begin : g_writer
    entry_ctl_t fetch_ctl;
    entry_ctl_t aw_ctl;
    logic [MemAddrWidth-1:0] aw_addr_entry;
    logic [DataIndexWidth-1:0] data_index;
    logic data_used;
    entry_data_t data_entry;
    logic fetch_par;
    logic [1:0] aw_par;
    logic data_par;
    logic parity_err_q;

    // Read the entries at this writer's pointers, the data walker works from its own queue
    assign fetch_ctl = ctl_mem[fetch_ptr[s][IndexWidth-1:0]];
    assign aw_ctl = ctl_mem[aw_ptr[s][IndexWidth-1:0]];
    assign aw_addr_entry = addr_mem[aw_ptr[s][IndexWidth-1:0]];
    assign data_entry = data_mem[data_index];
    assign data_par = data_parity_mem[data_index];
    assign fetch_par = parity_mem[fetch_ptr[s][IndexWidth-1:0]][0];
    assign aw_par = parity_mem[aw_ptr[s][IndexWidth-1:0]];

    // Check each entry as it is used, one cycle later
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        parity_err_q <= 1'b0;
      end else begin
        parity_err_q <= active[s] && (
            ((fetch_ptr[s] != tail_q) && ((^fetch_ctl) != fetch_par)) ||
            ((aw_ptr[s] != tail_q) && (((^aw_ctl) != aw_par[0]) || ((^aw_addr_entry) != aw_par[1]))) ||
            (data_used && ((^data_entry) != data_par)));
      end
    end
    assign entry_parity_err[s] = parity_err_q;

    qtm_repl_writer u_writer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .active_i       (active[s]),
        .joining_i      (member.joining[s]),
        .halt_i         (halt_i),
        .enable_i       (cfg_i.enable),
        .tail_i         (tail_q),
        .start_ptr_i    (start_ptr[s]),
        .begun_ptr_o    (begun_ptr[s]),
        .fetch_ptr_o    (fetch_ptr[s]),
        .fetch_ctl_i    (fetch_ctl),
        .aw_ptr_o       (aw_ptr[s]),
        .aw_ctl_i       (aw_ctl),
        .aw_addr_i      (aw_addr_entry),
        .aw_fetcher_i   (aw_ctl.fetchers[s]),
        .w_ptr_o        (w_ptr[s]),
        .data_index_o   (data_index),
        .data_used_o    (data_used),
        .data_i         (data_entry),
        .w_plan_valid_o (w_plan_valid[s]),
        .w_plan_o       (w_plan[s]),
        .done_ptr_o     (done_ptr[s]),
        .fetch_req_o    (fetch_req[s]),
        .fetch_addr_o   (fetch_addr[s]),
        .fetch_take_i   (fetch_take[s]),
        .word_push_i    (word_push[s]),
        .word_data_i    (buf_port.rsp_rdata),
        .word_par_i     (buf_port.rsp_rpar),
        .read_valid_o   (read_valid[s]),
        .read_ready_i   (read_ready[s]),
        .read_busy_i    (read_busy[s]),
        .read_slot_o    (read_slot[s]),
        .read_addr_o    (read_addr[s]),
        .read_len_o     (read_len[s]),
        .memw_aw_valid_o(aw_valid[s]),
        .memw_aw_ready_i(aw_ready[s]),
        .memw_aw_addr_o (aw_addr[s]),
        .memw_aw_len_o  (aw_len[s]),
        .memw_w_valid_o (w_valid[s]),
        .memw_w_ready_i (w_ready[s]),
        .memw_w_data_o  (w_data[s]),
        .memw_w_strb_o  (w_strb[s]),
        .memw_w_last_o  (w_last[s]),
        .memw_b_valid_i (b_valid[s]),
        .memw_b_ready_o (b_ready[s]),
        .rdval_valid_o  (rv_valid[s]),
        .rdval_ready_i  (rv_ready[s]),
        .rdval_data_o   (rv_data[s]),
        .rdval_err_o    (rv_err[s]),
        .ring_done_o    (ring_done[s]),
        .par_err_o      (writer_par_err[s]),
        .fault_o        (writer_fault[s])
    );
  end

  // Slice interfaces
  assign memw0.aw_valid = aw_valid[0];
  assign memw0.aw_addr = aw_addr[0];
  assign memw0.aw_len = aw_len[0];
  assign memw0.w_valid = w_valid[0];
  assign memw0.w_data = w_data[0];
  assign memw0.w_strb = w_strb[0];
  assign memw0.w_last = w_last[0];
  assign memw0.b_ready = b_ready[0];
  assign aw_ready[0] = memw0.aw_ready;
  assign w_ready[0] = memw0.w_ready;
  assign b_valid[0] = memw0.b_valid;

  assign memw1.aw_valid = aw_valid[1];
  assign memw1.aw_addr = aw_addr[1];
  assign memw1.aw_len = aw_len[1];
  assign memw1.w_valid = w_valid[1];
  assign memw1.w_data = w_data[1];
  assign memw1.w_strb = w_strb[1];
  assign memw1.w_last = w_last[1];
  assign memw1.b_ready = b_ready[1];
  assign aw_ready[1] = memw1.aw_ready;
  assign w_ready[1] = memw1.w_ready;
  assign b_valid[1] = memw1.b_valid;

  assign memw2.aw_valid = aw_valid[2];
  assign memw2.aw_addr = aw_addr[2];
  assign memw2.aw_len = aw_len[2];
  assign memw2.w_valid = w_valid[2];
  assign memw2.w_data = w_data[2];
  assign memw2.w_strb = w_strb[2];
  assign memw2.w_last = w_last[2];
  assign memw2.b_ready = b_ready[2];
  assign aw_ready[2] = memw2.aw_ready;
  assign w_ready[2] = memw2.w_ready;
  assign b_valid[2] = memw2.b_valid;

  assign rdval0.valid = rv_valid[0];
  assign rdval0.data = rv_data[0];
  assign rdval0.err = rv_err[0];
  assign rv_ready[0] = rdval0.ready;
  assign rdval1.valid = rv_valid[1];
  assign rdval1.data = rv_data[1];
  assign rdval1.err = rv_err[1];
  assign rv_ready[1] = rdval1.ready;
  assign rdval2.valid = rv_valid[2];
  assign rdval2.data = rv_data[2];
  assign rdval2.err = rv_err[2];
  assign rv_ready[2] = rdval2.ready;

  assign fetch0.valid = read_valid[0];
  assign fetch0.slot = read_slot[0];
  assign fetch0.addr = read_addr[0];
  assign fetch0.len = read_len[0];
  assign read_ready[0] = fetch0.ready;
  assign read_busy[0] = fetch0.busy;
  assign fetch1.valid = read_valid[1];
  assign fetch1.slot = read_slot[1];
  assign fetch1.addr = read_addr[1];
  assign fetch1.len = read_len[1];
  assign read_ready[1] = fetch1.ready;
  assign read_busy[1] = fetch1.busy;
  assign fetch2.valid = read_valid[2];
  assign fetch2.slot = read_slot[2];
  assign fetch2.addr = read_addr[2];
  assign fetch2.len = read_len[2];
  assign read_ready[2] = fetch2.ready;
  assign read_busy[2] = fetch2.busy;

  // Ring entries completed per slice
  logic [NumSlices-1:0] ring_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_done_q <= '0;
    end else begin
      ring_done_q <= ring_done;
    end
  end

  assign ring.done = ring_done_q;

  // ---------------------------------------------------------------------------
  // Joins: the writer starts at the first op no live writer has begun, in a cycle with no ring
  // entry staged, and the join has started once the head reaches that op
  // ---------------------------------------------------------------------------

  logic [NumSlices-1:0] join_begin;
  logic [NumSlices-1:0] started_q;
  ptr_t [NumSlices-1:0] join_ptr_q;
  ptr_t begun_reach;
  ptr_t join_point;
  ring_ord_t join_point_ord;
  logic join_point_par;
  logic join_ord_err_q;

  // Find the first op that no live writer has begun
  always_comb begin
    begun_reach = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (member.live[s] && (ptr_t'(begun_ptr[s] - head_q) > begun_reach)) begin
        begun_reach = ptr_t'(begun_ptr[s] - head_q);
      end
    end
  end

  assign join_point = head_q + begun_reach;
  assign join_point_ord = ring_ord_mem[join_point[IndexWidth-1:0]];
  assign join_point_par = ring_ord_par_mem[join_point[IndexWidth-1:0]];

  // The joining writer starts there, the others keep following the tail
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      start_ptr[s] = join_begin[s] ? join_point : tail_q;
    end
  end

  // Ring entries from the start point to the tail reach the joining slice through its writer
  assign join_ring_skip_o = (join_point == tail_q) ? '0 :
      RingIndexWidth'(ptr_t'(ring_count_q - join_point_ord));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      join_ord_err_q <= 1'b0;
    end else begin
      join_ord_err_q <= (join_begin != '0) && (join_point != tail_q) &&
          ((^join_point_ord) != join_point_par);
    end
  end

  assign join_begin = member.joining & ~joined_q & {NumSlices{!(stage_valid_q && stage_ring) &&
      !halt_i}};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      joined_q  <= '0;
      started_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (!member.joining[s]) begin
          joined_q[s]  <= 1'b0;
          started_q[s] <= 1'b0;
        end else begin
          if (join_begin[s]) begin
            joined_q[s] <= 1'b1;
          end
          if (joined_q[s] && (head_q == join_ptr_q[s])) begin
            started_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (join_begin[s]) begin
        join_ptr_q[s] <= join_point;
      end
    end
  end

  assign join_start_o   = join_begin;
  assign join_started_o = started_q;

  // ---------------------------------------------------------------------------
  // Buffer reads, one request serves every writer that wants the same word
  // ---------------------------------------------------------------------------

  logic [NumSlices-1:0] arb_req;
  logic [NumSlices-1:0] grant;
  logic [BufAddrWidth-1:0] granted_addr;
  logic [NumSlices-1:0] share;
  logic fetch_fire;
  logic fetch_wait;
  logic hold_q;
  logic [NumSlices-1:0] hold_grant_q;
  logic [BufAddrWidth-1:0] hold_addr_q;
  logic [BufReadLatency-1:0][NumSlices-1:0] mask_pipe_q;
  logic [BufReadLatency-1:0] valid_pipe_q;
  logic rsp_unexpected;

  // Offer the arbiter only the held grant while a request waits, so priority still rotates past
  // the writer that was chosen
  assign arb_req = hold_q ? hold_grant_q : fetch_req;

  qtm_rr_arb #(
      .Num(NumSlices)
  ) u_fetch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(fetch_fire),
      .gnt_o    (grant)
  );

  // Keep a waiting word even if its writer leaves, since the buffer takes no withdrawal
  always_comb begin
    granted_addr = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      granted_addr |= grant[s] ? fetch_addr[s] : '0;
    end
    if (hold_q) begin
      granted_addr = hold_addr_q;
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      share[s] = fetch_req[s] && (fetch_addr[s] == granted_addr);
    end
  end

  // Hold the request until the buffer grants it
  assign fetch_wait = buf_port.req_valid && !buf_port.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_grant_q <= '0;
    end else begin
      hold_q <= fetch_wait;
      if (fetch_wait) begin
        hold_grant_q <= grant;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_wait) begin
      hold_addr_q <= granted_addr;
    end
  end

  assign buf_port.req_valid = rst_ni && (hold_q || (fetch_req != '0));
  assign buf_port.req_write = 1'b0;
  assign buf_port.req_addr = granted_addr;
  assign buf_port.req_wdata = '0;
  assign buf_port.req_wpar = '0;
  assign fetch_fire = buf_port.req_valid && buf_port.req_ready;
  assign fetch_take = fetch_fire ? share : '0;

  // Track which writers wait for each word in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_pipe_q  <= '0;
      valid_pipe_q <= '0;
    end else begin
      mask_pipe_q[0]  <= fetch_take;
      valid_pipe_q[0] <= fetch_fire;
      for (int unsigned i = 1; i < BufReadLatency; i++) begin
        mask_pipe_q[i]  <= mask_pipe_q[i-1] & active;
        valid_pipe_q[i] <= valid_pipe_q[i-1];
      end
    end
  end

  assign word_push = buf_port.rsp_valid ? (mask_pipe_q[BufReadLatency-1] & active) : '0;
  assign rsp_unexpected = buf_port.rsp_valid != valid_pipe_q[BufReadLatency-1];

  // ---------------------------------------------------------------------------
  // Retire the head once every live slice has completed it
  // ---------------------------------------------------------------------------

  logic retire;
  logic free_valid_q;
  logic [SlotWidth-1:0] free_slot_q;
  inb_kind_e head_kind;
  logic head_has_slot;
  logic head_has_data;
  logic [SlotWidth-1:0] head_slot;

  assign head_kind = ctl_mem[head_q[IndexWidth-1:0]].kind;
  assign head_has_slot = ctl_mem[head_q[IndexWidth-1:0]].has_slot;
  assign head_has_data = ctl_mem[head_q[IndexWidth-1:0]].has_data;
  assign head_slot = ctl_mem[head_q[IndexWidth-1:0]].slot;

  always_comb begin
    retire = (head_q != tail_q);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (active[s] && (done_ptr[s] == head_q)) begin
        retire = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      data_head_q <= '0;
      data_tail_q <= '0;
      free_valid_q <= 1'b0;
      free_slot_q <= '0;
    end else begin
      if (stage_valid_q) begin
        tail_q <= tail_q + 1'b1;
      end
      if (stage_valid_q && stage_ctl_q.has_data) begin
        data_tail_q <= data_tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
      if (retire && head_has_data) begin
        data_head_q <= data_head_q + 1'b1;
      end

      // A read's slot belongs to the comparator
      free_valid_q <= retire && head_has_slot && (head_kind != INB_READ);
      free_slot_q  <= head_slot;
    end
  end

  assign slot.alloc_ready = 1'b0;
  assign slot.free_valid  = free_valid_q;
  assign slot.free_slot   = free_slot_q;

  // ---------------------------------------------------------------------------
  // Faults, events and vote-outs
  // ---------------------------------------------------------------------------

  logic logic_fault;
  logic fault;
  logic fault_q;
  evt_t evt_q;

  assign logic_fault = (entry_parity_err != '0) || (writer_fault != '0) || rsp_unexpected ||
      (stage_valid_q && stage_bad_q) || join_ord_err_q;
  assign fault = logic_fault || (writer_par_err != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
      evt_q   <= '0;
    end else begin
      fault_q <= fault;
      evt_q   <= '0;
      if (fault && !fault_q) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_PARITY_FATAL;
        evt_q.info  <= 24'({writer_par_err, entry_parity_err});
      end
    end
  end

  assign evt.evt = evt_q;
  assign check.fatal = fault_q;
  assign check.rails = '{default: 2'b01};

  // Slice timeouts and error responses are voted out by the slice ports
  assign voteout.req = '0;
  assign voteout.reason = '{default: VO_MEM_TIMEOUT};
  assign voteout.halt = 1'b0;

  // The buffer reports its own ECC errors, and the slice ports vote out on error responses
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *) logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{memw0.b_err, memw1.b_err, memw2.b_err, buf_port.rsp_corrected, buf_port.rsp_uncorrectable,
                        slot.alloc_valid, slot.alloc_slot, member.probation};

endmodule
