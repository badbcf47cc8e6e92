// Acceptance sequence advance checks

module qtm_rx_accept_proof_checker
  import qtm_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sweep_done,
    input logic                     commit,
    input logic                     deny,
    // Only the source, number, incarnation and sync flag are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_hdr_t                 hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     table_we,
    input logic     [          6:0] table_waddr,
    input logic     [         63:0] table_wdata,
    // A half is written whole, so its lowest mask bit stands for it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [         63:0] table_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     w_valid,
    input logic     [NodeWidth-1:0] w_node
);

  // Source records by the rules of the specification
  logic [NumNodes-1:0] synced_q;
  logic [NumNodes-1:0] denied_q;
  logic [IncWidth-1:0] inc_q[NumNodes];
  logic [SeqWidth-1:0] expected_q[NumNodes];
  logic [IncWidth-1:0] inc_ahead;
  logic start;
  logic in_stream;
  logic sweep_write_q;

  // The write port carries the last sweep write in the first swept cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_write_q <= 1'b1;
    end else begin
      sweep_write_q <= !sweep_done;
    end
  end

  assign inc_ahead = hdr.inc - inc_q[hdr.src];
  assign start = hdr.sync && (!synced_q[hdr.src] || ((inc_ahead != '0) && !inc_ahead[IncWidth-1]));
  assign in_stream = synced_q[hdr.src] && !denied_q[hdr.src] && (hdr.inc == inc_q[hdr.src]) &&
      (hdr.seq == expected_q[hdr.src]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      synced_q <= '0;
      denied_q <= '0;
    end else if (commit) begin
      synced_q[hdr.src] <= 1'b1;
      denied_q[hdr.src] <= deny;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      inc_q[hdr.src] <= hdr.inc;
      expected_q[hdr.src] <= hdr.seq + 1'b1;
    end
  end

  // Accept only a stream start or the expected number of the current stream
  a_accept_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> start || in_stream)
  else $error("%m: source %0d accepted sequence %0d out of turn", hdr.src, hdr.seq);

  // Write a record only for the packet accepted one cycle before, advanced by one
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic [NodeWidth-1:0] node;
    // The parity and pad bits are checked by the unit itself
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] entry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign node  = {table_waddr, half[0]};
    assign entry = table_wdata[32*half+:32];

    a_write_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !sweep_write_q && table_we && table_wmask[32*half] |-> w_valid && (w_node == node))
    else $error("%m: record of source %0d written without an accepted packet", node);

    a_write_advanced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !sweep_write_q && table_we && table_wmask[32*half] |->
                     (entry[SeqWidth-1:0] == expected_q[node]) &&
                     (entry[SeqWidth+:IncWidth] == inc_q[node]) &&
                     (entry[SeqWidth+IncWidth+:2] == (denied_q[node] ? 2'd2 : 2'd1)))
    else $error("%m: record of source %0d not advanced by one", node);
  end

endmodule

bind qtm_rx_accept qtm_rx_accept_proof_checker u_proof_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sweep_done (sweep_done_q),
    .commit     (d_commit),
    .deny       (d_verdict_q.action == ACT_DENY),
    .hdr        (d_pkt_q.hdr),
    .table_we   (table_we),
    .table_waddr(table_waddr),
    .table_wdata(table_wdata),
    .table_wmask(table_wmask),
    .w_valid    (w_valid_q),
    .w_node     (w_node_q)
);
