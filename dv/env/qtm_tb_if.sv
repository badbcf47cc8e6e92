// Testbench bus interfaces

// Slice PIO, 64-bit AXI4 (the slice model is the manager)
interface qtm_tb_pio_if (
    input logic clk_i
);
  import qtm_pkg::*;

  logic awvalid;
  logic awready;
  logic [PioIdWidth-1:0] awid;
  logic [PioAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [PioDataWidth-1:0] wdata;
  logic [PioStrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [PioIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [PioIdWidth-1:0] arid;
  logic [PioAddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [PioIdWidth-1:0] rid;
  logic [PioDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
endinterface

// Slice memory, 256-bit AXI4 (the memory model is the subordinate)
interface qtm_tb_mem_if (
    input logic clk_i
);
  import qtm_pkg::*;

  logic awvalid;
  logic awready;
  logic [MemIdWidth-1:0] awid;
  logic [MemAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [MemDataWidth-1:0] wdata;
  logic [MemStrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [MemIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [MemIdWidth-1:0] arid;
  logic [MemAddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [MemIdWidth-1:0] rid;
  logic [MemDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
endinterface

// One direction of a fabric port, 128-bit AXI4-Stream
interface qtm_tb_stream_if (
    input logic clk_i
);
  import qtm_pkg::*;

  logic tvalid;
  logic tready;
  logic [FabDataWidth-1:0] tdata;
  logic [FabKeepWidth-1:0] tkeep;
  logic tlast;
endinterface

// Service processor APB4
interface qtm_tb_apb_if (
    input logic clk_i
);
  import qtm_pkg::*;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
endinterface
