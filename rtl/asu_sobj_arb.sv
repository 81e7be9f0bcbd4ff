// Port arbiter of the object engine.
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

    output logic      grant_o,
    output sobj_src_e grant_src_o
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
