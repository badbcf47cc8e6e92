// Read comparator slot descriptors

module qtm_read_cmp_desc
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  write_i,
    input  logic  [SlotWidth-1:0] write_slot_i,
    input  desc_t                 write_desc_i,
    input  logic                  release_read_i,
    input  logic  [SlotWidth-1:0] release_slot_i,
    input  logic                  release_check_i,
    output desc_t                 release_desc_o,
    input  logic                  refetch_read_i,
    input  logic  [SlotWidth-1:0] refetch_slot_i,
    input  logic                  refetch_check_i,
    output desc_t                 refetch_desc_o,
    input  logic                  done_read_i,
    input  logic  [SlotWidth-1:0] done_slot_i,
    output desc_t                 done_desc_o,
    output logic                  parity_err_o
);

  typedef struct packed {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
    logic [LenWidth-1:0] len;
    logic [MemAddrWidth-1:0] addr;
  } release_word_t;

  typedef struct packed {
    logic [LenWidth-1:0] len;
    logic [MemAddrWidth-1:0] addr;
  } refetch_word_t;

  typedef struct packed {
    logic port;
    logic [TxEntryWidth-1:0] entry;
  } done_word_t;

  localparam int unsigned ReleaseWidth = $bits(release_word_t) + 1;
  localparam int unsigned RefetchWidth = $bits(refetch_word_t) + 1;

  release_word_t release_word;
  refetch_word_t refetch_word;
  done_word_t done_word;
  logic [ReleaseWidth-1:0] release_rdata;
  logic [RefetchWidth-1:0] refetch_rdata;
  release_word_t release_read;
  refetch_word_t refetch_read;
  done_word_t [NumSlots-1:0] done_q;
  logic [NumSlots-1:0] done_parity_q;
  logic [2:0] read_err;

  assign release_word = '{
          node: write_desc_i.node,
          seq: write_desc_i.seq,
          tag: write_desc_i.tag,
          len: write_desc_i.len,
          addr: write_desc_i.addr
      };
  assign refetch_word = '{len: write_desc_i.len, addr: write_desc_i.addr};
  assign done_word = '{port: write_desc_i.port, entry: write_desc_i.entry};

  // Keep one copy for each reader that can wait a cycle, each word with even parity
  qtm_ram_1r1w #(
      .Width (ReleaseWidth),
      .Depth (NumSlots),
      .Macros(1'b1)
  ) u_release_ram (
      .clk_i  (clk_i),
      .re_i   (release_read_i),
      .raddr_i(release_slot_i),
      .rdata_o(release_rdata),
      .we_i   (write_i),
      .waddr_i(write_slot_i),
      .wdata_i({^release_word, release_word}),
      .wmask_i('1)
  );

  qtm_ram_1r1w #(
      .Width (RefetchWidth),
      .Depth (NumSlots),
      .Macros(1'b1)
  ) u_refetch_ram (
      .clk_i  (clk_i),
      .re_i   (refetch_read_i),
      .raddr_i(refetch_slot_i),
      .rdata_o(refetch_rdata),
      .we_i   (write_i),
      .waddr_i(write_slot_i),
      .wdata_i({^refetch_word, refetch_word}),
      .wmask_i('1)
  );

  // Keep the replay answer fields in flops, read in the cycle of the verdict
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= '0;
      done_parity_q <= '0;
    end else if (write_i) begin
      done_q[write_slot_i] <= done_word;
      done_parity_q[write_slot_i] <= ^done_word;
    end
  end

  // Unpack and check
  assign release_read = release_rdata[ReleaseWidth-2:0];
  assign refetch_read = refetch_rdata[RefetchWidth-2:0];

  always_comb begin
    release_desc_o = '0;
    release_desc_o.node = release_read.node;
    release_desc_o.seq = release_read.seq;
    release_desc_o.tag = release_read.tag;
    release_desc_o.len = release_read.len;
    release_desc_o.addr = release_read.addr;
    refetch_desc_o = '0;
    refetch_desc_o.len = refetch_read.len;
    refetch_desc_o.addr = refetch_read.addr;
    done_desc_o = '0;
    done_desc_o.port = done_q[done_slot_i].port;
    done_desc_o.entry = done_q[done_slot_i].entry;
  end

  assign read_err[0]  = release_check_i && (^release_rdata);
  assign read_err[1]  = refetch_check_i && (^refetch_rdata);
  assign read_err[2]  = done_read_i && ((^done_q[done_slot_i]) != done_parity_q[done_slot_i]);
  assign parity_err_o = (read_err != '0);

  // The replay flag is kept in the slot state
  logic unused;
  assign unused = write_desc_i.replay;

endmodule
