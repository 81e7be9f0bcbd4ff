// Request tracker of the far-atomic path. Every accepted request takes an entry, and
// requests to one line are linked into a chain in arrival order. The head of a chain
// looks up a slot in asu_own and issues to the ALU once the slot is ready, and its
// successor takes the slot over without a lookup. A monitor arm at the head allocates
// its monitor and reads its word before it issues for the compare.

`include "asu_assert.svh"

module asu_tracker
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests from ingress
    input  logic     alloc_valid_i,
    output logic     alloc_ready_o,
    input  trk_req_t alloc_req_i,

    // Slot lookup in asu_own
    output logic      lookup_valid_o,
    output line_t     lookup_line_o,
    output word_idx_t lookup_word_o,
    output trk_idx_t  lookup_entry_o,
    output logic      lookup_arm_o,
    input  logic      lookup_ack_i,
    input  slot_idx_t lookup_slot_i,
    input  logic      lookup_read_i,

    // READ_DATA on the home response channel
    input logic      home_rsp_valid_i,
    input home_rsp_t home_rsp_i,

    // Monitor allocation
    output logic        mon_alloc_valid_o,
    output mon_alloc_t  mon_alloc_o,
    input  logic        mon_alloc_ok_i,
    input  mon_handle_t mon_alloc_handle_i,

    // Slot state from asu_own
    input  logic      [NumOwnedLines-1:0] slot_ready_i,
    input  word_idx_t [NumOwnedLines-1:0] slot_word_i,
    input  logic      [NumOwnedLines-1:0] slot_clear_i,
    output logic      [NumOwnedLines-1:0] slot_held_o,

    // ALU
    output logic       issue_valid_o,
    output logic       slot_issue_valid_o,
    output alu_issue_t issue_o,
    input  logic       done_valid_i,
    input  trk_idx_t   done_entry_i,
    input  logic       rsp_credit_i,
    input  logic       arm_credit_i,

    // Retired entry and its domain
    output logic    free_valid_o,
    output domain_t free_domain_o,

    output logic idle_o
);

  localparam int unsigned HandleWidth = $bits(mon_handle_t);

  // Compare values of 64-bit CAS and the words that arms read from the home
  localparam int unsigned OperandDepth = 8;
  localparam int unsigned OperandIdxWidth = $clog2(OperandDepth);

  typedef logic [NumTrackers-1:0] entry_vec_t;
  typedef logic [OperandIdxWidth-1:0] operand_idx_t;

  // Request as an entry keeps it. Only a 64-bit CAS and an arm carry a second
  // 64-bit value, so it sits in the operand table, and a 32-bit CAS keeps its
  // compare value in data[63:32].
  typedef struct packed {
    trk_kind_e kind;
    alu_op_e   op;
    size_e     size;
    line_t     line;
    word_idx_t word;
    logic      upper;
    data_t     data;
    arg_t      arg;
    source_t   source;
    tag_t      tag;
    domain_t   domain;
  } entry_t;

  function automatic logic needs_operand(input trk_kind_e kind, input alu_op_e op,
                                         input size_e size);
    return (kind == KIND_ARM) || (op == ALU_CAS && size == SIZE_64);
  endfunction

  // Entry state
  entry_vec_t                     valid_q;
  entry_vec_t                     valid_d;
  entry_vec_t                     head_q;
  entry_vec_t                     head_d;
  entry_vec_t                     tail_q;
  entry_vec_t                     tail_d;
  entry_vec_t                     issued_q;
  entry_vec_t                     issued_d;
  entry_vec_t                     slot_valid_q;
  entry_vec_t                     slot_valid_d;
  entry_vec_t                     reserved_q;
  entry_vec_t                     reserved_d;
  entry_vec_t                     mon_ok_q;
  entry_vec_t                     mon_ok_d;
  entry_vec_t                     refused_q;
  entry_vec_t                     refused_d;
  entry_vec_t                     reading_q;
  entry_vec_t                     reading_d;
  entry_vec_t                     value_q;
  entry_vec_t                     value_d;
  slot_idx_t    [NumTrackers-1:0] slot_q;
  slot_idx_t    [NumTrackers-1:0] slot_d;
  trk_idx_t     [NumTrackers-1:0] next_q;
  entry_t       [NumTrackers-1:0] req_q;
  operand_idx_t [NumTrackers-1:0] operand_idx_q;

  // Output registers
  logic                           alloc_ready_q;
  logic                           issue_valid_q;
  alu_issue_t                     issue_q;

  // Allocation
  entry_vec_t                     free_first;
  entry_vec_t                     alloc_vec;
  trk_idx_t                       alloc_index;
  logic                           alloc_ready;
  logic                           alloc_fire;

  asu_priority_pick #(
      .Width(NumTrackers)
  ) u_alloc_pick (
      .request_i(~valid_q),
      .grant_o  (free_first)
  );

  asu_onehot_index #(
      .Width(NumTrackers)
  ) u_alloc_index (
      .onehot_i(free_first),
      .index_o (alloc_index)
  );

  // Operand table, full stalls the request port
  // We hold every request while the table is full, even one that needs no
  // operand, so that ready comes from registers and not from the request decode
  // that ingress does in the same cycle.
  logic         operand_full;
  operand_idx_t operand_pick_index;
  logic         alloc_needs_operand;
  logic         operand_take;
  data_t        alloc_operand;

  assign alloc_needs_operand = needs_operand(alloc_req_i.kind, alloc_req_i.op, alloc_req_i.size);
  assign alloc_ready = alloc_ready_q & ~operand_full;
  assign alloc_fire = alloc_valid_i & alloc_ready;
  assign alloc_vec = alloc_fire ? free_first : '0;
  assign operand_take = alloc_fire & alloc_needs_operand;

  // An arm keeps its expected value in data, and its table entry takes the
  // word that READ returns
  entry_t alloc_stored;

  assign alloc_operand = alloc_req_i.compare;

  always_comb begin
    alloc_stored.kind   = alloc_req_i.kind;
    alloc_stored.op     = alloc_req_i.op;
    alloc_stored.size   = alloc_req_i.size;
    alloc_stored.line   = alloc_req_i.line;
    alloc_stored.word   = alloc_req_i.word;
    alloc_stored.upper  = alloc_req_i.upper;
    alloc_stored.data   = alloc_req_i.data;
    alloc_stored.arg    = alloc_req_i.arg;
    alloc_stored.source = alloc_req_i.source;
    alloc_stored.tag    = alloc_req_i.tag;
    alloc_stored.domain = alloc_req_i.domain;
    if (alloc_req_i.op == ALU_CAS && alloc_req_i.size == SIZE_32) begin
      alloc_stored.data = {alloc_req_i.compare[DataWidth/2-1:0], alloc_req_i.data[DataWidth/2-1:0]};
    end
  end

  // Arm state
  entry_vec_t arm_vec;
  entry_vec_t free_issue;

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      arm_vec[i] = req_q[i].kind == KIND_ARM;
    end
  end

  // Arms that hold their READ word, or were refused a monitor, issue without a slot
  assign free_issue = arm_vec & (value_q | refused_q);

  // Link behind the tail of the line
  entry_vec_t done_vec;
  entry_vec_t tail_match;
  logic       pred_found;
  logic       pred_issued;
  logic       pred_on_slot;
  logic       new_head;
  logic       new_slot_valid;

  typedef struct packed {
    slot_idx_t slot;
    word_idx_t word;
  } pred_t;

  pred_t [NumTrackers-1:0] pred_rows;
  pred_t                   pred;

  assign done_vec = done_valid_i ? entry_vec_t'(1) << done_entry_i : '0;

  // A tail freed in this cycle takes no successor. Its slot may be given to
  // another line as soon as the write-back has landed, so the new entry starts
  // a chain of its own and looks the line up again.
  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      tail_match[i] = valid_q[i] & tail_q[i] & ~done_vec[i] & (req_q[i].line == alloc_req_i.line);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      pred_rows[i].slot = slot_q[i];
      pred_rows[i].word = req_q[i].word;
    end
  end

  asu_onehot_mux #(
      .Rows (NumTrackers),
      .Width($bits(pred_t))
  ) u_pred_mux (
      .select_i(tail_match),
      .rows_i  (pred_rows),
      .row_o   (pred)
  );

  // An issued entry keeps its slot until it is freed, because own gives a slot
  // up only after its write-back, which comes with the done.
  assign pred_found     = |tail_match;
  assign pred_issued    = |(tail_match & issued_q);
  assign pred_on_slot   = |(tail_match & issued_q & slot_valid_q);
  assign new_head       = ~pred_found | pred_issued;
  assign new_slot_valid = pred_on_slot & (pred.word == alloc_req_i.word);

  // The successor of the entry shown on issue_o becomes head one cycle after the
  // select. It can then be selected two cycles after its predecessor at the
  // earliest, which is the forwarding distance of the ALU.
  logic       handoff;
  logic       slot_issue;
  trk_idx_t   successor;
  entry_vec_t handoff_vec;

  assign handoff     = issue_valid_q & ~tail_q[issue_q.entry];
  assign slot_issue  = issue_valid_q & (issue_q.src == SRC_SLOT);
  assign successor   = next_q[issue_q.entry];
  assign handoff_vec = handoff ? entry_vec_t'(1) << successor : '0;

  // Issue select
  entry_vec_t                   slot_fit;
  entry_vec_t                   issue_request;
  entry_vec_t                   issue_grant;
  logic                         issue_any;
  logic                         issue_fresh;
  logic                         credit_free;
  alu_issue_t                   issue_payload;

  alu_issue_t [NumTrackers-1:0] issue_rows;

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      slot_fit[i] = slot_ready_i[slot_q[i]] & (slot_word_i[slot_q[i]] == req_q[i].word);
    end
  end

  // An arm reads its slot only once its monitor is pending
  assign issue_request = valid_q & head_q &
                         ((slot_valid_q & slot_fit & ~(arm_vec & ~mon_ok_q)) | free_issue) &
                         (reserved_q | {NumTrackers{credit_free}});

  asu_rr_pick #(
      .Width(NumTrackers)
  ) u_issue_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .take_i   (1'b1),
      .grant_o  (issue_grant),
      .valid_o  (issue_any)
  );

  assign issue_fresh = issue_any & ~|(issue_grant & reserved_q);

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      issue_rows[i].entry   = trk_idx_t'(i);
      issue_rows[i].slot    = slot_q[i];
      issue_rows[i].kind    = req_q[i].kind;
      issue_rows[i].src     = value_q[i] ? SRC_READ : (refused_q[i] ? SRC_RETRY : SRC_SLOT);
      issue_rows[i].op      = req_q[i].op;
      issue_rows[i].size    = req_q[i].size;
      issue_rows[i].line    = req_q[i].line;
      issue_rows[i].word    = req_q[i].word;
      issue_rows[i].upper   = req_q[i].upper;
      issue_rows[i].data    = req_q[i].data;
      issue_rows[i].compare = '0;
      issue_rows[i].handle  = mon_handle_t'(req_q[i].arg[HandleWidth-1:0]);
      issue_rows[i].source  = req_q[i].source;
      issue_rows[i].tag     = req_q[i].tag;
    end
  end

  asu_onehot_mux #(
      .Rows (NumTrackers),
      .Width($bits(alu_issue_t))
  ) u_issue_mux (
      .select_i(issue_grant),
      .rows_i  (issue_rows),
      .row_o   (issue_payload)
  );

  operand_idx_t issue_operand_idx;
  operand_idx_t issue_operand_idx_q;

  asu_onehot_mux #(
      .Rows (NumTrackers),
      .Width(OperandIdxWidth)
  ) u_issue_operand_mux (
      .select_i(issue_grant),
      .rows_i  (operand_idx_q),
      .row_o   (issue_operand_idx)
  );

  // Lookup stage
  // An arm head first allocates its monitor here. Once the monitor is pending it
  // looks its line up, and then reads its word from a slot it owns or through a
  // home READ, after which it does not look up again.
  entry_vec_t                   monitor_request;
  entry_vec_t                   lookup_request;
  entry_vec_t                   lookup_grant;
  entry_vec_t                   lookup_vec;
  logic                         lookup_hit;
  logic                         lookup_read;
  logic                         alloc_taken;

  line_t      [NumTrackers-1:0] entry_line;
  word_idx_t  [NumTrackers-1:0] entry_word;
  source_t    [NumTrackers-1:0] entry_source;
  tag_t       [NumTrackers-1:0] entry_tag;
  arg_t       [NumTrackers-1:0] entry_arg;
  domain_t    [NumTrackers-1:0] entry_domain;

  assign monitor_request = arm_vec & ~mon_ok_q & ~refused_q;
  assign lookup_request  = ~slot_valid_q & ~(arm_vec & ~(mon_ok_q & ~reading_q & ~value_q));

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      entry_line[i]   = req_q[i].line;
      entry_word[i]   = req_q[i].word;
      entry_source[i] = req_q[i].source;
      entry_tag[i]    = req_q[i].tag;
      entry_arg[i]    = req_q[i].arg;
      entry_domain[i] = req_q[i].domain;
    end
  end

  asu_tracker_lookup u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_i           (valid_q & head_q),
      .request_i        (monitor_request | lookup_request),
      .allocate_i       (monitor_request),
      .arm_i            (arm_vec),
      .reserved_i       (reserved_q),
      .line_i           (entry_line),
      .word_i           (entry_word),
      .source_i         (entry_source),
      .tag_i            (entry_tag),
      .timeout_i        (entry_arg),
      .domain_i         (entry_domain),
      .grant_o          (lookup_grant),
      .busy_o           (lookup_vec),
      .issue_fresh_i    (issue_fresh),
      .rsp_credit_i     (rsp_credit_i),
      .arm_credit_i     (arm_credit_i),
      .credit_o         (credit_free),
      .lookup_valid_o   (lookup_valid_o),
      .lookup_line_o    (lookup_line_o),
      .lookup_word_o    (lookup_word_o),
      .lookup_entry_o   (lookup_entry_o),
      .lookup_arm_o     (lookup_arm_o),
      .mon_alloc_valid_o(mon_alloc_valid_o),
      .mon_alloc_o      (mon_alloc_o)
  );

  assign lookup_hit  = lookup_valid_o & lookup_ack_i;
  assign lookup_read = lookup_valid_o & lookup_read_i;
  assign alloc_taken = mon_alloc_valid_o & mon_alloc_ok_i;

  // READ_DATA names the entry that sent the READ
  logic       read_data;
  entry_vec_t read_vec;

  assign read_data = home_rsp_valid_i & (home_rsp_i.kind == HRSP_READ_DATA);
  assign read_vec  = read_data ? entry_vec_t'(1) << trk_idx_t'(home_rsp_i.id) : '0;

  operand_idx_t read_operand_idx;

  assign read_operand_idx = operand_idx_q[trk_idx_t'(home_rsp_i.id)];

  // READ_DATA carries no line that we need
  logic unused_rsp_line;

  assign unused_rsp_line = ^home_rsp_i.line;

  // An operand is freed with its entry, two cycles after the ALU has read it
  entry_vec_t                      operand_vec;
  logic                            done_operand;
  operand_idx_t                    done_operand_idx;
  data_t                           issue_operand;
  logic         [OperandDepth-1:0] operand_valid;

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      operand_vec[i] = needs_operand(req_q[i].kind, req_q[i].op, req_q[i].size);
    end
  end

  assign done_operand     = |(done_vec & operand_vec);
  assign done_operand_idx = operand_idx_q[done_entry_i];

  asu_tracker_operand #(
      .Depth(OperandDepth)
  ) u_operand (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (operand_take),
      .take_data_i (alloc_operand),
      .take_index_o(operand_pick_index),
      .full_o      (operand_full),
      .free_i      (done_operand),
      .free_index_i(done_operand_idx),
      .fill_i      (read_data),
      .fill_index_i(read_operand_idx),
      .fill_data_i (home_rsp_i.data),
      .read_index_i(issue_operand_idx_q),
      .read_data_o (issue_operand),
      .valid_o     (operand_valid)
  );

  // Entry update
  always_comb begin
    valid_d      = valid_q;
    head_d       = head_q;
    tail_d       = tail_q;
    issued_d     = issued_q;
    slot_valid_d = slot_valid_q;
    reserved_d   = reserved_q;
    mon_ok_d     = mon_ok_q;
    refused_d    = refused_q;
    reading_d    = reading_q;
    value_d      = value_q;
    slot_d       = slot_q;

    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (slot_clear_i[slot_q[i]]) begin
        slot_valid_d[i] = 1'b0;
      end

      // A clear in the cycle of the answer wins and the entry looks up again. This
      // costs a lookup at worst and never leaves an entry on a slot given up.
      if (lookup_hit && lookup_entry_o == trk_idx_t'(i)) begin
        slot_d[i]       = lookup_slot_i;
        slot_valid_d[i] = ~slot_clear_i[lookup_slot_i];
      end

      if (handoff_vec[i]) begin
        head_d[i]       = 1'b1;
        slot_d[i]       = issue_q.slot;
        slot_valid_d[i] = slot_issue & (req_q[i].word == issue_q.word);
      end

      // Monitor allocation, READ and READ_DATA of an arm
      if (mon_alloc_valid_o && lookup_vec[i]) begin
        mon_ok_d[i]  = mon_alloc_ok_i;
        refused_d[i] = ~mon_alloc_ok_i;
      end
      if (lookup_read && lookup_vec[i]) begin
        reading_d[i] = 1'b1;
      end
      if (read_vec[i]) begin
        reading_d[i] = 1'b0;
        value_d[i]   = 1'b1;
      end

      // An arm that issues without a slot drops the one it may have inherited,
      // because own does not count it as in flight and may give the slot away.
      if (issue_grant[i]) begin
        head_d[i]     = 1'b0;
        issued_d[i]   = 1'b1;
        reserved_d[i] = 1'b0;
        if (free_issue[i]) begin
          slot_valid_d[i] = 1'b0;
        end
      end

      if (lookup_grant[i]) begin
        reserved_d[i] = 1'b1;
      end

      if (alloc_fire && tail_match[i]) begin
        tail_d[i] = 1'b0;
      end

      if (done_vec[i]) begin
        valid_d[i] = 1'b0;
      end

      if (alloc_vec[i]) begin
        valid_d[i]      = 1'b1;
        head_d[i]       = new_head;
        tail_d[i]       = 1'b1;
        issued_d[i]     = 1'b0;
        slot_valid_d[i] = new_slot_valid;
        slot_d[i]       = pred.slot;
        reserved_d[i]   = 1'b0;
        mon_ok_d[i]     = 1'b0;
        refused_d[i]    = 1'b0;
        reading_d[i]    = 1'b0;
        value_d[i]      = 1'b0;
      end
    end
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      issued_q      <= '0;
      slot_valid_q  <= '0;
      reserved_q    <= '0;
      mon_ok_q      <= '0;
      refused_q     <= '0;
      reading_q     <= '0;
      value_q       <= '0;
      alloc_ready_q <= 1'b0;
      issue_valid_q <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      issued_q      <= issued_d;
      slot_valid_q  <= slot_valid_d;
      reserved_q    <= reserved_d;
      mon_ok_q      <= mon_ok_d;
      refused_q     <= refused_d;
      reading_q     <= reading_d;
      value_q       <= value_d;
      alloc_ready_q <= ~&valid_d;
      issue_valid_q <= issue_any;
    end
  end

  // Payload registers. The issue payload is zero or stale while issue_valid_q
  // is low. Once an arm has its monitor, the timeout in arg is no longer
  // needed and arg holds the handle instead.
  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (alloc_vec[i]) begin
        req_q[i]         <= alloc_stored;
        operand_idx_q[i] <= operand_pick_index;
      end else begin
        if (alloc_taken && lookup_vec[i]) begin
          req_q[i].arg[HandleWidth-1:0] <= mon_alloc_handle_i;
        end
      end
      if (alloc_fire && tail_match[i]) begin
        next_q[i] <= alloc_index;
      end
    end
    issue_q             <= issue_payload;
    issue_operand_idx_q <= issue_operand_idx;
  end

  // The second operand joins the issued operation after its register, next to
  // the slot word that the ALU reads in the same cycle
  logic issue_uses_operand;

  assign issue_uses_operand = needs_operand(issue_q.kind, issue_q.op, issue_q.size);

  // An arm compares its expected value in data with the word from its slot or
  // from READ, which the ALU takes in data
  always_comb begin
    issue_o = issue_q;
    if (issue_q.kind == KIND_ARM) begin
      issue_o.compare = issue_q.data;
      if (issue_q.src == SRC_READ) begin
        issue_o.data = issue_operand;
      end
    end else if (issue_uses_operand) begin
      issue_o.compare = issue_operand;
    end else begin
      issue_o.compare = {{(DataWidth / 2) {1'b0}}, issue_q.data[DataWidth-1:DataWidth/2]};
    end
  end

  // Slots held by unissued entries
  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      entry_vec_t holders;
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        holders[i] = valid_q[i] & ~issued_q[i] & slot_valid_q[i] & (slot_q[i] == slot_idx_t'(s));
      end
      slot_held_o[s] = |holders;
    end
  end

  // An entry retires at its done, which comes at most once a cycle, and its
  // domain gets the entry back in ingress
  assign free_valid_o       = done_valid_i;
  assign free_domain_o      = req_q[done_entry_i].domain;

  assign alloc_ready_o      = alloc_ready;
  assign issue_valid_o      = issue_valid_q;
  assign slot_issue_valid_o = slot_issue;
  assign idle_o             = ~|valid_q;

  // Assertions
`ifndef SYNTHESIS
  logic                          lookup_entry_waiting;
  logic                          alloc_entry_waiting;
  logic                          arm_lookup_fit;
  trk_idx_t                      read_entry;
  logic                          issue_retry;
  logic                          issue_read;
  logic                          issue_arm_value;
  logic                          issue_refused;
  mon_handle_t [NumTrackers-1:0] entry_handle;

  if (HandleWidth > ArgWidth) begin : g_handle_check
    $error("a monitor handle must fit in the arg field");
  end

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      entry_handle[i] = mon_handle_t'(req_q[i].arg[HandleWidth-1:0]);
    end
  end

  asu_tracker_check #(
      .OperandDepth(OperandDepth)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_q),
      .head_i         (head_q),
      .tail_i         (tail_q),
      .issued_i       (issued_q),
      .slot_valid_i   (slot_valid_q),
      .mon_ok_i       (mon_ok_q),
      .operand_i      (operand_vec),
      .slot_i         (slot_q),
      .next_i         (next_q),
      .line_i         (entry_line),
      .handle_i       (entry_handle),
      .operand_index_i(operand_idx_q),
      .operand_valid_i(operand_valid),
      .allocate_i     (alloc_vec),
      .done_i         (done_vec),
      .issue_request_i(issue_request),
      .issue_grant_i  (issue_grant),
      .handoff_i      (handoff),
      .successor_i    (successor),
      .issue_line_i   (issue_q.line),
      .slot_ready_i   (slot_ready_i),
      .slot_word_i    (slot_word_i),
      .slot_issue_i   (slot_issue_valid_o),
      .issue_slot_i   (issue_o.slot),
      .issue_word_i   (issue_o.word)
  );

  assign lookup_entry_waiting = valid_q[lookup_entry_o] & head_q[lookup_entry_o] &
                                ~slot_valid_q[lookup_entry_o] & reserved_q[lookup_entry_o];
  assign alloc_entry_waiting = valid_q[lookup_entry_o] & head_q[lookup_entry_o] &
                               reserved_q[lookup_entry_o] & arm_vec[lookup_entry_o] &
                               ~mon_ok_q[lookup_entry_o] & ~refused_q[lookup_entry_o];
  assign arm_lookup_fit = arm_vec[lookup_entry_o] & mon_ok_q[lookup_entry_o] &
                          ~reading_q[lookup_entry_o] & ~value_q[lookup_entry_o];
  assign read_entry = trk_idx_t'(home_rsp_i.id);
  assign issue_retry = issue_valid_o && issue_o.src == SRC_RETRY;
  assign issue_read = issue_valid_o && issue_o.src == SRC_READ;
  assign issue_arm_value = issue_valid_o && issue_o.kind == KIND_ARM && issue_o.src != SRC_RETRY;
  assign issue_refused = issue_o.kind == KIND_ARM && refused_q[issue_o.entry] &&
                         !mon_ok_q[issue_o.entry];

  `ASU_ASSERT_KNOWN(AllocReadyKnown_A, alloc_ready_o)
  `ASU_ASSERT_KNOWN(LookupValidKnown_A, lookup_valid_o)
  `ASU_ASSERT_KNOWN(IssueValidKnown_A, issue_valid_o)
  `ASU_ASSERT_KNOWN(SlotHeldKnown_A, slot_held_o)
  `ASU_ASSERT_KNOWN(IdleKnown_A, idle_o)
  `ASU_ASSERT_KNOWN(MonAllocValidKnown_A, mon_alloc_valid_o)
  `ASU_ASSERT_KNOWN(SlotIssueValidKnown_A, slot_issue_valid_o)
  `ASU_ASSERT(MonAllocKnown_A, mon_alloc_valid_o |-> !$isunknown(mon_alloc_o))
  `ASU_ASSERT(IssueKnown_A, issue_valid_o |-> !$isunknown(issue_o))
  `ASU_ASSERT(LookupKnown_A, lookup_valid_o |-> !$isunknown({lookup_line_o, lookup_word_o,
                                                             lookup_entry_o}))

  `ASU_ASSERT_HANDSHAKE(AllocHandshake_A, alloc_valid_i, alloc_ready_o, alloc_req_i)

  // Chains
  `ASU_ASSERT(HandoffToValid_A, handoff |-> valid_q[successor] && !head_q[successor])
  `ASU_ASSERT_NEVER(IssuedHoldsSlot_A, |(valid_q & issued_q & ~slot_valid_q & ~free_issue))
  `ASU_ASSERT_NEVER(FreeIssueHoldsNoSlot_A, |(valid_q & issued_q & slot_valid_q & free_issue))

  // Issue
  `ASU_ASSERT(IssueEntryIssued_A,
              issue_valid_o |-> valid_q[issue_o.entry] && issued_q[issue_o.entry])
  `ASU_ASSERT_NEVER(ReservedNotHead_A, |(reserved_q & ~(valid_q & head_q)))

  // Lookup and slot state
  `ASU_ASSERT(LookupFromHead_A, lookup_valid_o |-> lookup_entry_waiting)
  `ASU_ASSERT_NEVER(ClearOfReadySlot_A, |(slot_clear_i & slot_ready_i))

  // Arms: one allocation each, the monitor pending before READ and before the
  // value is read, one READ each, and READ_DATA only for an entry that sent READ
  `ASU_ASSERT(AllocFromArmHead_A, mon_alloc_valid_o |-> alloc_entry_waiting)
  `ASU_ASSERT(ArmLookupAllocated_A, lookup_valid_o && lookup_arm_o |-> arm_lookup_fit)
  `ASU_ASSERT_NEVER(ReadWithoutArm_A, lookup_read_i && !(lookup_valid_o && lookup_arm_o))
  `ASU_ASSERT_NEVER(ReadAndAck_A, lookup_read_i && lookup_ack_i)
  `ASU_ASSERT(ReadDataExpected_A, read_data |-> valid_q[read_entry] && reading_q[read_entry])
  `ASU_ASSERT(ArmIssueAllocated_A, issue_arm_value |-> mon_ok_q[issue_o.entry])
  `ASU_ASSERT(RetryOnlyRefused_A, issue_retry |-> issue_refused)
  `ASU_ASSERT(ReadIssueHasValue_A,
              issue_read |-> issue_o.kind == KIND_ARM && value_q[issue_o.entry])
  `ASU_ASSERT_NEVER(AtomicArmState_A,
                    |(valid_q & ~arm_vec & (mon_ok_q | refused_q | reading_q | value_q)))
  `ASU_ASSERT_NEVER(
      ArmStateExclusive_A,
      |(mon_ok_q & refused_q) || |(reading_q & value_q) || |((reading_q | value_q) & ~mon_ok_q))

  // Allocation and done
  `ASU_ASSERT(DoneIssued_A, done_valid_i |-> valid_q[done_entry_i] && issued_q[done_entry_i])

  // Domains. We keep a copy of each entry's domain from the request port,
  // apart from the entry payload, and check every free and every monitor
  // allocation against it.
  domain_t [NumTrackers-1:0] alloc_domain_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (alloc_vec[i]) begin
        alloc_domain_q[i] <= alloc_req_i.domain;
      end
    end
  end

  `ASU_ASSERT(FreeOfValidEntry_A, free_valid_o |-> valid_q[done_entry_i])
  `ASU_ASSERT(FreeDomain_A, free_valid_o |-> free_domain_o == alloc_domain_q[done_entry_i])
  `ASU_ASSERT(MonAllocDomain_A,
              mon_alloc_valid_o |-> mon_alloc_o.domain == alloc_domain_q[lookup_entry_o])
  `ASU_ASSERT_KNOWN(FreeValidKnown_A, free_valid_o)
  `ASU_ASSERT(FreeDomainKnown_A, free_valid_o |-> !$isunknown(free_domain_o))

  `ASU_COVER(FreeOtherDomain_C, free_valid_o && free_domain_o != '0)
  `ASU_COVER(FreeAndAllocOtherDomain_C,
             free_valid_o && alloc_fire && free_domain_o != alloc_req_i.domain)

  `ASU_COVER(HandoffSeen_C, handoff && slot_valid_d[successor])
  `ASU_COVER(AllocBehindIssued_C, alloc_fire && pred_found && pred_issued)
  `ASU_COVER(AllocOnFreedTail_C, alloc_fire && |(done_vec & valid_q & tail_q))
  `ASU_COVER(LookupNack_C, lookup_valid_o && !lookup_ack_i)
  `ASU_COVER(ArmRefused_C, mon_alloc_valid_o && !mon_alloc_ok_i)
  `ASU_COVER(ArmRead_C, lookup_read)
  `ASU_COVER(ArmOnSlot_C, slot_issue_valid_o && issue_o.kind == KIND_ARM)
  `ASU_COVER(ArmInheritsSlot_C, mon_alloc_valid_o && slot_valid_q[lookup_entry_o])
  `ASU_COVER(OperandTableFull_C, alloc_valid_i && alloc_ready_q && !alloc_ready)
`endif

endmodule
