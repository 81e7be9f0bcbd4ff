// Core response queue of the object engine, and the kept completers of
// combined barriers, one per object that can be combined. The core arrival
// that completes an object's local count is kept here instead of in the
// waiter pool. Its answer is owed once a release, abort, rewrite or
// uncorrectable error meets it, and owed answers enter the response queue
// lowest object first whenever the engine leaves a place free.

`include "asu_assert.svh"

module asu_sobj_completer
  import asu_pkg::*;
#(
    parameter  int unsigned NumKept     = NumCombined,
    parameter  int unsigned RspDepth    = 2,
    localparam int unsigned ObjectWidth = (NumKept > 1) ? $clog2(NumKept) : 1,
    localparam int unsigned FillWidth   = $clog2(RspDepth + 1)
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

    // Response of the compute stage, and the core operations of the read and
    // compute stages, which have their places in the queue reserved
    input logic    compute_push_i,
    input status_e compute_status_i,
    input data_t   compute_data_i,
    input logic    read_core_i,
    input logic    compute_core_i,

    output logic                      owed_o,
    output logic      [FillWidth-1:0] room_o,
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output core_rsp_t                 rsp_o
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
  core_rsp_t        answer;
  logic             take;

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
    answer.data   = error_q[pick] ? '0 : data_t'(generation_q[pick]);
    answer.status = error_q[pick] ? ST_ERROR : ST_OK;
    answer.source = source_q[pick];
    answer.tag    = tag_q[pick];
  end

  // A keep moves a free entry and an answer a kept one, while a take frees
  // an owed one, so no two of them name the same object in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumKept; i++) begin
        state_q[i] <= COMPLETER_NONE;
      end
    end else begin
      if (take) begin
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

  // Core responses. An answer goes in a cycle without a core response, and
  // only with room left for the core operation in the read stage.
  typedef logic [FillWidth-1:0] fill_t;

  fill_t     fill;
  logic      push;
  logic      full;
  logic      empty;
  core_rsp_t rsp_in;

  assign room_o = fill_t'(RspDepth) - fill;
  assign take   = owed_o && !compute_core_i && (room_o > fill_t'(read_core_i));
  assign push   = compute_push_i || take;

  always_comb begin
    if (compute_push_i) begin
      rsp_in.data   = compute_data_i;
      rsp_in.status = compute_status_i;
      rsp_in.source = source_i;
      rsp_in.tag    = tag_i;
    end else begin
      rsp_in = answer;
    end
  end

  asu_fifo #(
      .Depth  (RspDepth),
      .entry_t(core_rsp_t)
  ) u_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (rsp_in),
      .full_o (full),
      .pop_i  (rsp_valid_o && rsp_ready_i),
      .data_o (rsp_o),
      .empty_o(empty),
      .fill_o (fill)
  );

  assign rsp_valid_o = !empty;

  // Assertions
  `ASU_ASSERT_KNOWN(ControlKnown_A, {keep_i, answer_i, take})
  `ASU_ASSERT_NEVER(KeepAndAnswer_A, keep_i && answer_i)
  `ASU_ASSERT_NEVER(KeepBusy_A, keep_i && (state_q[object_i] != COMPLETER_NONE))
  `ASU_ASSERT_NEVER(AnswerNotKept_A, answer_i && (state_q[object_i] != COMPLETER_KEPT))
  `ASU_ASSERT_NEVER(TakeNotOwed_A, take && !owed_o)
  `ASU_ASSERT_NEVER(TakeMeetsCompute_A, take && (keep_i || answer_i) && (pick == object_i))
  `ASU_ASSERT_NEVER(RspOverflow_A, push && full)
  `ASU_ASSERT_NEVER(TwoResponses_A, compute_push_i && take)
  `ASU_ASSERT_HANDSHAKE(RspStable_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `ASU_COVER(Kept_C, keep_i)
  `ASU_COVER(AnsweredOk_C, answer_i && !error_i)
  `ASU_COVER(AnsweredError_C, answer_i && error_i)
  `ASU_COVER(TwoOwed_C, !$onehot0(owed))
  `ASU_COVER(AnswerWaits_C, owed_o && !take)
  `ASU_COVER(AnswerBesideCore_C, take && read_core_i)
  `ASU_COVER(PoolFullRetry_C, push && (rsp_in.status == ST_RETRY))

endmodule
