// Simulation model of the object engine's credit, continuation passes, park
// order, ring slots and port waits, checked against its pipeline and waiter
// pool

`include "asu_assert.svh"

`ifndef SYNTHESIS
module asu_sobj_check
  import asu_pkg::*;
#(
    parameter int unsigned MaxStreak = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Compute stage
    input logic      compute_valid_i,
    input sobj_op_e  compute_opcode_i,
    input obj_idx_t  compute_object_i,
    input count_t    compute_amount_i,
    input sobj_act_e compute_action_i,
    input logic      record_bad_i,
    input logic      list_valid_i,
    input count_t    posted_i,
    input count_t    granted_i,
    input logic      pass_owed_i,

    // Write stage
    input logic      write_valid_i,
    input obj_idx_t  write_object_i,
    input obj_mode_e write_mode_i,
    input count_t    write_count_i,
    input count_t    write_limit_i,

    // Ring of the operation in the compute stage, with its size
    input logic      ring_i,
    input count_t    ring_size_i,
    input ring_idx_t wait_slot_i,

    // Waiter pool
    input wait_cmd_e   wait_command_i,
    input waiter_idx_t wait_head_i,
    input waiter_idx_t wait_tail_i,
    input waiter_idx_t free_index_i,
    input logic        parked_any_i,
    input logic        wake_valid_i,
    input logic        wake_ready_i,
    input logic        wait_idle_i,

    input logic engine_idle_i,

    // Port arbitration
    input logic      sweep_i,
    input logic      core_req_i,
    input logic      cmd_req_i,
    input logic      link_req_i,
    input logic      grant_i,
    input sobj_src_e grant_src_i,
    input logic      read_valid_i,
    input sobj_src_e read_src_i,
    input logic      hold_i
);

  obj_idx_t object;

  assign object = compute_object_i;

  // Credit shadow per object. We add up what was configured and posted and
  // what was granted, to check that no count wraps and no grant is invented.
  longint credit_in_q [NumObjects];
  longint credit_out_q[NumObjects];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumObjects; i++) begin
        credit_in_q[i]  <= 0;
        credit_out_q[i] <= 0;
      end
    end else if (compute_valid_i) begin
      if (compute_action_i == ACT_CMD_WRITE || compute_action_i == ACT_UNCORRECTABLE) begin
        credit_in_q[object] <= (compute_action_i == ACT_CMD_WRITE) ? longint'(compute_amount_i) : 0;
        credit_out_q[object] <= 0;
      end else begin
        credit_in_q[object]  <= credit_in_q[object] + longint'(posted_i);
        credit_out_q[object] <= credit_out_q[object] + longint'(granted_i);
      end
    end
  end

  logic   write_credit;
  longint credit_balance;

  assign write_credit   = write_valid_i && (write_mode_i inside {MODE_CREDIT, MODE_RING});
  assign credit_balance = credit_in_q[write_object_i] - credit_out_q[write_object_i];

  `ASU_ASSERT(GrantsCovered_A, write_valid_i |-> credit_balance >= 0)
  `ASU_ASSERT(CreditBalance_A, write_credit |-> longint'(write_count_i) == credit_balance)
  `ASU_ASSERT(CreditWithinLimit_A,
              (write_valid_i && (write_mode_i == MODE_CREDIT)) |-> write_count_i <= write_limit_i)

  // Objects that owe a continuation pass. Nothing else on such an object may
  // reach the compute stage before the pass, no pass comes unowed, and none
  // is still owed once the engine is idle.
  logic [NumObjects-1:0] continuation_due_q;
  logic                  compute_pass;

  assign compute_pass = compute_opcode_i == SOP_CONT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      continuation_due_q <= '0;
    end else if (compute_valid_i) begin
      continuation_due_q[object] <= pass_owed_i;
    end
  end

  `ASU_ASSERT_NEVER(PostPassed_A, compute_valid_i && !compute_pass && continuation_due_q[object])
  `ASU_ASSERT_NEVER(PassUnowed_A, compute_valid_i && compute_pass && !continuation_due_q[object])
  `ASU_ASSERT(PassRunsBeforeIdle_A, engine_idle_i |-> (continuation_due_q == '0))

  // Park order per object. Each entry keeps the append number it got on its
  // object, and pops must take them in that order.
  int unsigned park_number_q     [NumWaiters];
  int unsigned appended_q        [NumObjects];
  int unsigned popped_q          [NumObjects];
  int unsigned released_q;
  int unsigned woken_q;
  int unsigned parked_count;
  logic        head_out_of_order;
  logic        tail_out_of_order;

  assign parked_count      = appended_q[object] - popped_q[object];
  assign head_out_of_order = park_number_q[wait_head_i] != popped_q[object];
  assign tail_out_of_order = park_number_q[wait_tail_i] != appended_q[object] - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumObjects; i++) begin
        appended_q[i] <= 0;
        popped_q[i]   <= 0;
      end
      released_q <= 0;
      woken_q    <= 0;
    end else begin
      case (wait_command_i)
        WAIT_APPEND: begin
          park_number_q[free_index_i] <= appended_q[object];
          appended_q[object]          <= appended_q[object] + 1;
        end
        WAIT_POP: begin
          popped_q[object] <= popped_q[object] + 1;
          released_q       <= released_q + 1;
        end
        WAIT_DETACH, WAIT_FLUSH: begin
          popped_q[object] <= appended_q[object];
          released_q       <= released_q + parked_count;
        end
        default: ;
      endcase
      if (wake_valid_i && wake_ready_i) begin
        woken_q <= woken_q + 1;
      end
    end
  end

  `ASU_ASSERT_NEVER(PopOutOfOrder_A, (wait_command_i == WAIT_POP) && head_out_of_order)
  `ASU_ASSERT_NEVER(DetachOutOfOrder_A,
                    (wait_command_i == WAIT_DETACH) && (head_out_of_order || tail_out_of_order))

  // Ring slots of one post. A continuation pass pops at the slot where the
  // pop before it on the object ended, so the takes that one post frees get
  // contiguous slots in list order.
  int unsigned next_slot_q [NumObjects];
  logic        next_known_q[NumObjects];
  logic        ring_pop;
  int unsigned slot_end;
  int unsigned slot_after;

  assign ring_pop   = compute_valid_i && ring_i && (wait_command_i == WAIT_POP);
  assign slot_end   = int'(wait_slot_i) + int'(granted_i);
  assign slot_after = (slot_end >= int'(ring_size_i)) ? slot_end - int'(ring_size_i) : slot_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumObjects; i++) begin
        next_known_q[i] <= 1'b0;
      end
    end else if (compute_valid_i) begin
      next_known_q[object] <= ring_pop;
      next_slot_q[object]  <= slot_after;
    end
  end

  `ASU_ASSERT_NEVER(
      RingSlotGap_A,
      ring_pop && compute_pass && next_known_q[object] && (int'(wait_slot_i) != next_slot_q[object]))
  `ASU_ASSERT_NEVER(RingPassUnchained_A, ring_pop && compute_pass && !next_known_q[object])

  // The record lists exactly the parked entries of its object, so no waiter
  // drops out of reach, and every entry released is woken once
  logic record_sound;
  logic list_matches;

  assign record_sound = compute_valid_i && !record_bad_i;
  assign list_matches = (list_valid_i == parked_any_i) && (parked_any_i == (parked_count != 0));

  `ASU_ASSERT(ListMatchesPool_A, record_sound |-> list_matches)
  `ASU_ASSERT(WokenOnce_A, woken_q <= released_q)
  `ASU_ASSERT(NoWakeLost_A, wait_idle_i |-> (woken_q == released_q))

  // Port wait. A core or APB operation that asks the arbiter is granted
  // within 2 * MaxStreak + 1 cycles, or 4 * MaxStreak + 3 when the other one
  // asks too. Cycles of the sweep, of link operations and of a hold for a
  // corrected record are not counted, and the count starts again in the
  // cycle after a grant of the same port.
  localparam int unsigned WaitAlone = 2 * MaxStreak + 1;
  localparam int unsigned WaitShared = 4 * MaxStreak + 3;

  int unsigned core_wait_q;
  int unsigned cmd_wait_q;
  logic        core_wait_shared_q;
  logic        cmd_wait_shared_q;
  logic        wait_counted;
  logic        core_wait_done;
  logic        cmd_wait_done;

  assign wait_counted = !sweep_i && !link_req_i && !(read_valid_i && (read_src_i == SOBJ_SRC_LINK)) &&
      !hold_i;
  assign core_wait_done = !core_req_i || (grant_i && (grant_src_i == SOBJ_SRC_CORE)) ||
      (read_valid_i && (read_src_i == SOBJ_SRC_CORE));
  assign cmd_wait_done = !cmd_req_i || (grant_i && (grant_src_i == SOBJ_SRC_CMD)) ||
      (read_valid_i && (read_src_i == SOBJ_SRC_CMD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_wait_q        <= 0;
      cmd_wait_q         <= 0;
      core_wait_shared_q <= 1'b0;
      cmd_wait_shared_q  <= 1'b0;
    end else begin
      if (core_wait_done) begin
        core_wait_q        <= 0;
        core_wait_shared_q <= 1'b0;
      end else begin
        core_wait_q        <= core_wait_q + int'(wait_counted);
        core_wait_shared_q <= core_wait_shared_q || cmd_req_i;
      end
      if (cmd_wait_done) begin
        cmd_wait_q        <= 0;
        cmd_wait_shared_q <= 1'b0;
      end else begin
        cmd_wait_q        <= cmd_wait_q + int'(wait_counted);
        cmd_wait_shared_q <= cmd_wait_shared_q || core_req_i;
      end
    end
  end

  `ASU_ASSERT(CoreWaitBound_A,
              core_wait_q <= ((core_wait_shared_q || cmd_req_i) ? WaitShared : WaitAlone))
  `ASU_ASSERT(CmdWaitBound_A,
              cmd_wait_q <= ((cmd_wait_shared_q || core_req_i) ? WaitShared : WaitAlone))
  `ASU_COVER(
      CoreWaitAlone_C,
      grant_i && (grant_src_i == SOBJ_SRC_CORE) && !core_wait_shared_q && (core_wait_q == WaitAlone))
  `ASU_COVER(CoreWaitShared_C,
             grant_i && (grant_src_i == SOBJ_SRC_CORE) && (core_wait_q == WaitShared))
  `ASU_COVER(CmdWaitShared_C,
             grant_i && (grant_src_i == SOBJ_SRC_CMD) && (cmd_wait_q == WaitShared))

endmodule
`endif
