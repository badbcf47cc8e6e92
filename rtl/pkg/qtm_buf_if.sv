// Client port of the shared buffer

interface qtm_buf_if;
  import qtm_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_write;
  logic [BufAddrWidth-1:0] req_addr;  // slot and word
  logic [MemDataWidth-1:0] req_wdata;
  logic [MemStrbWidth-1:0] req_wpar;  // byte parity of req_wdata

  // Read data in request order, BufReadLatency cycles after the handshake
  logic rsp_valid;
  logic [MemDataWidth-1:0] rsp_rdata;
  logic [MemStrbWidth-1:0] rsp_rpar;
  logic rsp_corrected;
  logic rsp_uncorrectable;

  modport client(output req_valid, req_write, req_addr, req_wdata, req_wpar,
                 input req_ready, rsp_valid, rsp_rdata, rsp_rpar, rsp_corrected,
                 rsp_uncorrectable);
  modport server(input req_valid, req_write, req_addr, req_wdata, req_wpar,
                 output req_ready, rsp_valid, rsp_rdata, rsp_rpar, rsp_corrected,
                 rsp_uncorrectable);
endinterface
