// Access table lookup from acceptance

interface qtm_acc_lookup_if;
  import qtm_pkg::*;


  logic ready;  // swept and no commit or read-back this cycle
  logic req_valid;
  logic [WindowWidth-1:0] window;
  logic [OffsetWidth-1:0] offset;
  logic [LenWidth-1:0] len;
  logic [NodeWidth-1:0] src;
  logic need_write;
  logic check_range;

  // Result three cycles after the request
  logic rsp_valid;
  logic rsp_allowed;
  logic rsp_parity_err;
  logic [WindowWidth-1:0] rsp_window;
  logic [MemAddrWidth-1:0] rsp_addr;  // slice address, base plus offset

  modport acc(
      output req_valid, window, offset, len, src, need_write, check_range,
      input ready, rsp_valid, rsp_allowed, rsp_parity_err, rsp_window, rsp_addr
  );
  modport tbl(
      input req_valid, window, offset, len, src, need_write, check_range,
      output ready, rsp_valid, rsp_allowed, rsp_parity_err, rsp_window, rsp_addr
  );
  modport mon(
      input req_valid, window, offset, len, src, need_write, check_range, ready, rsp_valid,
      rsp_allowed, rsp_parity_err, rsp_window, rsp_addr
  );
endinterface
