// Read from one slice's memory

interface qtm_memr_if;
  import qtm_pkg::*;

  logic ar_valid;
  logic ar_ready;
  logic [MemAddrWidth-1:0] ar_addr;
  logic [7:0] ar_len;

  logic r_valid;
  logic r_ready;
  logic [MemDataWidth-1:0] r_data;
  logic r_err;
  logic r_last;

  modport mgr(output ar_valid, ar_addr, ar_len, r_ready, input ar_ready, r_valid, r_data, r_err,
              r_last);
  modport sub(input ar_valid, ar_addr, ar_len, r_ready, output ar_ready, r_valid, r_data, r_err,
              r_last);
endinterface
