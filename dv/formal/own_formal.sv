// Formal harness of asu_own with a directory home, an abstract tracker and the ALU write-back

module own_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracker head lookups, on a few lines and two words of each
    input logic       lookup_valid_i,
    input logic [3:0] lookup_line_i,
    input logic       lookup_word_i,
    input logic       lookup_arm_i,

    // Issue choice, successors that inherit a slot, write-back data and flush.
    // Two bits of data are enough to tell words apart.
    input logic                          issue_i,
    input slot_idx_t                     issue_choice_i,
    input logic      [NumOwnedLines-1:0] successor_i,
    input logic      [              1:0] wb_data_i,
    input logic                          flush_i,

    // Home
    input logic       req_ready_i,
    input logic       rel_ready_i,
    input logic       rsp_valid_i,
    input logic       rsp_recall_i,
    input logic [3:0] rsp_line_i,
    input logic [1:0] rsp_data_i
);

  // Nine lines are the fewest that fill every slot and still miss, which
  // evicts or forces a release. Three keep the deeper proofs fast.
`ifdef MANY_LINES
  localparam int unsigned NumLines = 9;
`else
  localparam int unsigned NumLines = 3;
`endif
  // The home takes a RECALL_ACK at most RecallBound + 1 cycles after its RECALL
  localparam int unsigned RecallBound = 9;

  // Copies of the release queue sizes that asu_own keeps local, which must
  // follow them
  localparam int unsigned ReleaseDepth = 4;
  localparam int unsigned StaleDepth = NumOwnedLines + ReleaseDepth + 1;

  typedef logic [3:0] line_idx_t;
  typedef logic [4:0] age_t;
  typedef logic [NumOwnedLines-1:0] slot_vec_t;

  // Design under test
  logic                          lookup_ack;
  slot_idx_t                     lookup_slot;
  logic                          lookup_read;
  slot_vec_t                     slot_ready;
  word_idx_t [NumOwnedLines-1:0] slot_word;
  data_t     [NumOwnedLines-1:0] slot_data;
  slot_vec_t                     slot_clear;
  slot_vec_t                     slot_held;
  logic                          issue_valid;
  slot_idx_t                     issue_slot;
  logic                          wb_valid;
  slot_idx_t                     wb_slot;
  logic                          home_req_valid;
  home_req_t                     home_req;
  logic                          home_rel_valid;
  home_rel_t                     home_rel;
  logic                          home_rsp_valid;
  logic                          home_rsp_ready;
  home_rsp_t                     home_rsp;
  logic                          flush_busy;
  logic                          idle;

  asu_own dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_valid_i  (lookup_valid_i),
      .lookup_line_i   (line_t'(lookup_line_i)),
      .lookup_word_i   (word_idx_t'(lookup_word_i)),
      .lookup_entry_i  ('0),
      .lookup_arm_i    (lookup_arm_i),
      .lookup_ack_o    (lookup_ack),
      .lookup_slot_o   (lookup_slot),
      .lookup_read_o   (lookup_read),
      .slot_ready_o    (slot_ready),
      .slot_word_o     (slot_word),
      .slot_data_o     (slot_data),
      .slot_clear_o    (slot_clear),
      .slot_held_i     (slot_held),
      .issue_valid_i   (issue_valid),
      .issue_slot_i    (issue_slot),
      .wb_valid_i      (wb_valid),
      .wb_slot_i       (wb_slot),
      .wb_data_i       (data_t'(wb_data_i)),
      .home_req_valid_o(home_req_valid),
      .home_req_ready_i(req_ready_i),
      .home_req_o      (home_req),
      .home_rel_valid_o(home_rel_valid),
      .home_rel_ready_i(rel_ready_i),
      .home_rel_o      (home_rel),
      .home_rsp_valid_i(home_rsp_valid),
      .home_rsp_ready_o(home_rsp_ready),
      .home_rsp_i      (home_rsp),
      .flush_i         (flush_i),
      .flush_busy_o    (flush_busy),
      .idle_o          (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Tracker. A lookup answered with a slot makes its entry the holder until it
  // issues, and a successor of the same word may inherit the slot at the issue.
  // Only a holder whose word the slot holds may issue, and it issues in the
  // cycle after it saw the slot ready, as the tracker does.
  slot_vec_t                     held_q;
  slot_vec_t                     held_d;
  line_idx_t [NumOwnedLines-1:0] held_line_q;
  word_idx_t [NumOwnedLines-1:0] held_word_q;
  slot_vec_t                     candidates;
  slot_idx_t                     round_robin;
  logic                          issue_q;
  slot_idx_t                     issue_slot_q;
  logic      [              1:0] alu_valid_q;
  slot_idx_t [              1:0] alu_slot_q;
  slot_idx_t                     last_issue_q;

  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      candidates[s] = held_q[s] && slot_ready[s] && (slot_word[s] == held_word_q[s]);
    end
  end

  // First candidate after the last issue, for the fair tracker
  always_comb begin
    round_robin = last_issue_q;
    for (int unsigned step = NumOwnedLines; step >= 1; step--) begin
      if (candidates[slot_idx_t'(last_issue_q+slot_idx_t'(step))]) begin
        round_robin = slot_idx_t'(last_issue_q + slot_idx_t'(step));
      end
    end
  end

  always_comb begin
    held_d = held_q & ~slot_clear;
    if (issue_i) begin
      held_d[issue_choice_i] = 1'b0;
    end
    if (issue_q && successor_i[issue_slot_q]) begin
      held_d[issue_slot_q] = 1'b1;
    end
    if (lookup_ack) begin
      held_d[lookup_slot] = !slot_clear[lookup_slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      issue_q      <= 1'b0;
      alu_valid_q  <= '0;
      last_issue_q <= '0;
    end else begin
      held_q      <= held_d;
      issue_q     <= issue_i;
      alu_valid_q <= {alu_valid_q[0], issue_q};
      if (issue_i) begin
        last_issue_q <= issue_choice_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_ack) begin
      held_line_q[lookup_slot] <= lookup_line_i;
      held_word_q[lookup_slot] <= word_idx_t'(lookup_word_i);
    end
    issue_slot_q <= issue_choice_i;
    alu_slot_q   <= {alu_slot_q[0], issue_slot_q};
  end

  assign slot_held   = held_q;
  assign issue_valid = issue_q;
  assign issue_slot  = issue_slot_q;

  // The ALU writes back two cycles after the issue
  assign wb_valid    = alu_valid_q[1];
  assign wb_slot     = alu_slot_q[1];

  // Home. It keeps per line the open ACQUIRE, whether the ASU holds the line in
  // its view, the open RECALL, and whether a release crossed that recall.
  logic      [NumLines-1:0] acquire_open_q;
  slot_idx_t [NumLines-1:0] acquire_slot_q;
  word_idx_t [NumLines-1:0] acquire_word_q;
  logic      [NumLines-1:0] granted_q;
  word_idx_t [NumLines-1:0] granted_word_q;
  data_t     [NumLines-1:0] value_q;
  logic      [NumLines-1:0] recall_open_q;
  logic      [NumLines-1:0] crossed_q;
  age_t      [NumLines-1:0] recall_age_q;

  logic                     req_fire;
  logic                     rel_fire;
  line_idx_t                req_line;
  line_idx_t                rel_line;
  logic                     grant;
  logic                     recall;
  logic                     given_back;

  assign req_fire = home_req_valid && req_ready_i;
  assign rel_fire = home_rel_valid && rel_ready_i;
  assign req_line = line_idx_t'(home_req.line);
  assign rel_line = line_idx_t'(home_rel.line);
  assign grant = rsp_valid_i && !rsp_recall_i;
  assign recall = rsp_valid_i && rsp_recall_i;
  assign given_back = rel_fire && home_rel.has_data;

  always_comb begin
    home_rsp_valid = rsp_valid_i;
    home_rsp       = '0;
    home_rsp.kind  = rsp_recall_i ? HRSP_RECALL : HRSP_GRANT;
    home_rsp.id    = home_id_t'(acquire_slot_q[rsp_line_i]);
    home_rsp.line  = line_t'(rsp_line_i);
    home_rsp.data  = data_t'(rsp_data_i);
  end

  // Slots as the home port shows them: the line of the last ACQUIRE of each
  // slot, and whether its grant is open, that is granted and not handed back
  line_idx_t [NumOwnedLines-1:0] slot_line_q;
  slot_vec_t                     slot_open_q;
  slot_vec_t                     slot_open_d;
  slot_vec_t                     slot_closed_q;
  slot_vec_t                     slot_closed_d;
  slot_vec_t                     issue_hit;
  slot_vec_t                     wb_hit;
  slot_vec_t                     slot_used;

  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      issue_hit[s] = issue_valid && (issue_slot == slot_idx_t'(s));
      wb_hit[s]    = wb_valid && (wb_slot == slot_idx_t'(s));
      slot_used[s] = slot_ready[s] || issue_hit[s] || wb_hit[s];
    end
  end

  // A slot closes at the port when the home takes the word of its line back,
  // and inside the ASU when the slot is given up or evicted
  always_comb begin
    slot_open_d   = slot_open_q;
    slot_closed_d = slot_closed_q | dut.give_up_sel | dut.evict_vec;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      if (given_back && slot_line_q[s] == rel_line) begin
        slot_open_d[s] = 1'b0;
      end
      if (req_fire && home_req.kind == HREQ_ACQUIRE && home_req.id == home_id_t'(s)) begin
        slot_open_d[s] = 1'b0;
      end
      if (grant && acquire_slot_q[rsp_line_i] == slot_idx_t'(s)) begin
        slot_open_d[s]   = 1'b1;
        slot_closed_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_open_q <= '0;
      granted_q      <= '0;
      recall_open_q  <= '0;
      crossed_q      <= '0;
      recall_age_q   <= '0;
      slot_open_q    <= '0;
      slot_closed_q  <= '0;
    end else begin
      slot_open_q   <= slot_open_d;
      slot_closed_q <= slot_closed_d;
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (recall_open_q[line]) begin
          recall_age_q[line] <= recall_age_q[line] + 1'b1;
        end
      end
      if (req_fire && home_req.kind == HREQ_ACQUIRE) begin
        acquire_open_q[req_line] <= 1'b1;
      end
      if (grant) begin
        acquire_open_q[rsp_line_i] <= 1'b0;
        granted_q[rsp_line_i]      <= 1'b1;
      end
      if (given_back) begin
        granted_q[rel_line] <= 1'b0;
        if (recall_open_q[rel_line]) begin
          crossed_q[rel_line] <= 1'b1;
        end
      end
      if (rel_fire && home_rel.kind == HREL_RECALL_ACK) begin
        recall_open_q[rel_line] <= 1'b0;
        crossed_q[rel_line]     <= 1'b0;
      end
      if (recall) begin
        recall_open_q[rsp_line_i] <= 1'b1;
        crossed_q[rsp_line_i]     <= given_back && (rel_line == rsp_line_i);
        recall_age_q[rsp_line_i]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire && home_req.kind == HREQ_ACQUIRE) begin
      acquire_slot_q[req_line]              <= slot_idx_t'(home_req.id);
      acquire_word_q[req_line]              <= home_req.word;
      slot_line_q[slot_idx_t'(home_req.id)] <= req_line;
    end
    if (grant) begin
      granted_word_q[rsp_line_i] <= acquire_word_q[rsp_line_i];
      value_q[rsp_line_i]        <= data_t'(rsp_data_i);
    end
    if (wb_valid) begin
      value_q[slot_line_q[wb_slot]] <= data_t'(wb_data_i);
    end
  end

  // Where the answer to each open recall waits: a slot that holds the line
  // and is marked recalled, a RECALL_ACK in the release queue or the output
  // register, or a stale entry
  logic [NumLines-1:0] ack_owed;

  always_comb begin
    for (int unsigned line = 0; line < NumLines; line++) begin
      ack_owed[line] = dut.u_release.out_valid_q && dut.u_release.out_q.kind == HREL_RECALL_ACK &&
          dut.u_release.out_q.line == line_t'(line);
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        if (dut.in_use[s] && dut.ctrl_q[s].recall && dut.line_q[s] == line_t'(line)) begin
          ack_owed[line] = 1'b1;
        end
      end
      for (int unsigned e = 0; e < ReleaseDepth; e++) begin
        if (dut.u_release.queue_valid_q[e] && dut.u_release.queue_q[e].kind == HREL_RECALL_ACK &&
            dut.u_release.queue_q[e].line == line_t'(line)) begin
          ack_owed[line] = 1'b1;
        end
      end
      for (int unsigned e = 0; e < StaleDepth; e++) begin
        int unsigned offset;
        offset = (e + StaleDepth - 32'(dut.u_release.stale_head_q)) % StaleDepth;
        if (offset < 32'(dut.u_release.stale_count_q) &&
            dut.u_release.stale_q[e] == line_t'(line)) begin
          ack_owed[line] = 1'b1;
        end
      end
    end
  end

  // Tracker and home rules
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (lookup_line_i < line_idx_t'(NumLines));
    assume (rsp_line_i < line_idx_t'(NumLines));
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      assume (!(lookup_valid_i && held_q[s] && held_line_q[s] == lookup_line_i));
    end
    if (issue_i) begin
      assume (candidates[issue_choice_i]);
    end
    if (rsp_valid_i) begin
      assume (home_rsp_ready);
    end
    if (grant) begin
      assume (acquire_open_q[rsp_line_i]);
    end
    if (recall) begin
      assume (granted_q[rsp_line_i] && !recall_open_q[rsp_line_i]);
    end
`ifdef FAIR
    // The tracker issues whenever a holder can, oldest first, and the home
    // takes the release channel in every cycle
    assume (issue_i == (candidates != '0));
    if (candidates != '0) begin
      assume (issue_choice_i == round_robin);
    end
    assume (rel_ready_i);
`endif
  end

  // Properties. The recall and answer tasks check only their own, which keeps
  // every task near ninety seconds.
  always_comb begin
    if (rst_ni) begin
`ifdef FAIR
      // Every recall is answered in bounded time
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (recall_open_q[line]) begin
          assert (recall_age_q[line] <= age_t'(RecallBound));
        end
      end
`elsif ANSWER
      // Every open recall has its answer on the way
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (recall_open_q[line]) begin
          assert (ack_owed[line]);
        end
      end
`else
      // One slot per line, inside and at the port
      for (int unsigned i = 0; i < NumOwnedLines; i++) begin
        for (int unsigned j = i + 1; j < NumOwnedLines; j++) begin
          assert (!(dut.in_use[i] && dut.in_use[j] && dut.line_q[i] == dut.line_q[j]));
        end
      end
      if (req_fire) begin
        assert (!granted_q[req_line] && !acquire_open_q[req_line]);
        assert (home_req.line < line_t'(NumLines));
        assert (!(home_rel_valid && home_rel.has_data && home_rel.line == home_req.line));
      end
      if (req_fire && home_req.kind == HREQ_ACQUIRE) begin
        assert (home_req.id < home_id_t'(NumOwnedLines));
      end

      // A word handed back is the grant's word with every write-back applied
      if (given_back) begin
        assert (granted_q[rel_line]);
        assert (home_rel.word == granted_word_q[rel_line]);
        assert (home_rel.data == value_q[rel_line]);
      end

      // Every RECALL_ACK answers an open recall, with data exactly when no
      // release crossed it
      if (rel_fire && home_rel.kind == HREL_RECALL_ACK) begin
        assert (recall_open_q[rel_line]);
        assert (home_rel.has_data == !crossed_q[rel_line]);
      end

      // Nothing uses a slot whose word went back, and no slot is owned for a
      // line whose word waits on the release channel
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        if (slot_used[s]) begin
          assert (slot_open_q[s]);
          assert (!slot_closed_q[s]);
        end
        if (home_rel_valid && home_rel.has_data) begin
          assert (!(dut.owned[s] && dut.line_q[s] == home_rel.line));
        end
      end
`endif
    end
  end

  // Reachable within the bounded depth
  always_comb begin
    if (rst_ni) begin
`ifdef MANY_LINES
      cover (dut.alloc_evict);
      cover (dut.force_mark);
`else
      cover ((dut.give_up_sel & dut.switch_only) != '0);
      cover (dut.stale_valid);
      cover (rel_fire && home_rel.kind == HREL_RECALL_ACK && home_rel.has_data);
      cover (rel_fire && home_rel.kind == HREL_RECALL_ACK && !home_rel.has_data && crossed_q[rel_line]);
      cover (lookup_read && req_ready_i);
      cover (flush_busy && !flush_i && dut.give_up_any);
`endif
    end
  end

endmodule
