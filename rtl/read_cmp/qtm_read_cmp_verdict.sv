// Read comparator slot verdict

(* keep_hierarchy = "yes" *)
module qtm_read_cmp_verdict
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                       go_i,
    input  logic                       replay_i,
    input  logic                       retried_i,
    input  logic      [ NumSlices-1:0] live_i,
    input  logic      [ NumSlices-1:0] probation_i,
    input  logic                       ref_valid_i,
    input  logic      [SliceWidth-1:0] ref_i,
    input  logic      [ NumSlices-1:0] good_i,
    output decision_t                  decision_o
);

  localparam int unsigned CountWidth = $clog2(NumSlices + 1);

  logic [ NumSlices-1:0] ref_mask;
  logic [ NumSlices-1:0] others;
  logic [ NumSlices-1:0] good;
  logic [ NumSlices-1:0] good_others;
  logic [ NumSlices-1:0] suspects;
  logic [ NumSlices-1:0] survivor;
  logic [CountWidth-1:0] live_count;
  logic [CountWidth-1:0] good_count;
  logic [CountWidth-1:0] good_other_count;
  logic [CountWidth-1:0] suspect_count;

  // Classify the live slices
  always_comb begin
    ref_mask = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      ref_mask[s] = ref_valid_i && (ref_i == SliceWidth'(s));
    end
    others = live_i & ~ref_mask;
    good = live_i & good_i;
    good_others = good & others;
    suspects = live_i & probation_i;
    survivor = live_i & ~probation_i;
    live_count = '0;
    good_count = '0;
    good_other_count = '0;
    suspect_count = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      live_count += CountWidth'(live_i[s]);
      good_count += CountWidth'(good[s]);
      good_other_count += CountWidth'(good_others[s]);
      suspect_count += CountWidth'(suspects[s]);
    end
  end

  // Apply the verdict table, or the replay rules
  always_comb begin
    decision_o = '0;
    if (go_i) begin
      if (replay_i) begin
        if (live_count == CountWidth'(1)) begin
          decision_o.send    = (good != '0);
          decision_o.refetch = (good == '0);
        end else if (good_count >= CountWidth'(2)) begin
          decision_o.send = 1'b1;
        end else if ((live_count == CountWidth'(NumSlices)) && !retried_i) begin
          // The two others may agree with each other, so fetch once more with another reference
          decision_o.refetch = 1'b1;
        end else begin
          decision_o.error = 1'b1;
        end
      end else if (live_count == CountWidth'(NumSlices)) begin
        if (good_others == others) begin
          decision_o.send = 1'b1;
        end else if (good_other_count != '0) begin
          decision_o.send    = 1'b1;
          decision_o.voteout = others & ~good_others;
        end else begin
          decision_o.refetch = 1'b1;
          decision_o.voteout = ref_mask;
        end
      end else if (live_count == CountWidth'(2)) begin
        if (good == live_i) begin
          decision_o.send = 1'b1;
        end else if (good == '0) begin
          // Both survivors disagree with a reference that has left, so nothing tells them
          // apart. Fetch again rather than halt.
          decision_o.refetch = 1'b1;
        end else if (suspect_count == CountWidth'(1)) begin
          decision_o.voteout = suspects;
          if ((good & survivor) != '0) begin
            decision_o.send = 1'b1;
          end else begin
            decision_o.refetch = 1'b1;
          end
        end else begin
          decision_o.halt = 1'b1;
        end
      end else begin
        decision_o.send    = (good != '0);
        decision_o.refetch = (good == '0);
      end
    end
  end

endmodule
