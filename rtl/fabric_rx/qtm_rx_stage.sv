// Receive staging merge

module qtm_rx_stage
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    qtm_rx_stage_if.stage stage0,
    qtm_rx_stage_if.stage stage1,
    qtm_buf_if.client buffer,
    qtm_slot_if.client slot,
    input logic reclaim_i
);

  localparam int unsigned NumRx = 2;
  localparam int unsigned WordDepth = 2;
  localparam int unsigned HalfWidth = FabDataWidth;
  localparam int unsigned HalfBytes = FabKeepWidth;

  typedef struct packed {
    logic last;
    logic [BufAddrWidth-1:0] addr;
    logic [MemStrbWidth-1:0] par;
    logic [MemDataWidth-1:0] data;
  } word_t;

  // Gather both receivers into arrays
  logic [NumRx-1:0] hw_valid;
  logic [NumRx-1:0] hw_ready;
  logic [NumRx-1:0][SlotWidth-1:0] hw_slot;
  logic [NumRx-1:0][WordIndexWidth:0] hw_index;
  logic [NumRx-1:0][HalfWidth-1:0] hw_data;
  logic [NumRx-1:0][HalfBytes-1:0] hw_par;
  logic [NumRx-1:0] hw_last;
  logic [NumRx-1:0] slot_take;
  logic [NumRx-1:0] free_valid;
  logic [NumRx-1:0] free_ready;
  logic [NumRx-1:0][SlotWidth-1:0] free_slot;
  logic [NumRx-1:0] done_q;
  logic [NumRx-1:0] pre_valid_q;
  logic [NumRx-1:0][SlotWidth-1:0] pre_slot_q;
  logic fault_q;

  assign hw_valid = {stage1.hw_valid, stage0.hw_valid};
  assign hw_slot = {stage1.hw_slot, stage0.hw_slot};
  assign hw_index = {stage1.hw_index, stage0.hw_index};
  assign hw_data = {stage1.hw_data, stage0.hw_data};
  assign hw_par = {stage1.hw_par, stage0.hw_par};
  assign hw_last = {stage1.hw_last, stage0.hw_last};
  assign slot_take = {stage1.slot_take, stage0.slot_take};
  assign free_valid = {stage1.free_valid, stage0.free_valid};
  assign free_slot = {stage1.free_slot, stage0.free_slot};

  assign stage0.hw_ready = hw_ready[0];
  assign stage1.hw_ready = hw_ready[1];
  assign stage0.done = done_q[0];
  assign stage1.done = done_q[1];
  assign stage0.slot_valid = pre_valid_q[0];
  assign stage1.slot_valid = pre_valid_q[1];
  assign stage0.slot = pre_slot_q[0];
  assign stage1.slot = pre_slot_q[1];
  assign stage0.free_ready = free_ready[0];
  assign stage1.free_ready = free_ready[1];
  assign stage0.fault = fault_q;
  assign stage1.fault = fault_q;

  // Pair half-words into words per receiver
  logic [NumRx-1:0] word_valid;
  logic [NumRx-1:0] word_pop;
  word_t word_head[NumRx];
  logic [NumRx-1:0] word_parity_err;

  for (genvar i = 0; i < NumRx; i++) begin : g_rx
    logic [HalfWidth-1:0] low_data_q;
    logic [HalfBytes-1:0] low_par_q;
    logic upper;
    logic push;
    logic accept;
    word_t word_in;
    logic [$clog2(WordDepth+1)-1:0] word_count;
    logic unused_count;

    assign unused_count = ^word_count;

    assign upper = hw_index[i][0];
    assign push = hw_valid[i] && (upper || hw_last[i]);
    assign accept = hw_valid[i] && hw_ready[i];

    // A lone lower half ends its packet, so the upper half is unused
    always_comb begin
      word_in.last = hw_last[i];
      word_in.addr = {hw_slot[i], hw_index[i][WordIndexWidth:1]};
      if (upper) begin
        word_in.data = {hw_data[i], low_data_q};
        word_in.par  = {hw_par[i], low_par_q};
      end else begin
        word_in.data = {{HalfWidth{1'b0}}, hw_data[i]};
        word_in.par  = {{HalfBytes{1'b0}}, hw_par[i]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept && !upper) begin
        low_data_q <= hw_data[i];
        low_par_q  <= hw_par[i];
      end
    end

    // Two words let one word wait for the shared output while the next is assembled
    qtm_fifo #(
        .Width($bits(word_t)),
        .Depth(WordDepth)
    ) u_word_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .in_valid_i  (push),
        .in_ready_o  (hw_ready[i]),
        .in_data_i   (word_in),
        .out_valid_o (word_valid[i]),
        .out_ready_i (word_pop[i]),
        .out_data_o  (word_head[i]),
        .count_o     (word_count),
        .parity_err_o(word_parity_err[i])
    );
  end

  // Alternate between receivers into the write register, whose ready is a flop
  logic  turn_q;
  logic  pick;
  logic  out_in_ready;
  logic  out_owner;
  word_t out_word;

  assign pick = word_valid[1] && (!word_valid[0] || turn_q);
  assign word_pop[0] = out_in_ready && word_valid[0] && !pick;
  assign word_pop[1] = out_in_ready && pick;

  qtm_reg_slice #(
      .Width($bits(word_t) + 1)
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (|word_valid),
      .in_ready_o (out_in_ready),
      .in_data_i  ({pick, word_head[pick]}),
      .out_valid_o(buffer.req_valid),
      .out_ready_i(buffer.req_ready),
      .out_data_o ({out_owner, out_word})
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_q <= '0;
      if (buffer.req_valid && buffer.req_ready && out_word.last) begin
        done_q[out_owner] <= 1'b1;
      end
      if (out_in_ready && (|word_valid)) begin
        turn_q <= !pick;
      end
    end
  end

  assign buffer.req_write = 1'b1;
  assign buffer.req_addr  = out_word.addr;
  assign buffer.req_wdata = out_word.data;
  assign buffer.req_wpar  = out_word.par;

  // Keep one free slot ready for each receiver, and hand an unused one back while the
  // allocator has none. A slot taken in this cycle, or a release waiting, keeps it.
  logic fill_target;
  logic [NumRx-1:0] give;
  logic [SlotWidth-1:0] give_slot;

  assign give[0] = reclaim_i && pre_valid_q[0] && !slot_take[0] && (free_valid == '0);
  assign give[1] = reclaim_i && pre_valid_q[1] && !slot_take[1] && (free_valid == '0) && !give[0];
  assign give_slot = give[0] ? pre_slot_q[0] : pre_slot_q[1];

  assign slot.alloc_ready = !(&pre_valid_q);
  assign fill_target = (pre_valid_q == '0) ? turn_q : pre_valid_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pre_valid_q <= '0;
    end else begin
      for (int i = 0; i < NumRx; i++) begin
        if (slot_take[i] || give[i]) begin
          pre_valid_q[i] <= 1'b0;
        end
      end
      if (slot.alloc_valid && slot.alloc_ready) begin
        pre_valid_q[fill_target] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot.alloc_valid && slot.alloc_ready) begin
      pre_slot_q[fill_target] <= slot.alloc_slot;
    end
  end

  // Pass slot releases through one at a time, registered for the allocator
  logic free_turn_q;
  logic free_pick;
  logic free_out_valid_q;
  logic [SlotWidth-1:0] free_out_slot_q;

  assign free_pick = free_valid[1] && (!free_valid[0] || free_turn_q);
  assign free_ready[0] = free_valid[0] && !free_pick;
  assign free_ready[1] = free_pick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_turn_q <= 1'b0;
      free_out_valid_q <= 1'b0;
    end else begin
      free_out_valid_q <= (|free_valid) || (|give);
      if (&free_valid) begin
        free_turn_q <= !free_turn_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|free_valid) begin
      free_out_slot_q <= free_slot[free_pick];
    end else if (|give) begin
      free_out_slot_q <= give_slot;
    end
  end

  assign slot.free_valid = free_out_valid_q;
  assign slot.free_slot  = free_out_slot_q;

  // Report parity errors of the word queues
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= |word_parity_err;
    end
  end

  // The read side of the port is unused
  logic unused_rsp;

  assign unused_rsp = ^{
      buffer.rsp_valid,
      buffer.rsp_rdata,
      buffer.rsp_rpar,
      buffer.rsp_corrected,
      buffer.rsp_uncorrectable
  };

endmodule
