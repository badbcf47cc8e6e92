// Replicated write into one slice's memory

interface qtm_memw_if;
  import qtm_pkg::*;

  logic aw_valid;
  logic aw_ready;
  logic [MemAddrWidth-1:0] aw_addr;
  logic [7:0] aw_len;

  logic w_valid;
  logic w_ready;
  logic [MemDataWidth-1:0] w_data;
  logic [MemStrbWidth-1:0] w_strb;
  logic w_last;

  logic b_valid;
  logic b_ready;
  logic b_err;

  modport mgr(output aw_valid, aw_addr, aw_len, w_valid, w_data, w_strb, w_last, b_ready,
              input aw_ready, w_ready, b_valid, b_err);
  modport sub(input aw_valid, aw_addr, aw_len, w_valid, w_data, w_strb, w_last, b_ready,
              output aw_ready, w_ready, b_valid, b_err);
endinterface
