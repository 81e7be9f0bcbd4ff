// Formal harness of asu_tracker with an abstract home agent, ALU and response queue

module tracker_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests on a few lines and two words of each
    input logic            alloc_valid_i,
    input trk_kind_e       alloc_kind_i,
    input alu_op_e         alloc_op_i,
    input size_e           alloc_size_i,
    input logic      [1:0] alloc_line_i,
    input logic            alloc_word_i,
    input logic            alloc_upper_i,
    input data_t           alloc_data_i,
    input data_t           alloc_compare_i,
    input arg_t            alloc_arg_i,
    input source_t         alloc_source_i,
    input domain_t         alloc_domain_i,

    // The request to follow is picked by a free choice when it is accepted
    input logic watch_i,

    // Home agent
    input logic                               lookup_ack_i,
    input slot_idx_t                          lookup_slot_i,
    input logic                               lookup_read_i,
    input logic           [NumOwnedLines-1:0] slot_ready_i,
    input logic                               give_up_i,
    input slot_idx_t                          give_up_slot_i,
    input logic                               home_valid_i,
    input home_rsp_type_e                     home_kind_i,
    input trk_idx_t                           home_entry_i,
    input data_t                              home_data_i,

    // Monitor unit, ALU and response queue
    input logic mon_ok_i,
    input logic armed_i,
    input logic pop_i,

    // Requests of the issue select on its own
    input logic [NumTrackers-1:0] select_request_i
);

`ifdef SELECT
  // The issue select alone, at the shipped width, with free requests. A
  // request that is held is granted within Width - 1 cycles of waiting.
  localparam int unsigned SelectWaitBound = NumTrackers - 1;

  typedef logic [$clog2(SelectWaitBound + 2)-1:0] select_wait_t;

  logic         [NumTrackers-1:0] select_grant;
  logic                           select_valid;
  select_wait_t [NumTrackers-1:0] select_wait_q;
  logic                           select_at_bound;

  asu_rr_pick #(
      .Width(NumTrackers)
  ) u_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(select_request_i),
      .take_i   (1'b1),
      .grant_o  (select_grant),
      .valid_o  (select_valid)
  );

  logic select_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    select_first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_wait_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (select_request_i[e] && !select_grant[e]) begin
          select_wait_q[e] <= select_wait_q[e] + 1'b1;
        end else begin
          select_wait_q[e] <= '0;
        end
      end
    end
  end

  always_comb begin
    select_at_bound = 1'b0;
    for (int unsigned e = 0; e < NumTrackers; e++) begin
      select_at_bound |= select_grant[e] && select_wait_q[e] == select_wait_t'(SelectWaitBound);
    end
  end

  always_comb begin
    if (select_first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (rst_ni) begin
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (select_request_i[e]) begin
          assert (select_wait_q[e] <= select_wait_t'(SelectWaitBound));
        end
      end
      cover (select_at_bound);
    end
  end

`else

`ifdef MANY_LINES
  localparam int unsigned NumLines = 4;
`else
  localparam int unsigned NumLines = 2;
