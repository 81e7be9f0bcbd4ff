// Object engine for the credit, flag, barrier and ring objects, which live in
// one single-port SRAM. An operation is granted and reads its record, checks
// its ECC and looks up the head waiter in the registered read stage, computes,
// and writes the record back with fresh check bits. The port alternates read and write slots, so one
// operation completes every two cycles. A post that frees more than one waiter
// is followed by continuation passes of its object, and no other operation on
// that object is accepted until the last pass has run. Barriers combined
// across clusters hold their list at the local limit until the link releases
// or aborts them. A ring is a credit object whose grants carry slot indices,
// and it keeps its head in the high half of the limit word.

`include "asu_assert.svh"

module asu_sobj
  import asu_pkg::*;
#(
    // Proofs lower the streak to reach the continuation queue within their
    // depth
    parameter int unsigned MaxStreak = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t cfg_i,

    // Core object operations
    input  logic           core_valid_i,
    output logic           core_ready_o,
    input  sobj_core_req_t core_req_i,

    // Doorbell beats
    input  logic          dbl_valid_i,
    output logic          dbl_ready_o,
    input  sobj_dbl_req_t dbl_req_i,
    output logic          dbl_rsp_valid_o,
    output sobj_dbl_rsp_t dbl_rsp_o,

    // OBJ_CMD
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  obj_cmd_t   cmd_i,
    output logic       cmd_done_o,
    output obj_state_t cmd_state_o,

    // Combined barriers
    input  logic        [NumCombined-1:0] combined_i,
    input  logic                          link_valid_i,
    output logic                          link_ready_o,
    input  link_op_t                      link_op_i,
    output logic                          link_event_valid_o,
    output link_event_t                   link_event_o,

    // Responses and wakes
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output core_rsp_t rsp_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output core_rsp_t wake_o,

    // Register block
    input  logic        inject_arm_i,
    input  ecc_inject_t inject_i,
    output logic        inject_done_o,
    output logic        corrected_valid_o,
    output obj_idx_t    corrected_obj_o,
    output logic        thresh_valid_o,
    output obj_idx_t    thresh_obj_o,
    output domain_t     thresh_domain_o,
    output logic        cmd_moved_o,
    output logic        init_busy_o,
    output logic        err_valid_o,
    output err_event_t  err_o,
    output logic        idle_o,

    // Software domains
    input  domain_cfg_t                  dom_cfg_i,
    output pool_cap_t   [NumDomains-1:0] pool_use_o,
    output logic                         dom_err_valid_o,
    output domain_t                      dom_err_domain_o
);

  localparam int unsigned ContinuationDepth = 4;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned SegmentDepth = 4;
  localparam int unsigned ContinuationCountWidth = $clog2(ContinuationDepth + 1);
  localparam int unsigned RspFillWidth = $clog2(RspDepth + 1);
  localparam int unsigned SegmentCountWidth = $clog2(SegmentDepth + 1);

  // Objects that can be combined. The proof-only build has fewer objects
  // than combined barriers.
  localparam int unsigned NumKept = (NumCombined < NumObjects) ? NumCombined : NumObjects;
  localparam int unsigned KeptIdxWidth = (NumKept > 1) ? $clog2(NumKept) : 1;

  typedef logic [KeptIdxWidth-1:0] kept_idx_t;

  // The compare is wider than the index, which the proof-only build needs
  function automatic logic kept_object(input obj_idx_t obj);
    return 32'(obj) < NumKept;
  endfunction

  typedef logic [ContinuationCountWidth-1:0] continuation_count_t;
  typedef logic [RspFillWidth-1:0] rsp_fill_t;

  // Record SRAM. The operation granted reads it, and the write stage writes
  // it in the next cycle.
  logic                             sweep;
  logic       [RecordWordWidth-1:0] ram_rdata;
  logic                             write_inject;
  ecc_class_e                       write_inject_class;
  domain_t                          write_inject_domain;

  assign init_busy_o = sweep;

  // Pipeline registers, and the read stage's operation
  logic                                        read_valid;
  sobj_op_t                                    read_op;
  logic                                        s2_valid_q;
  sobj_op_t                                    s2_op_q;
  sobj_decision_t                              s2_decision_q;
  obj_record_t                                 s2_record_q;
  logic                                        s3_valid_q;
  obj_idx_t                                    s3_obj_q;
  obj_record_t                                 s3_record_q;
  logic                                        s3_continuation_q;
  logic                                        s2_combined_q;
  logic                                        s2_kept_q;
  logic                                        s2_corrected_q;

  // Continuation queue
  obj_idx_t                                    continuation_head;
  continuation_count_t                         continuation_count;
  continuation_count_t                         continuation_room;
  logic                                        continuation_push;
  logic                                        continuation_pop;

  // Room in the response and segment queues
  rsp_fill_t                                   rsp_room;
  logic                [SegmentCountWidth-1:0] segment_room;

  // Arbitrate and read
  logic                                        s2_core;
  sobj_op_t                                    grant_op;
  logic                                        slot;
  logic                                        segment_ok;
  logic                                        continuation_ok;
  logic                                        rsp_ok;
  logic                                        doorbell_blocked;
  logic                                        core_blocked;
  logic                                        cmd_blocked;
  logic                                        link_blocked;
  logic                                        chain_due;
  logic                                        chain;
  logic                                        chained;
  logic                                        pass_owed;
  logic                                        continuation_req;
  logic                                        doorbell_req;
  logic                                        core_req;
  logic                                        cmd_req;
  logic                                        link_req;
  logic                                        answer_owed;
  logic                                        grant;
  sobj_src_e                                   grant_src;

  assign s2_core = s2_op_q.src == SOBJ_SRC_CORE;

  // The queue room covers the operation in the compute stage, whose pushes
  // land before this grant reaches that stage.
  assign slot = !sweep && !read_valid && !s3_valid_q;
  assign segment_ok = segment_room > SegmentCountWidth'(s2_valid_q);
  assign continuation_ok = continuation_room > continuation_count_t'(s2_valid_q);
  assign rsp_ok = rsp_room > rsp_fill_t'(s2_valid_q && s2_core);

  // A post or pass whose head fits, with a second waiter behind it, owes a
  // continuation pass. A post owes one even when it turns out to fail or to
  // leave no credit, and that pass then finds nothing to do unless the record
  // has gone bad. The pass follows at once when it wins the next slot and is
  // queued otherwise.
  assign chain_due = s2_valid_q && (s2_decision_q.action == ACT_POST || s2_decision_q.action == ACT_CONT) &&
      s2_record_q.list_valid && (s2_record_q.head != s2_record_q.tail) && s2_decision_q.head_fits;
  assign chain = chain_due && segment_ok;

  assign continuation_req = chain || ((continuation_count != '0) && segment_ok);
  assign doorbell_req = dbl_valid_i && !doorbell_blocked && segment_ok && continuation_ok;
  assign cmd_req = cmd_valid_i && !cmd_blocked && segment_ok && continuation_ok;

  // A core operation waits while a completer's answer is owed, so that the
  // answer gets the next place in the response queue and its object cannot
  // keep a new completer before the old one has left.
  assign core_req = core_valid_i && !core_blocked && segment_ok && continuation_ok && rsp_ok &&
      !answer_owed;
  assign link_req = link_valid_i && !link_blocked && segment_ok && continuation_ok && rsp_ok;

  asu_sobj_arb #(
      .MaxStreak(MaxStreak)
  ) u_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_i               (slot),
      .link_i               (link_req),
      .continuation_i       (continuation_req),
      .doorbell_i           (doorbell_req),
      .core_i               (core_req),
      .cmd_i                (cmd_req),
      .core_req_i           (core_req_i),
      .dbl_req_i            (dbl_req_i),
      .cmd_req_i            (cmd_i),
      .link_req_i           (link_op_i),
      .continuation_object_i(chain ? s2_op_q.obj : continuation_head),
      .grant_o              (grant),
      .grant_src_o          (grant_src),
      .grant_op_o           (grant_op)
  );

  assign chained = grant && (grant_src == SOBJ_SRC_CONT) && chain;
  assign continuation_pop = grant && (grant_src == SOBJ_SRC_CONT) && !chain;

  asu_sobj_ram u_ram (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweep_o              (sweep),
      .read_i               (grant),
      .read_object_i        (grant_op.obj),
      .compute_valid_i      (s2_valid_q),
      .write_valid_i        (s3_valid_q),
      .write_object_i       (s3_obj_q),
      .write_data_i         (s3_record_q[RecordDataWidth-1:0]),
      .inject_arm_i         (inject_arm_i),
      .inject_i             (inject_i),
      .write_inject_o       (write_inject),
      .write_inject_class_o (write_inject_class),
      .write_inject_domain_o(write_inject_domain),
      .rdata_o              (ram_rdata)
  );

  // Registered read
  logic           read_bypass;
  logic           read_hold;
  logic           accept;
  logic           load;
  logic           advance;
  logic           corrected;
  waiter_idx_t    read_head;
  waiter_idx_t    flop_head;
  count_t         read_amount;
  waiter_idx_t    read_next;
  count_t         flop_amount;
  waiter_idx_t    flop_next;
  sobj_decision_t decision;
  obj_record_t    record;
  logic           combined;
  logic           kept;

  asu_sobj_read u_read (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .grant_i              (grant),
      .grant_op_i           (grant_op),
      .compute_valid_i      (s2_valid_q),
      .compute_object_i     (s2_op_q.obj),
      .ram_rdata_i          (ram_rdata),
      .write_record_i       (s3_record_q),
      .write_continuation_i (s3_continuation_q),
      .write_inject_i       (write_inject),
      .write_inject_class_i (write_inject_class),
      .write_inject_domain_i(write_inject_domain),
      .read_head_o          (read_head),
      .read_amount_i        (read_amount),
      .read_next_i          (read_next),
      .flop_head_o          (flop_head),
      .flop_amount_i        (flop_amount),
      .flop_next_i          (flop_next),
      .answer_owed_i        (answer_owed),
      .valid_o              (read_valid),
      .op_o                 (read_op),
      .bypass_o             (read_bypass),
      .hold_o               (read_hold),
      .accept_o             (accept),
      .load_o               (load),
      .advance_o            (advance),
      .corrected_o          (corrected),
      .decision_o           (decision),
      .record_o             (record)
  );

  assign core_ready_o = accept && (read_op.src == SOBJ_SRC_CORE);
  assign dbl_ready_o = accept && (read_op.src == SOBJ_SRC_DBL);
  assign cmd_ready_o = accept && (read_op.src == SOBJ_SRC_CMD);
  assign link_ready_o = accept && (read_op.src == SOBJ_SRC_LINK);

  // Entry enable and kept completer of the object. Only the compute stage
  // changes a completer, and it is empty while this stage is busy.
  assign combined = kept_object(read_op.obj) && combined_i[kept_idx_t'(read_op.obj)];

  // A held operation loads these registers twice, and only the second load
  // is valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      s2_op_q        <= read_op;
      s2_decision_q  <= decision;
      s2_record_q    <= record;
      s2_combined_q  <= combined;
      s2_kept_q      <= kept && kept_object(read_op.obj);
      s2_corrected_q <= corrected;
    end
  end

  // Compute
  obj_record_t exec_record;
  logic        exec_rsp_valid;
  status_e     exec_rsp_status;
  data_t       exec_rsp_data;
  logic        exec_doorbell_fail;
  data_t       exec_doorbell_data;
  obj_state_t  exec_state;
  wait_req_t   exec_wait;
  logic        exec_continuation;
  logic        exec_err_valid;
  err_code_e   exec_err_code;
  logic        exec_domain_error;
  logic        exec_threshold;
  count_t      exec_posted;
  count_t      exec_granted;
  wait_req_t   wait_req;
  logic        free_valid;
  waiter_idx_t free_idx;
  logic        parked_any;
  logic        wait_idle;
  logic        exec_keep;
  logic        exec_answer;
  logic        exec_answer_error;
  logic        exec_complete;
  logic        compute_kept_object;

  assign compute_kept_object = kept_object(s2_op_q.obj);

  // Pool caps. The room flags come from flops in the pool, so the compute
  // stage selects its domain's flag at the append itself, and a cap written
  // in the meantime is already seen.
  pool_cap_t [NumDomains-1:0] pool_cap;
  logic      [NumDomains-1:0] pool_room;
  logic                       compute_room;

  for (genvar d = 0; d < NumDomains; d++) begin : g_pool_cap
    assign pool_cap[d] = dom_cfg_i.limit[d].pool;
  end

  assign compute_room = pool_room[s2_op_q.domain];

  asu_sobj_exec u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (s2_valid_q),
      .op_i           (s2_op_q),
      .decision_i     (s2_decision_q),
      .record_i       (s2_record_q),
      .combined_i     (s2_combined_q),
      .kept_i         (s2_kept_q),
      .free_valid_i   (free_valid),
      .free_idx_i     (free_idx),
      .parked_any_i   (parked_any),
      .pool_room_i    (compute_room),
      .record_o       (exec_record),
      .rsp_valid_o    (exec_rsp_valid),
      .rsp_status_o   (exec_rsp_status),
      .rsp_data_o     (exec_rsp_data),
      .doorbell_fail_o(exec_doorbell_fail),
      .doorbell_data_o(exec_doorbell_data),
      .state_o        (exec_state),
      .wait_o         (exec_wait),
      .continuation_o (exec_continuation),
      .err_valid_o    (exec_err_valid),
      .err_code_o     (exec_err_code),
      .domain_error_o (exec_domain_error),
      .threshold_o    (exec_threshold),
      .keep_o         (exec_keep),
      .answer_o       (exec_answer),
      .answer_error_o (exec_answer_error),
      .complete_o     (exec_complete),
      .posted_o       (exec_posted),
      .granted_o      (exec_granted)
  );

  always_comb begin
    wait_req = exec_wait;
    if (!s2_valid_q) begin
      wait_req.cmd = WAIT_NONE;
    end
  end

  asu_wait #(
      .SegmentDepth(SegmentDepth)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_head_i   (read_head),
      .read_amount_o (read_amount),
      .read_next_o   (read_next),
      .write_head_i  (flop_head),
      .write_amount_o(flop_amount),
      .write_next_o  (flop_next),
      .obj_i         (s2_op_q.obj),
      .req_i         (wait_req),
      .parked_any_o  (parked_any),
      .free_valid_o  (free_valid),
      .free_idx_o    (free_idx),
      .segment_room_o(segment_room),
      .pool_cap_i    (pool_cap),
      .pool_room_o   (pool_room),
      .pool_use_o    (pool_use_o),
      .wake_valid_o  (wake_valid_o),
      .wake_ready_i  (wake_ready_i),
      .wake_o        (wake_o),
      .idle_o        (wait_idle)
  );

  // Core responses and kept completers. An answer waits in the completer
  // registers until the response queue has a place that no granted core
  // operation has reserved, so no operation needs room for it.
  logic compute_push;
  logic s1_core;

  assign s1_core = read_valid && (read_op.src == SOBJ_SRC_CORE);
  assign compute_push = s2_valid_q && exec_rsp_valid;

  asu_sobj_completer #(
      .NumKept (NumKept),
      .RspDepth(RspDepth)
  ) u_completer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_i        (kept_idx_t'(read_op.obj)),
      .kept_o          (kept),
      .object_i        (kept_idx_t'(s2_op_q.obj)),
      .keep_i          (s2_valid_q && exec_keep),
      .source_i        (s2_op_q.source),
      .tag_i           (s2_op_q.tag),
      .answer_i        (s2_valid_q && exec_answer),
      .error_i         (exec_answer_error),
      .generation_i    (s2_record_q.generation),
      .compute_push_i  (compute_push),
      .compute_status_i(exec_rsp_status),
      .compute_data_i  (exec_rsp_data),
      .read_core_i     (s1_core),
      .compute_core_i  (s2_valid_q && s2_core),
      .owed_o          (answer_owed),
      .room_o          (rsp_room),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_o           (rsp_o)
  );

  // Continuation queue. An owed pass that does not get the next slot, to the
  // streak limit or for want of segment room, is queued here. The operation
  // granted in that slot sees s3_continuation_q and is squashed if it is on the same
  // object, because the queue only holds the object back from the next grant.
  assign pass_owed = s2_valid_q && (exec_continuation || chain_due);
  assign continuation_push = pass_owed && !chained;

  asu_sobj_cont #(
      .Depth(ContinuationDepth)
  ) u_continuation (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (continuation_push),
      .push_object_i     (s2_op_q.obj),
      .pop_i             (continuation_pop),
      .head_object_o     (continuation_head),
      .count_o           (continuation_count),
      .room_o            (continuation_room),
      .core_object_i     (core_req_i.obj),
      .core_blocked_o    (core_blocked),
      .doorbell_object_i (dbl_req_i.obj),
      .doorbell_blocked_o(doorbell_blocked),
      .command_object_i  (cmd_i.obj),
      .command_blocked_o (cmd_blocked),
      .link_object_i     (obj_idx_t'(link_op_i.barrier)),
      .link_blocked_o    (link_blocked)
  );

  // Write stage and event outputs
  logic          err_valid_q;
  err_event_t    err_q;
  logic          threshold_valid_q;
  obj_idx_t      threshold_obj_q;
  domain_t       threshold_domain_q;
  logic          cmd_moved_q;
  logic          domain_error_q;
  domain_t       domain_error_domain_q;
  logic          doorbell_rsp_valid_q;
  sobj_dbl_rsp_t doorbell_rsp_q;
  logic          cmd_done_q;
  obj_state_t    cmd_state_q;
  logic          link_event_valid_q;
  link_event_t   link_event_q;
  logic          corrected_valid_q;
  logic          abort_trigger;

  // An uncorrectable error or a rewrite aborts a combined barrier. The link ignores
  // the trigger when the object's entry is not enabled.
  assign abort_trigger = compute_kept_object &&
      (s2_decision_q.action inside {ACT_UNCORRECTABLE, ACT_CMD_WRITE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q           <= 1'b0;
      s3_continuation_q    <= 1'b0;
      err_valid_q          <= 1'b0;
      threshold_valid_q    <= 1'b0;
      doorbell_rsp_valid_q <= 1'b0;
      cmd_done_q           <= 1'b0;
      link_event_valid_q   <= 1'b0;
      domain_error_q       <= 1'b0;
      corrected_valid_q    <= 1'b0;
    end else begin
      s3_valid_q           <= s2_valid_q;
      s3_continuation_q    <= pass_owed;
      err_valid_q          <= s2_valid_q && exec_err_valid;
      threshold_valid_q    <= s2_valid_q && exec_threshold;
      doorbell_rsp_valid_q <= s2_valid_q && (s2_op_q.src == SOBJ_SRC_DBL);
      cmd_done_q           <= s2_valid_q && (s2_op_q.src == SOBJ_SRC_CMD);
      link_event_valid_q   <= s2_valid_q && (exec_complete || abort_trigger);
      domain_error_q       <= s2_valid_q && exec_domain_error;
      corrected_valid_q    <= s2_valid_q && s2_corrected_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_obj_q <= s2_op_q.obj;
      s3_record_q <= exec_record;
      err_q.code <= exec_err_code;
      err_q.source <= s2_core ? s2_op_q.source : '0;
      err_q.tag <= s2_core ? s2_op_q.tag :
          (exec_err_code == ERR_LINK) ? tag_t'(DROP_NO_EFFECT) : '0;
      err_q.addr <= {
        cfg_i.obj_base[AddrWidth-1:ObjWindowOffsetWidth], obj_window_idx_t'(s2_op_q.obj), 3'b000
      };
      threshold_obj_q <= s2_op_q.obj;
      threshold_domain_q <= s2_record_q.domain;
      cmd_moved_q <= (s2_op_q.op == SOP_CMD_WRITE) &&
          (s2_decision_q.record_bad || (s2_op_q.domain != s2_record_q.domain));
      domain_error_domain_q <= s2_op_q.domain;
      doorbell_rsp_q.fail <= exec_doorbell_fail;
      doorbell_rsp_q.data <= exec_doorbell_data;
      cmd_state_q <= exec_state;
      link_event_q.kind <= exec_complete ? LINK_EVENT_COMPLETE : LINK_EVENT_ABORT;
      link_event_q.barrier <= combined_idx_t'(s2_op_q.obj);
      link_event_q.generation <= exec_complete && exec_record.generation;
    end
  end

  assign err_valid_o        = err_valid_q;
  assign err_o              = err_q;
  assign thresh_valid_o     = threshold_valid_q;
  assign thresh_obj_o       = threshold_obj_q;
  assign thresh_domain_o    = threshold_domain_q;
  assign cmd_moved_o        = cmd_done_q && cmd_moved_q;
  assign dom_err_valid_o    = domain_error_q;
  assign dom_err_domain_o   = domain_error_domain_q;
  assign dbl_rsp_valid_o    = doorbell_rsp_valid_q;
  assign dbl_rsp_o          = doorbell_rsp_q;
  assign cmd_done_o         = cmd_done_q;
  assign cmd_state_o        = cmd_state_q;
  assign inject_done_o      = write_inject;
  assign link_event_valid_o = link_event_valid_q;
  assign link_event_o       = link_event_q;
  assign corrected_valid_o  = corrected_valid_q;
  assign corrected_obj_o    = s3_obj_q;

  // Only the object window base is needed, for error addresses, and only
  // the pool caps of the domain configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.mem_base, cfg_i.mem_mask, cfg_i.quota, cfg_i.tick_div,
                        cfg_i.obj_base[ObjWindowOffsetWidth-1:0], dom_cfg_i.src_domain,
                        dom_cfg_i.dma_domain};

  logic [NumDomains-1:0] unused_caps;
  for (genvar d = 0; d < NumDomains; d++) begin : g_unused_caps
    assign unused_caps[d] = ^{dom_cfg_i.limit[d].tracker, dom_cfg_i.limit[d].monitor};
  end

  assign idle_o = !sweep && !read_valid && !s2_valid_q && !s3_valid_q &&
      (continuation_count == '0) && !answer_owed && !rsp_valid_o && wait_idle;

  // Assertions
  `ASU_ASSERT_KNOWN(ReadyKnown_A, {core_ready_o, dbl_ready_o, cmd_ready_o, link_ready_o})
  `ASU_ASSERT_KNOWN(OutValidKnown_A, {rsp_valid_o, wake_valid_o, dbl_rsp_valid_o, cmd_done_o,
                                      err_valid_o, thresh_valid_o, inject_done_o,
                                      link_event_valid_o, corrected_valid_o})
  `ASU_ASSERT_KNOWN(InValidKnown_A, {core_valid_i, dbl_valid_i, cmd_valid_i, link_valid_i,
                                     rsp_ready_i, wake_ready_i})
  `ASU_ASSERT_HANDSHAKE(CoreStable_A, core_valid_i, core_ready_o, core_req_i)
  `ASU_ASSERT_HANDSHAKE(DoorbellStable_A, dbl_valid_i, dbl_ready_o, dbl_req_i)
  `ASU_ASSERT_HANDSHAKE(CmdStable_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `ASU_ASSERT_HANDSHAKE(LinkStable_A, link_valid_i, link_ready_o, link_op_i)
  `ASU_ASSERT(CoreReadyValid_A, core_ready_o |-> core_valid_i)
  `ASU_ASSERT(DoorbellReadyValid_A, dbl_ready_o |-> dbl_valid_i)
  `ASU_ASSERT(CmdReadyValid_A, cmd_ready_o |-> cmd_valid_i)
  `ASU_ASSERT(LinkReadyValid_A, link_ready_o |-> link_valid_i)
  `ASU_ASSERT_NEVER(ReadySweep_A,
                    sweep && (core_ready_o || dbl_ready_o || cmd_ready_o || link_ready_o))
  `ASU_ASSERT_NEVER(ResponseNotCore_A, compute_push && !s2_core)
  `ASU_ASSERT_NEVER(CoreMeetsAnswer_A, s2_valid_q && s2_core && $past(answer_owed))

  // Combined barriers. Held records stay on objects that can be combined,
  // one event leaves per operation, and a detach leaves no entry of its
  // object parked, so a later flush by object never finds one.
  `ASU_ASSERT_NEVER(HeldObject_A, s3_valid_q && s3_record_q.held && !kept_object(s3_obj_q))
  `ASU_ASSERT_NEVER(CompleteAndAbort_A, s2_valid_q && exec_complete && abort_trigger)
  `ASU_ASSERT(DetachWakesAll_A, (wait_req.cmd == WAIT_DETACH) |=> !parked_any)

  // Rings hold at most their size and keep head below it
  ring_idx_t write_ring_size;
  ring_idx_t write_ring_head;
  logic      write_ring;

  assign write_ring      = s3_valid_q && (s3_record_q.mode == MODE_RING);
  assign write_ring_size = s3_record_q.limit[RingIdxWidth-1:0];
  assign write_ring_head = s3_record_q.limit[CountWidth-1:RingIdxWidth];

  `ASU_ASSERT_NEVER(RingAboveSize_A, write_ring && (s3_record_q.count > count_t'(write_ring_size)))
  `ASU_ASSERT_NEVER(RingHeadPastSize_A, write_ring && (write_ring_head >= write_ring_size))

  `ASU_COVER(CoreSquashedForAnswer_C, s1_core && answer_owed)
  `ASU_COVER(LinkHeldByPass_C, link_valid_i && link_blocked)
  `ASU_COVER(ReleaseNoEffect_C, err_valid_o && (err_o.code == ERR_LINK))
  `ASU_COVER(AbortTrigger_C, link_event_valid_o && (link_event_o.kind == LINK_EVENT_ABORT))
  `ASU_COVER(ContinuationPass_C, grant && (grant_src == SOBJ_SRC_CONT))
  `ASU_COVER(ChainedPass_C, chained)
  `ASU_COVER(QueuedPass_C, continuation_pop)
  `ASU_COVER(OwedPassQueued_C, continuation_push && !exec_continuation)
  `ASU_COVER(ContinuationHold_C, (core_valid_i && core_blocked) || (cmd_valid_i && cmd_blocked))
  `ASU_ASSERT(BypassSelect_A,
              read_valid |-> read_bypass == (s3_valid_q && (s3_obj_q == read_op.obj)))
  `ASU_COVER(Uncorrectable_C, s2_valid_q && (s2_decision_q.action == ACT_UNCORRECTABLE))
  `ASU_COVER(ThresholdCrossed_C, thresh_valid_o)

  // Domains. A core or doorbell operation of another domain writes its
  // record back as it read it and leaves the pool alone. An uncorrectable
  // rewrite keeps the domain bits, and only a command write changes them.
  logic         compute_foreign;
  logic         compute_moves;
  logic         compute_port;
  logic         written_off;
  domain_t      read_domain;
  record_data_t read_payload;
  record_data_t written_payload;

  assign compute_port = s2_op_q.src inside {SOBJ_SRC_CORE, SOBJ_SRC_DBL};
  assign compute_foreign = s2_valid_q && compute_port && (s2_op_q.domain != s2_record_q.domain) &&
      !s2_decision_q.record_bad;
  assign compute_moves = s2_valid_q && (s2_decision_q.action == ACT_CMD_WRITE) &&
      (s2_op_q.domain != s2_record_q.domain);
  assign written_off = s2_valid_q && (s2_decision_q.action == ACT_UNCORRECTABLE);
  assign read_domain = s2_record_q.domain;
  assign read_payload = s2_record_q[RecordDataWidth-1:0];
  assign written_payload = s3_record_q[RecordDataWidth-1:0];

  `ASU_ASSERT(ForeignUnchanged_A, compute_foreign |=> (written_payload == $past(read_payload)))
  `ASU_ASSERT_NEVER(ForeignPool_A, compute_foreign && ((wait_req.cmd != WAIT_NONE) || pass_owed))
  `ASU_ASSERT(WrittenOffDomain_A, written_off |=> s3_record_q.domain == $past(read_domain))
  `ASU_ASSERT_NEVER(
      DomainChanged_A,
      s2_valid_q && (exec_record.domain != read_domain) && (s2_decision_q.action != ACT_CMD_WRITE))
  `ASU_ASSERT(DomainErrorSource_A, dom_err_valid_o |-> $past(compute_port))
  `ASU_ASSERT(DomainErrorForeign_A, dom_err_valid_o |-> $past(s2_op_q.domain != read_domain))
  `ASU_ASSERT_NEVER(DomainErrorLogged_A, dom_err_valid_o && err_valid_o)
  `ASU_ASSERT(MovedByWrite_A, cmd_moved_o |-> cmd_done_o)
  `ASU_COVER(MoveWithWaiters_C, compute_moves && parked_any)
  `ASU_COVER(UncorrectableInDomain_C, written_off && (s2_record_q.domain != '0))
  `ASU_COVER(ThresholdInDomain_C, thresh_valid_o && (thresh_domain_o != '0))

  // ECC. A scrub has no outcome but its ECC outcome, and an uncorrectable
  // record met by a command write counts as a move.
  logic compute_scrub;
  logic compute_command_write;

  assign compute_scrub = s2_valid_q && (s2_op_q.op == SOP_SCRUB);
  assign compute_command_write = s2_valid_q && (s2_op_q.op == SOP_CMD_WRITE);

  `ASU_ASSERT_NEVER(ScrubResponse_A, compute_scrub && compute_push)
  `ASU_ASSERT_NEVER(ScrubList_A,
                    compute_scrub && (wait_req.cmd != WAIT_NONE) && !s2_decision_q.record_bad)
  `ASU_ASSERT_NEVER(ScrubLogged_A, compute_scrub && exec_err_valid && (exec_err_code != ERR_ECC))
  `ASU_ASSERT_NEVER(CorrectedUncorrectable_A,
                    s2_valid_q && s2_corrected_q && s2_decision_q.record_bad)
  `ASU_ASSERT(UncorrectableWriteMoves_A,
              (compute_command_write && s2_decision_q.record_bad) |=> cmd_moved_o)
  `ASU_COVER(ScrubClean_C, compute_scrub && !s2_corrected_q && !s2_decision_q.record_bad)
  `ASU_COVER(ScrubCorrected_C, compute_scrub && s2_corrected_q)
  `ASU_COVER(ScrubUncorrectable_C, compute_scrub && s2_decision_q.record_bad)
  `ASU_COVER(CommandWriteCorrected_C, compute_command_write && s2_corrected_q)
  `ASU_COVER(CommandWriteUncorrectable_C, compute_command_write && s2_decision_q.record_bad)

`ifndef SYNTHESIS
  asu_sobj_check #(
      .MaxStreak(MaxStreak)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .compute_valid_i (s2_valid_q),
      .compute_opcode_i(s2_op_q.op),
      .compute_object_i(s2_op_q.obj),
      .compute_amount_i(s2_op_q.amount),
      .compute_action_i(s2_decision_q.action),
      .record_bad_i    (s2_decision_q.record_bad),
      .list_valid_i    (s2_record_q.list_valid),
      .posted_i        (exec_posted),
      .granted_i       (exec_granted),
      .pass_owed_i     (pass_owed),
      .write_valid_i   (s3_valid_q),
      .write_object_i  (s3_obj_q),
      .write_mode_i    (s3_record_q.mode),
      .write_count_i   (s3_record_q.count),
      .write_limit_i   (s3_record_q.limit),
      .ring_i          (s2_decision_q.ring),
      .ring_size_i     (s2_decision_q.bound),
      .wait_slot_i     (wait_req.slot),
      .wait_command_i  (wait_req.cmd),
      .wait_head_i     (wait_req.head),
      .wait_tail_i     (wait_req.tail),
      .free_index_i    (free_idx),
      .parked_any_i    (parked_any),
      .wake_valid_i    (wake_valid_o),
      .wake_ready_i    (wake_ready_i),
      .wait_idle_i     (wait_idle),
      .engine_idle_i   (idle_o),
      .sweep_i         (sweep),
      .core_req_i      (core_req),
      .cmd_req_i       (cmd_req),
      .link_req_i      (link_req),
      .grant_i         (grant),
      .grant_src_i     (grant_src),
      .read_valid_i    (read_valid),
      .read_src_i      (read_op.src),
      .hold_i          (read_hold)
  );
`endif

endmodule
