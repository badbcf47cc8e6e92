// Voted access to a slice-visible hub register

interface qtm_local_if;
  import qtm_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_write;
  logic [PioLocalWidth-1:0] req_addr;
  logic [PioDataWidth-1:0] req_wdata;  // the majority copy
  logic [NumSlices-1:0][PioDataWidth-1:0] req_slice_wdata;  // each slice's own copy
  logic [PioStrbWidth-1:0] req_strb;

  logic rsp_valid;
  logic [PioDataWidth-1:0] rsp_rdata;
  logic rsp_err;

  modport mgr(output req_valid, req_write, req_addr, req_wdata, req_slice_wdata, req_strb,
              input req_ready, rsp_valid, rsp_rdata, rsp_err);
  modport sub(input req_valid, req_write, req_addr, req_wdata, req_slice_wdata, req_strb,
              output req_ready, rsp_valid, rsp_rdata, rsp_err);
endinterface
