// Directed ring object cases

  string ring_case_test_names[] = '{
    "ring_wrap",
    "ring_post_frees_several",
    "ring_behind_parked",
    "ring_dr18",
    "ring_dr21",
    "ring_errors",
    "ring_mode_change",
    "ring_parity",
    "ring_doorbell_burst",
    "ring_reset",
    "read_layout"
  };

  int ring_case_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (ring_case_test_names[i])
      if (ring_case_test_names[i] == selected_name) ring_case_selected = i;
  end

  // A ring as the test expects it, kept in step with the operations the test sends
  typedef struct {
    int unsigned index;
    int unsigned size;
    int unsigned head;
    int unsigned count;
  } ring_t;

  // Answer of a granted or failed POST, TAKE or TRY_TAKE, and of a wake (count 0)
  function automatic data_t ring_value(count_t count, int unsigned slot);
    return {ring_idx_t'(slot), 16'h0, count};
  endfunction

  function automatic int unsigned ring_step(int unsigned size, int unsigned slot,
                                            longint unsigned amount);
    return int'((longint'(slot) + amount) % size);
  endfunction

  function automatic int unsigned ring_tail(ring_t ring);
    return ring_step(ring.size, ring.head, ring.count);
  endfunction

  task automatic ring_config(output ring_t ring, input int unsigned index, int unsigned size,
                             int unsigned head = 0, int unsigned count = 0, count_t threshold = 0);
    ring = '{index: index, size: size, head: head, count: count};
    obj_config(index, MODE_RING, count, size, threshold, ring_idx_t'(head));
  endtask

  // Only while nothing is parked, so the post grants nobody
  task automatic ring_post(inout ring_t ring, input int unsigned amount, string what);
    obj_expect(OP_OBJ_POST, ring.index, amount, ST_OK, ring_value(ring.count, ring_tail(ring)), what);
    ring.count += amount;
  endtask

  task automatic ring_take(inout ring_t ring, input logic [4:0] opcode, int unsigned amount,
                           string what);
    obj_expect(opcode, ring.index, amount, ST_OK, ring_value(ring.count, ring.head), what);
    ring.head = ring_step(ring.size, ring.head, amount);
    ring.count -= amount;
  endtask

  task automatic ring_fail(ring_t ring, int unsigned amount, string what);
    obj_expect(OP_OBJ_TRY_TAKE, ring.index, amount, ST_FAIL, ring_value(ring.count, ring.head), what);
  endtask

  // Core READ and OBJ_CMD READ of the ring
  task automatic ring_check(ring_t ring, bit waiters, string what, count_t threshold = 0);
    obj_expect(OP_OBJ_READ, ring.index, 0, ST_OK,
               obj_read_value(MODE_RING, 0, waiters, ring.count, ring_idx_t'(ring.head)),
               {what, ", READ"});
    obj_expect_state(ring.index, MODE_RING, 0, waiters, ring.count, ring.size, threshold,
                     {what, ", OBJ_CMD READ"}, ring_idx_t'(ring.head), ring_idx_t'(ring_tail(ring)));
  endtask

  // Wakes in list order, each with its own first slot
  task automatic ring_expect_wakes(source_t sources[$], tag_t tags[$], int unsigned slots[$],
                                   string what);
    longint unsigned last = 0;
    longint unsigned when;
    core_rsp_t rsp;
    foreach (sources[i]) begin
      for (int n = 0; n < 2000 && !answered(sources[i], tags[i]); n++) @(posedge clk);
      when = answered(sources[i], tags[i]) ? answers[int'({sources[i], tags[i]})].cycle : 0;
      wait_answer(sources[i], tags[i], rsp);
      if (rsp.status != ST_OK || rsp.data != ring_value(0, slots[i]))
        env.error($sformatf("%s, take %0d: expected OK data %016h (slot %0d), seen %s data %016h", what,
                            i, ring_value(0, slots[i]), slots[i], rsp.status.name(), rsp.data));
      if (i > 0 && when <= last)
        env.error($sformatf("%s: take %0d woken at cycle %0d, not after take %0d (%0d)", what, i, when,
                            i - 1, last));
      last = when;
    end
  endtask

  task automatic ring_park(ring_t ring, int unsigned amount, ref source_t sources[$],
                           ref tag_t tags[$], input string what);
    source_t source;
    tag_t tag;
    obj_park(OP_OBJ_TAKE, ring.index, amount, source, tag, what);
    sources.push_back(source);
    tags.push_back(tag);
  endtask

  // Rewrite the ring from what OBJ_CMD READ loaded, with a new threshold, as software would
  task automatic ring_write_back(int unsigned index, count_t threshold);
    obj_state_t state;
    int unsigned handle;
    obj_cmd_read(index, state);
    csr_write(RegObjThreshold, threshold);
    handle = env.model.obj_cmd_start(1, index, state.mode, state.count, state.limit, threshold,
                                     env.cycle, state.head);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
  endtask

  // Doorbell beats on objects the doorbell shadow does not follow are logged by the doorbell
  // side of the model, so ERR_COUNT is held against both sides
  int unsigned ring_dma_always_base;
  int unsigned ring_dma_maybe_base;

  task automatic ring_clear_errors();
    obj_clear_errors();
    ring_dma_always_base = dma.logged_always;
    ring_dma_maybe_base = dma.logged_maybe;
  endtask

  task automatic ring_start(int unsigned home_latency = 10);
    obj_start(home_latency);
    ring_dma_always_base = dma.logged_always;
    ring_dma_maybe_base = dma.logged_maybe;
  endtask

  task automatic ring_check_error_count(string what);
    logic [31:0] count;
    int unsigned low;
    int unsigned high;
    env.model.obj_settle();
    low = env.model.error_total - obj_error_base + dma.logged_always - ring_dma_always_base;
    high = low + env.model.obj_errors_maybe - obj_error_maybe_base + dma.logged_maybe -
        ring_dma_maybe_base;
    csr_read(RegErrCount, count);
    if (count[15:0] < low || count[15:0] > high)
      env.error($sformatf("%s: ERR_COUNT %0d, the model logged %0d to %0d", what, count[15:0], low,
                          high));
  endtask

  function automatic bit ring_pending(int unsigned index, logic [31:0] pend);
    return pend[index % 32];
  endfunction

  // Wrap at S - 1, grants of several slots across it and parked takes that wrap
  task automatic test_ring_wrap();
    int unsigned sizes[] = '{1, 2, 3, 4, 5, 7, RingMaxSize};
    ring_t ring;
    source_t source;
    tag_t tag;
    ring_start();

    foreach (sizes[i]) begin
      int unsigned size = sizes[i];
      int unsigned span = size < 3 ? size : 3;
      int unsigned steps = size > 16 ? 6 : 2 * size + 2;
      string name = $sformatf("ring of %0d", size);

      // Single slots through the wrap, one slot filled ahead where the ring has room
      ring_config(ring, 30 + i, size, size > 16 ? size - 3 : 0);
      if (size > 1) ring_post(ring, 1, {name, ": first POST 1"});
      for (int step = 0; step < int'(steps); step++) begin
        ring_post(ring, 1, $sformatf("%s: POST 1, step %0d", name, step));
        ring_take(ring, step % 2 != 0 ? OP_OBJ_TRY_TAKE : OP_OBJ_TAKE, 1,
                  $sformatf("%s: take 1, step %0d", name, step));
      end
      ring_check(ring, 0, {name, " after single slots"});

      // Grants of several slots starting at S - 1
      ring_config(ring, 30 + i, size, size - 1);
      ring_post(ring, span, {name, ": POST from S - 1"});
      ring_take(ring, OP_OBJ_TAKE, span, {name, ": TAKE across the wrap"});
      ring_check(ring, 0, {name, " after a TAKE across the wrap"});
      ring_post(ring, span, {name, ": second POST"});
      ring_take(ring, OP_OBJ_TRY_TAKE, span, {name, ": TRY_TAKE"});

      // The whole ring in one grant
      ring_post(ring, size, {name, ": POST of the size"});
      ring_fail(ring, size + 1, {name, ": TRY_TAKE above the size"});
      ring_take(ring, OP_OBJ_TAKE, size, {name, ": TAKE of the size"});
      ring_check(ring, 0, {name, " after a TAKE of the whole ring"});

      // A parked take that wraps
      ring_config(ring, 30 + i, size, size - 1);
      obj_park(OP_OBJ_TAKE, ring.index, span, source, tag, {name, ": TAKE from S - 1"});
      obj_expect(OP_OBJ_POST, ring.index, span, ST_OK, ring_value(0, size - 1),
                 {name, ": POST under it"});
      expect_answer(source, tag, ST_OK, ring_value(0, size - 1), {name, ": parked TAKE woken"});
      ring.head = ring_step(size, size - 1, span);
      ring_check(ring, 0, {name, " after the parked TAKE"});
    end
    ring_check_error_count("after the wraps");
    wait_quiet();
  endtask

  // One post frees several takes, each with its own slots, contiguous and in list order
  task automatic test_ring_post_frees_several();
    source_t sources[$];
    tag_t tags[$];
    source_t last_source;
    tag_t last_tag;
    ring_t ring;
    dma_burst burst;
    int unsigned amounts_core[] = '{1, 2, 3, 1};
    int unsigned amounts_doorbell[] = '{1, 1, 2, 1};
    ring_start();

    // Core POST of 6 under takes of 1, 2, 3 and 1 from slot 5 of 8
    ring_config(ring, 33, 8, 5);
    foreach (amounts_core[i]) ring_park(ring, amounts_core[i], sources, tags, "TAKE on an empty ring");
    last_source = sources.pop_back();
    last_tag = tags.pop_back();
    obj_expect(OP_OBJ_POST, 33, 6, ST_OK, ring_value(0, 5), "POST 6 under four takes");
    ring_expect_wakes(sources, tags, '{5, 6, 0}, "takes freed by the core POST");
    wait_cycles(50);
    obj_expect_parked(last_source, last_tag, "fourth take after the count ran out");
    ring.head = 3;
    ring_check(ring, 1, "fourth take still parked");
    obj_expect(OP_OBJ_POST, 33, 3, ST_OK, ring_value(0, 3), "POST 3 for the fourth take");
    expect_answer(last_source, last_tag, ST_OK, ring_value(0, 3), "fourth take woken");
    ring.head = 4;
    ring.count = 2;
    ring_check(ring, 0, "after the core POSTs");

    // Doorbell POST of 4 under takes of 1, 1, 2 and 1 from slot 6 of 8
    sources.delete();
    tags.delete();
    ring_config(ring, 34, 8, 6);
    foreach (amounts_doorbell[i])
      ring_park(ring, amounts_doorbell[i], sources, tags, "TAKE on an empty ring");
    last_source = sources.pop_back();
    last_tag = tags.pop_back();
    burst = dma_post(0, 34, 32'd4);
    dma_expect_b(burst, AXI_RESP_OKAY, "doorbell POST 4 under four takes");
    ring_expect_wakes(sources, tags, '{6, 7, 0}, "takes freed by the doorbell POST");
    wait_cycles(50);
    obj_expect_parked(last_source, last_tag, "fourth take after the doorbell POST");
    obj_expect(OP_OBJ_POST, 34, 1, ST_OK, ring_value(0, 2), "POST 1 for the fourth take");
    expect_answer(last_source, last_tag, ST_OK, ring_value(0, 2), "fourth take woken");
    ring.head = 3;
    ring_check(ring, 0, "after the doorbell POST");

    // Every take freed with slots to spare, across the wrap of 16
    sources.delete();
    tags.delete();
    ring_config(ring, 35, 16, 14, 1);
    for (int i = 0; i < 3; i++) ring_park(ring, 2 + i, sources, tags, "TAKE of several slots");
    obj_expect(OP_OBJ_POST, 35, 10, ST_OK, ring_value(1, 15), "POST 10 under three takes");
    ring_expect_wakes(sources, tags, '{14, 0, 3}, "every take freed");
    ring.head = 7;
    ring.count = 2;
    ring_check(ring, 0, "with two slots left");
    ring_check_error_count("after the posts that free several takes");
    wait_quiet();
  endtask

  // A fresh TAKE parks and a TRY_TAKE fails behind a parked take, whatever the count
  task automatic test_ring_behind_parked();
    source_t sources[$];
    tag_t tags[$];
    ring_t ring;
    ring_start();

    ring_config(ring, 36, 6, 1, 2);
    ring_park(ring, 3, sources, tags, "TAKE 3 with 2 filled");
    ring_fail(ring, 1, "TRY_TAKE 1 behind the parked take");
    ring_fail(ring, 0, "TRY_TAKE 0 behind the parked take");
    ring_park(ring, 1, sources, tags, "fresh TAKE 1 behind the parked take");
    ring_fail(ring, 2, "TRY_TAKE 2 behind two parked takes");
    ring_check(ring, 1, "two takes parked over 2 filled slots");

    obj_expect(OP_OBJ_POST, 36, 1, ST_OK, ring_value(2, 3), "POST 1 that covers the first take");
    expect_answer(sources[0], tags[0], ST_OK, ring_value(0, 1), "TAKE 3 woken");
    wait_cycles(50);
    obj_expect_parked(sources[1], tags[1], "TAKE 1 with nothing left");
    ring.head = 4;
    ring.count = 0;
    ring_fail(ring, 1, "TRY_TAKE 1 behind the second take");
    obj_expect(OP_OBJ_POST, 36, 2, ST_OK, ring_value(0, 4), "POST 2");
    expect_answer(sources[1], tags[1], ST_OK, ring_value(0, 4), "TAKE 1 woken");
    ring.head = 5;
    ring.count = 1;
    ring_take(ring, OP_OBJ_TRY_TAKE, 1, "TRY_TAKE 1 with nothing parked");
    ring_fail(ring, 7, "TRY_TAKE above the size");
    ring_take(ring, OP_OBJ_TRY_TAKE, 0, "TRY_TAKE 0 with nothing parked");
    ring_check(ring, 0, "after the takes");

    // A take of the whole ring one slot short, with a single slot as the fresh request
    sources.delete();
    tags.delete();
    ring_config(ring, 37, 6, 4, 5);
    ring_park(ring, 6, sources, tags, "TAKE 6 with 5 filled");
    ring_fail(ring, 5, "TRY_TAKE 5 with 5 filled behind TAKE 6");
    ring_park(ring, 1, sources, tags, "fresh TAKE 1 with 5 filled");
    obj_expect(OP_OBJ_POST, 37, 1, ST_OK, ring_value(5, 3), "POST of the last slot");
    expect_answer(sources[0], tags[0], ST_OK, ring_value(0, 4), "TAKE 6 woken");
    wait_cycles(50);
    obj_expect_parked(sources[1], tags[1], "TAKE 1 after TAKE 6 took every slot");
    obj_expect(OP_OBJ_POST, 37, 1, ST_OK, ring_value(0, 4), "POST 1");
    expect_answer(sources[1], tags[1], ST_OK, ring_value(0, 4), "TAKE 1 woken");
    ring.count = 0;
    ring.head = 5;
    ring_check(ring, 0, "after the whole-ring take");
    ring_check_error_count("behind parked takes");
    wait_quiet();
  endtask

  // DR-18: ring of 4, empty. W1 takes 3 and parks, a POST of 2 does not cover it, a fresh
  // TAKE of 1 (W2) parks behind it, and a second POST of 2 wakes W1 at slot 0 and W2 at slot 3.
  task automatic test_ring_dr18();
    source_t sources[$];
    tag_t tags[$];
    ring_t ring;
    ring_start();

    ring_config(ring, 38, 4);
    ring_park(ring, 3, sources, tags, "W1: TAKE 3 on an empty ring");
    obj_expect(OP_OBJ_POST, 38, 2, ST_OK, ring_value(0, 0), "first POST 2");
    wait_cycles(30);
    obj_expect_parked(sources[0], tags[0], "W1 with 2 filled");
    ring_park(ring, 1, sources, tags, "W2: fresh TAKE 1 with 2 filled");
    obj_expect(OP_OBJ_TRY_TAKE, 38, 1, ST_FAIL, ring_value(2, 0), "TRY_TAKE 1 behind W1");
    obj_expect(OP_OBJ_POST, 38, 2, ST_OK, ring_value(2, 2), "second POST 2");
    ring_expect_wakes(sources, tags, '{0, 3}, "W1 and W2");
    ring_check(ring, 0, "empty after W1 and W2");

    // The second post of 1 wakes W1 alone
    sources.delete();
    tags.delete();
    ring_park(ring, 3, sources, tags, "W1: TAKE 3 on an empty ring");
    obj_expect(OP_OBJ_POST, 38, 2, ST_OK, ring_value(0, 0), "first POST 2");
    ring_park(ring, 1, sources, tags, "W2: fresh TAKE 1 with 2 filled");
    obj_expect(OP_OBJ_POST, 38, 1, ST_OK, ring_value(2, 2), "second POST of 1");
    expect_answer(sources[0], tags[0], ST_OK, ring_value(0, 0), "W1 woken alone");
    wait_cycles(50);
    obj_expect_parked(sources[1], tags[1], "W2 after a POST of 1");
    ring.head = 3;
    ring_check(ring, 1, "W2 parked at slot 3");
    obj_expect(OP_OBJ_POST, 38, 1, ST_OK, ring_value(0, 3), "POST for W2");
    expect_answer(sources[1], tags[1], ST_OK, ring_value(0, 3), "W2 woken");
    ring.head = 0;
    ring_check(ring, 0, "empty at the end");
    ring_check_error_count("DR-18");
    wait_quiet();
  endtask

  // DR-21: the threshold of a ring changed mid-lap by OBJ_CMD READ and a write-back keeps
  // the ring's position
  task automatic test_ring_dr21();
    logic [31:0] pend;
    ring_t ring;
    ring_start();

    // Ring of 4 with slots 0 to 3 posted and 0 to 2 taken: head 3, count 1
    ring_config(ring, 39, 4);
    ring_post(ring, 4, "POST of slots 0 to 3");
    for (int i = 0; i < 3; i++) ring_take(ring, OP_OBJ_TAKE, 1, $sformatf("TAKE of slot %0d", i));
    ring_check(ring, 0, "mid-lap with head 3");
    ring_write_back(39, 3);
    ring_check(ring, 0, "after the write-back", 3);
    ring_take(ring, OP_OBJ_TAKE, 1, "TAKE of slot 3 after the write-back");
    ring_post(ring, 3, "POST up to the new threshold");
    csr_read(RegThreshPend0 + 12'(4 * (39 / 32)), pend);
    if (!ring_pending(39, pend)) env.error("THRESH_PEND of the ring not set by the new threshold");
    for (int i = 0; i < 3; i++)
      ring_take(ring, OP_OBJ_TAKE, 1, $sformatf("TAKE %0d of the next lap", i));
    ring_check(ring, 0, "at slot 3 of the next lap", 3);
    obj_clear_thresh(39);

    // Ring of 5 read back across the wrap: head 4, count 3, tail 2
    ring_config(ring, 40, 5);
    ring_post(ring, 5, "POST of the whole ring");
    ring_take(ring, OP_OBJ_TAKE, 2, "TAKE of slots 0 and 1");
    ring_take(ring, OP_OBJ_TAKE, 2, "TAKE of slots 2 and 3");
    ring_post(ring, 2, "POST of slots 0 and 1");
    ring_check(ring, 0, "ring of 5 with head 4 and count 3");
    ring_write_back(40, 5);
    ring_check(ring, 0, "ring of 5 after the write-back", 5);
    ring_take(ring, OP_OBJ_TAKE, 2, "TAKE of slots 4 and 0");
    ring_take(ring, OP_OBJ_TRY_TAKE, 1, "TRY_TAKE of slot 1");
    ring_post(ring, 4, "POST of four");
    csr_read(RegThreshPend0 + 12'(4 * (40 / 32)), pend);
    if (ring_pending(40, pend)) env.error("THRESH_PEND of the ring of 5 set below its threshold");
    ring_post(ring, 1, "POST that fills the ring");
    csr_read(RegThreshPend0 + 12'(4 * (40 / 32)), pend);
    if (!ring_pending(40, pend)) env.error("THRESH_PEND of the ring of 5 not set at its threshold");
    ring_take(ring, OP_OBJ_TAKE, 5, "TAKE of the whole ring from slot 2");
    ring_check(ring, 0, "ring of 5 at the end", 5);
    obj_check_thresh("after the write-backs");
    ring_check_error_count("DR-21");
    wait_quiet();
  endtask

  // Every error of a ring with its log, and every refused OBJ_CMD WRITE of a ring
  task automatic test_ring_errors();
    logic [4:0] refused_ops[] = '{OP_OBJ_SET, OP_OBJ_CLEAR, OP_OBJ_WAIT, OP_OBJ_ARRIVE};
    source_t sources[$];
    tag_t tags[$];
    ring_t ring;
    ring_t widest;
    dma_burst burst;
    ring_start();

    // Operations refused by the ring
    ring_config(ring, 41, 4, 2, 3);
    obj_error_case(OP_OBJ_POST, 41, 2, ERR_OBJ_LIMIT, "POST 2 with 3 of 4 filled");
    obj_error_case(OP_OBJ_POST, 41, 32'hffff_ffff, ERR_OBJ_LIMIT, "POST whose sum passes 32 bits");
    ring_clear_errors();
    burst = dma_post(2, 41, 32'd2);
    dma_expect_b(burst, AXI_RESP_SLVERR, "doorbell POST past the size");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(41), 1, "doorbell POST past the size");
    obj_error_case(OP_OBJ_TAKE, 41, 0, ERR_OBJ_AMOUNT, "TAKE 0");
    obj_error_case(OP_OBJ_TAKE, 41, 5, ERR_OBJ_AMOUNT, "TAKE above the size");
    obj_error_case(OP_OBJ_TAKE, 41, 32'hffff_ffff, ERR_OBJ_AMOUNT, "TAKE of 2^32-1");
    foreach (refused_ops[i])
      obj_error_case(refused_ops[i], 41, 1, ERR_OBJ_MODE,
                     $sformatf("opcode %02h on a ring", refused_ops[i]));
    ring_check(ring, 0, "ring after its errors");

    // Refused writes over the ring with a take parked
    ring_park(ring, 4, sources, tags, "TAKE 4 with 3 filled");
    ring_clear_errors();
    obj_config_case(41, MODE_RING, 0, 0, 7, 1, "size 0");
    obj_config_case(41, MODE_RING, 0, 32'h0001_0000, 7, 1, "size 65,536");
    obj_config_case(41, MODE_RING, 0, 32'hffff_ffff, 7, 1, "size 2^32-1");
    obj_config_case(41, MODE_RING, 5, 4, 7, 1, "count above the size");
    obj_config_case(41, MODE_RING, 0, 4, 7, 1, "head equal to the size", 16'd4);
    obj_config_case(41, MODE_RING, 0, 4, 7, 1, "head 65,535 on a ring of 4", 16'hffff);
    obj_config_case(41, MODE_RING, 1, 1, 7, 1, "ring of one slot with head 1", 16'd1);
    obj_config_case(41, MODE_RING, 0, RingMaxSize, 7, 1, "head equal to a size of 65,535", 16'hffff);
    for (int mode = 5; mode < 8; mode++)
      obj_config_case(41, obj_mode_e'(mode), 1, 4, 7, 1, $sformatf("mode %0d", mode), 16'd1);
    obj_expect_parked(sources[0], tags[0], "TAKE 4 after the refused writes");
    ring_check(ring, 1, "ring after the refused writes");
    csr_expect(RegErrCount, 0, 32'hffff, "(refused writes are not logged)");

    // The largest accepted configurations
    obj_config_case(42, MODE_RING, RingMaxSize, RingMaxSize, 0, 0, "full ring of 65,535 at head 65,534",
                    ring_idx_t'(RingMaxSize - 1));
    widest = '{index: 42, size: RingMaxSize, head: RingMaxSize - 1, count: RingMaxSize};
    ring_check(widest, 0, "full ring of 65,535");
    ring_take(widest, OP_OBJ_TAKE, 2, "TAKE 2 across the wrap of 65,535");
    ring_check(widest, 0, "ring of 65,535 after the TAKE");
    obj_config_case(43, MODE_RING, 1, 1, 0, 0, "full ring of one slot");
    obj_expect(OP_OBJ_TAKE, 43, 1, ST_OK, ring_value(1, 0), "TAKE of the one slot");

    // The parked take is still served from where the ring stood
    obj_expect(OP_OBJ_POST, 41, 1, ST_OK, ring_value(3, 1), "POST that covers TAKE 4");
    expect_answer(sources[0], tags[0], ST_OK, ring_value(0, 2), "TAKE 4 woken");
    ring.count = 0;
    ring_check(ring, 0, "ring after TAKE 4");
    ring_check_error_count("after the ring errors");
    wait_quiet();
  endtask

  // Ring to credit and back with takes parked, each change flushing them
  task automatic test_ring_mode_change();
    source_t sources[$];
    tag_t tags[$];
    ring_t ring;
    ring_start();

    ring_config(ring, 44, 4, 1);
    ring_park(ring, 1, sources, tags, "TAKE 1 on an empty ring");
    ring_park(ring, 3, sources, tags, "TAKE 3 behind it");
    ring_clear_errors();
    obj_config(44, MODE_CREDIT, 0, 8);
    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_ERROR, '0, "ring take flushed by the change to credit");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(44), 1, "ring changed to credit");

    // Credit answers carry no slot, and OBJ_RING reads 0
    obj_expect(OP_OBJ_POST, 44, 2, ST_OK, 64'd0, "credit POST after the change");
    obj_expect(OP_OBJ_TAKE, 44, 1, ST_OK, 64'd2, "credit TAKE after the change");
    obj_expect(OP_OBJ_READ, 44, 0, ST_OK, 64'h0000_0002_0000_0001, "credit READ after the change");
    obj_expect_state(44, MODE_CREDIT, 0, 0, 1, 8, 0, "credit after the change");

    sources.delete();
    tags.delete();
    for (int i = 0; i < 2; i++) begin
      source_t source;
      tag_t tag;
      obj_park(OP_OBJ_TAKE, 44, 3 - i, source, tag, "credit TAKE above the count");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_config(44, MODE_RING, 2, 4, 0, 3);
    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_ERROR, '0, "credit take flushed by the change to ring");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(44), 2, "credit changed to ring");
    ring = '{index: 44, size: 4, head: 3, count: 2};
    ring_check(ring, 0, "ring after the change back");
    ring_take(ring, OP_OBJ_TAKE, 2, "TAKE 2 from slot 3 after the change back");

    // Ring to ring also flushes
    sources.delete();
    tags.delete();
    ring_park(ring, 2, sources, tags, "TAKE 2 on the ring");
    obj_config(44, MODE_RING, 0, 4, 0, 2);
    expect_answer(sources[0], tags[0], ST_ERROR, '0, "ring take flushed by a ring write");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(44), 3, "ring written again");
    ring = '{index: 44, size: 4, head: 2, count: 0};
    ring_check(ring, 0, "ring written again");

    // No log for a change without takes
    obj_config(44, MODE_CREDIT, 0, 4);
    obj_config(44, MODE_RING, 1, 4, 0, 0);
    csr_expect(RegErrCount, 3, 32'hffff, "(no log for changes without takes)");
    ring = '{index: 44, size: 4, head: 0, count: 1};
    ring_take(ring, OP_OBJ_TAKE, 1, "TAKE of slot 0 after the last change");
    ring_check_error_count("after the mode changes");
    wait_quiet();
  endtask

  // A parity error on a ring with takes parked, met by a core TAKE, a doorbell POST and an
  // OBJ_CMD READ in turn
  task automatic test_ring_parity();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t hit_source;
    tag_t hit_tag;
    dma_burst burst;
    ring_t ring;
    ring_start();

    for (int round = 0; round < 3; round++) begin
      int unsigned index = 45 + round;
      string what = round == 0 ? "core TAKE" : round == 1 ? "doorbell POST" : "OBJ_CMD READ";
      sources.delete();
      tags.delete();
      ring_config(ring, index, 8, 6);
      ring_park(ring, 2, sources, tags, "TAKE 2 before the parity error");
      ring_park(ring, 3, sources, tags, "TAKE 3 before the parity error");
      csr_write(RegEccInject, 32'h1);
      obj_expect(OP_OBJ_POST, index, 1, ST_OK, ring_value(0, 6), "POST whose write carries bad parity");
      csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the injected write)");
      env.model.obj_mark_parity(index);
      ring_clear_errors();
      hit_source = '0;
      hit_tag = '0;

      case (round)
        0: begin
          obj_next_key(hit_source, hit_tag);
          obj_send(OP_OBJ_TAKE, index, 1, hit_source, hit_tag);
          expect_answer(hit_source, hit_tag, ST_ERROR, '0, "TAKE that meets the bad record");
        end
        1: begin
          burst = dma_post(3, index, 32'd2);
          dma_expect_b(burst, AXI_RESP_SLVERR, "doorbell POST that meets the bad record");
        end
        default: obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, "OBJ_CMD READ of the bad record");
      endcase
      foreach (sources[i])
        expect_answer(sources[i], tags[i], ST_ERROR, '0, $sformatf("take flushed after the %s", what));
      expect_error_log(ERR_ECC, hit_source, hit_tag, obj_addr(index), 1,
                       $sformatf("parity error met by the %s", what));

      // The ring is off and reads back as off
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, $sformatf("ring turned off by the %s", what));
      obj_next_key(source, tag);
      obj_send(OP_OBJ_POST, index, 1, source, tag);
      expect_answer(source, tag, ST_ERROR, '0, $sformatf("POST after the %s met bad parity", what));
      expect_error_log(ERR_ECC, hit_source, hit_tag, obj_addr(index), 2,
                       $sformatf("after the POST to the ring the %s turned off", what));
      ring_check_error_count($sformatf("after the parity error met by the %s", what));
    end
    wait_quiet();
  endtask

  // One INCR burst posting to four rings, one of them past its size
  task automatic test_ring_doorbell_burst();
    source_t sources[$];
    tag_t tags[$];
    source_t first_sources[$];
    tag_t first_tags[$];
    ring_t rings[4];
    dma_burst burst;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned sizes[4] = '{4, 3, 4, 5};
    int unsigned heads[4] = '{0, 2, 1, 4};
    int unsigned counts[4] = '{0, 0, 3, 1};
    ring_start();

    foreach (rings[r]) ring_config(rings[r], 48 + r, sizes[r], heads[r], counts[r]);
    ring_park(rings[0], 2, first_sources, first_tags, "TAKE 2 on ring 48");
    ring_park(rings[1], 1, sources, tags, "first TAKE 1 on ring 49");
    ring_park(rings[1], 1, sources, tags, "second TAKE 1 on ring 49");
    ring_park(rings[2], 4, first_sources, first_tags, "TAKE 4 on ring 50");
    ring_park(rings[3], 3, first_sources, first_tags, "TAKE 3 on ring 51");

    ring_clear_errors();
    for (int r = 0; r < 4; r++) begin
      data.push_back({$urandom, 32'd2});
      strobes.push_back('1);
    end
    burst = u_axi.write_burst(4, 4'd4, dma_addr(48), 3'd3, AXI_BURST_INCR, data, strobes);
    dma_expect_b(burst, AXI_RESP_SLVERR, "burst with one beat past a ring's size");
    expect_answer(first_sources[0], first_tags[0], ST_OK, ring_value(0, 0), "TAKE 2 on ring 48 woken");
    ring_expect_wakes(sources, tags, '{2, 0}, "TAKEs on ring 49");
    expect_answer(first_sources[2], first_tags[2], ST_OK, ring_value(0, 4), "TAKE 3 on ring 51 woken");
    wait_cycles(50);
    obj_expect_parked(first_sources[1], first_tags[1], "TAKE 4 on ring 50 after its beat failed");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(50), 1, "beat past the size of ring 50");

    rings[0].head = 2;
    rings[1].head = 1;
    rings[3].head = 2;
    rings[3].count = 0;
    ring_check(rings[0], 0, "ring 48 after the burst");
    ring_check(rings[1], 0, "ring 49 after the burst");
    ring_check(rings[2], 1, "ring 50 after its failed beat");
    ring_check(rings[3], 0, "ring 51 after the burst");

    // Doorbell reads of the four rings in one burst
    burst = dma_read(5, 48, 4);
    dma_expect_r(burst, 0, AXI_RESP_OKAY, obj_read_value(MODE_RING, 0, 0, 0, 16'd2), "read of ring 48");
    dma_expect_r(burst, 1, AXI_RESP_OKAY, obj_read_value(MODE_RING, 0, 0, 0, 16'd1), "read of ring 49");
    dma_expect_r(burst, 2, AXI_RESP_OKAY, obj_read_value(MODE_RING, 0, 1, 3, 16'd1), "read of ring 50");
    dma_expect_r(burst, 3, AXI_RESP_OKAY, obj_read_value(MODE_RING, 0, 0, 0, 16'd2), "read of ring 51");

    // Ring 50 is where it was
    obj_expect(OP_OBJ_POST, 50, 1, ST_OK, ring_value(3, 0), "POST 1 on ring 50");
    expect_answer(first_sources[1], first_tags[1], ST_OK, ring_value(0, 1), "TAKE 4 on ring 50 woken");
    rings[2].count = 0;
    ring_check(rings[2], 0, "ring 50 at the end");
    ring_check_error_count("after the doorbell burst");
    dma_wait_idle();
    wait_quiet();
  endtask

  // Ring traffic from the cores and the doorbell port

  task automatic ring_setup_pool(int unsigned objects);
    obj_pool.delete();
    obj_pool_mode.delete();
    obj_pool_limit.delete();
    obj_pool_threshold.delete();
    obj_pool_head.delete();
    for (int i = 0; i < int'(objects); i++) begin
      count_t size = count_t'(4 + $urandom_range(4));
      obj_pool.push_back(8 + 5 * i);
      obj_pool_mode.push_back(MODE_RING);
      obj_pool_limit.push_back(size);
      obj_pool_threshold.push_back($urandom_range(1) ? count_t'($urandom_range(size)) : '0);
      obj_pool_head.push_back(ring_idx_t'($urandom_range(size - 1)));
      obj_reconfigure(i);
    end
  endtask

  task automatic ring_doorbell_traffic(int channel);
    dma_burst burst;
    while (!obj_traffic_stop) begin
      wait_cycles(20 + $urandom_range(40));
      if (!obj_traffic_stop && u_axi.outstanding[channel] < 2)
        burst = dma_post(channel, obj_pool[$urandom_range(obj_pool.size() - 1)], 1 + $urandom_range(1));
    end
  endtask

  // Reset in mid ring traffic, and a ring request in the first cycle after reset
  task automatic test_ring_reset();
    source_t source;
    tag_t tag;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    dma_burst burst;
    fork
      obj_collect_answers();
    join_none

    for (int round = 0; round < 3; round++) begin
      ring_start(20);
      env.rsp_ready_pct = 60;
      ring_setup_pool(4);
      obj_config(1, MODE_RING, 0, 4, 0, 2);
      obj_config(2, MODE_RING, 0, 100, 0, 50);
      obj_traffic_stop = 0;
      fork
        obj_random_traffic(100_000, 4, 0);
        ring_doorbell_traffic(0);
        ring_doorbell_traffic(1);
        begin
          wait_cycles(300 + $urandom_range(600));
          obj_traffic_stop = 1;
        end
      join
      obj_park(OP_OBJ_TAKE, 1, 2, source, tag, "ring TAKE parked before the reset");

      // A slow FIXED burst of posts is still running at the reset
      u_axi.w_valid_pct = 20;
      data.delete();
      strobes.delete();
      repeat (16) begin
        data.push_back({$urandom, 32'd1});
        strobes.push_back('1);
      end
      burst = u_axi.write_burst(2, 4'd2, dma_addr(2), 3'd3, AXI_BURST_FIXED, data, strobes);
      wait_cycles(20);
      if (burst.done) env.error("the doorbell burst ended before the reset");
      env.hit("ring_reset_with_open_requests");
      apply_reset(1 + $urandom_range(8));
      u_axi.w_valid_pct = 100;
      obj_open_core.delete();
      foreach (obj_open_count[c]) obj_open_count[c] = 0;

      // Every ring is off after the sweep, and nothing from before is answered
      obj_wait_init();
      obj_expect_state(1, MODE_OFF, 0, 0, 0, 0, 0, "ring with a take parked before the reset");
      foreach (obj_pool[i])
        obj_expect(OP_OBJ_READ, obj_pool[i], 0, ST_ERROR, '0, "READ of a pool ring after the reset");
      wait_cycles(50);
      if (answered(source, tag)) env.error("the ring TAKE parked before the reset was answered");
    end

    // A ring TAKE presented from the first cycle after reset meets the sweep
    for (int round = 0; round < 2; round++) begin
      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 4);
        begin
          wait_cycles(1);
          obj_next_key(source, tag);
          obj_send(OP_OBJ_TAKE, 3, 1, source, tag);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      expect_answer(source, tag, ST_RETRY, '0, "ring TAKE in the first cycle after reset");
      if (first_request_edge != FirstTransferEdge)
        env.error($sformatf("request taken at edge %0d after rst_ni rose, expected %0d",
                            first_request_edge, FirstTransferEdge));
      obj_config(3, MODE_RING, 2, 3, 0, 2);
      if (env.cycle < env.model.obj_sweep_end) env.model.obj_sweep_end = env.cycle;
      obj_expect(OP_OBJ_TAKE, 3, 2, ST_OK, ring_value(2, 2), "ring TAKE 2 after the sweep");
      obj_expect(OP_OBJ_READ, 3, 0, ST_OK, obj_read_value(MODE_RING, 0, 0, 0, 16'd1),
                 "ring READ after the sweep");
    end

    // Traffic again after the resets
    ring_start(20);
    ring_setup_pool(4);
    obj_traffic_stop = 0;
    fork
      obj_random_traffic(60, 4, 0);
      ring_doorbell_traffic(0);
    join
    obj_drain();
    obj_collecting = 0;
    dma_wait_idle();
    wait_quiet();
    flush_and_check();
    ring_check_error_count("after ring traffic following the resets");
    require_cover("ring_reset_with_open_requests", 3);
  endtask

  // DR-20: READ and doorbell reads in every mode, every bit. The 1.0 modes keep bits 37 and
  // 63:48 at 0.
  task automatic read_layout_case(int unsigned index, data_t expected, string what);
    dma_burst burst;
    obj_expect(OP_OBJ_READ, index, 0, ST_OK, expected, {what, ", core READ"});
    burst = dma_read(6, index);
    dma_expect_r(burst, 0, AXI_RESP_OKAY, expected, {what, ", doorbell read"});
    burst = dma_read(7, index, 1, 3'd2);
    dma_expect_r(burst, 0, AXI_RESP_OKAY, expected, {what, ", 4-byte doorbell read"});
  endtask

  task automatic test_read_layout();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    dma_burst burst;
    cluster_id_t root = link_peer(1);
    int unsigned barrier = 9;
    ring_start();

    // Credit
    obj_config(52, MODE_CREDIT, 32'h1234_5678, 32'hffff_ffff);
    read_layout_case(52, 64'h0000_0002_1234_5678, "credit");
    obj_park(OP_OBJ_TAKE, 52, 32'h2000_0000, source, tag, "credit TAKE above the count");
    read_layout_case(52, 64'h0000_000a_1234_5678, "credit with a take parked");
    obj_expect(OP_OBJ_POST, 52, 32'h1000_0000, ST_OK, 64'h1234_5678, "credit POST for the take");
    expect_answer(source, tag, ST_OK, '0, "credit take woken");
    read_layout_case(52, 64'h0000_0002_0234_5678, "credit after the wake");

    // Flag
    obj_config(53, MODE_FLAG, 0, 0);
    obj_park(OP_OBJ_WAIT, 53, 0, source, tag, "WAIT on a clear flag");
    read_layout_case(53, 64'h0000_000c_0000_0000, "clear flag with a WAIT parked");
    obj_expect(OP_OBJ_SET, 53, 0, ST_OK, 64'd0, "SET");
    expect_answer(source, tag, ST_OK, '0, "WAIT woken");
    read_layout_case(53, 64'h0000_0004_0000_0001, "set flag");

    // Barrier in generation 1 with two arrivals parked
    obj_config(54, MODE_BARRIER, 0, 3);
    for (int i = 0; i < 2; i++) begin
      obj_park(OP_OBJ_ARRIVE, 54, 0, source, tag, "arrival of generation 0");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_expect(OP_OBJ_ARRIVE, 54, 0, ST_OK, 64'd0, "arrival that releases generation 0");
    obj_expect_wakes(sources, tags, ST_OK, 64'd0, "arrivals of generation 0");
    sources.delete();
    tags.delete();
    for (int i = 0; i < 2; i++) begin
      obj_park(OP_OBJ_ARRIVE, 54, 0, source, tag, "arrival of generation 1");
      sources.push_back(source);
      tags.push_back(tag);
    end
    read_layout_case(54, 64'h0000_000f_0000_0002, "barrier of generation 1 with arrivals parked");
    obj_expect(OP_OBJ_ARRIVE, 54, 0, ST_OK, 64'd1, "arrival that releases generation 1");
    obj_expect_wakes(sources, tags, ST_OK, 64'd1, "arrivals of generation 1");
    read_layout_case(54, 64'h0000_0006_0000_0000, "barrier of generation 0");

    // Combined barrier held at a member after a doorbell completed it
    u_link.out_ready_pct = 100;
    u_link.out_stall = 0;
    u_link.out_seen.delete();
    link_barrier(barrier, 1, root, link_bit(cluster_id) | link_bit(root), 4'd5);
    burst = dma_post(8, barrier, 32'd1);
    dma_expect_b(burst, AXI_RESP_OKAY, "doorbell arrival that completes the barrier");
    link_expect_msg(LINK_ARRIVE, root, barrier, 4'd5, 1'b0, "ARRIVE of the held barrier");
    read_layout_case(barrier, 64'h0000_0016_0000_0000, "held combined barrier");
    link_send(link_to_me(LINK_RELEASE, root, barrier, 4'd5, 1'b0));
    link_wait_taken(8);
    wait_cycles(20);
    read_layout_case(barrier, 64'h0000_0007_0000_0000, "combined barrier after its release");
    link_unconfigure(barrier);

    // Ring with head bits in every nibble
    obj_config(55, MODE_RING, 32'h1234, RingMaxSize, 0, 16'habcd);
    read_layout_case(55, 64'habcd_0020_0000_1234, "ring of 65,535 at head 0xabcd");
    obj_park(OP_OBJ_TAKE, 55, 32'h2000, source, tag, "ring TAKE above the count");
    read_layout_case(55, 64'habcd_0028_0000_1234, "ring with a take parked");
    obj_expect(OP_OBJ_POST, 55, 32'h0dcc, ST_OK, 64'hbe01_0000_0000_1234,
               "ring POST that covers the take");
    expect_answer(source, tag, ST_OK, 64'habcd_0000_0000_0000, "ring take woken");
    read_layout_case(55, 64'hcbcd_0020_0000_0000, "ring after the wake");
    obj_config(56, MODE_RING, 0, 1, 0, 0);
    read_layout_case(56, 64'h0000_0020_0000_0000, "empty ring of one slot at head 0");

    // An object that is off has no layout
    obj_expect(OP_OBJ_READ, 57, 0, ST_ERROR, '0, "core READ of an object that is off");
    burst = dma_read(6, 57);
    dma_expect_r(burst, 0, AXI_RESP_SLVERR, '0, "doorbell read of an object that is off");
    link_expect_quiet(20, "after the layouts");
    dma_wait_idle();
    wait_quiet();
  endtask

  initial begin
    wait (ring_case_selected == 0);
    test_ring_wrap();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 1);
    test_ring_post_frees_several();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 2);
    test_ring_behind_parked();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 3);
    test_ring_dr18();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 4);
    test_ring_dr21();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 5);
    test_ring_errors();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 6);
    test_ring_mode_change();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 7);
    test_ring_parity();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 8);
    test_ring_doorbell_burst();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 9);
    test_ring_reset();
    test_done = 1;
  end

  initial begin
    wait (ring_case_selected == 10);
    test_read_layout();
    test_done = 1;
  end
