// Shared parameters, types and encodings of the atomics and synchronization unit

package asu_pkg;

  // Sizes of one instance. ASU_REDUCED selects the smaller build, which keeps
  // the same SRAM macro.
  parameter int unsigned NumObjectsFull = 256;
  parameter int unsigned NumMonitorsFull = 32;
  parameter int unsigned NumObjectsReduced = 64;
  parameter int unsigned NumMonitorsReduced = 8;

`ifdef ASU_FORMAL_TRACKER
  // Proof-only tracker size, small enough for a bounded proof to fill
  parameter int unsigned NumTrackers = 4;
`else
  parameter int unsigned NumTrackers = 32;
`endif
  parameter int unsigned NumOwnedLines = 8;
`ifdef ASU_FORMAL_SOBJ
  // Proof-only object count, so that the bounded proof gets past the sweep
  parameter int unsigned NumObjects = 2;
  parameter int unsigned NumMonitors = NumMonitorsFull;
`elsif ASU_FORMAL_MON
  // Proof-only monitor count, small enough for a bounded proof to fill
  parameter int unsigned NumObjects = NumObjectsFull;
  parameter int unsigned NumMonitors = 4;
`elsif ASU_REDUCED
  parameter int unsigned NumObjects = NumObjectsReduced;
  parameter int unsigned NumMonitors = NumMonitorsReduced;
`else
  parameter int unsigned NumObjects = NumObjectsFull;
  parameter int unsigned NumMonitors = NumMonitorsFull;
`endif
`ifdef ASU_FORMAL_POOL
  // Proof-only pool size, small enough for the bounded proof to fill it
  parameter int unsigned NumWaiters = 4;
`else
  parameter int unsigned NumWaiters = 64;
`endif
`ifdef ASU_FORMAL_MON
  // Proof-only filter and overflow slots of the monitor unit
  parameter int unsigned FilterBits = 16;
  parameter int unsigned NumSources = 2;
`else
  parameter int unsigned FilterBits = 1024;
  parameter int unsigned NumSources = 32;
`endif

  // Core channel widths
  parameter int unsigned AddrWidth = 40;
  parameter int unsigned DataWidth = 64;
  parameter int unsigned SourceWidth = 5;
  parameter int unsigned TagWidth = 6;
`ifdef ASU_FORMAL_MON
  // Proof-only timeout width, so that the tick count wraps within the depth
  parameter int unsigned ArgWidth = 3;
`else
  parameter int unsigned ArgWidth = 8;
`endif

  // Line and word geometry
  parameter int unsigned LineBytes = 64;
  parameter int unsigned WordBytes = 8;
  parameter int unsigned WordsPerLine = LineBytes / WordBytes;
  parameter int unsigned LineOffsetWidth = $clog2(LineBytes);
  parameter int unsigned WordIdxWidth = $clog2(WordsPerLine);
  parameter int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;

  // Internal index widths
  parameter int unsigned TrackerIdxWidth = $clog2(NumTrackers);
  parameter int unsigned SlotIdxWidth = $clog2(NumOwnedLines);
  parameter int unsigned ObjIdxWidth = $clog2(NumObjects);
  parameter int unsigned WaiterIdxWidth = $clog2(NumWaiters);
  parameter int unsigned MonIdxWidth = $clog2(NumMonitors);
  parameter int unsigned FilterIdxWidth = $clog2(FilterBits);
  // A home id carries a slot index (ACQUIRE) or a tracker entry (READ)
  parameter int unsigned HomeIdWidth =
      (TrackerIdxWidth > SlotIdxWidth) ? TrackerIdxWidth : SlotIdxWidth;
  parameter int unsigned QuotaWidth = TrackerIdxWidth + 1;

  // Object window: one 8-byte doorbell word per object. The window keeps its
  // full size in the reduced build, and indices past NumObjects are refused.
  parameter int unsigned ObjStrideBytes = 8;
  parameter int unsigned ObjWindowBytes = NumObjectsFull * ObjStrideBytes;
  parameter int unsigned ObjWindowIdxWidth = $clog2(NumObjectsFull);
  parameter int unsigned ObjWindowOffsetWidth = $clog2(ObjWindowBytes);
`ifdef ASU_FORMAL_SOBJ
  // Proof-only count width, so that a post can pass the top of the count
  parameter int unsigned CountWidth = 4;
