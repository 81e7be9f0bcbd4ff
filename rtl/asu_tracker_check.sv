// Simulation model of tracker order, chains, sharing and issue progress

`include "asu_assert.svh"

module asu_tracker_check
  import asu_pkg::*;
#(
    parameter int unsigned OperandDepth      = 8,
    parameter int unsigned OperandIndexWidth = $clog2(OperandDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic        [NumTrackers-1:0] valid_i,
    input logic        [NumTrackers-1:0] head_i,
    input logic        [NumTrackers-1:0] tail_i,
    input logic        [NumTrackers-1:0] issued_i,
    input logic        [NumTrackers-1:0] slot_valid_i,
    input logic        [NumTrackers-1:0] mon_ok_i,
    input slot_idx_t   [NumTrackers-1:0] slot_i,
    input trk_idx_t    [NumTrackers-1:0] next_i,
    input line_t       [NumTrackers-1:0] line_i,
    input mon_handle_t [NumTrackers-1:0] handle_i,

    // Operand table
    input logic [ NumTrackers-1:0]                        operand_i,
    input logic [ NumTrackers-1:0][OperandIndexWidth-1:0] operand_index_i,
    input logic [OperandDepth-1:0]                        operand_valid_i,

    // Entry events
    input logic     [NumTrackers-1:0] allocate_i,
    input logic     [NumTrackers-1:0] done_i,
    input logic     [NumTrackers-1:0] issue_request_i,
    input logic     [NumTrackers-1:0] issue_grant_i,
    input logic                       handoff_i,
    input trk_idx_t                   successor_i,
    input line_t                      issue_line_i,

    // Slot state and issue on a slot
    input logic      [NumOwnedLines-1:0] slot_ready_i,
    input word_idx_t [NumOwnedLines-1:0] slot_word_i,
    input logic                          slot_issue_i,
    input slot_idx_t                     issue_slot_i,
    input word_idx_t                     issue_word_i
);

  typedef logic [NumTrackers-1:0] entry_vec_t;

  // Tails and slots
  logic                     tail_conflict;
  logic [NumOwnedLines-1:0] slot_shared;

  always_comb begin
    tail_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_i[i] && tail_i[i] && valid_i[j] && tail_i[j] && line_i[i] == line_i[j]) begin
          tail_conflict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [NumOwnedLines-1:0] seen;
    seen        = '0;
    slot_shared = '0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_i[i] && !issued_i[i] && slot_valid_i[i]) begin
        slot_shared[slot_i[i]] = slot_shared[slot_i[i]] | seen[slot_i[i]];
        seen[slot_i[i]]        = 1'b1;
      end
    end
  end

  // Slot state one cycle back
  logic      [NumOwnedLines-1:0] slot_ready_past_q;
  word_idx_t [NumOwnedLines-1:0] slot_word_past_q;
  slot_idx_t                     issue_slot_past_q;
  logic                          slot_issue_past_q;
  logic                          issue_slot_fit;

  always_ff @(posedge clk_i) begin
    slot_ready_past_q <= slot_ready_i;
    slot_word_past_q  <= slot_word_i;
    issue_slot_past_q <= issue_slot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_issue_past_q <= 1'b0;
    end else begin
      slot_issue_past_q <= slot_issue_i;
    end
  end

  assign issue_slot_fit = slot_ready_past_q[issue_slot_i] &
                          (slot_word_past_q[issue_slot_i] == issue_word_i);

  // Two entries never hold one operand or one monitor
  logic operand_conflict;
  logic handle_conflict;

  always_comb begin
    operand_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_i[i] && operand_i[i] && !operand_valid_i[operand_index_i[i]]) begin
        operand_conflict = 1'b1;
      end
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_i[i] && operand_i[i] && valid_i[j] && operand_i[j] &&
            operand_index_i[i] == operand_index_i[j]) begin
          operand_conflict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    handle_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_i[i] && mon_ok_i[i] && valid_i[j] && mon_ok_i[j] && handle_i[i] == handle_i[j]) begin
          handle_conflict = 1'b1;
        end
      end
    end
  end

  `ASU_ASSERT_NEVER(TailPerLine_A, tail_conflict)
  `ASU_ASSERT_NEVER(SlotSharedByHeads_A, |slot_shared)
  `ASU_ASSERT(IssueSlotReady_A, slot_issue_i |-> issue_slot_fit)
  `ASU_ASSERT(IssueSlotSpacing_A,
              slot_issue_i && slot_issue_past_q |-> issue_slot_i != issue_slot_past_q)
  `ASU_ASSERT_NEVER(HandleUnique_A, handle_conflict)
  `ASU_ASSERT_NEVER(OperandShared_A, operand_conflict)

  // Arrival order. Row i marks the entries that were already in the table
  // when entry i was allocated.
  entry_vec_t [NumTrackers-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        if (allocate_i[i]) begin
          older_q[i] <= valid_i & ~done_i;
        end else begin
          older_q[i] <= older_q[i] & ~allocate_i;
        end
      end
    end
  end

  logic       issue_overtakes;
  logic       retire_overtakes;
  logic       head_conflict;
  logic       chain_broken;
  logic       slot_two_lines;
  entry_vec_t linked;

  always_comb begin
    issue_overtakes  = 1'b0;
    retire_overtakes = 1'b0;
    head_conflict    = 1'b0;
    chain_broken     = 1'b0;
    slot_two_lines   = 1'b0;
    linked           = '0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_i[i] && !tail_i[i]) begin
        linked[next_i[i]] = 1'b1;
        if (!valid_i[next_i[i]] || line_i[next_i[i]] != line_i[i] || !older_q[next_i[i]][i]) begin
          chain_broken = 1'b1;
        end
      end
      for (int unsigned j = 0; j < NumTrackers; j++) begin
        if (valid_i[i] && valid_i[j] && line_i[i] == line_i[j]) begin
          if (issue_grant_i[i] && older_q[i][j] && !issued_i[j]) begin
            issue_overtakes = 1'b1;
          end
          if (done_i[i] && older_q[i][j]) begin
            retire_overtakes = 1'b1;
          end
          if (i < j && head_i[i] && head_i[j]) begin
            head_conflict = 1'b1;
          end
        end
        if (valid_i[i] && valid_i[j] && slot_valid_i[i] && slot_valid_i[j] &&
            slot_i[i] == slot_i[j] && line_i[i] != line_i[j]) begin
          slot_two_lines = 1'b1;
        end
      end
    end
  end

  // Cycles that each head has asked for issue without a grant. The round robin
  // grants in rising entry order from its pointer, so a waiting head sees at
  // most one grant to every other entry.
  localparam int unsigned IssueWaitBound = NumTrackers - 1;

  logic [TrackerIdxWidth:0] issue_wait_q    [NumTrackers];
  logic                     issue_wait_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        issue_wait_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        if (issue_request_i[i] && !issue_grant_i[i]) begin
          issue_wait_q[i] <= issue_wait_q[i] + 1'b1;
        end else begin
          issue_wait_q[i] <= '0;
        end
      end
    end
  end

  always_comb begin
    issue_wait_over = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (issue_request_i[i] && 32'(issue_wait_q[i]) > IssueWaitBound) begin
        issue_wait_over = 1'b1;
      end
    end
  end

  // Order, once, chains and progress
  `ASU_ASSERT_NEVER(IssueInArrivalOrder_A, issue_overtakes)
  `ASU_ASSERT_NEVER(RetireInArrivalOrder_A, retire_overtakes)
  `ASU_ASSERT_NEVER(IssueOnce_A, |(issue_grant_i & issued_i))
  `ASU_ASSERT_NEVER(HeadPerLine_A, head_conflict)
  `ASU_ASSERT_NEVER(ChainLinked_A, chain_broken)
  `ASU_ASSERT_NEVER(WaiterLinked_A, |(valid_i & ~head_i & ~issued_i & ~linked))
  `ASU_ASSERT_NEVER(HeadNotIssued_A, |(valid_i & head_i & issued_i))
  `ASU_ASSERT_NEVER(SlotOneLine_A, slot_two_lines)
  `ASU_ASSERT(HandoffSameLine_A, handoff_i |-> line_i[successor_i] == issue_line_i)
  `ASU_ASSERT_NEVER(IssueWaitBounded_A, issue_wait_over)

endmodule
