// Voter port recorder

module qtm_voter_port_dump
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_enable_i,
    input logic cfg_allow_simplex_i,
    input logic [TimerWidth-1:0] cfg_skew_limit_i,
    input logic [TimerWidth-1:0] cfg_pio_read_timeout_i,
    input logic halt_i,
    input logic join_hold_i,
    input logic [NumSlices-1:0] slice_valid_i,
    input pio_op_t [NumSlices-1:0] slice_op_i,
    input logic [NumSlices-1:0] slice_parity_i,
    input logic [NumSlices-1:0] slice_ready_o,
    input logic [NumSlices-1:0] member_live_i,
    input logic [NumSlices-1:0] member_joining_i,
    input logic [NumSlices-1:0] member_probation_i,
    input logic tx_valid_o,
    input tx_req_t tx_req_o,
    input logic tx_pio_o,
    input logic tx_port_o,
    input logic tx_ready_i,
    input logic tx_done_valid_i,
    input logic [SeqWidth-1:0] tx_done_seq_i,
    input logic [TagWidth-1:0] tx_done_tag_i,
    input logic local_req_valid_o,
    input logic local_req_write_o,
    input logic [PioLocalWidth-1:0] local_req_addr_o,
    input logic [PioDataWidth-1:0] local_req_wdata_o,
    input logic [NumSlices-1:0][PioDataWidth-1:0] local_req_slice_wdata_o,
    input logic [PioStrbWidth-1:0] local_req_strb_o,
    input logic local_req_ready_i,
    input logic local_rsp_valid_i,
    input logic [PioDataWidth-1:0] local_rsp_rdata_i,
    input logic local_rsp_err_i,
    input logic rdval_valid_o,
    input inb_op_t rdval_op_o,
    input logic rdval_ready_i,
    input logic [3:0] rsp_valid_i,
    input logic [3:0][NodeWidth-1:0] rsp_node_i,
    input logic [3:0][SeqWidth-1:0] rsp_seq_i,
    input logic [3:0][TagWidth-1:0] rsp_tag_i,
    input logic [3:0][LenWidth-1:0] rsp_len_i,
    input logic [3:0][PioDataWidth-1:0] rsp_data_i,
    input logic [3:0] rsp_err_i,
    input logic [NumSlices-1:0] voteout_req_o,
    input vo_reason_e [NumSlices-1:0] voteout_reason_o,
    input logic voteout_halt_o,
    input evt_t evt_o,
    input logic decided_o,
    input pio_op_t decided_op_o
);

  int fd;
  string path;

  // Open the record named by the plusarg and write the column names
  initial begin
    fd = 0;
    if ($value$plusargs("voter_dump=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $error("cannot open the voter port record %s", path);
      end else begin
        $display("voter ports recorded to %s", path);
        $fwrite(fd, "rst_ni:1 cfg_enable_i:1 cfg_allow_simplex_i:1 cfg_skew_limit_i:%0d ",
                TimerWidth);
        $fwrite(fd, "cfg_pio_read_timeout_i:%0d halt_i:1 join_hold_i:1 slice_valid_i:%0d ",
                TimerWidth, NumSlices);
        $fwrite(fd, "slice_op_i:%0d slice_parity_i:%0d slice_ready_o:%0d member_live_i:%0d ",
                $bits(slice_op_i), NumSlices, NumSlices, NumSlices);
        $fwrite(fd, "member_joining_i:%0d member_probation_i:%0d tx_valid_o:1 tx_req_o:%0d ",
                NumSlices, NumSlices, $bits(tx_req_o));
        $fwrite(fd, "tx_pio_o:1 tx_port_o:1 tx_ready_i:1 tx_done_valid_i:1 tx_done_seq_i:%0d ",
                SeqWidth);
        $fwrite(fd, "tx_done_tag_i:%0d local_req_valid_o:1 local_req_write_o:1 ", TagWidth);
        $fwrite(fd, "local_req_addr_o:%0d local_req_wdata_o:%0d local_req_slice_wdata_o:%0d ",
                PioLocalWidth, PioDataWidth, $bits(local_req_slice_wdata_o));
        $fwrite(fd, "local_req_strb_o:%0d local_req_ready_i:1 local_rsp_valid_i:1 ", PioStrbWidth);
        $fwrite(fd, "local_rsp_rdata_i:%0d local_rsp_err_i:1 rdval_valid_o:1 rdval_op_o:%0d ",
                PioDataWidth, $bits(rdval_op_o));
        $fwrite(fd, "rdval_ready_i:1 rsp_valid_i:4 rsp_node_i:%0d rsp_seq_i:%0d rsp_tag_i:%0d ",
                $bits(rsp_node_i), $bits(rsp_seq_i), $bits(rsp_tag_i));
        $fwrite(fd, "rsp_len_i:%0d rsp_data_i:%0d rsp_err_i:4 voteout_req_o:%0d ",
                $bits(rsp_len_i), $bits(rsp_data_i), NumSlices);
        $fwrite(fd, "voteout_reason_o:%0d voteout_halt_o:1 evt_o:%0d decided_o:1 decided_op_o:%0d\n",
                $bits(voteout_reason_o), $bits(evt_o), $bits(decided_op_o));
      end
    end
  end

  // Write the values that the clock edge takes, one line a cycle
  always @(posedge clk_i) begin
    if (fd != 0) begin
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h ",
              $sampled(rst_ni), $sampled(cfg_enable_i), $sampled(cfg_allow_simplex_i),
              $sampled(cfg_skew_limit_i), $sampled(cfg_pio_read_timeout_i), $sampled(halt_i),
              $sampled(join_hold_i), $sampled(slice_valid_i), $sampled(slice_op_i),
              $sampled(slice_parity_i), $sampled(slice_ready_o), $sampled(member_live_i),
              $sampled(member_joining_i), $sampled(member_probation_i), $sampled(tx_valid_o),
              $sampled(tx_req_o), $sampled(tx_pio_o), $sampled(tx_port_o), $sampled(tx_ready_i),
              $sampled(tx_done_valid_i), $sampled(tx_done_seq_i), $sampled(tx_done_tag_i));
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              $sampled(local_req_valid_o), $sampled(local_req_write_o),
              $sampled(local_req_addr_o), $sampled(local_req_wdata_o),
              $sampled(local_req_slice_wdata_o), $sampled(local_req_strb_o),
              $sampled(local_req_ready_i), $sampled(local_rsp_valid_i),
              $sampled(local_rsp_rdata_i), $sampled(local_rsp_err_i), $sampled(rdval_valid_o),
              $sampled(rdval_op_o), $sampled(rdval_ready_i), $sampled(rsp_valid_i),
              $sampled(rsp_node_i), $sampled(rsp_seq_i), $sampled(rsp_tag_i), $sampled(rsp_len_i),
              $sampled(rsp_data_i), $sampled(rsp_err_i), $sampled(voteout_req_o),
              $sampled(voteout_reason_o), $sampled(voteout_halt_o), $sampled(evt_o),
              $sampled(decided_o), $sampled(decided_op_o));
    end
  end

  final begin
    if (fd != 0) begin
      $fclose(fd);
    end
  end

