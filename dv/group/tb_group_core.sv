// Core model of one cluster: sends the beats that the test queues for it

module tb_group_core
  import asu_pkg::*;
  import tb_group_pkg::*;
#(
  parameter int unsigned Cluster = 0,
  parameter int unsigned Index = 0
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      req_valid_o,
  output core_req_t req_o,
  output logic      req_hold_o,
  input  logic      req_ready_i
);

  localparam int unsigned Queue = Cluster * GroupRequesters + Index;

  initial begin
    req_valid_o = 1'b0;
    req_hold_o = 1'b0;
    req_o = '0;
  end

  // A beat stays valid until it is taken, and gaps are drawn only between beats. With
  // hold_in_reset the head beat is offered through reset, where it cannot be taken. The
  // first beat of a 64-bit CAS keeps the arbiter on this core until its partner is taken.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_o <= 1'b0;
      if (group.hold_in_reset[Queue] && group.beat_queue[Queue].size() > 0) begin
        req_valid_o <= 1'b1;
        req_o <= group.beat_queue[Queue][0];
      end else begin
        req_valid_o <= 1'b0;
      end
    end else begin
      if (req_valid_o && req_ready_i) void'(group.beat_queue[Queue].pop_front());
      if (!req_valid_o || req_ready_i) begin
        if (group.beat_queue[Queue].size() > 0 && $urandom_range(99) < group.req_valid_pct) begin
          req_valid_o <= 1'b1;
          req_o <= group.beat_queue[Queue][0];
          req_hold_o <= first_cas_beat(group.beat_queue[Queue][0]);
        end else begin
          req_valid_o <= 1'b0;
        end
      end
    end
  end

endmodule
