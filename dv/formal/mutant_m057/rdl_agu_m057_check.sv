// Split load order check for mutant m057

module rdl_agu_m057_check (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] merge_i,
    input logic [1:0] first_ordered_i,
    input logic [1:0] second_ordered_i
);

  // Hold reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // A second part meets its held first part with the same order bit
  always_comb begin
    if (rst_ni) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (merge_i[pipe]) begin
          assert (first_ordered_i[pipe] == second_ordered_i[pipe]);
        end
      end
    end
  end

  // Reach a merge of an ordered split load on each pipe
  always_comb begin
    if (rst_ni) begin
      cover (merge_i[0] && first_ordered_i[0]);
      cover (merge_i[1] && first_ordered_i[1]);
    end
  end

endmodule

bind rdl_agu_data rdl_agu_m057_check u_m057 (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .merge_i({g_data[1].second_part && g_data[1].first_present,
              g_data[0].second_part && g_data[0].first_present}),
    .first_ordered_i({g_data[1].first.ordered, g_data[0].first.ordered}),
    .second_ordered_i({g_data[1].stage.ordered, g_data[0].stage.ordered})
);
