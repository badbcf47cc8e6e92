// Read response drain and beat packer

module qtm_tx_drain
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Response whose slot is read next
    input logic job_valid_i,
    input logic [SlotWidth-1:0] job_slot_i,
    input logic [LenWidth-1:0] job_len_i,
    output logic job_take_o,
    input logic cancel_i,
    input logic cancel_free_i,

    // Packet of the taken response
    output logic ready_o,
    input logic start_i,
    input pkt_hdr_t hdr_i,
    input logic advance_i,
    output logic busy_o,
    output logic beat_valid_o,
    output beat_t beat_o,

    qtm_buf_if.client drain,
    output logic free_valid_o,
    output logic [SlotWidth-1:0] free_slot_o
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WordBytes = MemStrbWidth;
  localparam int unsigned TailBytes = HeaderBytes;
  localparam int unsigned LeftWidth = 12;
  localparam int unsigned MinStartWords = 2;
  localparam logic signed [LeftWidth-1:0] LeftBeat = LeftWidth'(BeatBytes);
  localparam logic signed [LeftWidth-1:0] LeftTail = LeftWidth'(TailBytes);
  localparam logic signed [LeftWidth-1:0] LeftLast = LeftWidth'(BeatBytes - CrcBytes);

  typedef struct packed {
    logic [MemStrbWidth-1:0] parity;
    logic [MemDataWidth-1:0] data;
  } word_t;

  typedef struct packed {
    logic read;
    logic last;
    logic newest;  // word of the job taken last
    logic drop;  // word of a cancelled job
    logic [SlotWidth-1:0] slot;
  } flight_t;

  function automatic logic [WordIndexWidth:0] words_of(input logic [LenWidth-1:0] len);
    return (WordIndexWidth + 1)'((32'(len) + WordBytes - 1) >> $clog2(WordBytes));
  endfunction

  // Reader
  logic rd_active_q;
  logic [SlotWidth-1:0] rd_slot_q;
  logic [WordIndexWidth-1:0] rd_word_q;
  logic [WordIndexWidth-1:0] rd_last_q;
  logic [CountWidth-1:0] held_q;
  logic [WordIndexWidth:0] taken_words_q;
  logic rd_fire;
  logic pop;

  // A cancelled job that still has a read offered completes that read and drops its word
  logic rd_drop_q;

  assign job_take_o = rst_ni && job_valid_i && !rd_active_q;
  assign drain.req_valid = rd_active_q && (held_q < CountWidth'(Depth));
  assign drain.req_write = 1'b0;
  assign drain.req_addr = {rd_slot_q, rd_word_q};
  assign drain.req_wdata = '0;
  assign drain.req_wpar = '0;
  assign rd_fire = drain.req_valid && drain.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_slot_q <= '0;
      rd_word_q <= '0;
      rd_last_q <= '0;
      taken_words_q <= '0;
    end else if (job_take_o) begin
      rd_active_q <= 1'b1;
      rd_slot_q <= job_slot_i;
      rd_word_q <= '0;
      rd_last_q <= WordIndexWidth'(words_of(job_len_i) - 1'b1);
      taken_words_q <= words_of(job_len_i);
    end else if (cancel_i) begin
      if (rd_fire || !drain.req_valid) begin
        rd_active_q <= 1'b0;
      end else begin
        rd_last_q <= rd_word_q;
      end
    end else if (rd_fire) begin
      rd_word_q <= rd_word_q + 1'b1;
      if (rd_word_q == rd_last_q) begin
        rd_active_q <= 1'b0;
      end
    end
  end

  // Follow each read to its data. A cancel drops the words of the job taken last, which has not
  // started, whether they are queued or still in flight.
  flight_t [BufReadLatency-1:0] flight_q;
  flight_t arriving;
  logic arrive_keep;
  logic arrive_drop;
  logic [CountWidth-1:0] newest_words_q;

  always_comb begin
    arriving = flight_q[BufReadLatency-1];
    arriving.drop = arriving.drop || (cancel_i && arriving.newest);
  end

  assign arrive_keep = drain.rsp_valid && !arriving.drop;
  assign arrive_drop = drain.rsp_valid && arriving.drop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q  <= '0;
      rd_drop_q <= 1'b0;
    end else begin
      flight_q[0] <= '{
          read: rd_fire,
          last: rd_fire && (rd_word_q == rd_last_q),
          newest: 1'b1,
          drop: rd_drop_q || cancel_i,
          slot: rd_slot_q
      };
      for (int unsigned s = 1; s < BufReadLatency; s++) begin
        flight_q[s] <= flight_q[s-1];
        flight_q[s].drop <= flight_q[s-1].drop || (cancel_i && flight_q[s-1].newest);
      end
      if (job_take_o) begin
        for (int unsigned s = 0; s < BufReadLatency; s++) begin
          flight_q[s].newest <= 1'b0;
        end
      end
      rd_drop_q <= (rd_drop_q || (cancel_i && rd_active_q && !rd_fire && drain.req_valid)) &&
          !rd_fire && !job_take_o;
    end
  end

  // Count the queued words of the newest job, so that a cancel can take them back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newest_words_q <= '0;
    end else if (job_take_o || cancel_i) begin
      newest_words_q <= '0;
    end else if (arrive_keep && arriving.newest) begin
      newest_words_q <= newest_words_q + 1'b1;
    end
  end

  // Count words held in the queue or in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountWidth'(rd_fire) - CountWidth'(pop) - CountWidth'(arrive_drop) -
          (cancel_i ? newest_words_q : '0);
    end
  end

  // Free the slot with its last word once its packet has started. A cancelled job keeps its slot
  // when its packet goes to the other port with it, and frees it otherwise, once the read it still
  // had offered has been granted, so that no read reaches a slot that a new owner may be writing.
  // The free of a job that started as the next job was taken waits in a register of its own.
  logic newest_started_q;
  logic free_release_q;
  logic free_wait_q;
  logic [SlotWidth-1:0] free_wait_slot_q;
  logic free_old_q;
  logic [SlotWidth-1:0] free_old_slot_q;
  logic free_now;
  logic free_defer;
  logic free_old_go;
  logic free_wait_go;

  assign free_now = arrive_keep && arriving.last && (!arriving.newest || newest_started_q);
  assign free_defer = arrive_keep && arriving.last && arriving.newest && !newest_started_q;
  assign free_old_go = free_old_q && !free_now;
  assign free_wait_go = free_wait_q && (newest_started_q || (free_release_q && !rd_active_q)) &&
      !free_now && !free_old_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newest_started_q <= 1'b0;
      free_release_q <= 1'b0;
      free_wait_q <= 1'b0;
      free_wait_slot_q <= '0;
      free_old_q <= 1'b0;
      free_old_slot_q <= '0;
    end else begin
      if (job_take_o) begin
        newest_started_q <= 1'b0;
      end else if (start_i) begin
        newest_started_q <= 1'b1;
      end

      if (job_take_o && ((free_wait_q && !free_wait_go) || free_defer)) begin
        free_old_q <= 1'b1;
        free_old_slot_q <= free_defer ? arriving.slot : free_wait_slot_q;
      end else if (free_old_go) begin
        free_old_q <= 1'b0;
      end

      // Clear the release with the free it releases. A job take moves that free to the old job's
      // register, and a release left set would free the next job's deferred slot before it starts.
      if (cancel_i) begin
        free_release_q <= cancel_free_i;
        free_wait_q <= cancel_free_i;
        free_wait_slot_q <= rd_slot_q;
      end else if (job_take_o || free_wait_go) begin
        free_release_q <= 1'b0;
        free_wait_q <= 1'b0;
      end else if (free_defer) begin
        free_wait_q <= 1'b1;
        free_wait_slot_q <= arriving.slot;
      end
    end
  end

  assign free_valid_o = free_now || free_old_go || free_wait_go;
  always_comb begin
    if (free_now) begin
      free_slot_o = arriving.slot;
    end else if (free_old_q) begin
      free_slot_o = free_old_slot_q;
    end else begin
      free_slot_o = free_wait_slot_q;
    end
  end

  // Word queue
  word_t mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic head_valid;
  word_t head;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrWidth'(arrive_keep) - (cancel_i ? PtrWidth'(newest_words_q) : '0);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(arrive_keep) - CountWidth'(pop) -
          (cancel_i ? newest_words_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_keep) begin
      mem_q[wr_ptr_q] <= '{parity: drain.rsp_rpar, data: drain.rsp_rdata};
    end
  end

  assign head_valid = (count_q != '0);
  assign head = mem_q[rd_ptr_q];

  // Start once the first words are in, so that the packet rarely waits in mid-flight
  logic [WordIndexWidth:0] start_words;
  assign start_words = (taken_words_q < (WordIndexWidth + 1)'(MinStartWords)) ? taken_words_q :
      (WordIndexWidth + 1)'(MinStartWords);
  assign ready_o = (32'(count_q) >= 32'(start_words)) && !busy_o;

  // Packer state: bytes of header and payload left at the start of the beat, beat parity, and
  // the last twelve bytes of the previous word (the header before the first word)
  logic active_q;
  logic signed [LeftWidth-1:0] left_q;
  logic odd_q;
  logic [1:0] rotate_q;
  logic [8*TailBytes-1:0] tail_q;
  logic [TailBytes-1:0] tail_par_q;

  logic signed [LeftWidth-1:0] left;
  logic odd;
  logic [1:0] rotate;
  logic [8*TailBytes-1:0] tail;
  logic [TailBytes-1:0] tail_par;
  logic [8*HeaderBytes-1:0] hdr_bits;

  assign hdr_bits = hdr_i;

  always_comb begin
    if (start_i) begin
      left = LeftTail + signed'(LeftWidth'(hdr_i.len));
      odd = 1'b0;
      rotate = hdr_i.len[1:0];
      tail = hdr_bits;
      for (int unsigned i = 0; i < TailBytes; i++) begin
        tail_par[i] = ^hdr_bits[8*i+:8];
      end
    end else begin
      left = left_q;
      odd = odd_q;
      rotate = rotate_q;
      tail = tail_q;
      tail_par = tail_par_q;
    end
  end

  // Build the beat
  logic need_word;
  logic emit;
  logic [FabDataWidth-1:0] raw_data;
  logic [FabKeepWidth-1:0] raw_par;
  logic [ByteCountWidth-1:0] count;
  beat_t beat;

  assign need_word = odd ? (left > 0) : (left > LeftTail);
  assign emit = (start_i || active_q) && (!need_word || head_valid);

  always_comb begin
    if (odd) begin
      raw_data = head.data[8*4+:FabDataWidth];
      raw_par  = head.parity[4+:FabKeepWidth];
    end else begin
      raw_data = {head.data[0+:8*(BeatBytes-TailBytes)], tail};
      raw_par  = {head.parity[0+:BeatBytes-TailBytes], tail_par};
    end
    if (left <= 0) begin
      count = '0;
    end else if (left >= LeftBeat) begin
      count = ByteCountWidth'(BeatBytes);
    end else begin
      count = ByteCountWidth'(left);
    end
  end

  always_comb begin
    beat = '0;
    for (int i = 0; i < int'(BeatBytes); i++) begin
      if (i < int'(count)) begin
        beat.data[8*i+:8] = raw_data[8*i+:8];
        beat.parity[i] = raw_par[i];
      end
      if (i < int'(left) + 4) begin
        beat.keep[i] = 1'b1;
      end
      if ((i >= int'(left)) && (i < int'(left) + 4)) begin
        beat.crc_lanes[i] = 1'b1;
      end
    end
    beat.last = (left <= LeftLast);
    beat.data_bytes = count;
    beat.first = start_i;
    beat.own_entry = 1'b0;
    beat.crc_end = (left > 0) && (left <= LeftBeat);
    beat.crc_held = (left <= 0);
    beat.crc_rotate = rotate;
  end

  assign pop = emit && advance_i && need_word && (odd || (left <= LeftBeat));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      left_q <= '0;
      odd_q <= 1'b0;
      rotate_q <= '0;
      tail_q <= '0;
      tail_par_q <= '0;
    end else if (emit && advance_i) begin
      active_q <= !beat.last;
      left_q <= left - LeftBeat;
      odd_q <= !odd;
      rotate_q <= rotate;
      if (odd) begin
        tail_q <= head.data[8*(WordBytes-TailBytes)+:8*TailBytes];
        tail_par_q <= head.parity[WordBytes-TailBytes+:TailBytes];
      end else begin
        tail_q <= tail;
        tail_par_q <= tail_par;
      end
    end
  end

  assign busy_o = active_q;
  assign beat_valid_o = emit;
  assign beat_o = beat;

  logic unused;
  assign unused = ^{drain.rsp_corrected, drain.rsp_uncorrectable, arriving.read};

endmodule
