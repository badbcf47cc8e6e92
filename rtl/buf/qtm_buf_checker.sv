// Buffer port assertions

module qtm_buf_checker
  import qtm_pkg::*;
#(
    parameter int unsigned NumClients = 7,
    parameter logic [NumClients-1:0] WriteClients = '1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [NumClients-1:0]                   req_valid,
    input logic [NumClients-1:0]                   req_ready,
    input logic [NumClients-1:0]                   req_write,
    input logic [NumClients-1:0][BufAddrWidth-1:0] req_addr,
    input logic [NumClients-1:0][MemDataWidth-1:0] req_wdata,
    input logic [NumClients-1:0][MemStrbWidth-1:0] req_wpar,
    input logic [NumClients-1:0]                   rsp_valid
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Sampled reset of the last edges of a read
  logic [BufReadLatency-1:0] rst_history_q;

  always_ff @(posedge clk_i) begin
    rst_history_q <= {rst_history_q[BufReadLatency-2:0], rst_ni};
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    // Hold a request until it is granted
    assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                     req_valid[c] && !req_ready[c] |=> req_valid[c] && $stable(
        req_write[c]
    ) && $stable(
        req_addr[c]
    ) && $stable(
        req_wdata[c]
    ) && $stable(
        req_wpar[c]
    ))
    else $error("%m: client %0d changed a request before its grant", c);

    // Write only from a port with an encoder
    if (!WriteClients[c]) begin : g_read_only
      assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid[c] |-> !req_write[c])
      else $error("%m: client %0d writes but has no encoder", c);
    end

    // Grant only a request
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_ready[c] |-> req_valid[c])
    else $error("%m: client %0d granted without a request", c);

    // Answer each read once, at the fixed latency
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rst_ni && req_valid[c] && req_ready[c] && !req_write[c] |->
                     ##BufReadLatency rsp_valid[c])
    else $error("%m: client %0d read not answered after %0d cycles", c, BufReadLatency);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (&rst_history_q) && rsp_valid[c] |-> $past(
        req_valid[c] && req_ready[c] && !req_write[c], BufReadLatency
    ))
    else $error("%m: client %0d response without a read", c);
  end

  // One grant per bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumClients-1:0] granted;

    for (genvar c = 0; c < NumClients; c++) begin : g_match
      assign granted[c] = req_valid[c] && req_ready[c] && (req_addr[c][2:0] == 3'(b));
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(granted))
    else $error("%m: bank %0d granted %b", b, granted);
  end

endmodule
