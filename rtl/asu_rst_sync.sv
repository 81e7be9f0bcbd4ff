// Reset synchronizer, asynchronous assert and two-flop synchronous release

`include "asu_assert.svh"

module asu_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_no = sync_q[Stages-1];

  // Assertions
  `ASU_ASSERT_KNOWN(OutputKnown_A, rst_sync_no)

endmodule
