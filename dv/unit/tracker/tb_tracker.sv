// Unit testbench of asu_tracker

module tb_tracker;
  import asu_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Device under test
  logic                           alloc_valid = 1'b0;
  logic                           alloc_ready;
  trk_req_t                       alloc_req;
  logic                           src_release_valid;
  source_t                        src_release_source;
  logic                           lookup_valid;
  line_t                          lookup_line;
  word_idx_t                      lookup_word;
  trk_idx_t                       lookup_entry;
  logic                           lookup_arm;
  logic                           lookup_ack;
  slot_idx_t                      lookup_slot;
  logic                           lookup_read;
  logic                           home_rsp_valid;
  home_rsp_t                      home_rsp;
  logic                           mon_alloc_valid;
  mon_alloc_t                     mon_alloc;
  logic                           mon_alloc_ok;
  mon_handle_t                    mon_alloc_handle;
  logic                           slot_issue_valid;
  logic                           arm_credit;
  logic                           resolve_valid;
  mon_handle_t                    resolve_handle;
  logic       [NumOwnedLines-1:0] slot_ready;
  word_idx_t  [NumOwnedLines-1:0] slot_word;
  logic       [NumOwnedLines-1:0] slot_clear;
  logic       [NumOwnedLines-1:0] slot_held;
  logic                           issue_valid;
  alu_issue_t                     issue;
  logic                           done_valid;
  trk_idx_t                       done_entry;
  logic                           rsp_credit;
  logic                           free_valid;
  domain_t                        free_domain;
  logic                           idle;
  logic                           wb_valid;
  slot_idx_t                      wb_slot;

  asu_tracker u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_valid_i       (alloc_valid),
      .alloc_ready_o       (alloc_ready),
      .alloc_req_i         (alloc_req),
      .lookup_valid_o      (lookup_valid),
      .lookup_line_o       (lookup_line),
      .lookup_word_o       (lookup_word),
      .lookup_entry_o      (lookup_entry),
      .lookup_arm_o        (lookup_arm),
      .lookup_ack_i        (lookup_ack),
      .lookup_slot_i       (lookup_slot),
      .lookup_read_i       (lookup_read),
      .home_rsp_valid_i    (home_rsp_valid),
      .home_rsp_i          (home_rsp),
      .mon_alloc_valid_o   (mon_alloc_valid),
      .mon_alloc_o         (mon_alloc),
      .mon_alloc_ok_i      (mon_alloc_ok),
      .mon_alloc_handle_i  (mon_alloc_handle),
      .slot_ready_i        (slot_ready),
      .slot_word_i         (slot_word),
      .slot_clear_i        (slot_clear),
      .slot_held_o         (slot_held),
      .issue_valid_o       (issue_valid),
      .slot_issue_valid_o  (slot_issue_valid),
      .issue_o             (issue),
      .done_valid_i        (done_valid),
      .done_entry_i        (done_entry),
      .rsp_credit_i        (rsp_credit),
      .arm_credit_i        (arm_credit),
      .free_valid_o        (free_valid),
      .free_domain_o       (free_domain),
      .idle_o              (idle)
  );

  // Models and their controls
  int unsigned grant_min = 2;
  int unsigned grant_max = 30;
  int unsigned recall_permille = 0;
  int unsigned nack_permille = 0;
  int unsigned pop_permille = 1000;
  int unsigned alloc_permille = 1000;
  logic        pop_stall = 1'b0;
  logic        recall_valid = 1'b0;
  line_t       recall_line = '0;
  logic        release_on_wb = 1'b0;
  int unsigned arm_permille = 100;
  int unsigned cas_permille = 0;
  int unsigned mon_ok_permille = 900;
  int unsigned armed_permille = 500;
  int unsigned read_min = 4;
  int unsigned read_max = 24;

  int unsigned own_errors;
  int unsigned own_clears;
  int unsigned own_held_clears;
  int unsigned own_nacks;
  int unsigned own_switches;
  int unsigned own_evicts;
  int unsigned own_releases;
  int unsigned own_reads;
  int unsigned own_drops;
  logic        own_read_busy;
  int unsigned alu_armed;
  int unsigned sb_open_handles;
  int unsigned sb_refused;
  int unsigned sb_read_issues;
  int unsigned sb_slot_arms;
  int unsigned sb_inherited_arms;
  int unsigned alu_errors;
  int unsigned alu_queue_count;
  logic        alu_busy;
  int unsigned sb_errors;
  int unsigned sb_allocs;
  int unsigned sb_issues;
  int unsigned sb_releases;
  int unsigned sb_pending;
  int unsigned sb_outstanding;
  int unsigned sb_peak;

  tb_tracker_own u_own (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lookup_valid_i    (lookup_valid),
      .lookup_line_i     (lookup_line),
      .lookup_word_i     (lookup_word),
      .lookup_entry_i    (lookup_entry),
      .lookup_arm_i      (lookup_arm),
      .lookup_ack_o      (lookup_ack),
      .lookup_slot_o     (lookup_slot),
      .lookup_read_o     (lookup_read),
      .home_rsp_valid_o  (home_rsp_valid),
      .home_rsp_o        (home_rsp),
      .slot_ready_o      (slot_ready),
      .slot_word_o       (slot_word),
      .slot_clear_o      (slot_clear),
      .slot_held_i       (slot_held),
      .issue_valid_i     (slot_issue_valid),
      .issue_i           (issue),
      .wb_valid_i        (wb_valid),
      .wb_slot_i         (wb_slot),
      .grant_min_i       (grant_min),
      .grant_max_i       (grant_max),
      .read_min_i        (read_min),
      .read_max_i        (read_max),
      .recall_permille_i (recall_permille),
      .nack_permille_i   (nack_permille),
      .recall_valid_i    (recall_valid),
      .recall_line_i     (recall_line),
      .release_on_wb_i   (release_on_wb),
      .error_count_o     (own_errors),
      .clear_count_o     (own_clears),
      .held_clear_count_o(own_held_clears),
      .nack_count_o      (own_nacks),
      .switch_count_o    (own_switches),
      .evict_count_o     (own_evicts),
      .release_count_o   (own_releases),
      .read_count_o      (own_reads),
      .drop_count_o      (own_drops),
      .read_busy_o       (own_read_busy)
  );

  // Each finished entry ends its source's charge in the cycle it is freed
  source_t entry_source[NumTrackers];

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      entry_source[issue.entry] <= issue.source;
    end
  end

  assign src_release_valid  = done_valid;
  assign src_release_source = entry_source[done_entry];

  tb_tracker_alu u_alu (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .issue_valid_i (issue_valid),
      .issue_i       (issue),
      .done_valid_o  (done_valid),
      .done_entry_o  (done_entry),
      .wb_valid_o    (wb_valid),
      .wb_slot_o     (wb_slot),
      .rsp_credit_o  (rsp_credit),
      .arm_credit_o  (arm_credit),
      .resolve_valid_o(resolve_valid),
      .resolve_handle_o(resolve_handle),
      .pop_permille_i(pop_permille),
      .pop_stall_i   (pop_stall),
      .armed_permille_i(armed_permille),
      .error_count_o (alu_errors),
      .queue_count_o (alu_queue_count),
      .armed_count_o (alu_armed),
      .busy_o        (alu_busy)
  );

  // Monitor model. Each handle is handed out once until it is resolved, and an
  // allocation is refused at random or when every handle is out.
  mon_handle_t mon_free[$];
  mon_handle_t mon_next_q;
  logic        mon_have_q;
  logic        mon_roll_q;

  assign mon_alloc_ok     = mon_have_q && mon_roll_q;
  assign mon_alloc_handle = mon_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_free.delete();
      for (int unsigned m = 0; m < NumMonitors; m++) begin
        mon_free.push_back('{overflow: 1'b0, index: MonSlotIdxWidth'(m)});
      end
      for (int unsigned m = 0; m < NumSources; m++) begin
        mon_free.push_back('{overflow: 1'b1, index: MonSlotIdxWidth'(m)});
      end
      mon_free.shuffle();
      mon_next_q <= '0;
      mon_have_q <= 1'b0;
      mon_roll_q <= 1'b0;
    end else begin
      if (mon_alloc_valid && mon_alloc_ok) void'(mon_free.pop_front());
      if (resolve_valid) mon_free.push_back(resolve_handle);
      mon_have_q <= mon_free.size() != 0;
      mon_next_q <= (mon_free.size() != 0) ? mon_free[0] : '0;
      mon_roll_q <= $urandom_range(999) < mon_ok_permille;
    end
  end

  tb_tracker_scoreboard u_scoreboard (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_valid_i       (alloc_valid),
      .alloc_ready_i       (alloc_ready),
      .alloc_req_i         (alloc_req),
      .src_release_valid_i (src_release_valid),
      .src_release_source_i(src_release_source),
      .lookup_valid_i      (lookup_valid),
      .lookup_line_i       (lookup_line),
      .lookup_word_i       (lookup_word),
      .lookup_entry_i      (lookup_entry),
      .lookup_arm_i        (lookup_arm),
      .lookup_ack_i        (lookup_ack),
      .lookup_slot_i       (lookup_slot),
      .lookup_read_i       (lookup_read),
      .home_rsp_valid_i    (home_rsp_valid),
      .home_rsp_i          (home_rsp),
      .mon_alloc_valid_i   (mon_alloc_valid),
      .mon_alloc_i         (mon_alloc),
      .mon_alloc_ok_i      (mon_alloc_ok),
      .mon_alloc_handle_i  (mon_alloc_handle),
      .resolve_valid_i     (resolve_valid),
      .resolve_handle_i    (resolve_handle),
      .slot_clear_i        (slot_clear),
      .issue_valid_i       (issue_valid),
      .issue_i             (issue),
      .done_valid_i        (done_valid),
      .done_entry_i        (done_entry),
      .rsp_credit_i        (rsp_credit),
      .arm_credit_i        (arm_credit),
      .free_valid_i        (free_valid),
      .free_domain_i       (free_domain),
      .error_count_o       (sb_errors),
      .alloc_count_o       (sb_allocs),
      .issue_count_o       (sb_issues),
      .release_count_o     (sb_releases),
      .pending_count_o     (sb_pending),
      .outstanding_o       (sb_outstanding),
      .peak_outstanding_o  (sb_peak),
      .open_handles_o      (sb_open_handles),
      .refused_count_o     (sb_refused),
      .read_issue_count_o  (sb_read_issues),
      .slot_arm_count_o    (sb_slot_arms),
      .inherited_arm_count_o(sb_inherited_arms)
  );

  // Request driver
  trk_req_t    stimulus      [$];
  int unsigned next_seq = 1;
  longint      cycle = 0;
  int unsigned tb_errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // The driver stays out of reset, so a request can wait at the port while the
  // tracker is in reset and in the first cycle after it
  always @(posedge clk) begin
    logic free;
    free = !alloc_valid || alloc_ready;
    if (alloc_valid && alloc_ready) alloc_valid <= 1'b0;
    if (free && stimulus.size() != 0 && $urandom_range(999) < alloc_permille) begin
      alloc_req   <= stimulus.pop_front();
      alloc_valid <= 1'b1;
    end
  end

  task automatic fail(input string message);
    $display("ERROR testbench cycle %0d: %s", cycle, message);
    tb_errors++;
  endtask

  function automatic trk_req_t make_request(input line_t line, input word_idx_t word);
    trk_req_t req;
    alu_op_e ops[] = '{
        ALU_SWAP,
        ALU_ADD,
        ALU_XOR,
        ALU_AND,
        ALU_OR,
        ALU_MIN,
        ALU_MAX,
        ALU_MINU,
        ALU_MAXU,
        ALU_CAS
    };
    req.kind    = ($urandom_range(999) < arm_permille) ? KIND_ARM : KIND_ATOMIC;
    req.op      = (req.kind == KIND_ARM) ? ALU_CMP_READ : ops[$urandom_range(ops.size()-1)];
    if (req.kind == KIND_ATOMIC && $urandom_range(999) < cas_permille) req.op = ALU_CAS;
    req.size    = ($urandom_range(1) != 0) ? SIZE_64 : SIZE_32;
    req.line    = line;
    req.word    = word;
    req.upper   = (req.size == SIZE_32) ? 1'($urandom_range(1)) : 1'b0;
    req.data    = {32'($urandom), 32'(next_seq)};
    req.compare = {32'($urandom), 32'($urandom)};
    req.arg     = arg_t'($urandom);
    req.source  = source_t'($urandom);
    req.tag     = tag_t'($urandom);
    req.domain  = domain_t'($urandom);
    next_seq++;
    return req;
  endfunction

  function automatic line_t random_line();
    return {2'($urandom), 32'($urandom)};
  endfunction

  // Random traffic on a pool of lines, with a few words per line
  task automatic queue_random(input int unsigned count, input int unsigned lines,
                              input int unsigned words);
    line_t pool[];
    pool = new[lines];
    foreach (pool[i]) pool[i] = random_line();
    repeat (count) begin
      word_idx_t word;
      word = ($urandom_range(3) == 0) ? word_idx_t'($urandom_range(words - 1)) : '0;
      stimulus.push_back(make_request(pool[$urandom_range(lines-1)], word));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    while (stimulus.size() != 0 || alloc_valid || sb_pending != 0 || sb_releases != sb_allocs ||
           alu_busy || own_read_busy || !idle) begin
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic start();
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Issue spacing of one line, for the throughput figures
  line_t watch_line = '0;
  longint watch_first = -1;
  longint watch_last = -1;
  int unsigned watch_count = 0;

  always @(posedge clk) begin
    if (rst_n && issue_valid && issue.line == watch_line) begin
      if (watch_first < 0) watch_first = cycle;
      watch_last = cycle;
      watch_count++;
    end
  end

  task automatic report_interval(input string name, input real target);
    real interval;
    if (watch_count < 2) begin
      fail($sformatf("%s: only %0d operations issued", name, watch_count));
      return;
    end
    interval = real'(watch_last - watch_first) / real'(watch_count - 1);
    $display("METRIC %s %.2f cycles target <= %.2f %s", name, interval, target,
             interval <= target ? "PASS" : "FAIL");
    if (interval > target) fail($sformatf("%s above target", name));
  endtask

  // Idle exactly when every allocated request has been released. Counts are
  // read at the falling edge, when they cover the cycles before this one.
  always @(negedge clk) begin
    if (rst_n && idle != (sb_allocs == sb_releases)) begin
      fail($sformatf("idle %0d with %0d allocated and %0d released", idle, sb_allocs, sb_releases));
    end
  end

  // Entries held per domain, counted up at allocation and down at each free,
  // as ingress counts them
  int domain_held[NumDomains];
  int domain_peak[NumDomains];
  int domain_frees[NumDomains];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (domain_held[d]) domain_held[d] = 0;
    end else begin
      if (alloc_valid && alloc_ready) domain_held[alloc_req.domain]++;
      if (free_valid) begin
        domain_held[free_domain]--;
        domain_frees[free_domain]++;
        if (domain_held[free_domain] < 0) fail($sformatf("domain %0d freed below 0", free_domain));
      end
      foreach (domain_held[d]) if (domain_held[d] > domain_peak[d]) domain_peak[d] = domain_held[d];
    end
  end

  // Outputs while reset is asserted
  always @(posedge clk) begin
    if (!rst_n && (alloc_ready || lookup_valid || issue_valid || src_release_valid ||
                   mon_alloc_valid || free_valid)) begin
      fail("handshake output high in reset");
    end
  end

  // Tests
  task automatic test_random(input int unsigned lines, input int unsigned words);
    recall_permille = 3;
    nack_permille   = 20;
    pop_permille    = 400;
    alloc_permille  = 600;
    queue_random(800, lines, words);
    drain();
  endtask

  // The grant comes after the last of 32 requests has joined the chain. The
  // targets are for atomics, so the chain carries no arms.
  task automatic test_hot(input string name, input int unsigned count);
    arm_permille = 0;
    watch_line = random_line();
    grant_min  = 48;
    grant_max  = 48;
    repeat (count) stimulus.push_back(make_request(watch_line, 3'd5));
    drain();
    report_interval(name, 2.0);
  endtask

  task automatic test_distinct_lines();
    grant_min = 24;
    grant_max = 24;
    repeat (300) stimulus.push_back(make_request(random_line(), word_idx_t'($urandom)));
    drain();
  endtask

  task automatic test_clear_mid_chain();
    line_t line;
    line      = random_line();
    grant_min = 6;
    grant_max = 20;
    repeat (24) stimulus.push_back(make_request(line, 3'd2));
    wait (sb_issues >= 6);
    @(negedge clk);
    recall_line  = line;
    recall_valid = 1'b1;
    @(negedge clk);
    recall_valid = 1'b0;
    drain();
    if (own_held_clears == 0) fail("the recall cleared no held slot");
  endtask

  task automatic test_credits_exhausted();
    line_t hot;
    int unsigned stalled_issues;
    hot       = random_line();
    grant_min = 4;
    grant_max = 16;
    pop_stall = 1'b1;
    for (int i = 0; i < 40; i++) begin
      stimulus.push_back(make_request(i % 2 == 0 ? hot : random_line(), word_idx_t'(i % 3)));
    end
    wait_cycles(600);
    stalled_issues = sb_issues;
    wait_cycles(200);
    if (sb_issues != stalled_issues) fail("operations issued with every response place taken");
    if (sb_peak > AluRspDepth) fail("more response places taken than exist");
    $display("INFO %0d operations issued while the response queue was stalled", stalled_issues);
    pop_stall = 1'b0;
    drain();
  endtask

  task automatic test_word_switch();
    line_t lines[2];
    grant_min = 3;
    grant_max = 12;
    lines[0]  = random_line();
    lines[1]  = random_line();
    repeat (300) begin
      stimulus.push_back(make_request(lines[$urandom_range(1)], word_idx_t'($urandom_range(3))));
    end
    drain();
    if (own_switches == 0) fail("no word switch took place");
  endtask

  task automatic test_reset_mid_traffic();
    recall_permille = 3;
    nack_permille   = 20;
    pop_permille    = 500;
    queue_random(400, 6, 2);
    wait_cycles(300);
    @(negedge clk);
    rst_n = 1'b0;
    stimulus.delete();
    queue_random(400, 6, 2);
    wait_cycles(4);
    if (!idle || slot_held != '0) fail("tracker not empty in reset");
    if (!alloc_valid) fail("no request waiting at the port in reset");
    @(negedge clk);
    rst_n = 1'b1;
    drain();
  endtask

  // Each request on the line is queued once the previous one shows on issue_o.
  // An offset of one makes it arrive in the done cycle of the previous request,
  // whose slot own releases in that cycle.
  int unsigned alloc_on_done = 0;

  always @(posedge clk) begin
    if (rst_n && alloc_valid && alloc_ready && done_valid) alloc_on_done++;
  end

  task automatic test_freed_tail_race();
    line_t line;
    line          = random_line();
    grant_min     = 2;
    grant_max     = 6;
    release_on_wb = 1'b1;
    for (int i = 0; i < 200; i++) begin
      int unsigned offset;
      stimulus.push_back(make_request(line, 3'd1));
      @(negedge clk);
      while (!issue_valid) @(negedge clk);
      offset = ($urandom_range(3) == 0) ? $urandom_range(3) : 1;
      repeat (offset) @(negedge clk);
    end
    drain();
    $display("INFO %0d requests arrived in the done cycle of their predecessor, %0d slots released",
             alloc_on_done, own_releases);
    if (alloc_on_done < 20 || own_releases < 20) fail("race reached too rarely");
  endtask

  // Several hot lines compete for issue. While a line has its next request in
  // the tracker, the gap between two of its issues is checked against a bound.
  localparam int unsigned FairLines = 4;

  line_t       fair_lines     [FairLines];
  int unsigned fair_backlog   [FairLines];
  longint      fair_last      [FairLines];
  logic        fair_waiting   [FairLines];
  longint      fair_worst = 0;
  logic        fair_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && fair_on) begin
      for (int l = 0; l < FairLines; l++) begin
        if (issue_valid && issue.line == fair_lines[l]) begin
          if (fair_waiting[l] && cycle - fair_last[l] > fair_worst)
            fair_worst = cycle - fair_last[l];
          fair_backlog[l]--;
          fair_last[l]    = cycle;
          fair_waiting[l] = fair_backlog[l] != 0;
        end
        if (alloc_valid && alloc_ready && alloc_req.line == fair_lines[l]) fair_backlog[l]++;
      end
    end
  end

  task automatic test_hot_lines(input longint bound);
    grant_min = 4;
    grant_max = 8;
    for (int l = 0; l < FairLines; l++) begin
      fair_lines[l]   = random_line();
      fair_backlog[l] = 0;
      fair_waiting[l] = 1'b0;
    end
    fair_on = 1'b1;
    repeat (1200) begin
      int l;
      l = $urandom_range(FairLines - 1);
      stimulus.push_back(make_request(fair_lines[l], word_idx_t'(l)));
    end
    drain();
    $display("INFO longest wait of a hot line with work queued: %0d cycles", fair_worst);
    if (fair_worst > bound) fail($sformatf("a hot line waited more than %0d cycles", bound));
  endtask

  // Heads that are refused keep asking. The gap between two refused lookups of
  // one head is at most one lookup for every other entry.
  longint lookup_last[line_t];
  longint lookup_worst = 0;

  always @(posedge clk) begin
    if (rst_n && lookup_valid) begin
      if (lookup_last.exists(lookup_line) && cycle - lookup_last[lookup_line] > lookup_worst) begin
        lookup_worst = cycle - lookup_last[lookup_line];
      end
      if (lookup_ack) lookup_last.delete(lookup_line);
      else lookup_last[lookup_line] = cycle;
    end
  end

  task automatic test_lookup_starvation();
    grant_min     = 4;
    grant_max     = 8;
    nack_permille = 900;
    repeat (400) stimulus.push_back(make_request(random_line(), word_idx_t'($urandom)));
    drain();
    $display("INFO longest gap between refused lookups of one head: %0d cycles", lookup_worst);
    if (lookup_worst > NumTrackers + 1) fail("a refused head waited too long for its next lookup");
  endtask

  // Arms mixed with atomics on a few lines, with refused monitors, READs and
  // slots given up for another word
  task automatic test_arm_mix(input int unsigned lines, input int unsigned words);
    arm_permille    = 400;
    mon_ok_permille = 800;
    armed_permille  = 500;
    recall_permille = 3;
    nack_permille   = 20;
    pop_permille    = 400;
    alloc_permille  = 600;
    queue_random(1500, lines, words);
    drain();
    if (sb_refused == 0 || sb_read_issues == 0 || sb_slot_arms == 0 || sb_inherited_arms == 0 ||
        own_drops == 0) begin
      fail("an arm case was not reached");
    end
  endtask

  // Every arm is refused and answered RETRY, with atomics around it
  task automatic test_arm_refused();
    arm_permille    = 500;
    mon_ok_permille = 0;
    grant_min       = 2;
    grant_max       = 12;
    queue_random(600, 4, 2);
    drain();
    if (sb_refused == 0 || sb_read_issues != 0 || sb_slot_arms != 0) begin
      fail("refused arms went on to read their value");
    end
  endtask

  // Mostly arms on many lines, so that most of them read through the home, with
  // the response queue stalled at times and every arm armed
  task automatic test_arm_reads();
    arm_permille    = 800;
    mon_ok_permille = 1000;
    armed_permille  = 1000;
    read_min        = 1;
    read_max        = 40;
    pop_permille    = 300;
    queue_random(1000, 40, 4);
    drain();
    if (sb_read_issues < 100) fail("too few arms read through the home");
    if (alu_armed == 0) fail("no arm was armed");
  endtask

  // Reset with arms waiting for READ_DATA and monitors handed out
  task automatic test_arm_reset();
    arm_permille    = 500;
    mon_ok_permille = 900;
    read_min        = 20;
    read_max        = 60;
    queue_random(400, 12, 2);
    wait_cycles(200);
    @(negedge clk);
    rst_n = 1'b0;
    stimulus.delete();
    queue_random(400, 12, 2);
    wait_cycles(4);
    if (!idle || mon_alloc_valid) fail("tracker not empty in reset");
    @(negedge clk);
    rst_n = 1'b1;
    drain();
  endtask

  // Mostly 64-bit CAS and arms with slow grants and READs, so the operand table
  // fills and requests wait at the port until an operand is freed
  int unsigned table_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && alloc_valid && !alloc_ready && u_dut.alloc_ready_q) table_full_cycles++;
  end

  task automatic test_operand_table_full();
    arm_permille    = 300;
    cas_permille    = 700;
    mon_ok_permille = 900;
    grant_min       = 20;
    grant_max       = 60;
    read_min        = 20;
    read_max        = 60;
    queue_random(800, 30, 2);
    drain();
    $display("INFO %0d cycles with a request held for a full operand table", table_full_cycles);
    if (table_full_cycles == 0) fail("the operand table never filled");
  endtask

  // Every domain fills part of the tracker with atomics and arms, and each
  // entry that retires gives its own domain's charge back
  task automatic test_domains();
    arm_permille    = 300;
    mon_ok_permille = 800;
    recall_permille = 3;
    nack_permille   = 20;
    pop_permille    = 300;
    grant_min       = 10;
    grant_max       = 40;
    queue_random(1200, 12, 2);
    drain();
    foreach (domain_held[d]) begin
      $display("INFO domain %0d: %0d entries freed, at most %0d held at once", d, domain_frees[d],
               domain_peak[d]);
      if (domain_held[d] != 0) fail($sformatf("domain %0d still holds %0d entries", d,
                                              domain_held[d]));
      if (domain_peak[d] < 4) fail($sformatf("domain %0d never held four entries", d));
    end
  endtask

  string       test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("INFO test %s seed %0d", test_name, seed);

    start();
    case (test_name)
      "random":               test_random(6, 2);
      "random_many_lines":    test_random(24, 2);
      "hot_line":             test_hot("hot_chain_issue_interval", NumTrackers);
      "hot_stream":           test_hot("hot_stream_issue_interval", 4000);
      "distinct_lines":       test_distinct_lines();
      "clear_mid_chain":      test_clear_mid_chain();
      "credits_exhausted":    test_credits_exhausted();
      "word_switch":          test_word_switch();
      "reset_mid_traffic":    test_reset_mid_traffic();
      "freed_tail_race":      test_freed_tail_race();
      // Two cycles per competing line
      "hot_lines_fair":       test_hot_lines(2 * FairLines);
      // A ready head waits for at most one grant to every other entry
      "hot_lines_starvation": test_hot_lines(NumTrackers + 1);
      "lookup_starvation":    test_lookup_starvation();
      "arm_mix":              test_arm_mix(6, 3);
      "arm_mix_many_lines":   test_arm_mix(20, 2);
      "arm_refused":          test_arm_refused();
      "arm_reads":            test_arm_reads();
      "arm_reset":            test_arm_reset();
      "operand_table_full":   test_operand_table_full();
      "domains":              test_domains();
      default:                fail($sformatf("unknown test %s", test_name));
    endcase

    // Everything allocated has issued, finished and been released
    if (sb_pending != 0) fail($sformatf("%0d requests never issued", sb_pending));
    if (sb_issues != sb_allocs || sb_releases != sb_allocs) begin
      fail($sformatf("%0d allocated, %0d issued, %0d released", sb_allocs, sb_issues, sb_releases));
    end
    if (sb_outstanding != 0) fail("responses not returned");
    if (sb_open_handles != 0) fail($sformatf("%0d monitors never resolved", sb_open_handles));
    if (!idle || !alloc_ready || slot_held != '0 || lookup_valid || issue_valid) begin
      fail("tracker not idle at the end");
    end

    $display("INFO %0d allocated, %0d issued, peak %0d response places", sb_allocs, sb_issues,
             sb_peak);
    $display("INFO own: %0d clears (%0d held), %0d nacks, %0d switches, %0d evictions", own_clears,
             own_held_clears, own_nacks, own_switches, own_evicts);
    $display("INFO arms: %0d refused, %0d on a slot (%0d taken over), %0d read, %0d armed",
             sb_refused, sb_slot_arms, sb_inherited_arms, sb_read_issues, alu_armed);
    $display("INFO own: %0d READs, %0d slots given up for an arm", own_reads, own_drops);
    if (tb_errors + sb_errors + own_errors + alu_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", tb_errors + sb_errors + own_errors + alu_errors);
      $fatal(1, "test %s failed", test_name);
    end
  end

  initial begin
    wait_cycles(WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
