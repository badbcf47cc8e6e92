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
    output cfg_parity_t cfg_parity_o,
    output logic halt_b_o,
    output logic join_hold_b_o,
    output logic [NumSlices-1:0] slice_valid_b_o,
    output logic [NumSlices-1:0] member_live_n_o,
    output logic [NumSlices-1:0] member_probation_n_o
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

endmodule
