// Replicator op sequence checks

module qtm_replicator_proof_checker
  import qtm_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [NumSlices-1:0]                   live,
    input logic [NumSlices-1:0]                   joining,
    input logic [NumSlices-1:0]                   aw_take,
    input logic [NumSlices-1:0][MemAddrWidth-1:0] aw_addr,
    input logic [NumSlices-1:0][             7:0] aw_len,
    input logic [NumSlices-1:0]                   w_take,
    input logic [NumSlices-1:0]                   w_last,
    input logic [NumSlices-1:0][MemDataWidth-1:0] w_data,
    input logic [NumSlices-1:0][MemStrbWidth-1:0] w_strb,
    input logic [NumSlices-1:0]                   value_take,
    input logic [NumSlices-1:0][PioDataWidth-1:0] value_data,
    input logic [NumSlices-1:0]                   value_err
);

  localparam int unsigned Kept = 256;

  typedef logic [MemAddrWidth+7:0] address_t;
  typedef logic [MemDataWidth+MemStrbWidth+1:0] data_t;

  // Bytes without a strobe carry no data
  function automatic logic [MemDataWidth-1:0] byte_mask(input logic [MemStrbWidth-1:0] strb);
    logic [MemDataWidth-1:0] mask;
    for (int unsigned b = 0; b < MemStrbWidth; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // Follow the slices made live together from none, until they leave or join
  logic [NumSlices-1:0] tracked_q;
  logic [NumSlices-1:0] first_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_q <= '0;
      first_beat_q <= '1;
    end else begin
      if (tracked_q == '0 && live != '0 && joining == '0) begin
        tracked_q <= live;
      end else begin
        tracked_q <= tracked_q & live & ~joining;
      end
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (w_take[s]) begin
          first_beat_q[s] <= w_last[s];
        end
      end
    end
  end

  // Keep each slice's write addresses, and its first write beats and read values, by number
  address_t address_q[NumSlices][Kept];
  data_t data_q[NumSlices][Kept];
  int unsigned address_count_q[NumSlices];
  int unsigned data_count_q[NumSlices];
  logic [NumSlices-1:0] data_take;
  address_t address_now[NumSlices];
  data_t data_now[NumSlices];

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      data_take[s] = value_take[s] || (w_take[s] && first_beat_q[s]);
      address_now[s] = {aw_addr[s], aw_len[s]};
      data_now[s] = value_take[s] ? {1'b1, value_err[s], (MemDataWidth + MemStrbWidth)'(value_data[s])} :
          {2'b00, w_data[s] & byte_mask(w_strb[s]), w_strb[s]};
    end
  end

  // Number the items afresh whenever following starts from no slice
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (tracked_q == '0)) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        address_count_q[s] <= 0;
        data_count_q[s] <= 0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (aw_take[s] && tracked_q[s]) begin
          address_q[s][address_count_q[s]%Kept] <= address_now[s];
          address_count_q[s] <= address_count_q[s] + 1;
        end
        if (data_take[s] && tracked_q[s]) begin
          data_q[s][data_count_q[s]%Kept] <= data_now[s];
          data_count_q[s] <= data_count_q[s] + 1;
        end
      end
    end
  end

  // Compare each new item with the same item of every tracked slice that passed it already, or
  // that takes it in the same cycle
  logic mismatch;
  int unsigned mismatch_slice;
  int unsigned mismatch_item;

  always_comb begin
    mismatch = 1'b0;
    mismatch_slice = 0;
    mismatch_item = 0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned t = 0; t < NumSlices; t++) begin
        if (tracked_q[s] && tracked_q[t] && s != t) begin
          if (aw_take[s] && address_count_q[t] > address_count_q[s] &&
              address_count_q[t] - address_count_q[s] <= Kept &&
              address_q[t][address_count_q[s]%Kept] != address_now[s]) begin
            mismatch = 1'b1;
            mismatch_slice = s;
            mismatch_item = address_count_q[s];
          end
          if (aw_take[s] && aw_take[t] && address_count_q[t] == address_count_q[s] &&
              address_now[t] != address_now[s]) begin
            mismatch = 1'b1;
            mismatch_slice = s;
            mismatch_item = address_count_q[s];
          end
          if (data_take[s] && data_take[t] && data_count_q[t] == data_count_q[s] &&
              data_now[t] != data_now[s]) begin
            mismatch = 1'b1;
            mismatch_slice = s;
            mismatch_item = data_count_q[s] + 32'h8000_0000;
          end
          if (data_take[s] && data_count_q[t] > data_count_q[s] &&
              data_count_q[t] - data_count_q[s] <= Kept &&
              data_q[t][data_count_q[s]%Kept] != data_now[s]) begin
            mismatch = 1'b1;
            mismatch_slice = s;
            mismatch_item = data_count_q[s] + 32'h8000_0000;
          end
        end
      end
    end
  end

  a_same_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mismatch)
  else
    $error(
        "%m: slice %0d received a different %s %0d than another live slice",
        mismatch_slice,
        mismatch_item[31] ? "data item" : "write address",
        mismatch_item[30:0]
    );

endmodule

bind qtm_replicator qtm_replicator_proof_checker u_proof_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .live(member.live),
    .joining(member.joining),
    .aw_take({
      memw2.aw_valid && memw2.aw_ready,
      memw1.aw_valid && memw1.aw_ready,
      memw0.aw_valid && memw0.aw_ready
    }),
    .aw_addr({memw2.aw_addr, memw1.aw_addr, memw0.aw_addr}),
    .aw_len({memw2.aw_len, memw1.aw_len, memw0.aw_len}),
    .w_take({
      memw2.w_valid && memw2.w_ready, memw1.w_valid && memw1.w_ready, memw0.w_valid && memw0.w_ready
    }),
    .w_last({memw2.w_last, memw1.w_last, memw0.w_last}),
    .w_data({memw2.w_data, memw1.w_data, memw0.w_data}),
    .w_strb({memw2.w_strb, memw1.w_strb, memw0.w_strb}),
    .value_take({
      rdval2.valid && rdval2.ready, rdval1.valid && rdval1.ready, rdval0.valid && rdval0.ready
    }),
    .value_data({rdval2.data, rdval1.data, rdval0.data}),
    .value_err({rdval2.err, rdval1.err, rdval0.err})
);
