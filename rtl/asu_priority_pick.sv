// Lowest-index pick of one request

module asu_priority_pick #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] request_i,
    output logic [Width-1:0] grant_o
);

  // Bit i of the prefix is set when any request below i is set. The prefix is
  // built in log2(Width) OR stages rather than as a ripple chain.
  logic [Width-1:0] below;

  always_comb begin
    below = request_i << 1;
    for (int unsigned step = 1; step < Width; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign grant_o = request_i & ~below;

endmodule
