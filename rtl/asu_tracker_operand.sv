// Second 64-bit operands of the tracker entries: CAS compare values and arm read words

`include "asu_assert.svh"

module asu_tracker_operand
  import asu_pkg::*;
#(
    parameter int unsigned Depth      = 8,
    parameter int unsigned IndexWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  logic                   take_i,
    input  data_t                  take_data_i,
    output logic  [IndexWidth-1:0] take_index_o,
    output logic                   full_o,

    // Entry freed
    input logic                  free_i,
    input logic [IndexWidth-1:0] free_index_i,

    // READ_DATA of an arm
    input logic                   fill_i,
    input logic  [IndexWidth-1:0] fill_index_i,
    input data_t                  fill_data_i,

    // Issue
    input  logic  [IndexWidth-1:0] read_index_i,
    output data_t                  read_data_o,

    output logic [Depth-1:0] valid_o
);

  typedef logic [Depth-1:0] operand_vec_t;
  typedef logic [IndexWidth-1:0] operand_idx_t;

  operand_vec_t             operand_valid_q;
  operand_vec_t             operand_valid_d;
  logic                     operand_room_q;
  data_t        [Depth-1:0] operand_q;
  operand_vec_t             operand_pick;
  operand_idx_t             operand_pick_index;

  // Free entry
  asu_priority_pick #(
      .Width(Depth)
  ) u_operand_pick (
      .request_i(~operand_valid_q),
      .grant_o  (operand_pick)
  );

  asu_onehot_index #(
      .Width(Depth)
  ) u_operand_index (
      .onehot_i(operand_pick),
      .index_o (operand_pick_index)
  );

  // Take and free
  always_comb begin
    operand_valid_d = operand_valid_q;
    if (free_i) begin
      operand_valid_d[free_index_i] = 1'b0;
    end
    if (take_i) begin
      operand_valid_d = operand_valid_d | operand_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= '0;
      operand_room_q  <= 1'b1;
    end else begin
      operand_valid_q <= operand_valid_d;
      operand_room_q  <= ~&operand_valid_d;
    end
  end

  // Operand store
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Depth; k++) begin
      if (take_i && operand_pick[k]) begin
        operand_q[k] <= take_data_i;
      end else if (fill_i && fill_index_i == operand_idx_t'(k)) begin
        operand_q[k] <= fill_data_i;
      end
    end
  end

  assign take_index_o = operand_pick_index;
  assign full_o       = ~operand_room_q;
  assign read_data_o  = operand_q[read_index_i];
  assign valid_o      = operand_valid_q;

  `ASU_ASSERT(OperandFreedValid_A, free_i |-> operand_valid_q[free_index_i])

  // Picker check only, because the tracker takes no request while the table is full
  `ASU_ASSERT(OperandTakenFree_A, take_i |-> operand_pick != '0)

endmodule