endmodule

// Record every voter instance's ports when the plusarg names a file
bind qtm_pio_voter qtm_voter_port_dump u_port_dump (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_enable_i           (cfg_i.enable),
    .cfg_allow_simplex_i    (cfg_i.allow_simplex),
    .cfg_skew_limit_i       (cfg_i.skew_limit),
    .cfg_pio_read_timeout_i (cfg_i.pio_read_timeout),
    .halt_i                 (halt_i),
    .join_hold_i            (join_hold_i),
    .slice_valid_i          ({slice2_op.valid, slice1_op.valid, slice0_op.valid}),
    .slice_op_i             ({slice2_op.op, slice1_op.op, slice0_op.op}),
    .slice_parity_i         ({slice2_op.parity, slice1_op.parity, slice0_op.parity}),
    .slice_ready_o          ({slice2_op.ready, slice1_op.ready, slice0_op.ready}),
    .member_live_i          (member.live),
    .member_joining_i       (member.joining),
    .member_probation_i     (member.probation),
    .tx_valid_o             (tx_req.valid),
    .tx_req_o               (tx_req.req),
    .tx_pio_o               (tx_req.pio),
    .tx_port_o              (tx_req.port),
    .tx_ready_i             (tx_req.ready),
    .tx_done_valid_i        (tx_req.done_valid),
    .tx_done_seq_i          (tx_req.done_seq),
    .tx_done_tag_i          (tx_req.done_tag),
    .local_req_valid_o      (local_reg.req_valid),
    .local_req_write_o      (local_reg.req_write),
    .local_req_addr_o       (local_reg.req_addr),
    .local_req_wdata_o      (local_reg.req_wdata),
    .local_req_slice_wdata_o(local_reg.req_slice_wdata),
    .local_req_strb_o       (local_reg.req_strb),
    .local_req_ready_i      (local_reg.req_ready),
    .local_rsp_valid_i      (local_reg.rsp_valid),
    .local_rsp_rdata_i      (local_reg.rsp_rdata),
    .local_rsp_err_i        (local_reg.rsp_err),
    .rdval_valid_o          (rdval_op.valid),
    .rdval_op_o             (rdval_op.op),
    .rdval_ready_i          (rdval_op.ready),
    .rsp_valid_i            ({fail2.valid, fail1.valid, fail0.valid, fabric_rsp.valid}),
    .rsp_node_i             ({fail2.node, fail1.node, fail0.node, fabric_rsp.node}),
    .rsp_seq_i              ({fail2.seq, fail1.seq, fail0.seq, fabric_rsp.seq}),
    .rsp_tag_i              ({fail2.tag, fail1.tag, fail0.tag, fabric_rsp.tag}),
    .rsp_len_i              ({fail2.len, fail1.len, fail0.len, fabric_rsp.len}),
    .rsp_data_i             ({fail2.data, fail1.data, fail0.data, fabric_rsp.data}),
    .rsp_err_i              ({fail2.err, fail1.err, fail0.err, fabric_rsp.err}),
    .voteout_req_o          (voteout.req),
    .voteout_reason_o       (voteout.reason),
    .voteout_halt_o         (voteout.halt),
    .evt_o                  (evt.evt),
    .decided_o              (decided_o),
    .decided_op_o           (decided_op_o)
);
