// Front end of the core request channel. Every beat is registered first and
// decoded in the next cycle against the opcode, the object and memory windows,
// the size and alignment rules, its source's quota and its domain's tracker cap.
// Memory atomics and arms go to the tracker, object operations to the object
// engine, and everything answered here (ERROR, RETRY) goes through a one-entry
// response register together with its error-log event. We park the first beat
// of a 64-bit CAS until its OP_CAS_NEW partner arrives and send the pair as one
// tracker request.

`include "asu_assert.svh"

module asu_ingress
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core requests
    input  logic      core_req_valid_i,
    output logic      core_req_ready_o,
    input  core_req_t core_req_i,

    // Configuration
    input csr_cfg_t    cfg_i,
    input domain_cfg_t dom_cfg_i,

    // Tracker allocation and release
    output logic     trk_valid_o,
    input  logic     trk_ready_i,
    output trk_req_t trk_req_o,
    input  logic     src_release_valid_i,
    input  source_t  src_release_source_i,
    input  logic     arm_release_valid_i,
    input  source_t  arm_release_source_i,

    // Tracker entries per domain
    input  logic                      trk_free_valid_i,
    input  domain_t                   trk_free_domain_i,
    output trk_cap_t [NumDomains-1:0] trk_use_o,

    // Object operations
    output logic           sobj_valid_o,
    input  logic           sobj_ready_i,
    output sobj_core_req_t sobj_req_o,
    input  logic           init_busy_i,

    // Direct responses
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output core_rsp_t rsp_o,

    // Error log
    output logic       err_valid_o,
    output err_event_t err_o,

    output logic idle_o
);

  localparam int unsigned WordOffsetWidth = $clog2(WordBytes);
  localparam int unsigned HalfWidth = DataWidth / 2;

  typedef quota_t [NumSources-1:0] count_array_t;
  typedef trk_cap_t [NumDomains-1:0] use_array_t;
  typedef logic [NumDomains-1:0] domain_vec_t;

  // Input register
  logic         accept_ready_q;
  logic         beat_valid_d;
  logic         beat_valid_q;
  core_req_t    beat_q;
  logic         beat_done;
  logic         core_accept;

  // First beat of a 64-bit CAS
  logic         hold_valid_d;
  logic         hold_valid_q;
  addr_t        hold_addr_q;
  source_t      hold_source_q;
  tag_t         hold_tag_q;
  data_t        hold_data_q;
  err_code_e    hold_error_q;
  logic         hold_set;
  logic         hold_clear;

  // Response register
  logic         rsp_valid_d;
  logic         rsp_valid_q;
  status_e      rsp_status_q;
  source_t      rsp_source_q;
  tag_t         rsp_tag_q;
  err_code_e    err_code_q;
  addr_t        err_addr_q;
  logic         err_valid_q;
  logic         rsp_free;
  logic         rsp_load;

  // Per-source tracker entry counts
  count_array_t count_d;
  count_array_t count_q;
  quota_t       quota_limit;
  logic         over_quota;
  logic         trk_alloc;

  // Per-domain tracker entry counts
  use_array_t   use_d;
  use_array_t   use_q;
  domain_vec_t  room;
  domain_t      beat_domain;
  domain_t      held_domain_q;
  domain_t      req_domain;
  logic         at_cap;

  // Decode results
  logic         opcode_known;
  logic         amo_op;
  logic         mem_op;
  logic         obj_op;
  logic         obj_hit;
  logic         obj_present;
  logic         mem_hit;
  logic         addr_aligned;
  err_code_e    beat_error;
  logic         pair_match;
  logic         pair_break;
  logic         pair_join;
  logic         pair_good;
  logic         pair_bad;
  logic         single_beat;
  logic         single_error;
  logic         single_hold;
  logic         single_mem;
  logic         single_obj;
  logic         trk_stall_q;
  logic         sobj_stall_q;
  logic         to_tracker;
  logic         to_sobj;
  logic         sobj_accept;
  logic         to_retry;
  logic         to_error;
  alu_op_e      alu_op;

  // Ready is held low through reset and for one cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_ready_q <= 1'b0;
    end else begin
      accept_ready_q <= 1'b1;
    end
  end

  assign core_req_ready_o = accept_ready_q & (~beat_valid_q | beat_done);
  assign core_accept      = core_req_valid_i & core_req_ready_o;
  assign beat_valid_d     = core_accept | (beat_valid_q & ~beat_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_accept) begin
      beat_q <= core_req_i;
    end
  end

  // Opcode classes
  always_comb begin
    opcode_known = 1'b1;
    amo_op       = 1'b0;
    obj_op       = 1'b0;
    case (beat_q.opcode)
      OP_AMO_SWAP, OP_AMO_ADD, OP_AMO_XOR, OP_AMO_AND, OP_AMO_OR,
      OP_AMO_MIN, OP_AMO_MAX, OP_AMO_MINU, OP_AMO_MAXU: begin
        amo_op = 1'b1;
      end
      OP_CAS, OP_CAS_NEW, OP_ARM: begin
      end
      OP_OBJ_POST, OP_OBJ_TAKE, OP_OBJ_TRY_TAKE, OP_OBJ_SET,
      OP_OBJ_CLEAR, OP_OBJ_WAIT, OP_OBJ_ARRIVE, OP_OBJ_READ: begin
        obj_op = 1'b1;
      end
      default: begin
        opcode_known = 1'b0;
      end
    endcase
  end

  assign mem_op = amo_op | (beat_q.opcode inside {OP_CAS, OP_CAS_NEW, OP_ARM});

  // Windows and alignment
  assign obj_hit = beat_q.addr[AddrWidth-1:ObjWindowOffsetWidth] ==
      cfg_i.obj_base[AddrWidth-1:ObjWindowOffsetWidth];
  assign mem_hit = ((beat_q.addr ^ cfg_i.mem_base) & cfg_i.mem_mask) == '0;

  // The window keeps room for the full object count in every build
  assign obj_present = 32'(beat_q.addr[ObjWindowOffsetWidth-1:WordOffsetWidth]) < NumObjects;

  always_comb begin
    if (beat_q.size == SIZE_64) begin
      addr_aligned = beat_q.addr[WordOffsetWidth-1:0] == '0;
    end else begin
      addr_aligned = beat_q.addr[WordOffsetWidth-2:0] == '0;
    end
  end

  // Checks of a beat on its own, in priority order
  always_comb begin
    if (!opcode_known) begin
      beat_error = ERR_OPCODE;
    end else if (!obj_hit && !mem_hit) begin
      beat_error = ERR_ADDR;
    end else if (obj_hit ? !obj_op : !mem_op) begin
      beat_error = ERR_WINDOW;
    end else if (!addr_aligned || (obj_hit && beat_q.size != SIZE_64)) begin
      beat_error = ERR_ALIGN;
    end else if (obj_hit && !obj_present) begin
      beat_error = ERR_OBJ_OFF;
    end else if (beat_q.opcode == OP_CAS_NEW) begin
      beat_error = ERR_CAS_BEAT;
    end else begin
      beat_error = ERR_NONE;
    end
  end

  // CAS pairing
  assign pair_match = beat_q.opcode == OP_CAS_NEW && beat_q.size == SIZE_64 &&
      beat_q.addr == hold_addr_q && beat_q.source == hold_source_q && beat_q.tag == hold_tag_q;

  assign pair_break = beat_valid_q & hold_valid_q & ~pair_match;
  assign pair_join = beat_valid_q & hold_valid_q & pair_match;
  assign single_beat = beat_valid_q & ~hold_valid_q;
  // A first CAS beat is held even when it fails a check, so the pair gets one
  // answer with the first failing check once its second beat arrives.
  assign single_hold = single_beat & (beat_q.opcode == OP_CAS) & (beat_q.size == SIZE_64);
  assign single_error = single_beat & (beat_error != ERR_NONE) & ~single_hold;
  assign single_mem = single_beat & (beat_error == ERR_NONE) & ~single_hold & ~obj_hit;
  assign single_obj = single_beat & (beat_error == ERR_NONE) & obj_hit;
  assign pair_good = pair_join & (hold_error_q == ERR_NONE);
  assign pair_bad = pair_join & (hold_error_q != ERR_NONE);

  // Quota check, values above NumTrackers act as NumTrackers
  assign quota_limit = (cfg_i.quota > quota_t'(NumTrackers)) ? quota_t'(NumTrackers) : cfg_i.quota;
  assign over_quota = count_q[beat_q.source] >= quota_limit;

  // Domain of the source, looked up beside the quota. A request that waits for
  // the tracker or the object engine keeps the domain of its first decode
  // cycle, because its payload must not change before the handshake.
  assign beat_domain = dom_cfg_i.src_domain[beat_q.source];
  assign req_domain = (trk_stall_q | sobj_stall_q) ? held_domain_q : beat_domain;

  always_ff @(posedge clk_i) begin
    held_domain_q <= req_domain;
  end

  // Tracker cap, from flops only. A cap of NumTrackers or more is no cap, so a
  // full tracker stalls the channel instead.
  for (genvar d = 0; d < NumDomains; d++) begin : g_room
    assign room[d] = (dom_cfg_i.limit[d].tracker >= trk_cap_t'(NumTrackers)) ||
        (use_q[d] < dom_cfg_i.limit[d].tracker);
  end

  assign at_cap = ~room[beat_domain];

  // A stalled request stays up even if software rewrites the windows
  // meanwhile, because its valid must not drop before the handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_stall_q  <= 1'b0;
      sobj_stall_q <= 1'b0;
    end else begin
      trk_stall_q  <= trk_valid_o & ~trk_ready_i;
      sobj_stall_q <= sobj_valid_o & ~sobj_ready_i;
    end
  end

  // Destination of the beat under decode. Object operations skip the quota and
  // the cap, and during the reset sweep they are answered RETRY here.
  assign to_tracker = trk_stall_q |
      (~sobj_stall_q & (single_mem | pair_good) & ~over_quota & ~at_cap);
  assign to_sobj = sobj_stall_q | (~trk_stall_q & single_obj & ~init_busy_i);
  assign to_retry = ~trk_stall_q & ~sobj_stall_q &
      (((single_mem | pair_good) & (over_quota | at_cap)) | (single_obj & init_busy_i));
  assign to_error = ~trk_stall_q & ~sobj_stall_q & (single_error | pair_break | pair_bad);

  assign rsp_free = ~rsp_valid_q | rsp_ready_i;
  assign rsp_load = (to_retry | to_error) & rsp_free;
  assign trk_alloc = to_tracker & trk_ready_i;
  assign sobj_accept = to_sobj & sobj_ready_i;

  // A broken pair answers the held beat only, the new beat stays for the next cycle
  assign beat_done = single_hold | trk_alloc | sobj_accept | (rsp_load & ~pair_break);

  // Held CAS beat
  assign hold_set = single_hold;
  assign hold_clear = (pair_break & rsp_free) | (pair_join & beat_done);
  assign hold_valid_d = hold_set | (hold_valid_q & ~hold_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_set) begin
      hold_addr_q   <= beat_q.addr;
      hold_source_q <= beat_q.source;
      hold_tag_q    <= beat_q.tag;
      hold_data_q   <= beat_q.data;
      hold_error_q  <= beat_error;
    end
  end

  // Tracker request
  always_comb begin
    case (beat_q.opcode)
      OP_AMO_ADD: alu_op = ALU_ADD;
      OP_AMO_XOR: alu_op = ALU_XOR;
      OP_AMO_AND: alu_op = ALU_AND;
      OP_AMO_OR: alu_op = ALU_OR;
      OP_AMO_MIN: alu_op = ALU_MIN;
      OP_AMO_MAX: alu_op = ALU_MAX;
      OP_AMO_MINU: alu_op = ALU_MINU;
      OP_AMO_MAXU: alu_op = ALU_MAXU;
      OP_CAS, OP_CAS_NEW: alu_op = ALU_CAS;
      OP_ARM: alu_op = ALU_CMP_READ;
      default: alu_op = ALU_SWAP;
    endcase
  end

  always_comb begin
    trk_req_o        = '0;
    trk_req_o.kind   = (beat_q.opcode == OP_ARM) ? KIND_ARM : KIND_ATOMIC;
    trk_req_o.op     = alu_op;
    trk_req_o.size   = beat_q.size;
    trk_req_o.line   = beat_q.addr[AddrWidth-1:LineOffsetWidth];
    trk_req_o.word   = beat_q.addr[LineOffsetWidth-1:WordOffsetWidth];
    trk_req_o.upper  = beat_q.addr[WordOffsetWidth-1];
    trk_req_o.arg    = beat_q.arg;
    trk_req_o.source = beat_q.source;
    trk_req_o.tag    = beat_q.tag;
    trk_req_o.domain = req_domain;

    // A 32-bit CAS carries compare and new value in one beat
    if (hold_valid_q) begin
      trk_req_o.data    = beat_q.data;
      trk_req_o.compare = hold_data_q;
    end else if (beat_q.opcode == OP_CAS) begin
      trk_req_o.data = {{HalfWidth{beat_q.data[DataWidth-1]}}, beat_q.data[DataWidth-1:HalfWidth]};
      trk_req_o.compare = {{HalfWidth{beat_q.data[HalfWidth-1]}}, beat_q.data[HalfWidth-1:0]};
    end else if (beat_q.opcode == OP_ARM && beat_q.size == SIZE_32) begin
      trk_req_o.data = {{HalfWidth{beat_q.data[HalfWidth-1]}}, beat_q.data[HalfWidth-1:0]};
    end else begin
      trk_req_o.data = beat_q.data;
    end
  end

  assign trk_valid_o = to_tracker;

  // Object request
  always_comb begin
    sobj_req_o        = '0;
    sobj_req_o.op     = beat_q.opcode;
    sobj_req_o.obj    = obj_idx_t'(beat_q.addr[ObjWindowOffsetWidth-1:WordOffsetWidth]);
    sobj_req_o.amount = beat_q.data[CountWidth-1:0];
    sobj_req_o.source = beat_q.source;
    sobj_req_o.tag    = beat_q.tag;
    sobj_req_o.domain = req_domain;
  end

  assign sobj_valid_o = to_sobj;

  // Per-source counts. An allocation and both releases can meet on one source.
  always_comb begin
    count_d = count_q;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (trk_alloc && trk_req_o.source == source_t'(s)) begin
        count_d[s] = count_d[s] + quota_t'(1);
      end
      if (src_release_valid_i && src_release_source_i == source_t'(s)) begin
        count_d[s] = count_d[s] - quota_t'(1);
      end
      if (arm_release_valid_i && arm_release_source_i == source_t'(s)) begin
        count_d[s] = count_d[s] - quota_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Per-domain tracker entries. A charge and a return of one domain in one
  // cycle leave its count as it was.
  always_comb begin
    use_d = use_q;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (trk_alloc && trk_req_o.domain == domain_t'(d)) begin
        use_d[d] = use_d[d] + trk_cap_t'(1);
      end
      if (trk_free_valid_i && trk_free_domain_i == domain_t'(d)) begin
        use_d[d] = use_d[d] - trk_cap_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= use_d;
    end
  end

  // Direct response and error event
  assign rsp_valid_d = rsp_load | (rsp_valid_q & ~rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
      err_valid_q <= rsp_load & to_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_status_q <= to_retry ? ST_RETRY : ST_ERROR;
      if (pair_break || pair_bad) begin
        rsp_source_q <= hold_source_q;
        rsp_tag_q    <= hold_tag_q;
        err_code_q   <= (hold_error_q == ERR_NONE) ? ERR_CAS_BEAT : hold_error_q;
        err_addr_q   <= hold_addr_q;
      end else begin
        rsp_source_q <= beat_q.source;
        rsp_tag_q    <= beat_q.tag;
        err_code_q   <= beat_error;
        err_addr_q   <= beat_q.addr;
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o.data   = '0;
  assign rsp_o.status = rsp_status_q;
  assign rsp_o.source = rsp_source_q;
  assign rsp_o.tag    = rsp_tag_q;

  assign err_valid_o  = err_valid_q;
  assign err_o.code   = err_code_q;
  assign err_o.source = rsp_source_q;
  assign err_o.tag    = rsp_tag_q;
  assign err_o.addr   = err_addr_q;

  assign trk_use_o    = use_q;

  assign idle_o       = ~beat_valid_q & ~hold_valid_q & ~rsp_valid_q;

  // Object base offset bits, the tick divider, the AXI ID map and the pool and
  // monitor caps are not used here
  logic unused_cfg;
  logic [NumDomains-1:0] unused_caps;

  for (genvar d = 0; d < NumDomains; d++) begin : g_unused_caps
    assign unused_caps[d] = ^{dom_cfg_i.limit[d].monitor, dom_cfg_i.limit[d].pool};
  end

  assign unused_cfg = ^{cfg_i.obj_base[ObjWindowOffsetWidth-1:0], cfg_i.tick_div,
                        dom_cfg_i.dma_domain, unused_caps};

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  logic count_over_limit;
  always_comb begin
    count_over_limit = 1'b0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      count_over_limit |= count_q[s] > quota_t'(NumTrackers);
    end
  end

  // Channels
  `ASU_ASSERT_HANDSHAKE(CoreReqStable_A, core_req_valid_i, core_req_ready_o, core_req_i)
  `ASU_ASSERT_HANDSHAKE(TrkReqStable_A, trk_valid_o, trk_ready_i, trk_req_o)
  `ASU_ASSERT_HANDSHAKE(SobjReqStable_A, sobj_valid_o, sobj_ready_i, sobj_req_o)
  `ASU_ASSERT_HANDSHAKE(RspStable_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `ASU_ASSERT_KNOWN(CoreReqReadyKnown_A, core_req_ready_o)
  `ASU_ASSERT_KNOWN(TrkValidKnown_A, trk_valid_o)
  `ASU_ASSERT_KNOWN(SobjValidKnown_A, sobj_valid_o)
  `ASU_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `ASU_ASSERT_KNOWN(ErrValidKnown_A, err_valid_o)
  `ASU_ASSERT(TrkReqKnown_A, trk_valid_o |-> !$isunknown(trk_req_o))
  `ASU_ASSERT(SobjReqKnown_A, sobj_valid_o |-> !$isunknown(sobj_req_o))
  `ASU_ASSERT(RspKnown_A, rsp_valid_o |-> !$isunknown(rsp_o))

  // Decode invariants
  `ASU_ASSERT(ErrHasResponse_A, err_valid_o |-> rsp_valid_o && rsp_o.status == ST_ERROR)
  `ASU_ASSERT_NEVER(
      OneDestination_A,
      (to_tracker && (to_retry || to_error || to_sobj)) || (to_sobj && (to_retry || to_error)))
  `ASU_ASSERT_NEVER(SobjOutOfRange_A, sobj_valid_o && 32'(sobj_req_o.obj) >= NumObjects)

  // Quota counts
  `ASU_ASSERT_NEVER(ReleaseUnderflow_A, src_release_valid_i && count_q[src_release_source_i] == '0)
  `ASU_ASSERT_NEVER(ArmReleaseUnderflow_A,
                    arm_release_valid_i && count_q[arm_release_source_i] == '0)
  `ASU_ASSERT_NEVER(
      DoubleReleaseUnderflow_A,
      src_release_valid_i && arm_release_valid_i && src_release_source_i == arm_release_source_i && count_q[src_release_source_i] < quota_t'(2))
  `ASU_ASSERT_NEVER(CountOverLimit_A, count_over_limit)

  // A request that waits for the tracker was checked when it first decoded.
  // Software may lower the quota meanwhile, and only then can it go in at or
  // over the new quota.
  logic   quota_lowered_q;
  quota_t limit_past_q;
  logic   quota_lowered;

  assign quota_lowered = quota_lowered_q || quota_limit < limit_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_lowered_q <= 1'b0;
      limit_past_q    <= '0;
    end else begin
      quota_lowered_q <= trk_valid_o && !trk_ready_i && quota_lowered;
      limit_past_q    <= quota_limit;
    end
  end

  // Quota: no tracker entry at quota, and a request at quota is answered
  // RETRY with nothing else and nothing logged
  logic mem_at_quota;

  assign mem_at_quota = (single_mem | pair_good) & over_quota & ~trk_stall_q & ~sobj_stall_q;

  `ASU_ASSERT(AllocUnderQuota_A,
              trk_alloc && !quota_lowered |-> count_q[trk_req_o.source] < quota_limit)
  `ASU_ASSERT(AtQuotaRetry_A,
              mem_at_quota |-> to_retry && !to_tracker && !to_sobj && !to_error && !trk_valid_o)
  `ASU_ASSERT(RetryNotLogged_A, rsp_load && to_retry |=> rsp_o.status == ST_RETRY && !err_valid_o)

  // Domain tracker caps. A request that waits for the tracker was checked in
  // its first decode cycle, and during the wait its domain only gets entries
  // back. Only a cap lowered meanwhile can let it go in at or over the cap.
  logic        [NumDomains-1:0] capped;
  trk_cap_t    [NumDomains-1:0] acting_cap;
  trk_cap_t    [NumDomains-1:0] cap_past_q;
  logic                         cap_lowered_q;
  logic                         cap_lowered;
  logic                         alloc_last_q;
  domain_t                      alloc_domain_last_q;
  int unsigned                  use_total;
  logic                         cap_below_use;
  logic                         mem_at_cap;

  always_comb begin
    use_total     = 0;
    cap_below_use = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      capped[d]     = dom_cfg_i.limit[d].tracker < trk_cap_t'(NumTrackers);
      acting_cap[d] = capped[d] ? dom_cfg_i.limit[d].tracker : trk_cap_t'(NumTrackers);
      use_total += int'(use_q[d]);
      cap_below_use |= capped[d] && use_q[d] > dom_cfg_i.limit[d].tracker;
    end
  end

  assign cap_lowered = trk_stall_q &&
      (cap_lowered_q || acting_cap[trk_req_o.domain] < cap_past_q[trk_req_o.domain]);
  assign mem_at_cap = (single_mem | pair_good) & at_cap & ~trk_stall_q & ~sobj_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_lowered_q       <= 1'b0;
      cap_past_q          <= '0;
      alloc_last_q        <= 1'b0;
      alloc_domain_last_q <= '0;
    end else begin
      cap_lowered_q       <= trk_valid_o && !trk_ready_i && cap_lowered;
      cap_past_q          <= acting_cap;
      alloc_last_q        <= trk_alloc;
      alloc_domain_last_q <= trk_req_o.domain;
    end
  end

  `ASU_ASSERT_KNOWN(DomainCapsKnown_A, dom_cfg_i.limit)
  `ASU_ASSERT_KNOWN(UseKnown_A, use_q)
  `ASU_ASSERT(
      AllocUnderCap_A,
      trk_alloc && capped[trk_req_o.domain] && !cap_lowered |-> use_q[trk_req_o.domain] < dom_cfg_i.limit[trk_req_o.domain].tracker)
  `ASU_ASSERT(AtCapRetry_A,
              mem_at_cap |-> to_retry && !to_tracker && !to_sobj && !to_error && !trk_valid_o)
  `ASU_ASSERT_NEVER(UseUnderflow_A, trk_free_valid_i && use_q[trk_free_domain_i] == '0)
  `ASU_ASSERT_NEVER(UseOverSize_A, use_total > NumTrackers)
  `ASU_ASSERT(
      TrkDomainMapped_A,
      trk_valid_o && !trk_stall_q |-> trk_req_o.domain == dom_cfg_i.src_domain[trk_req_o.source])
  `ASU_ASSERT(
      SobjDomainMapped_A,
      sobj_valid_o && !sobj_stall_q |-> sobj_req_o.domain == dom_cfg_i.src_domain[sobj_req_o.source])

  `ASU_COVER(RetryAtCap_C, rsp_load && mem_at_cap && !over_quota)
  `ASU_COVER(
      CapFilledBackToBack_C,
      trk_alloc && alloc_last_q && alloc_domain_last_q == trk_req_o.domain && capped[trk_req_o.domain] && use_q[trk_req_o.domain] + trk_cap_t'(1) == dom_cfg_i.limit[trk_req_o.domain].tracker)
  `ASU_COVER(
      RetryAfterCapFilled_C,
      rsp_load && mem_at_cap && !over_quota && alloc_last_q && alloc_domain_last_q == beat_domain)
  `ASU_COVER(FullTrackerNoCap_C,
             trk_valid_o && !trk_ready_i && !capped[trk_req_o.domain] && use_total == NumTrackers)
  `ASU_COVER(CapBelowUse_C, cap_below_use)
  `ASU_COVER(RemapInFlight_C, trk_valid_o && trk_stall_q && trk_req_o.domain != beat_domain)
  `ASU_COVER(AllocAndFree_C, trk_alloc && trk_free_valid_i && trk_free_domain_i == trk_req_o.domain)

  `ASU_COVER(CasJoined_C, pair_join && trk_alloc)
  `ASU_COVER(CasBroken_C, pair_break && rsp_free)
  `ASU_COVER(Retry_C, rsp_load && to_retry)
  `ASU_COVER(AllocRelease_C,
             trk_alloc && src_release_valid_i && src_release_source_i == trk_req_o.source)
  `ASU_COVER(StallTracker_C, trk_valid_o && !trk_ready_i && rsp_valid_o)
  `ASU_COVER(StallSobj_C, sobj_valid_o && !sobj_ready_i)
  `ASU_COVER(
      AllocTwoReleases_C,
      trk_alloc && src_release_valid_i && arm_release_valid_i && src_release_source_i == trk_req_o.source && arm_release_source_i == trk_req_o.source)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
