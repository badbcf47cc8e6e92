// APB decode and read return

module qtm_csr_apb
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pslverr,

    // Register groups
    qtm_csr_bus_if.host cfg_bus,
    qtm_csr_bus_if.host cmd_bus,
    qtm_csr_bus_if.host acc_bus,
    qtm_csr_bus_if.host evt_bus
);

  localparam int unsigned DataWidth = ApbDataWidth;

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [ApbAddrWidth-1:0] addr_t;

  logic  access;
  logic  ready_q;
  logic  ready;
  logic  error_q;
  word_t read_data_q;
  logic  id_hit;
  word_t current;
  logic  mapped;
  logic  do_write;
  word_t byte_mask;
  word_t written;
  word_t merged;

  // Collect the read value of the addressed group
  assign id_hit = apb_paddr == addr_t'(RegId);
  assign current = (id_hit ? word_t'(IdValue) : '0) | cfg_bus.rdata | cmd_bus.rdata |
      acc_bus.rdata | evt_bus.rdata;
  assign mapped = id_hit || cfg_bus.hit || cmd_bus.hit || acc_bus.hit || evt_bus.hit;

  // APB access with one wait state
  assign access = apb_psel && apb_penable;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      ready_q <= access && !ready_q;
      if (access && !ready_q) begin
        error_q     <= !mapped;
        read_data_q <= (apb_pwrite || !mapped) ? '0 : current;
      end
    end
  end

  // End no transfer in the first reset cycle, before the edge that clears ready_q
  assign ready = ready_q && rst_ni;
  assign apb_pready = ready;
  assign apb_prdata = read_data_q;
  assign apb_pslverr = ready && error_q;
  assign do_write = access && ready && apb_pwrite && !error_q;

  // Merge the strobed bytes
  always_comb begin
    for (int unsigned lane = 0; lane < DataWidth / 8; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign written = apb_pwdata & byte_mask;
  assign merged = (current & ~byte_mask) | written;

  // Pass the access to every group
  assign cfg_bus.addr = apb_paddr;
  assign cfg_bus.write = do_write;
  assign cfg_bus.written = written;
  assign cfg_bus.merged = merged;

  assign cmd_bus.addr = apb_paddr;
  assign cmd_bus.write = do_write;
  assign cmd_bus.written = written;
  assign cmd_bus.merged = merged;

  assign acc_bus.addr = apb_paddr;
  assign acc_bus.write = do_write;
  assign acc_bus.written = written;
  assign acc_bus.merged = merged;

  assign evt_bus.addr = apb_paddr;
  assign evt_bus.write = do_write;
  assign evt_bus.written = written;
  assign evt_bus.merged = merged;

endmodule
