// Acceptance sequence checks for the proof

module qtm_rx_accept_formal_checker
  import qtm_pkg::*;
#(
    parameter logic [NodeWidth-1:0] Node = '0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       sweep_done,
    input logic                       commit,
    input logic                       deny,
    input pkt_hdr_t                   hdr,
    input logic                       table_we,
    input logic     [            6:0] table_waddr,
    input logic     [           63:0] table_wdata,
    input logic     [           63:0] table_wmask,
    input logic                       w_valid,
    input logic     [  NodeWidth-1:0] w_node
);

  localparam int unsigned Low = Node[0] ? 32 : 0;

  // Source record by the rules of the specification
  logic synced_q;
  logic denied_q;
  logic [IncWidth-1:0] inc_q;
  logic [SeqWidth-1:0] expected_q;
  logic [IncWidth-1:0] inc_ahead;
  logic start;
  logic mine;
  logic sweep_write_q;

  // The write port carries the last sweep write in the first swept cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_write_q <= 1'b1;
    end else begin
      sweep_write_q <= !sweep_done;
    end
  end

  assign mine = commit && (hdr.src == Node);
  assign inc_ahead = hdr.inc - inc_q;
  assign start = hdr.sync && (!synced_q || ((inc_ahead != '0) && !inc_ahead[IncWidth-1]));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      denied_q <= 1'b0;
      inc_q <= '0;
      expected_q <= '0;
    end else if (mine) begin
      synced_q <= 1'b1;
      denied_q <= deny;
      inc_q <= hdr.inc;
      expected_q <= hdr.seq + 1'b1;
    end
  end

  always_comb begin
    // Accept only a stream start or the expected number of the current stream
    if (mine) begin
      assert (start || (synced_q && !denied_q && (hdr.inc == inc_q) && (hdr.seq == expected_q)));
    end

    // Write the record only for an accepted packet, with the number advanced by one
    if (!sweep_write_q && table_we && (table_waddr == Node[NodeWidth-1:1]) && table_wmask[Low]) begin
      assert (w_valid && (w_node == Node));
      assert (table_wdata[Low+:SeqWidth] == expected_q);
      assert (table_wdata[Low+SeqWidth+:IncWidth] == inc_q);
      assert (table_wdata[Low+SeqWidth+IncWidth+:2] == (denied_q ? 2'd2 : 2'd1));
    end
  end

endmodule

bind qtm_rx_accept qtm_rx_accept_formal_checker #(
    .Node(8'd4)
) u_formal_node4 (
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

bind qtm_rx_accept qtm_rx_accept_formal_checker #(
    .Node(8'd5)
) u_formal_node5 (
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
