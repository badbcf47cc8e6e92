// Ring entry completion from the replicator to the interrupt unit

interface qtm_ring_if;
  import qtm_pkg::*;

  // One pulse per ring entry (INB_IRQ or INB_EVENT) whose own B slice s has
  logic [NumSlices-1:0] done;

  modport src(output done);
  modport dst(input done);
endinterface
