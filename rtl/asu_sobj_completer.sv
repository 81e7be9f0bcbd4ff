// Kept completers of combined barriers, one per object that can be combined.
// The core arrival that completes an object's local count is kept here
// instead of in the waiter pool. Its answer is owed once a release, abort,
// rewrite or parity error meets it, and owed answers enter the response
// queue lowest object first whenever the engine leaves a place free.

`include "asu_assert.svh"

module asu_sobj_completer
  import asu_pkg::*;
#(
    parameter  int unsigned NumKept     = NumCombined,
    localparam int unsigned ObjectWidth = (NumKept > 1) ? $clog2(NumKept) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup for the read stage
    input  logic [ObjectWidth-1:0] lookup_i,
    output logic                   kept_o,

    // Object of the compute stage
    input logic    [ObjectWidth-1:0] object_i,
    input logic                      keep_i,
    input source_t                   source_i,
    input tag_t                      tag_i,
    input logic                      answer_i,
    input logic                      error_i,
    input logic                      generation_i,

    // Owed answers
    output logic      owed_o,
    output core_rsp_t answer_o,
    input  logic      take_i
);

  typedef enum logic [1:0] {
    COMPLETER_NONE = 2'd0,
    COMPLETER_KEPT = 2'd1,
    COMPLETER_OWED = 2'd2
  } completer_state_e;

  typedef logic [ObjectWidth-1:0] object_t;
  typedef logic [NumKept-1:0] kept_vec_t;

  completer_state_e state_q     [NumKept];
  source_t          source_q    [NumKept];
  tag_t             tag_q       [NumKept];
  logic             error_q     [NumKept];
  logic             generation_q[NumKept];

  kept_vec_t        owed;
  kept_vec_t        first_owed;
  object_t          pick;

  for (genvar i = 0; i < NumKept; i++) begin : g_owed
    assign owed[i] = state_q[i] == COMPLETER_OWED;
  end

  // Lowest owed answer first
  assign first_owed = owed & (~owed + 1'b1);

  asu_onehot_index #(
      .Width(NumKept)
  ) u_pick (
      .onehot_i(first_owed),
      .index_o (pick)
  );

  assign kept_o = state_q[lookup_i] == COMPLETER_KEPT;
  assign owed_o = |owed;

  always_comb begin
    answer_o.data   = error_q[pick] ? '0 : data_t'(generation_q[pick]);
    answer_o.status = error_q[pick] ? ST_ERROR : ST_OK;
    answer_o.source = source_q[pick];
    answer_o.tag    = tag_q[pick];
  end

  // A keep moves a free entry and an answer a kept one, while a take frees
  // an owed one, so no two of them name the same object in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumKept; i++) begin
        state_q[i] <= COMPLETER_NONE;
      end
    end else begin
      if (take_i) begin
        state_q[pick] <= COMPLETER_NONE;
      end
      if (keep_i) begin
        state_q[object_i] <= COMPLETER_KEPT;
      end
      if (answer_i) begin
        state_q[object_i] <= COMPLETER_OWED;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_i) begin
      source_q[object_i] <= source_i;
      tag_q[object_i]    <= tag_i;
    end
    if (answer_i) begin
      error_q[object_i]      <= error_i;
      generation_q[object_i] <= generation_i;
    end
  end

  // Assertions
  `ASU_ASSERT_KNOWN(ControlKnown_A, {keep_i, answer_i, take_i})
  `ASU_ASSERT_NEVER(KeepAndAnswer_A, keep_i && answer_i)
  `ASU_ASSERT_NEVER(KeepBusy_A, keep_i && (state_q[object_i] != COMPLETER_NONE))
  `ASU_ASSERT_NEVER(AnswerNotKept_A, answer_i && (state_q[object_i] != COMPLETER_KEPT))
  `ASU_ASSERT_NEVER(TakeNotOwed_A, take_i && !owed_o)
  `ASU_ASSERT_NEVER(TakeMeetsCompute_A, take_i && (keep_i || answer_i) && (pick == object_i))
  `ASU_COVER(Kept_C, keep_i)
  `ASU_COVER(AnsweredOk_C, answer_i && !error_i)
  `ASU_COVER(AnsweredError_C, answer_i && error_i)
  `ASU_COVER(TwoOwed_C, !$onehot0(owed))

endmodule
