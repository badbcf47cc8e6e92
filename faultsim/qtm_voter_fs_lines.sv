// Second lines of the voter's checked inputs

// The sources of these lines lie outside the boundary. Synthesis must keep
// them apart from the first lines, or it folds every input pair into a
// constant and drops the checks from the fault list.
(* keep_hierarchy = "yes" *)
module qtm_voter_fs_lines
  import qtm_pkg::*;
(
    input logic cfg_enable_i,
    input logic cfg_allow_simplex_i,
    input logic [TimerWidth-1:0] cfg_skew_limit_i,
    input logic [TimerWidth-1:0] cfg_pio_read_timeout_i,
    input logic halt_i,
    input logic join_hold_i,
    input logic [NumSlices-1:0] slice_valid_i,
    input logic [NumSlices-1:0] member_live_i,
    input logic [NumSlices-1:0] member_probation_i,
    input logic tx_ready_i,
    input logic local_req_ready_i,
    input logic rdval_ready_i,
    input logic [SeqWidth-1:0] tx_done_seq_i,
    input logic [TagWidth-1:0] tx_done_tag_i,
    input logic [3:0][NodeWidth-1:0] rsp_node_i,
    input logic [3:0][SeqWidth-1:0] rsp_seq_i,
    input logic [3:0][TagWidth-1:0] rsp_tag_i,
    input logic [3:0][LenWidth-1:0] rsp_len_i,
    input logic [3:0][PioDataWidth-1:0] rsp_data_i,
    input logic [3:0] rsp_err_i,
    output cfg_parity_t cfg_parity_o,
    output logic halt_b_o,
    output logic join_hold_b_o,
    output logic [NumSlices-1:0] slice_valid_b_o,
    output logic [NumSlices-1:0] member_live_n_o,
    output logic [NumSlices-1:0] member_probation_n_o,
    output logic tx_ready_b_o,
    output logic local_req_ready_b_o,
    output logic rdval_ready_b_o,
    output logic tx_done_parity_o,
    output logic [3:0] rsp_parity_o
);

  // Store the parity of each configuration register
  assign cfg_parity_o.ctrl = ^{cfg_enable_i, cfg_allow_simplex_i};
  assign cfg_parity_o.skew_limit = ^cfg_skew_limit_i;
  assign cfg_parity_o.pio_read_timeout = ^cfg_pio_read_timeout_i;

  // Copy the lines and the complements
  assign halt_b_o = halt_i;
  assign join_hold_b_o = join_hold_i;
  assign slice_valid_b_o = slice_valid_i;
  assign member_live_n_o = ~member_live_i;
  assign member_probation_n_o = ~member_probation_i;
  assign tx_ready_b_o = tx_ready_i;
  assign local_req_ready_b_o = local_req_ready_i;
  assign rdval_ready_b_o = rdval_ready_i;

  // Give the allocation result, the response and the failures their parity
  assign tx_done_parity_o = ^{tx_done_seq_i, tx_done_tag_i};
  assign rsp_parity_o[0] = ^{rsp_node_i[0], rsp_seq_i[0], rsp_tag_i[0], rsp_len_i[0], rsp_data_i[0],
      rsp_err_i[0]};
  for (genvar r = 1; r < 4; r++) begin : g_fail
    assign rsp_parity_o[r] = ^{rsp_seq_i[r], rsp_tag_i[r]};
  end

endmodule
