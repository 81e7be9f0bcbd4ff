// Objects that wait for a continuation pass, and the compares that hold back
// every port operation on them

`include "asu_assert.svh"

module asu_sobj_cont
  import asu_pkg::*;
#(
    parameter  int unsigned Depth     = 4,
    localparam int unsigned FillWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     push_i,
    input  obj_idx_t                 push_object_i,
    input  logic                     pop_i,
    output obj_idx_t                 head_object_o,
    output logic     [FillWidth-1:0] count_o,
    output logic     [FillWidth-1:0] room_o,

    // Objects offered at the ports
    input  obj_idx_t core_object_i,
    output logic     core_blocked_o,
    input  obj_idx_t doorbell_object_i,
    output logic     doorbell_blocked_o,
    input  obj_idx_t command_object_i,
    output logic     command_blocked_o,
    input  obj_idx_t link_object_i,
    output logic     link_blocked_o
);

  localparam int unsigned PointerWidth = $clog2(Depth);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [FillWidth-1:0] fill_t;

  obj_idx_t             object_q        [Depth];
  logic     [Depth-1:0] valid_q;
  pointer_t             write_pointer_q;
  pointer_t             read_pointer_q;
  fill_t                count;

  function automatic logic queued(input obj_idx_t obj, input logic [Depth-1:0] valid,
                                  input obj_idx_t objects[Depth]);
    logic found;
    found = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      found |= valid[k] && (objects[k] == obj);
    end
    return found;
  endfunction

  // Pointers wrap by overflow, so Depth is a power of two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      if (pop_i) begin
        valid_q[read_pointer_q] <= 1'b0;
        read_pointer_q          <= read_pointer_q + 1'b1;
      end
      if (push_i) begin
        valid_q[write_pointer_q] <= 1'b1;
        write_pointer_q          <= write_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      object_q[write_pointer_q] <= push_object_i;
    end
  end

  assign count              = fill_t'($countones(valid_q));
  assign head_object_o      = object_q[read_pointer_q];
  assign count_o            = count;
  assign room_o             = fill_t'(Depth) - count;

  // Port holds
  assign core_blocked_o     = queued(core_object_i, valid_q, object_q);
  assign doorbell_blocked_o = queued(doorbell_object_i, valid_q, object_q);
  assign command_blocked_o  = queued(command_object_i, valid_q, object_q);
  assign link_blocked_o     = queued(link_object_i, valid_q, object_q);

  // Assertions
  if (Depth != 2 ** PointerWidth) begin : g_depth_check
    $error("asu_sobj_cont: Depth must be a power of two");
  end

  `ASU_ASSERT_NEVER(Overflow_A, push_i && !pop_i && (count == fill_t'(Depth)))
  `ASU_ASSERT_NEVER(Underflow_A, pop_i && (count == '0))
  `ASU_ASSERT_NEVER(QueuedTwice_A, push_i && queued(push_object_i, valid_q, object_q))

endmodule
