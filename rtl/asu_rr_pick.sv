// Round-robin pick that starts above the last request taken

`include "asu_assert.svh"

module asu_rr_pick #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] request_i,
    input  logic             take_i,
    output logic [Width-1:0] grant_o,
    output logic             valid_o
);

  logic [Width-1:0] above_q;
  logic [Width-1:0] above_d;
  logic [Width-1:0] upper_request;
  logic [Width-1:0] upper_grant;
  logic [Width-1:0] any_grant;

  // Two fixed picks, the upper one wins
  assign upper_request = request_i & above_q;

  asu_priority_pick #(
      .Width(Width)
  ) u_upper_pick (
      .request_i(upper_request),
      .grant_o  (upper_grant)
  );

  asu_priority_pick #(
      .Width(Width)
  ) u_any_pick (
      .request_i(request_i),
      .grant_o  (any_grant)
  );

  assign valid_o = |request_i;
  assign grant_o = (|upper_request) ? upper_grant : any_grant;

  // The pointer moves only when the grant is taken, so a stalled taker
  // keeps its turn.
  always_comb begin
    above_d = grant_o << 1;
    for (int unsigned step = 1; step < Width; step = step * 2) begin
      above_d = above_d | (above_d << step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (take_i && valid_o) begin
      above_q <= above_d;
    end
  end

  `ASU_ASSERT(GrantOneHot_A, $onehot0(grant_o))
  `ASU_ASSERT(GrantRequested_A, (grant_o & ~request_i) == '0)
  `ASU_ASSERT(GrantWhenRequested_A, valid_o == (grant_o != '0))

endmodule
