// Configuration parity check

// The voter builds this check twice and compares the copies, so synthesis
// must not merge them.
(* keep_hierarchy = "yes" *)
module qtm_pio_cfg_check
  import qtm_pkg::*;
(
    input logic enable_i,
    input logic allow_simplex_i,
    input logic [TimerWidth-1:0] skew_limit_i,
    input logic [TimerWidth-1:0] pio_read_timeout_i,
    input cfg_parity_t parity_i,
    output cfg_parity_t error_o
);

  // Check each field against its stored parity
  assign error_o.ctrl             = ^{enable_i, allow_simplex_i, parity_i.ctrl};
  assign error_o.skew_limit       = ^{skew_limit_i, parity_i.skew_limit};
  assign error_o.pio_read_timeout = ^{pio_read_timeout_i, parity_i.pio_read_timeout};

endmodule
