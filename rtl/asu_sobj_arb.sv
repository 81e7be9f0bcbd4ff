// Port arbiter of the object engine, which also forms the granted operation.
// Link operations go first. Continuation passes and doorbells follow, but
// after MaxStreak of them in a row while a core or APB operation waits, one
// core or APB operation is served, alternating between the two.

`include "asu_assert.svh"

module asu_sobj_arb
  import asu_pkg::*;
#(
    parameter int unsigned MaxStreak = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // A read slot is free this cycle
    input logic slot_i,

    input logic link_i,
    input logic continuation_i,
    input logic doorbell_i,
    input logic core_i,
    input logic cmd_i,

    // Operations offered
    input sobj_core_req_t core_req_i,
    input sobj_dbl_req_t  dbl_req_i,
    input obj_cmd_t       cmd_req_i,
    input link_op_t       link_req_i,
    input obj_idx_t       continuation_object_i,

    output logic      grant_o,
    output sobj_src_e grant_src_o,
    output sobj_op_t  grant_op_o
);

  localparam int unsigned StreakWidth = $clog2(MaxStreak + 1);

  typedef logic [StreakWidth-1:0] streak_t;

  streak_t   streak_q;
  logic      cmd_turn_q;
  logic      fast_any;
  logic      slow_any;
  logic      slow_first;
  logic      pick_cmd;
  sobj_src_e src;

  assign fast_any   = continuation_i || doorbell_i;
  assign slow_any   = core_i || cmd_i;
  assign slow_first = slow_any && (!fast_any || streak_q == streak_t'(MaxStreak));
  assign pick_cmd   = cmd_i && (cmd_turn_q || !core_i);

  // Link operations come at most once per barrier and generation, so they
  // leave the streak as it is
  always_comb begin
    if (link_i) begin
      src = SOBJ_SRC_LINK;
    end else if (slow_first) begin
      src = pick_cmd ? SOBJ_SRC_CMD : SOBJ_SRC_CORE;
    end else if (continuation_i) begin
      src = SOBJ_SRC_CONT;
    end else begin
      src = SOBJ_SRC_DBL;
    end
  end

  assign grant_o     = slot_i && (link_i || fast_any || slow_any);
  assign grant_src_o = src;

  // Opcode map of the core port
  sobj_op_e core_opcode;

  always_comb begin
    case (core_req_i.op)
      OP_OBJ_POST:     core_opcode = SOP_POST;
      OP_OBJ_TAKE:     core_opcode = SOP_TAKE;
      OP_OBJ_TRY_TAKE: core_opcode = SOP_TRY_TAKE;
      OP_OBJ_SET:      core_opcode = SOP_SET;
      OP_OBJ_CLEAR:    core_opcode = SOP_CLEAR;
      OP_OBJ_WAIT:     core_opcode = SOP_WAIT;
      OP_OBJ_ARRIVE:   core_opcode = SOP_ARRIVE;
      OP_OBJ_READ:     core_opcode = SOP_READ;
      default:         core_opcode = SOP_INVALID;
    endcase
  end

  // Granted operation
  always_comb begin
    grant_op_o     = '0;
    grant_op_o.src = src;
    case (src)
      SOBJ_SRC_CONT: begin
        grant_op_o.op  = SOP_CONT;
        grant_op_o.obj = continuation_object_i;
      end
      SOBJ_SRC_DBL: begin
        grant_op_o.op     = dbl_req_i.read ? SOP_DBL_READ : SOP_DBL_WRITE;
        grant_op_o.obj    = dbl_req_i.obj;
        grant_op_o.amount = dbl_req_i.data;
        grant_op_o.domain = dbl_req_i.domain;
      end
      SOBJ_SRC_CMD: begin
        grant_op_o.op        = cmd_req_i.scrub ? SOP_SCRUB :
            (cmd_req_i.write ? SOP_CMD_WRITE : SOP_CMD_READ);
        grant_op_o.obj = cmd_req_i.obj;
        grant_op_o.amount = cmd_req_i.count;
        grant_op_o.domain = cmd_req_i.domain;
        grant_op_o.mode = cmd_req_i.mode;
        grant_op_o.limit = cmd_req_i.limit;
        grant_op_o.threshold = cmd_req_i.threshold;
        grant_op_o.head = cmd_req_i.head;
      end
      SOBJ_SRC_LINK: begin
        grant_op_o.op = (link_req_i.kind == LINK_OP_RELEASE) ? SOP_LINK_RELEASE : SOP_LINK_ABORT;
        grant_op_o.obj = obj_idx_t'(link_req_i.barrier);
        grant_op_o.amount = count_t'(link_req_i.generation);
      end
      default: begin
        grant_op_o.op     = core_opcode;
        grant_op_o.obj    = core_req_i.obj;
        grant_op_o.amount = core_req_i.amount;
        grant_op_o.source = core_req_i.source;
        grant_op_o.tag    = core_req_i.tag;
        grant_op_o.domain = core_req_i.domain;
      end
    endcase
  end

  // Streak and turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streak_q   <= '0;
      cmd_turn_q <= 1'b0;
    end else if (grant_o && !link_i) begin
      if (slow_first) begin
        streak_q   <= '0;
        cmd_turn_q <= !pick_cmd;
      end else if (slow_any) begin
        streak_q <= streak_q + 1'b1;
      end else begin
        streak_q <= '0;
      end
    end
  end

  // Assertions
  `ASU_ASSERT_KNOWN(RequestKnown_A, {slot_i, link_i, continuation_i, doorbell_i, core_i, cmd_i})
  `ASU_ASSERT_NEVER(StreakBound_A, streak_q > streak_t'(MaxStreak))
  `ASU_ASSERT_NEVER(CoreOpcode_A, core_i && (core_opcode == SOP_INVALID))
  `ASU_COVER(StreakLimit_C, grant_o && fast_any && slow_first)
  `ASU_COVER(AlternateCmd_C, grant_o && core_i && cmd_i && slow_first && pick_cmd)
  `ASU_COVER(AlternateCore_C, grant_o && core_i && cmd_i && slow_first && !pick_cmd)
  `ASU_COVER(LinkFirst_C, grant_o && link_i && (fast_any || slow_any))

