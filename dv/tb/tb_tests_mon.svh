// Tests of the monitor unit

  string mon_test_names[] = '{
    "mon_arm_equal",
    "mon_arm_differ",
    "mon_arm_sizes",
    "mon_wake_home_notice",
    "mon_wake_core_store",
    "mon_wake_atomic",
    "mon_notice_in_read_cycle",
    "mon_dr6_other_word",
    "mon_dr1_dirty_copy",
    "mon_overflow",
    "mon_dr7_clear_cycle",
    "mon_timeout",
    "mon_retry_full",
    "mon_reset_mid_traffic",
    "mon_first_cycle",
    "mon_random",
    "mon_wake_latency",
    "mon_wake_backpressure",
    "mon_timeout_meets_wake",
    "mon_hash_collision"
  };

  typedef struct {
    source_t source;
    tag_t tag;
    line_t line;
    word_idx_t word;
  } mon_arm_t;

  // Port events, sampled at the falling edge and numbered by the rising edge that transfers them
  longint unsigned mon_accept_edge[int unsigned];
  longint unsigned mon_rsp_edge[int unsigned];
  longint unsigned mon_read_edge[line_t];
  longint unsigned mon_read_data_edge[line_t];
  longint unsigned mon_acquire_edge[line_t];
  longint unsigned mon_grant_edge[line_t];
  longint unsigned mon_notice_edge[line_t];
  longint unsigned mon_notice_edges[line_t][$];

  always @(negedge clk) begin
    longint unsigned next_edge;
    int unsigned k;
    next_edge = env.cycle + 1;
    if (rst_n) begin
      if (core_req_valid && core_req_ready && core_req.opcode == OP_ARM)
        mon_accept_edge[int'({core_req.source, core_req.tag})] = next_edge;
      k = int'({core_rsp.source, core_rsp.tag});
      if (core_rsp_valid && mon_accept_edge.exists(k) && !mon_rsp_edge.exists(k))
        mon_rsp_edge[k] = next_edge;
      if (home_req_valid && home_req_ready) begin
        if (home_req.kind == HREQ_READ) mon_read_edge[home_req.line] = next_edge;
        else mon_acquire_edge[home_req.line] = next_edge;
      end
      if (home_rsp_valid && home_rsp_ready) begin
        if (home_rsp.kind == HRSP_READ_DATA) mon_read_data_edge[home_rsp.line] = next_edge;
        if (home_rsp.kind == HRSP_GRANT) mon_grant_edge[home_rsp.line] = next_edge;
      end
      if (home_notice_valid && home_notice_ready) begin
        mon_notice_edge[home_notice.line] = next_edge;
        mon_notice_edges[home_notice.line].push_back(next_edge);
      end
    end
  end

  // Common settings. The home answers within 10 cycles, so an arm with nothing ahead of it
  // on its line has read its value 80 cycles after it could start.
  task automatic mon_setup(int unsigned settle = 80);
    env.model.monitors_built = 1;
    env.model.mon_settle_cycles = settle;
    env.model.mon_wake_bound = 128;
    env.spread_sources = 0;
    random_home(10, 100);
  endtask

  int unsigned mon_tag_count[NumSources];

  function automatic tag_t mon_tag(source_t source);
    tag_t tag;
    do begin
      tag = tag_t'(mon_tag_count[source] % 64);
      mon_tag_count[source]++;
    end while (env.model.pending.exists({source, tag}) || env.tag_busy[source][tag]);
    answers.delete({source, tag});
    mon_accept_edge.delete({source, tag});
    mon_rsp_edge.delete({source, tag});
    return tag;
  endfunction

  // Value of a word as the model knows it: the ASU's own value while it holds the word
  function automatic data_t current_value(line_t line, word_idx_t word);
    candidate_t list[$];
    int last;
    if (env.model.epochs.exists(line) && env.model.epochs[line].size() > 0) begin
      last = env.model.epochs[line].size() - 1;
      if (!env.model.epochs[line][last].closed && env.model.epochs[line][last].word == word) begin
        env.model.closure(line, list);
        foreach (list[i]) if (list[i].epoch == last) return list[i].value;
      end
    end
    return env.model.image_word(word_addr(line, word));
  endfunction

  function automatic data_t compared_part(size_e size, logic upper, data_t word);
    if (size == SIZE_64) return word;
    return sign_extend32(upper ? word[63:32] : word[31:0]);
  endfunction

  // A 32-bit arm ignores data[63:32], so those bits are random
  function automatic data_t equal_operand(size_e size, logic upper, data_t word);
    if (size == SIZE_64) return word;
    return {$urandom, upper ? word[63:32] : word[31:0]};
  endfunction

  function automatic data_t differing_operand(size_e size, logic upper, data_t word);
    data_t flip = data_t'(1) << $urandom_range(size == SIZE_64 ? 63 : 31);
    return equal_operand(size, upper, word) ^ flip;
  endfunction

  function automatic mon_arm_t send_arm(size_e size, line_t line, word_idx_t word, logic upper,
                                        data_t expected, arg_t timeout, source_t source);
    mon_arm_t arm;
    tb_req_t r;
    arm.source = source;
    arm.tag = mon_tag(source);
    arm.line = line;
    arm.word = word;
    r = make_req(OP_ARM, size, make_addr(line, word, size == SIZE_32 ? upper : 1'b0), expected,
                 source, arm.tag);
    r.arg = timeout;
    env.push_request(DirectedPort, r);
    return arm;
  endfunction

  function automatic mon_arm_t arm_equal(size_e size, line_t line, word_idx_t word, logic upper,
                                         source_t source, arg_t timeout = 0);
    return send_arm(size, line, word, upper,
                    equal_operand(size, upper, current_value(line, word)), timeout, source);
  endfunction

  function automatic int unsigned arm_key(mon_arm_t arm);
    return {arm.source, arm.tag};
  endfunction

  // Waits until the model knows the arm has its value, or it is answered
  task automatic wait_arm_read(mon_arm_t arm, int unsigned timeout = 3000);
    for (int unsigned n = 0; n < timeout; n++) begin
      if (answered(arm.source, arm.tag) ||
          (mon_accept_edge.exists(arm_key(arm)) && env.model.arm_settled(arm.source, arm.tag)))
        return;
      @(posedge clk);
    end
    env.error($sformatf("arm source %0d tag %0d has not read its value after %0d cycles",
                        arm.source, arm.tag, timeout));
  endtask

  task automatic wait_arms_read(mon_arm_t arms[$]);
    foreach (arms[i]) wait_arm_read(arms[i]);
  endtask

  task automatic expect_waiting(mon_arm_t arm, string what);
    if (answered(arm.source, arm.tag))
      env.error($sformatf("%s: answered %s data %016h with no write to its line", what,
                          answers[arm_key(arm)].rsp.status.name(), answers[arm_key(arm)].rsp.data));
  endtask

  // A wake, or an answer at once when the write met the arm while it read its value
  task automatic expect_answered(mon_arm_t arm, string what, int unsigned limit = 200,
                                 bit wake_only = 1);
    core_rsp_t rsp;
    for (int unsigned n = 0; n < limit && !answered(arm.source, arm.tag); n++) @(posedge clk);
    if (!answered(arm.source, arm.tag)) begin
      env.error($sformatf("%s: arm source %0d tag %0d not answered %0d cycles after a write to line %09h",
                          what, arm.source, arm.tag, limit, arm.line));
      return;
    end
    wait_answer(arm.source, arm.tag, rsp);
    if (rsp.status != ST_OK || (wake_only && rsp.data != '0))
      env.error($sformatf("%s: expected a wake (OK data 0), seen %s data %016h", what,
                          rsp.status.name(), rsp.data));
  endtask

  task automatic expect_at_once(mon_arm_t arm, size_e size, logic upper, data_t word,
                                string what);
    expect_answer(arm.source, arm.tag, ST_OK, compared_part(size, upper, word), what);
  endtask

  // A notice on its own, as a home may send for a write that changed nothing. Pushed at the
  // falling edge, it is transferred at the second rising edge after.
  task automatic push_notice(line_t line);
    @(negedge clk);
    u_home.notice_out.push_back(line);
  endtask

  // A caching-core store that always raises a notice: the core drops its copy first
  int unsigned store_core = 0;

  function automatic void store_line(line_t line, word_idx_t word, data_t value);
    store_core = 1 - store_core;
    u_home.core_evict(line, int'(store_core));
    u_home.core_store(line, word, int'(store_core), value);
  endfunction

  // Requests other than armed monitors are answered and the requesters are idle
  task automatic wait_others_quiet(int unsigned timeout = 20_000);
    int unsigned calm = 0;
    for (int unsigned n = 0; n < timeout && calm < 4; n++) begin
      @(posedge clk);
      calm = (env.model.outstanding() == env.model.arms_outstanding() && env.requesters_idle() &&
              !core_req_valid) ? calm + 1 : 0;
    end
    if (calm < 4)
      env.error($sformatf("%0d requests besides %0d arms still outstanding",
                          env.model.outstanding() - env.model.arms_outstanding(),
                          env.model.arms_outstanding()));
  endtask

  // Writes every line that has an arm waiting and requires every arm answered
  task automatic mon_sweep(string what = "final sweep");
    bit done[word_addr_t];
    word_addr_t wa;
    int unsigned n;
    for (int round = 0; round < 2; round++) begin
      wait_others_quiet();
      if (env.model.arms_outstanding() == 0) return;
      done.delete();
      foreach (env.model.arms[k]) begin
        wa = word_addr(env.model.arms[k].line, env.model.arms[k].word);
        if (done.exists(wa)) continue;
        done[wa] = 1;
        store_line(env.model.arms[k].line, env.model.arms[k].word, {$urandom, $urandom});
      end
      for (n = 0; n < 3000 && env.model.arms_outstanding() != 0; n++) @(posedge clk);
    end
    if (env.model.arms_outstanding() != 0) begin
      n = 0;
      foreach (env.model.arms[k]) begin
        if (n++ < 5) env.error($sformatf("%s: %s still waiting after writes to its line", what,
                                         env.model.arm_text(k)));
      end
      env.error($sformatf("%s: %0d arms never answered", what, env.model.arms_outstanding()));
    end
  endtask

  // Another line with the same filter hash. Its upper bits are set, so fresh_line never
  // reaches it, and bit 33 is kept, so it stays out of the object window after reset.
  bit mon_colliding_used[line_t];

  function automatic line_t colliding_line(line_t line);
    line_t delta;
    line_t other;
    do begin
      delta = '0;
      delta[32:20] = 13'($urandom_range(1, 8191));
      delta[19:10] = 10'($urandom);
      delta[FilterIdxWidth-1:0] = env.model.filter_hash(delta);
      other = line ^ delta;
    end while (mon_colliding_used.exists(other));
    mon_colliding_used[other] = 1;
    if (env.model.filter_hash(other) != env.model.filter_hash(line))
      env.error($sformatf("lines %09h and %09h should share a hash", line, other));
    return other;
  endfunction

  // Every exact monitor armed on a line of its own
  task automatic fill_exact(ref mon_arm_t arms[$]);
    for (int i = 0; i < NumMonitors; i++)
      arms.push_back(arm_equal(SIZE_64, fresh_line(), word_idx_t'(i), 1'b0, source_t'(i)));
    wait_arms_read(arms);
    wait_cycles(20);
    foreach (arms[i]) expect_waiting(arms[i], "exact monitor");
  endtask

  // Arms equal and different

  task automatic test_mon_arm_equal();
    mon_arm_t arm;
    line_t line;
    word_idx_t word;
    size_e size;
    logic upper;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      word = word_idx_t'($urandom);
      size = (i % 3 == 0) ? SIZE_64 : SIZE_32;
      upper = size == SIZE_32 && i % 3 == 2;

      // Every fourth arm finds the word held by the ASU and compares it there
      if (i % 4 == 3) begin
        send(OP_AMO_ADD, SIZE_64, make_addr(line, word, 1'b0), 64'd3, 5'd20, 6'(i));
        wait_others_quiet();
        env.hit("mon_arm_on_held_word");
      end
      arm = arm_equal(size, line, word, upper, source_t'(i % 8), arg_t'(0));
      wait_arm_read(arm);
      wait_cycles(150);
      expect_waiting(arm, "arm equal to the word");
      store_line(line, word_idx_t'(word + 3'(i % 2)), {$urandom, $urandom});
      expect_answered(arm, $sformatf("arm %0d equal, then a store", i));
    end
    wait_others_quiet();
    flush_and_check();
    require_cover("mon_arm_on_held_word", 6);
  endtask

  task automatic test_mon_arm_differ();
    mon_arm_t arm;
    line_t line;
    word_idx_t word;
    size_e size;
    logic upper;
    data_t value;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      word = word_idx_t'($urandom);
      size = (i % 3 == 0) ? SIZE_64 : SIZE_32;
      upper = size == SIZE_32 && i % 3 == 2;
      if (i % 4 == 3) begin
        send(OP_AMO_XOR, SIZE_64, make_addr(line, word, 1'b0), {$urandom, $urandom}, 5'd20, 6'(i));
        wait_others_quiet();
      end
      value = current_value(line, word);
      arm = send_arm(size, line, word, upper, differing_operand(size, upper, value),
                     arg_t'($urandom_range(3)), source_t'(i % 8));
      expect_at_once(arm, size, upper, value, $sformatf("arm %0d differing by one bit", i));
    end
    wait_others_quiet();
    flush_and_check();
  endtask

  // 32-bit halves, sign extension and the ignored upper operand bits
  task automatic test_mon_arm_sizes();
    data_t patterns[4] = '{64'h1234_5678_9abc_def0, 64'h8000_0000_7fff_ffff,
                           64'hffff_ffff_0000_0000, 64'h0000_0001_8000_0001};
    mon_arm_t armed[$];
    mon_arm_t arm;
    line_t line;
    data_t value;
    mon_setup();
    foreach (patterns[p]) begin
      for (int held = 0; held < 2; held++) begin
        line = fresh_line();
        value = patterns[p];

        // The word gets its pattern from the ASU, or from a core store written back
        if (held) begin
          send(OP_AMO_SWAP, SIZE_64, make_addr(line, 3'd2, 1'b0), value, 5'd20, 6'(2 * p));
        end else begin
          u_home.core_store(line, 3'd2, 0, value);
          u_home.core_evict(line, 0);
        end
        wait_others_quiet();
        for (int n = 0; n < 200 && !u_home.line_idle(line); n++) @(posedge clk);
        if (current_value(line, 3'd2) != value)
          env.error($sformatf("setup: word holds %016h, expected %016h", current_value(line, 3'd2),
                              value));

        // Different in the compared part only
        arm = send_arm(SIZE_32, line, 3'd2, 1'b0, {~value[63:32], value[31:0] ^ 32'h1}, 0, 5'd1);
        expect_at_once(arm, SIZE_32, 1'b0, value, "32-bit lower half differs");
        arm = send_arm(SIZE_32, line, 3'd2, 1'b1, {value[31:0], value[63:32] ^ 32'h8000_0000}, 0,
                       5'd2);
        expect_at_once(arm, SIZE_32, 1'b1, value, "32-bit upper half differs");
        arm = send_arm(SIZE_64, line, 3'd2, 1'b0, value ^ 64'h8000_0000_0000_0000, 0, 5'd3);
        expect_at_once(arm, SIZE_64, 1'b0, value, "64-bit top bit differs");

        // Equal in the compared part, whatever the rest
        armed.push_back(send_arm(SIZE_32, line, 3'd2, 1'b0, {~value[63:32], value[31:0]}, 0, 5'd5));
        armed.push_back(send_arm(SIZE_32, line, 3'd2, 1'b1, {~value[31:0], value[63:32]}, 0, 5'd6));
        armed.push_back(send_arm(SIZE_64, line, 3'd2, 1'b0, value, 0, 5'd7));
        wait_arms_read(armed);
        wait_cycles(100);
        foreach (armed[i]) expect_waiting(armed[i], $sformatf("pattern %0d arm %0d", p, i));
        store_line(line, 3'd5, {$urandom, $urandom});
        foreach (armed[i]) expect_answered(armed[i], $sformatf("pattern %0d arm %0d", p, i));
        armed.delete();
      end
    end
    wait_others_quiet();
    flush_and_check();
  endtask

  // Wakes

  task automatic test_mon_wake_home_notice();
    mon_arm_t arms[$];
    line_t line;
    mon_setup();
    for (int i = 0; i < 16; i++) begin
      line = fresh_line();
      if (i % 2) begin
        send(OP_AMO_OR, SIZE_64, make_addr(line, 3'(i), 1'b0), 64'h10, 5'd20, 6'(i));
        wait_others_quiet();
      end

      // Up to three arms on the line, one of them on another word
      for (int n = 0; n <= i % 3; n++)
        arms.push_back(arm_equal(n == 2 ? SIZE_32 : SIZE_64, line, 3'(i + (n == 2)), 1'(n),
                                 source_t'(n + 1)));
      wait_arms_read(arms);
      wait_cycles(50);
      foreach (arms[n]) expect_waiting(arms[n], "before the notice");
      push_notice(line);
      foreach (arms[n]) expect_answered(arms[n], $sformatf("line %0d arm %0d, home notice", i, n));
      arms.delete();
    end
    wait_others_quiet();
    flush_and_check();
  endtask

  task automatic test_mon_wake_core_store();
    mon_arm_t arm;
    line_t line;
    word_idx_t word;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      word = word_idx_t'($urandom);

      // The ASU holds the line for the arm's word, for another word, or not at all
      if (i % 3 != 0) begin
        send(OP_AMO_ADD, SIZE_64, make_addr(line, i % 3 == 1 ? word : word_idx_t'(word + 1), 1'b0),
             64'd1, 5'd20, 6'(i));
        wait_others_quiet();
      end
      arm = arm_equal(i % 2 ? SIZE_32 : SIZE_64, line, word, 1'(i % 4 == 1), 5'd3);
      wait_arm_read(arm);
      wait_cycles(30);
      expect_waiting(arm, "before the core store");

      // The caching core stores to the arm's word, or to another word of the line
      u_home.core_store(line, i % 2 ? word : word_idx_t'(word + 4), i % 2, {$urandom, $urandom});
      expect_answered(arm, $sformatf("arm %0d, core store", i));
      // The other core loads the line, so both hold it shared and the arm's READ downgrades nothing
      if (i % 4 == 0) begin
        u_home.core_load(line, 1 - i % 2);
        for (int n = 0; n < 200 && !u_home.line_idle(line); n++) @(posedge clk);
        wait_cycles(10);
        arm = arm_equal(SIZE_64, line, word, 1'b0, 5'd4);
        wait_arm_read(arm);
        wait_cycles(30);
        expect_waiting(arm, "arm while the cores hold the line shared");
        u_home.core_store(line, word, i % 2, {$urandom, $urandom});
        expect_answered(arm, $sformatf("arm %0d, second core store", i));
      end
    end
    wait_others_quiet();
    flush_and_check();
    require_cover("home_core_store", 24);
  endtask

  task automatic test_mon_wake_atomic();
    mon_arm_t arm;
    line_t line;
    word_idx_t word;
    word_idx_t target;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      word = word_idx_t'($urandom);
      if (i % 3 != 0) begin
        send(OP_AMO_ADD, SIZE_64, make_addr(line, word, 1'b0), 64'd1, 5'd20, 6'(i));
        wait_others_quiet();
      end
      arm = arm_equal(i % 2 ? SIZE_32 : SIZE_64, line, word, 1'(i % 4 == 3), 5'd5);
      wait_arm_read(arm);
      wait_cycles(30);
      expect_waiting(arm, "before the atomic");

      // An atomic that changes the arm's word, the other half of it, or another word
      target = (i % 3 == 2) ? word_idx_t'(word + 2) : word;
      send(OP_AMO_ADD, i % 4 == 1 ? SIZE_32 : SIZE_64, make_addr(line, target, 1'(i % 8 == 5)),
           64'd7, 5'd21, 6'(i));
      expect_answered(arm, $sformatf("arm %0d, atomic on word %0d", i, target));
      env.hit(target == word ? "mon_wake_atomic_same_word" : "mon_wake_atomic_other_word");
    end
    wait_others_quiet();
    flush_and_check();
    require_cover("mon_wake_atomic_same_word", 8);
    require_cover("mon_wake_atomic_other_word", 4);
  endtask

  // C-M1: a notice swept over the cycles around the READ_DATA of the arm, then around the
  // GRANT of an atomic just ahead of the arm, then an atomic right behind an arm on a held word
  task automatic test_mon_notice_in_read_cycle();
    mon_arm_t arm;
    line_t line;
    longint unsigned read_edge;
    longint signed offset;
    longint signed last_offset;
    int unsigned read_latency;
    data_t value;
    mon_setup(120);
    fixed_home();
    read_latency = env.home_latency;

    for (int pass = 0; pass < 2; pass++) begin
      for (int target = -12; target <= 6; target++) begin
        line = fresh_line();
        arm = arm_equal(pass ? SIZE_32 : SIZE_64, line, 3'd1, 1'(pass), 5'd6);

        // The notice is pushed so that it is transferred target edges after READ_DATA
        do @(negedge clk);
        while (!(home_req_valid && home_req_ready && home_req.kind == HREQ_READ &&
                 home_req.line == line));
        read_edge = env.cycle + 1;
        repeat (int'(read_latency) + target - 1) @(negedge clk);
        u_home.notice_out.push_back(line);
        wait_cycles(4);
        expect_answered(arm, $sformatf("notice %0d edges from READ_DATA", target), 100, 0);
        if (!mon_read_data_edge.exists(line) || !mon_notice_edge.exists(line)) begin
          env.error("READ_DATA or notice of the swept line not seen");
          continue;
        end
        offset = longint'(mon_notice_edge[line]) - longint'(mon_read_data_edge[line]);
        if (mon_read_data_edge[line] != read_edge + read_latency)
          env.error($sformatf("READ_DATA %0d edges after READ, the fixed home gives %0d",
                              mon_read_data_edge[line] - read_edge, read_latency));
        env.hit($sformatf("mon_notice_read_data_%0d", offset));
      end
    end

    // Around the GRANT of an atomic that the arm follows on the line
    for (int target = -4; target <= 10; target++) begin
      line = fresh_line();
      value = current_value(line, 3'd4);
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd4, 1'b0), 64'd1, 5'd20, mon_tag(5'd20));
      arm = send_arm(SIZE_64, line, 3'd4, 1'b0, value + 1, 0, 5'd7);
      do @(negedge clk);
      while (!(home_req_valid && home_req_ready && home_req.kind == HREQ_ACQUIRE &&
               home_req.line == line));
      repeat (int'(env.home_latency) + target - 1) @(negedge clk);
      u_home.notice_out.push_back(line);
      wait_cycles(6);

      // The home's own notice for the GRANT is on the line as well. A notice well after the
      // GRANT is surely after the arm allocated its monitor, so it must reach the arm.
      if (!mon_grant_edge.exists(line) || !mon_notice_edges.exists(line)) begin
        env.error("GRANT or notice of the swept line not seen");
        continue;
      end
      last_offset = -100;
      foreach (mon_notice_edges[line][n]) begin
        offset = longint'(mon_notice_edges[line][n]) - longint'(mon_grant_edge[line]);
        env.hit($sformatf("mon_notice_grant_%0d", offset));
        if (offset > last_offset) last_offset = offset;
      end
      if (last_offset >= 6) expect_answered(arm, $sformatf("notice %0d edges after GRANT", last_offset), 100, 0);
    end
    mon_sweep("arms behind a granted atomic");

    // An atomic right behind an arm on the word the ASU holds
    for (int gap = 0; gap < 4; gap++) begin
      for (int rep = 0; rep < 3; rep++) begin
        line = fresh_line();
        send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd0, 1'b0), 64'd1, 5'd20, mon_tag(5'd20));
        wait_others_quiet();
        arm = arm_equal(SIZE_64, line, 3'd0, 1'b0, 5'd8);
        wait_cycles(gap);
        send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd0, 1'b0), 64'd1, 5'd21, mon_tag(5'd21));
        expect_answered(arm, $sformatf("atomic %0d cycles behind the arm", gap), 200, 0);
      end
    end
    wait_others_quiet();
    flush_and_check();
    for (int offset = -3; offset <= 3; offset++)
      require_cover($sformatf("mon_notice_read_data_%0d", offset), 2);
    for (int offset = -2; offset <= 4; offset++) require_cover($sformatf("mon_notice_grant_%0d", offset));
  endtask

  // C-DR6: the ASU holds word 0 and the arm is on another word
  task automatic test_mon_dr6_other_word();
    mon_arm_t arm;
    line_t line;
    word_idx_t other;
    data_t held;
    data_t value;
    int unsigned reads;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      other = word_idx_t'(1 + i % 7);
      send(OP_AMO_SWAP, SIZE_64, make_addr(line, 3'd0, 1'b0), {$urandom, $urandom}, 5'd20, 6'(i));
      wait_others_quiet();
      held = current_value(line, 3'd0);
      value = current_value(line, other);
      reads = env.covered("home_read");
      if (i % 2 == 0) begin
        // The held word equals the expected value, the arm's own word does not
        arm = send_arm(SIZE_64, line, other, 1'b0, held, 0, 5'd9);
        if (held == value) env.error("setup: both words hold the same value");
        expect_at_once(arm, SIZE_64, 1'b0, value, $sformatf("arm on word %0d, word 0 held", other));
      end else begin
        arm = send_arm(SIZE_64, line, other, 1'b0, value, 0, 5'd9);
        wait_arm_read(arm);
        wait_cycles(60);
        expect_waiting(arm, $sformatf("arm on word %0d equal, word 0 held", other));
        store_line(line, other, {$urandom, $urandom});
        expect_answered(arm, $sformatf("arm on word %0d", other));
      end
      if (env.covered("home_read") == reads) env.error("the arm on another word of a held line sent no READ");
    end
    wait_others_quiet();
    flush_and_check();
    require_cover("home_read", 24);
  endtask

  // C-DR1: the arm reads a line a caching core holds dirty
  task automatic test_mon_dr1_dirty_copy();
    mon_arm_t arm;
    line_t line;
    data_t value;
    word_idx_t word;
    int core;
    mon_setup();
    for (int i = 0; i < 24; i++) begin
      u_home.quiet_downgrade = i % 3 != 2;
      line = fresh_line();
      core = i % 2;
      word = word_idx_t'(i % 8);
      value = {$urandom, $urandom};
      u_home.core_store(line, word, core, value);
      for (int n = 0; n < 100 && !u_home.line_modified_by(line, core); n++) @(posedge clk);
      if (!u_home.line_modified_by(line, core)) env.error("setup: the core does not hold the line dirty");
      wait_cycles(10);

      // The arm's word, or another word of the line, equal to what the core holds
      arm = arm_equal(i % 4 == 1 ? SIZE_32 : SIZE_64, line, i % 2 ? word : word_idx_t'(word + 5),
                      1'(i % 8 == 5), 5'd10);
      wait_arm_read(arm);
      wait_cycles(20);
      if (u_home.quiet_downgrade) expect_waiting(arm, "arm against a dirty copy");

      // The same core stores again, now with a shared copy, or the other core stores
      u_home.core_store(line, word, i % 4 < 2 ? core : 1 - core, value + 1);
      expect_answered(arm, $sformatf("arm %0d against a dirty copy, core stores again", i), 200,
                      u_home.quiet_downgrade);
    end
    u_home.quiet_downgrade = 0;
    wait_others_quiet();
    flush_and_check();
    require_cover("home_read_downgrade", 24);
  endtask

  // Overflow slots and spurious wakes

  task automatic test_mon_overflow();
    mon_arm_t exact[$];
    mon_arm_t overflow[$];
    mon_arm_t arm;
    line_t lines[$];
    int unsigned spurious = 0;
    int unsigned woken;
    mon_setup();
    fill_exact(exact);

    // Armed monitors do not keep the block from going idle
    flush();
    csr_expect(RegStatus, 32'h1, 32'h1, "(IDLE with every exact monitor armed)");

    for (int round = 0; round < 6; round++) begin
      // One overflow arm per source. Every fourth source shares the line of the one before.
      overflow.delete();
      lines.delete();
      for (int s = 0; s < NumSources; s++) begin
        lines.push_back((s % 4 == 3) ? lines[s - 1] : fresh_line());
        overflow.push_back(arm_equal(s % 2 ? SIZE_32 : SIZE_64, lines[s], word_idx_t'(s), 1'(s % 4 == 1),
                                     source_t'(s)));
      end
      wait_arms_read(overflow);
      wait_cycles(20);
      foreach (overflow[s]) expect_waiting(overflow[s], $sformatf("overflow arm of source %0d", s));

      // Notices for half of the lines, one per cycle
      for (int s = round % 2; s < NumSources; s += 2) push_notice(lines[s]);
      wait_cycles(40);
      for (int s = round % 2; s < NumSources; s += 2)
        expect_answered(overflow[s], $sformatf("round %0d overflow arm of source %0d", round, s));

      // Arms of the other half may be woken by a filter collision or the shared line
      woken = 0;
      for (int s = 1 - round % 2; s < NumSources; s += 2) begin
        if (!answered(overflow[s].source, overflow[s].tag)) continue;
        if (lines[s] != lines[s ^ 1]) begin
          spurious++;
          env.hit("mon_overflow_spurious");
        end
        woken++;
      end
      $display("round %0d: %0d overflow arms without a notice were woken", round, woken);
      mon_sweep_lines(overflow);
      foreach (exact[i]) expect_waiting(exact[i], "exact monitor during the overflow rounds");
    end

    foreach (exact[i]) push_notice(exact[i].line);
    foreach (exact[i]) expect_answered(exact[i], "exact monitor");
    $display("%0d spurious overflow wakes in 6 rounds", spurious);
    mon_sweep();
    flush_and_check();
  endtask

  // Notices for the lines of the given arms, then every one of them answered
  task automatic mon_sweep_lines(mon_arm_t arms[$]);
    line_t done[$];
    mon_arm_t waiting[$];
    foreach (arms[i]) begin
      if (!env.model.arm_pending(arms[i].source, arms[i].tag)) continue;
      waiting.push_back(arms[i]);
      if (arms[i].line inside {done}) continue;
      push_notice(arms[i].line);
      done.push_back(arms[i].line);
    end
    foreach (waiting[i]) expect_answered(waiting[i], "line notice after the round", 200, 0);
  endtask

  // DR-7: overflow allocations on a line while its filter bit is hit and cleared
  task automatic test_mon_dr7_clear_cycle();
    mon_arm_t exact[$];
    mon_arm_t first[$];
    mon_arm_t second[$];
    line_t lines[$];
    int offsets[$];
    longint signed seen;
    mon_setup();
    fill_exact(exact);

    for (int trial = 0; trial < 12; trial++) begin
      first.delete();
      second.delete();
      lines.delete();
      offsets.delete();
      for (int i = 0; i < 8; i++) begin
        lines.push_back(fresh_line());
        first.push_back(arm_equal(SIZE_64, lines[i], 3'd0, 1'b0, source_t'(i)));
      end
      wait_arms_read(first);
      foreach (first[i]) expect_waiting(first[i], "first overflow arm");

      // Second overflow arms from other sources on the same lines. A beat and a notice pushed
      // at the same falling edge are transferred at the same rising edge, so each pair is
      // placed at a chosen distance, the notice up to 4 edges ahead of the arm.
      for (int i = 0; i < 8; i++) begin
        offsets.push_back((trial * 8 + i) % 17 - 4);
        @(negedge clk);
        if (offsets[i] < 0) begin
          u_home.notice_out.push_back(lines[i]);
          repeat (-offsets[i]) @(negedge clk);
        end
        second.push_back(arm_equal(SIZE_64, lines[i], word_idx_t'(1 + trial % 7), 1'b0,
                                   source_t'(16 + i)));
        if (offsets[i] >= 0) begin
          repeat (offsets[i]) @(negedge clk);
          u_home.notice_out.push_back(lines[i]);
        end
        wait_cycles(4);
      end
      wait_cycles(20);

      foreach (first[i]) expect_answered(first[i], $sformatf("trial %0d first arm %0d", trial, i));
      foreach (second[i]) begin
        if (mon_notice_edge.exists(lines[i]) && mon_accept_edge.exists(arm_key(second[i]))) begin
          seen = longint'(mon_notice_edge[lines[i]]) - longint'(mon_accept_edge[arm_key(second[i])]);
          env.hit($sformatf("mon_dr7_notice_after_arm_%0d", seen));
        end
      end

      // Whatever the second arms did, a later notice must reach every one still armed
      wait_arms_read(second);
      wait_cycles(20);
      mon_sweep_lines(second);
      foreach (exact[i]) expect_waiting(exact[i], "exact monitor during the trials");
    end

    foreach (exact[i]) push_notice(exact[i].line);
    foreach (exact[i]) expect_answered(exact[i], "exact monitor");
    mon_sweep();
    flush_and_check();
    for (int d = -3; d <= 12; d++) require_cover($sformatf("mon_dr7_notice_after_arm_%0d", d));
  endtask

  // Overflow arms on different lines of one hash. A write to any of the lines wakes them all,
  // and those on the other lines are spurious wakes.
  task automatic test_mon_hash_collision();
    mon_arm_t exact[$];
    mon_arm_t group[$];
    mon_arm_t first[$];
    mon_arm_t second[$];
    mon_arm_t arm;
    mon_arm_t control;
    line_t lines[$];
    line_t written;
    line_t third;
    int offset;
    longint signed seen;
    tag_t tag;
    int unsigned spurious = 0;
    string writers[3] = '{"home notice", "core store", "ASU atomic"};
    string what;
    mon_setup();
    fill_exact(exact);

    // Two overflow arms on each of three lines of one hash, and one on a line of another hash
    for (int round = 0; round < 16; round++) begin
      group.delete();
      lines.delete();
      lines.push_back(fresh_line());
      lines.push_back(colliding_line(lines[0]));
      lines.push_back(colliding_line(lines[0]));
      for (int n = 0; n < 6; n++)
        group.push_back(arm_equal(n % 2 ? SIZE_32 : SIZE_64, lines[n / 2], word_idx_t'(n + round),
                                  1'(n % 4 == 1), source_t'(n + 8 * (round % 4))));
      control = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, source_t'(6 + 8 * (round % 4)));
      wait_arms_read(group);
      wait_arm_read(control);
      wait_cycles(20);
      foreach (group[n]) expect_waiting(group[n], $sformatf("round %0d overflow arm %0d", round, n));

      // The written line is one of the three or a fourth line of the hash without an arm
      written = (round % 4 == 3) ? colliding_line(lines[0]) : lines[round % 4];
      what = $sformatf("round %0d, %s on line %09h of hash %03h", round, writers[round % 3], written,
                       env.model.filter_hash(written));
      case (round % 3)
        0: push_notice(written);
        1: store_line(written, word_idx_t'(round), {$urandom, $urandom});
        default: begin
          tag = mon_tag(5'd30);
          send(OP_AMO_ADD, SIZE_64, make_addr(written, word_idx_t'(round + 3), 1'b0), 64'd5, 5'd30,
               tag);
        end
      endcase
      foreach (group[n]) begin
        expect_answered(group[n], $sformatf("%s, arm %0d on line %09h", what, n, group[n].line));
        if (group[n].line != written) begin
          spurious++;
          env.hit("mon_hash_spurious_wake");
        end
      end
      wait_cycles(20);
      expect_waiting(control, $sformatf("%s, arm on line %09h of hash %03h", what, control.line,
                                        env.model.filter_hash(control.line)));
      push_notice(control.line);
      expect_answered(control, "arm of another hash");
      wait_others_quiet();
    end
    foreach (exact[i]) expect_waiting(exact[i], "exact monitor during the rounds");

    // An exact monitor compares its whole line. A notice on its line still wakes the overflow
    // arms of its hash.
    for (int i = 0; i < 4; i++) begin
      arm = arm_equal(SIZE_64, colliding_line(exact[i].line), 3'd2, 1'b0, source_t'(i));
      wait_arm_read(arm);
      wait_cycles(20);
      expect_waiting(arm, "overflow arm on the hash of an exact monitor");
      push_notice(arm.line);
      expect_answered(arm, "overflow arm on the hash of an exact monitor");
      wait_cycles(30);
      expect_waiting(exact[i], $sformatf("exact monitor %0d after a notice to another line of its hash", i));

      arm = arm_equal(SIZE_32, colliding_line(exact[i].line), 3'd3, 1'b1, source_t'(i));
      wait_arm_read(arm);
      wait_cycles(20);
      push_notice(exact[i].line);
      expect_answered(exact[i], $sformatf("exact monitor %0d", i));
      expect_answered(arm, "overflow arm woken by the line of an exact monitor");
      spurious++;
      env.hit("mon_hash_spurious_wake");
      env.hit("mon_hash_exact_line");

      // The freed exact monitor is taken again
      exact[i] = arm_equal(SIZE_64, fresh_line(), word_idx_t'(i), 1'b0, source_t'(i));
      wait_arm_read(exact[i]);
      wait_cycles(20);
      expect_waiting(exact[i], "exact monitor taken again");
    end

    // DR-7 across lines: a second overflow arm on another line of the hash allocates while
    // the notice for the first arm's line hits and clears the filter bit
    for (int trial = 0; trial < 12; trial++) begin
      first.delete();
      second.delete();
      lines.delete();
      for (int i = 0; i < 8; i++) begin
        lines.push_back(fresh_line());
        first.push_back(arm_equal(SIZE_64, lines[i], 3'd0, 1'b0, source_t'(i)));
      end
      wait_arms_read(first);
      foreach (first[i]) expect_waiting(first[i], "first overflow arm");

      for (int i = 0; i < 8; i++) begin
        offset = (trial * 8 + i) % 17 - 4;
        @(negedge clk);
        if (offset < 0) begin
          u_home.notice_out.push_back(lines[i]);
          repeat (-offset) @(negedge clk);
        end
        second.push_back(arm_equal(SIZE_64, colliding_line(lines[i]), word_idx_t'(1 + trial % 7),
                                   1'b0, source_t'(16 + i)));
        if (offset >= 0) begin
          repeat (offset) @(negedge clk);
          u_home.notice_out.push_back(lines[i]);
        end
        wait_cycles(4);
      end
      wait_cycles(20);

      foreach (first[i]) expect_answered(first[i], $sformatf("trial %0d first arm %0d", trial, i));
      foreach (second[i]) begin
        if (mon_notice_edge.exists(lines[i]) && mon_accept_edge.exists(arm_key(second[i]))) begin
          seen = longint'(mon_notice_edge[lines[i]]) - longint'(mon_accept_edge[arm_key(second[i])]);
          env.hit($sformatf("mon_hash_dr7_notice_after_arm_%0d", seen));
        end
      end

      // A second arm still armed must be reached by the next notice on its hash, which is its
      // own line in even trials and a third line of the hash in odd ones
      wait_arms_read(second);
      wait_cycles(20);
      foreach (second[i]) begin
        if (!env.model.arm_pending(second[i].source, second[i].tag)) continue;
        env.hit("mon_hash_dr7_still_armed");
        third = (trial % 2) ? colliding_line(lines[i]) : second[i].line;
        push_notice(third);
        expect_answered(second[i], $sformatf("trial %0d second arm %0d on line %09h, notice on %09h",
                                             trial, i, second[i].line, third), 200, 0);
      end
      foreach (exact[i]) expect_waiting(exact[i], "exact monitor during the trials");
    end

    foreach (exact[i]) push_notice(exact[i].line);
    foreach (exact[i]) expect_answered(exact[i], "exact monitor");
    $display("%0d spurious overflow wakes from other lines of the hash", spurious);
    mon_sweep();
    flush_and_check();
    require_cover("mon_hash_spurious_wake", 40);
    require_cover("mon_hash_exact_line", 4);
    require_cover("mon_hash_dr7_still_armed", 8);
    for (int d = -3; d <= 12; d++) require_cover($sformatf("mon_hash_dr7_notice_after_arm_%0d", d));
  endtask

  // Timeouts

  task automatic test_mon_timeout();
    int unsigned dividers[3] = '{1, 5, 64};
    int unsigned timeouts[6] = '{1, 2, 3, 10, 40, 255};
    mon_arm_t arms[$];
    arg_t args[$];
    mon_arm_t arm;
    core_rsp_t rsp;
    longint unsigned elapsed;
    longint unsigned low;
    longint unsigned high;
    mon_setup();
    env.model.mon_timeout_slack = 60;

    foreach (dividers[d]) begin
      csr_write(RegTickDiv, dividers[d]);
      wait_cycles(4);
      arms.delete();
      args.delete();
      foreach (timeouts[t]) begin
        if (dividers[d] * timeouts[t] > 6000) continue;
        for (int rep = 0; rep < 3; rep++) begin
          args.push_back(arg_t'(timeouts[t]));
          arms.push_back(arm_equal(rep == 1 ? SIZE_32 : SIZE_64, fresh_line(), word_idx_t'(rep), 1'b0,
                                   source_t'(arms.size()), arg_t'(timeouts[t])));
        end
      end

      // An arm without timeout beside them
      arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, 5'd31, 0);
      foreach (arms[i]) begin
        wait_answer(arms[i].source, arms[i].tag, rsp, 20_000);
        if (rsp.status != ST_TIMEOUT || rsp.data != '0) begin
          env.error($sformatf("TICK_DIV %0d timeout %0d: expected TIMEOUT data 0, seen %s data %016h",
                              dividers[d], args[i], rsp.status.name(), rsp.data));
          continue;
        end
        elapsed = mon_rsp_edge[arm_key(arms[i])] - mon_accept_edge[arm_key(arms[i])];
        low = (args[i] > 1) ? (args[i] - 2) * dividers[d] : 0;
        high = (args[i] + 1) * dividers[d] + 60;
        if (elapsed < low || elapsed > high)
          env.error($sformatf("TICK_DIV %0d timeout %0d: TIMEOUT %0d cycles after acceptance, expected %0d to %0d",
                              dividers[d], args[i], elapsed, low, high));
        env.hit($sformatf("mon_timeout_div_%0d", dividers[d]));
      end
      expect_waiting(arm, "arm without timeout");
      push_notice(arm.line);
      expect_answered(arm, "arm without timeout");
    end

    // TICK_DIV 0 stops every timeout
    csr_write(RegTickDiv, 0);
    wait_cycles(4);
    arms.delete();
    for (int i = 0; i < 4; i++) arms.push_back(arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, source_t'(i), arg_t'(1 + i)));
    wait_arms_read(arms);
    wait_cycles(3000);
    foreach (arms[i]) begin
      expect_waiting(arms[i], "timeout with TICK_DIV 0");
      push_notice(arms[i].line);
    end
    foreach (arms[i]) expect_answered(arms[i], "arm with TICK_DIV 0");
    csr_write(RegTickDiv, TickDivReset);
    wait_others_quiet();
    flush_and_check();
    foreach (dividers[d]) require_cover($sformatf("mon_timeout_div_%0d", dividers[d]), 12);
  endtask

  // RETRY with every monitor busy, and the quota an arm holds until it is armed
  task automatic test_mon_retry_full();
    mon_arm_t exact[$];
    mon_arm_t overflow[$];
    mon_arm_t arm;
    line_t refused[$];
    tag_t tag;
    mon_setup();

    // QUOTA 1: an arm still reading holds the place, an armed one does not
    fixed_home();
    csr_write(RegQuota, 1);
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, 5'd9);
    tag = mon_tag(5'd9);
    send(OP_AMO_ADD, SIZE_64, make_addr(fresh_line(), 3'd0, 1'b0), 64'd1, 5'd9, tag);
    expect_status(5'd9, tag, ST_RETRY, "atomic behind an arm that is still reading, QUOTA 1");
    wait_arm_read(arm);
    wait_cycles(20);
    expect_waiting(arm, "arm under QUOTA 1");
    tag = mon_tag(5'd9);
    send(OP_AMO_ADD, SIZE_64, make_addr(fresh_line(), 3'd0, 1'b0), 64'd1, 5'd9, tag);
    expect_status(5'd9, tag, ST_OK, "atomic beside an armed monitor, QUOTA 1");
    push_notice(arm.line);
    expect_answered(arm, "arm under QUOTA 1");
    csr_write(RegQuota, QuotaReset);
    random_home(10, 100);

    // Every exact monitor, then the overflow slots of sources 0 to 3
    fill_exact(exact);
    for (int s = 0; s < 4; s++) overflow.push_back(arm_equal(SIZE_64, fresh_line(), 3'd1, 1'b0, source_t'(s)));
    wait_arms_read(overflow);
    wait_cycles(10);
    foreach (overflow[s]) expect_waiting(overflow[s], $sformatf("overflow arm of source %0d", s));

    // Sources 0 to 3 are full, on any line and even on the line of their own overflow arm
    for (int s = 0; s < 4; s++) begin
      arm = arm_equal(SIZE_64, s % 2 ? overflow[s].line : fresh_line(), 3'd2, 1'b0, source_t'(s));
      expect_status(arm.source, arm.tag, ST_RETRY, $sformatf("source %0d with its overflow slot busy", s));
      env.hit("mon_retry_full");
      if (s % 2 == 0) refused.push_back(arm.line);
    end

    // A RETRY leaves nothing armed, so a write to its line answers nothing
    foreach (refused[i]) store_line(refused[i], 3'd2, {$urandom, $urandom});
    wait_cycles(100);

    // Source 4 still has its overflow slot
    arm = arm_equal(SIZE_32, fresh_line(), 3'd3, 1'b1, 5'd4);
    wait_arm_read(arm);
    wait_cycles(10);
    expect_waiting(arm, "overflow arm of source 4");
    overflow.push_back(arm);

    // A woken exact monitor is free again for a source whose overflow slot is busy
    push_notice(exact[7].line);
    expect_answered(exact[7], "exact monitor 7");
    arm = arm_equal(SIZE_64, fresh_line(), 3'd4, 1'b0, 5'd0);
    wait_arm_read(arm);
    wait_cycles(10);
    expect_waiting(arm, "arm on the freed exact monitor");
    exact[7] = arm;

    // A woken overflow slot is free again too
    push_notice(overflow[1].line);
    expect_answered(overflow[1], "overflow arm of source 1");
    arm = arm_equal(SIZE_64, fresh_line(), 3'd5, 1'b0, 5'd1);
    wait_arm_read(arm);
    wait_cycles(10);
    expect_waiting(arm, "arm on the freed overflow slot");
    overflow[1] = arm;

    mon_sweep();
    flush_and_check();
    require_cover("mon_retry_full", 4);
  endtask

  // Random arms from sources 8 to 31 beside the cores' atomics
  bit mon_traffic_run = 0;
  int unsigned mon_traffic_sent = 0;
  int unsigned mon_traffic_limit = 800;
  int unsigned mon_collide_pct = 20;
  addr_t mon_quiet_pool[$];

  // Lines that only arms and the caching cores touch, so that some arms time out
  function automatic void use_quiet_lines(int unsigned lines);
    line_t line;
    mon_quiet_pool.delete();
    for (int l = 0; l < int'(lines); l++) begin
      line = fresh_line();
      for (int w = 0; w < WordsPerLine; w++) mon_quiet_pool.push_back(make_addr(line, word_idx_t'(w), 1'b0));
      env.cache_lines.push_back(line);
    end
  endfunction

  task automatic mon_arm_traffic(int unsigned max_arms, int unsigned rate_pct);
    source_t source;
    size_e size;
    logic upper;
    addr_t base;
    data_t value;
    arg_t timeout;
    mon_arm_t arm;
    line_t partner[line_t];
    line_t line;
    mon_traffic_sent = 0;

    // A line of the same hash beside every busy and quiet line, which only arms and the final
    // sweep touch, so that overflow arms on it are woken by the other line's writes
    foreach (env.address_pool[i]) begin
      line = addr_line(env.address_pool[i]);
      if (!partner.exists(line)) partner[line] = colliding_line(line);
    end
    foreach (mon_quiet_pool[i]) begin
      line = addr_line(mon_quiet_pool[i]);
      if (!partner.exists(line)) partner[line] = colliding_line(line);
    end

    while (mon_traffic_run) begin
      @(posedge clk);
      if (env.model.arms_outstanding() >= max_arms || env.beat_queue[DirectedPort].size() > 2 ||
          mon_traffic_sent >= mon_traffic_limit)
        continue;
      if ($urandom_range(99) >= rate_pct || env.address_pool.size() == 0) continue;
      source = source_t'(NumCores + $urandom_range(NumSources - NumCores - 1));
      if (mon_quiet_pool.size() > 0 && $urandom_range(99) < 40)
        base = mon_quiet_pool[$urandom_range(mon_quiet_pool.size() - 1)];
      else base = env.address_pool[$urandom_range(env.address_pool.size() - 1)];
      if ($urandom_range(99) < mon_collide_pct) begin
        base = make_addr(partner[addr_line(base)], addr_word(base), 1'b0);
        env.hit("mon_arm_colliding_line");
      end
      size = $urandom_range(1) ? SIZE_64 : SIZE_32;
      upper = size == SIZE_32 && $urandom_range(1);
      value = current_value(addr_line(base), addr_word(base));
      timeout = ($urandom_range(99) < 70) ? arg_t'(0) : arg_t'(1 + $urandom_range(30));
      arm = send_arm(size, addr_line(base), addr_word(base), upper,
                     ($urandom_range(99) < 70) ? equal_operand(size, upper, value) :
                                                 differing_operand(size, upper, value),
                     timeout, source);
      mon_traffic_sent++;
    end
  endtask

  // Cores run their atomics while arms come from the directed port. Armed monitors stay
  // outstanding, so this does not wait for every request as run_traffic does.
  task automatic run_mixed(int unsigned ops_per_core, int unsigned max_arms, int unsigned rate_pct);
    bit done = 0;
    longint unsigned start = env.cycle;
    foreach (env.issued[i]) env.issued[i] = 0;
    env.ops_per_core = ops_per_core;
    env.generate_requests = 1;
    mon_traffic_run = 1;
    fork
      mon_arm_traffic(max_arms, rate_pct);
      quiet_notices(40);
      begin
        while (!done && env.cycle - start < 500_000) begin
          @(posedge clk);
          done = 1;
          for (int i = 0; i < NumCores; i++)
            if (env.core_mask[i] && env.issued[i] < ops_per_core) done = 0;
        end
        if (!done) env.error("traffic did not complete in time");
        mon_traffic_run = 0;
      end
    join
    wait_others_quiet(200_000);
    env.generate_requests = 0;
  endtask

  // Notices without a change of value on the quiet lines, which the ASU never holds
  task automatic quiet_notices(int unsigned period);
    while (mon_traffic_run) begin
      wait_cycles(1 + $urandom_range(2 * period));
      if (mon_quiet_pool.size() > 0)
        push_notice(addr_line(mon_quiet_pool[$urandom_range(mon_quiet_pool.size() - 1)]));
    end
  endtask

  // Every seed draws its own mix. The settle bound grows with the home's latency and
  // readiness, which decide how long an arm at the front of its line takes to read.
  task automatic test_mon_random();
    int unsigned latency = 4 + $urandom_range(36);
    int unsigned ready = 50 + $urandom_range(50);
    int unsigned lines = 4 + $urandom_range(8);
    int unsigned words = 1 + $urandom_range(3);
    int unsigned dividers[3] = '{8, 16, 32};
    mon_setup(6 * latency + 150);
    random_home(latency, ready);
    csr_write(RegTickDiv, dividers[$urandom_range(2)]);
    csr_write(RegQuota, 2 + $urandom_range(2));
    env.model.mon_timeout_slack = 2000;
    use_lines(lines, words);
    use_quiet_lines(6);
    env.cache_rate_permille = $urandom_range(40);
    env.rsp_ready_pct = 30 + $urandom_range(70);
    env.max_outstanding = 2 + $urandom_range(4);
    $display("mix: %0d lines x %0d words, home latency up to %0d, ready %0d%%, core traffic %0d/1000, responses %0d%%",
             lines, words, latency, ready, env.cache_rate_permille, env.rsp_ready_pct);
    run_mixed(300, 40, 30);
    mon_sweep();
    flush_and_check();
    $display("%0d arms sent", mon_traffic_sent);
    if (env.model.arm_wakes < 20 || env.model.arm_immediate < 20 || env.model.arm_timeouts < 5)
      env.error($sformatf("too few arms of each outcome: %s", env.model.arm_summary()));
    require_cover("mon_arm_colliding_line", 40);
    if (env.model.arm_collision_wakes < 5)
      env.error($sformatf("too few wakes by another line of the hash: %s", env.model.arm_summary()));
  endtask

  // Resets with monitors armed, and an arm held on the channel through each
  task automatic test_mon_reset_mid_traffic();
    mon_arm_t arm;
    line_t line;
    data_t value;
    for (int round = 0; round < 3; round++) begin
      mon_setup(400);
      random_home(30, 80);
      use_lines(8, 2);
      env.cache_rate_permille = 20;
      env.rsp_ready_pct = 70;
      env.cache_stop = 0;
      csr_write(RegTickDiv, 32);
      env.ops_per_core = 100_000;
      env.generate_requests = 1;
      mon_traffic_run = 1;
      fork
        mon_arm_traffic(24, 40);
        begin
          wait_cycles(400 + $urandom_range(800));
          mon_traffic_run = 0;
        end
      join
      env.generate_requests = 0;
      if (env.model.arms_outstanding() == 0) env.error("no arm outstanding at the reset");

      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 2 + $urandom_range(20));
        begin
          wait_cycles(1);
          line = fresh_line();
          value = current_value(line, 3'd2);
          arm = send_arm(SIZE_64, line, 3'd2, 1'b0, value ^ 64'h4, 0, 5'd17);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      expect_at_once(arm, SIZE_64, 1'b0, value, "arm held through reset");
      env.hit("reset_under_traffic");

      // Monitors armed before the reset are gone, so a write to their lines answers nothing
      mon_setup(400);
      foreach (env.address_pool[i]) store_line(addr_line(env.address_pool[i]), 3'd0, {$urandom, $urandom});
      wait_cycles(300);
    end

    mon_setup(400);
    use_lines(8, 2);
    env.cache_stop = 0;
    run_mixed(150, 24, 30);
    mon_sweep();
    flush_and_check();
  endtask

  // An arm presented through reset is taken at the fourth edge and answered
  task automatic test_mon_first_cycle();
    mon_arm_t arm;
    line_t line;
    data_t value;
    mon_setup();
    for (int round = 0; round < 4; round++) begin
      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 2 + round);
        begin
          wait_cycles(1);
          line = fresh_line();
          value = current_value(line, 3'd3);
          if (round % 2) arm = arm_equal(SIZE_64, line, 3'd3, 1'b0, 5'd1);
          else arm = send_arm(SIZE_32, line, 3'd3, 1'b1, differing_operand(SIZE_32, 1'b1, value), 0, 5'd1);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      mon_setup();
      if (round % 2) begin
        wait_arm_read(arm);
        wait_cycles(20);
        expect_waiting(arm, "arm taken in the first cycle");
        push_notice(line);
        expect_answered(arm, "arm taken in the first cycle");
      end else begin
        expect_at_once(arm, SIZE_32, 1'b1, value, "arm taken in the first cycle");
      end
      if (first_request_edge != FirstTransferEdge)
        env.error($sformatf("arm taken at edge %0d after rst_ni rose, expected %0d",
                            first_request_edge, FirstTransferEdge));
      wait_others_quiet();
    end
    flush_and_check();
  endtask

  // From the notice handshake to the wake's response valid, on an idle port
  task automatic test_mon_wake_latency();
    mon_arm_t exact[$];
    mon_arm_t arm;
    longint unsigned latency;
    longint unsigned worst = 0;
    longint unsigned worst_overflow = 0;
    mon_setup();
    for (int i = 0; i < 16; i++) begin
      arm = arm_equal(i % 2 ? SIZE_32 : SIZE_64, fresh_line(), word_idx_t'(i), 1'b0, source_t'(i));
      wait_arm_read(arm);
      wait_cycles(20);
      push_notice(arm.line);
      expect_answered(arm, "latency sample");
      latency = mon_rsp_edge[arm_key(arm)] - mon_notice_edge[arm.line];
      if (latency > worst) worst = latency;
    end

    // Overflow slots
    fill_exact(exact);
    for (int i = 0; i < 16; i++) begin
      arm = arm_equal(SIZE_64, fresh_line(), word_idx_t'(i), 1'b0, source_t'(i));
      wait_arm_read(arm);
      wait_cycles(20);
      push_notice(arm.line);
      expect_answered(arm, "overflow latency sample");
      latency = mon_rsp_edge[arm_key(arm)] - mon_notice_edge[arm.line];
      if (latency > worst_overflow) worst_overflow = latency;
    end
    foreach (exact[i]) push_notice(exact[i].line);
    foreach (exact[i]) expect_answered(exact[i], "exact monitor");
    metric("mon_wake_latency_cycles", real'(worst), "cycles", "<=", 10.0);
    metric("mon_overflow_wake_latency_cycles", real'(worst_overflow), "cycles", "<=", 10.0);
    flush_and_check();
  endtask

  // Every monitor woken while the response channel is stalled, with atomics waiting too
  task automatic test_mon_wake_backpressure();
    mon_arm_t exact[$];
    mon_arm_t overflow[$];
    line_t line;
    mon_setup();
    for (int round = 0; round < 3; round++) begin
      exact.delete();
      overflow.delete();
      fill_exact(exact);
      for (int s = 0; s < NumSources; s++)
        overflow.push_back(arm_equal(SIZE_64, fresh_line(), 3'd6, 1'b0, source_t'(s)));
      wait_arms_read(overflow);
      wait_cycles(20);

      env.rsp_stall = 1;
      line = fresh_line();
      for (int n = 0; n < 8; n++)
        send(OP_AMO_ADD, SIZE_64, make_addr(line, word_idx_t'(n % 2), 1'b0), 64'd1, 5'(n),
             mon_tag(5'(n)));
      foreach (exact[i]) begin
        if ((i + round) % 3 == 0) store_line(exact[i].line, 3'd1, {$urandom, $urandom});
        else push_notice(exact[i].line);
      end
      foreach (overflow[i]) push_notice(overflow[i].line);
      wait_cycles(300 + 200 * round);
      env.hit("mon_wake_backpressure");
      env.rsp_stall = 0;
      foreach (exact[i]) expect_answered(exact[i], $sformatf("round %0d exact monitor %0d", round, i), 400);
      foreach (overflow[i]) expect_answered(overflow[i], $sformatf("round %0d overflow arm %0d", round, i), 400);
    end
    wait_others_quiet();
    flush_and_check();
    require_cover("response_backpressure", 100);
  endtask

  // A notice swept over the cycles around the timeout, so the wake and the timeout meet
  task automatic test_mon_timeout_meets_wake();
    mon_arm_t arm;
    core_rsp_t rsp;
    longint unsigned due;
    int unsigned timeouts = 0;
    int unsigned wakes = 0;
    mon_setup();
    fixed_home();
    csr_write(RegTickDiv, 3);
    wait_cycles(4);

    // The first arm measures when a timeout of 6 ticks answers
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, 5'd1, arg_t'(6));
    wait_answer(arm.source, arm.tag, rsp);
    if (rsp.status != ST_TIMEOUT) env.error($sformatf("calibration arm answered %s", rsp.status.name()));
    due = mon_rsp_edge[arm_key(arm)] - mon_accept_edge[arm_key(arm)];
    $display("timeout of 6 ticks of 3 cycles answered %0d cycles after acceptance", due);

    for (int rep = 0; rep < 3; rep++) begin
      for (int offset = -14; offset <= 4; offset++) begin
        arm = arm_equal(rep == 1 ? SIZE_32 : SIZE_64, fresh_line(), 3'd0, 1'(rep == 2), 5'd2, arg_t'(6));
        while (!mon_accept_edge.exists(arm_key(arm))) @(negedge clk);
        repeat (int'(due) + offset - 2) @(negedge clk);
        u_home.notice_out.push_back(arm.line);
        wait_answer(arm.source, arm.tag, rsp);
        if (rsp.status == ST_TIMEOUT) begin
          timeouts++;
          if (mon_notice_edge.exists(arm.line) &&
              mon_notice_edge[arm.line] + 16 < mon_rsp_edge[arm_key(arm)])
            env.error($sformatf("offset %0d: TIMEOUT %0d cycles after a notice for the line", offset,
                                mon_rsp_edge[arm_key(arm)] - mon_notice_edge[arm.line]));
        end else if (rsp.status == ST_OK && rsp.data == '0) wakes++;
        else env.error($sformatf("offset %0d: expected TIMEOUT or a wake, seen %s data %016h", offset,
                                 rsp.status.name(), rsp.data));

        // Exactly one answer: a second one would reach the model as unexpected
        wait_cycles(30);
      end
    end
    $display("%0d answered TIMEOUT, %0d woken", timeouts, wakes);
    if (timeouts == 0 || wakes == 0) env.error("the sweep did not reach both outcomes");
    csr_write(RegTickDiv, TickDivReset);
    wait_others_quiet();
    flush_and_check();
  endtask

  // A string literal in a wait condition gives broken C++ in this simulator, so the test is
  // picked by its index in the name list
  int selected_mon = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (mon_test_names[i]) if (mon_test_names[i] == selected_name) selected_mon = i;
  end

  initial begin
    wait (selected_mon == 0);
    test_mon_arm_equal();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 1);
    test_mon_arm_differ();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 2);
    test_mon_arm_sizes();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 3);
    test_mon_wake_home_notice();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 4);
    test_mon_wake_core_store();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 5);
    test_mon_wake_atomic();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 6);
    test_mon_notice_in_read_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 7);
    test_mon_dr6_other_word();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 8);
    test_mon_dr1_dirty_copy();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 9);
    test_mon_overflow();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 10);
    test_mon_dr7_clear_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 11);
    test_mon_timeout();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 12);
    test_mon_retry_full();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 13);
    test_mon_reset_mid_traffic();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 14);
    test_mon_first_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 15);
    test_mon_random();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 16);
    test_mon_wake_latency();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 17);
    test_mon_wake_backpressure();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 18);
    test_mon_timeout_meets_wake();
    test_done = 1;
  end

  initial begin
    wait (selected_mon == 19);
    test_mon_hash_collision();
    test_done = 1;
  end
