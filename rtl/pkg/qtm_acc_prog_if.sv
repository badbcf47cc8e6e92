// Access table programming from the register block

interface qtm_acc_prog_if;
  import qtm_pkg::*;

  logic commit;  // one-cycle pulse: write staged into window index
  logic [WindowWidth-1:0] index;
  acc_window_t staged;
  logic busy;  // a commit is in progress

  logic rd_req;  // read back window index
  logic rd_valid;
  acc_window_t rd_data;
  logic rd_parity_err;

  logic inject_parity;  // flip the parity of the next commit

  modport ctl(output commit, index, staged, rd_req, inject_parity, input busy, rd_valid, rd_data,
              rd_parity_err);
  modport tbl(input commit, index, staged, rd_req, inject_parity, output busy, rd_valid, rd_data,
              rd_parity_err);
endinterface