`ifndef SYNTHESIS
  // Grants ahead of a waiting core or APB operation. Alone it lets at most
  // MaxStreak doorbells or passes go first. With the other one waiting too,
  // that one and MaxStreak more may come first. Link grants are not counted.
  localparam int unsigned AheadAlone = MaxStreak;
  localparam int unsigned AheadShared = 2 * MaxStreak + 1;

  int unsigned core_ahead_q;
  int unsigned cmd_ahead_q;
  logic        core_shared_q;
  logic        cmd_shared_q;
  logic        core_granted;
  logic        cmd_granted;
  logic        other_grant;

  assign core_granted = grant_o && (src == SOBJ_SRC_CORE);
  assign cmd_granted  = grant_o && (src == SOBJ_SRC_CMD);
  assign other_grant  = grant_o && !link_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_ahead_q  <= 0;
      cmd_ahead_q   <= 0;
      core_shared_q <= 1'b0;
      cmd_shared_q  <= 1'b0;
    end else begin
      if (!core_i || core_granted) begin
        core_ahead_q  <= 0;
        core_shared_q <= 1'b0;
      end else begin
        core_ahead_q  <= core_ahead_q + int'(other_grant);
        core_shared_q <= core_shared_q || cmd_i;
      end
      if (!cmd_i || cmd_granted) begin
        cmd_ahead_q  <= 0;
        cmd_shared_q <= 1'b0;
      end else begin
        cmd_ahead_q  <= cmd_ahead_q + int'(other_grant);
        cmd_shared_q <= cmd_shared_q || core_i;
      end
    end
  end

  `ASU_ASSERT(CoreAhead_A, core_ahead_q <= ((core_shared_q || cmd_i) ? AheadShared : AheadAlone))
  `ASU_ASSERT(CmdAhead_A, cmd_ahead_q <= ((cmd_shared_q || core_i) ? AheadShared : AheadAlone))
  `ASU_COVER(CoreAheadAlone_C,
             core_granted && !core_shared_q && !cmd_i && (core_ahead_q == AheadAlone))
  `ASU_COVER(CoreAheadShared_C, core_granted && (core_ahead_q == AheadShared))
  `ASU_COVER(CmdAheadShared_C, cmd_granted && (cmd_ahead_q == AheadShared))
`endif

endmodule
