// Membership state seen by every unit

interface qtm_member_if;
  import qtm_pkg::*;

  logic [NumSlices-1:0] live;
  logic [NumSlices-1:0] joining;
  logic [NumSlices-1:0] probation;
  logic [NumSlices-1:0] live_n;  // complement of live, from a register of its own
  logic [NumSlices-1:0] probation_n;  // complement of probation, likewise

  modport owner(output live, joining, probation, live_n, probation_n);
  modport view(input live, joining, probation, live_n, probation_n);
endinterface
