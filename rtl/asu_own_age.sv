// Age order of a small set of entries, oldest touch first

`include "asu_assert.svh"

module asu_own_age #(
    parameter int unsigned NumEntries = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumEntries-1:0] touch_i,
    input  logic [NumEntries-1:0] candidate_i,
    output logic [NumEntries-1:0] oldest_o
);

  // older[i][j] is set when entry i was touched before entry j. Only the pairs i < j are
  // stored. Entries touched in the same cycle keep their previous order, so the matrix
  // always describes one total order.
  logic [NumEntries-1:0][NumEntries-1:0] older;

  for (genvar i = 0; i < NumEntries; i++) begin : g_row
    for (genvar j = 0; j < NumEntries; j++) begin : g_col
      if (i < j) begin : g_pair
        logic older_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            older_q <= 1'b1;
          end else if (touch_i[i] && !touch_i[j]) begin
            older_q <= 1'b0;
          end else if (touch_i[j] && !touch_i[i]) begin
            older_q <= 1'b1;
          end
        end

        assign older[i][j] = older_q;
        assign older[j][i] = !older_q;
      end else if (i == j) begin : g_self
        assign older[i][j] = 1'b1;
      end
    end
  end

  // Oldest candidate
  for (genvar i = 0; i < NumEntries; i++) begin : g_oldest
    assign oldest_o[i] = candidate_i[i] && &(older[i] | ~candidate_i);
  end

`ifndef SYNTHESIS
  `ASU_ASSERT(OldestOneHot_A, $onehot0(oldest_o))
  `ASU_ASSERT(OldestFound_A, (|candidate_i) == (|oldest_o))
`endif

endmodule
