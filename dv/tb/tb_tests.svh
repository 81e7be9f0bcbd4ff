// Tests of tb_top, selected with +test=<name>

  // Address pools
  line_t next_line = '0;

  function automatic line_t fresh_line();
    next_line++;
    return next_line;
  endfunction

  // A block of lines with the given number of distinct words each, also used by the caching cores
  function automatic void use_lines(int unsigned lines, int unsigned words);
    word_idx_t order[$];
    env.address_pool.delete();
    env.cache_lines.delete();
    for (int l = 0; l < int'(lines); l++) begin
      line_t line = fresh_line();
      order.delete();
      for (int w = 0; w < WordsPerLine; w++) order.push_back(word_idx_t'(w));
      order.shuffle();
      for (int w = 0; w < int'(words); w++) env.address_pool.push_back(make_addr(line, order[w], 1'b0));
      env.cache_lines.push_back(line);
    end
  endfunction

  function automatic void random_home(int unsigned latency_max = 40, int unsigned ready_pct = 70);
    env.home_fixed = 0;
    env.home_latency_min = 1;
    env.home_latency_max = latency_max;
    env.home_req_ready_pct = ready_pct;
    env.home_rel_ready_pct = ready_pct;
  endfunction

  function automatic void fixed_home();
    env.home_fixed = 1;
    env.home_latency = 24;
  endfunction

  function automatic void require_every_operation();
    string names[] = '{"SWAP", "ADD", "XOR", "AND", "OR", "MIN", "MAX", "MINU", "MAXU", "CAS"};
    foreach (names[i]) begin
      require_cover($sformatf("response_ok_%s_32", names[i]));
      require_cover($sformatf("response_ok_%s_64", names[i]));
    end
  endfunction

  // Directed requests
  function automatic tb_req_t make_req(logic [4:0] opcode, size_e size, addr_t addr, data_t data,
                                       source_t source, tag_t tag, data_t data_new = '0);
    tb_req_t r;
    r.serial = 0;
    r.requester = DirectedPort;
    r.opcode = opcode;
    r.size = size;
    r.addr = addr;
    r.data = data;
    r.data_new = data_new;
    r.arg = '0;
    r.source = source;
    r.tag = tag;
    return r;
  endfunction

  function automatic void send(logic [4:0] opcode, size_e size, addr_t addr, data_t data,
                               source_t source, tag_t tag, data_t data_new = '0);
    env.push_request(DirectedPort, make_req(opcode, size, addr, data, source, tag, data_new));
  endfunction

  function automatic core_req_t make_beat(logic [4:0] opcode, size_e size, addr_t addr,
                                          data_t data, source_t source, tag_t tag);
    core_req_t b;
    b.opcode = opcode_e'(opcode);
    b.size = size;
    b.addr = addr;
    b.data = data;
    b.arg = arg_t'($urandom);
    b.source = source;
    b.tag = tag;
    return b;
  endfunction

  task automatic expect_answer(source_t source, tag_t tag, status_e status, data_t data,
                               string what);
    core_rsp_t rsp;
    wait_answer(source, tag, rsp);
    if (rsp.status != status || rsp.data != data)
      env.error($sformatf("%s: expected %s data %016h, seen %s data %016h", what, status.name(),
                          data, rsp.status.name(), rsp.data));
  endtask

  task automatic expect_status(source_t source, tag_t tag, status_e status, string what);
    core_rsp_t rsp;
    wait_answer(source, tag, rsp);
    if (rsp.status != status)
      env.error($sformatf("%s: expected %s, seen %s", what, status.name(), rsp.status.name()));
  endtask

  // Error log
  task automatic clear_error_log();
    csr_write(RegErrInfo, 32'h1);
    csr_write(RegErrCount, 32'h0);
    csr_write(RegIrqStatus, 32'h1);
  endtask

  task automatic expect_error_log(err_code_e code, source_t source, tag_t tag, addr_t addr,
                                  int unsigned count, string what);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] total;
    csr_read(RegErrInfo, info);
    csr_read(RegErrAddrLo, low);
    csr_read(RegErrAddrHi, high);
    csr_read(RegErrCount, total);
    if (info[0] !== 1'b1 || info[7:4] !== code || info[12:8] !== source || info[21:16] !== tag ||
        {high[7:0], low} !== addr)
      env.error($sformatf("%s: ERR_INFO %08h ERR_ADDR %02h%08h, expected %s source %0d tag %0d addr %010h",
                          what, info, high[7:0], low, code.name(), source, tag, addr));
    if (total[15:0] != count)
      env.error($sformatf("%s: ERR_COUNT %0d, expected %0d", what, total[15:0], count));
  endtask

  // One refused request, alone, with its capture
  task automatic error_case(core_req_t beat, err_code_e code, string what);
    clear_error_log();
    env.push_beat(DirectedPort, beat);
    wait_quiet();
    expect_error_log(code, beat.source, beat.tag, beat.addr, 1, what);
    if (env.model.errors_logged.size() == 0 || env.model.errors_logged[$].code != code)
      env.error($sformatf("%s: the model decoded %s", what,
                          env.model.errors_logged.size() ? env.model.errors_logged[$].code.name() : "no error"));
    env.hit($sformatf("error_%s", code.name()));
  endtask

  // Random traffic

  // Every seed draws its own mix of latency, backpressure, sharing and quota pressure
  task automatic test_amo_random();
    int unsigned lines = 2 + $urandom_range(22);
    int unsigned words = 1 + $urandom_range(3);
    random_home(4 + $urandom_range(56), 30 + $urandom_range(70));
    use_lines(lines, words);
    env.cache_rate_permille = $urandom_range(60);
    env.rsp_ready_pct = 30 + $urandom_range(70);
    env.max_outstanding = 2 + $urandom_range(6);
    env.spread_sources = $urandom_range(1);
    env.size64_pct = 20 + $urandom_range(60);
    $display("mix: %0d lines x %0d words, home latency up to %0d, ready %0d%%, core traffic %0d/1000, responses %0d%%, %0d outstanding",
             lines, words, env.home_latency_max, env.home_req_ready_pct, env.cache_rate_permille,
             env.rsp_ready_pct, env.max_outstanding);
    run_traffic(1500);
    flush_and_check();
    require_every_operation();
  endtask

  task automatic test_amo_hot_line();
    random_home(20, 80);
    use_lines(1, 1);
    env.rsp_ready_pct = 90;
    env.max_outstanding = 4;
    run_traffic(1500);
    flush_and_check();
    require_every_operation();
  endtask

  task automatic test_amo_distinct_lines();
    random_home(30, 80);
    use_lines(64, 1);
    env.max_outstanding = 4;
    run_traffic(1000);
    flush_and_check();
    require_cover("home_release", 8);
  endtask

  // DR-5: atomics on two words of one line, back to back
  task automatic test_words_per_line();
    line_t line;
    random_home(12, 90);
    for (int i = 0; i < 24; i++) begin
      line = fresh_line();
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd0, 1'b0), 64'd5, 5'd30, 6'(2 * i));
      send(OP_AMO_SWAP, SIZE_64, make_addr(line, 3'd1, 1'b0), {$urandom, $urandom}, 5'd31, 6'(2 * i));
      send(OP_AMO_ADD, SIZE_32, make_addr(line, 3'd0, 1'b1), 64'd7, 5'd30, 6'(2 * i + 1));
      send(OP_AMO_XOR, SIZE_32, make_addr(line, 3'd0, 1'b0), {$urandom, $urandom}, 5'd31,
           6'(2 * i + 1));
      if (i % 2 == 1) wait_quiet();
    end
    wait_quiet();
    require_cover("home_word_switch");

    use_lines(3, 8);
    env.rsp_ready_pct = 85;
    run_traffic(300);
    flush_and_check();
  endtask

  // Caching cores store to lines the ASU holds
  task automatic test_home_core_stores();
    random_home(25, 75);
    use_lines(6, 2);
    env.cache_rate_permille = 150;
    env.rsp_ready_pct = 85;
    run_traffic(1000);
    flush_and_check();
    require_cover("home_recall_ack_data", 10);
    require_cover("home_core_store", 10);
  endtask

  // A recall that lands while atomics on the line are in the pipeline
  task automatic test_recall_in_flight();
    line_t line;
    random_home(6, 100);
    for (int i = 0; i < 48; i++) begin
      line = fresh_line();
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd2, 1'b0), 64'd1, 5'd20, 6'd0);
      wait_quiet();
      for (int n = 0; n < 4; n++)
        send(n % 2 ? OP_AMO_ADD : OP_AMO_MAXU, n % 2 ? SIZE_64 : SIZE_32,
             make_addr(line, 3'd2, 1'(n == 2)), {$urandom, $urandom}, 5'(21 + n), 6'(i));
      env.recall_requests.push_back(line);
      env.recall_due.push_back(u_home.now + 1 + (i % 12));
      wait_quiet();
    end
    flush_and_check();
    require_cover("recall_with_line_busy");
  endtask

  // DR-2: recall in each of the cycles after a GRANT, core responses stalled
  task automatic test_dr2_recall_after_grant();
    line_t line;
    int unsigned acks;
    int unsigned grants;
    longint unsigned start;
    random_home(8, 100);
    env.grant_progress_check = 1;
    for (int offset = 0; offset < 4; offset++) begin
      for (int rep = 0; rep < 3; rep++) begin
        line = fresh_line();
        env.rsp_stall = 1;
        env.dr2_offset = offset;
        env.dr2_remaining = 1;
        acks = u_home.recall_acks_data;
        grants = u_home.grants;
        send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'(rep), 1'b0), 64'd1, 5'(offset), 6'(rep));
        start = env.cycle;
        while (u_home.recall_acks_data == acks && env.cycle - start < 400) @(posedge clk);
        if (u_home.recall_acks_data == acks)
          env.error($sformatf("recall %0d cycles after the GRANT not answered while responses are stalled",
                              offset + 1));
        if (u_home.grants != grants + 1)
          env.error($sformatf("%0d GRANTs for one atomic", u_home.grants - grants));
        env.rsp_stall = 0;
        wait_quiet();
      end
    end

    // Every GRANT of one hot line is recalled at once
    use_lines(1, 1);
    env.op_weight = '{0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    env.unit_operand = 1;
    env.size64_pct = 100;
    for (int offset = 0; offset < 4; offset++) begin
      env.dr2_offset = offset;
      env.dr2_remaining = 1000;
      env.rsp_stall = 1;
      fork
        run_traffic(6);
        begin
          wait_cycles(300);
          env.rsp_stall = 0;
        end
      join
    end
    env.dr2_remaining = 0;
    flush_and_check();
    for (int offset = 0; offset < 4; offset++) require_cover($sformatf("home_recall_after_grant_%0d", offset), 4);
  endtask

  // DR-3: recalls crossing voluntary releases, then the line is acquired again
  task automatic test_dr3_release_crossing();
    random_home(20, 80);
    env.dr3_pct = 100;
    use_lines(10, 2);
    env.cache_rate_permille = 10;
    env.rsp_ready_pct = 90;
    run_traffic(800);
    flush_and_check();
    require_cover("home_crossing_forced", 10);
    require_cover("home_release_crossed_recall", 10);
    require_cover("home_recall_ack_stale", 10);
    require_cover("home_acquire_during_recall");
    for (int delay = 0; delay < 4; delay++)
      for (int hold = 0; hold < 4; hold++)
        require_cover($sformatf("home_crossing_recall_delay_%0d_hold_%0d", delay, hold));
  endtask

  // Protocol model cases

  int unsigned directed_count = 0;

  function automatic void send_op(logic [4:0] opcode, line_t line, word_idx_t word, data_t operand);
    send(opcode, SIZE_64, make_addr(line, word, 1'b0), operand, 5'(directed_count % NumSources),
         6'(directed_count / NumSources % 64));
    directed_count++;
  endfunction

  // The caller checks the counter, so a time-out only ends the wait
  task automatic wait_count(ref int unsigned counter, input int unsigned above,
                            input int unsigned timeout = 2000);
    for (int unsigned n = 0; n < timeout && counter <= above; n++) @(posedge clk);
  endtask

  // The line ends up least recently used among every held line
  task automatic own_oldest(line_t line);
    send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
    wait_quiet();
    for (int i = 0; i < NumOwnedLines - 1; i++) begin
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
      wait_quiet();
    end
  endtask

  // Recall before the granted atomic has answered, a second atomic right behind it
  task automatic test_dr2_recall_before();
    line_t line;
    int unsigned acks;
    int unsigned grants;
    longint unsigned start;
    data_t granted;
    random_home(8, 100);
    for (int offset = 0; offset < 4; offset++) begin
      for (int rep = 0; rep < 3; rep++) begin
        line = fresh_line();
        env.rsp_stall = 1;
        env.dr2_offset = offset;
        env.dr2_remaining = 1;
        acks = u_home.recall_acks_data;
        grants = u_home.grants;
        send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
        send_op(OP_AMO_ADD, line, 3'd0, 64'd2);
        start = env.cycle;
        while (u_home.recall_acks_data == acks && env.cycle - start < 400) @(posedge clk);
        if (u_home.recall_acks_data != acks + 1) begin
          env.error($sformatf("recall %0d cycles after the GRANT not answered while responses are stalled",
                              offset + 1));
        end else begin
          if (u_home.grants != grants + 1)
            env.error($sformatf("%0d GRANTs before the RECALL_ACK", u_home.grants - grants));

          // The second atomic may only have joined the first in the recall's arrival cycle
          granted = env.model.epochs[line][0].grant;
          if (u_home.returned[line] == granted + 3) env.hit("recall_before_both_issued");
          else if (u_home.returned[line] != granted + 1)
            env.error($sformatf("recall %0d cycles after the GRANT: RECALL_ACK carries %016h on GRANT %016h",
                                offset + 1, u_home.returned[line], granted));
        end
        env.rsp_stall = 0;
        wait_quiet();
      end
    end
    env.dr2_offset = -1;
    flush_and_check();
    for (int offset = 0; offset < 4; offset++)
      require_cover($sformatf("home_recall_after_grant_%0d", offset), 3);
  endtask

  // A recall of a line with one atomic in the pipeline, swept over the cycles after its GRANT
  task automatic test_dr2_recall_in_alu();
    line_t line;
    int unsigned acks;
    int unsigned grants;
    data_t granted;
    random_home(8, 100);
    env.grant_progress_check = 1;
    for (int offset = 0; offset <= 8; offset++) begin
      for (int rep = 0; rep < 2; rep++) begin
        line = fresh_line();
        env.dr2_offset = offset;
        env.dr2_remaining = 1;
        acks = u_home.recall_acks_data;
        grants = u_home.grants;
        send_op(OP_AMO_ADD, line, word_idx_t'(rep), 64'd1);
        wait_quiet();
        wait_count(u_home.recall_acks_data, acks);
        if (u_home.recall_acks_data != acks + 1) begin
          env.error($sformatf("recall %0d cycles after the GRANT: no RECALL_ACK with data", offset + 1));
          continue;
        end
        if (u_home.grants != grants + 1)
          env.error($sformatf("%0d GRANTs for one atomic", u_home.grants - grants));

        // The atomic was granted the word it added 1 to
        granted = env.model.epochs[line][0].grant;
        if (u_home.returned[line] != granted + 1)
          env.error($sformatf("recall %0d cycles after the GRANT: RECALL_ACK carries %016h, expected %016h",
                              offset + 1, u_home.returned[line], granted + 1));
      end
    end
    env.dr2_offset = -1;
    flush_and_check();
    for (int offset = 0; offset <= 8; offset++)
      require_cover($sformatf("home_recall_after_grant_%0d", offset), 2);
  endtask

  // Three atomics on one word, recalled anywhere from the GRANT to past the last write-back
  task automatic test_dr2_recall_after_writeback();
    line_t line;
    int unsigned acks;
    data_t granted;
    data_t sums[3] = '{64'd1, 64'd3, 64'd7};
    bit found;
    random_home(8, 100);
    for (int offset = 0; offset <= 14; offset++) begin
      line = fresh_line();
      env.dr2_offset = offset;
      env.dr2_remaining = 1;
      acks = u_home.recall_acks_data;
      send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
      send_op(OP_AMO_ADD, line, 3'd0, 64'd2);
      send_op(OP_AMO_ADD, line, 3'd0, 64'd4);
      wait_quiet();
      wait_count(u_home.recall_acks_data, acks);
      if (u_home.recall_acks_data != acks + 1) begin
        env.error($sformatf("recall %0d cycles after the GRANT: no RECALL_ACK with data", offset + 1));
        continue;
      end

      // The ack returns the word after a prefix of the three, in arrival order
      granted = env.model.epochs[line][0].grant;
      found = 0;
      foreach (sums[i]) if (u_home.returned[line] == granted + sums[i]) found = 1;
      if (!found)
        env.error($sformatf("recall %0d cycles after the GRANT: RECALL_ACK carries %016h on GRANT %016h",
                            offset + 1, u_home.returned[line], granted));
      env.hit($sformatf("recall_after_%0d_of_3", (u_home.returned[line] - granted == 7) ? 3 :
                        (u_home.returned[line] - granted == 3) ? 2 : 1));
    end
    env.dr2_offset = -1;
    flush_and_check();
    require_cover("recall_after_1_of_3");
    require_cover("recall_after_3_of_3");
  endtask

  // Eviction RELEASE held on the channel while a recall of its line arrives
  task automatic test_dr3_release_first();
    line_t line;
    int unsigned stale;
    int unsigned releases;
    random_home(8, 100);
    for (int pass = 0; pass < 2; pass++) begin
      line = fresh_line();
      own_oldest(line);
      stale = u_home.recall_acks_stale;
      releases = u_home.releases;
      env.rel_hold_cycles = 5;
      env.release_recall_line = line;
      env.release_recall_delay = 1;
      env.req_stall = pass;
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
      wait_count(u_home.recall_acks_stale, stale, 400);
      if (u_home.recall_acks_stale == stale && pass == 1)
        $display("note: the eviction RELEASE waits for the request channel");
      env.req_stall = 0;
      wait_count(u_home.recall_acks_stale, stale);
      wait_quiet();
      env.rel_hold_cycles = 0;
      if (u_home.recall_acks_stale != stale + 1 || u_home.releases <= releases)
        env.error($sformatf("pass %0d: %0d stale RECALL_ACKs and %0d RELEASEs for the evicted line",
                            pass, u_home.recall_acks_stale - stale, u_home.releases - releases));

      // The line comes back with the core's store
      send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
      wait_quiet();
    end
    flush_and_check();
    require_cover("home_recall_on_release", 2);
    require_cover("home_release_crossed_recall", 2);
  endtask

  // Stale recall reaching a slot that is acquiring its line again
  task automatic test_dr3_reacquire();
    line_t line;
    int unsigned stale;
    longint unsigned start;
    random_home(8, 100);
    for (int delay = 1; delay <= 8; delay++) begin
      line = fresh_line();
      own_oldest(line);
      stale = u_home.recall_acks_stale;
      env.rel_hold_cycles = 3;
      env.release_recall_line = line;
      env.release_recall_delay = delay;
      start = u_home.now;
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
      for (int n = 0; n < 400 && !(u_home.release_edge.exists(line) && u_home.release_edge[line] >= start); n++)
        @(posedge clk);
      send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
      wait_quiet();
      wait_count(u_home.recall_acks_stale, stale);
      env.rel_hold_cycles = 0;
      if (u_home.recall_acks_stale != stale + 1)
        env.error($sformatf("RECALL %0d cycles after the eviction RELEASE: %0d stale RECALL_ACKs",
                            delay + 1, u_home.recall_acks_stale - stale));
    end
    flush_and_check();
    require_cover("home_recall_on_release", 8);
    require_cover("home_acquire_during_recall");
  endtask

  // RECALL swept around the cycle a slot is given up: eviction, word switch, forced release
  task automatic test_dr3_give_up_same_cycle();
    line_t line;
    line_t busy[$];
    int unsigned stale;
    int unsigned data_acks;
    int unsigned recalls;
    int unsigned acks;
    random_home(8, 100);
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 0; offset <= 14; offset++) begin
        line = fresh_line();
        if (kind == 0) own_oldest(line);
        else if (kind == 1) begin
          send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
          wait_quiet();
        end else begin
          // The oldest grant of eight busy lines is the likely victim
          busy.delete();
          busy.push_back(line);
          for (int i = 1; i < NumOwnedLines; i++) busy.push_back(fresh_line());
          foreach (busy[i]) begin
            send_op(OP_AMO_ADD, busy[i], 3'd0, 64'd1);
            wait_quiet();
          end
          foreach (busy[i]) send_op(OP_AMO_ADD, busy[i], 3'd0, 64'd2);
        end
        stale = u_home.recall_acks_stale;
        data_acks = u_home.recall_acks_data;
        recalls = u_home.recalls;
        env.recall_requests.push_back(line);
        env.recall_due.push_back(u_home.now + offset);
        if (kind == 1) send_op(OP_AMO_SWAP, line, 3'd1, {$urandom, $urandom});
        else send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
        wait_quiet();
        for (int n = 0; n < 400 && !u_home.quiet(); n++) @(posedge clk);

        // A store that finds the line released already needs no recall
        acks = u_home.recall_acks_stale + u_home.recall_acks_data - stale - data_acks;
        if (acks != u_home.recalls - recalls)
          env.error($sformatf("%s, store at +%0d: %0d RECALLs, %0d RECALL_ACKs",
                              kind == 0 ? "eviction" : kind == 1 ? "word switch" : "forced release", offset, u_home.recalls - recalls, acks));
        if (u_home.recall_acks_stale != stale) env.hit($sformatf("give_up_%0d_ack_stale", kind));
        if (u_home.recall_acks_data != data_acks) env.hit($sformatf("give_up_%0d_ack_data", kind));
      end
    end
    flush_and_check();
    for (int kind = 0; kind < 3; kind++) begin
      require_cover($sformatf("give_up_%0d_ack_stale", kind));
      require_cover($sformatf("give_up_%0d_ack_data", kind));
    end
    require_cover("home_recall_at_release_0");
  endtask

  // Home takes the eviction RELEASE in the cycle it sends the RECALL
  task automatic test_dr3_home_same_cycle();
    line_t line;
    int unsigned stale;
    random_home(8, 100);
    for (int offset = 0; offset <= 14; offset++) begin
      line = fresh_line();
      own_oldest(line);
      stale = u_home.recall_acks_stale;
      env.recall_requests.push_back(line);
      env.recall_due.push_back(u_home.now + offset);
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
      wait_quiet();
      for (int n = 0; n < 400 && u_home.quiet() == 0; n++) @(posedge clk);
    end
    flush_and_check();
    require_cover("home_release_taken_as_recall_sent");
    require_cover("home_recall_ack_stale");
  endtask

  // Word switch with the RELEASE held on the channel
  task automatic test_request_after_release();
    line_t line;
    random_home(8, 100);
    env.rel_hold_cycles = 6;
    for (int i = 0; i < 12; i++) begin
      line = fresh_line();
      send_op(OP_AMO_ADD, line, 3'd0, 64'd5);
      send_op(OP_AMO_SWAP, line, 3'd1, {$urandom, $urandom});
      send_op(OP_AMO_ADD, line, 3'd0, 64'd7);
      wait_quiet();
    end
    flush_and_check();
    require_cover("home_word_switch", 12);
    require_cover("home_release_held");
  endtask

  // RECALL_ACK with data held on the channel, a second atomic waiting for the line
  task automatic test_request_after_ack();
    line_t line;
    int unsigned acks;
    int unsigned grants;
    random_home(8, 100);
    env.rel_hold_cycles = 6;
    for (int offset = 0; offset < 4; offset++) begin
      for (int rep = 0; rep < 3; rep++) begin
        line = fresh_line();
        env.dr2_offset = offset;
        env.dr2_remaining = 1;
        acks = u_home.recall_acks_data;
        grants = u_home.grants;
        send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
        send_op(OP_AMO_ADD, line, 3'd0, 64'd2);
        wait_quiet();
        wait_count(u_home.recall_acks_data, acks);
        if (u_home.recall_acks_data != acks + 1)
          env.error($sformatf("recall %0d cycles after the GRANT: no RECALL_ACK with data", offset + 1));
        if (u_home.grants == grants + 2) env.hit("request_after_ack_reacquired");
      end
    end
    env.dr2_offset = -1;
    flush_and_check();
    require_cover("request_after_ack_reacquired");
  endtask

  // Word switch while the first word's atomic is in the ALU
  task automatic test_word_switch_in_flight();
    line_t lines[$];
    random_home(12, 80);
    for (int i = 0; i < 16; i++) begin
      lines.push_back(fresh_line());
      send_op(OP_AMO_ADD, lines[i], 3'd0, 64'd5);
      send_op(OP_AMO_SWAP, lines[i], 3'd1, {$urandom, $urandom});
      send_op(OP_AMO_ADD, lines[i], 3'd0, 64'd7);
      wait_quiet();
    end
    flush_and_check();

    // The switch RELEASE returns word 0 with the first ADD applied
    foreach (lines[i]) begin
      if (env.model.epochs[lines[i]].size() < 3) begin
        env.error($sformatf("line %09h had %0d epochs, expected 3", lines[i],
                            env.model.epochs[lines[i]].size()));
        continue;
      end
      if (env.model.epochs[lines[i]][0].word != 3'd0 ||
          env.model.epochs[lines[i]][0].returned != env.model.epochs[lines[i]][0].grant + 64'd5)
        env.error($sformatf("line %09h: switch RELEASE of word %0d carries %016h, GRANT was %016h",
                            lines[i], env.model.epochs[lines[i]][0].word,
                            env.model.epochs[lines[i]][0].returned, env.model.epochs[lines[i]][0].grant));
    end
    require_cover("home_word_switch", 16);
  endtask

  // Switch lookup meeting the answer to a recall
  task automatic test_lookup_at_give_up();
    line_t line;
    int unsigned recalls;
    int unsigned acks;
    random_home(8, 100);
    for (int offset = 0; offset <= 16; offset++) begin
      line = fresh_line();
      recalls = u_home.recalls;
      acks = u_home.recall_acks_data + u_home.recall_acks_stale;
      env.recall_requests.push_back(line);
      env.recall_due.push_back(u_home.now + 6 + offset);
      send_op(OP_AMO_ADD, line, 3'd0, 64'd1);
      send_op(OP_AMO_ADD, line, 3'd1, 64'd1);
      wait_quiet();
      for (int n = 0; n < 400 && !u_home.quiet(); n++) @(posedge clk);
      if (u_home.recall_acks_data + u_home.recall_acks_stale - acks != u_home.recalls - recalls)
        env.error($sformatf("store at +%0d: %0d RECALLs, %0d RECALL_ACKs", 6 + offset,
                            u_home.recalls - recalls,
                            u_home.recall_acks_data + u_home.recall_acks_stale - acks));
    end
    flush_and_check();
    require_cover("home_word_switch");
    require_cover("home_recall_ack_data");
  endtask

  // Every slot busy, a ninth line forces a release around a write-back
  task automatic test_release_in_wb_cycle();
    line_t lines[$];
    int unsigned releases;
    random_home(8, 100);
    for (int offset = 0; offset <= 8; offset++) begin
      lines.delete();
      for (int i = 0; i < NumOwnedLines; i++) begin
        lines.push_back(fresh_line());
        send_op(OP_AMO_ADD, lines[i], 3'd0, 64'd1);
      end
      wait_quiet();
      releases = u_home.releases;
      foreach (lines[i]) send_op(OP_AMO_ADD, lines[i], 3'd0, 64'd2);
      wait_cycles(offset);
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd4);
      wait_quiet();
      if (u_home.releases == releases) env.error($sformatf("ninth line at +%0d released nothing", offset));
    end

    // Eviction right behind a write-back on the least recently used line
    for (int offset = 0; offset <= 6; offset++) begin
      line_t line = fresh_line();
      own_oldest(line);
      send_op(OP_AMO_ADD, line, 3'd0, 64'd8);
      wait_cycles(offset);
      send_op(OP_AMO_ADD, fresh_line(), 3'd0, 64'd1);
      wait_quiet();
    end
    flush_and_check();
  endtask

  // Hot word, one request per cycle, with requests landing as their tail is selected
  task automatic test_tail_selected();
    random_home(8, 100);
    use_lines(1, 1);
    env.op_weight = '{0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    env.size64_pct = 100;
    env.unit_operand = 1;
    env.max_outstanding = QuotaReset;
    env.request_rate_pct = 100;
    env.rsp_ready_pct = 60;
    run_traffic(25);
    flush_and_check();
  endtask

  // Two atomics on word 0 joining an issued atomic on word 1
  task automatic test_issued_tail();
    line_t line;
    int unsigned grants;
    random_home(8, 100);
    for (int delay = 0; delay <= 6; delay++) begin
      for (int rep = 0; rep < 2; rep++) begin
        line = fresh_line();
        grants = u_home.grants;
        send_op(OP_AMO_ADD, line, 3'd1, 64'd1);
        wait_count(u_home.grants, grants);
        wait_cycles(delay);
        send_op(OP_AMO_ADD, line, 3'd0, 64'd2);
        wait_cycles(1);
        send_op(OP_AMO_ADD, line, 3'd0, 64'd4);
        wait_quiet();
      end
    end
    flush_and_check();
    require_cover("home_word_switch");
  endtask

  // Decode errors in the order of the checks, with their capture
  typedef struct {
    core_req_t beat;
    err_code_e code;
    string what;
  } error_case_t;

  error_case_t error_cases[$];

  function automatic void add_case(logic [4:0] opcode, size_e size, addr_t addr, source_t source,
                                   err_code_e code, string what);
    error_cases.push_back('{make_beat(opcode, size, addr, '0, source, tag_t'(error_cases.size())),
                            code, what});
  endfunction

  task automatic test_decode_errors();
    addr_t memory = 40'h00_4000_0100;
    addr_t object = 40'h00_8000_0000;
    addr_t nowhere = 40'h00_0000_1000;
    int unsigned tag = 40;
    logic [4:0] bad_opcodes[] = '{5'h0c, 5'h0f, 5'h18, 5'h1f};

    random_home(10, 100);
    obj_wait_init();
    csr_write(RegMemBaseLo, 32'h4000_0000);
    csr_write(RegMemMaskLo, 32'hc000_0000);
    csr_write(RegMemMaskHi, 32'hff);
    csr_write(RegObjBaseLo, 32'h8000_0000);
    csr_write(RegObjBaseHi, 32'h00);

    foreach (bad_opcodes[i])
      add_case(bad_opcodes[i], SIZE_64, memory, 5'd1, ERR_OPCODE, $sformatf("opcode %02h", bad_opcodes[i]));
    add_case(5'h1c, SIZE_32, nowhere + 1, 5'd2, ERR_OPCODE, "bad opcode outside both windows");
    add_case(OP_AMO_ADD, SIZE_64, nowhere, 5'd3, ERR_ADDR, "atomic outside both windows");
    add_case(OP_AMO_ADD, SIZE_64, 40'h00_3fff_fff8, 5'd3, ERR_ADDR, "atomic just below the memory window");
    add_case(OP_OBJ_POST, SIZE_64, 40'h10_0000_0000, 5'd4, ERR_ADDR, "object operation outside both windows");
    add_case(OP_AMO_SWAP, SIZE_32, nowhere + 2, 5'd4, ERR_ADDR, "misaligned atomic outside both windows");
    add_case(OP_AMO_ADD, SIZE_64, object + 16, 5'd5, ERR_WINDOW, "atomic in the object window");
    add_case(OP_AMO_ADD, SIZE_64, object + 20, 5'd5, ERR_WINDOW, "misaligned atomic in the object window");
    add_case(OP_ARM, SIZE_64, object + 8, 5'd5, ERR_WINDOW, "arm in the object window");
    add_case(OP_OBJ_POST, SIZE_64, memory, 5'd6, ERR_WINDOW, "object operation in the memory window");
    add_case(OP_OBJ_TAKE, SIZE_32, memory + 2, 5'd6, ERR_WINDOW,
             "misaligned object operation in the memory window");
    add_case(OP_AMO_ADD, SIZE_32, memory + 2, 5'd7, ERR_ALIGN, "32-bit atomic at offset 2");
    add_case(OP_AMO_MIN, SIZE_32, memory + 1, 5'd7, ERR_ALIGN, "32-bit atomic at offset 1");
    add_case(OP_AMO_ADD, SIZE_64, memory + 4, 5'd7, ERR_ALIGN, "64-bit atomic at offset 4");
    add_case(OP_CAS, SIZE_32, memory + 3, 5'd7, ERR_ALIGN, "32-bit CAS at offset 3");
    add_case(OP_ARM, SIZE_64, memory + 4, 5'd7, ERR_ALIGN, "64-bit arm at offset 4");
    add_case(OP_OBJ_POST, SIZE_32, object + 8, 5'd8, ERR_ALIGN, "32-bit object operation");
    add_case(OP_OBJ_READ, SIZE_64, object + 12, 5'd8, ERR_ALIGN, "object operation at offset 4");
    add_case(OP_ARM, SIZE_32, memory + 2, 5'd9, ERR_ALIGN, "32-bit arm at offset 2");
    for (int op = OP_OBJ_POST; op <= OP_OBJ_READ; op++)
      add_case(5'(op), SIZE_64, object + 8 * (op - OP_OBJ_POST + 1), 5'd10, ERR_OBJ_OFF,
               $sformatf("object opcode %02h on an object that is off", op));
    foreach (error_cases[i]) error_case(error_cases[i].beat, error_cases[i].code, error_cases[i].what);

    // Inside both windows the object window wins
    csr_write(RegMemMaskLo, 32'h0);
    csr_write(RegMemMaskHi, 32'h0);
    error_cases.delete();
    add_case(OP_AMO_ADD, SIZE_64, object + 8, 5'd11, ERR_WINDOW,
             "atomic in the object window inside the memory window");
    error_case(error_cases[0].beat, error_cases[0].code, error_cases[0].what);
    clear_error_log();
    send(OP_AMO_ADD, SIZE_64, object + ObjWindowBytes, 64'd1, 5'd11, 6'(tag++));
    send(OP_AMO_ADD, SIZE_64, object - 8, 64'd1, 5'd11, 6'(tag++));
    wait_quiet();
    csr_expect(RegErrCount, 0, 32'hffff, "(atomics next to the object window)");

    // The first error stays captured until VALID is cleared
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_AMO_ADD, SIZE_64, memory + 4, '0, 5'd12, 6'd1));
    env.push_beat(DirectedPort, make_beat(5'h1e, SIZE_64, memory, '0, 5'd13, 6'd2));
    wait_quiet();
    expect_error_log(ERR_ALIGN, 5'd12, 6'd1, memory + 4, 2, "first of two errors");
    csr_write(RegErrInfo, 32'h0);
    csr_expect(RegErrInfo, 32'h1, 32'h1, "(VALID after writing 0)");
    csr_write(RegErrInfo, 32'h1);
    csr_expect(RegErrInfo, 32'h0, 32'h1, "(VALID after writing 1)");
    env.push_beat(DirectedPort, make_beat(5'h1e, SIZE_64, memory, '0, 5'd13, 6'd3));
    wait_quiet();
    expect_error_log(ERR_OPCODE, 5'd13, 6'd3, memory, 3, "error after VALID was cleared");

    // Interrupt
    csr_expect(RegIrqStatus, 32'h1, 32'h1, "(ERROR after logged errors)");
    if (irq_error) env.error("irq_error_o high with IRQ_ENABLE.ERROR clear");
    csr_write(RegIrqEnable, 32'h1);
    wait_cycles(2);
    if (!irq_error) env.error("irq_error_o low with IRQ_STATUS.ERROR and IRQ_ENABLE.ERROR set");
    csr_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq_error) env.error("irq_error_o high after IRQ_STATUS.ERROR was cleared");
    csr_write(RegIrqEnable, 32'h0);

    // ERR_COUNT saturates at 16 bits
    clear_error_log();
    for (int batch = 0; batch < 33; batch++) begin
      for (int s = 0; s < NumSources; s++)
        for (int t = 0; t < 64; t++)
          env.push_beat(DirectedPort, make_beat(5'h19, SIZE_64, memory, '0, source_t'(s), tag_t'(t)));
      wait_quiet();
    end
    csr_expect(RegErrCount, 32'hffff, 32'hffff, "(saturated)");
    csr_write(RegErrCount, 32'h1234);
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(after a write)");
  endtask

  // 64-bit CAS pairs, whole and broken
  task automatic test_cas_pairs();
    line_t line = fresh_line();
    addr_t a = make_addr(line, 3'd4, 1'b0);
    addr_t b = make_addr(fresh_line(), 3'd1, 1'b0);
    data_t v = 64'h0123_4567_89ab_cdef;
    data_t w = 64'hfedc_ba98_7654_3210;
    core_rsp_t rsp;
    random_home(10, 100);

    // Whole pairs and 32-bit CAS with known values
    send(OP_AMO_SWAP, SIZE_64, a, v, 5'd1, 6'd0);
    wait_answer(5'd1, 6'd0, rsp);
    send(OP_CAS, SIZE_64, a, v, 5'd1, 6'd1, w);
    expect_answer(5'd1, 6'd1, ST_OK, v, "CAS64 that matches");
    send(OP_CAS, SIZE_64, a, v, 5'd1, 6'd2, 64'd9);
    expect_answer(5'd1, 6'd2, ST_OK, w, "CAS64 that does not match");
    send(OP_CAS, SIZE_32, a, {32'h1111_2222, w[31:0]}, 5'd1, 6'd3);
    expect_answer(5'd1, 6'd3, ST_OK, sign_extend32(w[31:0]), "CAS32 low half that matches");
    send(OP_CAS, SIZE_32, a + 4, {32'h3333_4444, w[63:32]}, 5'd1, 6'd4);
    expect_answer(5'd1, 6'd4, ST_OK, sign_extend32(w[63:32]), "CAS32 high half that matches");
    send(OP_CAS, SIZE_32, a + 4, {32'h5555_6666, w[63:32]}, 5'd1, 6'd5);
    expect_answer(5'd1, 6'd5, ST_OK, sign_extend32(32'h3333_4444), "CAS32 that does not match");
    send(OP_AMO_OR, SIZE_64, a, 64'd0, 5'd1, 6'd6);
    expect_answer(5'd1, 6'd6, ST_OK, 64'h3333_4444_1111_2222, "word after the CAS");

    // Second beat a cycle or more after the first
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, 64'h3333_4444_1111_2222, 5'd2, 6'd0), 1);
    wait_cycles(6);
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a, 64'h77, 5'd2, 6'd0));
    expect_answer(5'd2, 6'd0, ST_OK, 64'h3333_4444_1111_2222, "CAS64 with idle cycles between beats");
    csr_expect(RegErrCount, 0, 32'hffff, "(CAS64 with idle cycles)");

    // First beat followed by another request
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd1), 1);
    env.push_beat(DirectedPort, make_beat(OP_AMO_ADD, SIZE_64, b, 64'd3, 5'd4, 6'd1));
    expect_status(5'd3, 6'd1, ST_ERROR, "first beat followed by an atomic");
    expect_status(5'd4, 6'd1, ST_OK, "atomic after a lone first beat");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd1, a, 1, "first beat followed by an atomic");

    // Second beat that does not match
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd2), 1);
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a, '0, 5'd3, 6'd3));
    expect_status(5'd3, 6'd2, ST_ERROR, "first beat, second beat with another tag");
    expect_status(5'd3, 6'd3, ST_ERROR, "second beat with another tag");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd2, a, 2, "second beat with another tag");

    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd4), 1);
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a + 8, '0, 5'd3, 6'd4));
    expect_status(5'd3, 6'd4, ST_ERROR, "second beat with another address");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd4, a, 2, "second beat with another address");

    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd5), 1);
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a, '0, 5'd5, 6'd5));
    expect_status(5'd3, 6'd5, ST_ERROR, "second beat from another source");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd5, a, 2, "second beat from another source");

    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd6), 1);
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_32, a, '0, 5'd3, 6'd6));
    expect_status(5'd3, 6'd6, ST_ERROR, "second beat of 32 bits");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd6, a, 2, "second beat of 32 bits");

    // A first beat followed by a new whole pair
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, '0, 5'd3, 6'd7), 1);
    send(OP_CAS, SIZE_64, b, 64'd0, 5'd3, 6'd8, 64'd1);
    expect_status(5'd3, 6'd7, ST_ERROR, "first beat followed by another first beat");
    expect_status(5'd3, 6'd8, ST_OK, "whole pair after a lone first beat");
    expect_error_log(ERR_CAS_BEAT, 5'd3, 6'd7, a, 1, "first beat followed by another pair");

    // Lone second beat
    clear_error_log();
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a, '0, 5'd6, 6'd9));
    expect_status(5'd6, 6'd9, ST_ERROR, "lone second beat");
    expect_error_log(ERR_CAS_BEAT, 5'd6, 6'd9, a, 1, "lone second beat");

    // A misaligned pair is one request with one response
    clear_error_log();
    send(OP_CAS, SIZE_64, a + 4, 64'd0, 5'd7, 6'd10, 64'd1);
    wait_quiet();
    expect_error_log(ERR_ALIGN, 5'd7, 6'd10, a + 4, 1, "misaligned CAS64 pair");

    // Random pairs from every core between other traffic
    use_lines(4, 2);
    env.op_weight = '{2, 2, 1, 1, 1, 1, 1, 1, 1, 20};
    env.size64_pct = 70;
    run_traffic(150);
    flush_and_check();
    require_cover("response_ok_CAS_64", 100);
  endtask

  // Source quota and RETRY
  task automatic test_quota_retry();
    line_t line = fresh_line();
    random_home(10, 100);
    clear_error_log();

    // Entries held at the home: the fifth and sixth get RETRY at once
    env.home_freeze = 1;
    for (int t = 0; t < 6; t++) send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd0, 1'b0), 64'd1, 5'd5, 6'(t));
    wait_cycles(60);
    for (int t = 4; t < 6; t++)
      if (!answered(5'd5, 6'(t))) env.error($sformatf("request %0d over the quota not answered at once", t));
    for (int t = 0; t < 4; t++)
      if (answered(5'd5, 6'(t))) env.error($sformatf("request %0d answered while the home holds its GRANT", t));
    expect_status(5'd5, 6'd4, ST_RETRY, "fifth request of a source");
    expect_status(5'd5, 6'd5, ST_RETRY, "sixth request of a source");
    env.home_freeze = 0;
    for (int t = 0; t < 4; t++) expect_status(5'd5, 6'(t), ST_OK, "request within the quota");
    csr_expect(RegErrCount, 0, 32'hffff, "(RETRY is not logged)");

    // QUOTA of one
    csr_write(RegQuota, 1);
    env.home_freeze = 1;
    line = fresh_line();
    send(OP_AMO_ADD, SIZE_32, make_addr(line, 3'd1, 1'b0), 64'd1, 5'd6, 6'd0);
    send(OP_AMO_ADD, SIZE_32, make_addr(line, 3'd1, 1'b1), 64'd1, 5'd6, 6'd1);
    send(OP_AMO_ADD, SIZE_32, make_addr(line, 3'd1, 1'b1), 64'd1, 5'd7, 6'd1);
    expect_status(5'd6, 6'd1, ST_RETRY, "second request with QUOTA 1");
    env.home_freeze = 0;
    expect_status(5'd6, 6'd0, ST_OK, "first request with QUOTA 1");
    expect_status(5'd7, 6'd1, ST_OK, "request of another source with QUOTA 1");

    // A RETRY frees nothing: the source still holds its first request
    line = fresh_line();
    env.home_freeze = 1;
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd5, 1'b0), 64'd1, 5'd10, 6'd0);
    wait_cycles(20);
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd5, 1'b0), 64'd1, 5'd10, 6'd1);
    expect_status(5'd10, 6'd1, ST_RETRY, "second request with QUOTA 1");
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd5, 1'b0), 64'd1, 5'd10, 6'd2);
    expect_status(5'd10, 6'd2, ST_RETRY, "third request with QUOTA 1, after a RETRY");
    env.home_freeze = 0;
    expect_status(5'd10, 6'd0, ST_OK, "request held at the home with QUOTA 1");
    wait_quiet();

    // QUOTA of zero refuses every memory request
    csr_write(RegQuota, 0);
    for (int s = 0; s < 4; s++) send(OP_AMO_SWAP, SIZE_64, make_addr(line, 3'd2, 1'b0), '0, 5'(s), 6'd20);
    for (int s = 0; s < 4; s++) expect_status(5'(s), 6'd20, ST_RETRY, "request with QUOTA 0");

    // Values above 32 act as 32
    csr_write(RegQuota, 40);
    csr_expect(RegQuota, 40, 32'h3f);
    env.home_freeze = 1;
    line = fresh_line();
    for (int t = 0; t < 33; t++) send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd3, 1'b0), 64'd1, 5'd8, 6'(t));
    expect_status(5'd8, 6'd32, ST_RETRY, "33rd request with QUOTA above 32");
    env.home_freeze = 0;
    for (int t = 0; t < 32; t++) expect_status(5'd8, 6'(t), ST_OK, "request within QUOTA 32");

    // A request answered inside but not yet taken by the core still counts
    csr_write(RegQuota, 2);
    line = fresh_line();
    env.rsp_stall = 1;
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd4, 1'b0), 64'd1, 5'd9, 6'd0);
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd4, 1'b0), 64'd1, 5'd9, 6'd1);
    wait_cycles(200);
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd4, 1'b0), 64'd1, 5'd9, 6'd2);
    wait_cycles(20);
    env.rsp_stall = 0;
    expect_status(5'd9, 6'd2, ST_RETRY, "request while two answers wait on the response channel");
    wait_quiet();
    csr_expect(RegErrCount, 0, 32'hffff, "(RETRY is not logged)");

    // A third request swept across the answers of the first two
    line = fresh_line();
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd6, 1'b0), 64'd1, 5'd11, 6'd63);
    wait_quiet();
    for (int gap = 0; gap < 16; gap++) begin
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd6, 1'b0), 64'd1, 5'd11, 6'(3 * gap));
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd6, 1'b0), 64'd1, 5'd11, 6'(3 * gap + 1));
      wait_cycles(gap);
      send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd6, 1'b0), 64'd1, 5'd11, 6'(3 * gap + 2));
      wait_quiet();
    end

    // Random traffic over a small quota
    csr_write(RegQuota, 2);
    use_lines(8, 2);
    env.spread_sources = 0;
    env.max_outstanding = 8;
    run_traffic(200);
    require_cover("response_retry", 50);
    csr_write(RegQuota, 4);
    flush_and_check();
  endtask

  // Core responses mostly stalled, in bursts
  task automatic test_rsp_backpressure();
    random_home(20, 80);
    use_lines(16, 2);
    env.cache_rate_permille = 10;
    env.rsp_ready_pct = 15;
    env.max_outstanding = 8;
    fork
      run_traffic(250);
      begin
        while (env.generate_requests || env.cycle < test_start_cycle + 100) begin
          wait_cycles(200 + $urandom_range(200));
          env.rsp_stall = 1;
          wait_cycles(100 + $urandom_range(300));
          env.rsp_stall = 0;
        end
      end
    join
    env.rsp_stall = 0;
    flush_and_check();
    require_cover("response_backpressure", 1000);
    require_cover("request_stalled", 100);
  endtask

  // Reset under traffic, with the home reset alongside and a request waiting through it
  task automatic test_reset_mid_traffic();
    line_t line;
    for (int round = 0; round < 4; round++) begin
      random_home(30, 70);
      use_lines(8, 2);
      env.cache_rate_permille = 30;
      env.rsp_ready_pct = 60;
      env.cache_stop = 0;
      csr_write(RegQuota, 3);
      csr_write(RegMemMaskHi, 32'h0);
      env.ops_per_core = 100_000;
      env.generate_requests = 1;
      wait_cycles(300 + $urandom_range(1200));
      env.generate_requests = 0;

      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 2 + $urandom_range(20));
        begin
          wait_cycles(1);
          line = fresh_line();
          send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd5, 1'b0), 64'd2, 5'd17, 6'd33);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      if (env.model.outstanding() > 1)
        env.error($sformatf("%0d requests accepted during reset", env.model.outstanding()));

      csr_expect(RegQuota, QuotaReset, 32'h3f, "(after reset)");
      csr_expect(RegErrCount, 0, 32'hffff, "(after reset)");
      csr_expect(RegStatus, 32'h4, 32'h6, "(FLUSH_BUSY clear and INIT_BUSY set after reset)");
      expect_status(5'd17, 6'd33, ST_OK, "request held through reset");
      if (u_home.lines_held_by_asu() > 1) env.error("the home holds ASU lines from before the reset");
      env.hit("reset_under_traffic");
    end
    use_lines(8, 2);
    env.cache_stop = 0;
    run_traffic(150);
    flush_and_check();
  endtask

  // Ports in the first cycles after the internal reset ends
  task automatic test_reset_first_cycle();
    line_t line;
    logic [31:0] id;
    logic slverr;
    random_home(10, 100);
    for (int round = 0; round < 3; round++) begin
      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 3 + round);
        begin
          wait_cycles(1);
          line = fresh_line();
          send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd1, 1'b0), 64'd1, 5'd1, 6'd1);
          @(posedge rst_n);
          u_home.notice_out.push_back(line);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;

      // APB setup phase sampled at the third edge, access phase at the fourth
      u_apb.read(RegId, id, slverr);
      if (id !== AsuIdValue || slverr !== 1'b0 || u_apb.last_wait_states != 0)
        env.error($sformatf("ID read right after reset: %08h PSLVERR %0b, %0d wait states", id,
                            slverr, u_apb.last_wait_states));
      expect_status(5'd1, 6'd1, ST_OK, "request presented through reset");
      $display("reset round %0d: request taken at edge %0d, notice at edge %0d after rst_ni rose",
               round, first_request_edge, first_notice_edge);
      if (first_request_edge != FirstTransferEdge)
        env.error($sformatf("request taken at edge %0d after rst_ni rose, expected %0d",
                            first_request_edge, FirstTransferEdge));
      if (first_notice_edge != FirstTransferEdge)
        env.error($sformatf("notice taken at edge %0d after rst_ni rose, expected %0d",
                            first_notice_edge, FirstTransferEdge));
      wait_quiet();
    end
    flush_and_check();
  endtask

  // Flush, idle and eviction
  task automatic test_flush_idle();
    line_t lines[$];
    obj_wait_init();
    csr_expect(RegStatus, 32'h1, 32'h7, "(after reset and the sweep)");
    random_home(10, 100);

    for (int i = 0; i < NumOwnedLines; i++) begin
      lines.push_back(fresh_line());
      send(OP_AMO_ADD, SIZE_64, make_addr(lines[i], 3'(i), 1'b0), 64'd1, 5'(i), 6'd0);
    end
    wait_quiet();
    wait_cycles(10);
    csr_expect(RegStatus, 32'h0, 32'h1, "(IDLE with lines held)");
    if (u_home.lines_held_by_asu() != NumOwnedLines)
      env.error($sformatf("the ASU holds %0d lines, expected %0d", u_home.lines_held_by_asu(),
                          NumOwnedLines));

    // A slow release channel keeps the flush visible
    env.home_rel_ready_pct = 3;
    csr_write(RegCtrl, 32'h1);
    csr_expect(RegCtrl, 32'h1, 32'h1, "(FLUSH while it runs)");
    csr_expect(RegStatus, 32'h2, 32'h3, "(FLUSH_BUSY while the flush runs)");
    flush();
    if (u_home.lines_held_by_asu() != 0) env.error("lines still held after the flush");
    csr_expect(RegCtrl, 32'h0, 32'h1, "(FLUSH after the flush)");
    env.home_rel_ready_pct = 100;

    // A ninth line evicts one
    lines.delete();
    for (int i = 0; i <= NumOwnedLines; i++) begin
      lines.push_back(fresh_line());
      send(OP_AMO_XOR, SIZE_64, make_addr(lines[i], 3'd0, 1'b0), 64'hff, 5'(i), 6'd1);
      wait_quiet();
    end
    if (u_home.releases == 0) env.error("no eviction for the ninth line");
    csr_write(RegCtrl, 32'h0);
    csr_expect(RegStatus, 32'h0, 32'h1, "(IDLE after writing FLUSH 0)");

    // Flushes in the middle of traffic lose nothing
    use_lines(12, 2);
    env.cache_rate_permille = 20;
    fork
      run_traffic(200);
      repeat (4) begin
        wait_cycles(300 + $urandom_range(300));
        csr_write(RegCtrl, 32'h1);
      end
    join
    flush_and_check();
    csr_expect(RegStatus, 32'h1, 32'h7, "(at the end)");
  endtask

  // Register reset values and access rules
  typedef struct {
    logic [ApbAddrWidth-1:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
  } reg_t;

  task automatic test_apb_registers();
    reg_t rw[] = '{
      '{RegMemBaseLo, 32'h0, 32'hffff_ffc0},
      '{RegMemBaseHi, 32'h0, 32'h0000_00ff},
      '{RegMemMaskLo, 32'h0, 32'hffff_ffc0},
      '{RegMemMaskHi, 32'h0, 32'h0000_00ff},
      '{RegObjBaseLo, 32'hffff_f800, 32'hffff_f800},
      '{RegObjBaseHi, 32'hff, 32'h0000_00ff},
      '{RegQuota, 32'd4, 32'h0000_003f},
      '{RegTickDiv, 32'd64, 32'h0000_ffff},
      '{RegEccInject, 32'h0, 32'h007f_7f07},
      '{RegIrqEnable, 32'h0, 32'h0000_007f},
      '{RegObjIndex, 32'h0, 32'h0000_00ff},
      '{RegObjMode, 32'h0, 32'h0000_0307},
      '{RegObjCount, 32'h0, 32'hffff_ffff},
      '{RegObjLimit, 32'h0, 32'hffff_ffff},
      '{RegObjThreshold, 32'h0, 32'hffff_ffff},
      '{RegObjRing, 32'h0, 32'h0000_ffff}
    };
    logic [ApbAddrWidth-1:0] read_only[] = '{RegId, RegConfig, RegStatus, RegErrAddrLo, RegErrAddrHi};
    logic [ApbAddrWidth-1:0] unmapped[] = '{12'h038, 12'h03c, 12'h058, 12'h05c, 12'h07c, 12'h0fc,
                                           12'h120, 12'h280, 12'h7fc, 12'hffc};
    logic [31:0] config_value = {4'(SlotIdxWidth), 4'(ObjIdxWidth), 8'(NumMonitors), 8'(NumWaiters),
                                 8'(NumTrackers)};
    logic [31:0] data;
    logic [31:0] pattern;

    // Reset values
    csr_expect(RegId, AsuIdValue);
    csr_expect(RegConfig, config_value);
    csr_expect(RegCtrl, 32'h0);
    csr_expect(RegStatus, 32'h4, 32'h4, "(INIT_BUSY during the sweep)");
    foreach (rw[i]) csr_expect(rw[i].addr, rw[i].reset, '1, "(reset)");
    csr_expect(RegErrInfo, 32'h0);
    csr_expect(RegErrAddrLo, 32'h0);
    csr_expect(RegErrAddrHi, 32'h0);
    csr_expect(RegErrCount, 32'h0);
    csr_expect(RegIrqStatus, 32'h0);
    for (int k = 0; k < NumThreshPendRegs; k++) csr_expect(RegThreshPend0 + 12'(4 * k), 32'h0);
    if (irq_error || irq_threshold) env.error("an interrupt is high after reset");

    // Read-write fields, whole and by byte
    foreach (rw[i]) begin
      pattern = {$urandom};
      csr_write(rw[i].addr, pattern);
      csr_expect(rw[i].addr, pattern & rw[i].writable, '1, "(written)");
      csr_write(rw[i].addr, ~pattern, 4'b0100);
      csr_expect(rw[i].addr, {pattern[31:24], ~pattern[23:16], pattern[15:0]} & rw[i].writable, '1,
                 "(byte 2 written)");
      csr_write(rw[i].addr, rw[i].reset);
      if (u_apb.last_wait_states != 0) env.error($sformatf("register %03h took wait states", rw[i].addr));
    end

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) begin
      csr_read(read_only[i], pattern);
      csr_write(read_only[i], ~pattern, 4'hf, 1);
      csr_read(read_only[i], data);
      if ((read_only[i] != RegStatus) && data !== pattern)
        env.error($sformatf("read-only register %03h changed from %08h to %08h", read_only[i],
                            pattern, data));
    end

    // Unmapped offsets read 0 and answer PSLVERR
    foreach (unmapped[i]) begin
      csr_read(unmapped[i], data, 1);
      if (data !== 32'h0) env.error($sformatf("unmapped offset %03h reads %08h", unmapped[i], data));
      csr_write(unmapped[i], '1, 4'hf, 1);
    end

    // Object commands after the sweep, and command values other than READ and WRITE
    obj_wait_init();
    csr_expect(RegStatus, 32'h1, 32'h7, "(after the sweep)");
    obj_expect_state(0, MODE_OFF, 0, 0, 0, 0, 0, "object 0 after reset");
    obj_config(0, MODE_OFF, 0, 0);
    csr_write(RegObjCmd, 32'd0, 4'hf, 1);
    csr_write(RegObjCmd, 32'd3, 4'hf, 1);
    csr_write(RegObjCmd, 32'd7, 4'hf, 1);
    for (int k = 0; k < NumThreshPendRegs; k++) begin
      csr_write(RegThreshPend0 + 12'(4 * k), '1);
      csr_expect(RegThreshPend0 + 12'(4 * k), 32'h0);
    end

    // Write-one-to-clear and read-only bits
    csr_write(RegIrqStatus, 32'h2);
    csr_expect(RegIrqStatus, 32'h0);
    csr_write(RegErrInfo, '1);
    csr_expect(RegErrInfo, 32'h0);
    csr_write(RegCtrl, 32'h0);
    csr_expect(RegCtrl, 32'h0);
    csr_expect(RegStatus, 32'h1, 32'h7, "(at the end)");
  endtask

  // Throughput: eight cores on one 64-bit counter
  task automatic test_perf_hot_counter();
    int unsigned total = NumCores * 1250;
    int unsigned first = total / 10;
    int unsigned last = total - total / 10;
    real per_op;
    fixed_home();
    use_lines(1, 1);
    env.op_weight = '{0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    env.size64_pct = 100;
    env.unit_operand = 1;
    env.spread_sources = 0;
    env.max_outstanding = QuotaReset;
    env.request_rate_pct = 100;
    env.ok_cycles.delete();
    run_traffic(1250);
    if (env.ok_cycles.size() < total) begin
      env.error($sformatf("%0d operations retired, expected %0d", env.ok_cycles.size(), total));
      return;
    end
    per_op = real'(env.ok_cycles[last] - env.ok_cycles[first]) / real'(last - first);
    metric("hot_counter_cycles_per_op", per_op, "cycles", "<=", 2.0);
    flush_and_check();
  endtask

  // Throughput: atomics to lines the ASU does not hold, 24-cycle home
  task automatic test_perf_distinct_lines();
    int unsigned total = NumCores * 500;
    int unsigned first = total / 10;
    int unsigned last = total - total / 10;
    real per_op;
    fixed_home();
    env.fresh_lines = 1;
    env.fresh_next = fresh_line();
    next_line += 20_000;
    env.op_weight = '{1, 4, 1, 1, 1, 1, 1, 1, 1, 0};
    env.size64_pct = 50;
    env.spread_sources = 0;
    env.max_outstanding = QuotaReset;
    env.request_rate_pct = 100;
    env.ok_cycles.delete();
    run_traffic(500);
    env.fresh_lines = 0;
    if (env.ok_cycles.size() < total) begin
      env.error($sformatf("%0d operations retired, expected %0d", env.ok_cycles.size(), total));
      return;
    end
    per_op = real'(env.ok_cycles[last] - env.ok_cycles[first]) / real'(last - first);
    metric("distinct_lines_cycles_per_op", per_op, "cycles", "<=", 4.0);
    if (u_home.grant_latency_min != 24 || u_home.grant_latency_max != 24)
      env.error($sformatf("home GRANT latency %0d to %0d cycles, the target assumes 24",
                          u_home.grant_latency_min, u_home.grant_latency_max));
    flush_and_check();
  endtask

  // One reset while atomics, parked takes, armed monitors and doorbell bursts are all in
  // flight, with an atomic held on the request channel through it
  task automatic test_reset_all_ports();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    line_t line;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    for (int round = 0; round < 3; round++) begin
      mon_setup(400);
      random_home(30, 80);
      use_lines(8, 2);
      env.cache_rate_permille = 20;
      env.rsp_ready_pct = 70;
      env.cache_stop = 0;
      obj_wait_init();
      csr_write(RegTickDiv, 32);
      obj_config(1, MODE_CREDIT, 0, 4);
      dma_configure(2, MODE_CREDIT, '0, 32'd100_000);
      sources.delete();
      tags.delete();
      for (int i = 0; i < 2; i++) begin
        obj_park(OP_OBJ_TAKE, 1, 2 + i, source, tag, "TAKE parked before the reset");
        sources.push_back(source);
        tags.push_back(tag);
      end

      // Slow doorbell bursts on four channels until the reset, random atomics and arms
      u_axi.w_valid_pct = 20;
      data.delete();
      strb.delete();
      repeat (16) begin
        data.push_back({$urandom, 32'd1});
        strb.push_back('1);
      end
      b = dma_read(5, 2, 8);
      env.ops_per_core = 100_000;
      env.generate_requests = 1;
      mon_traffic_run = 1;
      fork
        mon_arm_traffic(16, 40);
        begin
          wait_cycles(300 + $urandom_range(600));
          mon_traffic_run = 0;
        end
        while (mon_traffic_run) begin
          for (int c = 0; c < 4; c++)
            if (u_axi.outstanding[c] < 2)
              b = u_axi.write_burst(c, axi_id_t'(c), dma_addr(2), 3'd3, AXI_BURST_FIXED, data, strb);
          @(posedge clk);
        end
      join
      env.generate_requests = 0;
      while (env.beat_queue[DirectedPort].size() != 0 || requester_valid[DirectedPort]) @(posedge clk);
      if (env.model.arms_outstanding() == 0) env.error("no arm outstanding at the reset");
      if (u_axi.idle()) env.error("the doorbell bursts ended before the reset");
      env.hit("reset_all_ports");

      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 2 + $urandom_range(20));
        begin
          wait_cycles(1);
          line = fresh_line();
          send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd5, 1'b0), 64'd2, 5'd17, 6'd33);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      u_axi.w_valid_pct = 100;
      if (env.model.outstanding() > 1)
        env.error($sformatf("%0d requests accepted during reset", env.model.outstanding()));

      // Registers, objects and the held atomic after the reset. Nothing from before is answered.
      csr_expect(RegTickDiv, TickDivReset, 32'hffff, "(after reset)");
      csr_expect(RegErrCount, 0, 32'hffff, "(after reset)");
      csr_expect(RegStatus, 32'h4, 32'h6, "(FLUSH_BUSY clear and INIT_BUSY set after reset)");
      expect_status(5'd17, 6'd33, ST_OK, "atomic held through reset");
      obj_wait_init();
      obj_expect_state(1, MODE_OFF, 0, 0, 0, 0, 0, "object with takes parked before the reset");
      obj_expect_state(2, MODE_OFF, 0, 0, 0, 0, 0, "object of the doorbell bursts");
      foreach (env.address_pool[i]) store_line(addr_line(env.address_pool[i]), 3'd0, {$urandom, $urandom});
      wait_cycles(300);
      foreach (sources[i])
        if (answered(sources[i], tags[i])) env.error("a TAKE parked before the reset was answered");
      if (u_home.lines_held_by_asu() > 1) env.error("the home holds ASU lines from before the reset");
    end

    // Every port works again
    mon_setup(400);
    use_lines(8, 2);
    env.cache_stop = 0;
    obj_config(1, MODE_CREDIT, 0, 4);
    dma_configure(2, MODE_CREDIT, '0, 32'd16, 0);
    obj_park(OP_OBJ_TAKE, 2, 3, source, tag, "TAKE after the resets");
    b = dma_post(0, 2, 32'd3);
    dma_expect_b(b, AXI_RESP_OKAY, "post after the resets");
    expect_answer(source, tag, ST_OK, '0, "TAKE woken by a doorbell after the resets");
    obj_expect(OP_OBJ_POST, 1, 2, ST_OK, 64'd0, "core POST after the resets");
    run_mixed(150, 16, 30);
    mon_sweep();
    dma_wait_idle();
    flush_and_check();
  endtask

  // OBJ_CMD reads 0, OBJ_RING keeps a head for rings only, ERR_COUNT clears on any enabled
  // byte only, and a first CAS beat that waits for its partner keeps STATUS.IDLE low
  task automatic test_csr_spec_corners();
    line_t line = fresh_line();
    addr_t a = make_addr(line, 3'd2, 1'b0);
    logic [31:0] data;
    logic [3:0] strobes[] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b1111};
    random_home(10, 100);

    // OBJ_CMD during the sweep, after it and after commands
    csr_expect(RegObjRing, 32'h0, '1, "(reset)");
    csr_read(RegObjCmd, data);
    if (data !== 32'h0) env.error($sformatf("OBJ_CMD reads %08h during the sweep", data));
    obj_wait_init();
    csr_write(RegObjIndex, 32'd5);
    csr_read(RegObjCmd, data);
    if (data !== 32'h0 || u_apb.last_wait_states != 0)
      env.error($sformatf("OBJ_CMD reads %08h with %0d wait states after the sweep", data,
                          u_apb.last_wait_states));
    obj_config(5, MODE_CREDIT, 1, 8);
    csr_expect(RegObjCmd, 32'h0, '1, "(after a WRITE command)");
    obj_expect_state(5, MODE_CREDIT, 0, 0, 1, 8, 0, "object 5 after WRITE");
    csr_expect(RegObjCmd, 32'h0, '1, "(after a READ command)");
    csr_write(RegObjCmd, 32'd3, 4'hf, 1);
    csr_expect(RegObjCmd, 32'h0, '1, "(after a refused command)");

    // OBJ_RING.TAIL and the status bits of OBJ_MODE ignore writes without PSLVERR
    csr_write(RegObjRing, 32'hffff_1234);
    csr_expect(RegObjRing, 32'h0000_1234, '1, "(TAIL written)");
    csr_write(RegObjRing, 32'h5678_9abc, 4'b1100);
    csr_expect(RegObjRing, 32'h0000_1234, '1, "(upper half written alone)");
    csr_write(RegObjRing, 32'h0000_00cd, 4'b0001);
    csr_expect(RegObjRing, 32'h0000_12cd, '1, "(HEAD low byte written)");
    csr_write(RegObjMode, 32'hffff_fffd);
    csr_expect(RegObjMode, 32'h0000_0305, '1, "(every bit written)");
    csr_write(RegObjMode, 32'h6);
    csr_expect(RegObjMode, 32'h0000_0006, '1, "(mode 6 held until a command)");

    // A head is kept for a ring only, and READ loads OBJ_RING with head and tail
    obj_config_case(6, MODE_CREDIT, 1, 8, 0, 0, "credit written with OBJ_RING.HEAD past its limit",
                    16'd9);
    obj_config(7, MODE_RING, 3, 5, 0, 16'd4);
    obj_expect_state(7, MODE_RING, 0, 0, 3, 5, 0, "ring 7 after WRITE", 16'd4, 16'd2);
    csr_expect(RegObjMode, 32'h0000_0004, '1, "(after READ of a ring)");
    csr_expect(RegObjRing, 32'h0002_0004, '1, "(after READ of a ring)");
    csr_write(RegObjRing, 32'h0000_0001);
    csr_expect(RegObjRing, 32'h0002_0001, '1, "(HEAD written after READ of a ring)");
    obj_expect_state(6, MODE_CREDIT, 0, 0, 1, 8, 0, "credit written with a head");
    csr_expect(RegObjRing, 32'h0, '1, "(after READ of a credit object)");
    obj_expect(OP_OBJ_READ, 6, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1), "READ of the credit object");
    obj_expect(OP_OBJ_READ, 7, 0, ST_OK, obj_read_value(MODE_RING, 0, 0, 3, 16'd4), "READ of ring 7");

    // ERR_COUNT keeps its count on a write without strobes and clears on any byte
    foreach (strobes[i]) begin
      int unsigned errors = 2 + i;
      clear_error_log();
      repeat (errors) begin
        env.push_beat(DirectedPort, make_beat(5'h1f, SIZE_64, a, '0, 5'd9, 6'(i)));
        wait_quiet();
      end
      csr_expect(RegErrCount, errors, 32'hffff, "(before the writes)");
      csr_write(RegErrCount, '1, 4'b0000);
      csr_expect(RegErrCount, errors, 32'hffff, "(after a write with PSTRB 0)");
      csr_write(RegErrCount, i % 2 ? '1 : 32'h0000_1234, strobes[i]);
      csr_expect(RegErrCount, 32'h0, '1, $sformatf("(after a write with PSTRB %04b)", strobes[i]));
    end
    clear_error_log();

    // IDLE while a first beat waits, whole pair
    csr_expect(RegStatus, 32'h1, 32'h7, "(idle before the first beat)");
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a, 64'd7, 5'd10, 6'd20), 1);
    wait_cycles(40);
    for (int n = 0; n < 4; n++) begin
      csr_expect(RegStatus, 32'h0, 32'h1, "(IDLE while a first CAS beat waits)");
      wait_cycles($urandom_range(60));
    end
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a, 64'd8, 5'd10, 6'd20));
    expect_status(5'd10, 6'd20, ST_OK, "CAS64 completed after a long wait");
    flush();
    csr_expect(RegStatus, 32'h1, 32'h7, "(idle after the pair and the flush)");

    // A misaligned pair also waits, then ends in one ERROR without a line
    env.push_beat(DirectedPort, make_beat(OP_CAS, SIZE_64, a + 4, 64'd7, 5'd10, 6'd21), 1);
    wait_cycles(40);
    csr_expect(RegStatus, 32'h0, 32'h1, "(IDLE while a misaligned first beat waits)");
    env.push_beat(DirectedPort, make_beat(OP_CAS_NEW, SIZE_64, a + 4, 64'd8, 5'd10, 6'd21));
    expect_status(5'd10, 6'd21, ST_ERROR, "misaligned CAS64 pair");
    wait_quiet();
    wait_cycles(20);
    csr_expect(RegStatus, 32'h1, 32'h7, "(idle after the misaligned pair)");
    expect_error_log(ERR_ALIGN, 5'd10, 6'd21, a + 4, 1, "misaligned CAS64 pair");
    flush_and_check();
  endtask

  // Each test runs from its own process, which keeps the generated code of one test in
  // one function and the C++ build short.
  string test_names[] = '{
    "amo_random",
    "amo_hot_line",
    "amo_distinct_lines",
    "words_per_line",
    "home_core_stores",
    "recall_in_flight",
    "dr2_recall_after_grant",
    "dr3_release_crossing",
    "decode_errors",
    "cas_pairs",
    "quota_retry",
    "rsp_backpressure",
    "reset_mid_traffic",
    "reset_first_cycle",
    "flush_idle",
    "apb_registers",
    "perf_hot_counter",
    "perf_distinct_lines",
    "dr2_recall_in_alu",
    "dr2_recall_after_writeback",
    "dr3_release_first",
    "dr3_reacquire",
    "dr3_give_up_same_cycle",
    "dr3_home_same_cycle",
    "request_after_release",
    "request_after_ack",
    "word_switch_in_flight",
    "lookup_at_give_up",
    "release_in_wb_cycle",
    "tail_selected",
    "issued_tail",
    "dr2_recall_before",
    "gls_smoke",
    "csr_spec_corners",
    "reset_all_ports"
  };
  int selected_test = -1;
  bit test_done = 0;

  initial begin
    wait (selected_test == 0);
    test_amo_random();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 1);
    test_amo_hot_line();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 2);
    test_amo_distinct_lines();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 3);
    test_words_per_line();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 4);
    test_home_core_stores();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 5);
    test_recall_in_flight();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 6);
    test_dr2_recall_after_grant();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 7);
    test_dr3_release_crossing();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 8);
    test_decode_errors();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 9);
    test_cas_pairs();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 10);
    test_quota_retry();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 11);
    test_rsp_backpressure();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 12);
    test_reset_mid_traffic();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 13);
    test_reset_first_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 14);
    test_flush_idle();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 15);
    test_apb_registers();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 16);
    test_perf_hot_counter();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 17);
    test_perf_distinct_lines();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 18);
    test_dr2_recall_in_alu();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 19);
    test_dr2_recall_after_writeback();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 20);
    test_dr3_release_first();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 21);
    test_dr3_reacquire();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 22);
    test_dr3_give_up_same_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 23);
    test_dr3_home_same_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 24);
    test_request_after_release();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 25);
    test_request_after_ack();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 26);
    test_word_switch_in_flight();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 27);
    test_lookup_at_give_up();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 28);
    test_release_in_wb_cycle();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 29);
    test_tail_selected();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 30);
    test_issued_tail();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 31);
    test_dr2_recall_before();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 32);
    test_gls_smoke();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 33);
    test_csr_spec_corners();
    test_done = 1;
  end

  initial begin
    wait (selected_test == 34);
    test_reset_all_ports();
    test_done = 1;
  end

  // Tests of the object engine, the doorbell port and the monitor unit live in their own
  // files. Each file lists its names and starts its test when selected_name matches.
  string selected_name = "";

  `include "tb_tests_obj.svh"
  `include "tb_tests_dma.svh"
  `include "tb_tests_mon.svh"
  `include "tb_tests_ring.svh"
  `include "tb_tests_ring_cases.svh"
  `include "tb_tests_domain.svh"
  `include "tb_tests_partition.svh"
  `include "tb_tests_ecc.svh"
  `include "tb_tests_ecc_perf.svh"

  // Short enough for the gate-level netlist, and it reaches every unit: random atomics from
  // the eight cores while the directed port posts and takes, a doorbell burst wakes parked
  // takes and a home notice wakes an armed monitor. A corrected and an uncorrectable record
  // error follow at the end.
  task automatic test_gls_smoke();
    source_t source;
    tag_t tag;
    source_t first_source;
    tag_t first_tag;
    source_t second_source;
    tag_t second_tag;
    mon_arm_t arm;
    dma_burst burst;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned flip_bit;
    logic [31:0] flip;
    logic [31:0] ecc_count;
    logic [31:0] ecc_last;
    logic [31:0] irq_status;
    string ecc_problem;

    mon_setup();
    random_home(20, 80);
    use_lines(6, 2);
    env.rsp_ready_pct = 80;
    env.max_outstanding = 4;
    obj_wait_init();
    obj_clear_errors();
    obj_config(5, MODE_CREDIT, 2, 16);
    obj_config(7, MODE_RING, 0, 4, 0, 16'd2);
    dma_configure(6, MODE_CREDIT, '0, 32'd16, 0);

    fork
      run_traffic(60);
      begin
        // Core posts and takes
        obj_expect(OP_OBJ_POST, 5, 3, ST_OK, 64'd2, "POST 3 on count 2");
        obj_expect(OP_OBJ_TRY_TAKE, 5, 4, ST_OK, 64'd5, "TRY_TAKE 4 of 5");
        obj_park(OP_OBJ_TAKE, 5, 2, source, tag, "TAKE 2 of 1");
        obj_expect(OP_OBJ_POST, 5, 1, ST_OK, 64'd1, "POST that covers the parked TAKE");
        expect_answer(source, tag, ST_OK, '0, "wake of the parked TAKE");
        obj_expect(OP_OBJ_READ, 5, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ after the wake");

        // Ring of 4 from slot 2, so the post wraps to slot 0
        obj_expect(OP_OBJ_POST, 7, 3, ST_OK, ring_value(0, 2), "ring POST 3 at slot 2");
        obj_expect(OP_OBJ_TAKE, 7, 2, ST_OK, ring_value(3, 2), "ring TAKE 2 granted at slot 2");
        obj_expect(OP_OBJ_READ, 7, 0, ST_OK, obj_read_value(MODE_RING, 0, 0, 1, 16'd0),
                   "ring READ after the take");

        // Doorbell burst of three posts of 1 under takes of 1 and 2
        obj_park(OP_OBJ_TAKE, 6, 1, first_source, first_tag, "TAKE 1 of 0");
        obj_park(OP_OBJ_TAKE, 6, 2, second_source, second_tag, "TAKE 2 behind it");
        repeat (3) begin
          data.push_back({$urandom, 32'd1});
          strobes.push_back('1);
        end
        burst = u_axi.write_burst(3, 4'd3, dma_addr(6), 3'd3, AXI_BURST_FIXED, data, strobes);
        expect_answer(first_source, first_tag, ST_OK, '0, "TAKE 1 woken by the burst");
        expect_answer(second_source, second_tag, ST_OK, '0, "TAKE 2 woken by the burst");
        dma_expect_b(burst, AXI_RESP_OKAY, "doorbell burst");
        burst = dma_read(3, 6);
        dma_expect_r(burst, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, '0),
                     "doorbell read after the wakes");

        // Monitor arm on a line of its own, woken by a home notice
        arm = arm_equal(SIZE_64, fresh_line(), 3'd1, 1'b0, 5'd20);
        wait_arm_read(arm);
        wait_cycles(30);
        expect_waiting(arm, "arm before the notice");
        push_notice(arm.line);
        expect_answered(arm, "arm woken by a home notice");
      end
    join

    dma_wait_idle();

    // Domains: a READ of an object moved to domain 1, and a park refused at a pool cap of 0
    dom_config(5, 1, MODE_CREDIT, 0, 16);
    obj_expect(OP_OBJ_READ, 5, 0, ST_ERROR, '0, "READ of an object of another domain");
    csr_expect(RegDomainViolation0, 32'h1, '1, "(DOMAIN_VIOLATION[0] after one domain error)");
    dom_caps(0, 0, MonCapReset, TrkCapReset);
    obj_expect(OP_OBJ_TAKE, 6, 1, ST_RETRY, '0, "TAKE at a pool cap of 0");
    dom_write(RegDomainLimit0, dom_limit_reset());
    obj_check_error_count("before the record errors");

    // Single flip on a random codeword bit: the TRY_TAKE corrects it and completes as usual
    flip_bit = $urandom_range(EccCodeBits - 1);
    flip = ecc_inject_value(1, flip_bit);
    obj_config(8, MODE_CREDIT, 3, 16);
    csr_write(RegEccInject, flip);
    env.model.ecc_arm(8, flip);
    obj_expect(OP_OBJ_POST, 8, 2, ST_OK, 64'd3,
               $sformatf("POST that writes a flip of bit %0d", flip_bit));
    csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the flipped write)");
    csr_expect(RegEccCount, 32'h0, '1, "(ECC_COUNT before the corrected read)");
    obj_expect(OP_OBJ_TRY_TAKE, 8, 4, ST_OK, 64'd5, "TRY_TAKE 4 of 5 through the corrected record");
    csr_expect(RegEccCount, 32'h1, '1, "(ECC_COUNT after one correction)");
    csr_expect(RegEccLast, 32'd8, '1, "(ECC_LAST after the correction)");
    csr_expect(RegIrqStatus, 32'h8, 32'h8, "(CORRECTED after the correction)");
    csr_read(RegEccCount, ecc_count);
    csr_read(RegEccLast, ecc_last);
    csr_read(RegIrqStatus, irq_status);
    ecc_problem = env.model.ecc_mismatch(ecc_count, ecc_last, irq_status[3]);
    if (ecc_problem != "") env.error($sformatf("after the correction: %s", ecc_problem));
    obj_expect(OP_OBJ_READ, 8, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1),
               "READ of the rewritten record");
    csr_expect(RegEccCount, 32'h1, '1, "(ECC_COUNT after the rewritten record is read)");

    // Default injection flips two check bits: the parked TAKE and the READ get ERROR
    obj_config(9, MODE_CREDIT, 0, 16);
    obj_park(OP_OBJ_TAKE, 9, 4, source, tag, "TAKE 4 of 0");
    csr_write(RegEccInject, EccInjectArm);
    env.model.ecc_arm(9, EccInjectArm);
    obj_expect(OP_OBJ_POST, 9, 1, ST_OK, 64'd0, "POST that writes an uncorrectable record");
    csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the uncorrectable write)");
    obj_clear_errors();
    obj_next_key(first_source, first_tag);
    obj_send(OP_OBJ_READ, 9, 0, first_source, first_tag);
    expect_answer(first_source, first_tag, ST_ERROR, '0, "READ of the uncorrectable record");
    expect_answer(source, tag, ST_ERROR, '0, "TAKE parked on the uncorrectable record");
    expect_error_log(ERR_ECC, first_source, first_tag, obj_addr(9), 1, "uncorrectable record");
    obj_expect_state(9, MODE_OFF, 0, 0, 0, 0, 0, "object off after the uncorrectable record");
    csr_expect(RegEccCount, 32'h1, '1, "(ECC_COUNT after the uncorrectable record)");

    obj_check_error_count("after the smoke run");
    flush_and_check();
    require_every_operation();
  endtask

  task automatic run_test(string name);
    bit found = 0;
    next_line = {2'b01, 32'($urandom)} & ~34'hff_ffff;
    foreach (test_names[i]) if (test_names[i] == name) selected_test = i;
    foreach (obj_test_names[i]) if (obj_test_names[i] == name) found = 1;
    foreach (dma_test_names[i]) if (dma_test_names[i] == name) found = 1;
    foreach (mon_test_names[i]) if (mon_test_names[i] == name) found = 1;
    foreach (ring_test_names[i]) if (ring_test_names[i] == name) found = 1;
    foreach (ring_case_test_names[i]) if (ring_case_test_names[i] == name) found = 1;
    foreach (dom_test_names[i]) if (dom_test_names[i] == name) found = 1;
    foreach (part_test_names[i]) if (part_test_names[i] == name) found = 1;
    foreach (ecc_test_names[i]) if (ecc_test_names[i] == name) found = 1;
    foreach (ecc_perf_test_names[i]) if (ecc_perf_test_names[i] == name) found = 1;
    if (ecc_scen_test(name)) found = 1;
    if (selected_test < 0 && !found) begin
      env.error($sformatf("no test named %s", name));
      return;
    end
    if (found) selected_name = name;
    wait (test_done);
  endtask
