// Register block control of membership

interface qtm_member_ctl_if;
  import qtm_pkg::*;

  logic live_we;  // honoured only while the hub is disabled
  logic [NumSlices-1:0] live_wdata;
  logic probation_we;
  logic [NumSlices-1:0] probation_wdata;
  logic halt_req;  // membership asks self-check to halt

  modport ctl(output live_we, live_wdata, probation_we, probation_wdata, input halt_req);
  modport mbr(input live_we, live_wdata, probation_we, probation_wdata, output halt_req);
endinterface
