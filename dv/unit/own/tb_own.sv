// Unit testbench of the home agent

module tb_own;
  import asu_pkg::*;

  localparam int unsigned NumAgents = 12;
  localparam int unsigned MaxOps = 4;
  localparam int unsigned MaxLines = 32;
  localparam longint StallLimit = 20_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint max_cycles = 2_000_000;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Tracker and ALU side
  logic                            lookup_valid;
  line_t                           lookup_line;
  word_idx_t                       lookup_word;
  trk_idx_t                        lookup_entry;
  logic                            lookup_arm;
  logic                            lookup_ack;
  slot_idx_t                       lookup_slot;
  logic                            lookup_read;
  logic        [NumOwnedLines-1:0] slot_ready;
  word_idx_t   [NumOwnedLines-1:0] slot_word;
  data_t       [NumOwnedLines-1:0] slot_data;
  logic        [NumOwnedLines-1:0] slot_clear;
  logic        [NumOwnedLines-1:0] slot_held;
  logic                            issue_valid;
  slot_idx_t                       issue_slot;
  logic                            wb_valid;
  slot_idx_t                       wb_slot;
  data_t                           wb_data;
  line_t                           op_line;
  word_idx_t                       op_word;
  logic                            op_arm;
  line_t                           wb_line;
  word_idx_t                       wb_word;

  // Home port
  logic                            home_req_valid;
  logic                            home_req_ready;
  home_req_t                       home_req;
  logic                            home_rel_valid;
  logic                            home_rel_ready;
  home_rel_t                       home_rel;
  logic                            home_rsp_valid;
  logic                            home_rsp_ready;
  home_rsp_t                       home_rsp;

  logic                            flush = 1'b0;
  logic                            flush_busy;
  logic                            idle;

  // Test controls
  logic                            job_valid = 1'b0;
  line_t                           job_line = '0;
  word_idx_t   [       MaxOps-1:0] job_words = '0;
  logic        [       MaxOps-1:0] job_arms = '0;
  int unsigned                     arm_percent = 0;
  int unsigned                     job_count = 1;
  logic                            lookup_enable = 1'b1;
  int unsigned                     hold_min = 0;
  int unsigned                     hold_max = 0;
  int unsigned                     grant_min = 4;
  int unsigned                     grant_max = 4;
  int unsigned                     rsp_delay_max = 0;
  int unsigned                     recall_rate = 0;
  int unsigned                     grant_recall_rate = 0;
  int                              grant_recall_delay = -1;
  int unsigned                     cross_rate = 0;
  int unsigned                     cross_delay = 0;
  int unsigned                     core_rate = 0;
  int unsigned                     req_ready_rate = 1000;
  int unsigned                     rel_ready_rate = 1000;
  logic                            final_check = 1'b0;

  // Results
  logic                            driver_busy;
  int unsigned                     driver_queued;
  int unsigned                     driver_errors;
  int unsigned                     op_count;
  int unsigned                     nack_count;
  int unsigned                     clear_count;
  int unsigned                     arm_slot_count;
  int unsigned                     arm_read_count;
  int unsigned                     read_count;
  longint                          last_op_cycle;
  int unsigned                     home_errors;
  int unsigned                     asu_lines;
  logic                            home_quiet;
  int unsigned                     grant_count;
  int unsigned                     recall_count;
  int unsigned                     recall_data_count;
  int unsigned                     stale_count;
  int unsigned                     stale_early_count;
  int unsigned                     stale_late_count;
  int unsigned                     stale_acquiring_count;
  int unsigned                     blocked_first_count;
  int unsigned                     release_count;
  int unsigned                     core_count;
  int unsigned                     bench_errors = 0;

  asu_own u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lookup_valid_i  (lookup_valid),
      .lookup_line_i   (lookup_line),
      .lookup_word_i   (lookup_word),
      .lookup_entry_i  (lookup_entry),
      .lookup_arm_i    (lookup_arm),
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
      .wb_data_i       (wb_data),
      .home_req_valid_o(home_req_valid),
      .home_req_ready_i(home_req_ready),
      .home_req_o      (home_req),
      .home_rel_valid_o(home_rel_valid),
      .home_rel_ready_i(home_rel_ready),
      .home_rel_o      (home_rel),
      .home_rsp_valid_i(home_rsp_valid),
      .home_rsp_ready_o(home_rsp_ready),
      .home_rsp_i      (home_rsp),
      .flush_i         (flush),
      .flush_busy_o    (flush_busy),
      .idle_o          (idle)
  );

  tb_own_driver #(
      .NumAgents(NumAgents),
      .MaxOps   (MaxOps)
  ) u_driver (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cycle_i        (cycle),
      .lookup_valid_o (lookup_valid),
      .lookup_line_o  (lookup_line),
      .lookup_word_o  (lookup_word),
      .lookup_entry_o (lookup_entry),
      .lookup_arm_o   (lookup_arm),
      .lookup_ack_i   (lookup_ack),
      .lookup_slot_i  (lookup_slot),
      .lookup_read_i  (lookup_read),
      .home_rsp_valid_i(home_rsp_valid),
      .home_rsp_i     (home_rsp),
      .slot_ready_i   (slot_ready),
      .slot_word_i    (slot_word),
      .slot_data_i    (slot_data),
      .slot_clear_i   (slot_clear),
      .slot_held_o    (slot_held),
      .issue_valid_o  (issue_valid),
      .issue_slot_o   (issue_slot),
      .wb_valid_o     (wb_valid),
      .wb_slot_o      (wb_slot),
      .wb_data_o      (wb_data),
      .op_line_o      (op_line),
      .op_word_o      (op_word),
      .op_arm_o       (op_arm),
      .wb_line_o      (wb_line),
      .wb_word_o      (wb_word),
      .job_valid_i    (job_valid),
      .job_line_i     (job_line),
      .job_words_i    (job_words),
      .job_arms_i     (job_arms),
      .job_count_i    (job_count),
      .lookup_enable_i(lookup_enable),
      .hold_min_i     (hold_min),
      .hold_max_i     (hold_max),
      .busy_o         (driver_busy),
      .queued_o       (driver_queued),
      .error_count_o  (driver_errors),
      .op_count_o     (op_count),
      .nack_count_o   (nack_count),
      .clear_count_o  (clear_count),
      .arm_slot_count_o(arm_slot_count),
      .arm_read_count_o(arm_read_count),
      .last_op_cycle_o(last_op_cycle)
  );

  tb_own_home u_home (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cycle_i                (cycle),
      .home_req_valid_i       (home_req_valid),
      .home_req_ready_o       (home_req_ready),
      .home_req_i             (home_req),
      .home_rel_valid_i       (home_rel_valid),
      .home_rel_ready_o       (home_rel_ready),
      .home_rel_i             (home_rel),
      .home_rsp_valid_o       (home_rsp_valid),
      .home_rsp_ready_i       (home_rsp_ready),
      .home_rsp_o             (home_rsp),
      .op_valid_i             (issue_valid),
      .op_arm_i               (op_arm),
      .op_slot_i              (issue_slot),
      .op_line_i              (op_line),
      .op_word_i              (op_word),
      .wb_valid_i             (wb_valid),
      .wb_slot_i              (wb_slot),
      .wb_line_i              (wb_line),
      .wb_word_i              (wb_word),
      .flush_i                (flush),
      .flush_busy_i           (flush_busy),
      .grant_min_i            (grant_min),
      .grant_max_i            (grant_max),
      .rsp_delay_max_i        (rsp_delay_max),
      .recall_rate_i          (recall_rate),
      .grant_recall_rate_i    (grant_recall_rate),
      .grant_recall_delay_i   (grant_recall_delay),
      .cross_rate_i           (cross_rate),
      .cross_delay_i          (cross_delay),
      .core_rate_i            (core_rate),
      .req_ready_rate_i       (req_ready_rate),
      .rel_ready_rate_i       (rel_ready_rate),
      .final_check_i          (final_check),
      .error_count_o          (home_errors),
      .asu_lines_o            (asu_lines),
      .quiet_o                (home_quiet),
      .grant_count_o          (grant_count),
      .recall_count_o         (recall_count),
      .recall_data_count_o    (recall_data_count),
      .stale_count_o          (stale_count),
      .stale_early_count_o    (stale_early_count),
      .stale_late_count_o     (stale_late_count),
      .stale_acquiring_count_o(stale_acquiring_count),
      .blocked_first_count_o  (blocked_first_count),
      .release_count_o        (release_count),
      .core_count_o           (core_count),
      .read_count_o           (read_count)
  );

  // Line addresses spread over the whole line field
  function automatic line_t line_of(int unsigned index);
    line_t line;
    line = line_t'(index) * line_t'(34'h0_9e37_79b9);
    line[LineAddrWidth-1] = index[0];
    return line;
  endfunction

  task automatic note_error(input string message);
    $display("ERROR tb cycle %0d: %s", cycle, message);
    bench_errors++;
  endtask

  task automatic expect_at_least(input string what, input int unsigned value,
                                 input int unsigned low);
    if (value < low)
      note_error($sformatf("%s is %0d, the test needs at least %0d", what, value, low));
  endtask

  // Ports stay closed in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (home_rsp_ready || home_req_valid || home_rel_valid || lookup_ack || slot_ready != '0 ||
          slot_clear != '0) begin
        note_error("a port is open while the home agent is in reset");
      end
    end
  end

  // Idle means nothing left to send and no line held
  always @(posedge clk) begin
    if (rst_n && idle && (home_req_valid || home_rel_valid || slot_ready != '0)) begin
      note_error("idle while a message waits or a slot is ready");
    end
  end

  // Port trace for debugging, enabled with +trace
  bit trace = 1'b0;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (lookup_valid) begin
        $display("%0d lookup line %h word %0d: ack %0b slot %0d", cycle, lookup_line, lookup_word,
                 lookup_ack, lookup_slot);
      end
      if (issue_valid)
        $display("%0d issue slot %0d line %h word %0d", cycle, issue_slot, op_line, op_word);
      if (wb_valid) $display("%0d write-back slot %0d data %0d", cycle, wb_slot, wb_data);
      if (slot_clear != '0) $display("%0d clear %b held %b", cycle, slot_clear, slot_held);
      if (home_req_valid && home_req_ready) begin
        $display("%0d ACQUIRE line %h word %0d slot %0d", cycle, home_req.line, home_req.word,
                 home_req.id);
      end
      if (home_rel_valid && home_rel_ready) begin
        $display("%0d %s line %h word %0d data %0d has_data %0b", cycle, home_rel.kind.name(),
                 home_rel.line, home_rel.word, home_rel.data, home_rel.has_data);
      end
      if (home_rsp_valid) begin
        $display("%0d %s id %0d line %h data %0d", cycle, home_rsp.kind.name(), home_rsp.id,
                 home_rsp.line, home_rsp.data);
      end
      if (flush) $display("%0d flush", cycle);
    end
  end

  // Stall watchdog
  always @(posedge clk) begin
    if (rst_n && driver_busy && cycle - last_op_cycle > StallLimit && cycle > StallLimit) begin
      $display("ERROR tb cycle %0d: no operation issued for %0d cycles", cycle, StallLimit);
      $display("TEST FAILED");
      $finish;
    end
    if (cycle > max_cycles) begin
      $display("ERROR tb cycle %0d: cycle limit reached", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Test steps

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic push_job(input line_t line, input word_idx_t [MaxOps-1:0] words,
                          input int unsigned count);
    job_valid = 1'b1;
    job_line  = line;
    job_words = words;
    job_count = count;
    for (int unsigned k = 0; k < MaxOps; k++) job_arms[k] = $urandom_range(99) < arm_percent;
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic push_random_job(input int unsigned lines, input int unsigned words_used);
    word_idx_t [MaxOps-1:0] words;
    for (int unsigned k = 0; k < MaxOps; k++)
      words[k] = word_idx_t'($urandom_range(words_used - 1));
    push_job(line_of($urandom_range(lines - 1)), words, $urandom_range(MaxOps, 1));
  endtask

  task automatic wait_until_done(input longint limit);
    longint start;
    start = cycle;
    while (driver_busy || job_valid) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note_error("jobs did not complete");
        return;
      end
    end
  endtask

  task automatic wait_home_quiet(input longint limit);
    longint start;
    start = cycle;
    while (!home_quiet || asu_lines != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note_error("home still has work open");
        return;
      end
    end
  endtask

  // Flush with lookups held back, then check that the home owns everything again
  task automatic flush_and_check(input longint limit);
    longint start;
    lookup_enable = 1'b0;
    repeat (2) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    start = cycle;
    while (flush_busy) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note_error("flush did not end");
        break;
      end
    end
    while (!(idle && home_quiet)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note_error($sformatf("no idle after flush (idle %0b, home quiet %0b)", idle, home_quiet));
        break;
      end
    end
    repeat (2) @(negedge clk);
    if (asu_lines != 0) note_error($sformatf("%0d lines still owned after flush", asu_lines));
    if (!idle) note_error("home agent not idle after flush");
    final_check = 1'b1;
    @(negedge clk);
    final_check = 1'b0;
    @(negedge clk);
    lookup_enable = 1'b1;
  endtask

  task automatic run_random(input int unsigned jobs, input int unsigned lines,
                            input int unsigned words_used, input int unsigned gap,
                            input int unsigned flush_rate);
    for (int unsigned j = 0; j < jobs; j++) begin
      while (driver_queued > 4 * NumAgents) @(negedge clk);
      push_random_job(lines, words_used);
      if (gap != 0) repeat ($urandom_range(gap)) @(negedge clk);
      if (flush_rate != 0 && $urandom_range(999) < flush_rate && !flush_busy) begin
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
    end
    wait_until_done(500_000);
  endtask

  // Fill every slot with an idle owned line
  task automatic fill_slots(input int unsigned first);
    for (int unsigned i = 0; i < NumOwnedLines; i++) begin
      push_job(line_of(first + i), '0, 1);
    end
    wait_until_done(10_000);
    repeat (20) @(negedge clk);
  endtask

  // Wait for a RELEASE on the channel, shown or accepted, and return its line
  task automatic wait_release(input bit accepted, input longint limit, output line_t line);
    longint start;
    start = cycle;
    line  = '0;
    while (!(home_rel_valid && home_rel.kind == HREL_RELEASE && (home_rel_ready || !accepted)))
    begin
      @(negedge clk);
      if (cycle - start > limit) begin
        note_error("no RELEASE seen");
        return;
      end
    end
    line = home_rel.line;
  endtask

  // Tests

  task automatic test_smoke();
    run_random(300, 6, 1, 3, 0);
  endtask

  task automatic test_random();
    grant_min         = 2;
    grant_max         = 24;
    rsp_delay_max     = 3;
    recall_rate       = 20;
    grant_recall_rate = 100;
    cross_rate        = 200;
    cross_delay       = 3;
    core_rate         = 10;
    req_ready_rate    = 700;
    rel_ready_rate    = 700;
    hold_max          = 3;
    run_random(4000, 20, 3, 2, 2);
    expect_at_least("stale recalls", stale_count, 1);
  endtask

  task automatic test_recall_storm();
    grant_min         = 1;
    grant_max         = 12;
    rsp_delay_max     = 2;
    recall_rate       = 500;
    grant_recall_rate = 500;
    cross_rate        = 500;
    cross_delay       = 2;
    core_rate         = 50;
    req_ready_rate    = 800;
    rel_ready_rate    = 600;
    hold_max          = 6;
    run_random(3000, 14, 2, 1, 0);
    expect_at_least("recalls answered with data", recall_data_count, 100);
    expect_at_least("grants recalled before their operation", blocked_first_count, 10);
  endtask

  // Every grant is recalled in the grant cycle or one of the next three, and the granted
  // operation is held back past the recall. Each grant must still run exactly one operation.
  task automatic test_dr2();
    int delay;
    delay = 0;
    void'($value$plusargs("recall_delay=%d", delay));
    grant_min          = 3;
    grant_max          = 8;
    grant_recall_rate  = 1000;
    grant_recall_delay = delay;
    hold_min           = 6;
    hold_max           = 6;
    for (int unsigned i = 0; i < 6; i++) begin
      push_job(line_of(i), '0, MaxOps);
    end
    wait_until_done(50_000);
    wait_home_quiet(1000);
    expect_at_least("grants recalled before their operation", blocked_first_count, 6 * MaxOps);
    if (recall_data_count != op_count) begin
      note_error($sformatf(
                 "%0d operations but %0d recalls answered with data", op_count, recall_data_count));
    end
  endtask

  // Eviction crossing a recall. The recall reaches the home agent while the RELEASE still
  // waits on a stalled release channel, then the line is acquired again.
  task automatic test_dr3_early();
    line_t evicted;
    fill_slots(0);
    rel_ready_rate = 0;
    cross_rate     = 1000;
    cross_delay    = 0;
    push_job(line_of(8), '0, 1);
    wait_release(1'b0, 1000, evicted);
    repeat (10) @(negedge clk);
    push_job(evicted, '0, 2);
    repeat (30) @(negedge clk);
    rel_ready_rate = 1000;
    wait_until_done(10_000);
    cross_rate = 0;
    expect_at_least("stale recalls that reached the agent before the release was accepted",
                    stale_early_count, 1);
  endtask

  // The RELEASE is accepted at once and the crossing recall arrives late, after the line was
  // acquired again, so it finds an acquiring slot
  task automatic test_dr3_late();
    line_t evicted;
    fill_slots(0);
    cross_rate  = 1000;
    cross_delay = 12;
    push_job(line_of(8), '0, 1);
    wait_release(1'b1, 1000, evicted);
    @(negedge clk);
    cross_rate = 0;
    push_job(evicted, '0, 2);
    wait_until_done(10_000);
    expect_at_least("stale recalls after the release was accepted", stale_late_count, 1);
    expect_at_least("stale recalls on an acquiring line", stale_acquiring_count, 1);
  endtask

  // Many stale recalls at once. A flush releases every line, each RELEASE is accepted at once
  // and crossed by a recall that arrives late into a stalled release channel, while new lines
  // are acquired and evicted.
  task automatic test_stale_fill();
    int unsigned stale_before;
    fill_slots(0);
    stale_before = stale_count;
    cross_rate = 1000;
    cross_delay = 40;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    while (flush_busy || !idle) @(negedge clk);
    rel_ready_rate = 0;
    for (int unsigned i = 0; i < 2 * NumOwnedLines; i++) begin
      push_job(line_of(NumOwnedLines + i), '0, 1);
    end
    repeat (100) @(negedge clk);
    rel_ready_rate = 1000;
    wait_until_done(10_000);
    cross_rate = 0;
    expect_at_least("stale recalls", stale_count - stale_before, NumOwnedLines + 1);
  endtask

  // Eviction takes the least recently used idle line. The bench uses the lines in a known order
  // and expects the RELEASE of the oldest each time a new line comes in.
  task automatic test_lru_evict();
    int unsigned order    [NumOwnedLines] = '{3, 1, 4, 0, 6, 2, 7, 5};
    line_t       released;
    fill_slots(0);
    for (int unsigned i = 0; i < NumOwnedLines; i++) begin
      push_job(line_of(order[i]), '0, 1);
      wait_until_done(1000);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      push_job(line_of(NumOwnedLines + i), '0, 1);
      wait_release(1'b1, 1000, released);
      if (released != line_of(order[i])) begin
        note_error($sformatf(
                   "evicted line %h, the least recently used is %h", released, line_of(order[i])));
      end
      wait_until_done(1000);
      @(negedge clk);
    end
  endtask

  // Operations alternate between words of a line, back to back
  task automatic test_word_switch();
    grant_min = 2;
    grant_max = 10;
    for (int unsigned j = 0; j < 600; j++) begin
      word_idx_t [MaxOps-1:0] words;
      for (int unsigned k = 0; k < MaxOps; k++) words[k] = word_idx_t'((j + k) % 3);
      while (driver_queued > 2 * NumAgents) @(negedge clk);
      push_job(line_of($urandom_range(5)), words, MaxOps);
    end
    wait_until_done(200_000);
    expect_at_least("releases", release_count, 200);
  endtask

  // More heads than slots, all holding their slot for a while, so lookups find every slot
  // busy and force releases
  task automatic test_forced_release();
    grant_min = 2;
    grant_max = 6;
    hold_min  = 5;
    hold_max  = 30;
    for (int unsigned j = 0; j < 1500; j++) begin
      word_idx_t [MaxOps-1:0] words;
      words = '0;
      while (driver_queued > NumAgents) @(negedge clk);
      push_job(line_of(j % NumAgents), words, MaxOps);
    end
    wait_until_done(300_000);
    expect_at_least("refused lookups", nack_count, 100);
    expect_at_least("slots cleared under their holder", clear_count, 50);
  endtask

  // Flushes with lookups held back, and flushes under traffic
  task automatic test_flush();
    grant_min         = 2;
    grant_max         = 16;
    rsp_delay_max     = 2;
    recall_rate       = 10;
    grant_recall_rate = 100;
    cross_rate        = 200;
    cross_delay       = 4;
    rel_ready_rate    = 800;
    req_ready_rate    = 800;
    hold_max          = 4;
    for (int unsigned round = 0; round < 12; round++) begin
      for (int unsigned j = 0; j < 150; j++) begin
        while (driver_queued > 2 * NumAgents) @(negedge clk);
        push_random_job(16, 2);
        if ($urandom_range(99) < 3 && !flush_busy) begin
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
        end
      end
      flush_and_check(20_000);
    end
    wait_until_done(100_000);
  endtask

  // A stalled release channel and a slow request channel
  task automatic test_backpressure();
    grant_min         = 1;
    grant_max         = 30;
    rsp_delay_max     = 3;
    recall_rate       = 30;
    grant_recall_rate = 200;
    cross_rate        = 300;
    cross_delay       = 1;
    core_rate         = 20;
    req_ready_rate    = 150;
    rel_ready_rate    = 80;
    run_random(1500, 24, 2, 0, 0);
    expect_at_least("stale recalls", stale_count, 1);
  endtask

  // Reset of the home agent with its home in mid-traffic, then traffic again
  task automatic test_reset_traffic();
    grant_min         = 2;
    grant_max         = 12;
    recall_rate       = 20;
    grant_recall_rate = 100;
    cross_rate        = 200;
    cross_delay       = 2;
    rel_ready_rate    = 700;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned j = 0; j < 200; j++) begin
        while (driver_queued > 2 * NumAgents) @(negedge clk);
        push_random_job(16, 2);
      end
      repeat ($urandom_range(50, 1)) @(negedge clk);
      apply_reset($urandom_range(3, 1));
      if (!idle) note_error("home agent not idle after reset");
    end
    run_random(500, 16, 2, 1, 0);
  endtask

  // Arms among the atomics: arms on the held word, arms on another word that give
  // the line up, and arms that read a line not held, under recalls and crossings
  task automatic test_arm_mix();
    arm_percent       = 35;
    grant_min         = 2;
    grant_max         = 20;
    rsp_delay_max     = 3;
    recall_rate       = 20;
    grant_recall_rate = 100;
    cross_rate        = 200;
    cross_delay       = 3;
    core_rate         = 10;
    req_ready_rate    = 700;
    rel_ready_rate    = 600;
    hold_max          = 3;
    run_random(3000, 20, 3, 2, 2);
    expect_at_least("arms on a held word", arm_slot_count, 100);
    expect_at_least("arms that read", arm_read_count, 100);
  endtask

  // An arm on another word of a held line: RELEASE first, then READ
  task automatic test_arm_other_word();
    word_idx_t [MaxOps-1:0] words;
    line_t                  released;
    int unsigned            reads_before;
    fill_slots(0);
    reads_before = read_count;
    arm_percent  = 100;
    words        = '0;
    words[0]     = 3'd5;
    push_job(line_of(2), words, 1);
    wait_release(1'b1, 1000, released);
    if (released != line_of(2)) begin
      note_error($sformatf("released line %h, not the armed line", released));
    end
    wait_until_done(2000);
    arm_percent = 0;
    if (read_count != reads_before + 1) note_error("the arm did not read its word once");
    if (arm_read_count != 1) note_error("the arm did not end with its READ_DATA");
  endtask

  // Sequence

  initial begin
    string  test;
    int     seed;
    longint limit;
    test = "smoke";
    seed = 1;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
    void'($urandom(seed));
    $display("tb_own: test %s seed %0d", test, seed);

    for (int unsigned i = 0; i < MaxLines; i++) begin
      for (int unsigned k = 0; k < i; k++) begin
        if (line_of(i) == line_of(k))
          note_error($sformatf("lines %0d and %0d share an address", i, k));
      end
    end

    apply_reset(5);
    if (!idle) note_error("home agent not idle out of reset");

    case (test)
      "smoke":          test_smoke();
      "random":         test_random();
      "recall_storm":   test_recall_storm();
      "dr2_recall":     test_dr2();
      "dr3_early":      test_dr3_early();
      "dr3_late":       test_dr3_late();
      "stale_fill":     test_stale_fill();
      "lru_evict":      test_lru_evict();
      "word_switch":    test_word_switch();
      "forced_release": test_forced_release();
      "flush":          test_flush();
      "backpressure":   test_backpressure();
      "reset_traffic":  test_reset_traffic();
      "arm_mix":        test_arm_mix();
      "arm_other_word": test_arm_other_word();
      default:          note_error($sformatf("unknown test %s", test));
    endcase

    // Every test ends with a flush and a comparison of all words with the home
    recall_rate       = 0;
    grant_recall_rate = 0;
    cross_rate        = 0;
    core_rate         = 0;
    req_ready_rate    = 1000;
    rel_ready_rate    = 1000;
    wait_until_done(100_000);
    flush_and_check(50_000);

    $display("tb_own: %0d operations, %0d grants, %0d releases, %0d cycles", op_count, grant_count,
             release_count, cycle);
    $display("tb_own: %0d recalls, %0d answered with data, %0d stale", recall_count,
             recall_data_count, stale_count);
    $display("tb_own: stale recalls %0d before and %0d after the release, %0d on acquiring",
             stale_early_count, stale_late_count, stale_acquiring_count);
    $display("tb_own: %0d grants recalled before their operation, %0d core stores",
             blocked_first_count, core_count);
    $display("tb_own: %0d refused lookups, %0d slot clears", nack_count, clear_count);
    $display("tb_own: arms %0d on a held word, %0d read (%0d READs)", arm_slot_count,
             arm_read_count, read_count);
    if (op_count == 0) note_error("no operation ran");
    if (bench_errors + driver_errors + home_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_own: %0d errors (bench %0d, driver %0d, home %0d)",
               bench_errors + driver_errors + home_errors, bench_errors, driver_errors,
               home_errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
