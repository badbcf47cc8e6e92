// Fabric port state between the register block and one transmitter

interface qtm_port_ctl_if;
  logic down;  // the port is down after a link stall
  logic up_req;  // one-cycle pulse: return the port to service

  modport ctl(output up_req, input down);
  modport tx(input up_req, output down);
endinterface
