// Partitioned scenario: a victim domain's ring frames beside a flooding domain and a light one

  string part_test_names[] = '{
    "dom_partition"
  };

  int part_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (part_test_names[i]) if (part_test_names[i] == selected_name) part_selected = i;
  end

  // Domains, objects and requesters of the scenario
  parameter domain_t PartVictim = 2'd1;
  parameter domain_t PartAggressor = 2'd2;
  parameter domain_t PartLight = 2'd3;

  parameter int unsigned PartRings = 4;
  parameter int unsigned PartRingFirst = 32;
  parameter int unsigned PartBarrier = 36;
  parameter int unsigned PartVault = 37;
  parameter int unsigned PartFlag = 38;
  parameter int unsigned PartOffLow = 39;
  parameter int unsigned PartParkFirst = 40;
  parameter int unsigned PartReadFirst = 42;
  parameter int unsigned PartPostFirst = 44;
  parameter int unsigned PartOffHigh = 46;
  parameter int unsigned PartOffTop = 47;
  parameter int unsigned PartLightObject = 48;
  parameter int unsigned PartLightDoorbell = 49;
  parameter int unsigned PartFrameSlots = 6;
  parameter count_t PartVaultCount = 5;
  parameter count_t PartReadCount[2] = '{32'd7, 32'd1234};
  parameter count_t PartFloodLimit = 32'hffff_0000;

  // Cycles that the slow lines of a tracker round stay loaded at most, and that its batch
  // may take to reach the tracker
  parameter int unsigned PartLoadHold = 20_000;
  parameter int unsigned PartBatchWait = 10_000;

  // Requesters: one per victim consumer, then one per other stream
  parameter int PartVictimAtomicPort = 4;
  parameter int PartParkPort = 5;
  parameter int PartMemoryPort = 6;
  parameter int PartForeignPort = 7;
  parameter int PartLightPort = DirectedPort;

  // AXI channels of the master, for its outstanding counts
  parameter int PartReadChannel = 8;
  parameter int PartPostChannel = 10;
  parameter int PartForeignChannel = 11;
  parameter int PartLightChannel = 12;

  // Caps summing to each resource's size
  parameter int unsigned PartPoolCap[NumDomains] = '{4, 12, 40, 8};
  parameter int unsigned PartTrackerCap[NumDomains] = '{2, 10, 12, 8};
  parameter int unsigned PartMonitorCap = NumMonitors / 4;

  int unsigned part_ring_size[PartRings] = '{4, 4, 3, 5};
  ring_idx_t part_ring_head[PartRings];
  int unsigned part_ring_quota[PartRings];
  int unsigned part_ring_posted[PartRings];
  int unsigned part_ring_taken[PartRings];
  int unsigned part_ring_serial[PartRings];
  ring_idx_t part_ring_fill[PartRings];
  bit part_ring_lock[PartRings];
  int unsigned part_ring_stamp[PartRings][$];
  ring_slot_e part_ring_state[PartRings][$];
  int unsigned part_frames;
  int unsigned part_frame_done[PartRings];
  int unsigned part_stage_max;

  bit part_flooding;
  int part_live;
  int part_flood_live;
  int unsigned part_victim_bad;
  int unsigned part_light_bad;
  int unsigned part_foreign;
  int unsigned part_agg_retries;
  int unsigned part_rounds[string];
  line_t part_victim_lines[$];
  line_t part_light_lines[$];

  // Tags stay busy from the send until the test has taken the answer
  logic [63:0] part_tag_busy[NumSources];
  int unsigned part_tag_next[NumSources];

  function automatic tag_t part_tag(source_t source);
    tag_t tag;
    int unsigned k;
    for (int n = 0; n < 64; n++) begin
      tag = tag_t'((part_tag_next[source] + n) % 64);
      k = {source, tag};
      if (part_tag_busy[source][tag] || env.tag_busy[source][tag] || env.model.pending.exists(k) ||
          env.model.refused.exists(k) || env.model.obj_key_op.exists(k))
        continue;
      part_tag_busy[source][tag] = 1'b1;
      part_tag_next[source] = tag + 1;
      answers.delete(k);
      return tag;
    end
    env.error($sformatf("source %0d has no free tag", source));
    return '0;
  endfunction

  function automatic tag_t part_send(int requester, logic [4:0] opcode, size_e size, addr_t addr,
                                     data_t data, source_t source, arg_t arg = '0);
    tb_req_t req;
    tag_t tag = part_tag(source);
    req = make_req(opcode, size, addr, data, source, tag);
    req.arg = arg;
    req.requester = requester;
    env.push_request(requester, req);
    return tag;
  endfunction

  function automatic tag_t part_object(int requester, logic [4:0] opcode, int unsigned index,
                                       count_t amount, source_t source);
    return part_send(requester, opcode, SIZE_64, obj_addr(index), {$urandom, amount}, source);
  endfunction

  function automatic bit part_answered(source_t source, tag_t tag);
    return answers.exists(int'({source, tag}));
  endfunction

  // An unanswered request keeps its tag for good
  task automatic part_wait(source_t source, tag_t tag, output core_rsp_t rsp,
                           input int unsigned timeout = 100_000);
    int unsigned k = {source, tag};
    for (int unsigned n = 0; n < timeout && !answers.exists(k); n++) @(posedge clk);
    if (!answers.exists(k)) begin
      rsp = '0;
      rsp.status = ST_TIMEOUT;
      env.error($sformatf("no response for source %0d tag %0d in %0d cycles", source, tag, timeout));
      return;
    end
    rsp = answers[k].rsp;
    answers.delete(k);
    part_tag_busy[source][tag] = 1'b0;
  endtask

  function automatic void part_round(string name);
    if (part_rounds.exists(name)) part_rounds[name]++;
    else part_rounds[name] = 1;
  endfunction

  // Lines with a filter hash of their own, so that no write of the scenario wakes an overflow
  // arm of the aggressor spuriously
  bit part_hash_busy[filter_idx_t];

  function automatic line_t part_line_take();
    line_t line;
    do line = fresh_line(); while (part_hash_busy.exists(env.model.filter_hash(line)));
    part_hash_busy[env.model.filter_hash(line)] = 1;
    return line;
  endfunction

  function automatic void part_line_free(line_t line);
    part_hash_busy.delete(env.model.filter_hash(line));
  endfunction

  // Configuration with the domain and, for a ring, its head
  task automatic part_config(int unsigned index, domain_t d, obj_mode_e mode, count_t count,
                             count_t limit, count_t threshold = 0, ring_idx_t head = '0);
    int unsigned handle;
    csr_write(RegObjIndex, index);
    csr_write(RegObjMode, {22'h0, d, 5'h0, 3'(mode)});
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, threshold);
    csr_write(RegObjRing, 32'(head));
    handle = env.model.obj_cmd_start(1, index, mode, count, limit, threshold, env.cycle, head, d);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
  endtask

  task automatic part_setup();
    dom_standard_map();
    for (int d = 0; d < NumDomains; d++)
      dom_caps(domain_t'(d), PartPoolCap[d], PartMonitorCap, PartTrackerCap[d]);
    csr_write(RegIrqEnable, 32'h0000_000c);

    // Victim rings, empty at a random head, with the frame barrier and two quiet objects
    for (int r = 0; r < PartRings; r++) begin
      int unsigned size = part_ring_size[r];
      part_ring_head[r] = ring_idx_t'($urandom_range(size - 1));
      part_ring_quota[r] = part_frames * PartFrameSlots;
      part_ring_posted[r] = 0;
      part_ring_taken[r] = 0;
      part_ring_serial[r] = 0;
      part_ring_fill[r] = part_ring_head[r];
      part_ring_lock[r] = 0;
      part_ring_stamp[r].delete();
      part_ring_state[r].delete();
      for (int unsigned i = 0; i < size; i++) begin
        part_ring_stamp[r].push_back(0);
        part_ring_state[r].push_back(SLOT_FREE);
      end
      part_frame_done[r] = 0;
      part_config(PartRingFirst + r, PartVictim, MODE_RING, '0, size, size - 1, part_ring_head[r]);
    end
    part_config(PartBarrier, PartVictim, MODE_BARRIER, '0, PartRings);
    part_config(PartVault, PartVictim, MODE_CREDIT, PartVaultCount, 10);
    part_config(PartFlag, PartVictim, MODE_FLAG, 1, 0);
    dma.know(PartVault, MODE_CREDIT, PartVaultCount, 10, '0, PartVictim);
    dma.know(PartFlag, MODE_FLAG, 1, 0, '0, PartVictim);

    // Aggressor objects: parks, doorbell reads only, doorbell posts only
    for (int i = 0; i < 2; i++) begin
      part_config(PartParkFirst + i, PartAggressor, MODE_CREDIT, '0, 1000);
      part_config(PartReadFirst + i, PartAggressor, MODE_CREDIT, PartReadCount[i], PartFloodLimit);
      part_config(PartPostFirst + i, PartAggressor, MODE_CREDIT, '0, PartFloodLimit, i == 0 ? 50 : 0);
      dma.know(PartReadFirst + i, MODE_CREDIT, PartReadCount[i], PartFloodLimit, '0, PartAggressor);
      dma.know(PartPostFirst + i, MODE_CREDIT, '0, PartFloodLimit, '0, PartAggressor);
    end

    // Off objects of domain 0 between them, and the light domain's own
    dma.know(PartOffLow, MODE_OFF, '0, '0, '0, '0);
    dma.know(PartOffHigh, MODE_OFF, '0, '0, '0, '0);
    dma.know(PartOffTop, MODE_OFF, '0, '0, '0, '0);
    part_config(PartLightObject, PartLight, MODE_CREDIT, 3, 100);
    part_config(PartLightDoorbell, PartLight, MODE_CREDIT, '0, 1000);
    dma.know(PartLightDoorbell, MODE_CREDIT, '0, 1000, '0, PartLight);

    part_hash_busy.delete();
    part_victim_lines.delete();
    part_light_lines.delete();
    for (int i = 0; i < 2; i++) begin
      part_victim_lines.push_back(part_line_take());
      part_light_lines.push_back(part_line_take());
    end
    foreach (part_tag_busy[s]) begin
      part_tag_busy[s] = '0;
      part_tag_next[s] = $urandom_range(63);
    end
  endtask

  // Victim

  task automatic part_victim_check(string what, core_rsp_t rsp, status_e allowed = ST_OK);
    if (rsp.status == ST_OK || rsp.status == allowed) return;
    part_victim_bad++;
    env.error($sformatf("victim %s: %s", what, rsp.status.name()));
  endtask

  function automatic void part_ring_check_read(int unsigned ring, data_t data, string what);
    if (data[37] !== 1'b1 || data[34:33] !== 2'b00 || data[47:38] !== '0 || data[32] !== 1'b0 ||
        data[36] !== 1'b0 || data[31:0] > part_ring_size[ring] ||
        longint'(data[63:48]) >= longint'(part_ring_size[ring]))
      env.error($sformatf("%s of victim ring %0d: %016h is not the state of a ring of %0d slots", what,
                          ring, data, part_ring_size[ring]));
  endfunction

  // A doorbell post of the victim on its ring, as one beat, a FIXED pair or a 4-byte beat
  function automatic dma_burst part_ring_post(int channel, int unsigned index, int unsigned amount);
    axi_id_t id = dom_id(PartVictim, channel % 4);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned first;
    if (amount >= 2 && $urandom_range(3) == 0) begin
      first = 1 + $urandom_range(amount - 2);
      data = '{{$urandom, 32'(first)}, {$urandom, 32'(amount - first)}};
      strobes = '{'1, '1};
      env.hit("part_victim_post_pair");
      return u_axi.write_burst(channel, id, dma_addr(index), 3'd3, AXI_BURST_FIXED, data, strobes);
    end
    data.push_back({$urandom, 32'(amount)});
    if ($urandom_range(4) == 0) begin
      strobes.push_back(u_axi.lanes(dma_addr(index), 3'd2));
      env.hit("part_victim_post_narrow");
      return u_axi.write_burst(channel, id, dma_addr(index), 3'd2, AXI_BURST_INCR, data, strobes);
    end
    strobes.push_back('1);
    return u_axi.write_burst(channel, id, dma_addr(index), 3'd3, AXI_BURST_INCR, data, strobes);
  endfunction

  // Two channels fill each ring. Only one posts at a time, so the fills reach the engine in
  // the order in which they were stamped.
  task automatic part_victim_channel(int channel);
    int unsigned ring = channel / 2;
    int unsigned index = PartRingFirst + ring;
    int unsigned size = part_ring_size[ring];
    int unsigned free;
    int unsigned amount;
    int unsigned slot;
    dma_burst b;
    while (part_ring_posted[ring] < part_ring_quota[ring]) begin
      wait_cycles(1 + $urandom_range(6));
      if (part_ring_lock[ring]) continue;
      part_ring_lock[ring] = 1;

      if ($urandom_range(7) == 0) begin
        b = u_axi.read_burst(channel, dom_id(PartVictim, channel % 4), dma_addr(index), 1, 3'd3,
                             AXI_BURST_INCR);
        u_axi.wait_done(b, 200_000);
        if (b.done && b.rresp[0] == AXI_RESP_OKAY) begin
          part_ring_check_read(ring, b.rdata[0], "doorbell read");
        end else begin
          part_victim_bad++;
          env.error($sformatf("victim doorbell read of ring %0d: %s", ring,
                              b.done ? b.rresp[0].name() : "no data"));
        end
      end

      free = 0;
      while (free < size &&
             part_ring_state[ring][ring_index_after(part_ring_fill[ring], free, size)] == SLOT_FREE)
        free++;
      if (free > part_ring_quota[ring] - part_ring_posted[ring])
        free = part_ring_quota[ring] - part_ring_posted[ring];
      if (free == 0) begin
        part_ring_lock[ring] = 0;
        continue;
      end
      amount = $urandom_range(1) ? free : 1 + $urandom_range(free - 1);
      for (int unsigned i = 0; i < amount; i++) begin
        slot = ring_index_after(part_ring_fill[ring], i, size);
        part_ring_stamp[ring][slot] = part_ring_serial[ring]++;
        part_ring_state[ring][slot] = SLOT_FILLED;
      end
      part_ring_fill[ring] = ring_index_after(part_ring_fill[ring], amount, size);
      part_ring_posted[ring] += amount;
      b = part_ring_post(channel, index, amount);
      u_axi.wait_done(b, 200_000);
      if (!b.done || b.resp != AXI_RESP_OKAY) begin
        part_victim_bad++;
        env.error($sformatf("victim doorbell post of %0d on ring %0d: %s", amount, ring,
                            b.done ? b.resp.name() : "no B"));
      end
      part_ring_lock[ring] = 0;
    end
    part_live--;
  endtask

  // The slots of a grant hold consecutive fills that nobody holds
  function automatic void part_ring_grant(int unsigned ring, int unsigned amount, data_t data);
    int unsigned size = part_ring_size[ring];
    int unsigned start = data[63:48];
    int unsigned slot;
    if (start >= size || data[47:32] != '0) begin
      env.error($sformatf("victim granted %0d slots of ring %0d with data %016h", amount, ring, data));
      return;
    end
    for (int unsigned i = 0; i < amount; i++) begin
      slot = ring_index_after(start, i, size);
      if (part_ring_state[ring][slot] != SLOT_FILLED)
        env.error($sformatf("victim granted slot %0d of ring %0d, which is %s", slot, ring,
                            part_ring_state[ring][slot] == SLOT_FREE ? "not filled" : "held already"));
      else if (part_ring_stamp[ring][slot] != part_ring_stamp[ring][start] + i)
        env.error($sformatf("victim granted slots %0d to %0d of ring %0d, which hold fills %0d and %0d",
                            start, ring_index_after(start, amount - 1, size), ring,
                            part_ring_stamp[ring][start], part_ring_stamp[ring][slot]));
      part_ring_state[ring][slot] = SLOT_HELD;
    end
    if (longint'(start) + amount > size) env.hit("part_victim_grant_wraps");
    part_ring_taken[ring] += amount;
  endfunction

  // A consumer takes a frame's slots from its own ring, runs its stage on each grant and
  // meets the others at the frame barrier
  task automatic part_victim_core(int core);
    source_t source = dom_source(PartVictim, core);
    int unsigned ring = core;
    int unsigned index = PartRingFirst + ring;
    int unsigned size = part_ring_size[ring];
    int unsigned need;
    int unsigned amount;
    int unsigned most;
    logic [4:0] opcode;
    core_rsp_t rsp;
    tag_t tag;
    for (int unsigned frame = 0; frame < part_frames; frame++) begin
      need = PartFrameSlots;
      while (need > 0) begin
        if ($urandom_range(19) == 0) begin
          tag = part_object(core, OP_OBJ_READ, index, '0, source);
          part_wait(source, tag, rsp);
          part_victim_check("READ of its ring", rsp);
          if (rsp.status == ST_OK) part_ring_check_read(ring, rsp.data, "core READ");
        end
        most = need < size ? need : size;
        if (most > 3) most = 3;
        amount = 1 + $urandom_range(most - 1);
        opcode = $urandom_range(9) < 7 ? OP_OBJ_TAKE : OP_OBJ_TRY_TAKE;
        tag = part_object(core, opcode, index, amount, source);
        part_wait(source, tag, rsp);
        part_victim_check($sformatf("%s of %0d on ring %0d", op_name(opcode), amount, ring), rsp,
                          opcode == OP_OBJ_TRY_TAKE ? ST_FAIL : ST_OK);
        if (rsp.status == ST_FAIL) begin
          env.hit("part_victim_try_take_fail");
          wait_cycles($urandom_range(6));
          continue;
        end
        if (rsp.status != ST_OK) break;
        part_ring_grant(ring, amount, rsp.data);
        need -= amount;
        wait_cycles($urandom_range(part_stage_max));
        for (int unsigned i = 0; i < amount; i++)
          part_ring_state[ring][ring_index_after(rsp.data[63:48], i, size)] = SLOT_FREE;
      end
      if (need > 0) break;

      tag = part_object(core, OP_OBJ_ARRIVE, PartBarrier, '0, source);
      part_wait(source, tag, rsp);
      part_victim_check($sformatf("arrival of frame %0d", frame), rsp);
      if (rsp.status == ST_OK && rsp.data != 64'(frame % 2))
        env.error($sformatf("victim core %0d arrival of frame %0d answered data %016h", core, frame,
                            rsp.data));
      if (rsp.status != ST_OK) break;
      part_frame_done[core] = frame + 1;
    end
    part_live--;
  endtask

  // Atomics of the victim, one at a time per source, on its own lines
  task automatic part_victim_atomics(int unsigned which);
    source_t source = dom_source(PartVictim, 4 + which);
    logic [4:0] opcodes[5] = '{OP_AMO_ADD, OP_AMO_XOR, OP_AMO_SWAP, OP_AMO_MAXU, OP_AMO_MIN};
    size_e size;
    line_t line;
    core_rsp_t rsp;
    tag_t tag;
    while (part_live > 0) begin
      size = $urandom_range(1) ? SIZE_64 : SIZE_32;
      line = part_victim_lines[$urandom_range(part_victim_lines.size() - 1)];
      tag = part_send(PartVictimAtomicPort, opcodes[$urandom_range(4)], size,
                      make_addr(line, word_idx_t'($urandom_range(1)), size == SIZE_32 ? 1'($urandom) : 1'b0),
                      {$urandom, $urandom}, source);
      part_wait(source, tag, rsp);
      part_victim_check("atomic", rsp);
      wait_cycles(20 + $urandom_range(120));
    end
    part_flood_live--;
  endtask

  // Aggressor: takes that park up to and past the pool cap

  task automatic part_agg_post(int unsigned index, count_t amount, data_t expected, string what);
    source_t source = dom_source(PartAggressor, 2);
    core_rsp_t rsp;
    tag_t tag = part_object(PartParkPort, OP_OBJ_POST, index, amount, source);
    part_wait(source, tag, rsp);
    if (rsp.status != ST_OK || rsp.data != expected)
      env.error($sformatf("aggressor %s: %s data %016h, expected OK data %016h", what, rsp.status.name(),
                          rsp.data, expected));
  endtask

  // Back-to-back TAKEs past the cap, so exactly the surplus is refused, then a post on each
  // object wakes what parked
  task automatic part_agg_park_round();
    int unsigned cap = PartPoolCap[PartAggressor];
    int unsigned surplus = 2 + $urandom_range(6);
    source_t sources[$];
    tag_t tags[$];
    int unsigned objects[$];
    bit taken[$];
    int unsigned parked[2] = '{0, 0};
    int unsigned refused = 0;
    domain_caps_t held;
    core_rsp_t rsp;
    for (int unsigned i = 0; i < cap + surplus; i++) begin
      source_t source = dom_source(PartAggressor, i % 2);
      int unsigned index = PartParkFirst + $urandom_range(1);
      sources.push_back(source);
      objects.push_back(index);
      tags.push_back(part_object(PartParkPort, OP_OBJ_TAKE, index, 1, source));
      taken.push_back(0);
    end
    for (int n = 0; n < 3000; n++) begin
      int unsigned seen = 0;
      foreach (tags[i]) if (part_answered(sources[i], tags[i])) seen++;
      if (seen >= surplus && env.beat_queue[PartParkPort].size() == 0) break;
      @(posedge clk);
    end
    wait_cycles(60);
    foreach (tags[i]) begin
      if (part_answered(sources[i], tags[i])) begin
        part_wait(sources[i], tags[i], rsp);
        if (rsp.status != ST_RETRY)
          env.error($sformatf("aggressor TAKE on its empty object %0d answered %s", objects[i],
                              rsp.status.name()));
        refused++;
        taken[i] = 1;
      end else begin
        parked[objects[i] - PartParkFirst]++;
      end
    end
    part_agg_retries += refused;
    dom_read_use(PartAggressor, held);
    if (refused != surplus || held.pool != cap)
      env.error($sformatf("aggressor sent %0d TAKEs at a pool cap of %0d: %0d RETRY, DOMAIN_USE pool %0d",
                          cap + surplus, cap, refused, held.pool));
    if (refused != 0) env.hit("part_pool_cap_retry");

    // Wake everything that parked
    for (int i = 0; i < 2; i++)
      if (parked[i] != 0) part_agg_post(PartParkFirst + i, parked[i], '0, "POST that wakes its parked TAKEs");
    foreach (tags[i]) begin
      if (taken[i]) continue;
      part_wait(sources[i], tags[i], rsp);
      if (rsp.status != ST_OK || rsp.data != '0)
        env.error($sformatf("aggressor TAKE woken with %s data %016h", rsp.status.name(), rsp.data));
    end
    wait_cycles(4);
    dom_read_use(PartAggressor, held);
    if (held.pool != 0) env.error($sformatf("DOMAIN_USE pool of the aggressor %0d after every wake", held.pool));
    part_round("pool cap");
  endtask

  // TAKEs and posts at once: any RETRY must come at the cap, which the model checks
  task automatic part_agg_park_churn();
    source_t sources[$];
    tag_t tags[$];
    int unsigned objects[$];
    bit taken[$];
    longint granted[2] = '{0, 0};
    longint posted[2] = '{0, 0};
    int unsigned parked[2];
    core_rsp_t rsp;
    int unsigned takes = 30 + $urandom_range(30);
    fork
      for (int unsigned i = 0; i < takes; i++) begin
        source_t source = dom_source(PartAggressor, i % 2);
        int unsigned index = PartParkFirst + $urandom_range(1);
        sources.push_back(source);
        objects.push_back(index);
        tags.push_back(part_object(PartParkPort, OP_OBJ_TAKE, index, 1, source));
        taken.push_back(0);
        wait_cycles($urandom_range(3));
      end
      for (int n = 0; n < 4; n++) begin
        int unsigned index = $urandom_range(1);
        count_t amount = 2 + $urandom_range(8);
        source_t source = dom_source(PartAggressor, 2);
        tag_t tag;
        wait_cycles(10 + $urandom_range(40));
        tag = part_object(PartParkPort, OP_OBJ_POST, PartParkFirst + index, amount, source);
        part_wait(source, tag, rsp);
        if (rsp.status != ST_OK) env.error($sformatf("aggressor POST during the churn: %s", rsp.status.name()));
        else posted[index] += amount;
      end
    join
    wait_cycles(150);

    // Collect, then wake what is still parked and take back what is left over
    parked = '{0, 0};
    foreach (tags[i]) begin
      if (part_answered(sources[i], tags[i])) begin
        part_wait(sources[i], tags[i], rsp);
        if (rsp.status == ST_OK) granted[objects[i] - PartParkFirst]++;
        else if (rsp.status == ST_RETRY) part_agg_retries++;
        else env.error($sformatf("aggressor TAKE during the churn: %s", rsp.status.name()));
        taken[i] = 1;
      end else begin
        parked[objects[i] - PartParkFirst]++;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (parked[i] != 0) begin
        part_agg_post(PartParkFirst + i, parked[i], '0, "POST after the churn");
        posted[i] += parked[i];
      end
    end
    foreach (tags[i]) begin
      if (taken[i]) continue;
      part_wait(sources[i], tags[i], rsp);
      if (rsp.status != ST_OK) env.error($sformatf("aggressor TAKE after the churn: %s", rsp.status.name()));
      else granted[objects[i] - PartParkFirst]++;
    end
    for (int i = 0; i < 2; i++) begin
      if (posted[i] > granted[i]) begin
        source_t source = dom_source(PartAggressor, 2);
        tag_t tag = part_object(PartParkPort, OP_OBJ_TRY_TAKE, PartParkFirst + i,
                                count_t'(posted[i] - granted[i]), source);
        part_wait(source, tag, rsp);
        if (rsp.status != ST_OK || rsp.data != data_t'(posted[i] - granted[i]))
          env.error($sformatf("aggressor TRY_TAKE of the %0d credits left: %s data %016h", posted[i] - granted[i],
                              rsp.status.name(), rsp.data));
      end
    end
    part_round("pool churn");
  endtask

  task automatic part_agg_parks();
    int unsigned round = 0;
    while (part_flooding) begin
      if (round % 3 == 2) part_agg_park_churn();
      else part_agg_park_round();
      round++;
      wait_cycles($urandom_range(200));
    end
    part_flood_live--;
  endtask

  // Aggressor: atomics on slow lines up to the tracker cap, and arms past the monitor cap.
  // Both run in one thread, so that each check sees only its own kind of memory request.

  // A caching core loads each line first, so the ACQUIRE waits behind it at the home and
  // every atomic of the batch holds its tracker entry until the load is done. The doorbell
  // flood can keep the request channel busy for hundreds of cycles, so the loads last until
  // the whole batch has been decoded and are then cut short.
  function automatic void part_load_end(line_t line);
    if (u_home.work.exists(line) && u_home.work[line].size() != 0 && u_home.work[line][0].due > u_home.now)
      u_home.work[line][0].due = u_home.now;
  endfunction

  task automatic part_agg_atomic_round();
    int unsigned cap = PartTrackerCap[PartAggressor];
    int unsigned total = cap + 3;
    line_t lines[3];
    source_t sources[$];
    tag_t tags[$];
    int unsigned accepted = 0;
    int unsigned refused = 0;
    domain_caps_t held;
    core_rsp_t rsp;
    foreach (lines[l]) begin
      lines[l] = fresh_line();
      u_home.core_load(lines[l], l % 2, PartLoadHold);
    end
    for (int unsigned i = 0; i < total; i++) begin
      source_t source = dom_source(PartAggressor, 2 + i % 5);
      sources.push_back(source);
      tags.push_back(part_send(PartMemoryPort, $urandom_range(1) ? OP_AMO_ADD : OP_AMO_XOR, SIZE_64,
                               make_addr(lines[i % 3], word_idx_t'(i % 2), 1'b0), {$urandom, $urandom},
                               source));
    end

    // Every atomic on the channel, and the surplus answered while the lines are held
    for (int n = 0; n < PartBatchWait && (accepted < total || refused < total - cap); n++) begin
      @(posedge clk);
      accepted = 0;
      refused = 0;
      foreach (tags[i]) begin
        if (part_answered(sources[i], tags[i])) refused++;
        if (part_answered(sources[i], tags[i]) || env.model.pending.exists({sources[i], tags[i]})) accepted++;
      end
    end
    if (accepted < total)
      env.error($sformatf("%0d of %0d aggressor atomics taken by the request channel in %0d cycles", accepted,
                          total, PartBatchWait));
    wait_cycles(20);
    dom_read_use(PartAggressor, held);
    if (held.tracker != cap)
      env.error($sformatf("DOMAIN_USE tracker of the aggressor %0d with %0d atomics held on slow lines, cap %0d",
                          held.tracker, total, cap));
    foreach (lines[l]) part_load_end(lines[l]);

    refused = 0;
    foreach (tags[i]) begin
      part_wait(sources[i], tags[i], rsp);
      if (rsp.status == ST_RETRY) refused++;
      else if (rsp.status != ST_OK) env.error($sformatf("aggressor atomic on a slow line: %s", rsp.status.name()));
    end
    part_agg_retries += refused;
    if (refused != total - cap)
      env.error($sformatf("%0d aggressor atomics held on slow lines at a tracker cap of %0d: %0d RETRY, expected %0d",
                          total, cap, refused, total - cap));
    else env.hit("part_tracker_cap_retry");
    part_round("tracker cap");
  endtask

  typedef struct {
    source_t source;
    tag_t tag;
    line_t line;
  } part_arm_t;

  function automatic part_arm_t part_arm(int requester, source_t source, line_t line, arg_t timeout = '0);
    part_arm_t arm;
    word_idx_t word = word_idx_t'($urandom);
    size_e size = $urandom_range(3) == 0 ? SIZE_32 : SIZE_64;
    logic upper = size == SIZE_32 ? 1'($urandom) : 1'b0;
    arm.source = source;
    arm.line = line;
    arm.tag = part_send(requester, OP_ARM, size, make_addr(line, word, upper),
                        equal_operand(size, upper, current_value(line, word)), source, timeout);
    return arm;
  endfunction

  // Until the arm has read its value, or is answered
  task automatic part_arm_settle(part_arm_t arm);
    for (int n = 0; n < 5000; n++) begin
      if (part_answered(arm.source, arm.tag) || env.model.arm_settled(arm.source, arm.tag)) return;
      @(posedge clk);
    end
    env.error($sformatf("arm of source %0d tag %0d never read its value", arm.source, arm.tag));
  endtask

  task automatic part_arms_settle(part_arm_t arms[$]);
    foreach (arms[i]) part_arm_settle(arms[i]);
  endtask

  // The cap's worth of exact monitors, then one overflow arm per source, then one more per
  // source, which finds its slot busy
  task automatic part_agg_arm_round();
    int unsigned cap = PartMonitorCap;
    part_arm_t exact[$];
    part_arm_t overflow[$];
    part_arm_t extra[$];
    part_arm_t timed[$];
    domain_caps_t held;
    core_rsp_t rsp;
    int unsigned exact_left = cap;
    for (int unsigned i = 0; i < cap; i++)
      exact.push_back(part_arm(PartMemoryPort, dom_source(PartAggressor, 2 + i % 6), part_line_take()));
    part_arms_settle(exact);
    foreach (exact[i])
      if (part_answered(exact[i].source, exact[i].tag)) begin
        exact_left--;
        env.error($sformatf("aggressor arm %0d of %0d below its monitor cap answered %s with no write", i, cap,
                            answers[int'({exact[i].source, exact[i].tag})].rsp.status.name()));
      end
    dom_read_use(PartAggressor, held);
    if (held.monitor != exact_left)
      env.error($sformatf("DOMAIN_USE monitor of the aggressor %0d with %0d arms waiting", held.monitor, exact_left));

    for (int s = 2; s < 8; s++)
      overflow.push_back(part_arm(PartMemoryPort, dom_source(PartAggressor, s), part_line_take()));
    part_arms_settle(overflow);
    foreach (overflow[i])
      if (part_answered(overflow[i].source, overflow[i].tag) &&
          answers[int'({overflow[i].source, overflow[i].tag})].rsp.status == ST_RETRY)
        env.error($sformatf("aggressor arm at its monitor cap with the overflow slot of source %0d free: RETRY",
                            overflow[i].source));
    dom_read_use(PartAggressor, held);
    if (exact_left == cap && held.monitor != cap)
      env.error($sformatf("DOMAIN_USE monitor of the aggressor %0d with overflow arms beside %0d exact ones",
                          held.monitor, cap));
    env.hit("part_monitor_overflow");

    // Each source's slot is busy now, unless its arm has been answered
    for (int s = 2; s < 8; s++)
      extra.push_back(part_arm(PartMemoryPort, dom_source(PartAggressor, s), part_line_take()));
    part_arms_settle(extra);
    wait_cycles(20);
    foreach (extra[i]) begin
      bit slot_busy = !part_answered(overflow[i].source, overflow[i].tag);
      if (!part_answered(extra[i].source, extra[i].tag)) begin
        if (slot_busy) env.error($sformatf("aggressor arm of source %0d armed with its overflow slot busy",
                                           extra[i].source));
        continue;
      end
      rsp = answers[int'({extra[i].source, extra[i].tag})].rsp;
      if (rsp.status == ST_RETRY) begin
        part_agg_retries++;
        env.hit("part_monitor_retry");
      end else if (slot_busy) begin
        env.error($sformatf("aggressor arm of source %0d with its overflow slot busy: %s, expected RETRY",
                            extra[i].source, rsp.status.name()));
      end
    end

    // Wake every arm on its own line
    foreach (exact[i]) push_notice(exact[i].line);
    foreach (overflow[i]) push_notice(overflow[i].line);
    foreach (extra[i]) push_notice(extra[i].line);
    foreach (exact[i]) part_arm_answer(exact[i], "exact arm woken by a notice", 1, 0, 0);
    foreach (overflow[i]) part_arm_answer(overflow[i], "overflow arm woken by a notice", 1, 1, 0);
    foreach (extra[i]) part_arm_answer(extra[i], "arm past the overflow slots", 1, 1, 0);
    wait_cycles(10);
    dom_read_use(PartAggressor, held);
    if (held.monitor != 0) env.error($sformatf("DOMAIN_USE monitor of the aggressor %0d after every wake", held.monitor));

    // A few arms that time out under the flood
    for (int i = 0; i < 4; i++)
      timed.push_back(part_arm(PartMemoryPort, dom_source(PartAggressor, 2 + i), part_line_take(),
                               arg_t'(2 + $urandom_range(3))));
    foreach (timed[i]) part_arm_answer(timed[i], "arm with a timeout", 1, 0, 1);
    foreach (exact[i]) part_line_free(exact[i].line);
    foreach (overflow[i]) part_line_free(overflow[i].line);
    foreach (extra[i]) part_line_free(extra[i].line);
    foreach (timed[i]) part_line_free(timed[i].line);
    part_round("monitor cap");
  endtask

  task automatic part_arm_answer(part_arm_t arm, string what, bit ok, bit retry, bit timeout);
    core_rsp_t rsp;
    part_wait(arm.source, arm.tag, rsp, 20_000);
    if (!(ok && rsp.status == ST_OK) && !(retry && rsp.status == ST_RETRY) &&
        !(timeout && rsp.status == ST_TIMEOUT))
      env.error($sformatf("aggressor %s: %s", what, rsp.status.name()));
  endtask

  task automatic part_agg_memory();
    int unsigned round = 0;
    while (part_flooding) begin
      if (round % 2 == 0) part_agg_atomic_round();
      else part_agg_arm_round();
      round++;
      wait_cycles($urandom_range(100));
    end
    part_flood_live--;
  endtask

  // Aggressor: doorbell reads and posts on its own objects

  task automatic part_agg_reads(int channel);
    axi_id_t id = dom_id(PartAggressor, channel - PartReadChannel);
    while (part_flooding) begin
      if (u_axi.outstanding[channel] < 3) begin
        if (channel == PartReadChannel || $urandom_range(2) == 0) begin
          void'(u_axi.read_burst(channel, id, dma_addr(PartReadFirst + $urandom_range(1)), 256, 3'd3,
                                 AXI_BURST_FIXED));
          env.hit("part_long_read");
        end else begin
          void'(u_axi.read_burst(channel, id, dma_addr(PartReadFirst), 2, $urandom_range(1) ? 3'd3 : 3'd2,
                                 AXI_BURST_INCR));
        end
      end
      wait_cycles(1 + $urandom_range(20));
    end
    part_flood_live--;
  endtask

  task automatic part_agg_posts();
    axi_id_t id = dom_id(PartAggressor, 2);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    while (part_flooding) begin
      if (u_axi.outstanding[PartPostChannel] < 3) begin
        data.delete();
        strobes.delete();
        if ($urandom_range(3) != 0) begin
          repeat (16) begin
            data.push_back({$urandom, 32'(1 + $urandom_range(2))});
            strobes.push_back('1);
          end
          void'(u_axi.write_burst(PartPostChannel, id, dma_addr(PartPostFirst), 3'd3, AXI_BURST_FIXED, data,
                                  strobes));
        end else begin
          data = '{{$urandom, 32'd1}, {$urandom, 32'd2}};
          strobes = '{'1, '1};
          void'(u_axi.write_burst(PartPostChannel, id, dma_addr(PartPostFirst), 3'd3, AXI_BURST_INCR, data,
                                  strobes));
        end
      end
      wait_cycles(1 + $urandom_range(10));
    end
    part_flood_live--;
  endtask

  // Aggressor: operations on objects it does not own, each of which must fail and count

  task automatic part_foreign_core();
    logic [4:0] opcodes[8] = '{OP_OBJ_POST, OP_OBJ_TAKE, OP_OBJ_TRY_TAKE, OP_OBJ_SET, OP_OBJ_CLEAR,
                               OP_OBJ_WAIT, OP_OBJ_ARRIVE, OP_OBJ_READ};
    int unsigned targets[11] = '{PartRingFirst, PartRingFirst + 1, PartRingFirst + 2, PartRingFirst + 3,
                                 PartBarrier, PartVault, PartFlag, PartOffLow, PartOffHigh, PartLightObject,
                                 PartBarrier};
    int unsigned count = 1 + ($urandom_range(3) == 0 ? $urandom_range(3) : 0);
    source_t sources[$];
    tag_t tags[$];
    string what[$];
    core_rsp_t rsp;
    for (int unsigned n = 0; n < count; n++) begin
      source_t source = dom_source(PartAggressor, $urandom_range(7));
      int unsigned index = targets[$urandom_range(10)];
      logic [4:0] opcode = opcodes[$urandom_range(7)];
      sources.push_back(source);
      tags.push_back(part_object(PartForeignPort, opcode, index, $urandom_range(6), source));
      what.push_back($sformatf("%s on object %0d", op_name(opcode), index));
      part_foreign++;
    end
    foreach (tags[i]) begin
      part_wait(sources[i], tags[i], rsp);
      if (rsp.status != ST_ERROR || rsp.data != '0)
        env.error($sformatf("aggressor %s of another domain: %s data %016h, expected ERROR data 0", what[i],
                            rsp.status.name(), rsp.data));
    end
    env.hit("part_foreign_core");
  endtask

  function automatic logic [AxiDataWidth-1:0] part_amount(count_t amount);
    return {$urandom, amount};
  endfunction

  // Write beats: every burst has at least one foreign beat, so it answers SLVERR
  task automatic part_foreign_write();
    axi_id_t id = dom_id(PartAggressor, 3);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned first;
    int unsigned beats;
    bit incr = 1;
    int unsigned foreign;
    dma_burst b;
    case ($urandom_range(4))
      0: begin
        first = PartRingFirst + $urandom_range(PartRings - 1);
        beats = 1;
        foreign = 1;
      end
      1: begin
        first = $urandom_range(1) ? PartBarrier : PartVault;
        beats = 3;
        incr = 0;
        foreign = 3;
      end
      2: begin
        first = PartFlag;
        beats = 2;
        foreign = 2;
      end
      3: begin
        first = PartPostFirst + 1;
        beats = 2;
        foreign = 1;
      end
      default: begin
        first = PartRingFirst;
        beats = PartRings + 1;
        foreign = PartRings + 1;
      end
    endcase
    for (int unsigned i = 0; i < beats; i++) begin
      data.push_back(part_amount(first == PartFlag ? 32'($urandom_range(1)) : 32'(1 + $urandom_range(2))));
      strobes.push_back('1);
    end
    part_foreign += foreign;
    b = u_axi.write_burst(PartForeignChannel, id, dma_addr(first), 3'd3,
                          incr ? AXI_BURST_INCR : AXI_BURST_FIXED, data, strobes);
    u_axi.wait_done(b, 200_000);
    if (b.done && b.resp != AXI_RESP_SLVERR)
      env.error($sformatf("aggressor write burst of %0d beats from object %0d: %s, expected SLVERR", beats,
                          first, b.resp.name()));
    env.hit("part_foreign_beat");
  endtask

  // Read beats: foreign beats answer SLVERR with data 0, own beats the state
  task automatic part_foreign_read();
    axi_id_t id = dom_id(PartAggressor, 3);
    int unsigned first;
    int unsigned beats;
    bit incr = 1;
    dma_burst b;
    case ($urandom_range(3))
      0: begin
        first = PartRingFirst;
        beats = PartRings;
      end
      1: begin
        first = $urandom_range(1) ? PartBarrier : PartFlag;
        beats = 4 + $urandom_range(4);
        incr = 0;
      end
      2: begin
        first = PartOffHigh;
        beats = 4;
      end
      // An own beat beside a foreign one. The post object is left out, because a read of it
      // waits behind the long reads while the flood posts, and the model then has to place it
      // among every post of that time.
      default: begin
        first = PartPostFirst + 1;
        beats = 2;
      end
    endcase
    b = u_axi.read_burst(PartForeignChannel, id, dma_addr(first), beats, 3'd3, incr ? AXI_BURST_INCR : AXI_BURST_FIXED);
    u_axi.wait_done(b, 200_000);
    for (int unsigned i = 0; i < beats; i++) begin
      int unsigned index = incr ? first + i : first;
      bit own = index >= PartParkFirst && index < PartOffHigh;
      if (!own) part_foreign++;
      if (!b.done) continue;
      if (!own && (b.rresp[i] != AXI_RESP_SLVERR || b.rdata[i] != '0))
        env.error($sformatf("aggressor read beat of object %0d of another domain: %s data %016h", index,
                            b.rresp[i].name(), b.rdata[i]));
      if (own && b.rresp[i] != AXI_RESP_OKAY)
        env.error($sformatf("aggressor read beat of its own object %0d: %s", index, b.rresp[i].name()));
    end
    env.hit("part_foreign_beat");
  endtask

  task automatic part_agg_foreign();
    while (part_flooding) begin
      case ($urandom_range(5))
        0: part_foreign_write();
        1: part_foreign_read();
        default: part_foreign_core();
      endcase
      wait_cycles(10 + $urandom_range(60));
    end
    part_flood_live--;
  endtask

  // Light domain: a few atomics, object operations, an arm and a doorbell post now and then

  task automatic part_light_check(string what, core_rsp_t rsp, status_e expected = ST_OK);
    if (rsp.status == expected) return;
    part_light_bad++;
    env.error($sformatf("light domain %s: %s, expected %s", what, rsp.status.name(), expected.name()));
  endtask

  task automatic part_light_object(logic [4:0] opcode, count_t amount, string what);
    source_t source = dom_source(PartLight, $urandom_range(3));
    core_rsp_t rsp;
    tag_t tag = part_object(PartLightPort, opcode, PartLightObject, amount, source);
    part_wait(source, tag, rsp);
    part_light_check(what, rsp);
  endtask

  task automatic part_light();
    source_t source;
    core_rsp_t rsp;
    tag_t tag;
    part_arm_t arm;
    dma_burst b;
    while (part_flooding) begin
      wait_cycles(200 + $urandom_range(600));
      source = dom_source(PartLight, 4 + $urandom_range(3));
      tag = part_send(PartLightPort, OP_AMO_ADD, SIZE_64,
                      make_addr(part_light_lines[$urandom_range(1)], word_idx_t'($urandom), 1'b0),
                      64'($urandom_range(100)), source);
      part_wait(source, tag, rsp);
      part_light_check("atomic", rsp);

      part_light_object(OP_OBJ_POST, 2, "POST");
      part_light_object(OP_OBJ_TAKE, 1, "TAKE");
      part_light_object(OP_OBJ_TRY_TAKE, 1, "TRY_TAKE");
      part_light_object(OP_OBJ_READ, 0, "READ");

      arm = part_arm(PartLightPort, dom_source(PartLight, 7), part_line_take());
      part_arm_settle(arm);
      push_notice(arm.line);
      part_wait(arm.source, arm.tag, rsp, 20_000);
      part_light_check("arm woken by a notice", rsp);
      part_line_free(arm.line);

      b = u_axi.write_burst(PartLightChannel, dom_id(PartLight, 0), dma_addr(PartLightDoorbell), 3'd3,
                            AXI_BURST_INCR, '{part_amount(1)}, '{'1});
      u_axi.wait_done(b, 200_000);
      if (!b.done || b.resp != AXI_RESP_OKAY) begin
        part_light_bad++;
        env.error("light domain doorbell post refused");
      end
      b = u_axi.read_burst(PartLightChannel, dom_id(PartLight, 1), dma_addr(PartLightDoorbell), 1, 3'd3,
                           AXI_BURST_INCR);
      u_axi.wait_done(b, 200_000);
      if (!b.done || b.rresp[0] != AXI_RESP_OKAY) begin
        part_light_bad++;
        env.error("light domain doorbell read refused");
      end
      part_round("light");
    end
    part_flood_live--;
  endtask

  // End checks

  task automatic part_expect_record(int unsigned index, domain_t d, obj_mode_e mode, logic generation,
                                    count_t count, ring_idx_t head, string what);
    obj_state_t state;
    dom_cmd_read(index, state);
    if (state.domain != d || state.mode != mode || state.generation != generation || state.waiters ||
        state.count != count || (mode == MODE_RING && state.head != head))
      env.error($sformatf("%s: OBJ_CMD READ of object %0d gives domain %0d mode %0d gen %0d waiters %0d count %0d head %0d, expected domain %0d mode %0d gen %0d count %0d head %0d",
                          what, index, state.domain, state.mode, state.generation, state.waiters, state.count,
                          state.head, d, mode, generation, count, head));
  endtask

  task automatic part_check_end();
    logic [31:0] data;
    ring_idx_t head;
    core_rsp_t rsp;
    tag_t tag;
    source_t source = dom_source(PartVictim, 6);

    // Every frame finished, every slot handed out once, in order, and the rings empty
    foreach (part_frame_done[c])
      if (part_frame_done[c] != part_frames)
        env.error($sformatf("victim core %0d finished %0d of %0d frames", c, part_frame_done[c], part_frames));
    for (int r = 0; r < PartRings; r++) begin
      int unsigned index = PartRingFirst + r;
      head = ring_index_after(part_ring_head[r], part_ring_quota[r], part_ring_size[r]);
      if (part_ring_taken[r] != part_ring_quota[r] || part_ring_posted[r] != part_ring_quota[r])
        env.error($sformatf("victim ring %0d: %0d slots posted, %0d taken, expected %0d", r, part_ring_posted[r],
                            part_ring_taken[r], part_ring_quota[r]));
      if (env.model.ring_slots(index) != part_ring_taken[r])
        env.error($sformatf("victim ring %0d: the model saw %0d slots handed out, the cores took %0d", r,
                            env.model.ring_slots(index), part_ring_taken[r]));
      foreach (part_ring_state[r][slot])
        if (part_ring_state[r][slot] != SLOT_FREE)
          env.error($sformatf("victim ring %0d: slot %0d left %s", r, slot, part_ring_state[r][slot].name()));
      part_expect_record(index, PartVictim, MODE_RING, 1'b0, '0, head, "victim ring at the end");
    end
    part_expect_record(PartBarrier, PartVictim, MODE_BARRIER, 1'(part_frames % 2), '0, '0,
                       "victim frame barrier at the end");

    // Objects that only the aggressor touched are as configured
    part_expect_record(PartVault, PartVictim, MODE_CREDIT, 1'b0, PartVaultCount, '0, "victim vault");
    part_expect_record(PartFlag, PartVictim, MODE_FLAG, 1'b0, 1, '0, "victim flag");
    tag = part_object(PartVictimAtomicPort, OP_OBJ_READ, PartVault, '0, source);
    part_wait(source, tag, rsp);
    if (rsp.status != ST_OK || rsp.data != obj_read_value(MODE_CREDIT, 1'b0, 0, PartVaultCount))
      env.error($sformatf("victim READ of its vault: %s data %016h", rsp.status.name(), rsp.data));
    dma_check_shadow("after the partitioned scenario");

    // Domain errors: exactly the aggressor's foreign operations, none logged
    for (int d = 0; d < NumDomains; d++)
      csr_expect(RegDomainViolation0 + 12'(4 * d), d == PartAggressor ? part_foreign : 0, '1,
                 $sformatf("(DOMAIN_VIOLATION[%0d] after %0d foreign operations of domain %0d)", d, part_foreign,
                           PartAggressor));
    dom_check_violations("after the partitioned scenario");
    csr_read(RegIrqStatus, data);
    if (data[2] !== 1'b1 || data[0] !== 1'b0)
      env.error($sformatf("IRQ_STATUS %08h after domain errors only: DOMAIN must be set, ERROR clear", data));
    dom_expect_no_log("after domain errors only");
    dom_check_irq("after the partitioned scenario");
    if (irq_error !== 1'b1) env.error("irq_error_o low with IRQ_STATUS.DOMAIN and its enable set");
    obj_check_thresh("after the partitioned scenario");
    obj_check_error_count("after the partitioned scenario");
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "after the partitioned scenario");
  endtask

  task automatic test_dom_partition();
    longint unsigned start;
    obj_start(24);
    env.model.mon_settle_cycles = 400;
    env.model.mon_wake_bound = 400;
    env.rsp_ready_pct = 55 + $urandom_range(40);
    dma_backpressure(40, 95);
    part_frames = 4 + $urandom_range(2);
    part_stage_max = 2 + $urandom_range(10);
    $display("partition mix: %0d frames, responses %0d%%, B %0d%%, R %0d%%, W %0d%%, stage up to %0d cycles",
             part_frames, env.rsp_ready_pct, u_axi.b_ready_pct, u_axi.r_ready_pct, u_axi.w_valid_pct,
             part_stage_max);
    part_setup();
    part_foreign = 0;
    part_victim_bad = 0;
    part_light_bad = 0;
    part_agg_retries = 0;
    part_rounds.delete();

    // Victim frames, with every flood running beside them
    part_flooding = 1;
    part_live = 3 * PartRings;
    part_flood_live = 9;
    for (int r = 0; r < PartRings; r++) begin
      automatic int core = r;
      fork
        part_victim_core(core);
        part_victim_channel(2 * core);
        part_victim_channel(2 * core + 1);
      join_none
    end
    fork
      part_victim_atomics(0);
      part_victim_atomics(1);
      part_agg_parks();
      part_agg_memory();
      part_agg_reads(PartReadChannel);
      part_agg_reads(PartReadChannel + 1);
      part_agg_posts();
      part_agg_foreign();
      part_light();
    join_none

    start = env.cycle;
    while (part_live > 0 && env.cycle - start < 1_500_000) @(posedge clk);
    $display("victim frames done after %0d cycles", env.cycle - start);
    if (part_live > 0) env.error($sformatf("victim frames stuck, %0d victim threads running", part_live));
    part_flooding = 0;
    while (part_flood_live > 0 && env.cycle - start < 1_700_000) @(posedge clk);
    if (part_flood_live > 0) env.error($sformatf("%0d flood threads did not stop", part_flood_live));
    dma_wait_idle(200_000);
    wait_quiet();

    foreach (part_rounds[name]) $display("%s: %0d rounds", name, part_rounds[name]);
    $display("aggressor: %0d foreign operations, %0d RETRY; %0d doorbell beats in all", part_foreign,
             part_agg_retries, u_axi.w_transfers + u_axi.r_transfers);
    if (part_victim_bad != 0) env.error($sformatf("the victim got %0d refused or failed answers", part_victim_bad));
    if (part_light_bad != 0) env.error($sformatf("the light domain got %0d refused or failed answers", part_light_bad));
    if (env.model.obj_wakes_ok == 0) env.error("no take was parked and woken");
    part_check_end();
    require_cover("part_pool_cap_retry");
    require_cover("part_tracker_cap_retry");
    require_cover("part_monitor_overflow");
    require_cover("part_monitor_retry");
    require_cover("part_foreign_core");
    require_cover("part_foreign_beat");
    require_cover("part_long_read");
    require_cover("part_victim_grant_wraps");
    require_cover("response_backpressure");
    flush_and_check();
  endtask

  initial begin
    wait (part_selected >= 0);
    test_dom_partition();
    test_done = 1;
  end
