// Request tracker of the far-atomic path. Every accepted request takes an entry,
// and requests to one line are linked into a chain in arrival order. The head of a
// chain reserves a response place, looks up a slot in asu_own and issues to the ALU
// once the slot is ready. Its successor takes the slot over without a lookup.
// A monitor arm at the head first allocates its monitor through the lookup stage,
// then reads its word from a slot it owns or through a home READ, and goes to the
// ALU for the compare.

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

    output logic idle_o
);

  localparam int unsigned CreditWidth = $clog2(AluRspDepth + 1);

  // A head without a reservation may look up only while two credits are left,
  // so that an issue in the same cycle still finds one.
  localparam int unsigned LookupCreditMin = 2;

  localparam int unsigned HandleWidth = $bits(mon_handle_t);

  // Compare values of 64-bit CAS and the words that arms read from the home
  localparam int unsigned OperandDepth = 8;
  localparam int unsigned OperandIdxWidth = $clog2(OperandDepth);

  typedef logic [NumTrackers-1:0] entry_vec_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [OperandDepth-1:0] operand_vec_t;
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
  } entry_t;

  function automatic logic needs_operand(input trk_kind_e kind, input alu_op_e op,
                                         input size_e size);
    return (kind == KIND_ARM) || (op == ALU_CAS && size == SIZE_64);
  endfunction

  function automatic trk_idx_t entry_index(input entry_vec_t onehot);
    trk_idx_t index;
    for (int unsigned k = 0; k < TrackerIdxWidth; k++) begin
      entry_vec_t with_bit;
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        with_bit[i] = onehot[i] & i[k];
      end
      index[k] = |with_bit;
    end
    return index;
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

  credit_t                        credits_q;
  credit_t                        credits_d;

  // Output registers
  logic                           alloc_ready_q;
  logic                           lookup_valid_q;
  logic                           lookup_alloc_q;
  logic                           lookup_arm_q;
  line_t                          lookup_line_q;
  word_idx_t                      lookup_word_q;
  trk_idx_t                       lookup_entry_q;
  source_t                        lookup_source_q;
  tag_t                           lookup_tag_q;
  arg_t                           lookup_timeout_q;
  logic                           issue_valid_q;
  alu_issue_t                     issue_q;

  // Allocation
  entry_vec_t                     free_first;
  entry_vec_t                     alloc_vec;
  trk_idx_t                       alloc_index;
  logic                           alloc_ready;
  logic                           alloc_fire;

  asu_tracker_pick #(
      .Width(NumTrackers)
  ) u_alloc_pick (
      .request_i(~valid_q),
      .grant_o  (free_first)
  );

  // Operand table. While it is full, every request waits at the port, even
  // one that needs no operand. Ready then comes straight from registers and
  // not from the decode of the request, which ingress forms in the same cycle.
  operand_vec_t                    operand_valid_q;
  operand_vec_t                    operand_valid_d;
  logic                            operand_room_q;
  data_t        [OperandDepth-1:0] operand_q;
  operand_vec_t                    operand_pick;
  operand_idx_t                    operand_pick_index;
  logic                            alloc_needs_operand;
  logic                            operand_take;
  data_t                           alloc_operand;

  asu_tracker_pick #(
      .Width(OperandDepth)
  ) u_operand_pick (
      .request_i(~operand_valid_q),
      .grant_o  (operand_pick)
  );

  always_comb begin
    operand_pick_index = '0;
    for (int unsigned k = 0; k < OperandDepth; k++) begin
      if (operand_pick[k]) begin
        operand_pick_index = operand_pick_index | operand_idx_t'(k);
      end
    end
  end

  assign alloc_needs_operand = needs_operand(alloc_req_i.kind, alloc_req_i.op, alloc_req_i.size);
  assign alloc_ready = alloc_ready_q & operand_room_q;
  assign alloc_fire = alloc_valid_i & alloc_ready;
  assign alloc_vec = alloc_fire ? free_first : '0;
  assign alloc_index = entry_index(free_first);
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

  // Arms whose value is in data or that were refused a monitor issue without a slot
  assign free_issue = arm_vec & (value_q | refused_q);

  // Link behind the tail of the line
  entry_vec_t done_vec;
  entry_vec_t tail_match;
  logic       pred_found;
  logic       pred_issued;
  logic       pred_on_slot;
  slot_idx_t  pred_slot;
  word_idx_t  pred_word;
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

  asu_tracker_mux #(
      .Rows (NumTrackers),
      .Width($bits(pred_t))
  ) u_pred_mux (
      .select_i(tail_match),
      .rows_i  (pred_rows),
      .row_o   (pred)
  );

  assign pred_slot      = pred.slot;
  assign pred_word      = pred.word;

  // An issued entry keeps its slot until it is freed, because own gives a slot
  // up only after its write-back, which comes with the done.
  assign pred_found     = |tail_match;
  assign pred_issued    = |(tail_match & issued_q);
  assign pred_on_slot   = |(tail_match & issued_q & slot_valid_q);
  assign new_head       = ~pred_found | pred_issued;
  assign new_slot_valid = pred_on_slot & (pred_word == alloc_req_i.word);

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
                         (reserved_q | {NumTrackers{credits_q != '0}});

  asu_tracker_select #(
      .Width(NumTrackers)
  ) u_issue_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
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

  asu_tracker_mux #(
      .Rows (NumTrackers),
      .Width($bits(alu_issue_t))
  ) u_issue_mux (
      .select_i(issue_grant),
      .rows_i  (issue_rows),
      .row_o   (issue_payload)
  );

  operand_idx_t issue_operand_idx;
  operand_idx_t issue_operand_idx_q;

  asu_tracker_mux #(
      .Rows (NumTrackers),
      .Width(OperandIdxWidth)
  ) u_issue_operand_mux (
      .select_i(issue_grant),
      .rows_i  (operand_idx_q),
      .row_o   (issue_operand_idx)
  );

  // Lookup select
  entry_vec_t lookup_busy;
  entry_vec_t alloc_want;
  entry_vec_t lookup_want;
  entry_vec_t lookup_request;
  entry_vec_t lookup_grant;
  logic       lookup_any;
  logic       lookup_fresh;
  line_t      lookup_line;
  word_idx_t  lookup_word;
  logic       lookup_hit;
  logic       lookup_read;
  logic       alloc_taken;
  entry_vec_t lookup_vec;

  typedef struct packed {
    logic      alloc;
    logic      arm;
    line_t     line;
    word_idx_t word;
    source_t   source;
    tag_t      tag;
    arg_t      timeout;
  } lookup_t;

  lookup_t [NumTrackers-1:0] lookup_rows;
  lookup_t                   lookup_pick;

  // The entry on lookup_o is left out for a cycle, because its answer only lands
  // at the end of this one.
  assign lookup_busy = lookup_valid_q ? entry_vec_t'(1) << lookup_entry_q : '0;

  // The lookup stage also carries the monitor allocation of an arm head. An arm
  // looks its line up once the monitor is pending, and not again after READ.
  assign alloc_want = arm_vec & ~mon_ok_q & ~refused_q;
  assign lookup_want = ~slot_valid_q & ~(arm_vec & ~(mon_ok_q & ~reading_q & ~value_q));
  assign lookup_request = valid_q & head_q & (alloc_want | lookup_want) & ~lookup_busy &
                          (reserved_q | {NumTrackers{credits_q >= credit_t'(LookupCreditMin)}});

  asu_tracker_select #(
      .Width(NumTrackers)
  ) u_lookup_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(lookup_request),
      .grant_o  (lookup_grant),
      .valid_o  (lookup_any)
  );

  assign lookup_fresh = lookup_any & ~|(lookup_grant & reserved_q);
  assign lookup_hit   = lookup_valid_o & lookup_ack_i;
  assign lookup_read  = lookup_valid_o & lookup_read_i;
  assign alloc_taken  = mon_alloc_valid_o & mon_alloc_ok_i;
  assign lookup_vec   = lookup_valid_q ? entry_vec_t'(1) << lookup_entry_q : '0;

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      lookup_rows[i].alloc   = alloc_want[i];
      lookup_rows[i].arm     = arm_vec[i];
      lookup_rows[i].line    = req_q[i].line;
      lookup_rows[i].word    = req_q[i].word;
      lookup_rows[i].source  = req_q[i].source;
      lookup_rows[i].tag     = req_q[i].tag;
      lookup_rows[i].timeout = req_q[i].arg;
    end
  end

  asu_tracker_mux #(
      .Rows (NumTrackers),
      .Width($bits(lookup_t))
  ) u_lookup_mux (
      .select_i(lookup_grant),
      .rows_i  (lookup_rows),
      .row_o   (lookup_pick)
  );

  assign lookup_line = lookup_pick.line;
  assign lookup_word = lookup_pick.word;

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
  entry_vec_t   operand_vec;
  logic         done_operand;
  operand_idx_t done_operand_idx;

  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      operand_vec[i] = needs_operand(req_q[i].kind, req_q[i].op, req_q[i].size);
    end
  end

  assign done_operand     = |(done_vec & operand_vec);
  assign done_operand_idx = operand_idx_q[done_entry_i];

  always_comb begin
    operand_valid_d = operand_valid_q;
    if (done_operand) begin
      operand_valid_d[done_operand_idx] = 1'b0;
    end
    if (operand_take) begin
      operand_valid_d = operand_valid_d | operand_pick;
    end
  end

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
      if (lookup_hit && lookup_entry_q == trk_idx_t'(i)) begin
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
        slot_d[i]       = pred_slot;
        reserved_d[i]   = 1'b0;
        mon_ok_d[i]     = 1'b0;
        refused_d[i]    = 1'b0;
        reading_d[i]    = 1'b0;
        value_d[i]      = 1'b0;
      end
    end
  end

  // The three credit counts are formed ahead of the picks, which only select one.
  credit_t credits_kept;
  credit_t credits_less_one;
  credit_t credits_less_two;

  assign credits_kept     = credits_q + credit_t'(rsp_credit_i) + credit_t'(arm_credit_i);
  assign credits_less_one = credits_kept - credit_t'(1);
  assign credits_less_two = credits_kept - credit_t'(2);

  always_comb begin
    if (issue_fresh && lookup_fresh) begin
      credits_d = credits_less_two;
    end else if (issue_fresh || lookup_fresh) begin
      credits_d = credits_less_one;
    end else begin
      credits_d = credits_kept;
    end
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      issued_q        <= '0;
      slot_valid_q    <= '0;
      reserved_q      <= '0;
      operand_valid_q <= '0;
      mon_ok_q        <= '0;
      refused_q       <= '0;
      reading_q       <= '0;
      value_q         <= '0;
      credits_q       <= credit_t'(AluRspDepth);
      alloc_ready_q   <= 1'b0;
      operand_room_q  <= 1'b1;
      lookup_valid_q  <= 1'b0;
      issue_valid_q   <= 1'b0;
    end else begin
      valid_q         <= valid_d;
      head_q          <= head_d;
      tail_q          <= tail_d;
      issued_q        <= issued_d;
      slot_valid_q    <= slot_valid_d;
      reserved_q      <= reserved_d;
      operand_valid_q <= operand_valid_d;
      mon_ok_q        <= mon_ok_d;
      refused_q       <= refused_d;
      reading_q       <= reading_d;
      value_q         <= value_d;
      credits_q       <= credits_d;
      alloc_ready_q   <= ~&valid_d;
      operand_room_q  <= ~&operand_valid_d;
      lookup_valid_q  <= lookup_any;
      issue_valid_q   <= issue_any;
    end
  end

  // We load the issue and lookup payloads every cycle to save the enable
  // muxes. They are zero or stale while their valid is low. Once an arm has
  // its monitor, the timeout in arg is no longer needed and arg holds the
  // handle instead.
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
    lookup_alloc_q      <= lookup_pick.alloc;
    lookup_arm_q        <= lookup_pick.arm;
    lookup_line_q       <= lookup_line;
    lookup_word_q       <= lookup_word;
    lookup_entry_q      <= entry_index(lookup_grant);
    lookup_source_q     <= lookup_pick.source;
    lookup_tag_q        <= lookup_pick.tag;
    lookup_timeout_q    <= lookup_pick.timeout;
    issue_q             <= issue_payload;
    issue_operand_idx_q <= issue_operand_idx;
    for (int unsigned k = 0; k < OperandDepth; k++) begin
      if (operand_take && operand_pick[k]) begin
        operand_q[k] <= alloc_operand;
      end else if (read_data && read_operand_idx == operand_idx_t'(k)) begin
        operand_q[k] <= home_rsp_i.data;
      end
    end
  end

  // The second operand joins the issued operation after its register, next to
  // the slot word that the ALU reads in the same cycle
  logic issue_uses_operand;

  assign issue_uses_operand = needs_operand(issue_q.kind, issue_q.op, issue_q.size);

  // An arm compares its expected value in data with the word from its slot or
  // from READ, which the ALU takes in data
  data_t issue_operand;

  assign issue_operand = operand_q[issue_operand_idx_q];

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

  assign alloc_ready_o      = alloc_ready;
  assign lookup_valid_o     = lookup_valid_q & ~lookup_alloc_q;
  assign lookup_line_o      = lookup_line_q;
  assign lookup_word_o      = lookup_word_q;
  assign lookup_entry_o     = lookup_entry_q;
  assign lookup_arm_o       = lookup_arm_q;
  assign issue_valid_o      = issue_valid_q;
  assign slot_issue_valid_o = slot_issue;
  assign idle_o             = ~|valid_q;

  assign mon_alloc_valid_o  = lookup_valid_q & lookup_alloc_q;

  always_comb begin
    mon_alloc_o         = '0;
    mon_alloc_o.line    = lookup_line_q;
    mon_alloc_o.source  = lookup_source_q;
    mon_alloc_o.tag     = lookup_tag_q;
    mon_alloc_o.timeout = lookup_timeout_q;
  end

  // Assertions
`ifndef SYNTHESIS
  logic                          tail_conflict;
  logic      [NumOwnedLines-1:0] slot_shared;
  logic      [NumOwnedLines-1:0] slot_ready_past_q;
  word_idx_t [NumOwnedLines-1:0] slot_word_past_q;
  slot_idx_t                     issue_slot_past_q;
  logic                          issue_slot_fit;
  logic                          lookup_entry_waiting;
  logic                          alloc_entry_waiting;
  logic                          arm_lookup_fit;
  trk_idx_t                      read_entry;
  logic                          issue_retry;
  logic                          issue_read;
  logic                          issue_arm_value;
  logic                          issue_refused;
  logic                          slot_issue_past_q;
  logic                          handle_conflict;
  logic                          operand_conflict;

  if (HandleWidth > ArgWidth) begin : g_handle_check
    $error("a monitor handle must fit in the arg field");
  end

  always_comb begin
    tail_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_q[i] && tail_q[i] && valid_q[j] && tail_q[j] &&
            req_q[i].line == req_q[j].line) begin
          tail_conflict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [NumOwnedLines-1:0] seen;
    seen        = '0;
    slot_shared = '0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_q[i] && !issued_q[i] && slot_valid_q[i]) begin
        slot_shared[slot_q[i]] = slot_shared[slot_q[i]] | seen[slot_q[i]];
        seen[slot_q[i]]        = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_ready_past_q <= slot_ready_i;
    slot_word_past_q  <= slot_word_i;
    issue_slot_past_q <= issue_o.slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_issue_past_q <= 1'b0;
    end else begin
      slot_issue_past_q <= slot_issue_valid_o;
    end
  end

  assign issue_slot_fit = slot_ready_past_q[issue_o.slot] &
                          (slot_word_past_q[issue_o.slot] == issue_o.word);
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

  // Two entries never hold one operand or one monitor
  always_comb begin
    operand_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_q[i] && operand_vec[i] && !operand_valid_q[operand_idx_q[i]]) begin
        operand_conflict = 1'b1;
      end
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_q[i] && operand_vec[i] && valid_q[j] && operand_vec[j] &&
            operand_idx_q[i] == operand_idx_q[j]) begin
          operand_conflict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    handle_conflict = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      for (int unsigned j = i + 1; j < NumTrackers; j++) begin
        if (valid_q[i] && mon_ok_q[i] && valid_q[j] && mon_ok_q[j] &&
            req_q[i].arg[HandleWidth-1:0] == req_q[j].arg[HandleWidth-1:0]) begin
          handle_conflict = 1'b1;
        end
      end
    end
  end

  `ASU_ASSERT_KNOWN(AllocReadyKnown, alloc_ready_o)
  `ASU_ASSERT_KNOWN(LookupValidKnown, lookup_valid_o)
  `ASU_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)
  `ASU_ASSERT_KNOWN(SlotHeldKnown, slot_held_o)
  `ASU_ASSERT_KNOWN(IdleKnown, idle_o)
  `ASU_ASSERT_KNOWN(MonAllocValidKnown, mon_alloc_valid_o)
  `ASU_ASSERT_KNOWN(SlotIssueValidKnown, slot_issue_valid_o)
  `ASU_ASSERT(MonAllocKnown, mon_alloc_valid_o |-> !$isunknown(mon_alloc_o))
  `ASU_ASSERT(IssueKnown, issue_valid_o |-> !$isunknown(issue_o))
  `ASU_ASSERT(LookupKnown, lookup_valid_o |-> !$isunknown({lookup_line_o, lookup_word_o,
                                                           lookup_entry_o}))

  `ASU_ASSERT_HANDSHAKE(AllocHandshake, alloc_valid_i, alloc_ready_o, alloc_req_i)

  // Chains
  `ASU_ASSERT_NEVER(TailPerLine, tail_conflict)
  `ASU_ASSERT_NEVER(SlotSharedByHeads, |slot_shared)
  `ASU_ASSERT(HandoffToValid, handoff |-> valid_q[successor] && !head_q[successor])
  `ASU_ASSERT_NEVER(IssuedHoldsSlot, |(valid_q & issued_q & ~slot_valid_q & ~free_issue))
  `ASU_ASSERT_NEVER(FreeIssueHoldsNoSlot, |(valid_q & issued_q & slot_valid_q & free_issue))

  // Issue
  `ASU_ASSERT(IssueSlotReady, slot_issue_valid_o |-> issue_slot_fit)
  `ASU_ASSERT(IssueEntryIssued, issue_valid_o |-> valid_q[issue_o.entry] && issued_q[issue_o.entry])
  `ASU_ASSERT(IssueSlotSpacing,
              slot_issue_valid_o && slot_issue_past_q |-> issue_o.slot != issue_slot_past_q)
  `ASU_ASSERT_NEVER(IssueWithoutCredit, issue_fresh && credits_q == '0)

  // Credits
  `ASU_ASSERT(CreditsBounded, credits_q <= credit_t'(AluRspDepth))
  `ASU_ASSERT(CreditsCovered, $countones(reserved_q) + int'(credits_q) <= int'(AluRspDepth))
  `ASU_ASSERT_NEVER(CreditsUnderflow,
                    int'(credits_q) + int'(rsp_credit_i) < int'(issue_fresh) + int'(lookup_fresh))
  `ASU_ASSERT_NEVER(ReservedNotHead, |(reserved_q & ~(valid_q & head_q)))

  // Lookup and slot state
  `ASU_ASSERT(LookupFromHead, lookup_valid_o |-> lookup_entry_waiting)
  `ASU_ASSERT_NEVER(ClearOfReadySlot, |(slot_clear_i & slot_ready_i))

  // Arms: one allocation each, the monitor pending before READ and before the
  // value is read, one READ each, and READ_DATA only for an entry that sent READ
  `ASU_ASSERT(AllocFromArmHead, mon_alloc_valid_o |-> alloc_entry_waiting)
  `ASU_ASSERT(ArmLookupAllocated, lookup_valid_o && lookup_arm_o |-> arm_lookup_fit)
  `ASU_ASSERT_NEVER(ReadWithoutArm, lookup_read_i && !(lookup_valid_o && lookup_arm_o))
  `ASU_ASSERT_NEVER(ReadAndAck, lookup_read_i && lookup_ack_i)
  `ASU_ASSERT(ReadDataExpected, read_data |-> valid_q[read_entry] && reading_q[read_entry])
  `ASU_ASSERT(ArmIssueAllocated, issue_arm_value |-> mon_ok_q[issue_o.entry])
  `ASU_ASSERT(RetryOnlyRefused, issue_retry |-> issue_refused)
  `ASU_ASSERT(ReadIssueHasValue, issue_read |-> issue_o.kind == KIND_ARM && value_q[issue_o.entry])
  `ASU_ASSERT_NEVER(AtomicArmState,
                    |(valid_q & ~arm_vec & (mon_ok_q | refused_q | reading_q | value_q)))
  `ASU_ASSERT_NEVER(
      ArmStateExclusive,
      |(mon_ok_q & refused_q) || |(reading_q & value_q) || |((reading_q | value_q) & ~mon_ok_q))
  `ASU_ASSERT_NEVER(HandleUnique, handle_conflict)
  `ASU_ASSERT(OperandFreedValid, done_operand |-> operand_valid_q[done_operand_idx])
  `ASU_ASSERT(OperandTakenFree, operand_take |-> operand_pick != '0)
  `ASU_ASSERT(OperandRoomExact, operand_room_q == ~&operand_valid_q)
  `ASU_ASSERT_NEVER(OperandShared, operand_conflict)

  // Allocation and done
  `ASU_ASSERT(DoneIssued, done_valid_i |-> valid_q[done_entry_i] && issued_q[done_entry_i])
  `ASU_ASSERT(ReadyMeansFree, alloc_ready_o |-> free_first != '0)

  `ASU_COVER(HandoffSeen, handoff && slot_valid_d[successor])
  `ASU_COVER(AllocBehindIssued, alloc_fire && pred_found && pred_issued)
  `ASU_COVER(AllocOnFreedTail, alloc_fire && |(done_vec & valid_q & tail_q))
  `ASU_COVER(LookupNack, lookup_valid_o && !lookup_ack_i)
  `ASU_COVER(CreditsEmpty, credits_q == '0)
  `ASU_COVER(ArmRefused, mon_alloc_valid_o && !mon_alloc_ok_i)
  `ASU_COVER(ArmRead, lookup_read)
  `ASU_COVER(ArmOnSlot, slot_issue_valid_o && issue_o.kind == KIND_ARM)
  `ASU_COVER(ArmInheritsSlot, mon_alloc_valid_o && slot_valid_q[lookup_entry_o])
  `ASU_COVER(OperandTableFull, alloc_valid_i && alloc_ready_q && !alloc_ready)

  // Arrival order. Row i marks the entries that were already in the table
  // when entry i was allocated.
  entry_vec_t [NumTrackers-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        if (alloc_vec[i]) begin
          older_q[i] <= valid_q & ~done_vec;
        end else begin
          older_q[i] <= older_q[i] & ~alloc_vec;
        end
      end
    end
  end

  logic       issue_overtakes;
  logic       retire_overtakes;
  logic       head_conflict;
  logic       chain_broken;
  logic       slot_two_lines;
  entry_vec_t linked;

  always_comb begin
    issue_overtakes  = 1'b0;
    retire_overtakes = 1'b0;
    head_conflict    = 1'b0;
    chain_broken     = 1'b0;
    slot_two_lines   = 1'b0;
    linked           = '0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (valid_q[i] && !tail_q[i]) begin
        linked[next_q[i]] = 1'b1;
        if (!valid_q[next_q[i]] || req_q[next_q[i]].line != req_q[i].line ||
            !older_q[next_q[i]][i]) begin
          chain_broken = 1'b1;
        end
      end
      for (int unsigned j = 0; j < NumTrackers; j++) begin
        if (valid_q[i] && valid_q[j] && req_q[i].line == req_q[j].line) begin
          if (issue_grant[i] && older_q[i][j] && !issued_q[j]) begin
            issue_overtakes = 1'b1;
          end
          if (done_vec[i] && older_q[i][j]) begin
            retire_overtakes = 1'b1;
          end
          if (i < j && head_q[i] && head_q[j]) begin
            head_conflict = 1'b1;
          end
        end
        if (valid_q[i] && valid_q[j] && slot_valid_q[i] && slot_valid_q[j] &&
            slot_q[i] == slot_q[j] && req_q[i].line != req_q[j].line) begin
          slot_two_lines = 1'b1;
        end
      end
    end
  end

  // Cycles that each head has asked for issue without a grant. The round robin
  // grants in rising entry order from its pointer, so a waiting head sees at
  // most one grant to every other entry.
  localparam int unsigned IssueWaitBound = NumTrackers - 1;

  logic [TrackerIdxWidth:0] issue_wait_q    [NumTrackers];
  logic                     issue_wait_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        issue_wait_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumTrackers; i++) begin
        if (issue_request[i] && !issue_grant[i]) begin
          issue_wait_q[i] <= issue_wait_q[i] + 1'b1;
        end else begin
          issue_wait_q[i] <= '0;
        end
      end
    end
  end

  always_comb begin
    issue_wait_over = 1'b0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (issue_request[i] && 32'(issue_wait_q[i]) > IssueWaitBound) begin
        issue_wait_over = 1'b1;
      end
    end
  end

  // Order, once, chains and progress
  `ASU_ASSERT_NEVER(IssueInArrivalOrder, issue_overtakes)
  `ASU_ASSERT_NEVER(RetireInArrivalOrder, retire_overtakes)
  `ASU_ASSERT_NEVER(IssueOnce, |(issue_grant & issued_q))
  `ASU_ASSERT_NEVER(HeadPerLine, head_conflict)
  `ASU_ASSERT_NEVER(ChainLinked, chain_broken)
  `ASU_ASSERT_NEVER(WaiterLinked, |(valid_q & ~head_q & ~issued_q & ~linked))
  `ASU_ASSERT_NEVER(HeadNotIssued, |(valid_q & head_q & issued_q))
  `ASU_ASSERT_NEVER(SlotOneLine, slot_two_lines)
  `ASU_ASSERT(HandoffSameLine, handoff |-> req_q[successor].line == issue_q.line)
  `ASU_ASSERT_NEVER(IssueWaitBounded, issue_wait_over)
`endif

endmodule
