// Home agent of the atomic path. Each slot holds one line owned from the home together with
// the one word in use, and we answer a tracker lookup in the cycle it arrives. A miss takes a
// free slot or evicts an idle one and sends ACQUIRE, and every line given back leaves through
// asu_own_release. A monitor arm never allocates a slot and reads a word that no slot holds
// with a home READ.

`include "asu_assert.svh"

module asu_own
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup from the tracker
    input  logic      lookup_valid_i,
    input  line_t     lookup_line_i,
    input  word_idx_t lookup_word_i,
    input  trk_idx_t  lookup_entry_i,
    input  logic      lookup_arm_i,
    output logic      lookup_ack_o,
    output slot_idx_t lookup_slot_o,
    output logic      lookup_read_o,

    // Slot state
    output logic      [NumOwnedLines-1:0] slot_ready_o,
    output word_idx_t [NumOwnedLines-1:0] slot_word_o,
    output data_t     [NumOwnedLines-1:0] slot_data_o,
    output logic      [NumOwnedLines-1:0] slot_clear_o,
    input  logic      [NumOwnedLines-1:0] slot_held_i,

    // Issue and write-back
    input logic      issue_valid_i,
    input slot_idx_t issue_slot_i,
    input logic      wb_valid_i,
    input slot_idx_t wb_slot_i,
    input data_t     wb_data_i,

    // Home port
    output logic      home_req_valid_o,
    input  logic      home_req_ready_i,
    output home_req_t home_req_o,
    output logic      home_rel_valid_o,
    input  logic      home_rel_ready_i,
    output home_rel_t home_rel_o,
    input  logic      home_rsp_valid_i,
    output logic      home_rsp_ready_o,
    input  home_rsp_t home_rsp_i,

    // Flush and idle
    input  logic flush_i,
    output logic flush_busy_o,
    output logic idle_o
);

  localparam int unsigned InflightWidth = 2;

  typedef logic [NumOwnedLines-1:0] slot_vec_t;
  typedef logic [InflightWidth-1:0] inflight_t;

  typedef enum logic [1:0] {
    SLOT_FREE      = 2'd0,
    SLOT_ACQUIRING = 2'd1,
    SLOT_OWNED     = 2'd2
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    word_idx_t   word;
    word_idx_t   target;
    logic        recall;
    logic        forced;
    logic        switching;
    logic        first_done;
    logic        acquire_sent;
    logic        release_wait;
    inflight_t   inflight;
  } slot_ctrl_t;

  function automatic slot_vec_t lowest_one(slot_vec_t request);
    return request & (~request + slot_vec_t'(1));
  endfunction

  // Round robin, starting after the last slot served
  function automatic slot_vec_t pick_after(slot_vec_t request, slot_idx_t last);
    slot_vec_t upper;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      upper[s] = request[s] && (slot_idx_t'(s) > last);
    end
    return (upper != '0) ? lowest_one(upper) : lowest_one(request);
  endfunction

  // Registers
  slot_ctrl_t [NumOwnedLines-1:0] ctrl_q;
  slot_ctrl_t [NumOwnedLines-1:0] ctrl_d;
  line_t      [NumOwnedLines-1:0] line_q;
  line_t      [NumOwnedLines-1:0] line_d;
  data_t      [NumOwnedLines-1:0] data_q;
  data_t      [NumOwnedLines-1:0] data_d;
  logic                           active_q;
  logic                           flush_q;
  logic                           flush_d;
  logic                           req_valid_q;
  logic                           req_valid_d;
  home_req_t                      req_q;
  home_req_t                      req_d;
  slot_idx_t                      acquire_last_q;
  slot_idx_t                      acquire_last_d;
  slot_idx_t                      give_up_last_q;
  slot_idx_t                      give_up_last_d;

  // Slot status
  slot_vec_t                      in_use;
  slot_vec_t                      owned;
  slot_vec_t                      acquiring;
  slot_vec_t                      issue_hit;
  slot_vec_t                      wb_hit;
  slot_vec_t                      grant_hit;
  slot_vec_t                      quiet;
  slot_vec_t                      blocked;
  slot_vec_t                      release_due;
  slot_vec_t                      pending_recall;
  slot_vec_t                      pending_forced;
  slot_vec_t                      switch_only;
  slot_vec_t                      evictable;
  slot_vec_t                      give_up_ok;
  slot_vec_t                      acquire_ready;
  slot_vec_t                      lookup_hit;
  slot_vec_t                      recall_hit;
  slot_vec_t                      accept_hit;

  // Lookup
  logic                           lookup_take;
  logic                           atomic_take;
  logic                           arm_take;
  logic                           arm_word_hit;
  logic                           arm_drop;
  logic                           load_read;
  slot_vec_t                      word_match;
  slot_vec_t                      drop_vec;
  logic                           hit_any;
  logic                           hit_refused;
  logic                           free_any;
  logic                           evict_any;
  logic                           ack_hit;
  logic                           alloc_free;
  logic                           alloc_evict;
  logic                           force_mark;
  slot_vec_t                      free_sel;
  slot_vec_t                      alloc_vec;
  slot_vec_t                      ack_vec;
  slot_vec_t                      evict_vec;
  slot_vec_t                      force_vec;
  slot_vec_t                      lru_touch;
  slot_vec_t                      lru_oldest;
  slot_vec_t                      lrg_oldest;

  // Give-up
  slot_vec_t                      give_up_sel;
  logic                           give_up_any;
  slot_idx_t                      give_up_idx;
  slot_idx_t                      evict_idx;
  home_rel_t                      give_up_message;
  home_rel_t                      evict_message;

  // Home responses
  logic                           rsp_take;
  logic                           grant_valid;
  logic                           recall_valid;
  slot_idx_t                      grant_slot;
  slot_vec_t                      recall_keep;
  logic                           stale_valid;

  // Request channel
  logic                           req_free;
  slot_vec_t                      acquire_sel;
  slot_idx_t                      acquire_idx;
  logic                           load_queued;
  logic                           load_direct;
  slot_vec_t                      acquire_vec;

  // Release channel
  logic                           space_one;
  logic                           space_two;
  logic                           query_match;
  logic                           accept_valid;
  line_t                          accept_line;
  logic                           release_empty;

  // Per-slot status
  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      in_use[s] = ctrl_q[s].state != SLOT_FREE;
      owned[s] = ctrl_q[s].state == SLOT_OWNED;
      acquiring[s] = ctrl_q[s].state == SLOT_ACQUIRING;
      issue_hit[s] = issue_valid_i && (issue_slot_i == slot_idx_t'(s));
      wb_hit[s] = wb_valid_i && (wb_slot_i == slot_idx_t'(s));
      grant_hit[s] = grant_valid && (grant_slot == slot_idx_t'(s));
      quiet[s] = (ctrl_q[s].inflight == '0) && !issue_hit[s];
      pending_recall[s] = ctrl_q[s].recall;
      pending_forced[s] = ctrl_q[s].forced;
      release_due[s] = ctrl_q[s].recall || ctrl_q[s].forced || flush_q;
      blocked[s] = ctrl_q[s].switching || (ctrl_q[s].first_done && release_due[s]);
      switch_only[s] = ctrl_q[s].switching && !release_due[s];
      lookup_hit[s] = in_use[s] && (line_q[s] == lookup_line_i);
      word_match[s] = (ctrl_q[s].word == lookup_word_i) && !ctrl_q[s].switching;
      recall_hit[s] = in_use[s] && (line_q[s] == home_rsp_i.line);
      accept_hit[s] = accept_valid && (line_q[s] == accept_line);
      acquire_ready[s] = acquiring[s] && !ctrl_q[s].acquire_sent && !ctrl_q[s].release_wait;

      // A slot met by a recall in this cycle stays, so the recall is answered with data
      evictable[s] = owned[s] && !slot_held_i[s] && quiet[s] && !ctrl_q[s].recall &&
                     !ctrl_q[s].forced && !ctrl_q[s].switching && !(recall_valid && recall_hit[s]);

      // Recalls, forced releases, word switches and flushes wait for every write-back. A slot
      // whose holder has not yet used its grant keeps it, unless nobody holds it.
      give_up_ok[s] = owned[s] && quiet[s] && space_two &&
                      (release_due[s] || ctrl_q[s].switching) &&
                      (ctrl_q[s].first_done || ctrl_q[s].switching || !slot_held_i[s]);
    end
  end

  // Give-up of one slot per cycle
  assign give_up_sel = pick_after(give_up_ok, give_up_last_q);
  assign give_up_any = give_up_ok != '0;

  asu_onehot_index #(
      .Width(NumOwnedLines)
  ) u_give_up_index (
      .onehot_i(give_up_sel),
      .index_o (give_up_idx)
  );

  always_comb begin
    give_up_message          = '0;
    give_up_message.kind     = ctrl_q[give_up_idx].recall ? HREL_RECALL_ACK : HREL_RELEASE;
    give_up_message.line     = line_q[give_up_idx];
    give_up_message.word     = ctrl_q[give_up_idx].word;
    give_up_message.has_data = 1'b1;
    give_up_message.data     = data_q[give_up_idx];
  end

  // Lookup
  assign lookup_take = lookup_valid_i && active_q && !flush_busy_o;
  assign hit_any = lookup_hit != '0;
  assign hit_refused = (lookup_hit & (pending_recall | pending_forced | give_up_sel)) != '0;
  assign free_sel = lowest_one(~in_use);
  assign free_any = free_sel != '0;
  assign evict_any = evictable != '0;

  // An arm takes a slot only when it holds the arm's word. A slot of its line
  // that holds another word is given up as a forced release once it is quiet,
  // and an arm whose line is not held reads the word.
  assign atomic_take = lookup_take && !lookup_arm_i;
  assign arm_take = lookup_take && lookup_arm_i;
  assign arm_word_hit = (lookup_hit & word_match) != '0;

  assign ack_hit = lookup_take && hit_any && !hit_refused && (!lookup_arm_i || arm_word_hit);
  assign alloc_free = atomic_take && !hit_any && free_any;
  assign alloc_evict = atomic_take && !hit_any && !free_any && evict_any && space_one;
  assign force_mark = atomic_take && !hit_any && !free_any && !evict_any;
  assign arm_drop = arm_take && hit_any && !hit_refused && !arm_word_hit;
  assign load_read = arm_take && !hit_any && req_free && (acquire_ready == '0) && !query_match;

  assign evict_vec = alloc_evict ? lru_oldest : '0;
  assign alloc_vec = alloc_free ? free_sel : evict_vec;
  assign ack_vec = ack_hit ? lookup_hit : alloc_vec;
  assign force_vec = force_mark ? lrg_oldest : '0;
  assign drop_vec = arm_drop ? (lookup_hit & owned) : '0;

  assign lookup_ack_o = ack_hit || alloc_free || alloc_evict;
  assign lookup_read_o = load_read;

  asu_onehot_index #(
      .Width(NumOwnedLines)
  ) u_lookup_index (
      .onehot_i(ack_vec),
      .index_o (lookup_slot_o)
  );

  asu_onehot_index #(
      .Width(NumOwnedLines)
  ) u_evict_index (
      .onehot_i(lru_oldest),
      .index_o (evict_idx)
  );

  always_comb begin
    evict_message          = '0;
    evict_message.kind     = HREL_RELEASE;
    evict_message.line     = line_q[evict_idx];
    evict_message.word     = ctrl_q[evict_idx].word;
    evict_message.has_data = 1'b1;
    evict_message.data     = data_q[evict_idx];
  end

  // Use and grant order
  assign lru_touch = ack_vec | issue_hit;

  asu_own_age #(
      .NumEntries(NumOwnedLines)
  ) u_lru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .touch_i    (lru_touch),
      .candidate_i(evictable),
      .oldest_o   (lru_oldest)
  );

  asu_own_age #(
      .NumEntries(NumOwnedLines)
  ) u_lrg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .touch_i    (grant_hit),
      .candidate_i(owned),
      .oldest_o   (lrg_oldest)
  );

  // Home responses
  assign rsp_take = home_rsp_valid_i && active_q;
  assign grant_valid = rsp_take && (home_rsp_i.kind == HRSP_GRANT);
  assign recall_valid = rsp_take && (home_rsp_i.kind == HRSP_RECALL);
  assign grant_slot = home_rsp_i.id[SlotIdxWidth-1:0];

  // A recall that meets its slot while that slot hands the line back crossed the release
  assign recall_keep = recall_hit & owned & ~give_up_sel;
  assign stale_valid = recall_valid && (recall_keep == '0);

  // Request channel
  assign req_free = !req_valid_q || home_req_ready_i;
  assign acquire_sel = pick_after(acquire_ready, acquire_last_q);
  assign load_queued = req_free && (acquire_ready != '0);
  assign load_direct = req_free && (acquire_ready == '0) && (alloc_free || alloc_evict) &&
      !query_match;
  assign acquire_vec = load_queued ? acquire_sel : (load_direct ? alloc_vec : '0);

  asu_onehot_index #(
      .Width(NumOwnedLines)
  ) u_acquire_index (
      .onehot_i(acquire_sel),
      .index_o (acquire_idx)
  );

  always_comb begin
    req_valid_d    = req_valid_q && !home_req_ready_i;
    req_d          = req_q;
    acquire_last_d = acquire_last_q;
    if (load_queued) begin
      req_valid_d    = 1'b1;
      req_d          = '0;
      req_d.kind     = HREQ_ACQUIRE;
      req_d.line     = line_q[acquire_idx];
      req_d.word     = ctrl_q[acquire_idx].word;
      req_d.id       = home_id_t'(acquire_idx);
      acquire_last_d = acquire_idx;
    end else if (load_direct) begin
      req_valid_d = 1'b1;
      req_d       = '0;
      req_d.kind  = HREQ_ACQUIRE;
      req_d.line  = lookup_line_i;
      req_d.word  = lookup_word_i;
      req_d.id    = home_id_t'(lookup_slot_o);
    end else if (load_read) begin
      req_valid_d = 1'b1;
      req_d       = '0;
      req_d.kind  = HREQ_READ;
      req_d.line  = lookup_line_i;
      req_d.word  = lookup_word_i;
      req_d.id    = home_id_t'(lookup_entry_i);
    end
  end

  // Slot next state
  always_comb begin
    ctrl_d = ctrl_q;
    line_d = line_q;
    data_d = data_q;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      // Operations in flight
      ctrl_d[s].inflight = ctrl_q[s].inflight + inflight_t'(issue_hit[s]) - inflight_t'(wb_hit[s]);
      if (issue_hit[s]) begin
        ctrl_d[s].first_done = 1'b1;
      end
      if (wb_hit[s]) begin
        data_d[s] = wb_data_i;
      end

      // Grant
      if (grant_hit[s]) begin
        ctrl_d[s].state        = SLOT_OWNED;
        ctrl_d[s].first_done   = 1'b0;
        ctrl_d[s].acquire_sent = 1'b0;
        data_d[s]              = home_rsp_i.data;
      end

      // Recall and forced release
      if (recall_valid && recall_keep[s]) begin
        ctrl_d[s].recall = 1'b1;
      end
      if (force_vec[s] || drop_vec[s]) begin
        ctrl_d[s].forced = 1'b1;
      end

      // Word switch
      if (ack_hit && lookup_hit[s]) begin
        ctrl_d[s].switching = lookup_word_i != ctrl_q[s].word;
        ctrl_d[s].target    = lookup_word_i;
      end

      // Release accepted by the home
      if (accept_hit[s]) begin
        ctrl_d[s].release_wait = 1'b0;
      end

      // Give-up. A word switch keeps the slot and acquires the new word once the
      // release of the old one has been accepted.
      if (give_up_sel[s]) begin
        if (switch_only[s]) begin
          ctrl_d[s].state        = SLOT_ACQUIRING;
          ctrl_d[s].word         = ctrl_q[s].target;
          ctrl_d[s].switching    = 1'b0;
          ctrl_d[s].release_wait = 1'b1;
        end else begin
          ctrl_d[s]       = '0;
          ctrl_d[s].state = SLOT_FREE;
        end
      end

      // Allocation
      if (alloc_vec[s]) begin
        ctrl_d[s]              = '0;
        ctrl_d[s].state        = SLOT_ACQUIRING;
        ctrl_d[s].word         = lookup_word_i;
        ctrl_d[s].target       = lookup_word_i;
        ctrl_d[s].release_wait = query_match;
        line_d[s]              = lookup_line_i;
      end

      if (acquire_vec[s]) begin
        ctrl_d[s].acquire_sent = 1'b1;
      end
    end
  end

  always_comb begin
    give_up_last_d = give_up_last_q;
    if (give_up_any) begin
      give_up_last_d = give_up_idx;
    end
  end

  // Flush runs until no slot is in use
  assign flush_d = flush_i || (flush_q && (in_use != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= '0;
      active_q       <= 1'b0;
      flush_q        <= 1'b0;
      req_valid_q    <= 1'b0;
      acquire_last_q <= '0;
      give_up_last_q <= '0;
    end else begin
      ctrl_q         <= ctrl_d;
      active_q       <= 1'b1;
      flush_q        <= flush_d;
      req_valid_q    <= req_valid_d;
      acquire_last_q <= acquire_last_d;
      give_up_last_q <= give_up_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= line_d;
    data_q <= data_d;
    req_q  <= req_d;
  end

  // Release channel
  asu_own_release #(
      .QueueDepth(ReleaseQueueDepth),
      .StaleDepth(StaleQueueDepth)
  ) u_release (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .evict_valid_i       (alloc_evict),
      .evict_message_i     (evict_message),
      .give_up_valid_i     (give_up_any),
      .give_up_message_i   (give_up_message),
      .space_one_o         (space_one),
      .space_two_o         (space_two),
      .stale_valid_i       (stale_valid),
      .stale_line_i        (home_rsp_i.line),
      .query_line_i        (lookup_line_i),
      .query_match_o       (query_match),
      .accept_valid_o      (accept_valid),
      .accept_line_o       (accept_line),
      .home_release_valid_o(home_rel_valid_o),
      .home_release_ready_i(home_rel_ready_i),
      .home_release_o      (home_rel_o),
      .empty_o             (release_empty)
  );

  // Outputs
  assign slot_ready_o = owned & ~blocked;
  assign slot_clear_o = give_up_sel & ~switch_only & slot_held_i;

  for (genvar s = 0; s < NumOwnedLines; s++) begin : g_slot_out
    assign slot_word_o[s] = ctrl_q[s].word;
    assign slot_data_o[s] = data_q[s];
  end

  assign home_req_valid_o = req_valid_q;
  assign home_req_o       = req_q;
  assign home_rsp_ready_o = active_q;
  assign flush_busy_o     = flush_i || flush_q;
  assign idle_o           = (in_use == '0) && release_empty && !req_valid_q && !flush_q;

`ifndef SYNTHESIS
  // Slot table invariants
  for (genvar i = 0; i < NumOwnedLines; i++) begin : g_pair_i
    for (genvar j = i + 1; j < NumOwnedLines; j++) begin : g_pair_j
      `ASU_ASSERT_NEVER(OneSlotPerLine_A, in_use[i] && in_use[j] && (line_q[i] == line_q[j]))
    end
  end

  // ACQUIRE and GRANT per slot, counted at the port, with room to see a second ACQUIRE
  typedef logic [1:0] acquire_count_t;

  acquire_count_t [NumOwnedLines-1:0] acquire_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        acquire_open_q[s] <= acquire_open_q[s] +
            acquire_count_t'(home_req_valid_o && home_req_ready_i &&
                             (home_req_o.kind == HREQ_ACQUIRE) && (home_req_o.id == home_id_t'(s))) -
            acquire_count_t'(grant_hit[s]);
      end
    end
  end

  for (genvar s = 0; s < NumOwnedLines; s++) begin : g_slot_check
    `ASU_ASSERT(AcquireOnePerSlot_A, acquire_open_q[s] <= acquire_count_t'(1))
    `ASU_ASSERT(GrantOnlyAcquiring_A,
                !grant_hit[s] || (acquiring[s] && ctrl_q[s].acquire_sent && acquire_open_q[s] == acquire_count_t'(1)))
    `ASU_ASSERT(InflightNoUnderflow_A, !wb_hit[s] || ctrl_q[s].inflight != '0)
    `ASU_ASSERT(InflightNoOverflow_A, !issue_hit[s] || wb_hit[s] || ctrl_q[s].inflight != '1)
    `ASU_ASSERT(WriteBackOwned_A, !wb_hit[s] || owned[s])
    `ASU_ASSERT(IssueOnReady_A, issue_hit[s] |-> $past(slot_ready_o[s]))
    `ASU_ASSERT(GiveUpQuiet_A,
                !(give_up_sel[s] || evict_vec[s]) || (ctrl_q[s].inflight == '0 && !issue_hit[s]))
    `ASU_ASSERT(RecallOnce_A, !(recall_valid && recall_hit[s] && owned[s] && ctrl_q[s].recall))
    `ASU_ASSERT(AcquireLoadOnce_A, !acquire_vec[s] || !ctrl_q[s].acquire_sent || alloc_vec[s])
  end

  // Home port rules
  `ASU_ASSERT(GrantIdInRange_A, !grant_valid || (home_rsp_i.id >> SlotIdxWidth) == '0)
  `ASU_ASSERT_NEVER(
      RspKindKnown_A,
      home_rsp_valid_i && !(home_rsp_i.kind inside {HRSP_GRANT, HRSP_READ_DATA, HRSP_RECALL}))
  `ASU_ASSERT_HANDSHAKE(ReqHandshake_A, home_req_valid_o, home_req_ready_i, home_req_o)
  `ASU_ASSERT(ReqPayloadKnown_A, !home_req_valid_o || !$isunknown(home_req_o))

  // READ goes out only for a line that no slot holds and that has no release
  // with data waiting, and an arm is never handed a slot of another word
  slot_vec_t read_line_held;
  logic      release_pending;

  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      read_line_held[s] = in_use[s] && (line_q[s] == home_req_o.line);
    end
  end

  always_comb begin
    release_pending = u_release.out_valid_q && u_release.out_q.has_data &&
        (u_release.out_q.line == home_req_o.line);
    for (int unsigned e = 0; e < ReleaseQueueDepth; e++) begin
      if (u_release.queue_valid_q[e] && (u_release.queue_q[e].line == home_req_o.line)) begin
        release_pending = 1'b1;
      end
    end
  end

  `ASU_ASSERT_NEVER(ReadForHeldLine_A,
                    home_req_valid_o && home_req_o.kind == HREQ_READ && read_line_held != '0)
  `ASU_ASSERT_NEVER(ReadBehindRelease_A,
                    home_req_valid_o && home_req_o.kind == HREQ_READ && release_pending)
  `ASU_ASSERT_NEVER(AcquireBehindRelease_A,
                    home_req_valid_o && home_req_o.kind == HREQ_ACQUIRE && release_pending)
  `ASU_ASSERT_NEVER(ArmAckOtherWord_A, arm_take && ack_hit && (ack_vec & ~word_match) != '0)

  // Tracker interface
  `ASU_ASSERT_NEVER(AckCleared_A, lookup_ack_o && slot_clear_o[lookup_slot_o])
  `ASU_ASSERT_NEVER(ClearOfReadySlot_A, (slot_clear_o & slot_ready_o) != '0)
  `ASU_ASSERT_KNOWN(AckKnown_A, lookup_ack_o)
  `ASU_ASSERT_KNOWN(ReadyKnown_A, slot_ready_o)
  `ASU_ASSERT_KNOWN(ClearKnown_A, slot_clear_o)
  `ASU_ASSERT_KNOWN(ReqValidKnown_A, home_req_valid_o)
  `ASU_ASSERT_KNOWN(IdleKnown_A, idle_o)

  // Cases worth seeing
  `ASU_COVER(Stale_C, stale_valid)
  `ASU_COVER(Evict_C, alloc_evict)
  `ASU_COVER(Force_C, force_mark)
  `ASU_COVER(Switch_C, give_up_any && switch_only[give_up_idx])
  `ASU_COVER(RecallBeforeFirst_C, recall_valid && (recall_keep & ~blocked) != '0)
  `ASU_COVER(RecallStaleAcquiring_C, recall_valid && (recall_hit & acquiring) != '0)
  `ASU_COVER(ArmRead_C, load_read)
  `ASU_COVER(ArmDrop_C, drop_vec != '0)
  `ASU_COVER(ArmReadBlocked_C, arm_take && !hit_any && query_match)
`endif

endmodule
