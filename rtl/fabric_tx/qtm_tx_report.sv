// Transmitter report queues

module qtm_tx_report
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [ReportWrites-1:0] upd_push_i,
    input logic [ReportWrites-1:0][$bits(upd_rec_t)-1:0] upd_data_i,
    qtm_node_upd_if.src upd,
    input logic [ReportWrites-1:0] evt_push_i,
    input logic [ReportWrites-1:0][$bits(evt_rec_t)-1:0] evt_data_i,
    qtm_evt_if.src evt,
    input logic fail_valid_i,
    input logic [NodeWidth-1:0] fail_node_i,
    input logic [SeqWidth-1:0] fail_seq_i,
    input logic [TagWidth-1:0] fail_tag_i,
    qtm_rdrsp_if.src pio_fail,
    output logic room_o,
    output logic parity_err_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  // Two cycles of pushes from every writer must fit, because the ACK stage pushes a cycle after
  // its room check
  localparam int unsigned RoomLimit = QueueDepth - ReportWrites - 1;

  // Destination updates
  upd_rec_t upd_head;
  logic upd_valid;
  logic upd_parity_err;
  logic upd_overflow;
  logic [CountWidth-1:0] upd_count;

  qtm_tx_fifo #(
      .Width ($bits(upd_rec_t)),
      .Depth (QueueDepth),
      .Writes(ReportWrites)
  ) u_upd_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(upd_push_i),
      .data_i(upd_data_i),
      .valid_o(upd_valid),
      .pop_i(upd.ready),
      .data_o(upd_head),
      .count_o(upd_count),
      .overflow_o(upd_overflow),
      .parity_err_o(upd_parity_err)
  );

  typedef upd.node_op_e node_op_t;
  assign upd.valid = upd_valid;
  assign upd.op = node_op_t'(upd_head.op);
  assign upd.node = upd_head.node;
  assign upd.port = upd_head.port;

  // Events, one a cycle
  evt_rec_t evt_head;
  logic evt_valid;
  logic evt_parity_err;
  logic evt_overflow;
  logic [CountWidth-1:0] evt_count;

  qtm_tx_fifo #(
      .Width ($bits(evt_rec_t)),
      .Depth (QueueDepth),
      .Writes(ReportWrites)
  ) u_evt_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(evt_push_i),
      .data_i(evt_data_i),
      .valid_o(evt_valid),
      .pop_i(1'b1),
      .data_o(evt_head),
      .count_o(evt_count),
      .overflow_o(evt_overflow),
      .parity_err_o(evt_parity_err)
  );

  assign evt.evt = '{valid: evt_valid, code: evt_head.code, info: evt_head.info};

  assign room_o = (upd_count <= CountWidth'(RoomLimit)) && (evt_count <= CountWidth'(RoomLimit));
  assign parity_err_o = upd_parity_err || evt_parity_err;

  // Failed PIO reads
  logic fail_valid_q;
  logic [NodeWidth-1:0] fail_node_q;
  logic [SeqWidth-1:0] fail_seq_q;
  logic [TagWidth-1:0] fail_tag_q;
  logic fail_parity_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_valid_q  <= 1'b0;
      fail_node_q   <= '0;
      fail_seq_q    <= '0;
      fail_tag_q    <= '0;
      fail_parity_q <= 1'b0;
    end else begin
      fail_valid_q <= fail_valid_i;
      if (fail_valid_i) begin
        fail_node_q   <= fail_node_i;
        fail_seq_q    <= fail_seq_i;
        fail_tag_q    <= fail_tag_i;
        fail_parity_q <= ^{fail_seq_i, fail_tag_i};
      end
    end
  end

  assign pio_fail.valid = fail_valid_q;
  assign pio_fail.node = fail_node_q;
  assign pio_fail.seq = fail_seq_q;
  assign pio_fail.tag = fail_tag_q;
  assign pio_fail.data = '0;
  assign pio_fail.len = '0;
  assign pio_fail.err = 1'b1;
  assign pio_fail.parity = fail_parity_q;

  // Room is checked before every push, so the overflow flags only feed the assertions
  logic unused;
  assign unused = ^{upd_overflow, evt_overflow};

endmodule
