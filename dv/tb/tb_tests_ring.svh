// Ring object scenarios and measurements

  string ring_test_names[] = '{
    "ring_frame",
    "perf_ring_rate",
    "ring_wake_latency"
  };

  int ring_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (ring_test_names[i]) if (ring_test_names[i] == selected_name) ring_selected = i;
  end

  // READ value of a ring: head, mode bit 2 and the count
  function automatic data_t ring_read_value(ring_idx_t head, count_t count, bit waiters = 0);
    return {head, 10'h0, 1'b1, 1'b0, waiters, 2'b00, 1'b0, count};
  endfunction

  function automatic ring_idx_t ring_index_after(ring_idx_t head, longint unsigned amount,
                                                 count_t size);
    return ring_idx_t'((longint'(head) + amount) % longint'(size));
  endfunction

  // Ring frame scenario

  // Two DMA channels fill each ring and the eight cores drain all of them. A channel writes
  // its slots before it rings the doorbell, so every slot carries the serial number of its
  // fill, and a consumer checks that the slots it is granted hold consecutive fills that
  // nobody has taken yet. Only one channel of a ring posts at a time, because the doorbell
  // beats of two channels may reach the engine in either order.
  parameter int unsigned RingFrameRings = 8;
  parameter int unsigned RingFrameFirst = 40;
  parameter int unsigned RingFrameSmall = 4;
  parameter int unsigned RingFrameOtherLaps = 160;
  parameter int unsigned RingFrameBigPost = 48;
  parameter int unsigned RingFrameBigTake = 64;

  typedef enum int {
    SLOT_FREE,
    SLOT_FILLED,
    SLOT_HELD
  } ring_slot_e;

  int unsigned ring_frame_size[RingFrameRings] = '{4, 4, 4, 4, 1, 3, 5, RingMaxSize};
  ring_idx_t ring_frame_head[RingFrameRings];
  count_t ring_frame_count[RingFrameRings];
  count_t ring_frame_threshold[RingFrameRings];
  int unsigned ring_frame_quota[RingFrameRings];
  int unsigned ring_frame_posted[RingFrameRings];
  int unsigned ring_frame_claimable[RingFrameRings];
  int unsigned ring_frame_taken[RingFrameRings];
  int unsigned ring_frame_serial[RingFrameRings];
  ring_idx_t ring_frame_fill[RingFrameRings];
  bit ring_frame_lock[RingFrameRings];
  int unsigned ring_frame_stamp[RingFrameRings][$];
  ring_slot_e ring_frame_state[RingFrameRings][$];
  int unsigned ring_frame_stage_max;
  int unsigned ring_frame_refused_beats;
  bit ring_frame_running;

  function automatic int unsigned ring_frame_object(int unsigned ring);
    return RingFrameFirst + ring;
  endfunction

  function automatic bit ring_frame_open();
    foreach (ring_frame_claimable[r]) if (ring_frame_claimable[r] != 0) return 1;
    return 0;
  endfunction

  task automatic ring_frame_setup(int unsigned small_laps);
    int unsigned size;
    for (int r = 0; r < RingFrameRings; r++) begin
      size = ring_frame_size[r];
      if (size == RingMaxSize) begin
        ring_frame_head[r] = ring_idx_t'(size - 1 - $urandom_range(120));
        ring_frame_count[r] = $urandom_range(40);
        ring_frame_threshold[r] = 60 + $urandom_range(100);
        ring_frame_quota[r] = 2000 + $urandom_range(500);
      end else begin
        ring_frame_head[r] = ring_idx_t'($urandom_range(size - 1));
        ring_frame_count[r] = $urandom_range(size);
        ring_frame_threshold[r] = $urandom_range(size);
        ring_frame_quota[r] = size == RingFrameSmall ? small_laps * size : RingFrameOtherLaps * size;
      end
      ring_frame_posted[r] = 0;
      ring_frame_taken[r] = 0;
      ring_frame_claimable[r] = ring_frame_count[r] + ring_frame_quota[r];
      ring_frame_serial[r] = ring_frame_count[r];
      ring_frame_fill[r] = ring_index_after(ring_frame_head[r], ring_frame_count[r], size);
      ring_frame_lock[r] = 0;

      // Slots filled by the configuration carry the first serial numbers
      ring_frame_stamp[r].delete();
      ring_frame_state[r].delete();
      for (int unsigned i = 0; i < size; i++) begin
        ring_frame_stamp[r].push_back(0);
        ring_frame_state[r].push_back(SLOT_FREE);
      end
      for (int unsigned i = 0; i < ring_frame_count[r]; i++) begin
        int unsigned slot = ring_index_after(ring_frame_head[r], i, size);
        ring_frame_stamp[r][slot] = i;
        ring_frame_state[r][slot] = SLOT_FILLED;
      end

      obj_config(ring_frame_object(r), MODE_RING, ring_frame_count[r], size, ring_frame_threshold[r],
                 ring_frame_head[r]);
      $display("ring %0d (object %0d): %0d slots, head %0d, count %0d, threshold %0d, %0d posts to come", r,
               ring_frame_object(r), size, ring_frame_head[r], ring_frame_count[r],
               ring_frame_threshold[r], ring_frame_quota[r]);
    end
  endtask

  // A READ of a ring must show ring mode, a head inside the ring and a count that fits
  function automatic void ring_frame_check_read(int unsigned ring, data_t data, string what);
    if (data[37] !== 1'b1 || data[34:33] !== 2'b00 || data[47:38] !== '0 || data[32] !== 1'b0 ||
        data[36] !== 1'b0 || data[31:0] > ring_frame_size[ring] ||
        longint'(data[63:48]) >= longint'(ring_frame_size[ring]))
      env.error($sformatf("%s of ring %0d: %016h is not the state of a ring of %0d slots", what, ring,
                          data, ring_frame_size[ring]));
  endfunction

  // One doorbell write of amount slots, in one beat or a FIXED pair, with 8- or 4-byte beats
  function automatic dma_burst ring_frame_post(int channel, int unsigned index, int unsigned amount);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned first;
    if (amount >= 2 && $urandom_range(4) == 0) begin
      first = 1 + $urandom_range(amount - 2);
      data.push_back({$urandom, 32'(first)});
      data.push_back({$urandom, 32'(amount - first)});
      strobes.push_back('1);
      strobes.push_back('1);
      env.hit("ring_frame_post_pair");
      return u_axi.write_burst(channel, dma_id(channel), dma_addr(index), 3'd3, AXI_BURST_FIXED, data,
                               strobes);
    end
    if ($urandom_range(5) == 0) begin
      data.push_back({$urandom, 32'(amount)});
      strobes.push_back(u_axi.lanes(dma_addr(index), 3'd2));
      env.hit("ring_frame_post_narrow");
      return u_axi.write_burst(channel, dma_id(channel), dma_addr(index), 3'd2, AXI_BURST_INCR, data,
                               strobes);
    end
    return dma_post(channel, index, amount);
  endfunction

  // A channel fills free slots at its ring's tail and rings the doorbell for them
  task automatic ring_frame_channel(int channel, int epoch);
    int unsigned ring = channel / 2;
    int unsigned index = ring_frame_object(ring);
    int unsigned size = ring_frame_size[ring];
    int unsigned cap = size == RingMaxSize ? RingFrameBigPost : size;
    int unsigned free;
    int unsigned amount;
    int unsigned slot;
    dma_burst b;
    while (ring_frame_posted[ring] < ring_frame_quota[ring] && epoch == dma_epoch) begin
      dma_pause(1 + $urandom_range(12), epoch);
      if (ring_frame_lock[ring]) continue;
      ring_frame_lock[ring] = 1;

      // Look at the ring first now and then
      if ($urandom_range(5) == 0) begin
        b = dma_read(channel, index);
        dma_wait_burst(b, epoch);
        if (b.done && b.rresp[0] == AXI_RESP_OKAY) ring_frame_check_read(ring, b.rdata[0], "doorbell read");
        else if (b.done) env.error($sformatf("doorbell read of ring %0d: %s", ring, b.rresp[0].name()));
      end

      // A post of more than the whole ring must fail and change nothing
      if (size < RingMaxSize && $urandom_range(60) == 0) begin
        b = dma_post(channel, index, size + 1);
        dma_wait_burst(b, epoch);
        if (b.done && b.resp != AXI_RESP_SLVERR)
          env.error($sformatf("doorbell post of %0d on ring %0d of %0d slots: %s", size + 1, ring, size,
                              b.resp.name()));
        ring_frame_refused_beats++;
        env.hit("ring_frame_post_past_size");
      end

      free = 0;
      while (free < cap &&
             ring_frame_state[ring][ring_index_after(ring_frame_fill[ring], free, size)] == SLOT_FREE)
        free++;
      if (free > ring_frame_quota[ring] - ring_frame_posted[ring])
        free = ring_frame_quota[ring] - ring_frame_posted[ring];
      if (free == 0) begin
        env.hit("ring_frame_full");
        ring_frame_lock[ring] = 0;
        continue;
      end
      amount = $urandom_range(2) == 0 ? free : 1 + $urandom_range(free - 1);

      for (int unsigned i = 0; i < amount; i++) begin
        slot = ring_index_after(ring_frame_fill[ring], i, size);
        ring_frame_stamp[ring][slot] = ring_frame_serial[ring]++;
        ring_frame_state[ring][slot] = SLOT_FILLED;
      end
      ring_frame_fill[ring] = ring_index_after(ring_frame_fill[ring], amount, size);
      ring_frame_posted[ring] += amount;
      b = ring_frame_post(channel, index, amount);
      dma_wait_burst(b, epoch);
      if (b.done && b.resp != AXI_RESP_OKAY)
        env.error($sformatf("doorbell post of %0d on ring %0d with %0d free slots: %s", amount, ring, free,
                            b.resp.name()));
      ring_frame_lock[ring] = 0;
    end
    dma_live--;
  endtask

  // The slots of a grant must hold consecutive fills that nobody holds
  function automatic void ring_frame_grant(int core, int unsigned ring, int unsigned amount, data_t data);
    int unsigned size = ring_frame_size[ring];
    int unsigned start = data[63:48];
    int unsigned slot;
    if (start >= size || data[47:32] != '0) begin
      env.error($sformatf("core %0d granted %0d slots of ring %0d with data %016h", core, amount, ring,
                          data));
      return;
    end
    for (int unsigned i = 0; i < amount; i++) begin
      slot = ring_index_after(start, i, size);
      if (ring_frame_state[ring][slot] != SLOT_FILLED)
        env.error($sformatf("core %0d granted slot %0d of ring %0d, which is %s", core, slot, ring,
                            ring_frame_state[ring][slot] == SLOT_FREE ? "not filled" :
                            "held by another grant"));
      else if (ring_frame_stamp[ring][slot] != ring_frame_stamp[ring][start] + i)
        env.error($sformatf("core %0d granted slots %0d to %0d of ring %0d, which hold fills %0d and %0d",
                            core, start, ring_index_after(start, amount - 1, size), ring,
                            ring_frame_stamp[ring][start], ring_frame_stamp[ring][slot]));
      ring_frame_state[ring][slot] = SLOT_HELD;
    end
    if (longint'(start) + amount > size)
      env.hit(size == RingMaxSize ? "ring_frame_big_wrap" : "ring_frame_grant_wraps");
    if (amount > 1) env.hit("ring_frame_multi_slot");
    ring_frame_taken[ring] += amount;
  endfunction

  function automatic void ring_frame_release(int unsigned ring, int unsigned start, int unsigned amount);
    for (int unsigned i = 0; i < amount; i++)
      ring_frame_state[ring][ring_index_after(start, i, ring_frame_size[ring])] = SLOT_FREE;
  endfunction

  // Operations that must be refused, none of which changes the ring
  task automatic ring_frame_refused(int core, int unsigned ring, inout tag_t tag, input int epoch);
    int unsigned size = ring_frame_size[ring];
    logic [4:0] opcode;
    count_t amount = '0;
    core_rsp_t rsp;
    bit alive;
    case ($urandom_range(4))
      0: opcode = OP_OBJ_TAKE;
      1: begin
        opcode = OP_OBJ_TAKE;
        amount = count_t'(size) + 1 + $urandom_range(3);
      end
      2: begin
        opcode = OP_OBJ_POST;
        amount = count_t'(size) + 1;
      end
      3: opcode = OP_OBJ_SET;
      default: opcode = OP_OBJ_ARRIVE;
    endcase
    dma_core_op(core, opcode, ring_frame_object(ring), amount, source_t'(core), tag, epoch, rsp, alive);
    if (alive && rsp.status != ST_ERROR)
      env.error($sformatf("core %0d %s of %0d on ring %0d: %s, expected ERROR", core, op_name(opcode), amount,
                          ring, rsp.status.name()));
    env.hit("ring_frame_refused");
  endtask

  // A core takes one or several slots of a ring, works on them and frees them
  task automatic ring_frame_core(int core, int epoch);
    tag_t tag = '0;
    int unsigned open[$];
    int unsigned ring;
    int unsigned size;
    int unsigned amount;
    int unsigned draw;
    logic [4:0] opcode;
    core_rsp_t rsp;
    bit alive;
    while (ring_frame_open() && epoch == dma_epoch) begin
      open.delete();
      foreach (ring_frame_claimable[r]) if (ring_frame_claimable[r] != 0) open.push_back(r);
      ring = open[$urandom_range(open.size() - 1)];
      size = ring_frame_size[ring];
      draw = $urandom_range(99);

      if (draw < 2) begin
        ring_frame_refused(core, ring, tag, epoch);
        continue;
      end
      if (draw < 6) begin
        dma_core_op(core, OP_OBJ_READ, ring_frame_object(ring), '0, source_t'(core), tag, epoch, rsp, alive);
        if (alive && rsp.status == ST_OK) ring_frame_check_read(ring, rsp.data, "core READ");
        else if (alive) env.error($sformatf("core READ of ring %0d: %s", ring, rsp.status.name()));
        continue;
      end

      draw = $urandom_range(99);
      if (size == RingMaxSize) amount = 1 + $urandom_range(draw < 50 ? 3 : RingFrameBigTake - 1);
      else amount = draw < 55 ? 1 : draw < 85 ? 1 + $urandom_range(size > 3 ? 2 : size - 1) : size;
      if (amount > ring_frame_claimable[ring]) amount = ring_frame_claimable[ring];
      opcode = $urandom_range(99) < 70 ? OP_OBJ_TAKE : OP_OBJ_TRY_TAKE;

      ring_frame_claimable[ring] -= amount;
      dma_core_op(core, opcode, ring_frame_object(ring), amount, source_t'(core), tag, epoch, rsp, alive);
      if (!alive) break;
      if (rsp.status == ST_FAIL && opcode == OP_OBJ_TRY_TAKE) begin
        ring_frame_claimable[ring] += amount;
        env.hit("ring_frame_try_take_fail");
        dma_pause($urandom_range(10), epoch);
        continue;
      end
      if (rsp.status != ST_OK) begin
        env.error($sformatf("core %0d %s of %0d on ring %0d: %s", core, op_name(opcode), amount, ring,
                            rsp.status.name()));
        break;
      end
      ring_frame_grant(core, ring, amount, rsp.data);
      dma_pause($urandom_range(ring_frame_stage_max), epoch);
      ring_frame_release(ring, rsp.data[63:48], amount);
    end
    dma_live--;
  endtask

  // OBJ_CMD READs of the rings while they run
  task automatic ring_frame_reader(int epoch);
    obj_state_t state;
    int unsigned ring;
    while (ring_frame_running && epoch == dma_epoch) begin
      dma_pause(200 + $urandom_range(600), epoch);
      if (!ring_frame_running) break;
      ring = $urandom_range(RingFrameRings - 1);
      obj_cmd_read(ring_frame_object(ring), state);
      if (state.mode != MODE_RING || state.limit != ring_frame_size[ring])
        env.error($sformatf("OBJ_CMD READ of ring %0d: mode %0d size %0d", ring, state.mode, state.limit));
      env.hit("ring_frame_cmd_read");
    end
    dma_live--;
  endtask

  // The doorbell side of the model cannot tell which beats on a ring fail, so the refused
  // beats are counted here. Every other beat must have been answered OKAY.
  task automatic ring_frame_check_errors();
    logic [31:0] count;
    int unsigned low;
    int unsigned high;
    env.model.obj_settle();
    low = env.model.error_total - obj_error_base + ring_frame_refused_beats;
    high = low + env.model.obj_errors_maybe - obj_error_maybe_base;
    csr_read(RegErrCount, count);
    if (count[15:0] < low || count[15:0] > high)
      env.error($sformatf("ERR_COUNT %0d after the ring frames, expected %0d to %0d", count[15:0], low,
                          high));
  endtask

  task automatic test_ring_frame();
    int unsigned small_laps = 1000;
    longint unsigned start;
    ring_idx_t head;
    dma_burst b;
    obj_start();
    env.rsp_ready_pct = 50 + $urandom_range(45);
    dma_backpressure(40, 95);
    ring_frame_stage_max = 4 + $urandom_range(30);
    $display("ring frame mix: responses %0d%%, B %0d%%, R %0d%%, W %0d%%, work up to %0d cycles",
             env.rsp_ready_pct, u_axi.b_ready_pct, u_axi.r_ready_pct, u_axi.w_valid_pct,
             ring_frame_stage_max);
    ring_frame_refused_beats = 0;
    ring_frame_setup(small_laps);

    ring_frame_running = 1;
    dma_live += 2 * RingFrameRings + NumCores + 1;
    for (int c = 0; c < 2 * RingFrameRings; c++) begin
      automatic int channel = c;
      fork
        ring_frame_channel(channel, dma_epoch);
      join_none
    end
    for (int i = 0; i < NumCores; i++) begin
      automatic int core = i;
      fork
        ring_frame_core(core, dma_epoch);
      join_none
    end
    fork
      ring_frame_reader(dma_epoch);
    join_none

    start = env.cycle;
    while (dma_live > 1 && env.cycle - start < 1_500_000) @(posedge clk);
    ring_frame_running = 0;
    while (dma_live > 0 && env.cycle - start < 1_500_000) @(posedge clk);
    if (dma_live > 0) begin
      env.error($sformatf("ring frame stuck after %0d cycles, %0d threads running", env.cycle - start,
                          dma_live));
      dma_epoch++;
    end
    dma_wait_idle();
    $display("ring frame ran %0d cycles", env.cycle - start);

    // Every ring drained, with its head where the posts have moved it
    for (int r = 0; r < RingFrameRings; r++) begin
      int unsigned size = ring_frame_size[r];
      int unsigned index = ring_frame_object(r);
      head = ring_index_after(ring_frame_head[r], ring_frame_count[r] + ring_frame_quota[r], size);
      if (ring_frame_taken[r] != ring_frame_count[r] + ring_frame_quota[r])
        env.error($sformatf("ring %0d: %0d slots taken, %0d filled", r, ring_frame_taken[r],
                            ring_frame_count[r] + ring_frame_quota[r]));
      foreach (ring_frame_state[r][slot])
        if (ring_frame_state[r][slot] != SLOT_FREE) env.error($sformatf("ring %0d: slot %0d left %s", r, slot,
                                                                        ring_frame_state[r][slot].name()));
      obj_expect_state(index, MODE_RING, 1'b0, 0, '0, size, ring_frame_threshold[r], "ring at the end", head,
                       head);
      if (env.model.ring_slots(index) != ring_frame_taken[r])
        env.error($sformatf("ring %0d: the model saw %0d slots handed out, the cores %0d", r,
                            env.model.ring_slots(index), ring_frame_taken[r]));
      if (size == RingFrameSmall && env.model.ring_laps(index) < small_laps)
        env.error($sformatf("ring %0d made %0d laps, the scenario needs %0d", r, env.model.ring_laps(index),
                            small_laps));
      $display("ring %0d of %0d slots: %0d slots handed out, %0d laps, head %0d", r, size,
               env.model.ring_slots(index), env.model.ring_laps(index), head);
    end
    $display("%0d takes were parked and woken", env.model.obj_wakes_ok);
    if (env.model.obj_wakes_ok == 0) env.error("no take was parked and woken");

    // One burst reads every ring back
    b = dma_read(0, ring_frame_object(0), RingFrameRings);
    u_axi.wait_done(b);
    for (int r = 0; r < RingFrameRings; r++) begin
      head = ring_index_after(ring_frame_head[r], ring_frame_count[r] + ring_frame_quota[r],
                              ring_frame_size[r]);
      if (b.done && (b.rresp[r] != AXI_RESP_OKAY || b.rdata[r] != ring_read_value(head, '0)))
        env.error($sformatf("doorbell read of ring %0d at the end: %s %016h, expected %016h", r,
                            b.rresp[r].name(), b.rdata[r], ring_read_value(head, '0)));
    end

    obj_check_thresh("after the ring frames");
    ring_frame_check_errors();
    require_cover("ring_frame_try_take_fail");
    require_cover("ring_frame_grant_wraps");
    require_cover("ring_frame_big_wrap");
    require_cover("ring_frame_multi_slot");
    require_cover("ring_frame_full");
    require_cover("ring_frame_post_past_size");
    require_cover("ring_frame_post_pair");
    require_cover("ring_frame_post_narrow");
    require_cover("ring_frame_refused");
    require_cover("ring_frame_cmd_read");
    require_cover("response_backpressure");
    flush_and_check();
  endtask

  // Operation rate on one ring

  // Eight cores post and take the same amounts on a ring kept half full, so nothing parks and
  // every answer is OK. The interval is taken between the 10th and 90th percent of the OK
  // responses, as for the hot counter.
  parameter int unsigned RingRateObject = 48;
  parameter int unsigned RingRateOpen = 8;

  int unsigned ring_rate_open[NumCores];
  int ring_rate_owner[int unsigned];
  longint unsigned ring_rate_taken;
  bit ring_rate_collecting;
  int unsigned ring_rate_running;

  task automatic ring_rate_core(int core, int unsigned operations);
    source_t source = source_t'(core);
    tag_t tag = '0;
    count_t amount = '0;
    tb_req_t req;
    for (int unsigned k = 0; k < operations; k++) begin
      while (ring_rate_open[core] >= RingRateOpen) @(posedge clk);
      if (k % 2 == 0) amount = count_t'(1 + $urandom_range(3));
      req = make_req(k % 2 == 0 ? OP_OBJ_POST : OP_OBJ_TAKE, SIZE_64, obj_addr(RingRateObject),
                     {$urandom, amount}, source, tag);
      req.requester = core;
      answers.delete(int'({source, tag}));
      ring_rate_owner[int'({source, tag})] = core;
      ring_rate_open[core]++;
      if (k % 2 == 1) ring_rate_taken += longint'(amount);
      env.push_request(core, req);
      tag++;
      @(posedge clk);
    end
    ring_rate_running--;
  endtask

  task automatic ring_rate_collect();
    int unsigned done[$];
    while (ring_rate_collecting) begin
      @(posedge clk);
      done.delete();
      foreach (ring_rate_owner[k]) if (answers.exists(k)) done.push_back(k);
      foreach (done[i]) begin
        if (answers[done[i]].rsp.status != ST_OK)
          env.error($sformatf("%s on the ring: %s", op_name(answers[done[i]].req.opcode),
                              answers[done[i]].rsp.status.name()));
        answers.delete(done[i]);
        ring_rate_open[ring_rate_owner[done[i]]]--;
        ring_rate_owner.delete(done[i]);
      end
    end
  endtask

  task automatic test_perf_ring_rate();
    int unsigned per_core = 1250;
    int unsigned total = NumCores * per_core;
    int unsigned first = total / 10;
    int unsigned last = total - total / 10;
    count_t size = RingMaxSize;
    count_t count = size / 2;
    ring_idx_t head = ring_idx_t'($urandom_range(RingMaxSize - 1));
    real per_op;
    obj_start();
    env.rsp_ready_pct = 100;
    obj_config(RingRateObject, MODE_RING, count, size, 0, head);

    foreach (ring_rate_open[i]) ring_rate_open[i] = 0;
    ring_rate_taken = 0;
    ring_rate_collecting = 1;
    ring_rate_running = NumCores;
    env.ok_cycles.delete();
    fork
      ring_rate_collect();
    join_none
    for (int c = 0; c < NumCores; c++) begin
      fork
        automatic int core = c;
        ring_rate_core(core, per_core);
      join_none
    end
    while (ring_rate_running != 0) @(posedge clk);
    wait_quiet();
    wait_cycles(2);
    ring_rate_collecting = 0;
    if (ring_rate_owner.size() != 0)
      env.error($sformatf("%0d ring operations never answered", ring_rate_owner.size()));

    if (env.ok_cycles.size() < total) begin
      env.error($sformatf("%0d ring operations answered OK, expected %0d", env.ok_cycles.size(), total));
      return;
    end
    per_op = real'(env.ok_cycles[last] - env.ok_cycles[first]) / real'(last - first);
    metric("ring_cycles_per_op", per_op, "cycles", "<=", 2.0);

    head = ring_index_after(head, ring_rate_taken, size);
    obj_expect_state(RingRateObject, MODE_RING, 1'b0, 0, count, size, '0, "ring after the run", head,
                     ring_index_after(head, count, size));
    if (env.model.ring_slots(RingRateObject) != ring_rate_taken)
      env.error($sformatf("the model saw %0d slots handed out, the cores took %0d",
                          env.model.ring_slots(RingRateObject), ring_rate_taken));
    flush_and_check();
  endtask

  // Wake latency of rings

  // Parked one-slot takes woken by one post, each answer checked for its slot. The wakes of
  // one post are answered in list order, one every two cycles at best (DR-19).
  task automatic ring_latency_wakes(int unsigned index, int unsigned takers, count_t size,
                                    inout ring_idx_t head, input bit doorbell, output int unsigned first,
                                    output real spacing);
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    longint unsigned accepted;
    longint unsigned when[$];
    dma_burst b;
    for (int unsigned i = 0; i < takers; i++) begin
      obj_park(OP_OBJ_TAKE, index, 1, source, tag, "TAKE 1 on an empty ring");
      sources.push_back(source);
      tags.push_back(tag);
    end

    if (doorbell) begin
      b = dma_post(3, index, count_t'(takers));
    end else begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_POST, index, count_t'(takers), source, tag);
    end
    for (int n = 0; n < 400 && !answered(sources[takers-1], tags[takers-1]); n++) @(posedge clk);

    if (doorbell) accepted = dma_aw_cycle > dma_w_cycle ? dma_aw_cycle : dma_w_cycle;
    else accepted = last_request_cycle;
    foreach (sources[i]) begin
      if (!answered(sources[i], tags[i])) when.push_back(0);
      else if (!doorbell) when.push_back(answers[int'({sources[i], tags[i]})].cycle - 1);
      else if (dma_rsp_cycle.exists({sources[i], tags[i]}))
        when.push_back(dma_rsp_cycle[{sources[i], tags[i]}]);
      else when.push_back(0);
      expect_answer(sources[i], tags[i], ST_OK, {ring_index_after(head, i, size), 48'h0},
                    $sformatf("take %0d woken by a %s", i, doorbell ? "doorbell post" : "post"));
      if (i > 0 && when[i] <= when[i-1])
        env.error($sformatf("take %0d woken at cycle %0d, not after take %0d (%0d)", i, when[i], i - 1,
                            when[i-1]));
    end
    if (doorbell) dma_expect_b(b, AXI_RESP_OKAY, "post that wakes the takes");
    else expect_answer(source, tag, ST_OK, {head, 16'h0, 32'h0}, "post that wakes the takes");

    first = when[0] >= accepted && when[0] != 0 ? int'(when[0] - accepted) : 1000;
    spacing = 1000.0;
    if (takers > 1 && when[takers-1] > when[0]) spacing = real'(when[takers-1] - when[0]) / real'(takers - 1);
    head = ring_index_after(head, takers, size);
  endtask

  task automatic test_ring_wake_latency();
    int unsigned index = 50;
    count_t size = 8;
    ring_idx_t head = 6;
    int unsigned latency;
    int unsigned worst_core = 0;
    int unsigned worst_doorbell = 0;
    real spacing;
    obj_start();
    env.rsp_ready_pct = 100;
    obj_config(index, MODE_RING, '0, size, 0, head);

    // One parked take per post, from the core port and from the doorbell port
    for (int rep = 0; rep < 4; rep++) begin
      ring_latency_wakes(index, 1, size, head, 0, latency, spacing);
      if (latency > worst_core) worst_core = latency;
      ring_latency_wakes(index, 1, size, head, 1, latency, spacing);
      if (latency > worst_doorbell) worst_doorbell = latency;
    end
    metric("ring_post_to_wake_cycles", real'(worst_core), "cycles", "<=", 10.0);
    metric("ring_doorbell_to_wake_cycles", real'(worst_doorbell), "cycles", "<=", 10.0);

    // Four takes freed by one post, across the wrap of the ring
    ring_latency_wakes(index, 4, size, head, 0, latency, spacing);
    $display("post of 4: first wake %0d cycles after the post", latency);
    metric("ring_continuation_wake_spacing_cycles", spacing, "cycles", "<=", 2.0);
    ring_latency_wakes(index, 4, size, head, 1, latency, spacing);
    $display("doorbell post of 4: first wake %0d cycles after the beat", latency);
    metric("ring_doorbell_continuation_wake_spacing_cycles", spacing, "cycles", "<=", 2.0);

    wait_quiet();
    obj_expect_state(index, MODE_RING, 1'b0, 0, '0, size, '0, "ring after the wakes", head, head);
    flush_and_check();
  endtask

  initial begin
    wait (ring_selected == 0);
    test_ring_frame();
    test_done = 1;
  end

  initial begin
    wait (ring_selected == 1);
    test_perf_ring_rate();
    test_done = 1;
  end

  initial begin
    wait (ring_selected == 2);
    test_ring_wake_latency();
    test_done = 1;
  end
