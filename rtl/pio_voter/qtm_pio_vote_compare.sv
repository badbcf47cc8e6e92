// PIO voter copy comparison

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_compare
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input pio_op_t [NumSlices-1:0] copy_i,
    input pio_op_t [NumSlices-1:0] entry_i,
    input pio_op_t dissent_i,
    output logic [NumSlices-1:0] agree_entry_o,
    output logic [NumSlices-1:0] agree_dissent_o
);

  // Compare one copy against a held reference, never on the ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic copies_agree(input pio_op_t reference, input pio_op_t copy);
    logic [PioDataWidth-1:0] data_mask;
    logic [PioStrbWidth-1:0] strb_mask;
    logic header_equal;
    logic strb_equal;
    logic data_equal;
    data_mask = '0;
    strb_mask = '0;
    if (reference.write && !reference.err) begin
      strb_mask = '1;
      if (!is_rendezvous_write(reference)) begin
        data_mask = strobe_mask(reference.strb);
      end
    end
    header_equal = (reference.write == copy.write) && (reference.err == copy.err) &&
        (reference.size == copy.size) && (reference.addr == copy.addr);
    strb_equal = ((reference.strb ^ copy.strb) & strb_mask) == '0;
    data_equal = ((reference.data ^ copy.data) & data_mask) == '0;
    return header_equal && strb_equal && data_equal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      agree_entry_o[s]   = copies_agree(entry_i[s], copy_i[s]);
      agree_dissent_o[s] = copies_agree(dissent_i, copy_i[s]);
    end
  end

endmodule
