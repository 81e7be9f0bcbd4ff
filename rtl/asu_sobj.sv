// Object engine for the credit, flag, barrier and ring objects, which live in
// one single-port SRAM. An operation is granted and reads its record, checks
// parity and looks up the head waiter in the registered read stage, computes,
// and writes the record back. The port alternates read and write slots, so one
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
    input  logic       parity_inject_i,
    output logic       parity_inject_done_o,
    output logic       thresh_valid_o,
    output obj_idx_t   thresh_obj_o,
    output domain_t    thresh_domain_o,
    output logic       cmd_moved_o,
    output logic       init_busy_o,
    output logic       err_valid_o,
    output err_event_t err_o,
    output logic       idle_o,

    // Software domains
    input  domain_cfg_t                  dom_cfg_i,
    output pool_cap_t   [NumDomains-1:0] pool_use_o,
    output logic                         dom_err_valid_o,
    output domain_t                      dom_err_domain_o
);

  localparam int unsigned RecordWidth = $bits(obj_record_t);
  localparam int unsigned PayloadWidth = RecordWidth - 2;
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

  // Two parity bits, one over each half of the record
  function automatic logic [1:0] record_parity(input logic [PayloadWidth-1:0] payload);
    return {^payload[PayloadWidth-1:PayloadWidth/2], ^payload[PayloadWidth/2-1:0]};
  endfunction

  // Reset sweep, one record every other cycle
  logic     sweep_q;
  logic     sweep_phase_q;
  obj_idx_t sweep_idx_q;
  logic     sweep_write;

  assign sweep_write = sweep_q && !sweep_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_phase_q <= 1'b0;
      sweep_idx_q   <= '0;
    end else if (sweep_q) begin
      sweep_phase_q <= !sweep_phase_q;
      if (sweep_write) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
        if (sweep_idx_q == obj_idx_t'(NumObjects - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  assign init_busy_o = sweep_q;

  // Pipeline registers
  logic                                        s1_valid_q;
  sobj_op_t                                    s1_op_q;
  logic                                        s2_valid_q;
  sobj_op_t                                    s2_op_q;
  sobj_decision_t                              s2_decision_q;
  obj_record_t                                 s2_record_q;
  logic                                        s3_valid_q;
  obj_idx_t                                    s3_obj_q;
  obj_record_t                                 s3_record_q;
  logic                                        s3_inject_q;
  logic                                        s3_continuation_q;
  logic                                        s2_combined_q;
  logic                                        s2_kept_q;

  // Continuation queue
  obj_idx_t                                    continuation_head;
  continuation_count_t                         continuation_count;
  continuation_count_t                         continuation_room;
  logic                                        continuation_push;
  logic                                        continuation_pop;

  // Room in the response and segment queues
  rsp_fill_t                                   rsp_fill;
  logic                                        rsp_push;
  logic                                        rsp_pop;
  logic                                        rsp_full;
  logic                                        rsp_empty;
  core_rsp_t                                   rsp_in;
  logic                [SegmentCountWidth-1:0] segment_room;

  // Arbitrate and read
  logic                                        s2_core;
  sobj_op_e                                    core_opcode;
  sobj_op_t                                    core_op;
  sobj_op_t                                    doorbell_op;
  sobj_op_t                                    cmd_op;
  sobj_op_t                                    continuation_op;
  sobj_op_t                                    link_op;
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

  // Opcode map of the core port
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

  always_comb begin
    core_op             = '0;
    core_op.op          = core_opcode;
    core_op.src         = SOBJ_SRC_CORE;
    core_op.obj         = core_req_i.obj;
    core_op.amount      = core_req_i.amount;
    core_op.source      = core_req_i.source;
    core_op.tag         = core_req_i.tag;
    core_op.domain      = core_req_i.domain;

    doorbell_op         = '0;
    doorbell_op.op      = dbl_req_i.read ? SOP_DBL_READ : SOP_DBL_WRITE;
    doorbell_op.src     = SOBJ_SRC_DBL;
    doorbell_op.obj     = dbl_req_i.obj;
    doorbell_op.amount  = dbl_req_i.data;
    doorbell_op.domain  = dbl_req_i.domain;

    cmd_op              = '0;
    cmd_op.op           = cmd_i.write ? SOP_CMD_WRITE : SOP_CMD_READ;
    cmd_op.src          = SOBJ_SRC_CMD;
    cmd_op.obj          = cmd_i.obj;
    cmd_op.amount       = cmd_i.count;
    cmd_op.domain       = cmd_i.domain;
    cmd_op.mode         = cmd_i.mode;
    cmd_op.limit        = cmd_i.limit;
    cmd_op.threshold    = cmd_i.threshold;
    cmd_op.head         = cmd_i.head;

    continuation_op     = '0;
    continuation_op.op  = SOP_CONT;
    continuation_op.src = SOBJ_SRC_CONT;
    continuation_op.obj = chain ? s2_op_q.obj : continuation_head;

    link_op             = '0;
    link_op.op          = (link_op_i.kind == LINK_OP_RELEASE) ? SOP_LINK_RELEASE : SOP_LINK_ABORT;
    link_op.src         = SOBJ_SRC_LINK;
    link_op.obj         = obj_idx_t'(link_op_i.barrier);
    link_op.amount      = count_t'(link_op_i.generation);
  end

  assign s2_core = s2_op_q.src == SOBJ_SRC_CORE;

  // The queue room covers the operation in the compute stage, whose pushes
  // land before this grant reaches that stage.
  assign slot = !sweep_q && !s1_valid_q && !s3_valid_q;
  assign segment_ok = segment_room > SegmentCountWidth'(s2_valid_q);
  assign continuation_ok = continuation_room > continuation_count_t'(s2_valid_q);
  assign rsp_ok = (rsp_fill_t'(RspDepth) - rsp_fill) > rsp_fill_t'(s2_valid_q && s2_core);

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
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot),
      .link_i        (link_req),
      .continuation_i(continuation_req),
      .doorbell_i    (doorbell_req),
      .core_i        (core_req),
      .cmd_i         (cmd_req),
      .grant_o       (grant),
      .grant_src_o   (grant_src)
  );

  always_comb begin
    case (grant_src)
      SOBJ_SRC_CONT: grant_op = continuation_op;
      SOBJ_SRC_DBL:  grant_op = doorbell_op;
      SOBJ_SRC_CMD:  grant_op = cmd_op;
      SOBJ_SRC_LINK: grant_op = link_op;
      default:       grant_op = core_op;
    endcase
  end

  assign chained = grant && (grant_src == SOBJ_SRC_CONT) && chain;
  assign continuation_pop = grant && (grant_src == SOBJ_SRC_CONT) && !chain;

  // Record SRAM
  logic        [RecordWidth-1:0] ram_wdata;
  logic        [RecordWidth-1:0] ram_rdata;
  obj_idx_t                      ram_addr;
  obj_record_t                   write_record;

  always_comb begin
    write_record        = s3_record_q;
    write_record.parity = record_parity(s3_record_q[PayloadWidth-1:0]) ^ {1'b0, s3_inject_q};
  end

  assign ram_addr  = sweep_write ? sweep_idx_q : (s3_valid_q ? s3_obj_q : grant_op.obj);
  assign ram_wdata = sweep_write ? '0 : write_record;

  asu_ram_sp #(
      .Depth(NumObjects),
      .Width(RecordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sweep_write || s3_valid_q || grant),
      .we_i   (sweep_write || s3_valid_q),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      s1_op_q <= grant_op;
    end
  end

  // Registered read. The record written in this cycle is newer than the
  // SRAM data, and its parity is good unless it carries the injection.
  obj_record_t    sram_record;
  obj_record_t    record;
  logic           bypass_q;
  logic           sram_parity_error;
  logic           parity_error;
  logic           squash;
  logic           accept;
  count_t         head_amount;
  waiter_idx_t    head_next;
  count_t         read_amount;
  waiter_idx_t    read_next;
  count_t         write_amount;
  waiter_idx_t    write_next;
  sobj_decision_t decision;
  logic           combined;
  logic           kept;

  // The bypass select is decided at the grant, where both objects are
  // known, because it fans out to the whole record and the head lookup.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= grant && s2_valid_q && (s2_op_q.obj == grant_op.obj);
    end
  end

  assign sram_record = obj_record_t'(ram_rdata);
  assign record = bypass_q ? s3_record_q : sram_record;
  assign sram_parity_error = record_parity(sram_record[PayloadWidth-1:0]) != sram_record.parity;
  assign parity_error = bypass_q ? s3_inject_q : sram_parity_error;
  assign head_amount = bypass_q ? write_amount : read_amount;
  assign head_next = bypass_q ? write_next : read_next;

  // An operation that meets an unfinished post of its object is not
  // accepted, and its port offers it again. So is a core operation granted
  // just before the operation in the compute stage made a completer's
  // answer owed.
  assign squash = (bypass_q && s3_continuation_q && (s1_op_q.src != SOBJ_SRC_CONT)) ||
      ((s1_op_q.src == SOBJ_SRC_CORE) && answer_owed);
  assign accept = s1_valid_q && !squash;

  assign core_ready_o = accept && (s1_op_q.src == SOBJ_SRC_CORE);
  assign dbl_ready_o = accept && (s1_op_q.src == SOBJ_SRC_DBL);
  assign cmd_ready_o = accept && (s1_op_q.src == SOBJ_SRC_CMD);
  assign link_ready_o = accept && (s1_op_q.src == SOBJ_SRC_LINK);

  // Entry enable and kept completer of the object. Only the compute stage
  // changes a completer, and it is empty while this stage is busy.
  assign combined = kept_object(s1_op_q.obj) && combined_i[kept_idx_t'(s1_op_q.obj)];

  asu_sobj_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (s1_valid_q),
      .op_i          (s1_op_q),
      .record_i      (record),
      .parity_error_i(parity_error),
      .head_amount_i (head_amount),
      .head_next_i   (head_next),
      .decision_o    (decision)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s2_op_q       <= s1_op_q;
      s2_decision_q <= decision;
      s2_record_q   <= record;
      s2_combined_q <= combined;
      s2_kept_q     <= kept && kept_object(s1_op_q.obj);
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
      .read_head_i   (sram_record.head),
      .read_amount_o (read_amount),
      .read_next_o   (read_next),
      .write_head_i  (s3_record_q.head),
      .write_amount_o(write_amount),
      .write_next_o  (write_next),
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

  // Kept completers. Their answers wait in the completer registers, which
  // hold every answer until the response queue has a place that no granted
  // core operation has reserved, so no operation needs room for them.
  core_rsp_t answer;
  logic      answer_push;
  logic      compute_push;
  logic      s1_core;

  asu_sobj_completer #(
      .NumKept(NumKept)
  ) u_completer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_i    (kept_idx_t'(s1_op_q.obj)),
      .kept_o      (kept),
      .object_i    (kept_idx_t'(s2_op_q.obj)),
      .keep_i      (s2_valid_q && exec_keep),
      .source_i    (s2_op_q.source),
      .tag_i       (s2_op_q.tag),
      .answer_i    (s2_valid_q && exec_answer),
      .error_i     (exec_answer_error),
      .generation_i(s2_record_q.generation),
      .owed_o      (answer_owed),
      .answer_o    (answer),
      .take_i      (answer_push)
  );

  // Core responses. An answer goes in a cycle without a core response, and
  // only with room left for the core operation in the read stage.
  assign s1_core = s1_valid_q && (s1_op_q.src == SOBJ_SRC_CORE);
  assign compute_push = s2_valid_q && exec_rsp_valid;
  assign answer_push = answer_owed && !(s2_valid_q && s2_core) &&
      ((rsp_fill_t'(RspDepth) - rsp_fill) > rsp_fill_t'(s1_core));
  assign rsp_push = compute_push || answer_push;
  assign rsp_pop = rsp_valid_o && rsp_ready_i;

  always_comb begin
    if (compute_push) begin
      rsp_in.data   = exec_rsp_data;
      rsp_in.status = exec_rsp_status;
      rsp_in.source = s2_op_q.source;
      rsp_in.tag    = s2_op_q.tag;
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
      .push_i (rsp_push),
      .data_i (rsp_in),
      .full_o (rsp_full),
      .pop_i  (rsp_pop),
      .data_o (rsp_o),
      .empty_o(rsp_empty),
      .fill_o (rsp_fill)
  );

  assign rsp_valid_o = !rsp_empty;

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
      .link_object_i     (link_op.obj),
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
  logic          abort_trigger;

  // A parity error or a rewrite aborts a combined barrier. The link ignores
  // the trigger when the object's entry is not enabled.
  assign abort_trigger = compute_kept_object &&
      (s2_decision_q.action inside {ACT_UNCORRECTABLE, ACT_CMD_WRITE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q           <= 1'b0;
      s3_inject_q          <= 1'b0;
      s3_continuation_q    <= 1'b0;
      err_valid_q          <= 1'b0;
      threshold_valid_q    <= 1'b0;
      doorbell_rsp_valid_q <= 1'b0;
      cmd_done_q           <= 1'b0;
      link_event_valid_q   <= 1'b0;
      domain_error_q       <= 1'b0;
    end else begin
      s3_valid_q           <= s2_valid_q;
      s3_inject_q          <= s2_valid_q && parity_inject_i;
      s3_continuation_q    <= pass_owed;
      err_valid_q          <= s2_valid_q && exec_err_valid;
      threshold_valid_q    <= s2_valid_q && exec_threshold;
      doorbell_rsp_valid_q <= s2_valid_q && (s2_op_q.src == SOBJ_SRC_DBL);
      cmd_done_q           <= s2_valid_q && (s2_op_q.src == SOBJ_SRC_CMD);
      link_event_valid_q   <= s2_valid_q && (exec_complete || abort_trigger);
      domain_error_q       <= s2_valid_q && exec_domain_error;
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
      cmd_moved_q <= (s2_op_q.op == SOP_CMD_WRITE) && (s2_op_q.domain != s2_record_q.domain);
      domain_error_domain_q <= s2_op_q.domain;
      doorbell_rsp_q.fail <= exec_doorbell_fail;
      doorbell_rsp_q.data <= exec_doorbell_data;
      cmd_state_q <= exec_state;
      link_event_q.kind <= exec_complete ? LINK_EVENT_COMPLETE : LINK_EVENT_ABORT;
      link_event_q.barrier <= combined_idx_t'(s2_op_q.obj);
      link_event_q.generation <= exec_complete && exec_record.generation;
    end
  end

  assign err_valid_o          = err_valid_q;
  assign err_o                = err_q;
  assign thresh_valid_o       = threshold_valid_q;
  assign thresh_obj_o         = threshold_obj_q;
  assign thresh_domain_o      = threshold_domain_q;
  assign cmd_moved_o          = cmd_done_q && cmd_moved_q;
  assign dom_err_valid_o      = domain_error_q;
  assign dom_err_domain_o     = domain_error_domain_q;
  assign dbl_rsp_valid_o      = doorbell_rsp_valid_q;
  assign dbl_rsp_o            = doorbell_rsp_q;
  assign cmd_done_o           = cmd_done_q;
  assign cmd_state_o          = cmd_state_q;
  assign parity_inject_done_o = s3_inject_q;
  assign link_event_valid_o   = link_event_valid_q;
  assign link_event_o         = link_event_q;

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

  assign idle_o = !sweep_q && !s1_valid_q && !s2_valid_q && !s3_valid_q &&
      (continuation_count == '0) && !answer_owed && rsp_empty && wait_idle;

  // Assertions
  `ASU_ASSERT_KNOWN(ReadyKnown_A, {core_ready_o, dbl_ready_o, cmd_ready_o, link_ready_o})
  `ASU_ASSERT_KNOWN(OutValidKnown_A, {rsp_valid_o, wake_valid_o, dbl_rsp_valid_o, cmd_done_o,
                                      err_valid_o, thresh_valid_o, parity_inject_done_o,
                                      link_event_valid_o})
  `ASU_ASSERT_KNOWN(InValidKnown_A, {core_valid_i, dbl_valid_i, cmd_valid_i, link_valid_i,
                                     rsp_ready_i, wake_ready_i})
  `ASU_ASSERT_HANDSHAKE(CoreStable_A, core_valid_i, core_ready_o, core_req_i)
  `ASU_ASSERT_HANDSHAKE(DoorbellStable_A, dbl_valid_i, dbl_ready_o, dbl_req_i)
  `ASU_ASSERT_HANDSHAKE(CmdStable_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `ASU_ASSERT_HANDSHAKE(LinkStable_A, link_valid_i, link_ready_o, link_op_i)
  `ASU_ASSERT_HANDSHAKE(RspStable_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `ASU_ASSERT(CoreReadyValid_A, core_ready_o |-> core_valid_i)
  `ASU_ASSERT(DoorbellReadyValid_A, dbl_ready_o |-> dbl_valid_i)
  `ASU_ASSERT(CmdReadyValid_A, cmd_ready_o |-> cmd_valid_i)
  `ASU_ASSERT(LinkReadyValid_A, link_ready_o |-> link_valid_i)
  `ASU_ASSERT_NEVER(ReadySweep_A,
                    sweep_q && (core_ready_o || dbl_ready_o || cmd_ready_o || link_ready_o))
  `ASU_ASSERT_NEVER(ReadInWriteSlot_A, grant && (s3_valid_q || sweep_write))
  `ASU_ASSERT_NEVER(CoreOpcode_A, core_valid_i && (core_opcode == SOP_INVALID))
  `ASU_ASSERT_NEVER(RspOverflow_A, rsp_push && rsp_full)
  `ASU_ASSERT_NEVER(TwoResponses_A, compute_push && answer_push)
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

  `ASU_COVER(AnswerWaits_C, answer_owed && !answer_push)
  `ASU_COVER(AnswerBesideCore_C, answer_push && s1_core)
  `ASU_COVER(CoreSquashedForAnswer_C, s1_core && answer_owed)
  `ASU_COVER(LinkHeldByPass_C, link_valid_i && link_blocked)
  `ASU_COVER(ReleaseNoEffect_C, err_valid_o && (err_o.code == ERR_LINK))
  `ASU_COVER(AbortTrigger_C, link_event_valid_o && (link_event_o.kind == LINK_EVENT_ABORT))
  `ASU_COVER(ContinuationPass_C, grant && (grant_src == SOBJ_SRC_CONT))
  `ASU_COVER(ChainedPass_C, chained)
  `ASU_COVER(QueuedPass_C, continuation_pop)
  `ASU_COVER(OwedPassQueued_C, continuation_push && !exec_continuation)
  `ASU_COVER(ContinuationHold_C, (core_valid_i && core_blocked) || (cmd_valid_i && cmd_blocked))
  `ASU_COVER(Bypass_C, s1_valid_q && bypass_q)
  `ASU_ASSERT(BypassSelect_A, s1_valid_q |-> bypass_q == (s3_valid_q && (s3_obj_q == s1_op_q.obj)))
  `ASU_COVER(Squash_C, s1_valid_q && squash)
  `ASU_COVER(PoolFullRetry_C, rsp_push && (rsp_in.status == ST_RETRY))
  `ASU_COVER(ParityError_C, s2_valid_q && (s2_decision_q.action == ACT_UNCORRECTABLE))
  `ASU_COVER(ThresholdCrossed_C, thresh_valid_o)

  // Domains. A core or doorbell operation of another domain writes its
  // record back as it read it and leaves the pool alone. A parity rewrite
  // keeps the domain bits, and only a command write changes them.
  logic                       compute_foreign;
  logic                       compute_moves;
  logic                       compute_port;
  logic                       compute_parity;
  domain_t                    read_domain;
  logic    [PayloadWidth-1:0] read_payload;
  logic    [PayloadWidth-1:0] written_payload;

  assign compute_port = s2_op_q.src inside {SOBJ_SRC_CORE, SOBJ_SRC_DBL};
  assign compute_foreign = s2_valid_q && compute_port && (s2_op_q.domain != s2_record_q.domain) &&
      !s2_decision_q.record_bad;
  assign compute_moves = s2_valid_q && (s2_decision_q.action == ACT_CMD_WRITE) &&
      (s2_op_q.domain != s2_record_q.domain);
  assign compute_parity = s2_valid_q && (s2_decision_q.action == ACT_UNCORRECTABLE);
  assign read_domain = s2_record_q.domain;
  assign read_payload = s2_record_q[PayloadWidth-1:0];
  assign written_payload = s3_record_q[PayloadWidth-1:0];

  `ASU_ASSERT(ForeignUnchanged_A, compute_foreign |=> (written_payload == $past(read_payload)))
  `ASU_ASSERT_NEVER(ForeignPool_A, compute_foreign && ((wait_req.cmd != WAIT_NONE) || pass_owed))
  `ASU_ASSERT(ParityKeepsDomain_A, compute_parity |=> s3_record_q.domain == $past(read_domain))
  `ASU_ASSERT_NEVER(
      DomainChanged_A,
      s2_valid_q && (exec_record.domain != read_domain) && (s2_decision_q.action != ACT_CMD_WRITE))
  `ASU_ASSERT(DomainErrorSource_A, dom_err_valid_o |-> $past(compute_port))
  `ASU_ASSERT(DomainErrorForeign_A, dom_err_valid_o |-> $past(s2_op_q.domain != read_domain))
  `ASU_ASSERT_NEVER(DomainErrorLogged_A, dom_err_valid_o && err_valid_o)
  `ASU_ASSERT(MovedByWrite_A, cmd_moved_o |-> cmd_done_o)
  `ASU_COVER(MoveWithWaiters_C, compute_moves && parked_any)
  `ASU_COVER(ParityInDomain_C,
             s2_valid_q && (s2_decision_q.action == ACT_UNCORRECTABLE) && (s2_record_q.domain != '0))
  `ASU_COVER(ThresholdInDomain_C, thresh_valid_o && (thresh_domain_o != '0))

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
      .sweep_i         (sweep_q),
      .core_req_i      (core_req),
      .cmd_req_i       (cmd_req),
      .link_req_i      (link_req),
      .grant_i         (grant),
      .grant_src_i     (grant_src),
      .read_valid_i    (s1_valid_q),
      .read_src_i      (s1_op_q.src)
  );
`endif

endmodule
