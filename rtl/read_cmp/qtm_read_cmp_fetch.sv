// Read comparator slice fetch and R intake

module qtm_read_cmp_fetch
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            halt_i,
    input  logic                            live_i,
           qtm_fetch_if.dst                 fetch,
           qtm_memr_if.mgr                  memr,
    output logic                            claim_o,
    output logic            [SlotWidth-1:0] claim_slot_o,
    output logic                            r_error_o,
    output logic                            word_valid_o,
    input  logic                            word_ready_i,
    output word_t                           word_o,
    output logic                            fatal_o
);

  localparam int unsigned OrderDepth = NumSlots;
  localparam int unsigned PageBeatWidth = 12 - ByteOffsetWidth;
  localparam int unsigned RoomWidth = PageBeatWidth + 1;
  localparam logic [RoomWidth-1:0] PageBeats = RoomWidth'(1 << PageBeatWidth);

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [ByteOffsetWidth-1:0] offset;
    logic [WordCountWidth-1:0] words;
    logic [BeatCountWidth-1:0] beats;
  } order_t;

  logic clear;
  logic fetch_take;
  order_t fetch_entry;
  logic [LenWidth+1:0] span;
  logic [RoomWidth-1:0] room;
  logic [BeatCountWidth-1:0] first_beats;

  // AR split
  logic ar_valid_q;
  logic [MemAddrWidth-1:ByteOffsetWidth] ar_addr_q;
  logic [BeatCountWidth-1:0] ar_beats_q;
  logic [BeatCountWidth-1:0] ar_rest_q;
  logic ar_fire;

  // Slot order
  logic order_in_ready;
  logic order_valid;
  logic order_pop;
  order_t order_head;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic order_parity_err;

  // R intake
  logic r_take;
  logic r_good;
  logic [BeatCountWidth-1:0] beat_q;
  logic [MemDataWidth-1:0] prev_data_q;
  logic [MemStrbWidth-1:0] prev_par_q;
  logic flush_q;
  logic [SlotWidth-1:0] flush_slot_q;
  logic [WordIndexWidth-1:0] flush_word_q;
  logic [ByteOffsetWidth-1:0] flush_offset_q;
  logic flush_overlap;
  logic [ByteOffsetWidth-1:0] shift;
  logic last_beat;
  logic needs_flush;
  logic [MemStrbWidth-1:0] beat_par;
  logic [2*MemDataWidth-1:0] joined_data;
  logic [2*MemStrbWidth-1:0] joined_par;
  logic push;
  word_t push_word;
  logic word_in_ready;
  // R is taken on the FIFO's ready, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WordFifoDepth+1)-1:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_parity_err;

  // Forget every fetch of a slice that is no longer live
  assign clear = !live_i;

  // Size the fetch in beats and find the 4 KB boundary
  assign span = {2'b00, fetch.len} + (LenWidth + 2)'(fetch.addr[ByteOffsetWidth-1:0]) +
      (LenWidth + 2)'(MemStrbWidth - 1);
  assign room = PageBeats - RoomWidth'(fetch.addr[11:ByteOffsetWidth]);

  always_comb begin
    fetch_entry.slot   = fetch.slot;
    fetch_entry.offset = fetch.addr[ByteOffsetWidth-1:0];
    fetch_entry.words  = words_of(fetch.len);
    fetch_entry.beats  = BeatCountWidth'(span >> ByteOffsetWidth);
    if (RoomWidth'(fetch_entry.beats) > room) begin
      first_beats = BeatCountWidth'(room);
    end else begin
      first_beats = fetch_entry.beats;
    end
  end

  // Take a fetch once the previous one has its AR out
  assign fetch.ready = rst_ni && (clear || (!ar_valid_q && order_in_ready));
  assign fetch_take = fetch.valid && fetch.ready && !clear;

  // Issue one or two ARs per fetch
  assign memr.ar_valid = ar_valid_q && !halt_i;
  assign memr.ar_addr = {ar_addr_q, ByteOffsetWidth'(0)};
  assign memr.ar_len = 8'(ar_beats_q - 1'b1);
  assign ar_fire = memr.ar_valid && memr.ar_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_beats_q <= '0;
      ar_rest_q  <= '0;
    end else if (fetch_take) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= fetch.addr[MemAddrWidth-1:ByteOffsetWidth];
      ar_beats_q <= first_beats;
      ar_rest_q  <= fetch_entry.beats - first_beats;
    end else if (ar_fire) begin
      ar_valid_q <= (ar_rest_q != '0);
      ar_addr_q  <= ar_addr_q + (MemAddrWidth - ByteOffsetWidth)'(ar_beats_q);
      ar_beats_q <= ar_rest_q;
      ar_rest_q  <= '0;
    end
  end

  // Keep the slots in the order the slice returns them, one entry for each slot that can be in
  // flight, in a register-file macro
  qtm_fifo #(
      .Width ($bits(order_t)),
      .Depth (OrderDepth),
      .Macros(1'b1)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (fetch_take),
      .in_ready_o  (order_in_ready),
      .in_data_i   (fetch_entry),
      .out_valid_o (order_valid),
      .out_ready_i (order_pop),
      .out_data_o  (order_head),
      .count_o     (order_count),
      .parity_err_o(order_parity_err)
  );

  assign fetch.busy = live_i && (order_count != '0);

  // Hold a second flush flag for R ready. The flush flag also selects every bit of the rotator,
  // and behind that load R ready, the claim and the slot state parity missed the clock.
  (* keep *) logic r_flush_q;

  // Take R beats while the word queue has room. The flush word of an unaligned slot is pushed
  // from registers, so the next slot's first beat can come in the same cycle unless it pushes a
  // word of its own.
  assign flush_overlap = order_valid && (order_head.offset != '0) && (beat_q == '0);
  assign memr.r_ready = rst_ni && (clear || (word_in_ready && (!r_flush_q || flush_overlap)));
  assign r_take = memr.r_valid && memr.r_ready && !clear;
  assign r_good = r_take && order_valid && !memr.r_err;
  assign r_error_o = r_take && memr.r_err;

  assign last_beat = (beat_q == order_head.beats - 1'b1);
  assign needs_flush = (order_head.offset != '0) &&
      (BeatCountWidth'(order_head.words) == order_head.beats);
  assign beat_par = byte_parity256(memr.r_data);

  // Rotate to payload alignment: payload byte k is slice byte addr + k. A tail word uses its
  // own slot's offset, and both share one shifter.
  assign shift = flush_q ? flush_offset_q : order_head.offset;

  always_comb begin
    if (flush_q) begin
      joined_data = {MemDataWidth'(0), prev_data_q};
      joined_par  = {MemStrbWidth'(0), prev_par_q};
    end else begin
      joined_data = {memr.r_data, prev_data_q};
      joined_par  = {beat_par, prev_par_q};
    end
    push_word.slot = order_head.slot;
    push_word.data = MemDataWidth'(joined_data >> {shift, 3'b000});
    push_word.par  = MemStrbWidth'(joined_par >> shift);
    if (flush_q) begin
      push_word.slot = flush_slot_q;
      push_word.word = flush_word_q;
      push_word.last = 1'b1;
      push = 1'b1;
    end else if (order_head.offset == '0) begin
      push_word.data = memr.r_data;
      push_word.par = beat_par;
      push_word.word = WordIndexWidth'(beat_q);
      push_word.last = last_beat;
      push = r_good;
    end else begin
      push_word.word = WordIndexWidth'(beat_q - 1'b1);
      push_word.last = (beat_q == BeatCountWidth'(order_head.words));
      push = r_good && (beat_q != '0);
    end
  end

  assign order_pop = r_good && last_beat;

  // A flush always completes in its cycle, since R waits for word queue room during one
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      beat_q    <= '0;
      flush_q   <= 1'b0;
      r_flush_q <= 1'b0;
    end else begin
      if (flush_q && word_in_ready) begin
        flush_q   <= 1'b0;
        r_flush_q <= 1'b0;
      end
      if (r_good) begin
        if (last_beat) begin
          beat_q    <= '0;
          flush_q   <= needs_flush;
          r_flush_q <= needs_flush;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_good && last_beat) begin
      flush_slot_q   <= order_head.slot;
      flush_word_q   <= WordIndexWidth'(order_head.words - 1'b1);
      flush_offset_q <= order_head.offset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_good) begin
      prev_data_q <= memr.r_data;
      prev_par_q  <= beat_par;
    end
  end

  // The first beat of a slot makes this slice its reference if it has none
  assign claim_o = r_good && (beat_q == '0);
  assign claim_slot_o = order_head.slot;

  // Rotated words wait here for their buffer access
  qtm_fifo #(
      .Width($bits(word_t)),
      .Depth(WordFifoDepth)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (push),
      .in_ready_o  (word_in_ready),
      .in_data_i   (push_word),
      .out_valid_o (word_valid_o),
      .out_ready_i (word_ready_i),
      .out_data_o  (word_o),
      .count_o     (word_count),
      .parity_err_o(word_parity_err)
  );

  // A beat with no fetch to belong to, a slot that ends inside a burst, or flush flags that
  // disagree, is an illegal state
  assign fatal_o = order_parity_err || word_parity_err || (r_take && !order_valid) ||
      (r_good && last_beat && !memr.r_last) || (r_flush_q != flush_q);

endmodule
