// Replicator writer for one slice

module qtm_repl_writer
  import qtm_pkg::*;
  import qtm_repl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic joining_i,
    input logic halt_i,
    input logic enable_i,
    input logic [PtrWidth-1:0] tail_i,
    input logic [PtrWidth-1:0] start_ptr_i,
    output logic [PtrWidth-1:0] begun_ptr_o,

    // Queue entries at the walkers' pointers
    /* verilator lint_off UNUSEDSIGNAL */
    // Each walker uses only some fields of the shared entry
    output logic [PtrWidth-1:0] fetch_ptr_o,
    input entry_ctl_t fetch_ctl_i,
    output logic [PtrWidth-1:0] aw_ptr_o,
    input entry_ctl_t aw_ctl_i,
    input logic [MemAddrWidth-1:0] aw_addr_i,
    input logic aw_fetcher_i,
    output logic [PtrWidth-1:0] w_ptr_o,
    output logic [DataIndexWidth-1:0] data_index_o,
    output logic data_used_o,
    input entry_data_t data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic w_plan_valid_o,
    output beat_plan_t w_plan_o,
    output logic [PtrWidth-1:0] done_ptr_o,

    // Buffer word fetch, shared with the other writers
    output logic fetch_req_o,
    output logic [BufAddrWidth-1:0] fetch_addr_o,
    input logic fetch_take_i,
    input logic word_push_i,
    input logic [MemDataWidth-1:0] word_data_i,
    input logic [MemStrbWidth-1:0] word_par_i,

    // Remote read handed to the comparator
    output logic                    read_valid_o,
    input  logic                    read_ready_i,
    input  logic                    read_busy_i,
    output logic [   SlotWidth-1:0] read_slot_o,
    output logic [MemAddrWidth-1:0] read_addr_o,
    output logic [    LenWidth-1:0] read_len_o,

    output logic                    memw_aw_valid_o,
    input  logic                    memw_aw_ready_i,
    output logic [MemAddrWidth-1:0] memw_aw_addr_o,
    output logic [             7:0] memw_aw_len_o,
    output logic                    memw_w_valid_o,
    input  logic                    memw_w_ready_i,
    output logic [MemDataWidth-1:0] memw_w_data_o,
    output logic [MemStrbWidth-1:0] memw_w_strb_o,
    output logic                    memw_w_last_o,
    input  logic                    memw_b_valid_i,
    output logic                    memw_b_ready_o,

    output logic                    rdval_valid_o,
    input  logic                    rdval_ready_i,
    output logic [PioDataWidth-1:0] rdval_data_o,
    output logic                    rdval_err_o,

    output logic ring_done_o,
    output logic par_err_o,
    output logic fault_o
);

  // Payload words stay in the shared buffer until the data walker is about to need them. A
  // word's place is taken for five cycles (request register, four-cycle buffer read), so five
  // places let a writer move a word every cycle and no more are needed.
  localparam int unsigned WordDepth = 5;
  localparam int unsigned WordCountWidth = $clog2(WordDepth + 1);
  // One flag per burst until its B, for the write latency of the slice memory
  localparam int unsigned BurstsOutstanding = 16;
  localparam int unsigned WordIndexBits = BeatCountWidth;
  localparam int unsigned PageBits = 12;

  logic run;
  logic clear;

  assign run   = active_i && !halt_i;
  assign clear = !active_i;

  // ---------------------------------------------------------------------------
  // Fetch walker
  // ---------------------------------------------------------------------------

  logic [PtrWidth-1:0] fetch_ptr_q;
  logic [WordIndexBits-1:0] fetch_word_q;
  logic [WordCountWidth-1:0] inflight_q;
  logic [WordCountWidth-1:0] word_count;
  logic fetch_valid_q;
  logic [BufAddrWidth-1:0] fetch_addr_q;
  logic fetch_entry_valid;
  logic fetch_skip;
  logic fetch_last_word;
  logic fetch_free;
  logic fetch_load;
  logic credit;

  logic word_in_ready;
  logic word_overflow;
  logic word_out_valid;
  logic word_pop;
  logic word_direct;
  logic word_take;
  logic word_avail;
  logic [MemDataWidth-1:0] word_head;
  logic [MemStrbWidth-1:0] word_head_par;
  logic word_parity_err;

  // The request sits in a register, so the shared arbitration starts from flops
  assign fetch_entry_valid = (fetch_ptr_q != tail_i);
  assign fetch_skip = fetch_entry_valid && (!fetch_ctl_i.has_slot ||
                                            (fetch_ctl_i.kind inside {INB_RDVAL, INB_READ}));
  assign fetch_last_word = (fetch_word_q == fetch_ctl_i.words - 1'b1);
  assign fetch_free = !fetch_valid_q || fetch_take_i;
  // A word taken in this cycle frees its place for the next request at once
  assign credit = (inflight_q + WordCountWidth'(fetch_valid_q) + word_count -
                   WordCountWidth'(word_take)) < WordCountWidth'(WordDepth);
  assign fetch_load = run && fetch_entry_valid && !fetch_skip && fetch_free && credit;
  assign fetch_req_o = fetch_valid_q && run;
  assign fetch_addr_o = fetch_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      fetch_ptr_q  <= start_ptr_i;
      fetch_word_q <= '0;
    end else if (run && fetch_skip) begin
      fetch_ptr_q <= fetch_ptr_q + 1'b1;
    end else if (fetch_load) begin
      if (fetch_last_word) begin
        fetch_ptr_q  <= fetch_ptr_q + 1'b1;
        fetch_word_q <= '0;
      end else begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      fetch_valid_q <= 1'b0;
    end else if (fetch_free) begin
      fetch_valid_q <= fetch_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_load) begin
      fetch_addr_q <= {fetch_ctl_i.slot, fetch_word_q[WordIndexWidth-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + WordCountWidth'(fetch_take_i) - WordCountWidth'(word_push_i);
    end
  end

  // Words keep the buffer's byte parity up to the write data output
  qtm_fifo #(
      .Width(MemDataWidth + MemStrbWidth),
      .Depth(WordDepth)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (word_push_i && active_i && !(word_direct && word_take)),
      .in_ready_o  (word_in_ready),
      .in_data_i   ({word_par_i, word_data_i}),
      .out_valid_o (word_out_valid),
      .out_ready_i (word_pop),
      .out_data_o  ({word_head_par, word_head}),
      .count_o     (word_count),
      .parity_err_o(word_parity_err)
  );

  // ---------------------------------------------------------------------------
  // Address walker
  // ---------------------------------------------------------------------------

  logic [PtrWidth-1:0] aw_ptr_q;
  logic aw_second_q;
  logic aw_valid_q;
  logic [MemAddrWidth-1:ByteIndexWidth] aw_addr_q;
  logic [7:0] aw_len_q;
  logic aw_free;
  logic aw_entry_valid;
  logic aw_fence;
  logic aw_load;
  logic aw_last_burst;
  logic rdval_done;
  logic read_done;
  logic step_done;
  logic write_hold;

  logic flag_in_ready;
  logic flag_out_valid;
  logic plan_in_ready;
  burst_flag_t flag_head;
  logic flag_parity_err;
  logic [$clog2(BurstsOutstanding+1)-1:0] bursts_out;

  assign aw_free = !aw_valid_q || memw_aw_ready_i;
  assign aw_entry_valid = (aw_ptr_q != tail_i) && !(aw_ctl_i.kind inside {INB_RDVAL, INB_READ});

  // No later write starts while a handed-over read still owes R beats
  assign write_hold = read_busy_i || read_done;
  assign aw_fence = ((aw_ctl_i.kind == INB_IRQ) || (aw_ctl_i.kind == INB_EVENT)) && !aw_second_q &&
      (bursts_out != '0);
  assign aw_load = run && aw_entry_valid && !aw_fence && !write_hold && aw_free && flag_in_ready &&
      (aw_second_q || plan_in_ready);
  assign aw_last_burst = aw_second_q || !aw_ctl_i.split;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      aw_ptr_q <= start_ptr_i;
      aw_second_q <= 1'b0;
    end else if (aw_load) begin
      aw_ptr_q <= aw_last_burst ? aw_ptr_q + 1'b1 : aw_ptr_q;
      aw_second_q <= !aw_last_burst;
    end else if (step_done) begin
      aw_ptr_q <= aw_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_load;
    end
  end

  // The second burst starts at the next 4 KB page
  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      if (aw_second_q) begin
        aw_addr_q <= {aw_addr_i[MemAddrWidth-1:PageBits] + 1'b1, (PageBits - ByteIndexWidth)'(0)};
        aw_len_q  <= 8'(aw_ctl_i.beats) - 8'(aw_ctl_i.first_beats) - 8'd1;
      end else begin
        aw_addr_q <= aw_addr_i[MemAddrWidth-1:ByteIndexWidth];
        aw_len_q  <= 8'(aw_ctl_i.first_beats) - 8'd1;
      end
    end
  end

  assign memw_aw_valid_o = aw_valid_q && active_i;
  assign memw_aw_addr_o  = {aw_addr_q, ByteIndexWidth'(0)};
  assign memw_aw_len_o   = aw_len_q;

  // One flag per burst marks the op's last burst, popped by its B
  burst_flag_t flag_in;

  assign flag_in.ring = aw_ctl_i.kind inside {INB_IRQ, INB_EVENT};
  assign flag_in.last = aw_last_burst;

  qtm_fifo #(
      .Width($bits(burst_flag_t)),
      .Depth(BurstsOutstanding)
  ) u_flags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (aw_load),
      .in_ready_o  (flag_in_ready),
      .in_data_i   (flag_in),
      .out_valid_o (flag_out_valid),
      .out_ready_i (memw_b_valid_i && active_i),
      .out_data_o  (flag_head),
      .count_o     (bursts_out),
      .parity_err_o(flag_parity_err)
  );

  // Hand the data walker what it needs as the write's first burst address is offered. Its beats
  // then never wait for an address to be taken, since a slice may hold AW ready until it sees
  // W valid.
  beat_plan_t plan_in;
  beat_plan_t plan;
  logic plan_valid;
  logic plan_pop;
  logic plan_parity_err;
  logic plan_order_err;
  logic [$clog2(PlanDepth+1)-1:0] plan_count;
  logic [PtrWidth-1:0] begun_ptr;

  always_comb begin
    plan_in.position = aw_ptr_q;
    plan_in.has_slot = aw_ctl_i.has_slot;
    plan_in.words = aw_ctl_i.words;
    plan_in.beats = aw_ctl_i.beats;
    plan_in.first_beats = aw_ctl_i.first_beats;
    plan_in.split = aw_ctl_i.split;
    plan_in.offset = aw_addr_i[ByteIndexWidth-1:0];
    plan_in.end_byte = aw_ctl_i.end_byte;
    plan_in.has_data = aw_ctl_i.has_data;
    plan_in.data_index = aw_ctl_i.data_index;
  end

  qtm_fifo #(
      .Width($bits(beat_plan_t)),
      .Depth(PlanDepth)
  ) u_plans (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (aw_load && !aw_second_q),
      .in_ready_o  (plan_in_ready),
      .in_data_i   (plan_in),
      .out_valid_o (plan_valid),
      .out_ready_i (plan_pop),
      .out_data_o  (plan),
      .count_o     (plan_count),
      .parity_err_o(plan_parity_err)
  );

  // ---------------------------------------------------------------------------
  // Data walker
  // ---------------------------------------------------------------------------

  logic [PtrWidth-1:0] w_ptr_q;
  logic [BeatCountWidth-1:0] w_beat_q;
  // The lowest byte of the previous word never reaches the output at any offset
  logic [MemDataWidth-1:8] prev_q;
  logic [MemStrbWidth-1:1] prev_par_q;
  logic [MemStrbWidth-1:0] w_par_q;
  logic [MemStrbWidth-1:0] cur_par;
  logic w_valid_q;
  logic [MemDataWidth-1:0] w_data_q;
  logic [MemStrbWidth-1:0] w_strb_q;
  logic w_last_q;
  logic w_free;
  logic w_entry_valid;
  logic w_is_rdval;
  logic w_is_read;
  logic need_word;
  logic [MemDataWidth-1:0] cur_word;
  logic w_load;
  logic w_op_done;
  logic [ByteIndexWidth-1:0] offset;
  logic [ByteIndexWidth:0] low_byte;
  logic [ByteIndexWidth:0] high_byte;
  /* verilator lint_off UNUSEDSIGNAL */
  // The low half only feeds the shift
  logic [2*MemDataWidth-1:0] joined;
  logic [2*MemStrbWidth-1:0] joined_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MemStrbWidth-1:0] strb;

  assign w_free = !w_valid_q || memw_w_ready_i;
  // Take reads and read values at the address walker's entry once the data walker has caught up
  assign w_is_rdval = (aw_ptr_q != tail_i) && (aw_ctl_i.kind == INB_RDVAL) && (w_ptr_q == aw_ptr_q);
  assign w_is_read = (aw_ptr_q != tail_i) && (aw_ctl_i.kind == INB_READ) && (w_ptr_q == aw_ptr_q);
  assign w_entry_valid = plan_valid;
  assign need_word = plan.has_slot && (w_beat_q < plan.words);
  assign w_load = run && w_entry_valid && w_free && (!need_word || word_avail);
  assign w_op_done = (w_beat_q == plan.beats - 1'b1);
  assign plan_pop = w_load && w_op_done;
  // A word that reaches an empty queue goes straight to the data walker if it takes one
  assign word_direct = word_push_i && active_i && !word_out_valid;
  assign word_avail = word_out_valid || word_direct;
  assign word_take = w_load && need_word;
  assign word_pop = word_take && word_out_valid;

  // Payload word for this beat, short payloads come from the entry
  always_comb begin
    if (plan.has_slot) begin
      cur_word = word_out_valid ? word_head : word_data_i;
      cur_par  = word_out_valid ? word_head_par : word_par_i;
    end else if (w_beat_q == '0) begin
      cur_word = {(MemDataWidth - 128)'(0), data_i.data};
      cur_par  = byte_parity256(cur_word);
    end else begin
      cur_word = '0;
      cur_par  = '0;
    end
  end

  // Align to the slice address and mark the bytes of the payload
  assign offset = plan.offset;
  assign joined = {cur_word, prev_q, 8'h00} << (8 * offset);
  assign joined_par = {cur_par, prev_par_q, 1'b0} << offset;
  assign low_byte = (w_beat_q == '0) ? {1'b0, offset} : '0;
  assign high_byte = (w_op_done && (plan.end_byte != '0)) ? {1'b0, plan.end_byte} :
      (ByteIndexWidth + 1)'(MemStrbWidth);

  always_comb begin
    for (int unsigned b = 0; b < MemStrbWidth; b++) begin
      strb[b] = (b >= 32'(low_byte)) && (b < 32'(high_byte));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      w_ptr_q  <= start_ptr_i;
      w_beat_q <= '0;
    end else if (w_load) begin
      w_ptr_q  <= w_op_done ? w_ptr_q + 1'b1 : w_ptr_q;
      w_beat_q <= w_op_done ? '0 : w_beat_q + 1'b1;
    end else if (step_done) begin
      w_ptr_q <= w_ptr_q + 1'b1;
    end
  end

  // Tie the plans to the walkers, so that a lost, repeated or stale entry that still has good
  // parity is caught: the queue holds exactly the begun writes from the data walker on, and the
  // head is the write at the data walker's pointer
  assign begun_ptr = aw_ptr_q + PtrWidth'(aw_second_q);
  assign plan_order_err = active_i && (((begun_ptr - w_ptr_q) != PtrWidth'(plan_count)) ||
                                       (plan_valid && (plan.position != w_ptr_q)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q   <= joined[2*MemDataWidth-1:MemDataWidth];
      w_par_q    <= joined_par[2*MemStrbWidth-1:MemStrbWidth];
      w_strb_q   <= strb;
      w_last_q   <= w_op_done || (plan.split && (w_beat_q == plan.first_beats - 1'b1));
      prev_q     <= cur_word[MemDataWidth-1:8];
      prev_par_q <= cur_par[MemStrbWidth-1:1];
    end
  end

  assign memw_w_valid_o = w_valid_q && active_i;
  assign memw_w_data_o = w_data_q;
  assign memw_w_strb_o = w_strb_q;
  assign memw_w_last_o = w_last_q;

  // Check the byte parity of every written byte at the output
  assign par_err_o = w_valid_q && active_i && (((byte_parity256(
      w_data_q
  ) ^ w_par_q) & w_strb_q) != '0);

  // ---------------------------------------------------------------------------
  // Remote reads, after every earlier write has its B
  // ---------------------------------------------------------------------------

  // A joining slice takes no reads or read values. Entries queued before its join committed are
  // stepped over as well, since its slice port never asked for them.
  logic skip_q;
  logic [PtrWidth-1:0] skip_end_q;
  logic skip;
  logic read_skip;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      skip_q <= 1'b0;
    end else if (joining_i) begin
      skip_q <= 1'b1;
    end else if (w_ptr_q == skip_end_q) begin
      skip_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (joining_i) begin
      skip_end_q <= tail_i;
    end
  end

  assign skip = joining_i || (skip_q && (w_ptr_q != skip_end_q));

  // Skip a read taken before this slice was live, since the comparator does not wait for it
  assign read_skip = skip || !aw_fetcher_i;
  assign read_valid_o = run && w_is_read && !read_skip && (bursts_out == '0) && !w_valid_q &&
      !aw_valid_q;
  assign read_slot_o = aw_ctl_i.slot;
  assign read_addr_o = aw_addr_i;
  assign read_len_o = aw_ctl_i.len;
  assign read_done = (read_valid_o && read_ready_i) ||
      (run && w_is_read && read_skip && (bursts_out == '0));

  // ---------------------------------------------------------------------------
  // Read values, after every earlier write has its B
  // ---------------------------------------------------------------------------

  logic rdval_ready_state;
  assign rdval_ready_state = run && w_is_rdval && (bursts_out == '0) && !w_valid_q && !aw_valid_q;
  assign rdval_valid_o = rdval_ready_state && enable_i && !skip;
  assign rdval_data_o = data_i.data[PioDataWidth-1:0];
  assign rdval_err_o = data_i.err;

  // A value for a slice that is not enabled is dropped, the slice port answers itself
  assign rdval_done = rdval_ready_state && (rdval_ready_i || !enable_i || skip);
  assign step_done = rdval_done || read_done;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic [PtrWidth-1:0] done_ptr_q;
  logic b_unexpected;

  assign memw_b_ready_o = rst_ni;
  assign b_unexpected   = memw_b_valid_i && active_i && !flag_out_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      done_ptr_q <= start_ptr_i;
    end else if ((memw_b_valid_i && flag_out_valid && flag_head.last) || step_done) begin
      done_ptr_q <= done_ptr_q + 1'b1;
    end
  end

  assign ring_done_o = memw_b_valid_i && active_i && flag_out_valid && flag_head.last &&
      flag_head.ring;

  // Ops below this pointer have been begun at the slice, by an address or a handover
  assign begun_ptr_o = begun_ptr;

  assign fetch_ptr_o = fetch_ptr_q;
  assign aw_ptr_o = aw_ptr_q;
  assign w_ptr_o = w_ptr_q;
  assign w_plan_valid_o = plan_valid;
  assign w_plan_o = plan;

  // Short payloads and read values are read at the plan's data index, or the address walker's
  assign data_index_o = plan_valid ? plan.data_index : aw_ctl_i.data_index;
  assign data_used_o = plan_valid ? plan.has_data : ((aw_ptr_q != tail_i) && aw_ctl_i.has_data);
  assign done_ptr_o = done_ptr_q;
  // Credits keep the word FIFO from overflowing, so a push it refuses is a fault
  assign word_overflow = word_push_i && active_i && !(word_direct && word_take) && !word_in_ready;
  assign fault_o = word_parity_err || flag_parity_err || plan_parity_err || plan_order_err ||
      b_unexpected || word_overflow;

endmodule
