// Compute stage of the object engine. The registered read stage has already
// chosen the action and its operands, so this stage forms three sums in
// parallel, each a carry-save layer and one carry-propagate adder, and selects
// the new record, the response and the list command from their signs. A ring
// moves its head by the granted amount beside them, with one conditional
// subtract of the size.

`include "asu_assert.svh"

module asu_sobj_exec
  import asu_pkg::*;
(
    // Clock, reset and valid serve the assertions only
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,

    input sobj_op_t       op_i,
    input sobj_decision_t decision_i,
    input obj_record_t    record_i,

    // Combined barrier entry enabled, and the object's kept completer
    input logic combined_i,
    input logic kept_i,

    // Pool state, and room left in the operation's domain
    input logic        free_valid_i,
    input waiter_idx_t free_idx_i,
    input logic        parked_any_i,
    input logic        pool_room_i,

    output obj_record_t record_o,
    output logic        rsp_valid_o,
    output status_e     rsp_status_o,
    output data_t       rsp_data_o,
    output logic        doorbell_fail_o,
    output data_t       doorbell_data_o,
    output obj_state_t  state_o,
    output wait_req_t   wait_o,
    output logic        continuation_o,
    output logic        err_valid_o,
    output err_code_e   err_code_o,
    output logic        domain_error_o,
    output logic        threshold_o,

    // Kept completer and link event
    output logic keep_o,
    output logic answer_o,
    output logic answer_error_o,
    output logic complete_o,

    // Credit moved by this operation, for the engine's invariant checks
    output count_t posted_o,
    output count_t granted_o
);

  localparam int unsigned WideWidth = CountWidth + 2;
  typedef logic [WideWidth-1:0] wide_t;

  // a + b + c + bit0 + carry_in with one carry-propagate adder. The carry
  // vector has a free bit 0, and a guard bit below the sum carries the
  // second increment.
  function automatic wide_t add3(input wide_t a, input wide_t b, input wide_t c, input logic bit0,
                                 input logic carry_in);
    wide_t sum_bits;
    logic [WideWidth-2:0] carry_bits;
    logic [WideWidth:0] total;
    sum_bits = a ^ b ^ c;
    carry_bits = (a[WideWidth-2:0] & b[WideWidth-2:0]) | (a[WideWidth-2:0] & c[WideWidth-2:0]) |
                 (b[WideWidth-2:0] & c[WideWidth-2:0]);
    total = {sum_bits, carry_in} + {carry_bits, bit0, carry_in};
    return wide_t'(total >> 1);
  endfunction

  // Count in the low word and a ring slot in the slot field
  function automatic data_t slot_data(input ring_idx_t slot, input count_t count);
    data_t word;
    word = data_t'(count);
    word[DataWidth-1:SlotFieldLsb] = SlotFieldWidth'(slot);
    return word;
  endfunction

  // READ layout, with the 1.0 fields where they were
  function automatic data_t read_data(input logic held, input logic waiters, input obj_mode_e mode,
                                      input logic generation, input count_t count,
                                      input ring_idx_t slot);
    data_t word;
    word = slot_data(slot, count);
    word[32] = generation;
    word[34:33] = mode[1:0];
    word[35] = waiters;
    word[36] = held;
    word[37] = mode[2];
    return word;
  endfunction

  // Sums
  wide_t  count_wide;
  wide_t  inc_wide;
  wide_t  sub_wide;
  wide_t  bound_wide;
  wide_t  threshold_wide;
  count_t after_inc;
  wide_t  remainder;
  wide_t  margin;
  wide_t  threshold_margin;
  logic   past_limit;
  logic   reaches_limit;
  logic   fits;
  logic   remainder_zero;
  logic   crosses;

  assign count_wide = wide_t'(record_i.count);
  assign inc_wide = wide_t'(decision_i.inc);
  assign sub_wide = wide_t'(decision_i.sub);
  assign bound_wide = wide_t'(decision_i.bound);
  assign threshold_wide = wide_t'(record_i.threshold);

  assign after_inc = record_i.count + decision_i.inc;
  assign remainder = add3(count_wide, inc_wide, ~sub_wide, 1'b0, 1'b1);
  assign margin = add3(bound_wide, ~count_wide, ~inc_wide, 1'b1, 1'b1);
  assign threshold_margin = add3(count_wide, inc_wide, ~threshold_wide, 1'b0, 1'b1);

  assign past_limit = margin[WideWidth-1];
  assign reaches_limit = margin[WideWidth-1] || (margin == '0);
  assign fits = !remainder[WideWidth-1];
  assign remainder_zero = remainder[CountWidth-1:0] == '0;
  assign crosses = decision_i.below_threshold && !decision_i.threshold_zero && !threshold_margin[WideWidth-1];

  // Ring head after a grant of sub slots. Only a granted amount is used,
  // and that is at most the size, so its low half is enough.
  typedef logic [RingIdxWidth:0] ring_wide_t;

  logic       ring;
  ring_idx_t  head_slot;
  ring_idx_t  head_step;
  ring_wide_t head_step_wrap;
  ring_idx_t  head_after;
  logic       head_wraps;

  assign ring = decision_i.ring;
  assign head_slot = record_i.limit[CountWidth-1:RingIdxWidth];
  assign head_step = head_slot + decision_i.sub[RingIdxWidth-1:0];
  assign head_step_wrap = decision_i.ring_head_wrap + {1'b0, decision_i.sub[RingIdxWidth-1:0]};
  assign head_wraps = !head_step_wrap[RingIdxWidth];
  assign head_after = head_wraps ? head_step_wrap[RingIdxWidth-1:0] : head_step;

  // Record, response and list command
  logic    from_core;
  logic    from_doorbell;
  logic    park;
  logic    pop;
  logic    granted;
  logic    detach;
  logic    more;
  status_e status;
  data_t   data;
  logic    failed;
  err_code_e code;
  logic    combined;
  logic    held_barrier;
  logic    park_ok;
  logic    domain_error;

  // The object index only matters to the engine
  logic unused_obj;
  assign unused_obj    = ^op_i.obj;

  assign from_core     = op_i.src == SOBJ_SRC_CORE;
  assign from_doorbell = op_i.src == SOBJ_SRC_DBL;
  assign more          = record_i.head != record_i.tail;

  // A held record stays combined when its entry is disabled, so that its
  // completer still gets the release or abort that the link owes it
  assign combined      = (record_i.mode == MODE_BARRIER) && (combined_i || record_i.held);
  assign held_barrier  = combined && record_i.held;

  // A park needs a free entry and room under its domain's cap
  assign park_ok       = free_valid_i && pool_room_i;
  assign domain_error  = (decision_i.action == ACT_FAIL) && (decision_i.fail_code == ERR_DOMAIN);

  always_comb begin
    record_o        = record_i;
    record_o.check  = '0;
    record_o.unused = '0;
    status          = ST_OK;
    data            = '0;
    failed          = 1'b0;
    code            = ERR_NONE;
    park            = 1'b0;
    pop             = 1'b0;
    granted         = 1'b0;
    detach          = 1'b0;
    continuation_o  = 1'b0;
    threshold_o     = 1'b0;
    keep_o          = 1'b0;
    answer_o        = 1'b0;
    complete_o      = 1'b0;
    posted_o        = '0;
    granted_o       = '0;
    wait_o          = '0;
    wait_o.cmd      = WAIT_NONE;

    case (decision_i.action)
      ACT_FAIL: begin
        failed = 1'b1;
        code   = decision_i.fail_code;
      end

      // The object is written off in its domain and its parked waiters
      // flushed
      ACT_UNCORRECTABLE: begin
        record_o        = '0;
        record_o.domain = record_i.domain;
        failed          = 1'b1;
        code            = ERR_ECC;
        wait_o.cmd      = WAIT_FLUSH;
        answer_o        = kept_i;
      end

      ACT_POST: begin
        if (past_limit) begin
          failed = 1'b1;
          code   = from_doorbell ? ERR_DOORBELL : ERR_OBJ_LIMIT;
        end else begin
          data           = slot_data(ring ? decision_i.ring_tail : '0, record_i.count);
          threshold_o    = crosses;
          posted_o       = decision_i.inc;
          record_o.count = after_inc;
          if (record_i.list_valid && fits) begin
            pop            = 1'b1;
            record_o.count = remainder[CountWidth-1:0];
            continuation_o = more && !remainder_zero;
          end
        end
      end

      ACT_CONT: begin
        if ((record_i.mode == MODE_CREDIT || ring) && record_i.list_valid && fits) begin
          pop            = 1'b1;
          record_o.count = remainder[CountWidth-1:0];
          continuation_o = more && !remainder_zero;
        end
      end

      ACT_TAKE: begin
        if (decision_i.amount_invalid) begin
          failed = 1'b1;
          code   = ERR_OBJ_AMOUNT;
        end else if (!record_i.list_valid && fits) begin
          data           = slot_data(ring ? head_slot : '0, record_i.count);
          granted        = 1'b1;
          granted_o      = decision_i.sub;
          record_o.count = remainder[CountWidth-1:0];
        end else begin
          park = 1'b1;
        end
      end

      ACT_TRY_TAKE: begin
        data = slot_data(ring ? head_slot : '0, record_i.count);
        if (record_i.list_valid || !fits) begin
          status = ST_FAIL;
        end else begin
          granted        = 1'b1;
          granted_o      = decision_i.sub;
          record_o.count = remainder[CountWidth-1:0];
        end
      end

      ACT_SET: begin
        data           = data_t'(record_i.count);
        threshold_o    = decision_i.below_threshold && decision_i.threshold_one;
        record_o.count = count_t'(1);
        detach         = record_i.list_valid;
      end

      ACT_CLEAR: begin
        data           = data_t'(record_i.count);
        record_o.count = '0;
      end

      ACT_WAIT: begin
        if (decision_i.count_set) begin
          data = data_t'(1);
        end else begin
          park = 1'b1;
        end
      end

      // A doorbell arrival counts even when it does not release, a core
      // arrival parks and counts only once it has a pool entry. A combined
      // barrier holds its list at the limit, and its completing core
      // arrival is kept without a pool entry. While held, doorbells count
      // for the next generation up to the limit.
      ACT_ARRIVE: begin
        data = data_t'(record_i.generation);
        if (held_barrier) begin
          if (from_core) begin
            failed = 1'b1;
            code   = ERR_HELD;
          end else if (past_limit) begin
            failed = 1'b1;
            code   = ERR_DOORBELL;
          end else begin
            threshold_o    = crosses;
            record_o.count = after_inc;
          end
        end else if (reaches_limit && combined) begin
          threshold_o    = crosses;
          record_o.count = '0;
          record_o.held  = 1'b1;
          complete_o     = 1'b1;
          keep_o         = from_core;
        end else if (reaches_limit) begin
          threshold_o         = crosses;
          record_o.count      = '0;
          record_o.generation = !record_i.generation;
          detach              = record_i.list_valid;
        end else if (!decision_i.may_park || park_ok) begin
          threshold_o    = crosses;
          record_o.count = after_inc;
          park           = decision_i.may_park;
        end else begin
          park = 1'b1;
        end
      end

      ACT_READ: begin
        data = read_data(
          record_i.held,
          record_i.list_valid,
          record_i.mode,
          record_i.generation,
          record_i.count,
          ring ? head_slot : '0
        );
      end

      ACT_CMD_READ: ;

      // Written back as read, with fresh check bits
      ACT_SCRUB: ;

      // The old list is woken with ERROR in list order when the record is
      // sound, and found by compare when it is not.
      ACT_CMD_WRITE: begin
        record_o           = '0;
        record_o.domain    = op_i.domain;
        record_o.mode      = op_i.mode;
        record_o.count     = op_i.amount;
        record_o.limit     = op_i.limit;
        record_o.threshold = op_i.threshold;
        failed             = parked_any_i || kept_i;
        code               = ERR_RECONFIG;
        answer_o           = kept_i;
        if (ring) begin
          record_o.limit[CountWidth-1:RingIdxWidth] = op_i.head;
        end
        if (decision_i.record_bad) begin
          wait_o.cmd = WAIT_FLUSH;
        end else begin
          detach = record_i.list_valid;
        end
      end

      // The link completes the generation that the record holds. A held
      // count that has reached the limit again completes the next one at
      // once.
      ACT_LINK_RELEASE: begin
        record_o.generation = !record_i.generation;
        detach              = record_i.list_valid;
        answer_o            = kept_i;
        if (reaches_limit) begin
          record_o.count = '0;
          complete_o     = 1'b1;
        end else begin
          record_o.held = 1'b0;
        end
      end

      // Written off as by an uncorrectable error, but the list is sound and
      // wakes in order, and nothing is logged
      ACT_LINK_ABORT: begin
        record_o        = '0;
        record_o.domain = record_i.domain;
        detach          = record_i.list_valid;
        answer_o        = kept_i;
      end
    endcase

    // Parking takes a pool entry charged to the operation's domain, or
    // answers RETRY with no effect
    if (park) begin
      if (park_ok) begin
        wait_o.cmd    = WAIT_APPEND;
        wait_o.source = op_i.source;
        wait_o.tag    = op_i.tag;
        wait_o.domain = op_i.domain;
        wait_o.amount = op_i.amount;
        wait_o.linked = record_i.list_valid;
        wait_o.tail   = record_i.tail;
        record_o.tail = free_idx_i;
        if (!record_i.list_valid) begin
          record_o.head       = free_idx_i;
          record_o.list_valid = 1'b1;
        end
      end else begin
        status = ST_RETRY;
        data   = '0;
      end
    end

    if (pop) begin
      wait_o.cmd          = WAIT_POP;
      wait_o.head         = record_i.head;
      wait_o.slot         = ring ? head_slot : '0;
      granted             = 1'b1;
      granted_o           = decision_i.sub;
      record_o.head       = decision_i.head_next;
      record_o.list_valid = more;
    end

    if (detach) begin
      wait_o.cmd          = WAIT_DETACH;
      wait_o.head         = record_i.head;
      wait_o.tail         = record_i.tail;
      wait_o.generation   = (record_i.mode == MODE_BARRIER) && record_i.generation;
      wait_o.error        = decision_i.action inside {ACT_CMD_WRITE, ACT_LINK_ABORT};
      record_o.list_valid = 1'b0;
    end

    // Every grant on a ring moves its head on by the amount
    if (ring && granted) begin
      record_o.limit[CountWidth-1:RingIdxWidth] = head_after;
    end

    if (failed && decision_i.action != ACT_CMD_WRITE) begin
      status = ST_ERROR;
      data   = '0;
    end
  end

  // A parked core request is answered by its wake instead, and a kept one
  // by the release or abort
  assign rsp_valid_o = from_core && !(park && park_ok) && !keep_o;
  assign rsp_status_o = status;
  assign rsp_data_o = data;

  assign doorbell_fail_o = failed;
  assign doorbell_data_o = (op_i.op == SOP_DBL_READ && !failed) ? read_data(
      record_i.held,
      record_i.list_valid,
      record_i.mode,
      record_i.generation,
      record_i.count,
      ring ? head_slot : '0
  ) : '0;

  // A domain error is counted for its domain and never logged
  assign err_valid_o = failed && !domain_error;
  assign err_code_o = code;
  assign domain_error_o = domain_error;

  // Only a release answers its completer OK
  assign answer_error_o = decision_i.action != ACT_LINK_RELEASE;

  // A ring reports its size as the limit, with head and tail beside it
  always_comb begin
    if (decision_i.action == ACT_CMD_WRITE) begin
      state_o = '{
          domain: op_i.domain,
          held: 1'b0,
          mode: op_i.mode,
          generation: 1'b0,
          waiters: 1'b0,
          count: op_i.amount,
          limit: op_i.limit,
          threshold: op_i.threshold,
          head: ring ? op_i.head : '0,
          tail: ring ? decision_i.ring_tail : '0
      };
    end else if (decision_i.action == ACT_UNCORRECTABLE) begin
      state_o        = '0;
      state_o.domain = record_i.domain;
    end else begin
      state_o = '{
          domain: record_i.domain,
          held: record_i.held,
          mode: record_i.mode,
          generation: record_i.generation,
          waiters: record_i.list_valid,
          count: record_i.count,
          limit: ring ? decision_i.bound : record_i.limit,
          threshold: record_i.threshold,
          head: ring ? head_slot : '0,
          tail: ring ? decision_i.ring_tail : '0
      };
    end
  end

  // Assertions
  `ASU_ASSERT_KNOWN(ActionKnown_A, valid_i ? decision_i.action : ACT_FAIL)
  `ASU_ASSERT_NEVER(PostPastLimit_A, valid_i && (posted_o != '0) && past_limit)
  `ASU_ASSERT_NEVER(GrantUnderflow_A, valid_i && (granted_o != '0) && !fits)
  `ASU_ASSERT_NEVER(
      CreditAboveLimit_A,
      valid_i && (record_i.mode == MODE_CREDIT) && (record_i.count <= record_i.limit) && (decision_i.action != ACT_CMD_WRITE) && (record_o.count > record_o.limit))
  `ASU_ASSERT_NEVER(AppendWithoutEntry_A, valid_i && (wait_o.cmd == WAIT_APPEND) && !park_ok)
  `ASU_ASSERT_NEVER(
      FitsDisagree_A,
      valid_i && (decision_i.action == ACT_POST || decision_i.action == ACT_CONT) && (fits != decision_i.head_fits))
  `ASU_ASSERT_NEVER(ContinuationWithoutPop_A, valid_i && continuation_o && (wait_o.cmd != WAIT_POP))

  // A post past the limit is refused and leaves the record as it was
  `ASU_ASSERT(
      PostRefused_A,
      (valid_i && (decision_i.action == ACT_POST) && past_limit) |-> failed && (record_o.count == record_i.count) && (record_o.list_valid == record_i.list_valid) && (wait_o.cmd == WAIT_NONE) && (posted_o == '0) && (granted_o == '0))

  // With waiters parked a take parks behind them and a try-take fails
  `ASU_ASSERT(
      TakeBehindWaiters_A,
      (valid_i && (decision_i.action == ACT_TAKE) && !decision_i.amount_invalid && record_i.list_valid) |-> park && (granted_o == '0) && (!park_ok || wait_o.linked))
  `ASU_ASSERT(
      TryTakeFails_A,
      (valid_i && (decision_i.action == ACT_TRY_TAKE) && record_i.list_valid) |-> (status == ST_FAIL) && (granted_o == '0))

  // Combined barriers hold their list within the limit, and keep a
  // completer only while held
  `ASU_ASSERT_NEVER(HeldNotBarrier_A, valid_i && record_o.held && (record_o.mode != MODE_BARRIER))
  `ASU_ASSERT_NEVER(HeldPastLimit_A, valid_i && record_o.held && (record_o.count > record_o.limit))
  `ASU_ASSERT_NEVER(KeptNotHeld_A, valid_i && kept_i && !decision_i.record_bad && !held_barrier)
  `ASU_ASSERT_NEVER(KeepTwice_A, valid_i && keep_o && kept_i)
  `ASU_ASSERT_NEVER(KeepWithList_A, valid_i && keep_o && (wait_o.cmd != WAIT_NONE))
  `ASU_ASSERT_NEVER(
      HeldCoreCounted_A,
      valid_i && held_barrier && from_core && (decision_i.action != ACT_UNCORRECTABLE) && (record_o.count != record_i.count))
  `ASU_ASSERT(
      AnswerKept_A,
      valid_i |-> answer_o == (kept_i && (decision_i.action inside {ACT_UNCORRECTABLE, ACT_CMD_WRITE, ACT_LINK_RELEASE, ACT_LINK_ABORT})))
  `ASU_COVER(CompleteByCore_C, valid_i && complete_o && keep_o)
  `ASU_COVER(CompleteByDoorbell_C, valid_i && complete_o && from_doorbell)
  `ASU_COVER(HeldCoreRefused_C,
             valid_i && held_barrier && from_core && (decision_i.action == ACT_ARRIVE))
  `ASU_COVER(
      HeldDoorbellAtLimit_C,
      valid_i && held_barrier && from_doorbell && (decision_i.action == ACT_ARRIVE) && past_limit)
  `ASU_COVER(HeldDoorbellReachesLimit_C,
             valid_i && held_barrier && from_doorbell && !past_limit && reaches_limit)
  `ASU_COVER(ReleaseWithList_C,
             valid_i && (decision_i.action == ACT_LINK_RELEASE) && record_i.list_valid)
  `ASU_COVER(ReleaseAtLimit_C, valid_i && (decision_i.action == ACT_LINK_RELEASE) && complete_o)
  `ASU_COVER(AbortWithList_C,
             valid_i && (decision_i.action == ACT_LINK_ABORT) && record_i.list_valid && kept_i)
  `ASU_COVER(ReconfigureKept_C, valid_i && (decision_i.action == ACT_CMD_WRITE) && kept_i)
  `ASU_COVER(UncorrectableKept_C, valid_i && (decision_i.action == ACT_UNCORRECTABLE) && kept_i)

  // Rings move head only on a grant, by its amount, and stay below their size
  logic ring_moves;

  assign ring_moves = valid_i && ring && granted;

  `ASU_ASSERT_NEVER(
      RingHeadMoved_A,
      valid_i && ring && !granted && (decision_i.action != ACT_CMD_WRITE) && !(decision_i.action inside {ACT_UNCORRECTABLE, ACT_LINK_ABORT}) && (record_o.limit != record_i.limit))
  `ASU_ASSERT_NEVER(RingGrantAboveSize_A, ring_moves && (decision_i.sub > decision_i.bound))
  `ASU_ASSERT_NEVER(RingGenerationSet_A, valid_i && ring && record_o.generation)

  // A grant takes its slots from the head, and head moves on by exactly the
  // granted amount modulo the size
  int unsigned head_plain;
  int unsigned head_expected;
  ring_idx_t   head_written;

  assign head_plain = int'(head_slot) + int'(decision_i.sub);
  assign head_expected = (head_plain >= int'(decision_i.bound)) ?
      head_plain - int'(decision_i.bound) : head_plain;
  assign head_written = record_o.limit[CountWidth-1:RingIdxWidth];

  `ASU_ASSERT(RingHeadStep_A, ring_moves |-> int'(head_written) == head_expected)
  `ASU_ASSERT(
      RingGrantSlot_A,
      (valid_i && ring && granted && !pop) |-> (rsp_data_o[DataWidth-1:SlotFieldLsb] == SlotFieldWidth'(head_slot)))
  `ASU_ASSERT(RingPopSlot_A, (valid_i && ring && pop) |-> wait_o.slot == head_slot)
  `ASU_ASSERT_NEVER(SlotOutsideRing_A, valid_i && !ring && (wait_o.slot != '0))
  `ASU_COVER(RingHeadWrap_C, ring_moves && head_wraps)
  `ASU_COVER(RingGrantAcrossWrap_C, ring_moves && head_wraps && (head_after != '0))
  `ASU_COVER(RingPostPops_C, valid_i && ring && (decision_i.action == ACT_POST) && pop)
  `ASU_COVER(RingContinuation_C, valid_i && ring && (decision_i.action == ACT_CONT) && pop)
  `ASU_COVER(RingPostPastSize_C, valid_i && ring && (decision_i.action == ACT_POST) && past_limit)
  `ASU_COVER(RingTakeZero_C,
             valid_i && ring && (decision_i.action == ACT_TAKE) && (op_i.amount == '0))
  `ASU_COVER(RingTakeAboveSize_C,
             valid_i && ring && (decision_i.action == ACT_TAKE) && (op_i.amount > decision_i.bound))
  `ASU_COVER(RingTryTakeFails_C, valid_i && ring && (status == ST_FAIL))

  // Domains. A domain error changes nothing and is never logged, and a
  // park may be refused by the cap while the pool has free entries.
  `ASU_ASSERT(
      DomainErrorNoEffect_A,
      (valid_i && domain_error) |-> (record_o[RecordDataWidth-1:0] == record_i[RecordDataWidth-1:0]) && (wait_o.cmd == WAIT_NONE) && (status == ST_ERROR) && !threshold_o && !continuation_o && !keep_o && !answer_o && !complete_o)
  // A scrub writes its record back unchanged and has no outcome of its own
  `ASU_ASSERT(
      ScrubNoEffect_A,
      (valid_i && (decision_i.action == ACT_SCRUB)) |-> (record_o[RecordDataWidth-1:0] == record_i[RecordDataWidth-1:0]) && (wait_o.cmd == WAIT_NONE) && !failed && !rsp_valid_o && !threshold_o && !continuation_o && !keep_o && !answer_o && !complete_o)

  `ASU_ASSERT_NEVER(DomainErrorSource_A, valid_i && domain_error && !(from_core || from_doorbell))
  `ASU_COVER(DomainCore_C, valid_i && domain_error && from_core)
  `ASU_COVER(DomainDoorbellWrite_C, valid_i && domain_error && (op_i.op == SOP_DBL_WRITE))
  `ASU_COVER(DomainDoorbellRead_C, valid_i && domain_error && (op_i.op == SOP_DBL_READ))
  `ASU_COVER(PoolCapRetry_C, valid_i && park && free_valid_i && !pool_room_i)

  `ASU_COVER(PostPops_C, valid_i && (decision_i.action == ACT_POST) && (wait_o.cmd == WAIT_POP))
  `ASU_COVER(BarrierRelease_C, valid_i && (decision_i.action == ACT_ARRIVE) && reaches_limit)
  `ASU_COVER(PostPastLimit_C, valid_i && (decision_i.action == ACT_POST) && past_limit)

endmodule
