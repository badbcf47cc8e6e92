// Vote-out request

interface qtm_voteout_if;
  import qtm_pkg::*;

  logic [NumSlices-1:0] req;
  vo_reason_e [NumSlices-1:0] reason;
  logic halt;  // no slice can be named; halt the hub

  modport src(output req, reason, halt);
  modport dst(input req, reason, halt);
endinterface
