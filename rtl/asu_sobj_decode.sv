// Decision of the object engine's registered read stage. From the operation,
// the record it read and the head waiter, we choose the action and its
// operands, so the compute stage only forms sums and selects by their signs.
// A ring also gets its tail and head - size here, and its size as the bound.

`include "asu_assert.svh"

module asu_sobj_decode
  import asu_pkg::*;
(
    // Clock, reset and valid serve the assertions only
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,

    input sobj_op_t    op_i,
    input obj_record_t record_i,
    input logic        uncorrectable_i,
    input count_t      head_amount_i,
    input waiter_idx_t head_next_i,

    output sobj_decision_t decision_o
);

  typedef logic [RingIdxWidth:0] ring_wide_t;

  // a + b + c + 1 through one carry-save layer and one adder
  function automatic ring_wide_t ring_add3(input ring_wide_t a, input ring_wide_t b,
                                           input ring_wide_t c);
    ring_wide_t                    sum_bits;
    logic       [RingIdxWidth-1:0] carry_bits;
    sum_bits = a ^ b ^ c;
    carry_bits = (a[RingIdxWidth-1:0] & b[RingIdxWidth-1:0]) |
        (a[RingIdxWidth-1:0] & c[RingIdxWidth-1:0]) | (b[RingIdxWidth-1:0] & c[RingIdxWidth-1:0]);
    return sum_bits + {carry_bits, 1'b1};
  endfunction

  count_t                  inc;
  count_t                  sub;
  logic   [CountWidth+1:0] head_margin;
  logic                    release_matches;
  logic                    credit_like;
  logic                    foreign;

  // Fields not needed here
  logic                    unused_fields;
  assign unused_fields = ^{op_i.obj, op_i.source, op_i.tag, op_i.threshold, record_i.unused,
                           record_i.check, record_i.list_valid, record_i.head, record_i.tail};

  assign credit_like = (record_i.mode == MODE_CREDIT) || (record_i.mode == MODE_RING);

  // Only cores and doorbells are bound to the object's domain. Commands,
  // passes and link operations belong to the manager or to an operation
  // already checked.
  assign foreign = (op_i.src inside {SOBJ_SRC_CORE, SOBJ_SRC_DBL}) &&
      (op_i.domain != record_i.domain);

  // Ring geometry. A command write brings its own ring, whose tail the
  // command reports back.
  logic       command_write;
  logic       ring;
  ring_idx_t  ring_head;
  ring_idx_t  ring_size;
  ring_idx_t  ring_count;
  ring_idx_t  tail_sum;
  ring_wide_t tail_wrap;
  ring_wide_t head_wrap;
  count_t     bound;
  logic       above_bound;

  assign command_write = op_i.op == SOP_CMD_WRITE;
  assign ring = command_write ? (op_i.mode == MODE_RING) : (record_i.mode == MODE_RING);
  assign ring_head = command_write ? op_i.head : record_i.limit[CountWidth-1:RingIdxWidth];
  assign ring_size = command_write ? op_i.limit[RingIdxWidth-1:0] :
      record_i.limit[RingIdxWidth-1:0];
  assign ring_count = command_write ? op_i.amount[RingIdxWidth-1:0] :
      record_i.count[RingIdxWidth-1:0];

  assign tail_sum = ring_head + ring_count;
  assign tail_wrap = ring_add3({1'b0, ring_head}, {1'b0, ring_count}, ~{1'b0, ring_size});
  assign head_wrap = {1'b0, ring_head} + ~{1'b0, ring_size} + 1'b1;
  assign bound = (record_i.mode == MODE_RING) ? count_t'(record_i.limit[RingIdxWidth-1:0]) :
      record_i.limit;

  // Both compares run on the SRAM data, and the mode only selects
  assign above_bound = (record_i.mode == MODE_RING) ?
      (op_i.amount > count_t'(record_i.limit[RingIdxWidth-1:0])) : (op_i.amount > record_i.limit);

  // Operands do not wait for the ECC check, which is on the SRAM path
  // already. They only matter for the actions that use them.
  always_comb begin
    inc = '0;
    sub = head_amount_i;
    case (op_i.op)
      SOP_POST: inc = op_i.amount;
      SOP_TAKE, SOP_TRY_TAKE: sub = op_i.amount;
      SOP_ARRIVE: inc = count_t'(1);
      SOP_DBL_WRITE: inc = credit_like ? op_i.amount : count_t'(1);
      default: ;
    endcase
  end

  // A release from the link names the generation it completes, in the
  // amount field
  assign release_matches = (record_i.mode == MODE_BARRIER) && record_i.held &&
      (record_i.generation == op_i.amount[0]);

  // Whether the head waiter gets its amount in this pass, for the chain
  assign head_margin = {2'b00, record_i.count} + {2'b00, inc} + {2'b11, ~head_amount_i} + 1'b1;

  always_comb begin
    decision_o                 = '0;
    decision_o.action          = ACT_FAIL;
    decision_o.fail_code       = ERR_OBJ_MODE;
    decision_o.may_park        = op_i.src == SOBJ_SRC_CORE;
    decision_o.head_next       = head_next_i;
    decision_o.record_bad      = uncorrectable_i;
    decision_o.bound           = bound;
    decision_o.amount_invalid  = (op_i.amount == '0) || above_bound;
    decision_o.count_set       = record_i.count != '0;
    decision_o.below_threshold = record_i.count < record_i.threshold;
    decision_o.threshold_zero  = record_i.threshold == '0;
    decision_o.threshold_one   = record_i.threshold == count_t'(1);

    if (uncorrectable_i && op_i.op != SOP_CMD_WRITE) begin
      decision_o.action = ACT_UNCORRECTABLE;
    end else if (op_i.op == SOP_SCRUB) begin
      decision_o.action = ACT_SCRUB;
    end else if (foreign) begin
      decision_o.fail_code = ERR_DOMAIN;
    end else if (op_i.op == SOP_CMD_READ) begin
      decision_o.action = ACT_CMD_READ;
    end else if (op_i.op == SOP_CMD_WRITE) begin
      decision_o.action = ACT_CMD_WRITE;
    end else if (op_i.op == SOP_CONT) begin
      decision_o.action = ACT_CONT;
    end else if (op_i.op == SOP_LINK_ABORT) begin
      decision_o.action = ACT_LINK_ABORT;
    end else if (op_i.op == SOP_LINK_RELEASE) begin
      decision_o.fail_code = ERR_LINK;
      if (release_matches) begin
        decision_o.action = ACT_LINK_RELEASE;
      end
    end else if (record_i.mode == MODE_OFF) begin
      decision_o.fail_code = (op_i.src == SOBJ_SRC_DBL) ? ERR_DOORBELL : ERR_OBJ_OFF;
    end else begin
      case (op_i.op)
        SOP_POST: begin
          if (credit_like) begin
            decision_o.action = ACT_POST;
          end
        end
        SOP_TAKE: begin
          if (credit_like) begin
            decision_o.action = ACT_TAKE;
          end
        end
        SOP_TRY_TAKE: begin
          if (credit_like) begin
            decision_o.action = ACT_TRY_TAKE;
          end
        end
        SOP_SET: begin
          if (record_i.mode == MODE_FLAG) begin
            decision_o.action = ACT_SET;
          end
        end
        SOP_CLEAR: begin
          if (record_i.mode == MODE_FLAG) begin
            decision_o.action = ACT_CLEAR;
          end
        end
        SOP_WAIT: begin
          if (record_i.mode == MODE_FLAG) begin
            decision_o.action = ACT_WAIT;
          end
        end
        SOP_ARRIVE: begin
          if (record_i.mode == MODE_BARRIER) begin
            decision_o.action = ACT_ARRIVE;
          end
        end
        SOP_READ, SOP_DBL_READ: begin
          decision_o.action = ACT_READ;
        end
        SOP_DBL_WRITE: begin
          decision_o.fail_code = ERR_DOORBELL;
          case (record_i.mode)
            MODE_CREDIT, MODE_RING: begin
              decision_o.action = ACT_POST;
            end
            MODE_FLAG: begin
              decision_o.action = op_i.amount[0] ? ACT_SET : ACT_CLEAR;
            end
            MODE_BARRIER: begin
              decision_o.action = ACT_ARRIVE;
            end
            default: ;
          endcase
        end
        default: begin
          decision_o.fail_code = ERR_OPCODE;
        end
      endcase
    end

    decision_o.inc            = inc;
    decision_o.sub            = sub;
    decision_o.head_fits      = !head_margin[CountWidth+1];
    decision_o.ring           = ring;
    decision_o.ring_tail      = tail_wrap[RingIdxWidth] ? tail_sum : tail_wrap[RingIdxWidth-1:0];
    decision_o.ring_head_wrap = head_wrap;
  end

  // Assertions
  sobj_act_e action;
  logic      mode_off;
  logic      head_covered;

  assign action = decision_o.action;
  assign mode_off = record_i.mode == MODE_OFF;
  assign head_covered = ({1'b0, record_i.count} + {1'b0, inc}) >= {1'b0, head_amount_i};

  `ASU_ASSERT_KNOWN(ActionKnown_A, valid_i ? action : ACT_FAIL)
  `ASU_ASSERT(
      UncorrectableAction_A,
      valid_i |-> (action == ACT_UNCORRECTABLE) == (uncorrectable_i && (op_i.op != SOP_CMD_WRITE)))
  `ASU_ASSERT(RecordBad_A, valid_i |-> decision_o.record_bad == uncorrectable_i)
  `ASU_ASSERT(MayPark_A, valid_i |-> decision_o.may_park == (op_i.src == SOBJ_SRC_CORE))
  `ASU_ASSERT(
      ForeignAction_A,
      (valid_i && foreign && !uncorrectable_i) |-> (action == ACT_FAIL) && (decision_o.fail_code == ERR_DOMAIN))
  `ASU_ASSERT(DomainCode_A,
              (valid_i && (decision_o.fail_code == ERR_DOMAIN)) |-> foreign && !uncorrectable_i)
  `ASU_ASSERT(
      OffObjectAction_A,
      (valid_i && mode_off) |-> action inside {ACT_FAIL, ACT_UNCORRECTABLE, ACT_CMD_READ, ACT_CMD_WRITE, ACT_CONT, ACT_LINK_RELEASE, ACT_LINK_ABORT, ACT_SCRUB})

  // Each action only in the mode that allows it
  `ASU_ASSERT(CreditAction_A,
              (valid_i && action inside {ACT_POST, ACT_TAKE, ACT_TRY_TAKE}) |-> credit_like)
  `ASU_ASSERT(
      FlagAction_A,
      (valid_i && action inside {ACT_SET, ACT_CLEAR, ACT_WAIT}) |-> record_i.mode == MODE_FLAG)
  `ASU_ASSERT(ArriveAction_A, (valid_i && (action == ACT_ARRIVE)) |-> record_i.mode == MODE_BARRIER)
  `ASU_ASSERT(ReleaseAction_A,
              (valid_i && (action == ACT_LINK_RELEASE)) |-> release_matches && !uncorrectable_i)
  `ASU_ASSERT(
      ReleaseNoEffect_A,
      (valid_i && (op_i.op == SOP_LINK_RELEASE) && !uncorrectable_i) |-> (action == ACT_LINK_RELEASE) || (decision_o.fail_code == ERR_LINK))
  `ASU_ASSERT(
      AbortAction_A,
      (valid_i && (op_i.op == SOP_LINK_ABORT)) |-> action == (uncorrectable_i ? ACT_UNCORRECTABLE : ACT_LINK_ABORT))
  `ASU_ASSERT(
      ScrubAction_A,
      (valid_i && (op_i.op == SOP_SCRUB)) |-> action == (uncorrectable_i ? ACT_UNCORRECTABLE : ACT_SCRUB))

  // Operands as the operation asks
  `ASU_ASSERT(PostOperand_A, (valid_i && (op_i.op == SOP_POST)) |-> decision_o.inc == op_i.amount)
  `ASU_ASSERT(
      TakeOperand_A,
      (valid_i && (op_i.op inside {SOP_TAKE, SOP_TRY_TAKE})) |-> (decision_o.sub == op_i.amount) && (decision_o.inc == '0))
  `ASU_ASSERT(ArriveOperand_A,
              (valid_i && (op_i.op == SOP_ARRIVE)) |-> decision_o.inc == count_t'(1))
  `ASU_ASSERT(
      DoorbellOperand_A,
      (valid_i && (op_i.op == SOP_DBL_WRITE)) |-> decision_o.inc == (credit_like ? op_i.amount : count_t'(1)))
  `ASU_ASSERT(
      HeadOperand_A,
      (valid_i && !(op_i.op inside {SOP_TAKE, SOP_TRY_TAKE})) |-> decision_o.sub == head_amount_i)
  `ASU_ASSERT(HeadFits_A, valid_i |-> decision_o.head_fits == head_covered)

  // The register block refuses bad rings and modes, so none reaches us
  `ASU_ASSERT(CommandModeLegal_A, (valid_i && command_write) |-> op_i.mode <= MODE_RING)
  `ASU_ASSERT(
      CommandRingLegal_A,
      (valid_i && command_write && ring) |-> (op_i.limit != '0) && (op_i.limit <= count_t'(RingMaxSize)) && (op_i.amount <= op_i.limit) && (count_t'(op_i.head) < op_i.limit))
  `ASU_ASSERT(RecordModeLegal_A, (valid_i && !uncorrectable_i) |-> record_i.mode <= MODE_RING)

  // Ring tail of a sound ring
  logic        ring_sound;
  int unsigned tail_plain;
  int unsigned tail_expected;

  assign ring_sound = ring && !(uncorrectable_i && !command_write) && (ring_size != '0) &&
      (ring_head < ring_size) && (ring_count <= ring_size);
  assign tail_plain = int'(ring_head) + int'(ring_count);
  assign tail_expected = (tail_plain >= int'(ring_size)) ? tail_plain - int'(ring_size) : tail_plain;

  `ASU_ASSERT(RingTail_A, (valid_i && ring_sound) |-> int'(decision_o.ring_tail) == tail_expected)

endmodule