`else
  parameter int unsigned CountWidth = 32;
`endif

  // Proof-only size in use
`ifdef ASU_FORMAL_TRACKER
  parameter bit ProofSizes = 1'b1;
`elsif ASU_FORMAL_SOBJ
  parameter bit ProofSizes = 1'b1;
`elsif ASU_FORMAL_MON
  parameter bit ProofSizes = 1'b1;
`elsif ASU_FORMAL_POOL
  parameter bit ProofSizes = 1'b1;
`else
  parameter bit ProofSizes = 1'b0;
`endif

  // Barriers combined across clusters. Combined barrier b is object b in every
  // cluster of its group.
  parameter int unsigned NumClusters = 4;
  parameter int unsigned ClusterIdWidth = $clog2(NumClusters);
  parameter int unsigned NumCombined = 16;
  parameter int unsigned CombinedIdxWidth = $clog2(NumCombined);
  parameter int unsigned EpochWidth = 4;

  // AXI4 doorbell port
  parameter int unsigned AxiIdWidth = 4;
  parameter int unsigned NumAxiIds = 1 << AxiIdWidth;
  parameter int unsigned AxiAddrWidth = AddrWidth;
  parameter int unsigned AxiDataWidth = 64;
  parameter int unsigned AxiStrbWidth = AxiDataWidth / 8;

  // APB4 configuration port
  parameter int unsigned ApbAddrWidth = 12;
  parameter int unsigned ApbDataWidth = 32;

  // Identification register value, "ASU" and version 1.0
  parameter logic [31:0] AsuIdValue = 32'h4153_5510;

  // Response queue of the ALU, sized to cover every slot acquiring at once
  parameter int unsigned AluRspDepth = 12;

  // Release channel of the home agent. The stale queue holds one recall per
  // line held or being released, the output register included.
  parameter int unsigned ReleaseQueueDepth = 4;
  parameter int unsigned StaleQueueDepth = NumOwnedLines + ReleaseQueueDepth + 1;

  // Monitor tick divider
  parameter int unsigned TickDivWidth = 16;

  // Register reset values
  parameter int unsigned QuotaReset = 4;
  parameter int unsigned TickDivReset = 64;

  // Software domains. Every source, AXI ID and object belongs to one domain,
  // and each domain has caps on the waiter pool, the exact monitors and the
  // tracker. The caps are wide enough to be written past the size, which then
  // acts as the size. A tracker cap of NumTrackers or more is no cap.
  parameter int unsigned NumDomains = 4;
  parameter int unsigned DomainWidth = $clog2(NumDomains);
  parameter int unsigned PoolCapWidth = 7;
  parameter int unsigned MonCapWidth = 6;
  parameter int unsigned TrkCapWidth = 6;
  parameter int unsigned ViolationWidth = 16;
  parameter int unsigned PoolCapReset = NumWaiters;
  parameter int unsigned MonCapReset = NumMonitors;
  parameter int unsigned TrkCapReset = NumTrackers;

  // Register offsets of the APB4 configuration port
  parameter logic [ApbAddrWidth-1:0] RegId = 12'h000;
  parameter logic [ApbAddrWidth-1:0] RegConfig = 12'h004;
  parameter logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  parameter logic [ApbAddrWidth-1:0] RegStatus = 12'h00c;
  parameter logic [ApbAddrWidth-1:0] RegMemBaseLo = 12'h010;
  parameter logic [ApbAddrWidth-1:0] RegMemBaseHi = 12'h014;
  parameter logic [ApbAddrWidth-1:0] RegMemMaskLo = 12'h018;
  parameter logic [ApbAddrWidth-1:0] RegMemMaskHi = 12'h01c;
  parameter logic [ApbAddrWidth-1:0] RegObjBaseLo = 12'h020;
  parameter logic [ApbAddrWidth-1:0] RegObjBaseHi = 12'h024;
  parameter logic [ApbAddrWidth-1:0] RegQuota = 12'h028;
  parameter logic [ApbAddrWidth-1:0] RegTickDiv = 12'h02c;
  parameter logic [ApbAddrWidth-1:0] RegEccInject = 12'h030;
  parameter logic [ApbAddrWidth-1:0] RegClusterId = 12'h034;
  parameter logic [ApbAddrWidth-1:0] RegErrInfo = 12'h040;
  parameter logic [ApbAddrWidth-1:0] RegErrAddrLo = 12'h044;
  parameter logic [ApbAddrWidth-1:0] RegErrAddrHi = 12'h048;
  parameter logic [ApbAddrWidth-1:0] RegErrCount = 12'h04c;
  parameter logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h050;
  parameter logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h054;
  parameter logic [ApbAddrWidth-1:0] RegObjIndex = 12'h060;
  parameter logic [ApbAddrWidth-1:0] RegObjMode = 12'h064;
  parameter logic [ApbAddrWidth-1:0] RegObjCount = 12'h068;
  parameter logic [ApbAddrWidth-1:0] RegObjLimit = 12'h06c;
  parameter logic [ApbAddrWidth-1:0] RegObjThreshold = 12'h070;
  parameter logic [ApbAddrWidth-1:0] RegObjCmd = 12'h074;
  parameter logic [ApbAddrWidth-1:0] RegObjRing = 12'h078;
  parameter logic [ApbAddrWidth-1:0] RegSrcDomain0 = 12'h080;
  parameter int unsigned NumSrcDomainRegs = 2;
  parameter logic [ApbAddrWidth-1:0] RegDmaDomain = 12'h088;
  parameter logic [ApbAddrWidth-1:0] RegDomainLimit0 = 12'h090;
  parameter logic [ApbAddrWidth-1:0] RegDomainUse0 = 12'h0a0;
  parameter logic [ApbAddrWidth-1:0] RegDomainViolation0 = 12'h0b0;
  parameter logic [ApbAddrWidth-1:0] RegEccCount = 12'h0c0;
  parameter logic [ApbAddrWidth-1:0] RegEccLast = 12'h0c4;
  parameter logic [ApbAddrWidth-1:0] RegScrub = 12'h0c8;
  parameter logic [ApbAddrWidth-1:0] RegThreshPend0 = 12'h100;
  parameter int unsigned NumThreshPendRegs = NumObjects / 32;
  parameter logic [ApbAddrWidth-1:0] RegLinkCfg0 = 12'h200;
  parameter logic [ApbAddrWidth-1:0] RegLinkState0 = 12'h240;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [ArgWidth-1:0] arg_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [WordIdxWidth-1:0] word_idx_t;
  typedef logic [TrackerIdxWidth-1:0] trk_idx_t;
  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [ObjIdxWidth-1:0] obj_idx_t;
  typedef logic [HomeIdWidth-1:0] home_id_t;
  typedef logic [QuotaWidth-1:0] quota_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ObjWindowIdxWidth-1:0] obj_window_idx_t;
  typedef logic [WaiterIdxWidth-1:0] waiter_idx_t;
  typedef logic [MonIdxWidth-1:0] mon_idx_t;
  typedef logic [FilterIdxWidth-1:0] filter_idx_t;
  typedef logic [ClusterIdWidth-1:0] cluster_id_t;
  typedef logic [NumClusters-1:0] cluster_mask_t;
  typedef logic [CombinedIdxWidth-1:0] combined_idx_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [DomainWidth-1:0] domain_t;
  typedef logic [PoolCapWidth-1:0] pool_cap_t;
  typedef logic [MonCapWidth-1:0] mon_cap_t;
  typedef logic [TrkCapWidth-1:0] trk_cap_t;
  typedef logic [ViolationWidth-1:0] violation_t;

  // Request opcodes
  typedef enum logic [4:0] {
    OP_AMO_SWAP = 5'h00,
    OP_AMO_ADD = 5'h01,
    OP_AMO_XOR = 5'h02,
    OP_AMO_AND = 5'h03,
    OP_AMO_OR = 5'h04,
    OP_AMO_MIN = 5'h05,
    OP_AMO_MAX = 5'h06,
    OP_AMO_MINU = 5'h07,
    OP_AMO_MAXU = 5'h08,
    OP_CAS = 5'h09,
    OP_CAS_NEW = 5'h0a,
    OP_ARM = 5'h0b,
    OP_OBJ_POST = 5'h10,
    OP_OBJ_TAKE = 5'h11,
    OP_OBJ_TRY_TAKE = 5'h12,
    OP_OBJ_SET = 5'h13,
    OP_OBJ_CLEAR = 5'h14,
    OP_OBJ_WAIT = 5'h15,
    OP_OBJ_ARRIVE = 5'h16,
    OP_OBJ_READ = 5'h17
  } opcode_e;

  typedef enum logic {
    SIZE_32 = 1'b0,
    SIZE_64 = 1'b1
  } size_e;

  typedef enum logic [2:0] {
    ST_OK = 3'd0,
    ST_FAIL = 3'd1,
    ST_RETRY = 3'd2,
    ST_TIMEOUT = 3'd3,
    ST_ERROR = 3'd4
  } status_e;

  // Core request and response beats
  typedef struct packed {
    opcode_e opcode;
    size_e size;
    addr_t addr;
    data_t data;
    arg_t arg;
    source_t source;
    tag_t tag;
  } core_req_t;

  typedef struct packed {
    data_t data;
    status_e status;
    source_t source;
    tag_t tag;
  } core_rsp_t;

  // Monitors. A handle names an exact monitor, or with overflow set the
  // overflow slot of a source.
  parameter int unsigned MonSlotIdxWidth = (MonIdxWidth > SourceWidth) ? MonIdxWidth : SourceWidth;

  typedef struct packed {
    logic overflow;
    logic [MonSlotIdxWidth-1:0] index;
  } mon_handle_t;

  typedef struct packed {
    line_t line;
    source_t source;
    tag_t tag;
    arg_t timeout;
    domain_t domain;
  } mon_alloc_t;

  // Operations carried by the tracker and the ALU
  typedef enum logic [3:0] {
    ALU_SWAP = 4'h0,
    ALU_ADD = 4'h1,
    ALU_XOR = 4'h2,
    ALU_AND = 4'h3,
    ALU_OR = 4'h4,
    ALU_MIN = 4'h5,
    ALU_MAX = 4'h6,
    ALU_MINU = 4'h7,
    ALU_MAXU = 4'h8,
    ALU_CAS = 4'h9,
    ALU_CMP_READ = 4'ha
  } alu_op_e;

  typedef enum logic {
    KIND_ATOMIC = 1'b0,
    KIND_ARM = 1'b1
  } trk_kind_e;

  // Decoded memory request from ingress to the tracker. For CAS the
  // compare value is in compare and the new value in data, both aligned
  // to bit 0. For an arm, data holds the expected value and arg the timeout.
  typedef struct packed {
    trk_kind_e kind;
    alu_op_e op;
    size_e size;
    line_t line;
    word_idx_t word;
    logic upper;
    data_t data;
    data_t compare;
    arg_t arg;
    source_t source;
    tag_t tag;
    domain_t domain;
  } trk_req_t;

  // Where the ALU takes the old value from. An arm that read its word from
  // the home carries the value in data, and an arm refused a monitor only
  // passes through to its RETRY response.
  typedef enum logic [1:0] {
    SRC_SLOT  = 2'd0,
    SRC_READ  = 2'd1,
    SRC_RETRY = 2'd2
  } alu_src_e;

  // Operation issued from the tracker into the ALU. An arm carries its
  // expected value in compare and its monitor in handle.
  typedef struct packed {
    trk_idx_t entry;
    slot_idx_t slot;
    trk_kind_e kind;
    alu_src_e src;
    alu_op_e op;
    size_e size;
    line_t line;
    word_idx_t word;
    logic upper;
    data_t data;
    data_t compare;
    mon_handle_t handle;
    source_t source;
    tag_t tag;
  } alu_issue_t;

  // Home port messages
  typedef enum logic {
    HREQ_ACQUIRE = 1'b0,
    HREQ_READ = 1'b1
  } home_req_type_e;

  typedef struct packed {
    home_req_type_e kind;
    line_t line;
    word_idx_t word;
    home_id_t id;
  } home_req_t;

  typedef enum logic {
    HREL_RELEASE = 1'b0,
    HREL_RECALL_ACK = 1'b1
  } home_rel_type_e;

  typedef struct packed {
    home_rel_type_e kind;
    line_t line;
    word_idx_t word;
    logic has_data;
    data_t data;
  } home_rel_t;

  typedef enum logic [1:0] {
    HRSP_GRANT = 2'd0,
    HRSP_READ_DATA = 2'd1,
    HRSP_RECALL = 2'd2
  } home_rsp_type_e;

  typedef struct packed {
    home_rsp_type_e kind;
    home_id_t id;
    line_t line;
    data_t data;
  } home_rsp_t;

  typedef struct packed {line_t line;} home_notice_t;

  // Sync objects
  typedef enum logic [2:0] {
    MODE_OFF = 3'd0,
    MODE_CREDIT = 3'd1,
    MODE_FLAG = 3'd2,
    MODE_BARRIER = 3'd3,
    MODE_RING = 3'd4
  } obj_mode_e;

  // Ring objects. The size is the limit word's low half and the head index
  // lives in its high half, so a ring has at most 2^16 - 1 slots (3 in the
  // proof-only build). Grants carry the first slot index in the top bits of
  // the response data.
  parameter int unsigned RingIdxWidth = CountWidth / 2;
  parameter int unsigned RingMaxSize = (1 << RingIdxWidth) - 1;
  parameter int unsigned SlotFieldLsb = 48;
  parameter int unsigned SlotFieldWidth = DataWidth - SlotFieldLsb;

  typedef logic [RingIdxWidth-1:0] ring_idx_t;

  // Record protection. The record's data bits carry a SECDED code of 8
  // check bits, and the bits of the 128-bit word above the codeword are
  // written 0 and never checked. The proof-only builds have fewer data bits
  // and use the first columns of the same check matrix.
  parameter int unsigned RecordWordWidth = 128;
  parameter int unsigned EccCheckWidth = 8;
  parameter int unsigned RecordDataWidth =
      DomainWidth + 1 + 3 + 1 + 1 + 2 * WaiterIdxWidth + 3 * CountWidth;
  parameter int unsigned EccCodeWidth = RecordDataWidth + EccCheckWidth;
  parameter int unsigned RecordUnusedWidth = RecordWordWidth - EccCodeWidth;
  parameter int unsigned RecordBitWidth = $clog2(RecordWordWidth);
  parameter int unsigned EccCountWidth = 16;
  parameter int unsigned ScrubIntervalWidth = 8;

  typedef logic [RecordDataWidth-1:0] record_data_t;
  typedef logic [EccCheckWidth-1:0] ecc_check_t;
  typedef logic [RecordBitWidth-1:0] record_bit_t;

  // Outcome of the check of one record word
  typedef enum logic [1:0] {
    ECC_CLEAN = 2'd0,
    ECC_CORRECTED = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } ecc_class_e;

  // Bits of the 128-bit word that the injection flips in the next record
  // written. The register block resolves ECC_INJECT into this form, so both
  // flips are set with the check bits 0 and 1 at the register's reset value.
  typedef struct packed {
    logic        flip_a;
    record_bit_t bit_a;
    logic        flip_b;
    record_bit_t bit_b;
  } ecc_inject_t;

  // One object record as stored in a 128-bit word of the SRAM macro. The
  // fields below the check bits are the code's data bits, domain first.
  typedef struct packed {
    logic [RecordUnusedWidth-1:0] unused;
    ecc_check_t check;
    domain_t domain;
    logic held;
    obj_mode_e mode;
    logic generation;
    logic list_valid;
    logic [WaiterIdxWidth-1:0] head;
    logic [WaiterIdxWidth-1:0] tail;
    count_t count;
    count_t limit;
    count_t threshold;
  } obj_record_t;

  // Object state as OP_OBJ_READ, a doorbell read and OBJ_CMD READ report it.
  // For a ring the limit is its size, and head and tail are 0 in other modes.
  typedef struct packed {
    domain_t domain;
    logic held;
    obj_mode_e mode;
    logic generation;
    logic waiters;
    count_t count;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
    ring_idx_t tail;
  } obj_state_t;

  // Core object operation from ingress. The amount is data[31:0] of the beat,
  // and the flag value of SET and CLEAR follows from the opcode.
  typedef struct packed {
    opcode_e op;
    obj_idx_t obj;
    count_t amount;
    source_t source;
    tag_t tag;
    domain_t domain;
  } sobj_core_req_t;

  // Doorbell beat from the AXI port: a write acts by mode with data as the
  // credit amount or flag value, a read returns the object state.
  typedef struct packed {
    logic read;
    obj_idx_t obj;
    count_t data;
    domain_t domain;
  } sobj_dbl_req_t;

  typedef struct packed {
    logic  fail;
    data_t data;
  } sobj_dbl_rsp_t;

  // OBJ_CMD from the register block. A write replaces the record, with
  // generation 0, and flushes the object's waiters. A ring takes its size
  // from the limit and its head from head. A scrub of the patrol shares the
  // port, and then only obj is used.
  typedef struct packed {
    logic scrub;
    logic write;
    obj_idx_t obj;
    domain_t domain;
    obj_mode_e mode;
    count_t count;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
  } obj_cmd_t;

  // Error codes. ERR_DOMAIN never enters the error log, which keeps four
  // bits of code: a domain error is counted per domain instead.
  parameter int unsigned ErrLogCodeWidth = 4;

  typedef enum logic [4:0] {
    ERR_NONE = 5'h00,
    ERR_ADDR = 5'h01,
    ERR_ALIGN = 5'h02,
    ERR_OPCODE = 5'h03,
    ERR_WINDOW = 5'h04,
    ERR_CAS_BEAT = 5'h05,
    ERR_ABORT = 5'h06,
    ERR_OBJ_OFF = 5'h07,
    ERR_OBJ_MODE = 5'h08,
    ERR_OBJ_LIMIT = 5'h09,
    ERR_OBJ_AMOUNT = 5'h0a,
    ERR_ECC = 5'h0b,
    ERR_RECONFIG = 5'h0c,
    ERR_DOORBELL = 5'h0d,
    ERR_HELD = 5'h0e,
    ERR_LINK = 5'h0f,
    ERR_DOMAIN = 5'h10
  } err_code_e;

  typedef struct packed {
    err_code_e code;
    source_t source;
    tag_t tag;
    addr_t addr;
  } err_event_t;

  // Object engine pipeline
  typedef enum logic [2:0] {
    SOBJ_SRC_CORE = 3'd0,
    SOBJ_SRC_DBL  = 3'd1,
    SOBJ_SRC_CMD  = 3'd2,
    SOBJ_SRC_CONT = 3'd3,
    SOBJ_SRC_LINK = 3'd4
  } sobj_src_e;

  typedef enum logic [4:0] {
    SOP_POST = 5'h00,
    SOP_TAKE = 5'h01,
    SOP_TRY_TAKE = 5'h02,
    SOP_SET = 5'h03,
    SOP_CLEAR = 5'h04,
    SOP_WAIT = 5'h05,
    SOP_ARRIVE = 5'h06,
    SOP_READ = 5'h07,
    SOP_DBL_WRITE = 5'h08,
    SOP_DBL_READ = 5'h09,
    SOP_CMD_READ = 5'h0a,
    SOP_CMD_WRITE = 5'h0b,
    SOP_CONT = 5'h0c,
    SOP_LINK_RELEASE = 5'h0d,
    SOP_LINK_ABORT = 5'h0e,
    SOP_INVALID = 5'h0f,
    SOP_SCRUB = 5'h10
  } sobj_op_e;

  // One operation in the pipeline. The amount is the core amount, the
  // doorbell data or the written count. Mode, limit, threshold and the ring
  // head are used by OBJ_CMD WRITE only.
  typedef struct packed {
    sobj_op_e op;
    sobj_src_e src;
    obj_idx_t obj;
    count_t amount;
    source_t source;
    tag_t tag;
    domain_t domain;
    obj_mode_e mode;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
  } sobj_op_t;

  // What an operation does to the record it found, decided in the
  // registered read stage
  typedef enum logic [3:0] {
    ACT_FAIL = 4'h0,
    ACT_UNCORRECTABLE = 4'h1,
    ACT_POST = 4'h2,
    ACT_TAKE = 4'h3,
    ACT_TRY_TAKE = 4'h4,
    ACT_SET = 4'h5,
    ACT_CLEAR = 4'h6,
    ACT_WAIT = 4'h7,
    ACT_ARRIVE = 4'h8,
    ACT_READ = 4'h9,
    ACT_CONT = 4'ha,
    ACT_CMD_READ = 4'hb,
    ACT_CMD_WRITE = 4'hc,
    ACT_LINK_RELEASE = 4'hd,
    ACT_LINK_ABORT = 4'he,
    ACT_SCRUB = 4'hf
  } sobj_act_e;

  // Operands and compares prepared for the compute stage. The compute stage
  // forms count + inc, count + inc - sub and bound - count - inc, and on a
  // ring head + sub and head - size + sub. The bound is the limit, or a
  // ring's size.
  typedef struct packed {
    sobj_act_e action;
    err_code_e fail_code;
    logic may_park;
    count_t inc;
    count_t sub;
    count_t bound;
    logic [WaiterIdxWidth-1:0] head_next;
    logic head_fits;
    logic record_bad;
    logic amount_invalid;
    logic count_set;
    logic below_threshold;
    logic threshold_zero;
    logic threshold_one;
    logic ring;
    ring_idx_t ring_tail;
    logic [RingIdxWidth:0] ring_head_wrap;
  } sobj_decision_t;

  // Waiter pool
  typedef enum logic [1:0] {
    WAITER_FREE = 2'd0,
    WAITER_PARKED = 2'd1,
    WAITER_WAKING = 2'd2,
    WAITER_FLUSHED = 2'd3
  } waiter_state_e;

  typedef enum logic [2:0] {
    WAIT_NONE = 3'd0,
    WAIT_APPEND = 3'd1,
    WAIT_POP = 3'd2,
    WAIT_DETACH = 3'd3,
    WAIT_FLUSH = 3'd4
  } wait_cmd_e;

  // List command from the compute stage. An append links behind tail when
  // linked is set, and a pop wakes head alone with its ring slot. A detach
  // wakes head to tail, with ERROR when error is set.
  typedef struct packed {
    wait_cmd_e cmd;
    source_t source;
    tag_t tag;
    domain_t domain;
    count_t amount;
    logic linked;
    waiter_idx_t head;
    waiter_idx_t tail;
    logic generation;
    logic error;
    ring_idx_t slot;
  } wait_req_t;

  // Released waiters on their way to the walker, woken OK with the
  // generation in data[0] and the slot in the slot field, or ERROR with
  // data 0
  typedef struct packed {
    waiter_idx_t head;
    waiter_idx_t tail;
    logic generation;
    logic error;
    ring_idx_t slot;
  } wait_segment_t;

  // Configuration from the register block
  typedef struct packed {
    addr_t mem_base;
    addr_t mem_mask;
    addr_t obj_base;
    quota_t quota;
    logic [TickDivWidth-1:0] tick_div;
  } csr_cfg_t;

  // Caps of one domain, as DOMAIN_LIMIT holds them and DOMAIN_USE shows use
  typedef struct packed {
    trk_cap_t tracker;
    mon_cap_t monitor;
    pool_cap_t pool;
  } domain_caps_t;

  // Domain maps and caps from the register block
  typedef struct packed {
    domain_t [NumSources-1:0] src_domain;
    domain_t [NumAxiIds-1:0] dma_domain;
    domain_caps_t [NumDomains-1:0] limit;
  } domain_cfg_t;

  // Cluster link messages of combined barriers. Every message carries the
  // sender's epoch, and the generation is 0 in an ABORT.
  typedef enum logic [1:0] {
    LINK_ARRIVE  = 2'd0,
    LINK_RELEASE = 2'd1,
    LINK_ABORT   = 2'd2
  } link_kind_e;

  typedef struct packed {
    link_kind_e kind;
    cluster_id_t destination;
    cluster_id_t source;
    combined_idx_t barrier;
    epoch_t epoch;
    logic generation;
  } link_msg_t;

  // Why a link message was dropped, logged in the tag field of ERR_LINK
  typedef enum logic [3:0] {
    DROP_NONE       = 4'h0,
    DROP_DISABLED   = 4'h1,
    DROP_EPOCH      = 4'h2,
    DROP_NOT_ROOT   = 4'h3,
    DROP_SOURCE     = 4'h4,
    DROP_COUNTED    = 4'h5,
    DROP_GENERATION = 4'h6,
    DROP_OWED       = 4'h7,
    DROP_NO_EFFECT  = 4'h8,
    DROP_FORMAT     = 4'h9
  } link_drop_e;

  // Link table entry as LINK_CFG writes it and LINK_STATE shows it
  typedef struct packed {
    logic enable;
    cluster_id_t root;
    cluster_mask_t mask;
    epoch_t epoch;
  } link_cfg_t;

  typedef struct packed {
    logic generation;
    cluster_mask_t arrived;
    cluster_mask_t owed;
    logic owed_abort;
    logic local_owed;
    logic local_abort;
    logic local_generation;
  } link_state_t;

  // Object engine to link: the local count of a combined barrier completed
  // for a generation, or its object was turned off or rewritten
  typedef enum logic {
    LINK_EVENT_COMPLETE = 1'b0,
    LINK_EVENT_ABORT    = 1'b1
  } link_event_e;

  typedef struct packed {
    link_event_e kind;
    combined_idx_t barrier;
    logic generation;
  } link_event_t;

  // Link to object engine: release or abort a combined barrier's object
  typedef enum logic {
    LINK_OP_RELEASE = 1'b0,
    LINK_OP_ABORT   = 1'b1
  } link_op_e;

  typedef struct packed {
    link_op_e kind;
    combined_idx_t barrier;
    logic generation;
  } link_op_t;

  // AXI4 channels
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef struct packed {
    axi_id_t id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  // APB4
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic pready;
    logic pslverr;
  } apb_rsp_t;

endpackage
