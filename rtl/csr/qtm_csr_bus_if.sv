// Register access between the APB decode and one register group

interface qtm_csr_bus_if;
  import qtm_pkg::*;

  // Access from the decode
  logic [ApbAddrWidth-1:0] addr;
  logic write;  // a mapped write completes
  logic [ApbDataWidth-1:0] written;  // write data with unstrobed bytes cleared
  logic [ApbDataWidth-1:0] merged;  // read value with the strobed bytes replaced

  // Read value at addr, all zero when the group does not hold addr
  logic hit;
  logic [ApbDataWidth-1:0] rdata;

  modport host(output addr, write, written, merged, input hit, rdata);
  modport regs(input addr, write, written, merged, output hit, rdata);
endinterface
