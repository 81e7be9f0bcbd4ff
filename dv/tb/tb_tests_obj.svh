// Tests of the object engine and waiter pool

  string obj_test_names[] = '{
    "obj_ops_credit",
    "obj_ops_flag",
    "obj_ops_barrier",
    "obj_errors",
    "obj_dr8_amount",
    "obj_dr4_single_pop",
    "obj_back_to_back_posts",
    "obj_fifo_no_pass",
    "obj_post_continuation",
    "obj_pool_full",
    "obj_reconfigure_parked",
    "obj_parity_parked",
    "obj_threshold_irq",
    "obj_random",
    "obj_reset_sweep",
    "obj_first_cycle",
    "obj_reset_mid_traffic",
    "obj_wake_latency",
    "obj_barrier_fast_core",
    "obj_random_pool",
    "obj_cmd_refused",
    "obj_parity_continuation",
    "obj_parity_failed_post",
    "obj_parity_chain_lost"
  };

  // Keys of directed object requests

  int unsigned obj_serial = 0;

  // Directed keys are marked busy for good, so random traffic never picks one of them
  function automatic void obj_next_key(output source_t source, output tag_t tag);
    do begin
      source = source_t'(obj_serial % NumSources);
      tag = tag_t'((obj_serial / NumSources) % 64);
      obj_serial++;
    end while (env.tag_busy[source][tag]);
    env.tag_busy[source][tag] = 1'b1;
  endfunction

  function automatic addr_t obj_addr(int unsigned index);
    return env.model.obj_addr(index);
  endfunction

  // The upper half of data is not part of the amount, so it carries noise. An old answer
  // with the same key, left by traffic that nobody waited for, is dropped first.
  function automatic void obj_send(logic [4:0] opcode, int unsigned index, count_t amount,
                                   source_t source, tag_t tag);
    answers.delete(int'({source, tag}));
    send(opcode, SIZE_64, obj_addr(index), {$urandom, amount}, source, tag);
  endfunction

  function automatic data_t obj_read_value(obj_mode_e mode, logic generation, bit waiters,
                                           count_t count, ring_idx_t head = '0, bit held = 0);
    return {head, 10'h0, mode[2], held, waiters, mode[1:0], generation, count};
  endfunction

  task automatic obj_expect(logic [4:0] opcode, int unsigned index, count_t amount, status_e status,
                            data_t data, string what);
    source_t source;
    tag_t tag;
    obj_next_key(source, tag);
    obj_send(opcode, index, amount, source, tag);
    expect_answer(source, tag, status, data, what);
  endtask

  // A request that must park: it stays unanswered
  task automatic obj_park(logic [4:0] opcode, int unsigned index, count_t amount,
                          output source_t source, output tag_t tag, input string what);
    obj_next_key(source, tag);
    obj_send(opcode, index, amount, source, tag);
    wait_cycles(30);
    if (answered(source, tag))
      env.error($sformatf("%s: answered %s, expected to park", what,
                          answers[int'({source, tag})].rsp.status.name()));
  endtask

  task automatic obj_expect_parked(source_t source, tag_t tag, string what);
    if (answered(source, tag))
      env.error($sformatf("%s: answered %s, expected to stay parked", what,
                          answers[int'({source, tag})].rsp.status.name()));
  endtask

  // Wakes in the given order, each with its data
  task automatic obj_expect_wakes(source_t sources[$], tag_t tags[$], status_e status, data_t data,
                                  string what);
    longint unsigned last = 0;
    longint unsigned when;
    core_rsp_t rsp;
    foreach (sources[i]) begin
      for (int n = 0; n < 2000 && !answered(sources[i], tags[i]); n++) @(posedge clk);
      when = answered(sources[i], tags[i]) ? answers[int'({sources[i], tags[i]})].cycle : 0;
      wait_answer(sources[i], tags[i], rsp);
      if (rsp.status != status || rsp.data != data)
        env.error($sformatf("%s, waiter %0d: expected %s data %016h, seen %s data %016h", what, i,
                            status.name(), data, rsp.status.name(), rsp.data));
      if (i > 0 && status == ST_OK && when <= last)
        env.error($sformatf("%s: waiter %0d woken at cycle %0d, before or with waiter %0d (%0d)",
                            what, i, when, i - 1, last));
      last = when;
    end
  endtask

  // Object configuration through OBJ_CMD

  function automatic bit obj_refused(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                                     ring_idx_t head = '0);
    return env.model.obj_cmd_refused(index, mode, count, limit, head);
  endfunction

  // OBJ_RING is written only for a ring or a head given on purpose, so configurations of the
  // other modes take no extra APB write
  task automatic obj_config(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                            count_t threshold = 0, ring_idx_t head = '0);
    bit refuse = obj_refused(index, mode, count, limit, head);
    int unsigned handle = 0;
    csr_write(RegObjIndex, index);
    csr_write(RegObjMode, 32'(mode));
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, threshold);
    if (mode == MODE_RING || head != '0) csr_write(RegObjRing, 32'(head));
    if (!refuse)
      handle = env.model.obj_cmd_start(1, index, mode, count, limit, threshold, env.cycle, head);
    csr_write(RegObjCmd, 32'd2, 4'hf, refuse);
    if (!refuse) env.model.obj_cmd_done(handle, 0, '0);
  endtask

  task automatic obj_cmd_read(int unsigned index, output obj_state_t state);
    logic [31:0] mode;
    logic [31:0] count;
    logic [31:0] limit;
    logic [31:0] threshold;
    logic [31:0] ring;
    int unsigned handle;
    csr_write(RegObjIndex, index);
    handle = env.model.obj_cmd_start(0, index, MODE_OFF, '0, '0, '0, env.cycle);
    csr_write(RegObjCmd, 32'd1);
    csr_read(RegObjMode, mode);
    csr_read(RegObjCount, count);
    csr_read(RegObjLimit, limit);
    csr_read(RegObjThreshold, threshold);
    csr_read(RegObjRing, ring);
    state.held = mode[6];
    state.mode = obj_mode_e'(mode[2:0]);
    state.generation = mode[4];
    state.waiters = mode[5];
    state.count = count;
    state.limit = limit;
    state.threshold = threshold;
    state.head = ring[15:0];
    state.tail = ring[31:16];
    env.model.obj_cmd_done(handle, 1, state, 0, 1);
  endtask

  // Head and tail stay 0 for every mode but ring
  task automatic obj_expect_state(int unsigned index, obj_mode_e mode, logic generation, bit waiters,
                                  count_t count, count_t limit, count_t threshold, string what,
                                  input ring_idx_t head = '0, input ring_idx_t tail = '0);
    obj_state_t state;
    obj_cmd_read(index, state);
    if (state.mode != mode || state.generation != generation || state.waiters != waiters ||
        state.count != count || state.limit != limit || state.threshold != threshold ||
        state.head != head || state.tail != tail)
      env.error($sformatf("%s: OBJ_CMD READ of object %0d gives mode %0d gen %0d waiters %0d count %0d limit %0d threshold %0d head %0d tail %0d, expected mode %0d gen %0d waiters %0d count %0d limit %0d threshold %0d head %0d tail %0d",
                          what, index, state.mode, state.generation, state.waiters, state.count,
                          state.limit, state.threshold, state.head, state.tail, mode, generation,
                          waiters, count, limit, threshold, head, tail));
  endtask

  // Wait for the reset sweep to end. Object requests after this point are never refused by it.
  task automatic obj_wait_init(longint unsigned timeout = 20_000);
    logic [31:0] status;
    longint unsigned start = env.cycle;
    do begin
      csr_read(RegStatus, status);
      if (env.cycle - start > timeout) begin
        env.error("STATUS.INIT_BUSY did not fall");
        break;
      end
    end while (status[2]);
    if (env.cycle < env.model.obj_sweep_end) env.model.obj_sweep_end = env.cycle;
  endtask

  // THRESH_PEND against the model, where the model is sure of a bit
  task automatic obj_check_thresh(string what);
    logic [31:0] pend;
    int expected;
    for (int k = 0; k < NumThreshPendRegs; k++) begin
      csr_read(RegThreshPend0 + 12'(4 * k), pend);
      for (int i = 0; i < 32; i++) begin
        expected = env.model.obj_thresh_expect(32 * k + i);
        if (expected != 2 && pend[i] != expected[0])
          env.error($sformatf("%s: THRESH_PEND bit of object %0d reads %0b, expected %0d", what,
                              32 * k + i, pend[i], expected));
      end
    end
  endtask

  task automatic obj_clear_thresh(int unsigned index);
    csr_write(RegThreshPend0 + 12'(4 * (index / 32)), 32'h1 << (index % 32));
    env.model.obj_thresh_clear(index);
  endtask

  int unsigned obj_error_base;
  int unsigned obj_error_maybe_base;

  task automatic obj_clear_errors();
    clear_error_log();
    obj_error_base = env.model.error_total;
    obj_error_maybe_base = env.model.obj_errors_maybe;
  endtask

  task automatic obj_start(int unsigned home_latency = 10);
    random_home(home_latency, 100);
    obj_wait_init();
    obj_clear_errors();
  endtask

  // ERR_COUNT against the errors the model saw since obj_start
  task automatic obj_check_error_count(string what);
    logic [31:0] count;
    int unsigned low;
    int unsigned high;
    env.model.obj_settle();
    low = env.model.error_total - obj_error_base;
    high = low + env.model.obj_errors_maybe - obj_error_maybe_base;
    csr_read(RegErrCount, count);
    if (count[15:0] < low || count[15:0] > high)
      env.error($sformatf("%s: ERR_COUNT %0d, the model logged %0d to %0d", what, count[15:0], low, high));
  endtask

  // Random object traffic from the eight cores

  int unsigned obj_pool[$];
  obj_mode_e obj_pool_mode[$];
  count_t obj_pool_limit[$];
  count_t obj_pool_threshold[$];
  ring_idx_t obj_pool_head[$];
  int obj_open_core[int unsigned];
  int unsigned obj_open_count[NumCores+1];
  bit obj_collecting;
  int unsigned obj_drivers_running;
  bit obj_traffic_stop;
  bit obj_errors_allowed;
  bit obj_park_heavy;

  task automatic obj_setup_pool(int unsigned objects);
    int unsigned index;
    obj_mode_e mode;
    count_t limit;
    obj_pool.delete();
    obj_pool_mode.delete();
    obj_pool_limit.delete();
    obj_pool_threshold.delete();
    obj_pool_head.delete();
    for (int i = 0; i < int'(objects); i++) begin
      index = (i * 37 + 11) % NumObjects;
      case (i % 3)
        0: mode = MODE_CREDIT;
        1: mode = MODE_FLAG;
        default: mode = MODE_BARRIER;
      endcase
      limit = (mode == MODE_BARRIER) ? count_t'(2 + $urandom_range(obj_park_heavy ? 30 : 5)) :
          count_t'(4 + $urandom_range(12));
      obj_pool.push_back(index);
      obj_pool_mode.push_back(mode);
      obj_pool_limit.push_back(limit);
      obj_pool_threshold.push_back($urandom_range(1) ? count_t'($urandom_range(limit)) : '0);
      obj_pool_head.push_back('0);
      obj_reconfigure(i);
    end
  endtask

  // Back to the pool object's starting state, which flushes its waiters
  task automatic obj_reconfigure(int unsigned pick);
    bit counted = obj_pool_mode[pick] inside {MODE_CREDIT, MODE_RING};
    obj_config(obj_pool[pick], obj_pool_mode[pick], counted ? obj_pool_limit[pick] / 2 : 0,
               obj_pool_limit[pick], obj_pool_threshold[pick],
               obj_pool_mode[pick] == MODE_RING ? obj_pool_head[pick] : '0);
  endtask

  function automatic logic [4:0] obj_random_opcode(obj_mode_e mode);
    int unsigned draw = $urandom_range(99);
    if (obj_errors_allowed && draw < 4) return 5'(OP_OBJ_POST + $urandom_range(7));
    if (obj_park_heavy)
      case (mode)
        MODE_CREDIT, MODE_RING: return draw < 20 ? 5'(OP_OBJ_POST) : draw < 90 ? 5'(OP_OBJ_TAKE) : 5'(OP_OBJ_TRY_TAKE);
        MODE_FLAG: return draw < 6 ? 5'(OP_OBJ_SET) : draw < 14 ? 5'(OP_OBJ_CLEAR) : 5'(OP_OBJ_WAIT);
        default: return 5'(OP_OBJ_ARRIVE);
      endcase
    case (mode)
      MODE_CREDIT, MODE_RING:
        return draw < 40 ? 5'(OP_OBJ_POST) : draw < 75 ? 5'(OP_OBJ_TAKE) : draw < 92 ? 5'(OP_OBJ_TRY_TAKE) :
            5'(OP_OBJ_READ);
      MODE_FLAG:
        return draw < 25 ? 5'(OP_OBJ_SET) : draw < 45 ? 5'(OP_OBJ_CLEAR) : draw < 90 ? 5'(OP_OBJ_WAIT) :
            5'(OP_OBJ_READ);
      default: return draw < 90 ? 5'(OP_OBJ_ARRIVE) : 5'(OP_OBJ_READ);
    endcase
  endfunction

  function automatic count_t obj_random_amount(logic [4:0] opcode, count_t limit);
    int unsigned draw = $urandom_range(99);
    if (opcode == OP_OBJ_SET || opcode == OP_OBJ_CLEAR || opcode == OP_OBJ_WAIT ||
        opcode == OP_OBJ_ARRIVE || opcode == OP_OBJ_READ)
      return count_t'($urandom);
    if (obj_errors_allowed && draw < 3) return draw == 0 ? '0 : limit + 1;
    return count_t'(1 + $urandom_range(3));
  endfunction

  task automatic obj_core_driver(int core, int unsigned operations, int unsigned max_open,
                                 int unsigned rate_pct);
    source_t source;
    tag_t tag;
    tb_req_t req;
    int unsigned pick;
    int unsigned sent = 0;
    while (sent < operations && !obj_traffic_stop) begin
      @(posedge clk);
      if (obj_open_count[core] >= max_open || $urandom_range(99) >= rate_pct) continue;
      if (!env.pick_tag(core, source, tag)) continue;
      pick = $urandom_range(obj_pool.size() - 1);
      req = make_req(obj_random_opcode(obj_pool_mode[pick]), SIZE_64, obj_addr(obj_pool[pick]), '0,
                     source, tag);
      req.data = {$urandom, obj_random_amount(req.opcode, obj_pool_limit[pick])};
      req.requester = core;
      answers.delete(int'({source, tag}));
      env.push_request(core, req);
      obj_open_core[int'({source, tag})] = core;
      obj_open_count[core]++;
      sent++;
    end
    obj_drivers_running--;
  endtask

  // Answers of the random requests free their tags
  task automatic obj_collect_answers();
    int unsigned done[$];
    obj_collecting = 1;
    while (obj_collecting) begin
      @(posedge clk);
      done.delete();
      foreach (obj_open_core[k]) if (answers.exists(k)) done.push_back(k);
      foreach (done[i]) begin
        answers.delete(done[i]);
        env.tag_busy[done[i][10:6]][done[i][5:0]] = 1'b0;
        if (obj_open_count[obj_open_core[done[i]]] > 0) obj_open_count[obj_open_core[done[i]]]--;
        obj_open_core.delete(done[i]);
      end
    end
  endtask

  // Keeps parked waiters moving: posts, sets and arrivals from the directed port, and with
  // reconfigure set, OBJ_CMD writes that flush an object
  task automatic obj_kicker(int unsigned period, bit reconfigure);
    int unsigned kick = 0;
    int unsigned pick;
    source_t source;
    tag_t tag;
    while (!obj_traffic_stop) begin
      wait_cycles(period / 2 + $urandom_range(period));
      if (obj_traffic_stop) break;
      pick = $urandom_range(obj_pool.size() - 1);
      if (reconfigure && $urandom_range(1) == 0) begin
        obj_reconfigure(pick);
        env.hit("obj_reconfigure_under_traffic");
        continue;
      end
      kick++;
      source = source_t'(kick % NumSources);
      tag = tag_t'(63 - (kick / NumSources) % 16);
      if (env.tag_busy[source][tag] || obj_open_core.exists(int'({source, tag}))) continue;
      env.tag_busy[source][tag] = 1'b1;
      obj_open_core[int'({source, tag})] = NumCores;
      case (obj_pool_mode[pick])
        MODE_CREDIT, MODE_RING: obj_send(OP_OBJ_POST, obj_pool[pick], 1 + $urandom_range(3), source, tag);
        MODE_FLAG: obj_send(OP_OBJ_SET, obj_pool[pick], '0, source, tag);
        default: obj_send(OP_OBJ_ARRIVE, obj_pool[pick], '0, source, tag);
      endcase
    end
  endtask

  // Flushes every object of the pool until nothing is left parked
  task automatic obj_drain(longint unsigned timeout = 50_000);
    longint unsigned start = env.cycle;
    while (obj_open_core.size() != 0 || env.model.obj_key_op.size() != 0) begin
      foreach (obj_pool[i])
        if (env.model.obj_parked_min(obj_pool[i]) != 0 || $urandom_range(3) == 0)
          obj_reconfigure(i);
      wait_cycles(100);
      if (env.cycle - start > timeout) begin
        env.error($sformatf("%0d object requests still open after the drain",
                            env.model.obj_key_op.size()));
        break;
      end
    end
  endtask

  task automatic obj_random_traffic(int unsigned operations, int unsigned max_open,
                                    bit reconfigure);
    obj_traffic_stop = 0;
    obj_drivers_running = NumCores;
    fork
      obj_kicker(reconfigure ? 80 : 100, reconfigure);
    join_none
    for (int c = 0; c < NumCores; c++) begin
      fork
        automatic int core = c;
        obj_core_driver(core, operations, max_open, 40 + $urandom_range(50));
      join_none
    end
    while (obj_drivers_running != 0) @(posedge clk);
    obj_traffic_stop = 1;
    wait_cycles(200);
  endtask

  // Directed tests

  task automatic test_obj_ops_credit();
    source_t source;
    tag_t tag;
    source_t limit_source;
    tag_t limit_tag;
    obj_start();

    obj_config(3, MODE_CREDIT, 5, 10);
    obj_expect(OP_OBJ_POST, 3, 3, ST_OK, 64'd5, "POST 3 on count 5");
    obj_expect(OP_OBJ_POST, 3, 0, ST_OK, 64'd8, "POST 0");
    obj_next_key(limit_source, limit_tag);
    obj_send(OP_OBJ_POST, 3, 3, limit_source, limit_tag);
    expect_answer(limit_source, limit_tag, ST_ERROR, '0, "POST past the limit");
    expect_error_log(ERR_OBJ_LIMIT, limit_source, limit_tag, obj_addr(3), 1, "POST past the limit");
    obj_expect(OP_OBJ_POST, 3, 2, ST_OK, 64'd8, "POST up to the limit");
    obj_expect(OP_OBJ_TRY_TAKE, 3, 4, ST_OK, 64'd10, "TRY_TAKE 4 of 10");
    obj_expect(OP_OBJ_TRY_TAKE, 3, 7, ST_FAIL, 64'd6, "TRY_TAKE 7 of 6");
    obj_expect(OP_OBJ_TRY_TAKE, 3, 0, ST_OK, 64'd6, "TRY_TAKE 0");
    obj_expect(OP_OBJ_TAKE, 3, 6, ST_OK, 64'd6, "TAKE of the whole count");
    obj_expect(OP_OBJ_READ, 3, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ of an empty object");

    // A take that does not fit parks until a post covers it
    obj_park(OP_OBJ_TAKE, 3, 4, source, tag, "TAKE 4 of 0");
    obj_expect(OP_OBJ_READ, 3, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 1, 0), "READ with a parked TAKE");
    obj_expect(OP_OBJ_TRY_TAKE, 3, 0, ST_FAIL, 64'd0, "TRY_TAKE 0 behind a parked TAKE");
    obj_expect(OP_OBJ_POST, 3, 3, ST_OK, 64'd0, "POST 3 under a parked TAKE 4");
    obj_expect_parked(source, tag, "TAKE 4 with 3 posted");
    obj_expect_state(3, MODE_CREDIT, 0, 1, 3, 10, 0, "parked TAKE 4 with count 3");
    obj_expect(OP_OBJ_POST, 3, 1, ST_OK, 64'd3, "POST that covers the parked TAKE");
    expect_answer(source, tag, ST_OK, '0, "wake of the parked TAKE");
    obj_expect(OP_OBJ_READ, 3, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ after the wake");

    // Operations of the other modes
    obj_expect(OP_OBJ_SET, 3, 0, ST_ERROR, '0, "SET on a credit object");
    obj_expect(OP_OBJ_CLEAR, 3, 0, ST_ERROR, '0, "CLEAR on a credit object");
    obj_expect(OP_OBJ_WAIT, 3, 0, ST_ERROR, '0, "WAIT on a credit object");
    obj_expect(OP_OBJ_ARRIVE, 3, 0, ST_ERROR, '0, "ARRIVE on a credit object");
    expect_error_log(ERR_OBJ_LIMIT, limit_source, limit_tag, obj_addr(3), 5, "after the mode errors");
    obj_expect_state(3, MODE_CREDIT, 0, 0, 0, 10, 0, "after the mode errors");

    // A full 32-bit count and amounts that wrap 32 bits
    obj_config(4, MODE_CREDIT, 32'hffff_fff0, 32'hffff_ffff);
    obj_expect(OP_OBJ_POST, 4, 32'h20, ST_ERROR, '0, "POST whose sum passes 32 bits");
    obj_expect(OP_OBJ_POST, 4, 32'hf, ST_OK, 64'hffff_fff0, "POST up to a limit of 2^32-1");
    obj_expect(OP_OBJ_TAKE, 4, 32'hffff_ffff, ST_OK, 64'hffff_ffff, "TAKE of 2^32-1");
    obj_expect(OP_OBJ_READ, 4, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ after the large TAKE");
    wait_quiet();
  endtask

  task automatic test_obj_ops_flag();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    obj_start();

    obj_config(7, MODE_FLAG, 0, 0);
    for (int i = 0; i < 3; i++) begin
      obj_park(OP_OBJ_WAIT, 7, 0, source, tag, "WAIT on a clear flag");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_expect(OP_OBJ_READ, 7, 0, ST_OK, obj_read_value(MODE_FLAG, 0, 1, 0), "READ with parked WAITs");
    obj_expect(OP_OBJ_CLEAR, 7, 0, ST_OK, 64'd0, "CLEAR of a clear flag");
    foreach (sources[i]) obj_expect_parked(sources[i], tags[i], "WAIT after a CLEAR");
    obj_expect(OP_OBJ_SET, 7, 0, ST_OK, 64'd0, "SET of a clear flag");
    obj_expect_wakes(sources, tags, ST_OK, '0, "WAITs woken by SET");
    obj_expect(OP_OBJ_WAIT, 7, 0, ST_OK, 64'd1, "WAIT on a set flag");
    obj_expect(OP_OBJ_SET, 7, 0, ST_OK, 64'd1, "SET of a set flag");
    obj_expect(OP_OBJ_READ, 7, 0, ST_OK, obj_read_value(MODE_FLAG, 0, 0, 1), "READ of a set flag");
    obj_expect(OP_OBJ_CLEAR, 7, 0, ST_OK, 64'd1, "CLEAR of a set flag");
    obj_expect(OP_OBJ_CLEAR, 7, 0, ST_OK, 64'd0, "second CLEAR");

    // Each flag keeps its own list
    sources.delete();
    tags.delete();
    obj_config(8, MODE_FLAG, 0, 0);
    obj_park(OP_OBJ_WAIT, 7, 0, source, tag, "WAIT on flag 7");
    sources.push_back(source);
    tags.push_back(tag);
    obj_park(OP_OBJ_WAIT, 8, 0, source, tag, "WAIT on flag 8");
    obj_expect(OP_OBJ_SET, 8, 0, ST_OK, 64'd0, "SET of flag 8");
    expect_answer(source, tag, ST_OK, '0, "WAIT on flag 8 woken");
    obj_expect_parked(sources[0], tags[0], "WAIT on flag 7 while flag 8 is set");
    obj_expect(OP_OBJ_SET, 7, 0, ST_OK, 64'd0, "SET of flag 7");
    expect_answer(sources[0], tags[0], ST_OK, '0, "WAIT on flag 7 woken");

    // Operations of the other modes
    obj_expect(OP_OBJ_POST, 7, 1, ST_ERROR, '0, "POST on a flag");
    obj_expect(OP_OBJ_TAKE, 7, 1, ST_ERROR, '0, "TAKE on a flag");
    obj_expect(OP_OBJ_TRY_TAKE, 7, 1, ST_ERROR, '0, "TRY_TAKE on a flag");
    obj_expect(OP_OBJ_ARRIVE, 7, 0, ST_ERROR, '0, "ARRIVE on a flag");
    obj_expect_state(7, MODE_FLAG, 0, 0, 1, 0, 0, "flag after the errors");
    csr_expect(RegErrCount, 4, 32'hffff, "(four mode errors)");
    wait_quiet();
  endtask

  task automatic test_obj_ops_barrier();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    obj_start();

    obj_config(12, MODE_BARRIER, 0, 4);
    for (int phase = 0; phase < 3; phase++) begin
      sources.delete();
      tags.delete();
      for (int i = 0; i < 3; i++) begin
        obj_park(OP_OBJ_ARRIVE, 12, 0, source, tag, $sformatf("arrival %0d of phase %0d", i, phase));
        sources.push_back(source);
        tags.push_back(tag);
      end
      obj_expect(OP_OBJ_READ, 12, 0, ST_OK, obj_read_value(MODE_BARRIER, 1'(phase), 1, 3),
                 "READ with three arrivals");
      obj_expect(OP_OBJ_ARRIVE, 12, 0, ST_OK, 64'(phase % 2), "arrival that releases");
      obj_expect_wakes(sources, tags, ST_OK, 64'(phase % 2), "arrivals released");
      obj_expect(OP_OBJ_READ, 12, 0, ST_OK, obj_read_value(MODE_BARRIER, 1'(phase + 1), 0, 0),
                 "READ after the release");
    end

    // A limit of one releases every arrival at once
    obj_config(13, MODE_BARRIER, 0, 1);
    for (int i = 0; i < 4; i++) obj_expect(OP_OBJ_ARRIVE, 13, 0, ST_OK, 64'(i % 2), "arrival at a limit of 1");

    // Operations of the other modes
    obj_expect(OP_OBJ_POST, 12, 1, ST_ERROR, '0, "POST on a barrier");
    obj_expect(OP_OBJ_TAKE, 12, 1, ST_ERROR, '0, "TAKE on a barrier");
    obj_expect(OP_OBJ_TRY_TAKE, 12, 1, ST_ERROR, '0, "TRY_TAKE on a barrier");
    obj_expect(OP_OBJ_SET, 12, 0, ST_ERROR, '0, "SET on a barrier");
    obj_expect(OP_OBJ_CLEAR, 12, 0, ST_ERROR, '0, "CLEAR on a barrier");
    obj_expect(OP_OBJ_WAIT, 12, 0, ST_ERROR, '0, "WAIT on a barrier");
    obj_expect_state(12, MODE_BARRIER, 1, 0, 0, 4, 0, "barrier after three phases");

    // Every operation on an object that is off
    for (int op = OP_OBJ_POST; op <= OP_OBJ_READ; op++)
      obj_expect(5'(op), 14, 1, ST_ERROR, '0, $sformatf("opcode %02h on an object that is off", op));
    obj_config(12, MODE_OFF, 0, 0);
    obj_expect(OP_OBJ_READ, 12, 0, ST_ERROR, '0, "READ of an object configured off");
    obj_expect(OP_OBJ_ARRIVE, 12, 0, ST_ERROR, '0, "ARRIVE on an object configured off");
    wait_quiet();
  endtask

  // Every error of the object path with its capture
  task automatic obj_error_case(logic [4:0] opcode, int unsigned index, count_t amount,
                                err_code_e code, string what);
    source_t source;
    tag_t tag;
    obj_clear_errors();
    obj_next_key(source, tag);
    obj_send(opcode, index, amount, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, what);
    expect_error_log(code, source, tag, obj_addr(index), 1, what);
    env.hit($sformatf("error_%s", code.name()));
  endtask

  task automatic test_obj_errors();
    obj_state_t state;
    obj_start();

    obj_config(20, MODE_CREDIT, 2, 6);
    obj_config(21, MODE_FLAG, 0, 0);
    obj_config(22, MODE_BARRIER, 1, 3);
    obj_error_case(OP_OBJ_POST, 23, 1, ERR_OBJ_OFF, "POST on an object that is off");
    obj_error_case(OP_OBJ_READ, 23, 0, ERR_OBJ_OFF, "READ of an object that is off");
    obj_error_case(OP_OBJ_SET, 20, 0, ERR_OBJ_MODE, "SET on a credit object");
    obj_error_case(OP_OBJ_TAKE, 21, 1, ERR_OBJ_MODE, "TAKE on a flag");
    obj_error_case(OP_OBJ_WAIT, 22, 0, ERR_OBJ_MODE, "WAIT on a barrier");
    obj_error_case(OP_OBJ_POST, 20, 5, ERR_OBJ_LIMIT, "POST past the limit");
    obj_error_case(OP_OBJ_TAKE, 20, 0, ERR_OBJ_AMOUNT, "TAKE of 0");
    obj_error_case(OP_OBJ_TAKE, 20, 7, ERR_OBJ_AMOUNT, "TAKE above the limit");

    // An ERROR leaves the object as it was
    obj_expect_state(20, MODE_CREDIT, 0, 0, 2, 6, 0, "credit object after its errors");
    obj_expect_state(22, MODE_BARRIER, 0, 0, 1, 3, 0, "barrier after its error");

    // Configurations the register block refuses, and unknown commands
    obj_clear_errors();
    obj_config(20, MODE_CREDIT, 0, 0);
    obj_config(22, MODE_BARRIER, 0, 0);
    obj_config(20, MODE_CREDIT, 7, 6);
    csr_write(RegObjIndex, 20);
    csr_write(RegObjCmd, 32'd0, 4'hf, 1);
    csr_write(RegObjCmd, 32'd3, 4'hf, 1);
    csr_write(RegObjCmd, 32'hffff_ffff, 4'hf, 1);
    obj_expect_state(20, MODE_CREDIT, 0, 0, 2, 6, 0, "credit object after refused writes");
    obj_expect_state(22, MODE_BARRIER, 0, 0, 1, 3, 0, "barrier after a refused write");
    csr_expect(RegErrCount, 0, 32'hffff, "(refused configurations are not logged)");

    // A flag needs no limit, and an off object may hold anything
    obj_config(24, MODE_FLAG, 0, 0);
    obj_config(25, MODE_OFF, 9, 0, 3);
    obj_expect_state(25, MODE_OFF, 0, 0, 9, 0, 3, "object written off with a count");
    obj_error_case(OP_OBJ_READ, 25, 0, ERR_OBJ_OFF, "READ of an object written off");

    // Indices past the reduced instance's objects
    if (NumObjects < NumObjectsFull) begin
      obj_config(NumObjects, MODE_CREDIT, 1, 1);
      obj_error_case(OP_OBJ_POST, NumObjects, 1, ERR_OBJ_OFF, "object index just past NumObjects");
      obj_error_case(OP_OBJ_READ, NumObjectsFull - 1, 0, ERR_OBJ_OFF, "last index of the window");
      for (int op = OP_OBJ_POST; op <= OP_OBJ_READ; op++)
        obj_error_case(5'(op), NumObjects + $urandom_range(NumObjectsFull - NumObjects - 1), 1, ERR_OBJ_OFF,
                       $sformatf("object opcode %02h past NumObjects", op));

      // Alignment is checked before the index
      obj_clear_errors();
      env.push_beat(DirectedPort, make_beat(OP_OBJ_TAKE, SIZE_64, obj_addr(NumObjects) + 4, 64'd1, 5'd3, 6'd9));
      expect_status(5'd3, 6'd9, ST_ERROR, "TAKE at offset 4 past NumObjects");
      expect_error_log(ERR_ALIGN, 5'd3, 6'd9, obj_addr(NumObjects) + 4, 1, "TAKE at offset 4 past NumObjects");
    end else begin
      obj_config(NumObjectsFull - 1, MODE_CREDIT, 1, 1);
      obj_expect(OP_OBJ_TAKE, NumObjectsFull - 1, 1, ST_OK, 64'd1, "TAKE on the last object");
    end

    // Decode errors come before any object check
    obj_clear_errors();
    env.push_beat(DirectedPort, make_beat(OP_OBJ_POST, SIZE_32, obj_addr(20), 64'd1, 5'd3, 6'd7));
    expect_status(5'd3, 6'd7, ST_ERROR, "32-bit POST");
    expect_error_log(ERR_ALIGN, 5'd3, 6'd7, obj_addr(20), 1, "32-bit POST");
    obj_expect_state(20, MODE_CREDIT, 0, 0, 2, 6, 0, "credit object after a decode error");
    wait_quiet();
  endtask

  // DR-8: takes that could never be served are refused, so they cannot fill the pool
  task automatic test_obj_dr8_amount();
    source_t source;
    tag_t tag;
    obj_start();
    obj_config(30, MODE_CREDIT, 0, 3);
    for (int i = 0; i < NumWaiters + 8; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_TAKE, 30, (i % 2 != 0) ? 32'd4 : 32'd0, source, tag);
    end
    wait_quiet();
    csr_expect(RegErrCount, NumWaiters + 8, 32'hffff, "(every unsatisfiable TAKE logged)");
    obj_expect_state(30, MODE_CREDIT, 0, 0, 0, 3, 0, "object after the refused TAKEs");

    // A TAKE of exactly the limit parks and is served
    obj_park(OP_OBJ_TAKE, 30, 3, source, tag, "TAKE of the limit");
    obj_expect(OP_OBJ_POST, 30, 3, ST_OK, 64'd0, "POST of the limit");
    expect_answer(source, tag, ST_OK, '0, "TAKE of the limit woken");

    // Limits of zero are refused at configuration
    obj_clear_errors();
    obj_config(31, MODE_CREDIT, 0, 0);
    obj_config(31, MODE_BARRIER, 0, 0);
    obj_error_case(OP_OBJ_ARRIVE, 31, 0, ERR_OBJ_OFF, "ARRIVE after a refused barrier");
    wait_quiet();
  endtask

  // DR-4: one credit posted to two parked takes wakes only the first
  task automatic test_obj_dr4_single_pop();
    source_t first_source;
    tag_t first_tag;
    source_t second_source;
    tag_t second_tag;
    obj_start();
    for (int rep = 0; rep < 3; rep++) begin
      obj_config(40 + rep, MODE_CREDIT, 0, 4);
      obj_park(OP_OBJ_TAKE, 40 + rep, 1, first_source, first_tag, "first TAKE 1");
      obj_park(OP_OBJ_TAKE, 40 + rep, 1, second_source, second_tag, "second TAKE 1");
      obj_expect(OP_OBJ_POST, 40 + rep, 1, ST_OK, 64'd0, "POST of one credit");
      expect_answer(first_source, first_tag, ST_OK, '0, "first TAKE woken");
      wait_cycles(100);
      obj_expect_parked(second_source, second_tag, "second TAKE with no credit left");
      obj_expect(OP_OBJ_READ, 40 + rep, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 1, 0),
                 "READ with the second TAKE parked");
      obj_expect(OP_OBJ_TRY_TAKE, 40 + rep, 1, ST_FAIL, 64'd0, "TRY_TAKE behind the second TAKE");
      if (rep == 2) begin
        obj_park(OP_OBJ_TAKE, 40 + rep, 1, first_source, first_tag, "third TAKE 1");
        obj_expect(OP_OBJ_POST, 40 + rep, 1, ST_OK, 64'd0, "second POST of one credit");
        expect_answer(second_source, second_tag, ST_OK, '0, "second TAKE woken");
        wait_cycles(100);
        obj_expect_parked(first_source, first_tag, "third TAKE with no credit left");
        second_source = first_source;
        second_tag = first_tag;
      end
      obj_expect(OP_OBJ_POST, 40 + rep, 1, ST_OK, 64'd0, "POST for the last TAKE");
      expect_answer(second_source, second_tag, ST_OK, '0, "last TAKE woken");
      obj_expect(OP_OBJ_READ, 40 + rep, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ at the end");
    end
    wait_quiet();
  endtask

  // Two posts back to back, each covering the parked takes of the previous state
  task automatic test_obj_back_to_back_posts();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t post_sources[2];
    tag_t post_tags[2];
    obj_start();
    for (int gap = 0; gap < 4; gap++) begin
      obj_config(50, MODE_CREDIT, 0, 2);
      sources.delete();
      tags.delete();
      for (int i = 0; i < 2; i++) begin
        obj_park(OP_OBJ_TAKE, 50, 1, source, tag, "TAKE 1 at a limit of 2");
        sources.push_back(source);
        tags.push_back(tag);
      end
      for (int i = 0; i < 2; i++) begin
        obj_next_key(post_sources[i], post_tags[i]);
        obj_send(OP_OBJ_POST, 50, 2, post_sources[i], post_tags[i]);
        if (gap > 0) wait_cycles(gap);
      end
      expect_answer(post_sources[0], post_tags[0], ST_OK, 64'd0, "first POST 2");
      expect_answer(post_sources[1], post_tags[1], ST_OK, 64'd0, "second POST 2 right behind it");
      obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs freed by the first POST");
      obj_expect(OP_OBJ_READ, 50, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 2), "READ after both POSTs");
    end

    // A TRY_TAKE right behind the POST sees the count after the wakes it caused
    for (int gap = 0; gap < 3; gap++) begin
      obj_config(50, MODE_CREDIT, 0, 2);
      sources.delete();
      tags.delete();
      for (int i = 0; i < 2; i++) begin
        obj_park(OP_OBJ_TAKE, 50, 1, source, tag, "TAKE 1 at a limit of 2");
        sources.push_back(source);
        tags.push_back(tag);
      end
      obj_next_key(post_sources[0], post_tags[0]);
      obj_send(OP_OBJ_POST, 50, 2, post_sources[0], post_tags[0]);
      if (gap > 0) wait_cycles(gap);
      obj_next_key(post_sources[1], post_tags[1]);
      obj_send(OP_OBJ_TRY_TAKE, 50, 1, post_sources[1], post_tags[1]);
      expect_answer(post_sources[0], post_tags[0], ST_OK, 64'd0, "POST 2 to two parked TAKEs");
      expect_answer(post_sources[1], post_tags[1], ST_FAIL, 64'd0, "TRY_TAKE right behind the POST");
      obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs freed by the POST");
    end
    wait_quiet();
  endtask

  // A large take at the head is never passed
  task automatic test_obj_fifo_no_pass();
    source_t big_source;
    tag_t big_tag;
    source_t small_source;
    tag_t small_tag;
    obj_start();
    obj_config(60, MODE_CREDIT, 0, 8);
    obj_park(OP_OBJ_TAKE, 60, 4, big_source, big_tag, "TAKE 4 of 0");
    obj_park(OP_OBJ_TAKE, 60, 1, small_source, small_tag, "TAKE 1 behind TAKE 4");
    obj_expect(OP_OBJ_TRY_TAKE, 60, 1, ST_FAIL, 64'd0, "TRY_TAKE 1 behind TAKE 4");
    obj_expect(OP_OBJ_POST, 60, 1, ST_OK, 64'd0, "POST 1");
    obj_expect(OP_OBJ_TRY_TAKE, 60, 1, ST_FAIL, 64'd1, "TRY_TAKE 1 with 1 posted");
    obj_expect(OP_OBJ_POST, 60, 1, ST_OK, 64'd1, "POST 1 more");
    wait_cycles(50);
    obj_expect_parked(big_source, big_tag, "TAKE 4 with 2 posted");
    obj_expect_parked(small_source, small_tag, "TAKE 1 with 2 posted behind TAKE 4");
    obj_expect(OP_OBJ_POST, 60, 2, ST_OK, 64'd2, "POST that covers TAKE 4");
    expect_answer(big_source, big_tag, ST_OK, '0, "TAKE 4 woken");
    wait_cycles(50);
    obj_expect_parked(small_source, small_tag, "TAKE 1 after TAKE 4 took every credit");
    obj_expect(OP_OBJ_POST, 60, 1, ST_OK, 64'd0, "POST for TAKE 1");
    expect_answer(small_source, small_tag, ST_OK, '0, "TAKE 1 woken");
    obj_expect(OP_OBJ_READ, 60, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ at the end");
    wait_quiet();
  endtask

  // One post frees several takes in list order and stops at the first that does not fit
  task automatic test_obj_post_continuation();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    count_t amounts[] = '{1, 2, 3, 1};
    obj_start();
    obj_config(61, MODE_CREDIT, 0, 10);
    foreach (amounts[i]) begin
      obj_park(OP_OBJ_TAKE, 61, amounts[i], source, tag, $sformatf("TAKE %0d", amounts[i]));
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_expect(OP_OBJ_POST, 61, 6, ST_OK, 64'd0, "POST 6 to four parked TAKEs");
    source = sources.pop_back();
    tag = tags.pop_back();
    obj_expect_wakes(sources, tags, ST_OK, '0, "three TAKEs freed by one POST");
    wait_cycles(50);
    obj_expect_parked(source, tag, "fourth TAKE after the count ran out");
    obj_expect(OP_OBJ_READ, 61, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 1, 0), "READ with the fourth TAKE");
    obj_expect(OP_OBJ_POST, 61, 3, ST_OK, 64'd0, "POST 3");
    expect_answer(source, tag, ST_OK, '0, "fourth TAKE woken");
    obj_expect(OP_OBJ_READ, 61, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 2), "READ at the end");

    // Requests on the object while a continuation runs
    obj_expect(OP_OBJ_TAKE, 61, 2, ST_OK, 64'd2, "TAKE of the count");
    sources.delete();
    tags.delete();
    for (int i = 0; i < 6; i++) begin
      obj_park(OP_OBJ_TAKE, 61, 2 + i % 2, source, tag, "TAKE behind a count of 2");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_next_key(source, tag);
    obj_send(OP_OBJ_POST, 61, 8, source, tag);
    for (int i = 0; i < 6; i++) begin
      obj_next_key(source, tag);
      obj_send((i % 2 != 0) ? OP_OBJ_READ : OP_OBJ_TRY_TAKE, 61, 1, source, tag);
    end
    wait_cycles(100);
    obj_expect(OP_OBJ_POST, 61, 10, ST_ERROR, '0, "POST past the limit after the continuation");
    obj_expect(OP_OBJ_POST, 61, 8, ST_OK, 64'd1, "POST 8 to the last TAKEs");
    obj_expect(OP_OBJ_READ, 61, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1), "READ after every TAKE");
    wait_quiet();
  endtask

  // Park exactly NumWaiters requests, then check who gets RETRY
  task automatic test_obj_pool_full();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    int unsigned flags[4] = '{20, 21, 22, 23};
    obj_start();
    foreach (flags[i]) obj_config(flags[i], MODE_FLAG, 0, 0);
    obj_config(24, MODE_CREDIT, 0, 100);
    obj_config(25, MODE_BARRIER, 0, 100);

    for (int i = 0; i < NumWaiters; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_WAIT, flags[i % 4], 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(200);
    foreach (sources[i]) obj_expect_parked(sources[i], tags[i], "WAIT that fits in the pool");

    obj_expect(OP_OBJ_WAIT, 20, 0, ST_RETRY, '0, "WAIT with the pool full");
    obj_expect(OP_OBJ_TAKE, 24, 1, ST_RETRY, '0, "TAKE with the pool full");
    obj_expect(OP_OBJ_ARRIVE, 25, 0, ST_RETRY, '0, "ARRIVE with the pool full");
    obj_expect(OP_OBJ_READ, 25, 0, ST_OK, obj_read_value(MODE_BARRIER, 0, 0, 0), "barrier after a refused ARRIVE");
    obj_expect(OP_OBJ_TRY_TAKE, 24, 1, ST_FAIL, 64'd0, "TRY_TAKE with the pool full");
    obj_expect(OP_OBJ_POST, 24, 5, ST_OK, 64'd0, "POST with the pool full");
    obj_expect(OP_OBJ_TAKE, 24, 2, ST_OK, 64'd5, "TAKE served at once with the pool full");
    csr_expect(RegErrCount, 0, 32'hffff, "(RETRY is not logged)");
    obj_expect_state(20, MODE_FLAG, 0, 1, 0, 0, 0, "flag with parked WAITs");

    // Freeing one flag's list makes room again
    obj_expect(OP_OBJ_SET, 23, 0, ST_OK, 64'd0, "SET of one flag");
    for (int i = 3; i < NumWaiters; i += 4) expect_answer(sources[i], tags[i], ST_OK, '0, "WAIT woken by SET");
    obj_expect(OP_OBJ_WAIT, 23, 0, ST_OK, 64'd1, "WAIT on the set flag");
    obj_park(OP_OBJ_ARRIVE, 25, 0, source, tag, "ARRIVE once the pool has room");
    obj_expect(OP_OBJ_READ, 25, 0, ST_OK, obj_read_value(MODE_BARRIER, 0, 1, 1), "barrier after the parked ARRIVE");
    obj_expect(OP_OBJ_TAKE, 24, 3, ST_OK, 64'd3, "TAKE 3 of 3");
    sources.push_back(source);
    tags.push_back(tag);

    // Flushing answers everything left
    for (int i = 0; i < 3; i++) obj_expect(OP_OBJ_SET, flags[i], 0, ST_OK, 64'd0, "SET to empty the pool");
    obj_config(25, MODE_BARRIER, 0, 100);
    for (int i = 0; i < NumWaiters; i++) if (i % 4 != 3) expect_answer(sources[i], tags[i], ST_OK, '0, "WAIT woken");
    expect_answer(sources[NumWaiters], tags[NumWaiters], ST_ERROR, '0, "ARRIVE flushed by a reconfiguration");

    // The pool is whole again
    sources.delete();
    tags.delete();
    for (int i = 0; i < NumWaiters; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_ARRIVE, 25, 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(200);
    obj_expect(OP_OBJ_ARRIVE, 25, 0, ST_RETRY, '0, "ARRIVE past a full pool of arrivals");
    obj_expect(OP_OBJ_READ, 25, 0, ST_OK, obj_read_value(MODE_BARRIER, 0, 1, NumWaiters), "barrier holding the pool");
    obj_config(25, MODE_BARRIER, NumWaiters, NumWaiters + 1);
    foreach (sources[i]) expect_answer(sources[i], tags[i], ST_ERROR, '0, "arrival flushed");
    wait_quiet();
  endtask

  // Waiters of every mode flushed by OBJ_CMD WRITE, then the same under traffic
  task automatic test_obj_reconfigure_parked();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    int unsigned objects[3] = '{32, 33, 34};
    logic [4:0] opcodes[3] = '{OP_OBJ_TAKE, OP_OBJ_WAIT, OP_OBJ_ARRIVE};
    obj_start();
    obj_config(32, MODE_CREDIT, 0, 8);
    obj_config(33, MODE_FLAG, 0, 0);
    obj_config(34, MODE_BARRIER, 0, 5);
    for (int round = 0; round < 2; round++) begin
      obj_clear_errors();
      foreach (objects[o]) begin
        sources.delete();
        tags.delete();
        for (int i = 0; i < 3 + round; i++) begin
          obj_park(opcodes[o], objects[o], 2, source, tag, "request parked before a reconfiguration");
          sources.push_back(source);
          tags.push_back(tag);
        end
        obj_config(objects[o], o == 1 ? MODE_FLAG : o == 0 ? MODE_CREDIT : MODE_BARRIER, 1, 8);
        foreach (sources[i]) expect_answer(sources[i], tags[i], ST_ERROR, '0, "waiter flushed by OBJ_CMD WRITE");
        expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(objects[0]), o + 1, "OBJ_CMD WRITE with waiters parked");
      end
      obj_expect_state(34, MODE_BARRIER, 0, 0, 1, 8, 0, "barrier after the reconfiguration");
      obj_expect(OP_OBJ_TAKE, 32, 1, ST_OK, 64'd1, "TAKE after the reconfiguration");
      obj_expect(OP_OBJ_WAIT, 33, 0, ST_OK, 64'd1, "WAIT on the reconfigured flag");
      obj_expect(OP_OBJ_READ, 34, 0, ST_OK, obj_read_value(MODE_BARRIER, 0, 0, 1), "READ after the reconfiguration");
      obj_config(32, MODE_CREDIT, 0, 8);
      obj_config(33, MODE_FLAG, 0, 0);
      obj_config(34, MODE_BARRIER, 0, 5);
      csr_expect(RegErrCount, 3, 32'hffff, "(no log for a reconfiguration without waiters)");
    end

    // Reconfigurations between core traffic on the same objects
    fork
      obj_collect_answers();
    join_none
    env.rsp_ready_pct = 70;
    obj_setup_pool(6);
    obj_random_traffic(60, 4, 1);
    obj_drain();
    obj_collecting = 0;
    obj_check_error_count("after reconfigurations under traffic");
    require_cover("obj_reconfigure_under_traffic", 3);
    wait_quiet();
  endtask

  // A record written with bad parity fails the next operation and flushes its waiters
  task automatic test_obj_parity_parked();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t hit_source;
    tag_t hit_tag;
    obj_start();

    // Core operation meets the bad record
    obj_config(40, MODE_CREDIT, 0, 10);
    for (int i = 0; i < 2; i++) begin
      obj_park(OP_OBJ_TAKE, 40, 5, source, tag, "TAKE 5 before the parity error");
      sources.push_back(source);
      tags.push_back(tag);
    end
    csr_write(RegEccInject, 32'h1);
    obj_expect(OP_OBJ_POST, 40, 1, ST_OK, 64'd0, "POST whose write carries bad parity");
    csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the injected write)");
    env.model.obj_mark_parity(40);
    obj_clear_errors();
    obj_next_key(hit_source, hit_tag);
    obj_send(OP_OBJ_READ, 40, 0, hit_source, hit_tag);
    expect_answer(hit_source, hit_tag, ST_ERROR, '0, "READ of a record with bad parity");
    foreach (sources[i]) expect_answer(sources[i], tags[i], ST_ERROR, '0, "TAKE flushed by the parity error");
    expect_error_log(ERR_ECC, hit_source, hit_tag, obj_addr(40), 1, "parity error of a core READ");
    obj_expect(OP_OBJ_POST, 40, 1, ST_ERROR, '0, "POST after the parity error");
    obj_expect_state(40, MODE_OFF, 0, 0, 0, 0, 0, "object turned off by parity");

    // OBJ_CMD READ meets the bad record
    sources.delete();
    tags.delete();
    obj_config(41, MODE_BARRIER, 0, 10);
    for (int i = 0; i < 2; i++) begin
      obj_park(OP_OBJ_ARRIVE, 41, 0, source, tag, "ARRIVE before the parity error");
      sources.push_back(source);
      tags.push_back(tag);
    end
    csr_write(RegEccInject, 32'h1);
    obj_park(OP_OBJ_ARRIVE, 41, 0, source, tag, "ARRIVE whose write carries bad parity");
    sources.push_back(source);
    tags.push_back(tag);
    env.model.obj_mark_parity(41);
    obj_clear_errors();
    obj_expect_state(41, MODE_OFF, 0, 0, 0, 0, 0, "OBJ_CMD READ of a record with bad parity");
    foreach (sources[i]) expect_answer(sources[i], tags[i], ST_ERROR, '0, "ARRIVE flushed by the parity error");
    expect_error_log(ERR_ECC, '0, '0, obj_addr(41), 1, "parity error of OBJ_CMD READ");

    // OBJ_CMD WRITE replaces a bad record without an error
    obj_config(42, MODE_FLAG, 0, 0);
    csr_write(RegEccInject, 32'h1);
    obj_expect(OP_OBJ_SET, 42, 0, ST_OK, 64'd0, "SET whose write carries bad parity");
    env.model.obj_mark_parity(42);
    obj_clear_errors();
    obj_config(42, MODE_FLAG, 1, 0);
    obj_expect(OP_OBJ_WAIT, 42, 0, ST_OK, 64'd1, "WAIT after the bad record was replaced");
    csr_expect(RegErrCount, 0, 32'hffff, "(OBJ_CMD WRITE over bad parity)");

    // The write of OBJ_CMD WRITE itself can carry the bad parity
    csr_write(RegEccInject, 32'h1);
    obj_config(43, MODE_CREDIT, 3, 4);
    env.model.obj_mark_parity(43);
    obj_expect(OP_OBJ_TRY_TAKE, 43, 1, ST_ERROR, '0, "TRY_TAKE of a record written with bad parity");
    wait_quiet();
  endtask

  // THRESH_PEND and irq_threshold_o
  task automatic test_obj_threshold_irq();
    source_t source;
    tag_t tag;
    source_t sources[$] = '{0, 0};
    tag_t tags[$] = '{0, 0};
    logic [31:0] data;
    obj_start();
    csr_write(RegIrqEnable, 32'h2);
    obj_config(37, MODE_CREDIT, 0, 20, 5);
    obj_expect(OP_OBJ_POST, 37, 3, ST_OK, 64'd0, "POST to 3 under a threshold of 5");
    obj_check_thresh("below the threshold");
    wait_cycles(2);
    if (irq_threshold) env.error("irq_threshold_o high below the threshold");
    obj_expect(OP_OBJ_POST, 37, 2, ST_OK, 64'd3, "POST to the threshold");
    csr_expect(RegThreshPend0 + 12'h4, 32'h20, '1, "(object 37 at its threshold)");
    csr_expect(RegIrqStatus, 32'h2, 32'h2, "(THRESHOLD with a pending bit)");
    obj_check_thresh("at the threshold");
    wait_cycles(2);
    if (!irq_threshold) env.error("irq_threshold_o low with a pending bit and the interrupt enabled");
    csr_write(RegIrqEnable, 32'h0);
    wait_cycles(2);
    if (irq_threshold) env.error("irq_threshold_o high with the interrupt disabled");
    csr_write(RegIrqEnable, 32'h2);
    obj_clear_thresh(37);
    csr_expect(RegIrqStatus, 32'h0, 32'h2, "(THRESHOLD after the pending bit was cleared)");
    wait_cycles(2);
    if (irq_threshold) env.error("irq_threshold_o high after the pending bit was cleared");

    // Only an upward crossing counts
    obj_expect(OP_OBJ_POST, 37, 1, ST_OK, 64'd5, "POST from the threshold up");
    obj_expect(OP_OBJ_TAKE, 37, 6, ST_OK, 64'd6, "TAKE down to 0");
    obj_check_thresh("after moves that do not cross upward");
    obj_park(OP_OBJ_TAKE, 37, 4, source, tag, "TAKE 4 of 0");
    obj_expect(OP_OBJ_POST, 37, 5, ST_OK, 64'd0, "POST 5 that frees a TAKE 4");
    expect_answer(source, tag, ST_OK, '0, "TAKE freed by the crossing POST");
    csr_expect(RegThreshPend0 + 12'h4, 32'h20, '1, "(crossing counted before the TAKE it frees)");
    obj_clear_thresh(37);

    // A threshold of 0 never fires, flags and barriers cross too
    obj_config(38, MODE_CREDIT, 0, 20, 0);
    obj_expect(OP_OBJ_POST, 38, 20, ST_OK, 64'd0, "POST with a threshold of 0");
    obj_config(39, MODE_FLAG, 0, 0, 1);
    obj_expect(OP_OBJ_SET, 39, 0, ST_OK, 64'd0, "SET with a threshold of 1");
    obj_config(NumObjects - 2, MODE_BARRIER, 0, 3, 2);
    obj_park(OP_OBJ_ARRIVE, NumObjects - 2, 0, sources[0], tags[0], "first ARRIVE under a threshold of 2");
    obj_check_thresh("barrier below its threshold");
    obj_park(OP_OBJ_ARRIVE, NumObjects - 2, 0, sources[1], tags[1], "ARRIVE that reaches the threshold");
    csr_expect(RegThreshPend0 + 12'(4 * ((NumObjects - 2) / 32)), 32'h1 << ((NumObjects - 2) % 32),
               32'h1 << ((NumObjects - 2) % 32), "(barrier at its threshold)");
    obj_expect(OP_OBJ_ARRIVE, NumObjects - 2, 0, ST_OK, 64'd0, "ARRIVE that releases");
    obj_expect_wakes(sources, tags, ST_OK, 64'd0, "arrivals released");
    obj_check_thresh("after every crossing");

    // The reduced build leaves the THRESH_PEND words past its objects unmapped, and a write
    // there must not clear an aliased word
    if (NumObjects < NumObjectsFull) begin
      for (int k = NumThreshPendRegs; k < NumObjectsFull / 32; k++) begin
        csr_read(RegThreshPend0 + 12'(4 * k), data, 1);
        if (data !== 32'h0) env.error($sformatf("unmapped THRESH_PEND[%0d] reads %08h", k, data));
        csr_write(RegThreshPend0 + 12'(4 * k), '1, 4'hf, 1);
      end
      obj_check_thresh("after writes to the unmapped THRESH_PEND words");
    end

    // Clearing every bit drops the interrupt
    for (int k = 0; k < NumThreshPendRegs; k++) csr_write(RegThreshPend0 + 12'(4 * k), '1);
    for (int i = 0; i < NumObjects; i++) env.model.obj_thresh_clear(i);
    obj_check_thresh("after clearing every bit");
    csr_expect(RegIrqStatus, 32'h0, 32'h2, "(THRESHOLD after clearing every bit)");
    wait_cycles(2);
    if (irq_threshold) env.error("irq_threshold_o high with no pending bit");
    wait_quiet();
  endtask

  // Random object traffic from eight cores, mixed with atomics, with response backpressure
  task automatic test_obj_random();
    obj_start(30);
    fork
      obj_collect_answers();
    join_none
    env.rsp_ready_pct = 40 + $urandom_range(50);
    obj_errors_allowed = 1;
    obj_setup_pool(9);

    use_lines(6, 2);
    env.max_outstanding = 1;
    env.request_rate_pct = 4;
    env.ops_per_core = 100_000;
    env.generate_requests = 1;
    obj_random_traffic(120, 3 + $urandom_range(3), 0);
    env.generate_requests = 0;
    obj_drain();
    obj_collecting = 0;
    wait_quiet();
    flush_and_check();
    obj_check_error_count("after random object traffic");
    obj_check_thresh("after random object traffic");
    $display("object wakes: %0d OK, %0d ERROR", env.model.obj_wakes_ok, env.model.obj_wakes_error);
    if (env.model.obj_wakes_ok < 120)
      env.error($sformatf("only %0d OK wakes in random object traffic", env.model.obj_wakes_ok));
  endtask

  // R-13: the sweep turns every object off, and a parked waiter is lost
  task automatic test_obj_reset_sweep();
    source_t lost_source;
    tag_t lost_tag;
    logic [31:0] status;
    obj_start();
    obj_config(5, MODE_CREDIT, 0, 4);
    obj_config(9, MODE_FLAG, 1, 0);
    obj_park(OP_OBJ_TAKE, 5, 2, lost_source, lost_tag, "TAKE parked before the reset");

    apply_reset(3);
    csr_read(RegStatus, status);
    if (!status[2]) env.error("STATUS.INIT_BUSY low right after the reset");
    obj_config(9, MODE_CREDIT, 1, 4);
    if (u_apb.last_wait_states == 0) env.error("OBJ_CMD WRITE during the sweep took no wait states");
    csr_expect(RegStatus, 32'h0, 32'h4, "(INIT_BUSY after the first command)");
    if (env.cycle < env.model.obj_sweep_end) env.model.obj_sweep_end = env.cycle;
    obj_expect(OP_OBJ_POST, 5, 2, ST_ERROR, '0, "POST to the object of the lost TAKE");
    obj_expect_state(5, MODE_OFF, 0, 0, 0, 0, 0, "object swept off");
    obj_expect(OP_OBJ_TAKE, 9, 1, ST_OK, 64'd1, "TAKE on the object configured after the reset");

    // Every other object is off, whatever the macro held
    for (int i = 0; i < NumObjects; i++)
      if (i != 9) obj_expect(OP_OBJ_READ, i, 0, ST_ERROR, '0, $sformatf("READ of object %0d after the sweep", i));
    wait_cycles(100);
    if (answered(lost_source, lost_tag)) env.error("the TAKE parked before the reset was answered");
    wait_quiet();
  endtask

  // An object request presented through reset is accepted at the first edge and refused
  task automatic test_obj_first_cycle();
    source_t source;
    tag_t tag;
    for (int round = 0; round < 2; round++) begin
      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(round == 0 ? 1 : 4);
        begin
          wait_cycles(1);
          obj_next_key(source, tag);
          obj_send(OP_OBJ_READ, 3, 0, source, tag);
        end
      join
      env.hold_in_reset[DirectedPort] = 0;
      expect_answer(source, tag, ST_RETRY, '0, "object READ in the first cycle after reset");
      if (first_request_edge != FirstTransferEdge)
        env.error($sformatf("request taken at edge %0d after rst_ni rose, expected %0d",
                            first_request_edge, FirstTransferEdge));
      obj_expect(OP_OBJ_POST, 3, 1, ST_RETRY, '0, "POST during the sweep");
      csr_expect(RegErrCount, 0, 32'hffff, "(RETRY during the sweep is not logged)");

      // The command waits for the sweep, then the object is served
      obj_config(3, MODE_CREDIT, 1, 2);
      if (env.cycle < env.model.obj_sweep_end) env.model.obj_sweep_end = env.cycle;
      obj_expect(OP_OBJ_POST, 3, 1, ST_OK, 64'd1, "POST after the sweep");
      obj_expect(OP_OBJ_READ, 3, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 2), "READ after the sweep");
    end
    wait_quiet();
  endtask

  // Reset with waiters parked and requests in flight, then traffic again
  task automatic test_obj_reset_mid_traffic();
    source_t source;
    tag_t tag;
    fork
      obj_collect_answers();
    join_none
    for (int round = 0; round < 3; round++) begin
      obj_start(20);
      env.rsp_ready_pct = 60;
      obj_setup_pool(6);
      obj_config(1, MODE_CREDIT, 0, 4);
      fork
        obj_random_traffic(100_000, 4, 0);
        begin
          wait_cycles(300 + $urandom_range(600));
          obj_traffic_stop = 1;
        end
      join
      obj_park(OP_OBJ_TAKE, 1, 2, source, tag, "TAKE parked before the reset");
      env.hit("obj_reset_with_open_requests");
      apply_reset(1 + $urandom_range(8));
      obj_open_core.delete();
      foreach (obj_open_count[c]) obj_open_count[c] = 0;
      wait_cycles(50);
    end
    obj_start(20);
    obj_setup_pool(6);
    obj_random_traffic(60, 4, 0);
    obj_drain();
    obj_collecting = 0;
    wait_quiet();
    flush_and_check();
    obj_check_error_count("after traffic following the resets");
  endtask

  // Wake latency and the rate of later wakes
  task automatic test_obj_wake_latency();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    longint unsigned accepted;
    longint unsigned first;
    longint unsigned last;
    real worst = 0.0;
    obj_start();
    env.rsp_ready_pct = 100;

    // Post to a parked take: from the accepting edge to the edge that raises the wake's valid
    obj_config(50, MODE_CREDIT, 0, 8);
    for (int rep = 0; rep < 4; rep++) begin
      obj_park(OP_OBJ_TAKE, 50, 1, source, tag, "TAKE 1 of 0");
      obj_send(OP_OBJ_POST, 50, 1, 5'd31, 6'(rep));
      for (int n = 0; n < 200 && !answered(source, tag); n++) @(posedge clk);
      if (!answered(source, tag)) begin
        env.error("wake of the TAKE not seen");
        break;
      end
      accepted = last_request_cycle;
      first = answers[int'({source, tag})].cycle - 1;
      if (real'(first - accepted) > worst) worst = real'(first - accepted);
      expect_answer(source, tag, ST_OK, '0, "TAKE woken by POST");
      expect_answer(5'd31, 6'(rep), ST_OK, '0, "POST that wakes");
    end
    metric("obj_post_to_wake_cycles", worst, "cycles", "<=", 10.0);

    // A barrier of eight releasing seven parked arrivals
    obj_config(51, MODE_BARRIER, 0, 8);
    for (int i = 0; i < 7; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_ARRIVE, 51, 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(60);
    obj_send(OP_OBJ_ARRIVE, 51, 0, 5'd30, 6'd0);
    for (int n = 0; n < 400 && !answered(sources[6], tags[6]); n++) @(posedge clk);
    accepted = last_request_cycle;
    if (answered(sources[0], tags[0]) && answered(sources[6], tags[6])) begin
      first = answers[int'({sources[0], tags[0]})].cycle - 1;
      last = answers[int'({sources[6], tags[6]})].cycle - 1;
      metric("obj_release_to_first_wake_cycles", real'(first - accepted), "cycles", "<=", 10.0);
      metric("obj_release_wake_spacing_cycles", real'(last - first) / 6.0, "cycles", "<=", 1.0);
      $display("barrier of 8: last of 7 wakes %0d cycles after the releasing arrival", last - accepted);
    end else begin
      env.error("barrier wakes not seen");
    end
    obj_expect_wakes(sources, tags, ST_OK, '0, "arrivals released");
    expect_answer(5'd30, 6'd0, ST_OK, '0, "releasing arrival");

    // One post freeing four takes: one per continuation pass
    sources.delete();
    tags.delete();
    for (int i = 0; i < 4; i++) begin
      obj_park(OP_OBJ_TAKE, 50, 1, source, tag, "TAKE 1 of 0");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_send(OP_OBJ_POST, 50, 4, 5'd30, 6'd1);
    for (int n = 0; n < 400 && !answered(sources[3], tags[3]); n++) @(posedge clk);
    if (answered(sources[0], tags[0]) && answered(sources[3], tags[3])) begin
      first = answers[int'({sources[0], tags[0]})].cycle;
      last = answers[int'({sources[3], tags[3]})].cycle;
      metric("obj_continuation_wake_spacing_cycles", real'(last - first) / 3.0, "cycles", "<=", 2.0);
    end else begin
      env.error("wakes of the continuation not seen");
    end
    obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs freed by one POST");
    expect_answer(5'd30, 6'd1, ST_OK, '0, "POST 4");
    wait_quiet();
  endtask

  // More parking requests open than the pool holds, so some are refused with RETRY
  task automatic test_obj_random_pool();
    obj_start(10);
    fork
      obj_collect_answers();
    join_none
    env.rsp_ready_pct = 70;
    obj_park_heavy = 1;
    obj_setup_pool(6);
    obj_random_traffic(80, 10, 0);
    obj_drain();
    obj_collecting = 0;
    wait_quiet();
    $display("object wakes: %0d OK, %0d ERROR, %0d RETRY", env.model.obj_wakes_ok,
             env.model.obj_wakes_error, env.retry_count);
    if (env.retry_count == 0) env.error("no RETRY with more parking requests open than the pool holds");
    obj_check_error_count("after traffic on a full pool");
    obj_check_thresh("after traffic on a full pool");
    obj_final_parked_check();
  endtask

  // Nothing is left parked once every request is answered
  task automatic obj_final_parked_check();
    obj_state_t state;
    foreach (obj_pool[i]) begin
      obj_cmd_read(obj_pool[i], state);
      if (state.waiters) env.error($sformatf("object %0d has waiters parked after the drain", obj_pool[i]));
    end
  endtask

  // A core that arrives again right behind the releasing arrival joins the next generation,
  // while the old generation's wakes are still leaving
  task automatic test_obj_barrier_fast_core();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t fast_source[2];
    tag_t fast_tag[2];
    obj_start();
    obj_config(52, MODE_BARRIER, 0, 8);
    for (int phase = 0; phase < 4; phase++) begin
      sources.delete();
      tags.delete();
      if (phase > 0) begin
        sources.push_back(fast_source[1]);
        tags.push_back(fast_tag[1]);
      end
      while (sources.size() < 7) begin
        obj_next_key(source, tag);
        obj_send(OP_OBJ_ARRIVE, 52, 0, source, tag);
        sources.push_back(source);
        tags.push_back(tag);
      end
      wait_cycles(60);

      // The releasing arrival and the fast core's next arrival back to back, or a few cycles apart
      obj_next_key(fast_source[0], fast_tag[0]);
      obj_send(OP_OBJ_ARRIVE, 52, 0, fast_source[0], fast_tag[0]);
      if (phase > 1) wait_cycles(phase - 1);
      obj_next_key(fast_source[1], fast_tag[1]);
      obj_send(OP_OBJ_ARRIVE, 52, 0, fast_source[1], fast_tag[1]);
      expect_answer(fast_source[0], fast_tag[0], ST_OK, 64'(phase % 2), "arrival that releases");
      obj_expect_wakes(sources, tags, ST_OK, 64'(phase % 2), "arrivals of the released generation");
      wait_cycles(50);
      obj_expect_parked(fast_source[1], fast_tag[1], "fast arrival of the next generation");
      obj_expect(OP_OBJ_READ, 52, 0, ST_OK, obj_read_value(MODE_BARRIER, 1'(phase + 1), 1, 1),
                 "READ with the fast arrival parked");
    end
    obj_config(52, MODE_BARRIER, 0, 8);
    expect_answer(fast_source[1], fast_tag[1], ST_ERROR, '0, "fast arrival flushed at the end");
    wait_quiet();
  endtask

  // One OBJ_CMD WRITE whose outcome the test states, so a wrong rule in the model shows too
  task automatic obj_config_case(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                                 count_t threshold, bit refuse, string what,
                                 input ring_idx_t head = '0);
    logic slverr;
    int unsigned handle = 0;
    if (obj_refused(index, mode, count, limit, head) != refuse)
      env.error($sformatf("%s: the model %s the write", what, refuse ? "accepts" : "refuses"));
    csr_write(RegObjIndex, index);
    csr_write(RegObjMode, 32'(mode));
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, threshold);
    if (mode == MODE_RING || head != '0) csr_write(RegObjRing, 32'(head));
    if (!refuse)
      handle = env.model.obj_cmd_start(1, index, mode, count, limit, threshold, env.cycle, head);
    u_apb.write(RegObjCmd, 32'd2, 4'hf, slverr);
    if (slverr !== refuse)
      env.error($sformatf("%s: OBJ_CMD WRITE of mode %0d count %0d limit %0d head %0d answered PSLVERR %0b, expected %0b",
                          what, mode, count, limit, head, slverr, refuse));
    if (!refuse) env.model.obj_cmd_done(handle, 0, '0);
  endtask

  // Every refused configuration at its boundary and one past it, each over a live object
  task automatic test_obj_cmd_refused();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    obj_start();

    // Barrier one arrival short of its limit, and at the top of the 32-bit range
    obj_config_case(26, MODE_BARRIER, 3, 4, 0, 0, "barrier count at limit - 1");
    obj_expect_state(26, MODE_BARRIER, 0, 0, 3, 4, 0, "barrier written one short of its limit");
    obj_expect(OP_OBJ_ARRIVE, 26, 0, ST_OK, 64'd0, "arrival that releases a barrier written at limit - 1");
    obj_config_case(27, MODE_BARRIER, 32'hffff_fffe, 32'hffff_ffff, 0, 0, "barrier count 2^32-2, limit 2^32-1");
    obj_expect(OP_OBJ_ARRIVE, 27, 0, ST_OK, 64'd0, "arrival that releases at a limit of 2^32-1");
    obj_expect_state(27, MODE_BARRIER, 1, 0, 0, 32'hffff_ffff, 0, "barrier after its release at 2^32-1");

    // Refused writes to a barrier with an arrival parked
    obj_park(OP_OBJ_ARRIVE, 26, 0, source, tag, "arrival of the next generation");
    sources.push_back(source);
    tags.push_back(tag);
    obj_config_case(26, MODE_BARRIER, 4, 4, 9, 1, "barrier count at the limit");
    obj_config_case(26, MODE_BARRIER, 5, 4, 9, 1, "barrier count one past the limit");
    obj_config_case(26, MODE_BARRIER, 0, 0, 9, 1, "barrier without a limit");
    obj_config_case(26, MODE_BARRIER, 32'hffff_ffff, 32'hffff_ffff, 9, 1, "barrier count and limit 2^32-1");
    obj_config_case(26, MODE_FLAG, 2, 0, 9, 1, "flag count 2 over a barrier");
    obj_config_case(26, MODE_CREDIT, 5, 4, 9, 1, "credit count one past the limit over a barrier");
    obj_config_case(26, MODE_CREDIT, 0, 0, 9, 1, "credit without a limit over a barrier");
    obj_expect_parked(source, tag, "arrival after the refused writes");
    obj_expect_state(26, MODE_BARRIER, 1, 1, 1, 4, 0, "barrier after the refused writes");

    // The barrier still counts to its own limit
    for (int i = 0; i < 2; i++) begin
      obj_park(OP_OBJ_ARRIVE, 26, 0, source, tag, "arrival after the refused writes");
      sources.push_back(source);
      tags.push_back(tag);
    end
    obj_expect(OP_OBJ_ARRIVE, 26, 0, ST_OK, 64'd1, "fourth arrival releases the second generation");
    obj_expect_wakes(sources, tags, ST_OK, 64'd1, "arrivals of the second generation");
    obj_expect_state(26, MODE_BARRIER, 0, 0, 0, 4, 0, "barrier after the second release");

    // Flag written set, then refused writes with a WAIT parked
    obj_config_case(28, MODE_FLAG, 1, 0, 0, 0, "flag count 1");
    obj_expect(OP_OBJ_WAIT, 28, 0, ST_OK, 64'd1, "WAIT on a flag written set");
    obj_expect(OP_OBJ_CLEAR, 28, 0, ST_OK, 64'd1, "CLEAR of the flag written set");
    obj_park(OP_OBJ_WAIT, 28, 0, source, tag, "WAIT on the cleared flag");
    obj_config_case(28, MODE_FLAG, 2, 0, 5, 1, "flag count 2");
    obj_config_case(28, MODE_FLAG, 32'hffff_ffff, 32'hffff_ffff, 5, 1, "flag count 2^32-1");
    obj_config_case(28, MODE_BARRIER, 3, 3, 5, 1, "barrier count at the limit over a flag");
    obj_expect_parked(source, tag, "WAIT after the refused writes");
    obj_expect_state(28, MODE_FLAG, 0, 1, 0, 0, 0, "flag after the refused writes");
    obj_expect(OP_OBJ_SET, 28, 0, ST_OK, 64'd0, "SET after the refused writes");
    expect_answer(source, tag, ST_OK, '0, "WAIT woken by the SET");
    obj_config_case(29, MODE_FLAG, 0, 32'hffff_ffff, 0, 0, "flag count 0 with any limit");
    obj_expect(OP_OBJ_READ, 29, 0, ST_OK, obj_read_value(MODE_FLAG, 0, 0, 0), "READ of a flag written clear");

    // Credit at its limit, then one past it
    obj_config_case(30, MODE_CREDIT, 4, 4, 0, 0, "credit count at the limit");
    obj_expect(OP_OBJ_TAKE, 30, 3, ST_OK, 64'd4, "TAKE 3 of a credit written full");
    obj_config_case(30, MODE_CREDIT, 5, 4, 2, 1, "credit count one past the limit");
    obj_config_case(30, MODE_CREDIT, 0, 0, 2, 1, "credit without a limit");
    obj_config_case(30, MODE_BARRIER, 4, 4, 2, 1, "barrier count at the limit over a credit");
    obj_expect_state(30, MODE_CREDIT, 0, 0, 1, 4, 0, "credit after the refused writes");
    obj_expect(OP_OBJ_POST, 30, 3, ST_OK, 64'd1, "POST up to the limit after the refused writes");
    obj_next_key(source, tag);
    obj_send(OP_OBJ_POST, 30, 1, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, "POST past the limit after the refused writes");

    // Only the POST past the limit was logged, no refused write and no reconfiguration
    expect_error_log(ERR_OBJ_LIMIT, source, tag, obj_addr(30), 1, "POST after the refused writes");
    obj_check_error_count("after the refused writes");
    wait_quiet();
  endtask

  // PARITY_INJECT armed before a post of 4 to four parked takes of 1: the post writes the bad
  // record, its own pass grants the first take and the first continuation pass meets the error
  task automatic test_obj_parity_continuation();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t post_source;
    tag_t post_tag;
    tb_req_t req;
    dma_burst b;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    int unsigned index;
    obj_start();
    env.spread_sources = 0;

    // In the last two rounds the second take does not fit after the post, and the pass that
    // follows the first grant still runs and meets the bad record
    for (int round = 0; round < 6; round++) begin
      bit doorbell = round % 2 != 0;
      bit short_post = round >= 4;
      int unsigned post_amount = short_post ? 1 : 4;
      index = 44 + round;
      obj_config(index, MODE_CREDIT, 0, 8);

      // Four takes, one core each, parked in a known order
      sources.delete();
      tags.delete();
      for (int core = 0; core < 4; core++) begin
        if (!env.pick_tag(core, source, tag)) env.error("no free tag for a take");
        req = make_req(OP_OBJ_TAKE, SIZE_64, obj_addr(index),
                       {$urandom, (short_post && core == 1) ? 32'd4 : 32'd1}, source, tag);
        req.requester = core;
        answers.delete(int'({source, tag}));
        env.push_request(core, req);
        wait_cycles(30);
        obj_expect_parked(source, tag, "TAKE of 0");
        sources.push_back(source);
        tags.push_back(tag);
      end
      obj_clear_errors();
      csr_write(RegEccInject, 32'h1);
      env.model.obj_arm_parity(index);

      // The post from a fifth core, or one doorbell beat
      if (!doorbell) begin
        if (!env.pick_tag(4, post_source, post_tag)) env.error("no free tag for the post");
        req = make_req(OP_OBJ_POST, SIZE_64, obj_addr(index), {$urandom, 32'(post_amount)}, post_source,
                       post_tag);
        req.requester = 4;
        answers.delete(int'({post_source, post_tag}));
        env.push_request(4, req);
        expect_answer(post_source, post_tag, ST_OK, 64'd0, "POST whose write carries bad parity");
      end else begin
        data.delete();
        strb.delete();
        data.push_back({$urandom, 32'(post_amount)});
        strb.push_back('1);
        b = u_axi.write_burst(round, 4'(round), obj_addr(index), 3'd3, AXI_BURST_INCR, data, strb);
        u_axi.wait_done(b);
        if (!b.done) env.error("doorbell post: no B");
        else if (b.resp != AXI_RESP_OKAY)
          env.error($sformatf("doorbell post whose write carries bad parity: B %s, expected OKAY",
                              b.resp.name()));
      end
      expect_answer(sources[0], tags[0], ST_OK, '0, "first TAKE, granted in the post's own pass");
      for (int i = 1; i < 4; i++)
        expect_answer(sources[i], tags[i], ST_ERROR, '0, "TAKE left when the continuation met bad parity");
      csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the post's write)");
      expect_error_log(ERR_ECC, '0, '0, obj_addr(index), 1, "parity error met by a continuation pass");

      // The object is off and its off record reads back clean
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, "object after the continuation met bad parity");
      csr_expect(RegErrCount, 32'd1, 32'hffff, "(OBJ_CMD READ of the off record)");
      obj_expect(OP_OBJ_POST, index, 1, ST_ERROR, '0, "POST to the object turned off");
      obj_check_error_count("after the continuation met bad parity");
    end
    wait_quiet();
  endtask

  // A take parked by one core with its own tag, for tests that need the order of parking
  task automatic obj_park_from(int core, int unsigned index, count_t amount, output source_t source,
                               output tag_t tag, input string what);
    tb_req_t req;
    if (!env.pick_tag(core, source, tag)) env.error($sformatf("%s: no free tag on core %0d", what, core));
    req = make_req(OP_OBJ_TAKE, SIZE_64, obj_addr(index), {$urandom, amount}, source, tag);
    req.requester = core;
    answers.delete(int'({source, tag}));
    env.push_request(core, req);
    wait_cycles(30);
    obj_expect_parked(source, tag, what);
  endtask

  // One post past the limit from the last core or from one doorbell beat, answered ERROR or
  // SLVERR. Returns the key of a core post.
  task automatic obj_refused_post(bit doorbell, int unsigned index, count_t amount, int channel,
                                  output source_t source, output tag_t tag, input string what);
    tb_req_t req;
    dma_burst b;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    source = '0;
    tag = '0;
    if (!doorbell) begin
      if (!env.pick_tag(NumCores - 1, source, tag)) env.error($sformatf("%s: no free tag", what));
      req = make_req(OP_OBJ_POST, SIZE_64, obj_addr(index), {$urandom, amount}, source, tag);
      req.requester = NumCores - 1;
      answers.delete(int'({source, tag}));
      env.push_request(NumCores - 1, req);
      expect_answer(source, tag, ST_ERROR, '0, what);
      return;
    end
    data.push_back({$urandom, amount});
    strb.push_back('1);
    b = u_axi.write_burst(channel, axi_id_t'(channel), obj_addr(index), 3'd3, AXI_BURST_INCR, data, strb);
    u_axi.wait_done(b);
    if (!b.done) env.error($sformatf("%s: no B", what));
    else if (b.resp != AXI_RESP_SLVERR)
      env.error($sformatf("%s: B %s, expected SLVERR", what, b.resp.name()));
  endtask

  // A post past the limit is followed by a continuation pass when two or more takes are
  // parked. Without PARITY_INJECT the pass changes nothing. With it the pass reads the bad
  // record the refused post wrote, logs ERR_ECC and flushes every take. With a single
  // take no pass runs, and the next operation meets the bad record instead.
  task automatic test_obj_parity_failed_post();
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    source_t post_source;
    tag_t post_tag;
    int unsigned model_errors;
    int unsigned index;
    obj_start();
    env.spread_sources = 0;

    for (int round = 0; round < 10; round++) begin
      bit doorbell = round % 2 != 0;
      int unsigned parked = round < 2 ? 1 : 2 + $urandom_range(4);
      count_t limit = 4 + $urandom_range(12);
      count_t start = $urandom_range(2);
      count_t head = start + 1 + $urandom_range(limit - start - 1);
      count_t amount = limit - start + 1 + $urandom_range(round % 3 == 0 ? 1000 : 3);
      err_code_e first_code = doorbell ? ERR_DOORBELL : ERR_OBJ_LIMIT;
      string what = $sformatf("round %0d (%0d parked, count %0d limit %0d, post of %0d)", round,
                              parked, start, limit, amount);
      if (doorbell) what = {what, " by doorbell"};
      index = 50 + round;
      $display("%s", what);
      obj_config(index, MODE_CREDIT, start, limit);

      // Takes in a known order, the head short of the count
      sources.delete();
      tags.delete();
      for (int core = 0; core < int'(parked); core++) begin
        obj_park_from(core, index, core == 0 ? head : 1 + $urandom_range(limit - 1), source, tag,
                      $sformatf("%s: TAKE %0d", what, core));
        sources.push_back(source);
        tags.push_back(tag);
      end

      // Refused post without parity: the pass finds nothing to do
      obj_clear_errors();
      obj_refused_post(doorbell, index, amount, round, post_source, post_tag,
                       $sformatf("%s: post past the limit", what));
      wait_cycles(30);
      foreach (sources[i])
        obj_expect_parked(sources[i], tags[i], $sformatf("%s: TAKE %0d after the refused post", what, i));
      obj_expect_state(index, MODE_CREDIT, 0, 1, start, limit, 0,
                       $sformatf("%s: object after the refused post", what));
      expect_error_log(first_code, post_source, post_tag, obj_addr(index), 1,
                       $sformatf("%s: refused post", what));

      // The same post with PARITY_INJECT armed
      obj_clear_errors();
      model_errors = env.model.error_total;
      csr_write(RegEccInject, 32'h1);
      env.model.obj_arm_parity(index);
      obj_refused_post(doorbell, index, amount, round, post_source, post_tag,
                       $sformatf("%s: post past the limit writing bad parity", what));
      csr_expect(RegEccInject, 32'h0, 32'h1,
                 $sformatf("%s: PARITY_INJECT after the refused post", what));

      if (parked >= 2) begin
        foreach (sources[i])
          expect_answer(sources[i], tags[i], ST_ERROR, '0,
                        $sformatf("%s: TAKE %0d flushed by the pass that met bad parity", what, i));
        wait_quiet();
        expect_error_log(first_code, post_source, post_tag, obj_addr(index), 2,
                         $sformatf("%s: refused post, then ERR_ECC of the pass", what));
        env.model.obj_settle();
        if (env.model.errors_logged.size() == 0 || env.model.errors_logged[$].code != ERR_ECC ||
            env.model.errors_logged[$].source != '0 || env.model.errors_logged[$].tag != '0)
          env.error($sformatf("%s: the model did not log ERR_ECC of the pass last", what));
      end else begin
        // No pass: the take stays, and a READ meets the bad record with its own key
        wait_cycles(30);
        obj_expect_parked(sources[0], tags[0],
                          $sformatf("%s: single TAKE after the refused post", what));
        expect_error_log(first_code, post_source, post_tag, obj_addr(index), 1,
                         $sformatf("%s: refused post without a pass", what));
        csr_write(RegErrInfo, 32'h1);
        obj_next_key(source, tag);
        obj_send(OP_OBJ_READ, index, 0, source, tag);
        expect_answer(source, tag, ST_ERROR, '0, $sformatf("%s: READ meeting the bad record", what));
        expect_answer(sources[0], tags[0], ST_ERROR, '0, $sformatf("%s: TAKE flushed by the READ", what));
        wait_quiet();
        expect_error_log(ERR_ECC, source, tag, obj_addr(index), 2,
                         $sformatf("%s: READ meeting the bad record", what));
      end
      if (env.model.error_total - model_errors != (doorbell ? 1 : 2))
        env.error($sformatf("%s: the model logged %0d errors, expected %0d", what,
                            env.model.error_total - model_errors, doorbell ? 1 : 2));

      // The object is off, its record clean
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0,
                       $sformatf("%s: object after the parity error", what));
      csr_expect(RegErrCount, 32'd2, 32'hffff,
                 $sformatf("%s: (OBJ_CMD READ of the off record)", what));
      obj_expect(OP_OBJ_POST, index, 1, ST_ERROR, '0,
                 $sformatf("%s: POST to the object turned off", what));
    end
    wait_quiet();
  endtask

  // Doorbell run for the lost follow-up pass: one burst posts 1 to each of the three objects
  // below X and then past the limit of X, and a second burst may post 1 to the first of them.
  // A core READ of that first object is sent read_at cycles after the bursts are queued, and
  // PARITY_INJECT is armed arm_at cycles after them (never when negative).
  localparam int unsigned ChainObject = 24;
  localparam int unsigned ChainFirst = ChainObject - 3;

  typedef struct {
    count_t read_count;
    bit read_done;
    longint unsigned read_cycle;
    bit inject_left;
  } chain_result_t;

  task automatic chain_setup(count_t start, count_t limit);
    for (int unsigned i = ChainFirst; i < ChainObject; i++) dma_configure(i, MODE_CREDIT, '0, 32'd1000);
    dma_configure(ChainObject, MODE_CREDIT, start, limit, 0);
  endtask

  task automatic chain_run(count_t amount, int read_at, int arm_at, bit with_after,
                           axi_resp_e run_resp, output chain_result_t result);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    logic [31:0] inject;
    dma_burst run;
    dma_burst after;
    source_t source;
    tag_t tag;
    core_rsp_t rsp;

    for (int i = 0; i < 4; i++) begin
      data.push_back({$urandom, i == 3 ? amount : 32'd1});
      strb.push_back('1);
    end
    obj_next_key(source, tag);
    run = u_axi.write_burst(1, 4'd1, dma_addr(ChainFirst), 3'd3, AXI_BURST_INCR, data, strb);
    if (with_after) after = dma_post(2, ChainFirst, 32'd1);
    fork
      if (read_at >= 0) begin
        wait_cycles(read_at);
        obj_send(OP_OBJ_READ, ChainFirst, 0, source, tag);
      end
      if (arm_at >= 0) begin
        wait_cycles(arm_at);
        csr_write(RegEccInject, 32'h1);
      end
    join
    dma_expect_b(run, run_resp, "run ending in the post to X");
    if (with_after) dma_expect_b(after, AXI_RESP_OKAY, "post after the run");
    result.read_done = 0;
    result.read_count = '0;
    result.read_cycle = 0;
    if (read_at >= 0) begin
      for (int n = 0; n < 2000 && !answered(source, tag); n++) @(posedge clk);
      if (answered(source, tag)) result.read_cycle = answers[int'({source, tag})].cycle;
      wait_answer(source, tag, rsp, 2000);
      result.read_done = rsp.status == ST_OK;
      result.read_count = rsp.data[31:0];
    end

    // An arm that nothing took is withdrawn, so no later record gets it
    csr_read(RegEccInject, inject);
    result.inject_left = inject[0];
    if (inject[0]) csr_write(RegEccInject, 32'h0);
  endtask

  // OBJ_CMD READ kept out of the model. Only used on objects without waiters, where a good
  // record is written back unchanged, and a record with bad parity reads as off.
  task automatic chain_record_bad(int unsigned index, output bit bad);
    logic [31:0] mode;
    csr_write(RegObjIndex, 32'(index));
    csr_write(RegObjCmd, 32'd1);
    csr_read(RegObjMode, mode);
    bad = mode[2:0] == MODE_OFF;
  endtask

  // A post to X that fails past the limit while two or more takes are parked and the amount
  // covers the head must be followed by a pass. With PARITY_INJECT armed for the refused
  // post's write, that pass meets the bad record, logs ERR_ECC with source and tag 0 and
  // flushes every take. In the streak rounds a core READ waits through the run, so after the
  // refused post, the fourth doorbell in a row, the READ is served before the pass.
  task automatic test_obj_parity_chain_lost();
    chain_result_t result;
    int read_at = -1;
    int arm_at = -1;
    bit bad;
    bit any_bad;
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    core_rsp_t rsp_unused;
    int unsigned model_errors;
    count_t amounts[] = '{32'd7, 32'hffff_fffe};
    obj_start();
    env.spread_sources = 0;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    u_axi.b_ready_pct = 100;

    // The READ must reach the engine inside the run: it then sees the first post of the run
    // and not the one after it, which only the limit of four doorbells in a row allows
    for (int at = 0; at < 24 && read_at < 0; at++) begin
      chain_setup(32'd2, 32'd8);
      chain_run(32'd7, at, -1, 1, AXI_RESP_SLVERR, result);
      if (result.read_done && result.read_count == 32'd1) read_at = at;
      wait_quiet();
    end
    if (read_at < 0) begin
      env.error("no send time put the core READ between the run and the post after it");
      return;
    end

    // The arm time at which the refused post writes the first record after the arm, found
    // without takes, so that no pass is due. The READ is served after the refused post, so
    // the run alone sets that time.
    for (int at = 0; at < 40 && arm_at < 0; at++) begin
      chain_setup(32'd2, 32'd8);
      chain_run(32'd7, -1, at, 0, AXI_RESP_SLVERR, result);
      any_bad = 0;
      for (int unsigned i = ChainFirst; i <= ChainObject; i++) begin
        chain_record_bad(i, bad);
        if (bad && i == ChainObject) arm_at = at;
        any_bad |= bad;
      end
      if (result.inject_left && any_bad) env.error("PARITY_INJECT still armed after a bad record");
      wait_quiet();
    end
    if (arm_at < 0) begin
      env.error("no arm time gave the refused post the bad record");
      return;
    end
    $display("core READ sent at %0d, PARITY_INJECT armed at %0d cycles after the bursts", read_at,
             arm_at);
    obj_clear_errors();

    // Rounds 8 to 11 post enough for the head only, so the pass that follows the grant finds
    // the next take short
    for (int round = 0; round < 12; round++) begin
      bit granted = round >= 8;
      bit streak = round < 4 || round == 8 || round == 9;
      int unsigned parked = 2 + round % 2;
      count_t amount = granted ? 32'd3 : amounts[(round / 2) % 2];
      longint unsigned first_error = 0;
      string what = $sformatf("round %0d (%0d takes, post of %0d%s)", round, parked, amount,
                              streak ? ", core READ waiting" : "");
      $display("%s", what);
      chain_setup(32'd2, 32'd8);
      sources.delete();
      tags.delete();
      for (int core = 0; core < int'(parked); core++) begin
        obj_park_from(core, ChainObject, core == 0 ? 32'd5 : granted ? 32'd4 : 32'd1, source, tag,
                      $sformatf("%s: TAKE %0d", what, core));
        sources.push_back(source);
        tags.push_back(tag);
      end
      obj_clear_errors();
      model_errors = env.model.error_total;
      env.model.obj_arm_parity(ChainObject);
      chain_run(amount, streak ? read_at : -1, arm_at, 1, granted ? AXI_RESP_OKAY : AXI_RESP_SLVERR,
                result);

      // Expected by the rule, whatever the slot of the pass
      foreach (sources[i]) begin
        bit flushed = !granted || i > 0;
        for (int n = 0; n < 2000 && !answered(sources[i], tags[i]); n++) @(posedge clk);
        if (!answered(sources[i], tags[i])) begin
          env.error($sformatf("%s: TAKE %0d still parked, expected %s", what, i,
                              flushed ? "ERROR from the pass that meets the bad record" : "its grant"));
          continue;
        end
        if (flushed && first_error == 0) first_error = answers[int'({sources[i], tags[i]})].cycle;
        expect_answer(sources[i], tags[i], flushed ? ST_ERROR : ST_OK, '0,
                      $sformatf("%s: TAKE %0d %s", what, i, flushed ? "flushed by the pass" : "granted by the post"));
      end
      if (granted)
        expect_error_log(ERR_ECC, '0, '0, dma_addr(ChainObject), 1,
                         $sformatf("%s: ERR_ECC of the pass", what));
      else
        expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(ChainObject), 2,
                         $sformatf("%s: refused post, then ERR_ECC of the pass", what));
      if (result.inject_left) env.error($sformatf("%s: PARITY_INJECT was not taken", what));

      // The stimulus reached the case: only X has the bad record, and the READ went between
      for (int unsigned i = ChainFirst; i < ChainObject; i++) begin
        chain_record_bad(i, bad);
        if (bad) env.error($sformatf("%s: object %0d took the bad record instead of X", what, i));
      end
      if (streak && (!result.read_done || result.read_count != 32'd1))
        env.error($sformatf("%s: core READ saw count %0d, so it was not served inside the run",
                            what, result.read_count));

      // Served after four doorbells in a row, the READ goes ahead of the pass
      if (streak && first_error != 0 && result.read_cycle > first_error)
        env.error($sformatf("%s: core READ answered at cycle %0d, after the pass flushed a take at %0d",
                            what, result.read_cycle, first_error));
      if (streak) env.hit("obj_chain_streak");

      // Anything still parked is answered before the next round
      wait_cycles(50);
      if (!requests_done()) begin
        obj_next_key(source, tag);
        obj_send(OP_OBJ_READ, ChainObject, 0, source, tag);
        wait_answer(source, tag, rsp_unused, 2000);
      end
      env.model.obj_settle();
      if (env.model.error_total - model_errors != 1)
        env.error($sformatf("%s: the model logged %0d object errors, expected the ERR_ECC of the pass",
                            what, env.model.error_total - model_errors));
      obj_expect_state(ChainObject, MODE_OFF, 0, 0, 0, 0, 0, $sformatf("%s: X after the pass", what));
      obj_clear_errors();
    end
    require_cover("obj_chain_streak", 6);
    dma_wait_idle();
    wait_quiet();
  endtask

  // A string compare in a wait trips the C++ that Verilator writes, so the name becomes an index
  int obj_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (obj_test_names[i]) if (obj_test_names[i] == selected_name) obj_selected = i;
  end

  initial begin
    wait (obj_selected == 0);
    test_obj_ops_credit();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 1);
    test_obj_ops_flag();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 2);
    test_obj_ops_barrier();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 3);
    test_obj_errors();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 4);
    test_obj_dr8_amount();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 5);
    test_obj_dr4_single_pop();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 6);
    test_obj_back_to_back_posts();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 7);
    test_obj_fifo_no_pass();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 8);
    test_obj_post_continuation();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 9);
    test_obj_pool_full();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 10);
    test_obj_reconfigure_parked();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 11);
    test_obj_parity_parked();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 12);
    test_obj_threshold_irq();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 13);
    test_obj_random();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 14);
    test_obj_reset_sweep();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 15);
    test_obj_first_cycle();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 16);
    test_obj_reset_mid_traffic();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 17);
    test_obj_wake_latency();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 18);
    test_obj_barrier_fast_core();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 19);
    test_obj_random_pool();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 20);
    test_obj_cmd_refused();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 21);
    test_obj_parity_continuation();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 22);
    test_obj_parity_failed_post();
    test_done = 1;
  end

  initial begin
    wait (obj_selected == 23);
    test_obj_parity_chain_lost();
    test_done = 1;
  end
