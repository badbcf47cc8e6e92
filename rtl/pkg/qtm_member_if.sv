// Membership state seen by every unit

interface qtm_member_if;
  import qtm_pkg::*;

  logic [NumSlices-1:0] live;
  logic [NumSlices-1:0] joining;
  logic [NumSlices-1:0] probation;

  modport owner(output live, joining, probation);
  modport view(input live, joining, probation);
endinterface