`endif

  // A head that requests issue is granted within this many cycles of waiting
  localparam int unsigned IssueWaitBound = NumTrackers - 1;

  typedef logic [NumTrackers-1:0] entry_vec_t;
  typedef logic [NumOwnedLines-1:0] slot_vec_t;
  typedef logic [1:0] line_idx_t;
  typedef logic [$clog2(IssueWaitBound + 2)-1:0] wait_t;
  typedef logic [$clog2(AluRspDepth + 1)-1:0] place_count_t;

  // Design under test
  trk_req_t                        alloc_req;
  logic                            alloc_ready;
  logic                            lookup_valid;
  line_t                           lookup_line;
  word_idx_t                       lookup_word;
  trk_idx_t                        lookup_entry;
  logic                            lookup_arm;
  logic                            lookup_ack;
  logic                            lookup_read;
  home_rsp_t                       home_rsp;
  logic                            mon_alloc_valid;
  mon_alloc_t                      mon_alloc;
  logic                            mon_alloc_ok;
  slot_vec_t                       slot_ready;
  word_idx_t   [NumOwnedLines-1:0] slot_word;
  slot_vec_t                       slot_clear;
  slot_vec_t                       slot_held;
  logic                            issue_valid;
  logic                            slot_issue_valid;
  alu_issue_t                      issue;
  logic                            done_valid;
  trk_idx_t                        done_entry;
  logic                            rsp_credit;
  logic                            arm_credit;
  logic                            free_valid;
  domain_t                         free_domain;
  logic                            idle;

  mon_handle_t                     mon_handle;

  asu_tracker dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_ready_o     (alloc_ready),
      .alloc_req_i       (alloc_req),
      .lookup_valid_o    (lookup_valid),
      .lookup_line_o     (lookup_line),
      .lookup_word_o     (lookup_word),
      .lookup_entry_o    (lookup_entry),
      .lookup_arm_o      (lookup_arm),
      .lookup_ack_i      (lookup_ack),
      .lookup_slot_i     (lookup_slot_i),
      .lookup_read_i     (lookup_read),
      .home_rsp_valid_i  (home_valid_i),
      .home_rsp_i        (home_rsp),
      .mon_alloc_valid_o (mon_alloc_valid),
      .mon_alloc_o       (mon_alloc),
      .mon_alloc_ok_i    (mon_alloc_ok),
      .mon_alloc_handle_i(mon_handle),
      .slot_ready_i      (slot_ready),
      .slot_word_i       (slot_word),
      .slot_clear_i      (slot_clear),
      .slot_held_o       (slot_held),
      .issue_valid_o     (issue_valid),
      .slot_issue_valid_o(slot_issue_valid),
      .issue_o           (issue),
      .done_valid_i      (done_valid),
      .done_entry_i      (done_entry),
      .rsp_credit_i      (rsp_credit),
      .arm_credit_i      (arm_credit),
      .free_valid_o      (free_valid),
      .free_domain_o     (free_domain),
      .idle_o            (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Requests. The n-th accepted request carries n as its tag, so every issue
  // names its place in arrival order.
  tag_t     accepted_q;
  logic     alloc_fire;
  logic     alloc_wait_q;
  trk_req_t alloc_req_q;

  assign alloc_fire = alloc_valid_i && alloc_ready;

  always_comb begin
    alloc_req         = '0;
    alloc_req.kind    = alloc_kind_i;
    alloc_req.op      = alloc_op_i;
    alloc_req.size    = alloc_size_i;
    alloc_req.line    = line_t'(alloc_line_i);
    alloc_req.word    = word_idx_t'(alloc_word_i);
    alloc_req.upper   = alloc_upper_i;
    alloc_req.data    = alloc_data_i;
    alloc_req.compare = alloc_compare_i;
    alloc_req.arg     = alloc_arg_i;
    alloc_req.source  = alloc_source_i;
    alloc_req.tag     = accepted_q;
    alloc_req.domain  = alloc_domain_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q   <= '0;
      alloc_wait_q <= 1'b0;
    end else begin
      accepted_q   <= accepted_q + tag_t'(alloc_fire);
      alloc_wait_q <= alloc_valid_i && !alloc_ready;
    end
  end

  // Domain of every accepted request, by its tag
  domain_t [(1 << TagWidth)-1:0] tag_domain_q;

  always_ff @(posedge clk_i) begin
    alloc_req_q <= alloc_req;
    if (alloc_fire) begin
      tag_domain_q[accepted_q] <= alloc_domain_i;
    end
  end

  // Home agent. Each slot holds one line and one word. A word switch keeps the
  // line and makes the slot unready until the new word arrives, and a give-up
  // frees the slot and clears it in the tracker when an entry holds it.
  slot_vec_t                     in_use_q;
  slot_vec_t                     switching_q;
  line_idx_t [NumOwnedLines-1:0] slot_line_q;
  logic      [NumOwnedLines-1:0] slot_word_q;
  logic      [NumOwnedLines-1:0] slot_target_q;

  slot_vec_t                     line_hit;
  slot_vec_t                     word_hit;
  slot_vec_t                     quiet;
  slot_vec_t                     evictable;
  logic                          line_held;
  logic                          lookup_fits;
  logic                          give_up_switch;
  line_idx_t                     lookup_line_index;

  // ALU stages, the write-back and done two cycles after issue_o
  logic      [              1:0] stage_valid_q;
  trk_idx_t  [              1:0] stage_entry_q;
  tag_t      [              1:0] stage_tag_q;
  slot_idx_t [              1:0] stage_slot_q;
  logic      [              1:0] stage_on_slot_q;
  logic      [              1:0] stage_arm_q;

  assign lookup_line_index = line_idx_t'(lookup_line);

  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      line_hit[s] = in_use_q[s] && slot_line_q[s] == lookup_line_index;
      word_hit[s] = line_hit[s] && !switching_q[s] && slot_word_q[s] == lookup_word[0];
      quiet[s] = !(slot_issue_valid && issue.slot == slot_idx_t'(s));
      for (int unsigned k = 0; k < 2; k++) begin
        if (stage_valid_q[k] && stage_on_slot_q[k] && stage_slot_q[k] == slot_idx_t'(s)) begin
          quiet[s] = 1'b0;
        end
      end
      evictable[s] = in_use_q[s] && !switching_q[s] && !slot_held[s] && quiet[s];
      slot_word[s] = word_idx_t'(slot_word_q[s]);
    end
  end

  assign line_held = line_hit != '0;

  // An arm takes only the slot that holds its word. An atomic takes the slot
  // of its line, a free slot or one that can be evicted.
  always_comb begin
    if (lookup_arm) begin
      lookup_fits = word_hit[lookup_slot_i];
    end else if (line_held) begin
      lookup_fits = line_hit[lookup_slot_i];
    end else begin
      lookup_fits = !in_use_q[lookup_slot_i] || evictable[lookup_slot_i];
    end
  end

  assign lookup_ack = lookup_ack_i && lookup_valid;
  assign lookup_read = lookup_read_i && lookup_valid && lookup_arm && !line_held && !lookup_ack_i;
  assign give_up_switch = give_up_i && switching_q[give_up_slot_i];
  assign slot_ready = slot_ready_i & in_use_q & ~switching_q;

  always_comb begin
    slot_clear = '0;
    if (give_up_i && !give_up_switch) begin
      slot_clear[give_up_slot_i] = slot_held[give_up_slot_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q    <= '0;
      switching_q <= '0;
    end else begin
      if (give_up_i) begin
        if (give_up_switch) begin
          switching_q[give_up_slot_i] <= 1'b0;
        end else begin
          in_use_q[give_up_slot_i] <= 1'b0;
        end
      end
      if (lookup_ack) begin
        in_use_q[lookup_slot_i]    <= 1'b1;
        switching_q[lookup_slot_i] <= line_held && slot_word_q[lookup_slot_i] != lookup_word[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (give_up_switch) begin
      slot_word_q[give_up_slot_i] <= slot_target_q[give_up_slot_i];
    end
    if (lookup_ack) begin
      slot_line_q[lookup_slot_i]   <= lookup_line_index;
      slot_target_q[lookup_slot_i] <= lookup_word[0];
      if (!line_held) begin
        slot_word_q[lookup_slot_i] <= lookup_word[0];
      end
    end
  end

  // Home READ of an arm and its READ_DATA, which names the entry
  entry_vec_t read_open_q;
  logic       read_data;

  assign read_data = home_valid_i && home_kind_i == HRSP_READ_DATA;

  always_comb begin
    home_rsp      = '0;
    home_rsp.kind = home_kind_i;
    home_rsp.id   = home_id_t'(home_entry_i);
    home_rsp.data = home_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
    end else begin
      if (read_data) begin
        read_open_q[home_entry_i] <= 1'b0;
      end
      if (lookup_read) begin
        read_open_q[lookup_entry] <= 1'b1;
      end
    end
  end

  // Monitors. The handle names the entry, which keeps handles unique.
  assign mon_alloc_ok = mon_ok_i;

  always_comb begin
    mon_handle       = '0;
    mon_handle.index = MonSlotIdxWidth'(lookup_entry);
  end

  // ALU and response queue. An arm that is armed gives its place back at the
  // done, and every other operation holds its place until the response leaves.
  place_count_t held_places_q;
  logic         done_arm;

  assign done_valid = stage_valid_q[1];
  assign done_entry = stage_entry_q[1];
  assign done_arm   = done_valid && stage_arm_q[1];
  assign arm_credit = done_arm && armed_i;
  assign rsp_credit = pop_i && held_places_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      held_places_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], issue_valid};
      held_places_q <= held_places_q + place_count_t'(done_valid && !arm_credit) -
          place_count_t'(rsp_credit);
    end
  end

  always_ff @(posedge clk_i) begin
    stage_entry_q   <= {stage_entry_q[0], issue.entry};
    stage_tag_q     <= {stage_tag_q[0], issue.tag};
    stage_slot_q    <= {stage_slot_q[0], issue.slot};
    stage_on_slot_q <= {stage_on_slot_q[0], slot_issue_valid};
    stage_arm_q     <= {stage_arm_q[0], issue.kind == KIND_ARM && issue.src != SRC_RETRY};
  end

  // Followed request: what was accepted, whether it has issued and retired,
  // what its monitor allocation and READ returned
  logic     watch_valid_q;
  trk_req_t watch_q;
  logic     watch_issued_q;
  logic     watch_retired_q;
  logic     watch_refused_q;
  logic     watch_read_q;
  data_t    watch_read_data_q;
  trk_idx_t watch_entry_q;
  logic     watch_issue;
  logic     watch_done;
  logic     watch_on_line;
  logic     watch_mon_answer;

  assign watch_issue = watch_valid_q && issue_valid && issue.tag == watch_q.tag;
  assign watch_done = watch_valid_q && done_valid && stage_tag_q[1] == watch_q.tag;
  assign watch_on_line = watch_valid_q && issue.line == watch_q.line;
  assign watch_mon_answer = watch_valid_q && mon_alloc_valid && mon_alloc.tag == watch_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q   <= 1'b0;
      watch_issued_q  <= 1'b0;
      watch_retired_q <= 1'b0;
      watch_refused_q <= 1'b0;
      watch_read_q    <= 1'b0;
    end else begin
      if (alloc_fire && watch_i && !watch_valid_q) begin
        watch_valid_q <= 1'b1;
      end
      if (watch_issue) begin
        watch_issued_q <= 1'b1;
      end
      if (watch_done) begin
        watch_retired_q <= 1'b1;
      end
      if (watch_mon_answer) begin
        watch_refused_q <= !mon_ok_i;
      end
      if (read_data && watch_valid_q && dut.valid_q[home_entry_i] &&
          dut.req_q[home_entry_i].tag == watch_q.tag) begin
        watch_read_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire && watch_i && !watch_valid_q) begin
      watch_q <= alloc_req;
    end
    if (watch_issue) begin
      watch_entry_q <= issue.entry;
    end
    if (read_data && watch_valid_q && dut.req_q[home_entry_i].tag == watch_q.tag) begin
      watch_read_data_q <= home_data_i;
    end
  end

  // Entries that hold the followed request
  logic [$clog2(NumTrackers + 1)-1:0] watch_holders;

  always_comb begin
    watch_holders = '0;
    for (int unsigned e = 0; e < NumTrackers; e++) begin
      if (dut.valid_q[e] && dut.req_q[e].tag == watch_q.tag) begin
        watch_holders = watch_holders + 1'b1;
      end
    end
  end

  // Cycles that each head has asked for issue without a grant
  wait_t [NumTrackers-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (dut.issue_request[e] && !dut.issue_grant[e]) begin
          wait_q[e] <= wait_q[e] + 1'b1;
        end else begin
          wait_q[e] <= '0;
        end
      end
    end
  end

  // Environment rules
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Requests hold until taken, on the lines and words of the proof
    assume (32'(alloc_line_i) < NumLines);
    assume (accepted_q != '1);
    if (alloc_wait_q) begin
      assume (alloc_valid_i);
      assume (alloc_req == alloc_req_q);
    end
    assume (alloc_op_i inside {ALU_SWAP, ALU_ADD, ALU_XOR, ALU_AND, ALU_OR, ALU_MIN, ALU_MAX,
                               ALU_MINU, ALU_MAXU, ALU_CAS, ALU_CMP_READ});
    assume ((alloc_kind_i == KIND_ARM) == (alloc_op_i == ALU_CMP_READ));

    // Home agent answers in the cycle of the lookup
    if (lookup_ack) begin
      assume (lookup_fits);
    end
    if (give_up_i) begin
      assume (in_use_q[give_up_slot_i] && quiet[give_up_slot_i]);
      assume (!(lookup_ack && lookup_slot_i == give_up_slot_i));
      if (!give_up_switch) begin
        assume (!slot_ready[give_up_slot_i] || !slot_held[give_up_slot_i]);
      end else begin
        assume (!slot_ready[give_up_slot_i]);
      end
    end
    if (read_data) begin
      assume (read_open_q[home_entry_i]);
    end
    assume (home_kind_i != 2'd3);
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
`ifdef ORDER
      // Atomics and arms of one line issue and retire in arrival order, each
      // exactly once and with what was accepted
      if (issue_valid) begin
        assert (issue.tag < accepted_q);
        if (watch_on_line && issue.tag > watch_q.tag) begin
          assert (watch_issued_q);
        end
        if (watch_on_line && issue.tag < watch_q.tag) begin
          assert (!watch_issued_q);
        end
      end
      if (done_valid && watch_valid_q && dut.req_q[done_entry].line == watch_q.line) begin
        if (stage_tag_q[1] > watch_q.tag) begin
          assert (watch_retired_q);
        end
        if (stage_tag_q[1] < watch_q.tag) begin
          assert (!watch_retired_q);
        end
      end
      if (done_valid) begin
        assert (dut.valid_q[done_entry] && dut.req_q[done_entry].tag == stage_tag_q[1]);
        assert (free_valid && free_domain == tag_domain_q[stage_tag_q[1]]);
      end
      if (watch_mon_answer) begin
        assert (mon_alloc.domain == watch_q.domain);
      end
      if (watch_issue) begin
        assert (!watch_issued_q);
        assert (issue.kind == watch_q.kind && issue.op == watch_q.op);
        assert (issue.size == watch_q.size && issue.line == watch_q.line);
        assert (issue.word == watch_q.word && issue.upper == watch_q.upper);
        assert (issue.source == watch_q.source);
        if (watch_q.kind == KIND_ATOMIC) begin
          assert (issue.src == SRC_SLOT);
          if (watch_q.op != ALU_CAS) begin
            assert (issue.data == watch_q.data);
          end else if (watch_q.size == SIZE_64) begin
            assert (issue.data == watch_q.data && issue.compare == watch_q.compare);
          end else begin
            assert (issue.data[DataWidth/2-1:0] == watch_q.data[DataWidth/2-1:0]);
            assert (issue.compare[DataWidth/2-1:0] == watch_q.compare[DataWidth/2-1:0]);
          end
        end else begin
          assert (issue.compare == watch_q.data);
          assert ((issue.src == SRC_RETRY) == watch_refused_q);
          assert ((issue.src == SRC_READ) == watch_read_q);
          if (issue.src == SRC_READ) begin
            assert (issue.data == watch_read_data_q);
          end
        end
      end
      if (watch_done) begin
        assert (watch_issued_q && !watch_retired_q && done_entry == watch_entry_q);
      end
      if (watch_valid_q) begin
        if (watch_retired_q) begin
          assert (watch_holders == '0);
        end else begin
          assert (watch_holders == 1'b1);
        end
      end
`endif
`ifdef CHAIN
      // One chain per line, linked in arrival order
      for (int unsigned line = 0; line < NumLines; line++) begin
        int unsigned heads;
        int unsigned tails;
        heads = 0;
        tails = 0;
        for (int unsigned e = 0; e < NumTrackers; e++) begin
          if (dut.valid_q[e] && dut.req_q[e].line == line_t'(line)) begin
            heads += int'(dut.head_q[e]);
            tails += int'(dut.tail_q[e]);
          end
        end
        assert (heads <= 1 && tails <= 1);
      end
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (dut.valid_q[e] && !dut.tail_q[e]) begin
          assert (dut.valid_q[dut.next_q[e]]);
          assert (dut.req_q[dut.next_q[e]].line == dut.req_q[e].line);
          assert (dut.req_q[dut.next_q[e]].tag > dut.req_q[e].tag);
        end
        if (dut.valid_q[e] && dut.head_q[e]) begin
          assert (!dut.issued_q[e]);
        end
        for (int unsigned o = 0; o < NumTrackers; o++) begin
          // A head has no older unissued entry on its line, and an entry that
          // waits behind an older one is linked to it
          if (dut.valid_q[e] && dut.valid_q[o] && o != e && !dut.issued_q[o] &&
              dut.req_q[o].line == dut.req_q[e].line && dut.req_q[o].tag < dut.req_q[e].tag) begin
            assert (!dut.head_q[e] && !dut.issued_q[e]);
          end
        end
        if (dut.valid_q[e] && !dut.head_q[e] && !dut.issued_q[e]) begin
          int unsigned links;
          links = 0;
          for (int unsigned p = 0; p < NumTrackers; p++) begin
            links += int'(dut.valid_q[p] && !dut.tail_q[p] && dut.next_q[p] == trk_idx_t'(e));
          end
          assert (links == 1);
        end

        // An entry holds only a slot that the home agent keeps for its line
        if (dut.valid_q[e] && dut.slot_valid_q[e]) begin
          assert (in_use_q[dut.slot_q[e]]);
          assert (slot_line_q[dut.slot_q[e]] == line_idx_t'(dut.req_q[e].line));
        end
      end

      // A slot operation issues on a ready slot of its own line and word
      if (slot_issue_valid) begin
        assert (in_use_q[issue.slot] && !switching_q[issue.slot]);
        assert (slot_line_q[issue.slot] == line_idx_t'(issue.line));
        assert (slot_word_q[issue.slot] == issue.word[0]);
      end

      // A successor takes the slot over only on the line of its predecessor
      if (dut.handoff) begin
        assert (dut.req_q[dut.successor].line == issue.line);
      end
      if (alloc_fire && dut.new_slot_valid) begin
        assert (dut.pred_found && in_use_q[dut.pred.slot]);
        assert (slot_line_q[dut.pred.slot] == alloc_line_i);
      end
`endif
`ifdef DOMAIN
      // An entry keeps the domain of the request it was allocated for, and is
      // freed with it in the cycle of its done. The lookup register holds the
      // domain of the entry it names, so a monitor allocation carries it too.
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (dut.valid_q[e]) begin
          assert (dut.req_q[e].tag < accepted_q);
          assert (dut.req_q[e].domain == tag_domain_q[dut.req_q[e].tag]);
        end
      end
      assert (free_valid == done_valid);
      if (free_valid && dut.valid_q[done_entry]) begin
        assert (free_domain == tag_domain_q[dut.req_q[done_entry].tag]);
      end
      if (dut.u_lookup.lookup_valid_q) begin
        assert (dut.u_lookup.lookup_tag_q < accepted_q);
        assert (dut.u_lookup.lookup_domain_q == tag_domain_q[dut.u_lookup.lookup_tag_q]);
      end
      if (mon_alloc_valid) begin
        assert (mon_alloc.domain == tag_domain_q[mon_alloc.tag]);
      end
`endif
`ifdef BOUND
      // A head that asks for issue is granted within IssueWaitBound cycles
      for (int unsigned e = 0; e < NumTrackers; e++) begin
        if (dut.issue_request[e]) begin
          assert (wait_q[e] <= wait_t'(IssueWaitBound));
        end
      end
`endif
    end
  end

  // A grant after the longest wait
  logic issue_at_bound;

  always_comb begin
    issue_at_bound = 1'b0;
    for (int unsigned e = 0; e < NumTrackers; e++) begin
      issue_at_bound |= dut.issue_grant[e] && wait_q[e] == wait_t'(IssueWaitBound);
    end
  end

  // Reachable within the bounded depth
  always_comb begin
    if (rst_ni) begin
      cover (issue_at_bound);
      cover (dut.handoff && dut.slot_valid_d[dut.successor]);
      cover (alloc_fire && dut.new_slot_valid);
      cover (alloc_fire && (dut.done_vec & dut.valid_q & dut.tail_q) != '0);
      cover (dut.valid_q == '1 && !alloc_ready);
      cover (issue_valid && issue.src == SRC_READ);
      cover (slot_clear != '0);
    end
  end

`endif

endmodule
