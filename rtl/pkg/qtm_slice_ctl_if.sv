// Register block control of one slice port

interface qtm_slice_ctl_if;
  logic soft_reset_req;  // held until soft_reset_done
  logic soft_reset_done;  // pulse when the reset took effect
  logic in_reset;
  logic busy;  // manager transactions outstanding

  modport ctl(output soft_reset_req, input soft_reset_done, in_reset, busy);
  modport port(input soft_reset_req, output soft_reset_done, in_reset, busy);
endinterface
