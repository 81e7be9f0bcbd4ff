// Tests of tb_group, selected with +test=<name>

  // Epochs advance by one at every configuration of a barrier
  epoch_t epoch_next[NumCombined];
  bit epochs_drawn = 0;

  function automatic epoch_t new_epoch(int unsigned b);
    if (!epochs_drawn) begin
      foreach (epoch_next[i]) epoch_next[i] = epoch_t'($urandom);
      epochs_drawn = 1;
    end
    epoch_next[b] = epoch_next[b] + 1;
    return epoch_next[b];
  endfunction

  function automatic cluster_mask_t random_mask(int unsigned root, int unsigned size);
    int unsigned order[$];
    cluster_mask_t mask = cluster_mask_t'(1 << root);
    for (int c = 0; c < NumClusters; c++) if (c != int'(root)) order.push_back(c);
    order.shuffle();
    for (int unsigned i = 0; i + 1 < size; i++) mask[order[i]] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned members(cluster_mask_t mask);
    int unsigned n = 0;
    for (int c = 0; c < NumClusters; c++) if (mask[c]) n++;
    return n;
  endfunction

  // Random phases: several combined barriers with random roots and masks, local
  // barriers and credit objects, each participant running a number of rounds

  typedef struct {
    int unsigned combined;
    int unsigned locals;
    int unsigned credits;
    int unsigned rounds_min;
    int unsigned rounds_max;
    int unsigned dma_pct;
    int unsigned dma_only_pct;
    int unsigned slow_pct;
  } phase_t;

  // One participant of a barrier: a core or a doorbell channel of a cluster
  typedef struct {
    int cluster;
    bit dma;
    int unit;
  } slot_t;

  group_barrier phase_barriers[$];
  int unsigned phase_rounds[$];
  int unsigned phase_keys[$];

  task automatic end_of_phase_checks();
    group_barrier bar;
    int unsigned rounds;
    for (int i = 0; i < phase_barriers.size(); i++) begin
      bar = phase_barriers[i];
      rounds = phase_rounds[i];
      if (bar.rounds_done() != rounds)
        group.error($sformatf("%s: %0d rounds seen released everywhere, %0d run", bar.name,
                              bar.rounds_done(), rounds));
      for (int c = 0; c < NumClusters; c++) begin
        if (!bar.member(c)) continue;
        obj_expect(c, bar.object, MODE_BARRIER, 1'(rounds % 2), 0, 0, bar.limit[c],
                   $sformatf("after %0d rounds of %s", rounds, bar.name));
        if (bar.combined)
          link_state_expect(c, bar.object, c == int'(bar.root) ? 1'(rounds % 2) : 1'((rounds - 1) % 2),
                            $sformatf("after %0d rounds of %s", rounds, bar.name));
      end
    end
  endtask

  bit core_used[NumClusters][GroupCores];
  bit channel_used[NumClusters][NumChannels];

  // A free core or channel of a cluster, or -1
  function automatic int free_unit(int c, bit dma);
    for (int i = 0; i < int'(dma ? NumChannels : GroupCores); i++)
      if (dma ? !channel_used[c][i] : !core_used[c][i]) begin
        if (dma) channel_used[c][i] = 1;
        else core_used[c][i] = 1;
        return i;
      end
    return -1;
  endfunction

  function automatic bit has_core(slot_t list[$], int c);
    foreach (list[i]) if (list[i].cluster == c && !list[i].dma) return 1;
    return 0;
  endfunction

  task automatic run_phase(phase_t p, int unsigned phase);
    int unsigned indices[$];
    int unsigned plan_root[$];
    cluster_mask_t plan_mask[$];
    slot_t slots[int unsigned][$];
    int unsigned speed_min[NumClusters];
    int unsigned speed_max[NumClusters];
    int unsigned limits[NumClusters];
    group_barrier bar;
    int unsigned rounds;

    phase_barriers.delete();
    phase_rounds.delete();
    phase_keys.delete();
    free_threads();
    foreach (core_used[c, i]) core_used[c][i] = 0;
    foreach (channel_used[c, i]) channel_used[c][i] = 0;
    for (int c = 0; c < NumClusters; c++) begin
      bit slow = $urandom_range(99) < p.slow_pct;
      speed_min[c] = slow ? 20 : 0;
      speed_max[c] = slow ? 150 : 10;
    end
    for (int b = 0; b < NumCombined; b++) indices.push_back(b);
    indices.shuffle();

    // Every member gets one participant, a core or a doorbell channel. A member whose
    // first participant is a doorbell stays doorbell-only, sometimes with a second channel.
    for (int k = 0; k < int'(p.combined); k++) begin
      int unsigned b = indices[k];
      int unsigned root = $urandom_range(NumClusters - 1);
      cluster_mask_t mask = random_mask(root, $urandom_range(NumClusters, 2));
      plan_root.push_back(root);
      plan_mask.push_back(mask);
      for (int c = 0; c < NumClusters; c++) begin
        bit dma = $urandom_range(99) < p.dma_pct;
        int unit;
        if (!mask[c]) continue;
        unit = free_unit(c, dma);
        if (unit < 0) begin
          dma = !dma;
          unit = free_unit(c, dma);
        end
        slots[b].push_back('{cluster: c, dma: dma, unit: unit});
        if (dma && $urandom_range(99) < p.dma_only_pct) begin
          unit = free_unit(c, 1);
          if (unit >= 0) slots[b].push_back('{cluster: c, dma: 1, unit: unit});
        end
      end
    end

    // Remaining cores join a barrier of their cluster that has cores there, and a
    // doorbell channel joins some of those members too
    for (int c = 0; c < NumClusters; c++)
      for (int i = 0; i < int'(GroupCores); i++) begin
        int unsigned choices[$];
        int unsigned b;
        if (core_used[c][i] || (p.locals > 0 && $urandom_range(99) < 30)) continue;
        for (int k = 0; k < int'(p.combined); k++)
          if (plan_mask[k][c] && has_core(slots[indices[k]], c)) choices.push_back(indices[k]);
        if (choices.size() == 0) continue;
        b = choices[$urandom_range(choices.size() - 1)];
        core_used[c][i] = 1;
        slots[b].push_back('{cluster: c, dma: 0, unit: i});
        if ($urandom_range(99) < p.dma_pct / 2) begin
          int unit = free_unit(c, 1);
          if (unit >= 0) slots[b].push_back('{cluster: c, dma: 1, unit: unit});
        end
      end

    // Configure every combined barrier before any participant starts
    for (int k = 0; k < int'(p.combined); k++) begin
      int unsigned b = indices[k];
      for (int c = 0; c < NumClusters; c++) limits[c] = 0;
      foreach (slots[b][s]) limits[slots[b][s].cluster]++;
      configure_combined(b, plan_root[k], plan_mask[k], new_epoch(b), limits, bar);
      phase_barriers.push_back(bar);
      phase_rounds.push_back($urandom_range(p.rounds_max, p.rounds_min));
      phase_keys.push_back(b);
    end

    // Local barriers on free cores, and credit objects fed by doorbells
    for (int k = 0; k < int'(p.locals); k++) begin
      int c = $urandom_range(NumClusters - 1);
      int unsigned object = 16 + phase * 8 + k;
      int unsigned cores[$];
      for (int i = 0; i < int'(GroupCores); i++) if (!core_used[c][i]) cores.push_back(i);
      if (cores.size() == 0) continue;
      cores.shuffle();
      while (cores.size() > 1 + $urandom_range(3)) void'(cores.pop_back());
      foreach (cores[i]) core_used[c][cores[i]] = 1;
      obj_write(c, object, MODE_BARRIER, 0, cores.size());
      bar = group.model.configure_local(c, object, cores.size());
      phase_barriers.push_back(bar);
      phase_rounds.push_back($urandom_range(p.rounds_max, p.rounds_min));
      phase_keys.push_back(1000 + k);
      foreach (cores[i]) slots[1000 + k].push_back('{cluster: c, dma: 0, unit: cores[i]});
    end

    // Participants
    foreach (phase_barriers[k]) begin
      int unsigned key = phase_keys[k];
      bar = phase_barriers[k];
      rounds = phase_rounds[k];
      foreach (slots[key][s]) begin
        int c = slots[key][s].cluster;
        if (slots[key][s].dma) begin
          bit dma_only = !has_core(slots[key], c);
          if (dma_only) group.model.hit("doorbell_only_member");
          start_dma(c, slots[key][s].unit, bar, rounds, dma_only ? 2 : 1, speed_min[c] / 2,
                    speed_max[c] / 2);
        end else begin
          start_core(c, slots[key][s].unit, bar, rounds, speed_min[c], speed_max[c]);
        end
      end
    end
    for (int k = 0; k < int'(p.credits); k++) begin
      int c = $urandom_range(NumClusters - 1);
      int unsigned object = 200 + phase * 8 + k;
      int channel = free_unit(c, 1);
      if (channel < 0) continue;
      obj_write(c, object, MODE_CREDIT, 0, 32'd100_000);
      group.model.configure_credit(c, object, 0);
      start_credit(c, object, channel, 2 + $urandom_range(3), 10 + $urandom_range(20));
    end

    // Atomics and arms beside the barriers
    if (mixed_operations > 0) start_mixed_traffic();

    wait_participants(2_000_000);
    wait_quiet();
    end_of_phase_checks();
    for (int k = 0; k < int'(p.combined); k++) deconfigure_combined(phase_barriers[k]);
    group.model.forget_answered();
  endtask

  // Takers on the directed port and one doorbell channel that posts what they take
  task automatic credit_thread(int c, int unsigned object, int unsigned takes, int unsigned amount);
    source_t source;
    tag_t tag;
    group_request r;
    thread_id(c, DirectedPort, source, tag);
    for (int unsigned n = 0; n < takes; n++) begin
      wait_cycles($urandom_range(40));
      r = group.model.take(c, DirectedPort, source, tag, object, amount);
      group.model.send(r);
      group.push_beat(c, DirectedPort, obj_beat(OP_OBJ_TAKE, object, source, tag, amount));
      while (!r.answered && !r.lost) @(posedge clk);
      if (r.lost || r.status != ST_OK) break;
    end
    running--;
  endtask

  task automatic credit_poster(int c, int unsigned object, int channel, int unsigned total);
    group_request r;
    while (total > 0) begin
      int unsigned amount = 1 + $urandom_range(total > 4 ? 3 : total - 1);
      wait_cycles($urandom_range(120));
      r = group.model.post_ring(c, channel, object, amount);
      group.model.send(r);
      group.dma_queue[c].push_back(r);
      while (!r.answered && !r.lost) @(posedge clk);
      if (r.lost) break;
      total -= amount;
    end
    running--;
  endtask

  task automatic start_credit(int c, int unsigned object, int channel, int unsigned takers,
                              int unsigned takes);
    int unsigned total = 0;
    for (int unsigned t = 0; t < takers; t++) begin
      int unsigned amount = 1 + $urandom_range(2);
      total += amount * takes;
      running++;
      fork
        credit_thread(c, object, takes, amount);
      join_none
    end
    running++;
    fork
      credit_poster(c, object, channel, total);
    join_none
  endtask

  task automatic random_fabric(int unsigned delay_max, int unsigned stall_permille, int unsigned stall_max);
    group.delay_min = 1;
    group.delay_max = delay_max;
    group.stall_permille = stall_permille;
    group.stall_min = 2;
    group.stall_max = stall_max;
  endtask

  // Frame scenario: 32 cores and doorbell participants over several combined barriers,
  // with at least 1,000 generations over all barriers
  task automatic test_frame();
    phase_t p = '{combined: 5, locals: 0, credits: 0, rounds_min: 70, rounds_max: 80, dma_pct: 25,
                  dma_only_pct: 40, slow_pct: 50};
    random_fabric(60, 10, 150);
    for (int c = 0; c < NumClusters; c++) group.rsp_ready_pct[c] = 70 + 10 * c;
    group.req_valid_pct = 80;
    group.dma_valid_pct = 80;
    group.dma_b_ready_pct = 80;
    for (int phase = 0; phase < 3; phase++) run_phase(p, phase);
    fork
      expect_error_count(0, 0, "after the frames");
      expect_error_count(1, 0, "after the frames");
      expect_error_count(2, 0, "after the frames");
      expect_error_count(3, 0, "after the frames");
    join
    metric("frame_generations", real'(group.model.generations()), "generations", ">=", 1000.0);
    require_cover("arrival_before_other_release");
    require_cover("arrive_next_while_release_owed");
    require_cover("ring_while_held");
    require_cover("doorbell_only_member");
    for (int n = 2; n <= NumClusters; n++) require_cover($sformatf("mask_of_%0d_clusters", n));
    for (int c = 0; c < NumClusters; c++) require_cover($sformatf("root_%0d", c));
    if (u_fabric.reordered == 0) group.error("the fabric never delivered out of order");
  endtask

  // Random combined and local barriers with credits, random fabric and knobs
  task automatic test_random();
    phase_t p;
    int unsigned phases = 2 + $urandom_range(2);
    random_fabric(20 + $urandom_range(100), $urandom_range(20), 10 + $urandom_range(200));
    for (int c = 0; c < NumClusters; c++) group.rsp_ready_pct[c] = 50 + $urandom_range(50);
    group.req_valid_pct = 50 + $urandom_range(50);
    group.dma_valid_pct = 50 + $urandom_range(50);
    group.dma_b_ready_pct = 50 + $urandom_range(50);
    for (int phase = 0; phase < int'(phases); phase++) begin
      p = '{combined: 2 + $urandom_range(5), locals: $urandom_range(3), credits: $urandom_range(3),
            rounds_min: 10, rounds_max: 40, dma_pct: $urandom_range(40), dma_only_pct: $urandom_range(60),
            slow_pct: $urandom_range(60)};
      run_phase(p, phase);
    end
    fork
      expect_error_count(0, 0, "after the random phases");
      expect_error_count(1, 0, "after the random phases");
      expect_error_count(2, 0, "after the random phases");
      expect_error_count(3, 0, "after the random phases");
    join
    $display("random: %0d phases, %0d generations", phases, group.model.generations());
  endtask

  // Directed scenarios

  // Arrivals of the given cores of one cluster for one round
  task automatic arrive_cores(int c, int unsigned first, int unsigned count, group_barrier bar,
                              int unsigned round, ref group_request list[$]);
    group_request r;
    for (int unsigned i = first; i < first + count; i++) begin
      send_arrival(c, i % GroupCores, bar, round, r);
      list.push_back(r);
    end
  endtask

  // One whole round: every participant of every member arrives and is released
  task automatic full_round(group_barrier bar, int unsigned round, string what);
    group_request list[$];
    free_threads();
    for (int c = 0; c < NumClusters; c++)
      if (bar.member(c)) arrive_cores(c, 0, bar.limit[c], bar, round, list);
    wait_answered(list);
    if (count_status(list, ST_OK) != list.size())
      group.error($sformatf("%s: %0d of %0d arrivals answered OK", what, count_status(list, ST_OK),
                            list.size()));
  endtask

  task automatic expect_all(group_request list[$], status_e status, string what);
    if (count_status(list, status) != list.size())
      group.error($sformatf("%s: %0d of %0d answered %s", what, count_status(list, status), list.size(),
                            status.name()));
  endtask

  task automatic expect_none_answered(group_request list[$], string what);
    if (count_answered(list) != 0)
      group.error($sformatf("%s: %0d of %0d already answered", what, count_answered(list), list.size()));
  endtask

  task automatic expect_clean_logs(cluster_mask_t mask, string what);
    for (int c = 0; c < NumClusters; c++) if (mask[c]) expect_error_count(c, 0, what);
  endtask

  // DR-15: abort by OBJ_CMD WRITE or PARITY_INJECT at a member or the root, with arrivals
  // parked in every cluster and one member's count complete at the root
  task automatic test_abort(bit parity, bit at_root);
    int unsigned b = 5;
    int unsigned root = 2;
    int target = at_root ? 2 : 1;
    int complete = 3;
    int unsigned limits[NumClusters];
    group_barrier bar;
    group_request parked[$];
    err_code_e codes[$];
    int unsigned tags[$];
    addr_t addrs[$];
    string what = $sformatf("abort by %s at the %s", parity ? "PARITY_INJECT" : "OBJ_CMD WRITE",
                            at_root ? "root" : "member");

    random_fabric(60, 10, 60);
    foreach (limits[c]) limits[c] = 3;
    configure_combined(b, root, 4'b1111, new_epoch(b), limits, bar);
    full_round(bar, 0, "round before the abort");

    // Round 1: two of three parked everywhere, cluster 3 complete and its ARRIVE counted
    free_threads();
    for (int c = 0; c < NumClusters; c++) arrive_cores(c, 0, c == complete ? 3 : 2, bar, 1, parked);
    wait_accepted(parked);
    wait_link_quiet();
    if (bar.arrive_sent[complete] != 2)
      group.error($sformatf("%s: cluster %0d sent %0d ARRIVEs, expected 2", what, complete,
                            bar.arrive_sent[complete]));
    expect_none_answered(parked, what);
    clear_all_errors();

    // Trigger
    group.model.abort_expected(bar);
    if (parity) begin
      logic [31:0] mode;
      count_t count;
      count_t limit;
      csr_write(target, RegEccInject, 32'h1);
      obj_read(target, b, mode, count, limit);
      if (group.single_on) group.single[target].obj_mark_parity(b);
      obj_read(target, b, mode, count, limit);
      if (mode[2:0] != MODE_OFF || count != 0 || limit != 0)
        group.error($sformatf("%s: OBJ_CMD READ of the bad record loaded mode %0d count %0d limit %0d",
                              what, mode[2:0], count, limit));
    end else begin
      obj_write(target, b, MODE_BARRIER, 0, 3);
    end
    wait_answered(parked);
    expect_all(parked, ST_ERROR, what);
    wait_quiet();

    // ABORT messages: from the member to the root, then from the root to the others
    for (int s = 0; s < NumClusters; s++)
      for (int d = 0; d < NumClusters; d++) begin
        int unsigned expected = 0;
        if (at_root) expected = s == int'(root) && d != int'(root);
        else if (s == target) expected = d == int'(root);
        else if (s == int'(root)) expected = d != int'(root) && d != target;
        if (bar.abort_sent[s * NumClusters + d] != expected)
          group.error($sformatf("%s: %0d ABORTs from %0d to %0d, expected %0d", what,
                                bar.abort_sent[s * NumClusters + d], s, d, expected));
      end

    // Entries disabled, objects off (the target keeps what it was written), logs
    for (int c = 0; c < NumClusters; c++) begin
      link_reg_expect(c, b, 0, 32'h0, 32'h1, "ENABLE after the abort");
      link_reg_expect(c, b, 1, 32'h0, 32'h2f00, "owed bits after the abort");
      if (c == target && !parity) obj_expect(c, b, MODE_BARRIER, 0, 0, 0, 3, "rewritten by the abort");
      else obj_expect(c, b, MODE_OFF, 0, 0, 0, 0, "after the abort");
      codes.delete();
      tags.delete();
      addrs.delete();
      codes.push_back(ERR_ABORT);
      tags.push_back(0);
      addrs.push_back(obj_addr(b));
      if (c == target) begin
        codes.push_back(parity ? ERR_ECC : ERR_RECONFIG);
        tags.push_back(0);
        addrs.push_back(obj_addr(b));
      end
      expect_error_count(c, c == target ? 2 : 1, what);
      expect_error_info(c, codes, tags, addrs, what);
    end

    // Software configures again with a new epoch, and the barrier works
    deconfigure_combined(bar);
    configure_combined(b, root, 4'b1111, new_epoch(b), limits, bar);
    full_round(bar, 0, "first round after the abort");
    full_round(bar, 1, "second round after the abort");
    wait_quiet();
  endtask

  // OBJ_CMD WRITE of a combined barrier at one cluster, with a LINK_CFG write of the same
  // entry queued right behind it when delay is negative, or delay cycles after it
  task automatic abort_cmd_with_cfg(int c, int unsigned b, int delay, logic [31:0] data, logic [3:0] strb);
    logic [31:0] unused;
    logic slverr;
    int unsigned cmd_handle;
    int unsigned cfg_handle;
    int unsigned cmd_ticket;
    int unsigned cfg_ticket;
    csr_write(c, RegObjIndex, 32'(b));
    csr_write(c, RegObjMode, 32'(MODE_BARRIER));
    csr_write(c, RegObjCount, 0);
    csr_write(c, RegObjLimit, 3);
    csr_write(c, RegObjThreshold, '0);
    if (group.single_on) cmd_handle = group.single[c].obj_cmd_start(1, b, MODE_BARRIER, 0, 3, '0, group.cycle);
    cmd_ticket = apb_issue(c, 1, RegObjCmd, 32'd2, 4'hf);
    if (delay < 0) cfg_ticket = apb_issue(c, 1, RegLinkCfg0 + 12'(4 * b), data, strb);
    apb_wait(c, cmd_ticket, unused, slverr);
    if (slverr) group.error($sformatf("cluster %0d: OBJ_CMD WRITE of object %0d answered PSLVERR", c, b));

    // The queued write's setup phase follows the command's access phase at once
    if (delay < 0 && group.single_on)
      cfg_handle = group.single[c].link_reg_start(tb_pkg::LINK_REG_CFG_WRITE, b, data, strb, group.cycle);
    if (group.single_on) group.single[c].obj_cmd_done(cmd_handle, 0, '0);
    if (delay >= 0) begin
      wait_cycles(delay);
      link_cfg_raw(c, b, data, strb);
      return;
    end
    apb_wait(c, cfg_ticket, unused, slverr);
    if (slverr)
      group.error($sformatf("cluster %0d: LINK_CFG[%0d] write %08h strobes %04b answered PSLVERR", c, b, data, strb));
    if (group.single_on) group.single[c].link_reg_done(cfg_handle, slverr, '0);
    group.model.link_cfg_written(c, b);
  endtask

  // An abort and a LINK_CFG write of one cluster's entry with only some byte strobes set,
  // swept against each other one cycle at a time. The write puts back the values that the
  // EPOCH byte or the two upper bytes hold. Without received, the abort starts at the
  // written cluster with an OBJ_CMD WRITE. With it, the abort starts at a member and the
  // fabric holds the ABORT that reaches the written cluster until the sweep lets it go.
  // Either way every parked arrival of every cluster must end with ERROR.
  task automatic test_abort_cfg_race(bit received);
    int unsigned b = 9;
    int unsigned limits[NumClusters];
    int unsigned runs = 0;
    int unsigned failed = 0;
    int low = received ? -4 : -1;
    int high = 5;
    int root;
    int origin;
    int racer;
    int source;
    logic [31:0] noise;
    logic [3:0] strb;
    epoch_t epoch;
    logic [31:0] data;
    int unsigned errors_before;
    int unsigned stranded;
    group_barrier bar;
    group_request parked[$];
    string trigger;
    string place;
    string verdict;
    string what;
    foreach (limits[c]) limits[c] = 3;
    random_fabric(12, 0, 1);

    for (int role = 0; role < 2; role++)
      for (int delay = low; delay <= high; delay++) begin
        root = $urandom_range(NumClusters - 1);
        origin = (root + 1 + int'($urandom_range(2))) % NumClusters;
        noise = $urandom;
        strb = runs % 2 ? 4'b1100 : 4'b0100;
        epoch = new_epoch(b);
        data = {noise[31:20], epoch, noise[15:0]};
        errors_before = group.errors;
        parked.delete();

        // The written cluster is the root or a member, and with received it is not the origin
        if (role != 0) racer = root;
        else if (!received) racer = origin;
        else if ((origin + 1) % NumClusters == root) racer = (origin + 2) % NumClusters;
        else racer = (origin + 1) % NumClusters;
        if (!received) origin = racer;
        source = racer == root ? origin : root;
        trigger = "OBJ_CMD WRITE";
        if (received) trigger = "ABORT received";
        place = "member";
        if (racer == root) place = "root";
        verdict = "pass";
        what = $sformatf("%s at cluster %0d (%s), root %0d, strobes %04b %0d cycles after it", trigger, racer, place,
                         root, strb, delay);

        configure_combined(b, root, 4'b1111, epoch, limits, bar);
        free_threads();
        for (int c = 0; c < NumClusters; c++) arrive_cores(c, 0, 2, bar, 0, parked);
        wait_accepted(parked);
        wait_link_quiet();
        expect_none_answered(parked, what);

        // The race
        group.model.abort_expected(bar);
        if (!received) begin
          abort_cmd_with_cfg(racer, b, delay, data, strb);
        end else begin
          group.hold(int'(LINK_ABORT), b, source, racer);
          obj_write(origin, b, MODE_BARRIER, 0, 3);
          wait_held(1);
          fork
            begin
              wait_cycles(delay < 0 ? -delay : 0);
              group.let_go(0);
            end
            begin
              wait_cycles(delay > 0 ? delay : 0);
              link_cfg_raw(racer, b, data, strb);
            end
          join
        end

        // Every parked arrival of every cluster answered ERROR, every entry disabled
        for (int n = 0; n < 3000 && count_answered(parked) < parked.size(); n++) @(posedge clk);
        stranded = parked.size() - count_answered(parked);
        if (stranded != 0)
          group.error($sformatf("%s: %0d of %0d parked arrivals left without an answer", what, stranded,
                                parked.size()));
        if (count_status(parked, ST_ERROR) != count_answered(parked))
          group.error($sformatf("%s: %0d arrivals answered, %0d of them ERROR", what, count_answered(parked),
                                count_status(parked, ST_ERROR)));
        for (int c = 0; c < NumClusters; c++)
          if (c == racer)
            link_reg_expect(c, b, 0, link_cfg_value(0, root, 4'b1111, epoch), '1, {what, ": written entry"});
          else link_reg_expect(c, b, 0, 32'h0, 32'h1, {what, ": ENABLE"});

        // Software takes the barrier down, which answers what the abort left parked
        deconfigure_combined(bar);
        wait_answered(parked);
        wait_quiet();
        runs++;
        if (group.errors != errors_before) begin
          failed++;
          verdict = "FAIL";
        end
        $display("race %s: %0d of %0d arrivals answered by the abort, %s", what, parked.size() - stranded,
                 parked.size(), verdict);
      end
    $display("abort and partial LINK_CFG write: %0d runs, %0d failed", runs, failed);
  endtask

  // DR-16: the pool full of parked arrivals and takes when the completing arrival comes,
  // with the cluster as a member and then as the root
  task automatic test_full_pool();
    int unsigned credit = 100;
    int c = 1;
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned b = 6 + pass;
      int unsigned root = pass == 0 ? 0 : 1;
      int unsigned limits[NumClusters];
      group_barrier bar;
      group_request arrivals[$];
      group_request takes[$];
      group_request extra;
      group_request completer;
      group_request r;
      source_t source;
      tag_t tag;
      string what = $sformatf("full pool at the %s", pass == 0 ? "member" : "root");

      random_fabric(40, 0, 1);
      free_threads();
      limits = '{0, 0, 0, 0};
      limits[0] = 1;
      limits[1] = 8;
      configure_combined(b, root, 4'b0011, new_epoch(b), limits, bar);
      obj_write(c, credit, MODE_CREDIT, 0, 1000);
      group.model.configure_credit(c, credit, 0);

      // Seven parked arrivals and 57 parked takes fill the 64 entries
      arrive_cores(c, 0, 7, bar, 0, arrivals);
      wait_accepted(arrivals);
      for (int n = 0; n < NumWaiters - 7; n++) begin
        thread_id(c, DirectedPort, source, tag);
        r = group.model.take(c, DirectedPort, source, tag, credit, 1);
        group.model.send(r);
        group.push_beat(c, DirectedPort, obj_beat(OP_OBJ_TAKE, credit, source, tag, 1));
        takes.push_back(r);
      end
      wait_accepted(takes);
      wait_cycles(100);
      expect_none_answered(takes, what);

      // The pool is full: one more take gets RETRY
      thread_id(c, DirectedPort, source, tag);
      extra = group.model.directed(c, DirectedPort, source, tag, credit, ST_RETRY, 1, '0);
      group.model.send(extra);
      group.push_beat(c, DirectedPort, obj_beat(OP_OBJ_TAKE, credit, source, tag, 1));
      wait_answered('{extra});

      // The completing arrival takes no entry and is kept
      send_arrival(c, 7, bar, 0, completer);
      arrivals.push_back(completer);
      wait_accepted('{completer});
      wait_cycles(300);
      expect_none_answered(arrivals, what);
      if (root != 1 && bar.arrive_sent[1] != 1)
        group.error($sformatf("%s: no ARRIVE from cluster 1 after its completing arrival", what));

      // The other member arrives, every arrival is released, then the takes get their credits
      arrive_cores(0, 0, 1, bar, 0, arrivals);
      wait_answered(arrivals);
      expect_all(arrivals, ST_OK, what);
      for (int n = 0; n < 3; n++) begin
        r = group.model.post_ring(c, n, credit, 19);
        group.model.send(r);
        group.dma_queue[c].push_back(r);
      end
      wait_answered(takes);
      expect_all(takes, ST_OK, what);
      full_round(bar, 1, $sformatf("%s, next round", what));
      wait_quiet();
      deconfigure_combined(bar);
      credit++;
    end
    expect_clean_logs(4'b1111, "after the full pool passes");
  endtask

  // DR-17: the entries are disabled and the object rewritten while the released list is
  // still walked, with the response channel stalled
  task automatic test_walk_reconfigure();
    int unsigned b = 9;
    int c = 2;
    int unsigned limits[NumClusters];
    group_barrier bar;
    group_request arrivals[$];
    group_request root_arrival[$];
    int unsigned woken;
    bit done = 0;

    random_fabric(30, 0, 1);
    limits = '{1, 0, 8, 0};
    configure_combined(b, 0, 4'b0101, new_epoch(b), limits, bar);
    full_round(bar, 0, "round before the walk");
    clear_all_errors();

    free_threads();
    arrive_cores(c, 0, 8, bar, 1, arrivals);
    wait_accepted(arrivals);
    wait_cycles(200);
    group.rsp_stall[c] = 1;
    arrive_cores(0, 0, 1, bar, 1, root_arrival);
    wait_answered(root_arrival);

    // Let two wakes out, then stall again
    wait_cycles(100);
    woken = count_answered(arrivals);
    group.rsp_stall[c] = 0;
    while (count_answered(arrivals) < woken + 2) @(posedge clk);
    group.rsp_stall[c] = 1;
    wait_cycles(20);
    if (count_answered(arrivals) == arrivals.size())
      group.error("walk_reconfigure: every wake left before the reconfiguration, the case was not reached");
    else group.model.hit("reconfigure_during_walk");

    // Reconfigure under the stalled walk, and let the channel run once the writes are done
    // or a long time has passed
    fork
      begin
        bar.flushing = 0;
        fork
          disable_member(0, b, bar.mask);
          disable_member(2, b, bar.mask);
        join
        group.model.disable_combined(b);
        fork
          wait_unowed(0, b, bar.mask);
          wait_unowed(2, b, bar.mask);
        join
        fork
          rewrite_member(0, b, bar.mask, 1);
          rewrite_member(2, b, bar.mask, 8);
        join
        done = 1;
      end
      begin
        for (int n = 0; n < 3000 && !done; n++) @(posedge clk);
        group.rsp_stall[c] = 0;
      end
    join
    group.rsp_stall[c] = 0;
    wait_answered(arrivals);
    expect_all(arrivals, ST_OK, "released list walked across the reconfiguration");
    wait_quiet();
    expect_error_count(c, 0, "after the reconfiguration under the walk");

    configure_combined(b, 0, 4'b0101, new_epoch(b), limits, bar);
    full_round(bar, 0, "first round after the reconfiguration");
    wait_quiet();
  endtask

  // DR-13: a member met by doorbells only, ringing the next frame before the release
  task automatic test_doorbell_only_member();
    int unsigned b = 11;
    int unsigned limits[NumClusters];
    int unsigned rounds = 80;
    group_barrier bar;
    group_request rings[$];
    group_request extra;
    group_request arrivals[$];
    group_request r;
    link_msg_t held;
    err_code_e codes[$] = '{ERR_DOORBELL};
    int unsigned tags[$] = '{0};
    addr_t addrs[$];

    random_fabric(80, 10, 120);
    group.rsp_ready_pct = '{90, 90, 90, 90};
    limits = '{4, 0, 3, 2};
    configure_combined(b, 0, 4'b1101, new_epoch(b), limits, bar);
    for (int i = 0; i < 4; i++) start_core(0, i, bar, rounds, 20, 120);
    for (int i = 0; i < 2; i++) start_core(3, i, bar, rounds, 0, 100);
    for (int i = 0; i < 3; i++) start_dma(2, i, bar, rounds, 2, 0, 10);
    wait_participants(2_000_000);
    wait_quiet();
    require_cover("ring_while_held", rounds / 2);
    expect_clean_logs(4'b1111, "after the doorbell-only frames");

    // Held with the count at the limit, the next ring fails
    clear_all_errors();
    group.hold(int'(LINK_RELEASE), b, 0, 2);
    free_threads();
    arrive_cores(0, 0, 4, bar, rounds, arrivals);
    arrive_cores(3, 0, 2, bar, rounds, arrivals);
    for (int i = 0; i < 6; i++) begin
      r = group.model.ring(2, i % 3, bar);
      group.model.send(r);
      group.dma_queue[2].push_back(r);
      rings.push_back(r);
    end
    wait_answered(arrivals);
    expect_all(arrivals, ST_OK, "cores of the round whose RELEASE to the doorbells is held");
    wait_answered(rings);
    wait_held(1);
    extra = group.model.ring(2, 3, bar);
    extra.expect_error = 1;
    group.model.send(extra);
    group.dma_queue[2].push_back(extra);
    wait_answered('{extra});
    wait_cycles(50);
    addrs.push_back(obj_addr(b));
    expect_error_count(2, 1, "after a ring past the limit while held");
    expect_error_info(2, codes, tags, addrs, "after a ring past the limit while held");

    // The held RELEASE completes the next generation at once
    arrivals.delete();
    arrive_cores(0, 0, 4, bar, rounds + 1, arrivals);
    arrive_cores(3, 0, 2, bar, rounds + 1, arrivals);
    wait_cycles(200);
    expect_none_answered(arrivals, "the round after a held RELEASE");
    group.let_go();
    wait_answered(arrivals);
    expect_all(arrivals, ST_OK, "the round completed by the RELEASE operation");
    wait_quiet();
    expect_clean_logs(4'b1011, "after the doorbell-only passes");
  endtask

  // DR-14: ARRIVE, RELEASE and ABORT of an old epoch delivered after a reconfiguration
  task automatic test_old_epoch();
    int unsigned b = 3;
    int unsigned limits[NumClusters];
    group_barrier bar;
    group_request list[$];
    group_request waiting[$];
    link_msg_t old;

    random_fabric(30, 0, 1);
    limits = '{2, 2, 1, 0};
    configure_combined(b, 0, 4'b0111, new_epoch(b), limits, bar);
    full_round(bar, 0, "round before the old ARRIVE");

    // ARRIVE of cluster 1 held across the reconfiguration
    group.hold(int'(LINK_ARRIVE), b, 1, 0);
    free_threads();
    arrive_cores(1, 0, 2, bar, 1, list);
    wait_held(1);
    old = held_message(0);
    arrive_cores(0, 2, 2, bar, 1, list);
    arrive_cores(2, 0, 1, bar, 1, list);
    wait_accepted(list);
    wait_cycles(200);
    deconfigure_combined(bar);
    wait_answered(list);
    expect_all(list, ST_ERROR, "arrivals flushed by the reconfiguration");
    configure_combined(b, 0, 4'b0111, new_epoch(b), limits, bar);
    clear_all_errors();
    list.delete();
    arrive_cores(0, 4, 2, bar, 0, waiting);
    arrive_cores(2, 1, 1, bar, 0, waiting);
    wait_accepted(waiting);
    group.let_go();
    wait_cycles(300);
    expect_none_answered(waiting, "after the old ARRIVE");
    expect_link_drop(0, DROP_EPOCH, old, "old-epoch ARRIVE");
    expect_clean_logs(4'b0110, "old-epoch ARRIVE");
    arrive_cores(1, 2, 2, bar, 0, waiting);
    wait_answered(waiting);
    expect_all(waiting, ST_OK, "round after the old ARRIVE");

    // RELEASE to cluster 2 held across the reconfiguration
    waiting.delete();
    group.hold(int'(LINK_RELEASE), b, 0, 2);
    free_threads();
    for (int c = 0; c < 3; c++) arrive_cores(c, 0, limits[c], bar, 1, list);
    wait_held(1);
    old = held_message(0);
    wait_cycles(200);
    deconfigure_combined(bar);
    wait_answered(list);
    configure_combined(b, 0, 4'b0111, new_epoch(b), limits, bar);
    clear_all_errors();
    list.delete();
    arrive_cores(2, 3, 1, bar, 0, waiting);
    wait_accepted(waiting);
    group.let_go();
    wait_cycles(300);
    expect_none_answered(waiting, "after the old RELEASE");
    expect_link_drop(2, DROP_EPOCH, old, "old-epoch RELEASE");
    expect_clean_logs(4'b0011, "old-epoch RELEASE");
    arrive_cores(0, 4, 2, bar, 0, waiting);
    arrive_cores(1, 4, 2, bar, 0, waiting);
    wait_answered(waiting);
    expect_all(waiting, ST_OK, "round after the old RELEASE");

    // ABORT of cluster 1 held across the reconfiguration
    waiting.delete();
    group.hold(int'(LINK_ABORT), b, 1, 0);
    free_threads();
    arrive_cores(0, 0, 1, bar, 1, list);
    arrive_cores(1, 0, 1, bar, 1, list);
    wait_accepted(list);
    wait_cycles(100);
    group.model.abort_expected(bar);
    obj_write(1, b, MODE_BARRIER, 0, limits[1]);
    wait_held(1);
    old = held_message(0);
    deconfigure_combined(bar);
    wait_answered(list);
    expect_all(list, ST_ERROR, "arrivals flushed by the abort and the reconfiguration");
    configure_combined(b, 0, 4'b0111, new_epoch(b), limits, bar);
    clear_all_errors();
    list.delete();
    group.let_go();
    wait_cycles(300);
    expect_link_drop(0, DROP_EPOCH, old, "old-epoch ABORT");
    expect_clean_logs(4'b0110, "old-epoch ABORT");
    full_round(bar, 0, "round after the old ABORT");
    link_reg_expect(0, b, 0, 32'h1, 32'h1, "ENABLE after the old ABORT");
    wait_quiet();
  endtask

  // Reset of the whole group with messages in the fabric, then a new epoch. A core
  // arrival and an old message are offered from the first cycle after the reset.
  task automatic test_group_reset();
    phase_t p = '{combined: 4, locals: 0, credits: 0, rounds_min: 1000, rounds_max: 1000, dma_pct: 20,
                  dma_only_pct: 30, slow_pct: 30};
    int unsigned old_total;
    int unsigned first = NumClusters;
    group_barrier bar;
    group_request early;
    group_request arrivals[$];
    int unsigned limits[NumClusters];
    source_t source;
    tag_t tag;
    logic [31:0] id;

    random_fabric(200, 0, 1);
    fork
      run_phase(p, 0);
    join_none
    while (group.pool.size() < 4 || group.cycle < test_start_cycle + 3000) @(posedge clk);
    group.hold_all();
    $display("group reset at cycle %0d with %0d messages in the fabric", group.cycle, group.pool.size());
    disable fork;

    // Reset with a core arrival and one old message offered through it
    group.hold_in_reset[1 * GroupRequesters + DirectedPort] = 1;
    group.beat_queue[1 * GroupRequesters + DirectedPort].delete();
    group.push_beat(1, DirectedPort, obj_beat(OP_OBJ_ARRIVE, 2, 5'd17, 6'd1));
    foreach (group.pool[i])
      if (group.pool[i].msg.destination != 1) begin
        first = group.pool[i].msg.destination;
        group.pool[i].held = 0;
        group.pool[i].due = 0;
        break;
      end
    running = 0;
    #1;
    group_reset(4);
    early = group.model.directed(1, DirectedPort, 5'd17, 6'd1, 2, ST_RETRY, 1, '0);
    group.model.send(early);
    early.accepted = 0;
    for (int c = 0; c < NumClusters; c++) csr_expect(c, RegClusterId, c, 32'h3, "CLUSTER_ID after reset");
    wait_answered('{early});
    group.hold_in_reset[1 * GroupRequesters + DirectedPort] = 0;
    fork
      wait_sweep(0);
      wait_sweep(1);
      wait_sweep(2);
      wait_sweep(3);
    join

    // New configuration, then the rest of the old messages
    free_threads();
    foreach (limits[c]) limits[c] = 2;
    configure_combined(12, 3, 4'b1111, new_epoch(12), limits, bar);
    group.let_go(5);
    wait_quiet();
    old_total = 0;
    for (int c = 0; c < NumClusters; c++) begin
      link_msg_t m = group.first_old_delivered[c];
      link_drop_e reason = (group.first_old_cycle[c] < bar.config_cycle || m.barrier != 12) ?
          DROP_DISABLED : DROP_EPOCH;
      old_total += group.delivered_before_reset[c];
      expect_error_count(c, group.delivered_before_reset[c], "after the old messages");
      if (group.delivered_before_reset[c] > 0)
        expect_link_drop_info(c, reason, m, "first old message after the reset");
    end
    if (first == NumClusters || group.delivered_before_reset[first] == 0)
      group.error("no old message was offered in the first cycle after the reset");
    $display("group_reset: %0d old messages dropped after the reset", old_total);
    full_round(bar, 0, "first round after the group reset");
    full_round(bar, 1, "second round after the group reset");
    wait_quiet();
  endtask

  task automatic expect_link_drop_info(int c, link_drop_e reason, link_msg_t m, string what);
    err_code_e codes[$] = '{ERR_LINK};
    int unsigned tags[$] = '{int'(reason)};
    addr_t addrs[$] = '{addr_t'(m)};
    expect_error_info(c, codes, tags, addrs, what);
  endtask

  // Mixed traffic: far atomics and monitor arms in every cluster beside the combined barriers.
  // Each cluster has its own lines. Line 0 holds a 64-bit AMOADD counter (word 0) and a
  // 64-bit CAS counter (word 3), line 1 a 32-bit AMOADD counter and a 32-bit CAS counter in
  // the two halves of word 6. Lines 2 and 3 are written only by the home's caching cores,
  // line 8 + n is private to core n and line 16 + n is never written after the setup.

  localparam int unsigned NoticeLines = 2;
  localparam int unsigned NoticeLineBase = 2;
  localparam int unsigned PrivateLineBase = 8;
  localparam int unsigned QuietLineBase = 16;
  localparam int unsigned PrivateWords[2] = '{1, 6};

  // An arm has read its value this long after its acceptance, and a woken arm answers this
  // long after the notice. Both are generous for a home of at most 24 cycles.
  localparam int unsigned ArmSettleCycles = 300;
  localparam int unsigned WakeLimitCycles = 1000;
  localparam int unsigned ArmLimitCycles = 40_000;
  localparam int unsigned TimeoutSlackCycles = 1000;

  int unsigned mixed_operations = 0;
  int unsigned mixed_arms = 0;
  shared_counter counters[NumClusters][4];
  data_t private_value[NumClusters][GroupCores][2];
  data_t quiet_value[NumClusters][GroupCores];
  data_t notice_history[int unsigned][$];
  data_t cas_seen[NumClusters][GroupCores][2];
  data_t add_seen[NumClusters][GroupCores];
  int unsigned mixed_running[NumClusters];
  int unsigned arms_running[NumClusters];

  // Statistics
  int unsigned adds_done;
  int unsigned cas_done[2];
  int unsigned cas_written[2];
  int unsigned private_done;
  int unsigned arms_woken;
  int unsigned arms_at_once;
  int unsigned arms_timed_out;
  int unsigned counter_arms_woken;
  int unsigned counter_arms_at_once;
  int unsigned counter_arms_timed_out;
  int unsigned home_stores;
  int unsigned home_loads;

  function automatic addr_t mixed_addr(int c, int unsigned line, int unsigned word, bit upper = 0);
    return (addr_t'(c + 1) << 24) | (addr_t'(line) << LineOffsetWidth) | (addr_t'(word) << 3) |
        (addr_t'(upper) << 2);
  endfunction

  function automatic line_t mixed_line(int c, int unsigned line);
    return line_t'(mixed_addr(c, line, 0) >> LineOffsetWidth);
  endfunction

  function automatic int unsigned notice_key(int c, int unsigned line, int unsigned word);
    return (c * NoticeLines + line) * WordsPerLine + word;
  endfunction

  function automatic int unsigned home_recalls(int c);
    case (c)
      0: return g_cluster[0].u_cluster.u_home.recalls;
      1: return g_cluster[1].u_cluster.u_home.recalls;
      2: return g_cluster[2].u_cluster.u_home.recalls;
      default: return g_cluster[3].u_cluster.u_home.recalls;
    endcase
  endfunction

  // Memory requests

  task automatic memory_send(int c, int core, source_t source, tag_t tag, opcode_e opcode,
                             size_e size, addr_t addr, data_t data, data_t data_new, arg_t arg,
                             output group_request r);
    core_req_t beat = '0;
    r = group.model.memory(c, core, source, tag, opcode, size, addr);
    group.model.send(r);
    beat.opcode = opcode;
    beat.size = size;
    beat.addr = addr;
    beat.data = data;
    beat.arg = arg;
    beat.source = source;
    beat.tag = tag;
    group.push_beat(c, core, beat);
    if (r.beats == 2) begin
      beat.opcode = OP_CAS_NEW;
      beat.data = data_new;
      group.push_beat(c, core, beat);
    end
  endtask

  task automatic atomic(int c, int core, opcode_e opcode, size_e size, addr_t addr, data_t data,
                        data_t data_new, output group_request r);
    memory_send(c, core, source_t'(core + GroupCores), '1, opcode, size, addr, data, data_new, '0,
                r);
    while (!r.answered && !r.lost) @(posedge clk);
    if (r.lost) return;
    if (r.status != ST_OK)
      group.error($sformatf("%s: %s data %016h, expected OK", r.text(), r.status.name(), r.data));
    else if (size == SIZE_32 && r.data[63:32] != {32{r.data[31]}})
      group.error($sformatf("%s: data %016h is not sign-extended", r.text(), r.data));
  endtask

  // The counter's value through an AMOADD of 0
  task automatic read_counter(int c, shared_counter counter, output data_t value);
    group_request r;
    atomic(c, 0, OP_AMO_ADD, counter.size, counter.addr,
           counter.size == SIZE_64 ? '0 : {32'($urandom), 32'h0}, '0, r);
    value = r.data & counter.mask;
  endtask

  task automatic counter_add(int c, int core, shared_counter counter);
    group_request r;
    data_t amount = 64'(1 + $urandom_range(4095));
    if (counter.size == SIZE_64 && $urandom_range(7) == 0) amount = {24'h0, 32'($urandom), 8'h1};
    atomic(c, core, OP_AMO_ADD, counter.size, counter.addr,
           counter.size == SIZE_64 ? amount : {32'($urandom), amount[31:0]}, '0, r);
    if (r.lost || r.status != ST_OK) return;
    counter.olds.push_back(r.data & counter.mask);
    counter.amounts.push_back(amount);
    if (counter.size == SIZE_64) add_seen[c][core] = r.data + amount;
    adds_done++;
  endtask

  // One attempt of a CAS loop that adds one, from the value the core saw last
  task automatic counter_cas(int c, int core, shared_counter counter, int slot);
    group_request r;
    data_t seen = cas_seen[c][core][slot];
    data_t next = (seen + 1) & counter.mask;
    if (counter.size == SIZE_64) atomic(c, core, OP_CAS, SIZE_64, counter.addr, seen, next, r);
    else atomic(c, core, OP_CAS, SIZE_32, counter.addr, {next[31:0], seen[31:0]}, '0, r);
    if (r.lost || r.status != ST_OK) return;
    cas_done[slot]++;
    if ((r.data & counter.mask) == seen) begin
      counter.olds.push_back(seen);
      cas_seen[c][core][slot] = next;
      cas_written[slot]++;
    end else begin
      counter.failed_olds.push_back(r.data & counter.mask);
      cas_seen[c][core][slot] = r.data & counter.mask;
    end
  endtask

  function automatic data_t random_operand();
    case ($urandom_range(5))
      0: return 64'($urandom_range(16));
      1: return -64'($urandom_range(16));
      2: return 64'h8000_0000_0000_0000;
      3: return {32'($urandom), 32'h8000_0000};
      default: return {32'($urandom), 32'($urandom)};
    endcase
  endfunction

  // Any atomic on a word of the core's own line, answered exactly as the test computes it
  task automatic private_atomic(int c, int core);
    opcode_e ops[10] = '{OP_AMO_SWAP, OP_AMO_ADD, OP_AMO_XOR, OP_AMO_AND, OP_AMO_OR, OP_AMO_MIN,
                         OP_AMO_MAX, OP_AMO_MINU, OP_AMO_MAXU, OP_CAS};
    int slot = $urandom_range(1);
    opcode_e opcode = ops[$urandom_range(9)];
    size_e size = $urandom_range(1) == 1 ? SIZE_64 : SIZE_32;
    logic upper = size == SIZE_32 && $urandom_range(1) == 1;
    data_t word = private_value[c][core][slot];
    data_t data = random_operand();
    data_t data_new = random_operand();
    data_t response;
    data_t next;
    group_request r;
    if (opcode == OP_CAS && $urandom_range(2) != 0) begin
      if (size == SIZE_64) data = word;
      else data[31:0] = upper ? word[63:32] : word[31:0];
    end
    amo_result(opcode, size, upper, word, data, data_new, response, next);
    atomic(c, core, opcode, size, mixed_addr(c, PrivateLineBase + core, PrivateWords[slot], upper),
           data, data_new, r);
    if (r.lost || r.status != ST_OK) return;
    if (r.data != response)
      group.error($sformatf("%s on a word holding %016h: data %016h, expected %016h", r.text(), word,
                            r.data, response));
    private_value[c][core][slot] = next;
    private_done++;
  endtask

  task automatic atomic_thread(int c, int core, int unsigned operations);
    for (int unsigned n = 0; n < operations; n++) begin
      int unsigned draw = $urandom_range(99);
      wait_cycles($urandom_range(20));
      if (draw < 30) counter_add(c, core, counters[c][0]);
      else if (draw < 45) counter_add(c, core, counters[c][2]);
      else if (draw < 60) counter_cas(c, core, counters[c][1], 0);
      else if (draw < 75) counter_cas(c, core, counters[c][3], 1);
      else private_atomic(c, core);
    end
    mixed_running[c]--;
  endtask

  // Arms

  // Waits for the arm's answer. Once a notice of its line comes ArmSettleCycles after the
  // arm was accepted, the arm must answer within WakeLimitCycles.
  task automatic wait_arm(int c, group_request r, bit check_wake, output bit answered);
    line_t line = r.addr[AddrWidth-1:LineOffsetWidth];
    longint unsigned start = group.cycle;
    longint unsigned deadline = 0;
    answered = 0;
    while (!r.answered && !r.lost) begin
      @(posedge clk);
      if (check_wake && r.accepted && deadline == 0 && group.last_notice[c].exists(line) &&
          group.last_notice[c][line] >= r.accept_cycle + ArmSettleCycles)
        deadline = group.last_notice[c][line] + WakeLimitCycles;
      if (deadline != 0 && group.cycle > deadline && !r.answered) begin
        group.error($sformatf("lost wake: %s accepted at cycle %0d not answered %0d cycles after a notice of its line at cycle %0d",
                              r.text(), r.accept_cycle, WakeLimitCycles, deadline - WakeLimitCycles));
        return;
      end
      if (group.cycle - start > ArmLimitCycles && !r.answered) begin
        group.error($sformatf("%s not answered after %0d cycles", r.text(), ArmLimitCycles));
        return;
      end
    end
    answered = r.answered;
  endtask

  // Wait on a word of a notice line for a store by the home's caching cores
  task automatic notice_arm(int c, int core);
    int unsigned line = $urandom_range(NoticeLines - 1);
    int unsigned word = $urandom_range(WordsPerLine - 1);
    int unsigned key = notice_key(c, line, word);
    int unsigned first = notice_history[key].size() - 1;
    size_e size = $urandom_range(1) == 1 ? SIZE_64 : SIZE_32;
    logic upper = size == SIZE_32 && $urandom_range(1) == 1;
    data_t expected = location(size, upper, notice_history[key][first]);
    group_request r;
    bit answered;
    bit known = 0;
    memory_send(c, core, source_t'(core + 2 * GroupCores), '1, OP_ARM, size,
                mixed_addr(c, NoticeLineBase + line, word, upper),
                size == SIZE_64 ? expected : {32'($urandom), expected[31:0]}, '0, '0, r);
    wait_arm(c, r, 1, answered);
    if (!answered) return;
    if (r.status != ST_OK) begin
      group.error($sformatf("%s without timeout: %s data %016h, expected OK", r.text(),
                            r.status.name(), r.data));
      return;
    end
    if (r.data == '0) begin
      arms_woken++;
      return;
    end
    for (int i = first; i < notice_history[key].size(); i++)
      if (location(size, upper, notice_history[key][i]) == r.data) known = 1;
    if (!known)
      group.error($sformatf("%s expecting %016h: data %016h, which the word did not hold since the arm was sent",
                            r.text(), expected, r.data));
    arms_at_once++;
  endtask

  // Wait on the core's quiet word, which nobody writes, so the arm times out
  task automatic timeout_arm(int c, int core);
    arg_t ticks = arg_t'(1 + $urandom_range(3));
    size_e size = $urandom_range(1) == 1 ? SIZE_64 : SIZE_32;
    logic upper = size == SIZE_32 && $urandom_range(1) == 1;
    data_t expected = location(size, upper, quiet_value[c][core]);
    longint unsigned elapsed;
    group_request r;
    bit answered;
    memory_send(c, core, source_t'(core + 2 * GroupCores), '1, OP_ARM, size,
                mixed_addr(c, QuietLineBase + core, core, upper),
                size == SIZE_64 ? expected : {32'($urandom), expected[31:0]}, '0, ticks, r);
    wait_arm(c, r, 0, answered);
    if (!answered) return;
    elapsed = r.answer_cycle - r.accept_cycle;
    if (r.status != ST_TIMEOUT || r.data != '0)
      group.error($sformatf("%s timeout %0d on a word nobody writes: %s data %016h, expected TIMEOUT",
                            r.text(), ticks, r.status.name(), r.data));
    else if (elapsed < (longint'(ticks) - 1) * TickDivReset ||
             elapsed > longint'(ticks) * TickDivReset + TimeoutSlackCycles)
      group.error($sformatf("%s timeout %0d: TIMEOUT %0d cycles after acceptance, TICK_DIV %0d",
                            r.text(), ticks, elapsed, TickDivReset));
    else arms_timed_out++;
  endtask

  // Wait on the 64-bit AMOADD counter, from the value the core saw last
  task automatic counter_arm(int c, int core);
    shared_counter counter = counters[c][0];
    group_request r;
    bit answered;
    memory_send(c, core, source_t'(core + 2 * GroupCores), '1, OP_ARM, SIZE_64, counter.addr,
                add_seen[c][core], '0, arg_t'(2 + $urandom_range(2)), r);
    wait_arm(c, r, 0, answered);
    if (!answered) return;
    if (r.status == ST_TIMEOUT && r.data == '0) counter_arms_timed_out++;
    else if (r.status == ST_OK && r.data == '0) counter_arms_woken++;
    else if (r.status == ST_OK) begin
      counter.armed_values.push_back(r.data);
      counter_arms_at_once++;
    end else begin
      group.error($sformatf("%s: %s data %016h, expected OK or TIMEOUT", r.text(), r.status.name(),
                            r.data));
    end
  endtask

  task automatic arm_thread(int c, int core, int unsigned arms);
    for (int unsigned n = 0; n < arms; n++) begin
      int unsigned draw = $urandom_range(99);
      wait_cycles($urandom_range(300, 50));
      if (draw < 50) notice_arm(c, core);
      else if (draw < 80) timeout_arm(c, core);
      else counter_arm(c, core);
    end
    arms_running[c]--;
    mixed_running[c]--;
  endtask

  // Home accesses

  task automatic home_store(int c, int unsigned line, int unsigned word, int core, data_t value);
    int unsigned applied = group.stores_applied[c];
    group.home_job(c, HOME_STORE, mixed_line(c, line), word_idx_t'(word), core, value);
    while (group.stores_applied[c] == applied) @(posedge clk);
    home_stores++;
  endtask

  // A caching core stores to a notice line and gives the line up again, so that the next
  // store also raises a notice. Loads of the counter lines recall them from the ASU.
  task automatic home_writer(int c);
    while (arms_running[c] > 0) begin
      int unsigned line = $urandom_range(NoticeLines - 1);
      int unsigned word = $urandom_range(WordsPerLine - 1);
      int core = $urandom_range(1);
      data_t value = {32'($urandom), 32'($urandom)};
      wait_cycles($urandom_range(250, 80));
      home_store(c, NoticeLineBase + line, word, core, value);
      notice_history[notice_key(c, line, word)].push_back(value);
      group.home_job(c, HOME_EVICT, mixed_line(c, NoticeLineBase + line), '0, core, '0);
      if ($urandom_range(2) == 0) begin
        group.home_job(c, HOME_LOAD, mixed_line(c, $urandom_range(1)), '0, $urandom_range(1), '0);
        home_loads++;
      end
    end
    mixed_running[c]--;
  endtask

  // One cluster's share of a phase. The lines go back to the home at the end, so that
  // STATUS.IDLE can be reached. Every thread is forked from a task of its own, because in
  // the simulator we use (Verilator 5.052) a forked task that forks a call with its own
  // argument and then waits sees that argument change to the value of a later call.
  task automatic mixed_cluster(int c);
    mixed_running[c] = 2 * GroupCores + 1;
    arms_running[c] = GroupCores;
    for (int core = 0; core < int'(GroupCores); core++) start_memory_threads(c, core);
    start_home_writer(c);
    while (mixed_running[c] > 0) @(posedge clk);
    csr_write(c, RegCtrl, 32'h1);
    running--;
  endtask

  task automatic start_home_writer(int c);
    fork
      home_writer(c);
    join_none
  endtask

  task automatic start_memory_threads(int c, int core);
    fork
      atomic_thread(c, core, mixed_operations);
      arm_thread(c, core, mixed_arms);
    join_none
  endtask

  task automatic start_mixed_cluster(int c);
    running++;
    fork
      mixed_cluster(c);
    join_none
  endtask

  task automatic start_mixed_traffic();
    for (int c = 0; c < NumClusters; c++) start_mixed_cluster(c);
  endtask

  // Known values for every word the arms compare, and the counters' initial values
  task automatic mixed_setup(int c);
    group_request r;
    counters[c][0] = new($sformatf("cluster %0d AMOADD64", c), mixed_addr(c, 0, 0), SIZE_64, 0);
    counters[c][1] = new($sformatf("cluster %0d CAS64", c), mixed_addr(c, 0, 3), SIZE_64, 1);
    counters[c][2] = new($sformatf("cluster %0d AMOADD32", c), mixed_addr(c, 1, 6, 0), SIZE_32, 0);
    counters[c][3] = new($sformatf("cluster %0d CAS32", c), mixed_addr(c, 1, 6, 1), SIZE_32, 1);

    for (int line = 0; line < int'(NoticeLines); line++)
      for (int word = 0; word < int'(WordsPerLine); word++) begin
        data_t value = {32'($urandom), 32'($urandom)};
        home_store(c, NoticeLineBase + line, word, word % 2, value);
        notice_history[notice_key(c, line, word)].push_back(value);
        group.home_job(c, HOME_EVICT, mixed_line(c, NoticeLineBase + line), '0, word % 2, '0);
      end
    for (int core = 0; core < int'(GroupCores); core++) begin
      quiet_value[c][core] = {32'($urandom), 32'($urandom)};
      home_store(c, QuietLineBase + core, core, core % 2, quiet_value[c][core]);
      group.home_job(c, HOME_EVICT, mixed_line(c, QuietLineBase + core), '0, core % 2, '0);
    end

    for (int i = 0; i < 4; i++) read_counter(c, counters[c][i], counters[c][i].initial_value);
    for (int core = 0; core < int'(GroupCores); core++) begin
      for (int slot = 0; slot < 2; slot++) begin
        atomic(c, core, OP_AMO_OR, SIZE_64, mixed_addr(c, PrivateLineBase + core, PrivateWords[slot]),
               '0, '0, r);
        private_value[c][core][slot] = r.data;
        cas_seen[c][core][slot] = counters[c][2 * slot + 1].initial_value;
      end
      add_seen[c][core] = counters[c][0].initial_value;
    end
    csr_write(c, RegCtrl, 32'h1);
  endtask

  // The counters against their serial order, the private words against the test's values
  task automatic mixed_final(int c);
    group_request r;
    for (int i = 0; i < 4; i++) begin
      read_counter(c, counters[c][i], counters[c][i].final_value);
      check_counter(counters[c][i]);
    end
    for (int core = 0; core < int'(GroupCores); core++)
      for (int slot = 0; slot < 2; slot++) begin
        atomic(c, core, OP_AMO_OR, SIZE_64, mixed_addr(c, PrivateLineBase + core, PrivateWords[slot]),
               '0, '0, r);
        if (r.data != private_value[c][core][slot])
          group.error($sformatf("cluster %0d core %0d private word %0d reads %016h, expected %016h", c,
                                core, PrivateWords[slot], r.data, private_value[c][core][slot]));
      end
    csr_write(c, RegCtrl, 32'h1);
    wait_idle(c);
  endtask

  // Sorted by their distance from the initial value, the old values of an AMOADD counter
  // must each be the previous one plus its amount, and those of the CASes that wrote must
  // be the initial value plus 0, 1, 2 and so on. The final value follows the last of them.
  function automatic void check_counter(shared_counter counter);
    int unsigned by_offset[data_t];
    data_t value = counter.initial_value;
    data_t held[data_t];
    data_t offset;
    string what = counter.name;
    foreach (counter.olds[i]) begin
      offset = (counter.olds[i] - counter.initial_value) & counter.mask;
      if (by_offset.exists(offset)) begin
        group.error($sformatf("%s: old value %0h returned twice", what, counter.olds[i]));
        return;
      end
      by_offset[offset] = i;
    end
    held[value] = 1;
    foreach (by_offset[offset_key]) begin
      int unsigned i = by_offset[offset_key];
      if (counter.olds[i] != value) begin
        group.error($sformatf("%s: after %0h the next old value is %0h, expected %0h", what,
                              (value - counter.initial_value) & counter.mask, counter.olds[i], value));
        return;
      end
      value = (value + (counter.cas ? 64'd1 : counter.amounts[i])) & counter.mask;
      held[value] = 1;
    end
    if (counter.final_value != value)
      group.error($sformatf("%s: reads %0h after %0d writes from %0h, expected %0h", what,
                            counter.final_value, counter.olds.size(), counter.initial_value, value));
    foreach (counter.failed_olds[i])
      if (!held.exists(counter.failed_olds[i]))
        group.error($sformatf("%s: a failed CAS returned %0h, which the counter never held", what,
                              counter.failed_olds[i]));
    foreach (counter.armed_values[i])
      if (!held.exists(counter.armed_values[i]))
        group.error($sformatf("%s: an arm returned %0h, which the counter never held", what,
                              counter.armed_values[i]));
  endfunction

  // Two random phases of combined barriers across the clusters, with far atomics and arms
  // of every core of every cluster beside them
  task automatic test_mixed();
    phase_t p;
    random_fabric(20 + $urandom_range(60), $urandom_range(10), 10 + $urandom_range(100));
    for (int c = 0; c < NumClusters; c++) group.rsp_ready_pct[c] = 60 + $urandom_range(40);
    group.req_valid_pct = 60 + $urandom_range(40);
    group.dma_valid_pct = 60 + $urandom_range(40);
    group.dma_b_ready_pct = 60 + $urandom_range(40);
    tb_pkg::env.home_latency_min = 2;
    tb_pkg::env.home_latency_max = 24;
    tb_pkg::env.home_req_ready_pct = 80;
    tb_pkg::env.home_rel_ready_pct = 80;
    foreach (group.single[c]) begin
      group.single[c].mon_settle_cycles = ArmSettleCycles;
      group.single[c].mon_timeout_slack = TimeoutSlackCycles;
    end

    fork
      mixed_setup(0);
      mixed_setup(1);
      mixed_setup(2);
      mixed_setup(3);
    join
    mixed_operations = 24;
    mixed_arms = 4;
    for (int phase = 0; phase < 2; phase++) begin
      p = '{combined: 3 + $urandom_range(2), locals: $urandom_range(1), credits: $urandom_range(1),
            rounds_min: 10, rounds_max: 20, dma_pct: 25, dma_only_pct: 30, slow_pct: 30};
      run_phase(p, phase);
    end
    mixed_operations = 0;
    fork
      mixed_final(0);
      mixed_final(1);
      mixed_final(2);
      mixed_final(3);
    join
    for (int c = 0; c < NumClusters; c++) expect_error_count(c, 0, "after the mixed traffic");

    $display("mixed: %0d generations, %0d AMOADDs, %0d and %0d CASes of 64 and 32 bits (%0d and %0d wrote), %0d private atomics",
             group.model.generations(), adds_done, cas_done[0], cas_done[1], cas_written[0],
             cas_written[1], private_done);
    $display("mixed: notice arms %0d woken and %0d answered at once, %0d timed out, counter arms %0d woken, %0d at once and %0d timed out",
             arms_woken, arms_at_once, arms_timed_out, counter_arms_woken, counter_arms_at_once,
             counter_arms_timed_out);
    $display("mixed: %0d home stores, %0d home loads, recalls %0d %0d %0d %0d", home_stores, home_loads,
             home_recalls(0), home_recalls(1), home_recalls(2), home_recalls(3));
    if (arms_woken == 0 || arms_timed_out == 0)
      group.error("no notice arm was woken or no arm timed out");
    if (cas_written[0] == cas_done[0] || cas_written[1] == cas_done[1] || cas_written[0] == 0 ||
        cas_written[1] == 0)
      group.error("the CAS loops did not see both outcomes at both sizes");
    if (home_recalls(0) + home_recalls(1) + home_recalls(2) + home_recalls(3) == 0)
      group.error("no home recalled a counter line");
  endtask

  task automatic run_test(string name);
    case (name)
      "frame": test_frame();
      "random": test_random();
      "doorbell_only_member": test_doorbell_only_member();
      "old_epoch": test_old_epoch();
      "abort_cmd_member": test_abort(0, 0);
      "abort_cmd_root": test_abort(0, 1);
      "abort_parity_member": test_abort(1, 0);
      "abort_parity_root": test_abort(1, 1);
      "abort_cfg_race_cmd": test_abort_cfg_race(0);
      "abort_cfg_race_received": test_abort_cfg_race(1);
      "full_pool": test_full_pool();
      "walk_reconfigure": test_walk_reconfigure();
      "group_reset": test_group_reset();
      "mixed": test_mixed();
      default: begin
        group.error($sformatf("unknown test %s", name));
      end
    endcase
  endtask
