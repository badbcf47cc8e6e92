// APB decode assertions

module qtm_csr_apb_checker
  import qtm_pkg::*;
#(
    parameter int unsigned NumGroups = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic apb_psel,
    input logic id_hit_i,
    input logic [NumGroups-1:0] group_hit_i,
    input logic [NumGroups-1:0][ApbDataWidth-1:0] group_rdata_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Each address belongs to one group at most
  assert property (apb_psel |-> $onehot0({id_hit_i, group_hit_i}));

  // A group reads zero outside its own addresses, because the returns are ORed
  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    assert property (apb_psel && !group_hit_i[group] |-> group_rdata_i[group] == '0);
  end

endmodule
