// PIO read value handed to one slice

interface qtm_rdval_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  logic [PioDataWidth-1:0] data;
  logic err;

  modport src(output valid, data, err, input ready);
  modport dst(input valid, data, err, output ready);
  modport mon(input valid, ready, data, err);
endinterface
