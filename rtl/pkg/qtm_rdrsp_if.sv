// Outcome of the pending PIO remote read

interface qtm_rdrsp_if;
  import qtm_pkg::*;

  logic valid;
  logic [NodeWidth-1:0] node;  // source of the packet
  logic [SeqWidth-1:0] seq;  // request sequence echoed in the response
  logic [TagWidth-1:0] tag;
  logic [LenWidth-1:0] len;  // payload bytes
  logic [PioDataWidth-1:0] data;
  logic err;
  // Even parity over the fields that the voter reads: every field of a
  // response, the sequence number and tag of a failure
  logic parity;

  modport src(output valid, node, seq, tag, len, data, err, parity);
  modport dst(input valid, node, seq, tag, len, data, err, parity);
endinterface
