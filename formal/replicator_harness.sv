// Replicator op sequence harness

module qtm_replicator_harness
  import qtm_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          halt_i,
    input logic     [     NumSlices-1:0] live_i,
    input logic                          set_live_i,
    input logic                          op_valid_i,
    input logic     [               1:0] op_kind_i,
    input logic     [               2:0] op_addr_i,
    input logic     [               1:0] op_len_i,
    input logic     [               1:0] op_data_i,
    input logic     [     NumSlices-1:0] aw_ready_i,
    input logic     [     NumSlices-1:0] w_ready_i,
    input logic     [     NumSlices-1:0] b_valid_i,
    input logic     [     NumSlices-1:0] rdval_ready_i,
    input logic     [     NumSlices-1:0] fetch_ready_i
);

  localparam int unsigned Kept = 3;

  qtm_inb_op_if refetch_op ();
  qtm_inb_op_if acc_op ();
  qtm_buf_if buf_port ();
  qtm_slot_if slot ();
  qtm_memw_if memw[NumSlices] ();
  qtm_rdval_if rdval[NumSlices] ();
  qtm_fetch_if fetch[NumSlices] ();
  qtm_ring_if ring ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_evt_if evt ();
  qtm_check_if check ();

  logic [NumSlices-1:0] join_start;
  logic [RingIndexWidth-1:0] join_ring_skip;
  logic [NumSlices-1:0] join_started;
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
  end

  // Offer short writes without a slot, interrupt entries and read values, in few shapes
  always_comb begin
    acc_op.valid = op_valid_i;
    acc_op.op = '0;
    acc_op.op.kind = (op_kind_i == 2'd1) ? INB_IRQ : ((op_kind_i == 2'd2) ? INB_RDVAL : INB_WRITE);
    acc_op.op.addr = MemAddrWidth'({op_addr_i, 3'b000});
    acc_op.op.len = LenWidth'(op_len_i) + LenWidth'(1);
    acc_op.op.data = 128'(op_data_i);
  end

  assign refetch_op.valid = 1'b0;
  assign refetch_op.op = '0;

  assign buf_port.req_ready = 1'b1;
  assign buf_port.rsp_valid = 1'b0;
  assign buf_port.rsp_rdata = '0;
  assign buf_port.rsp_rpar = '0;
  assign buf_port.rsp_corrected = 1'b0;
  assign buf_port.rsp_uncorrectable = 1'b0;
  assign slot.alloc_valid = 1'b0;
  assign slot.alloc_slot = '0;

  // Slices answer at will, without errors
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign memw[s].aw_ready = aw_ready_i[s];
    assign memw[s].w_ready = w_ready_i[s];
    assign memw[s].b_valid = b_valid_i[s];
    assign memw[s].b_err = 1'b0;
    assign rdval[s].ready = rdval_ready_i[s];
    assign fetch[s].ready = fetch_ready_i[s];
    assign fetch[s].busy = 1'b0;
  end

  // No slice is live after reset until software sets the mode once; membership then takes
  // every vote-out in the next cycle, and there are no joins
  logic [NumSlices-1:0] live_q;
  logic live_set_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      live_set_q <= 1'b0;
    end else if (!live_set_q && set_live_i) begin
      live_q <= live_i;
      live_set_q <= 1'b1;
    end else begin
      live_q <= live_q & ~voteout.req;
    end
  end

  assign member.live = live_q;
  assign member.joining = '0;
  assign member.probation = '0;

  qtm_replicator u_replicator (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .halt_i          (halt_i),
      .refetch_op      (refetch_op),
      .acc_op          (acc_op),
      .buf_port        (buf_port),
      .slot            (slot),
      .memw0           (memw[0]),
      .memw1           (memw[1]),
      .memw2           (memw[2]),
      .rdval0          (rdval[0]),
      .rdval1          (rdval[1]),
      .rdval2          (rdval[2]),
      .fetch0          (fetch[0]),
      .fetch1          (fetch[1]),
      .fetch2          (fetch[2]),
      .ring            (ring),
      .join_start_o    (join_start),
      .join_ring_skip_o(join_ring_skip),
      .join_started_o  (join_started),
      .member          (member),
      .voteout         (voteout),
      .evt             (evt),
      .check           (check)
  );

  // Record what each slice receives, in two streams: the write addresses, and the strobes and
  // strobed bytes of the first beat of each write together with the read values
  typedef struct packed {
    logic [MemAddrWidth-1:0] addr;
    logic [7:0] len;
  } address_t;

  typedef struct packed {
    logic read_value;
    logic [31:0] data;
    logic [MemStrbWidth-1:0] strb;
  } data_t;

  address_t address_q[NumSlices][Kept];
  data_t data_q[NumSlices][Kept];
  logic [1:0] address_count_q[NumSlices];
  logic [1:0] data_count_q[NumSlices];
  logic [NumSlices-1:0] first_beat_q;

  for (genvar s = 0; s < NumSlices; s++) begin : g_record
    logic take_value;
    logic take_beat;
    logic [31:0] folded;

    // Fold the strobed bytes into one word; a short write never crosses a 4-byte boundary here
    always_comb begin
      folded = '0;
      for (int unsigned b = 0; b < MemStrbWidth; b++) begin
        folded[8*(b%4)+:8] = folded[8*(b%4)+:8] | (memw[s].w_strb[b] ? memw[s].w_data[8*b+:8] : 8'h00);
      end
    end

    assign take_value = rdval[s].valid && rdval[s].ready;
    assign take_beat  = memw[s].w_valid && memw[s].w_ready && first_beat_q[s];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        address_count_q[s] <= '0;
        data_count_q[s] <= '0;
        first_beat_q[s] <= 1'b1;
      end else begin
        if (memw[s].w_valid && memw[s].w_ready) begin
          first_beat_q[s] <= memw[s].w_last;
        end
        if (memw[s].aw_valid && memw[s].aw_ready && (address_count_q[s] != 2'(Kept))) begin
          address_q[s][address_count_q[s]] <= '{addr: memw[s].aw_addr, len: memw[s].aw_len};
          address_count_q[s] <= address_count_q[s] + 1'b1;
        end
        if ((take_value || take_beat) && (data_count_q[s] != 2'(Kept))) begin
          data_q[s][data_count_q[s]] <= take_value ?
              '{read_value: 1'b1, data: rdval[s].data[31:0], strb: '0} :
              '{read_value: 1'b0, data: folded, strb: memw[s].w_strb};
          data_count_q[s] <= data_count_q[s] + 1'b1;
        end
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset first, with a live set that only falls
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (rst_ni);
    assume (live_i != '0);
  end

  // Every pair of slices that stay live receives the same items in the same order
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned t = 0; t < NumSlices; t++) begin
        for (int unsigned k = 0; k < Kept; k++) begin
          if (started_q && live_q[s] && live_q[t]) begin
            if ((k < address_count_q[s]) && (k < address_count_q[t])) begin
              assert (address_q[s][k] == address_q[t][k]);
            end
            if ((k < data_count_q[s]) && (k < data_count_q[t])) begin
              assert (data_q[s][k] == data_q[t][k]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (started_q) cover ((data_count_q[0] == 2'd2) && (data_count_q[1] == 2'd2) && (live_q == 3'b011));
  end

endmodule
