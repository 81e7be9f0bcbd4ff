// Tests of combined barriers on one instance, with the test playing the other clusters

  string link_test_names[] = '{
    "link_registers",
    "link_member",
    "link_member_held",
    "link_doorbell_member",
    "link_pool_full",
    "link_root",
    "link_root_fast_member",
    "link_drops",
    "link_epoch",
    "link_abort",
    "link_abort_trigger",
    "link_release_race",
    "link_walk_reconfigure",
    "link_reset",
    "link_first_cycle",
    "link_budgets",
    "link_random",
    "link_abort_race",
    "link_stale_release",
    "link_stale_after_trigger",
    "link_doorbell_refused",
    "link_stale_owed",
    "link_cfg_abort_cmd",
    "link_cfg_abort_parity",
    "link_cfg_abort_received"
  };

  function automatic bit link_test(string name);
    foreach (link_test_names[i]) if (link_test_names[i] == name) return 1;
    return 0;
  endfunction

  int link_selected = -1;

  task automatic link_run_test(string name);
    next_line = {2'b01, 32'($urandom)} & ~34'hff_ffff;
    foreach (link_test_names[i]) if (link_test_names[i] == name) link_selected = i;
    wait (test_done);
  endtask

  // Handshakes that the link tests time, all in one count. The ARRIVE budget starts where the
  // object engine takes the arrival, so we look at the ports of the u_sobj instance and at
  // nothing inside it.
  longint unsigned link_engine_cycle = 0;
  longint unsigned link_engine_core[int unsigned];
  longint unsigned link_engine_doorbell[int unsigned];

  // APB phases of the watched LINK_CFG write and OBJ_CMD, and READs of the watched object
  logic [ApbAddrWidth-1:0] link_watch_addr = '1;
  int link_watch_object = -1;
  longint unsigned link_watch_setup = 0;
  longint unsigned link_watch_access = 0;
  longint unsigned link_watch_cmd = 0;
  longint unsigned link_watch_read = 0;
  longint unsigned link_cfg_completed = 0;

  // The casts keep this working on the gate-level netlist, whose ports are plain vectors
  sobj_core_req_t link_engine_req;
  sobj_dbl_req_t  link_engine_dbl;
  assign link_engine_req = sobj_core_req_t'(u_dut.u_sobj.core_req_i);
  assign link_engine_dbl = sobj_dbl_req_t'(u_dut.u_sobj.dbl_req_i);

  always @(posedge clk) begin
    link_engine_cycle++;
    if (apb_req.psel && apb_req.pwrite && apb_req.paddr == link_watch_addr) begin
      if (!apb_req.penable) link_watch_setup = link_engine_cycle;
      else if (apb_rsp.pready) link_watch_access = link_engine_cycle;
    end
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_req.paddr == RegObjCmd && apb_rsp.pready)
      link_watch_cmd = link_engine_cycle;
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready && apb_req.paddr >= RegLinkCfg0 &&
        apb_req.paddr < RegLinkCfg0 + 12'(4 * NumCombined))
      link_cfg_completed = link_engine_cycle;
    if (u_dut.u_sobj.core_valid_i && u_dut.u_sobj.core_ready_o && link_engine_req.op == OP_OBJ_READ &&
        int'(link_engine_req.obj) == link_watch_object)
      link_watch_read = link_engine_cycle;
    if (u_dut.u_sobj.core_valid_i && u_dut.u_sobj.core_ready_o &&
        link_engine_req.op == OP_OBJ_ARRIVE)
      link_engine_core[{link_engine_req.source, link_engine_req.tag}] = link_engine_cycle;
    if (u_dut.u_sobj.dbl_valid_i && u_dut.u_sobj.dbl_ready_o && !link_engine_dbl.read)
      link_engine_doorbell[int'(link_engine_dbl.obj)] = link_engine_cycle;
  end

  // Clusters relative to this one
  function automatic cluster_id_t link_peer(int unsigned offset);
    return cluster_id_t'(int'(cluster_id) + offset);
  endfunction

  function automatic cluster_mask_t link_bit(cluster_id_t cluster);
    return cluster_mask_t'(1) << cluster;
  endfunction

  // Messages

  function automatic link_msg_t link_msg(link_kind_e kind, cluster_id_t source, int unsigned barrier,
                                         epoch_t epoch, logic generation, cluster_id_t destination);
    link_msg_t msg;
    msg.kind = kind;
    msg.destination = destination;
    msg.source = source;
    msg.barrier = combined_idx_t'(barrier);
    msg.epoch = epoch;
    msg.generation = generation;
    return msg;
  endfunction

  function automatic link_msg_t link_to_me(link_kind_e kind, cluster_id_t source, int unsigned barrier,
                                           epoch_t epoch, logic generation);
    return link_msg(kind, source, barrier, epoch, generation, cluster_id);
  endfunction

  function automatic addr_t link_drop_addr(link_msg_t msg);
    return addr_t'(msg);
  endfunction

  // Queue one message, delay cycles after the one before it (or after now)
  function automatic void link_send(link_msg_t msg, int unsigned delay = 0);
    u_link.send(msg, delay);
  endfunction

  // Every queued message accepted, and a few cycles for the table to act on it
  task automatic link_wait_taken(int unsigned settle = 4);
    for (int n = 0; n < 10_000 && !u_link.in_idle(); n++) @(posedge clk);
    if (!u_link.in_idle()) env.error("link_in messages still waiting after 10000 cycles");
    wait_cycles(settle);
  endtask

  task automatic link_deliver(link_msg_t msg, int unsigned settle = 4);
    link_send(msg);
    link_wait_taken(settle);
  endtask

  // Cycle of the last message accepted at link_in
  function automatic longint unsigned link_last_taken();
    return u_link.in_taken.size() ? u_link.in_taken[$].cycle : 0;
  endfunction

  function automatic string link_text(link_msg_t msg);
    return env.model.link_msg_text(msg);
  endfunction

  // The next message of the barrier at link_out, checked field by field. Returns the edge that
  // first saw it valid, or 0 when none came.
  task automatic link_expect_out(link_kind_e kind, cluster_id_t destination, int unsigned barrier,
                                 epoch_t epoch, logic generation, string what,
                                 output longint unsigned cycle, input int unsigned timeout = 1000);
    link_msg_t expected = link_msg(kind, cluster_id, barrier, epoch, generation, destination);
    int found = -1;
    cycle = 0;
    for (int unsigned n = 0; n < timeout && found < 0; n++) begin
      foreach (u_link.out_seen[i])
        if (found < 0 && int'(u_link.out_seen[i].msg.barrier) == barrier) found = i;
      if (found < 0) @(posedge clk);
    end
    if (found < 0) begin
      env.error($sformatf("%s: no message of barrier %0d at link_out, expected %s", what, barrier,
                          link_text(expected)));
      return;
    end
    if (u_link.out_seen[found].msg != expected)
      env.error($sformatf("%s: link_out %s, expected %s", what, link_text(u_link.out_seen[found].msg),
                          link_text(expected)));
    cycle = u_link.out_seen[found].cycle;
    u_link.out_seen.delete(found);
  endtask

  task automatic link_expect_msg(link_kind_e kind, cluster_id_t destination, int unsigned barrier,
                                 epoch_t epoch, logic generation, string what);
    longint unsigned unused;
    link_expect_out(kind, destination, barrier, epoch, generation, what, unused);
  endtask

  // No message at link_out for cycles
  task automatic link_expect_quiet(int unsigned cycles, string what);
    wait_cycles(cycles);
    foreach (u_link.out_seen[i])
      env.error($sformatf("%s: unexpected link_out %s at cycle %0d", what, link_text(u_link.out_seen[i].msg),
                          u_link.out_seen[i].cycle));
    u_link.out_seen.delete();
  endtask

  // Link table registers through the model

  function automatic logic [31:0] link_cfg_word(bit enable, cluster_id_t root, cluster_mask_t mask,
                                                epoch_t epoch);
    return {12'h0, epoch, 4'h0, mask, 2'b00, root, 3'b000, enable};
  endfunction

  task automatic link_cfg_raw(int unsigned barrier, logic [31:0] data, logic [3:0] strb, bit refuse,
                              string what);
    logic slverr;
    int unsigned handle = env.model.link_reg_start(LINK_REG_CFG_WRITE, barrier, data, strb, env.cycle);
    u_apb.write(RegLinkCfg0 + 12'(4 * barrier), data, strb, slverr);
    if (slverr !== refuse)
      env.error($sformatf("%s: LINK_CFG[%0d] write %08h strobes %04b answered PSLVERR %0b, expected %0b",
                          what, barrier, data, strb, slverr, refuse));

    // Past the edge that completed the write, so its cycle has been taken
    #1;
    env.model.link_reg_done(handle, slverr, '0, link_cfg_completed);
  endtask

  task automatic link_cfg_set(int unsigned barrier, bit enable, cluster_id_t root, cluster_mask_t mask,
                              epoch_t epoch, bit refuse = 0);
    link_cfg_raw(barrier, link_cfg_word(enable, root, mask, epoch), 4'hf, refuse,
                 $sformatf("LINK_CFG[%0d] enable %0b root %0d mask %04b epoch %0d", barrier, enable, root,
                           mask, epoch));
  endtask

  task automatic link_reg_read(link_reg_e kind, int unsigned barrier, output logic [31:0] data);
    logic slverr;
    int unsigned handle = env.model.link_reg_start(kind, barrier, '0, '0, env.cycle);
    u_apb.read((kind == LINK_REG_CFG_READ ? RegLinkCfg0 : RegLinkState0) + 12'(4 * barrier), data, slverr);
    if (slverr) env.error($sformatf("%s[%0d] read answered PSLVERR",
                                    kind == LINK_REG_CFG_READ ? "LINK_CFG" : "LINK_STATE", barrier));
    env.model.link_reg_done(handle, slverr, data);
  endtask

  task automatic link_expect_cfg(int unsigned barrier, logic [31:0] expected, string what);
    logic [31:0] data;
    link_reg_read(LINK_REG_CFG_READ, barrier, data);
    if (data !== expected)
      env.error($sformatf("%s: LINK_CFG[%0d] reads %08h, expected %08h", what, barrier, data, expected));
  endtask

  function automatic logic [31:0] link_state_word(logic generation, cluster_mask_t arrived,
                                                  cluster_mask_t owed, bit owed_abort = 0,
                                                  bit local_owed = 0, bit local_abort = 0,
                                                  logic local_generation = 0);
    return {16'h0, local_generation, local_abort, local_owed, owed_abort, owed, arrived, 3'b000,
            generation};
  endfunction

  task automatic link_expect_state(int unsigned barrier, logic [31:0] expected, string what);
    logic [31:0] data;
    link_reg_read(LINK_REG_STATE_READ, barrier, data);
    if (data !== expected)
      env.error($sformatf("%s: LINK_STATE[%0d] reads %08h, expected %08h", what, barrier, data, expected));
  endtask

  // Objects

  function automatic data_t link_read_value(obj_mode_e mode, logic generation, bit waiters, count_t count,
                                            bit held);
    return {26'h0, mode[2], held, waiters, mode[1:0], generation, count};
  endfunction

  // OBJ_CMD READ with OBJ_MODE.HELD
  task automatic link_cmd_read(int unsigned index, output obj_state_t state);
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
    if (mode[31:7] != '0 || mode[3] != 1'b0)
      env.error($sformatf("OBJ_MODE reads %08h after OBJ_CMD READ of object %0d, bits outside the fields",
                          mode, index));
    state.held = mode[6];
    state.mode = obj_mode_e'(mode[2:0]);
    state.generation = mode[4];
    state.waiters = mode[5];
    state.count = count;
    state.limit = limit;
    state.threshold = threshold;
    state.head = ring_idx_t'(ring[15:0]);
    state.tail = ring_idx_t'(ring[31:16]);
    env.model.obj_cmd_done(handle, 1, state, 1, 1);
  endtask

  task automatic link_expect_object(int unsigned index, obj_mode_e mode, logic generation, bit waiters,
                                    count_t count, count_t limit, bit held, string what);
    obj_state_t state;
    link_cmd_read(index, state);
    if (state.mode != mode || state.generation != generation || state.waiters != waiters ||
        state.count != count || state.limit != limit || state.held != held)
      env.error($sformatf("%s: object %0d reads %s gen %0d waiters %0d count %0d limit %0d held %0d, expected %s gen %0d waiters %0d count %0d limit %0d held %0d",
                          what, index, state.mode.name(), state.generation, state.waiters, state.count,
                          state.limit, state.held, mode.name(), generation, waiters, count, limit, held));
  endtask

  // A barrier object combined through its link table entry
  task automatic link_barrier(int unsigned barrier, count_t limit, cluster_id_t root, cluster_mask_t mask,
                              epoch_t epoch);
    obj_config(barrier, MODE_BARRIER, 0, limit);
    link_cfg_set(barrier, 1, root, mask, epoch);
  endtask

  // Software's reconfiguration: entry off, object rewritten
  task automatic link_unconfigure(int unsigned barrier);
    link_cfg_set(barrier, 0, '0, '0, '0);
    obj_config(barrier, MODE_OFF, 0, 0);
  endtask

  // Error log: ERR_COUNT against the model, plus logs the test counts itself (doorbell beats)

  int unsigned link_error_base;
  int unsigned link_error_maybe_base;
  int unsigned link_error_open_base;

  // A reset clears the log and the model's count
  function automatic void link_reset_bases();
    link_error_base = 0;
    link_error_maybe_base = 0;
    link_error_open_base = 0;
  endfunction

  task automatic link_clear_errors();
    clear_error_log();
    env.model.obj_settle();
    link_error_base = env.model.error_total;
    link_error_maybe_base = env.model.obj_errors_maybe;
    link_error_open_base = env.model.link_logs_open();
  endtask

  // Errors still undecided at the clear may fall on either side of it
  task automatic link_check_error_count(string what, int unsigned extra = 0);
    logic [31:0] count;
    int low;
    int high;
    env.model.obj_settle();
    high = int'(env.model.error_total - link_error_base) + int'(extra) +
        int'(env.model.obj_errors_maybe - link_error_maybe_base) + int'(env.model.link_logs_open());
    low = int'(env.model.error_total - link_error_base) + int'(extra) - int'(link_error_open_base);
    if (low < 0) low = 0;
    csr_read(RegErrCount, count);
    if (int'(count[15:0]) < low || int'(count[15:0]) > high)
      env.error($sformatf("%s: ERR_COUNT %0d, the model logged %0d to %0d", what, count[15:0], low, high));
  endtask

  // One drop of a received message, alone: logged once with its reason and the message
  task automatic link_drop_case(link_msg_t msg, link_drop_e reason, string what);
    link_clear_errors();
    link_deliver(msg, 8);
    expect_error_log(ERR_LINK, '0, tag_t'(reason), link_drop_addr(msg), 1, what);
    csr_expect(RegIrqStatus, 32'h1, 32'h1, {"(ERROR after ", what, ")"});
    link_check_error_count(what);
    env.hit($sformatf("link_drop_%s", reason.name()));
  endtask

  // Parked arrivals and the kept completer of one generation at this instance
  typedef struct {
    source_t sources[$];
    tag_t tags[$];
    source_t kept_source;
    tag_t kept_tag;
    bit kept;
  } link_round_t;

  // parked core arrivals, then with complete set the arrival that reaches the limit
  task automatic link_arrivals(int unsigned barrier, int unsigned parked, bit complete,
                               inout link_round_t round, input string what);
    source_t source;
    tag_t tag;
    for (int i = 0; i < int'(parked); i++) begin
      obj_park(OP_OBJ_ARRIVE, barrier, 0, source, tag, $sformatf("%s: arrival %0d", what, i));
      round.sources.push_back(source);
      round.tags.push_back(tag);
    end
    if (!complete) return;
    obj_next_key(round.kept_source, round.kept_tag);
    obj_send(OP_OBJ_ARRIVE, barrier, 0, round.kept_source, round.kept_tag);
    round.kept = 1;
  endtask

  task automatic link_expect_released(link_round_t round, logic generation, string what);
    obj_expect_wakes(round.sources, round.tags, ST_OK, 64'(generation), {what, ": parked arrivals"});
    if (round.kept) expect_answer(round.kept_source, round.kept_tag, ST_OK, 64'(generation), {what, ": completer"});
  endtask

  task automatic link_expect_failed(link_round_t round, string what);
    foreach (round.sources[i]) expect_answer(round.sources[i], round.tags[i], ST_ERROR, '0, {what, ": parked arrival"});
    if (round.kept) expect_answer(round.kept_source, round.kept_tag, ST_ERROR, '0, {what, ": completer"});
  endtask

  task automatic link_expect_open(link_round_t round, string what);
    foreach (round.sources[i]) obj_expect_parked(round.sources[i], round.tags[i], {what, ": parked arrival"});
    if (round.kept) obj_expect_parked(round.kept_source, round.kept_tag, {what, ": completer"});
  endtask

  function automatic void link_round_clear(output link_round_t round);
    round.sources.delete();
    round.tags.delete();
    round.kept = 0;
  endfunction

  // Start of every link test: sweep over, error log clear, link output taken at once
  task automatic link_start(int unsigned home_latency = 10);
    obj_start(home_latency);
    u_link.out_ready_pct = 100;
    u_link.out_stall = 0;
    u_link.out_budget = -1;
    u_link.out_seen.delete();
    link_clear_errors();
  endtask

  // End of every link test: nothing owed anywhere, everything answered
  task automatic link_finish(string what);
    wait_cycles(50);
    for (int b = 0; b < NumCombined; b++) env.model.link_check_settled(b, what);
    link_expect_quiet(0, what);
    wait_quiet();
  endtask

  // Registers

  // CLUSTER_ID, LINK_CFG fields and refused enables, strobes, LINK_STATE and the state a
  // LINK_CFG write clears
  task automatic test_link_registers();
    logic [31:0] data;
    logic slverr;
    cluster_id_t other = link_peer(1);
    cluster_id_t third = link_peer(2);
    cluster_mask_t pair = link_bit(cluster_id) | link_bit(other);
    int unsigned b = $urandom_range(NumCombined - 1);
    int unsigned root_entry = (b + 5) % NumCombined;
    link_round_t round;
    link_start();

    // Strap and reset values
    csr_expect(RegClusterId, 32'(cluster_id), '1, "(CLUSTER_ID)");
    csr_write(RegClusterId, '1, 4'hf, 1);
    csr_expect(RegClusterId, 32'(cluster_id), '1, "(CLUSTER_ID after a write)");
    for (int e = 0; e < NumCombined; e++) begin
      link_expect_cfg(e, '0, "after reset");
      link_expect_state(e, '0, "after reset");
    end
    u_apb.read(RegLinkState0 + 12'(4 * NumCombined), data, slverr);
    if (slverr !== 1'b1 || data !== '0)
      env.error($sformatf("offset %03h past LINK_STATE reads %08h with PSLVERR %0b, expected 0 with PSLVERR",
                          RegLinkState0 + 12'(4 * NumCombined), data, slverr));

    // Fields, and the bits outside them
    link_cfg_raw(b, '1, 4'hf, 0, "LINK_CFG written with every bit set");
    link_expect_cfg(b, 32'h000f_0f31, "written with every bit set");
    link_cfg_set(b, 1, other, pair, 4'd5);
    link_expect_cfg(b, link_cfg_word(1, other, pair, 4'd5), "written with this cluster and its root");
    link_cfg_set(b, 1, cluster_id, link_bit(cluster_id), 4'd6);
    link_expect_cfg(b, link_cfg_word(1, cluster_id, link_bit(cluster_id), 4'd6), "a group of this cluster alone");

    // Enables refused when the mask lacks the root or this cluster
    link_cfg_set(b, 1, other, link_bit(cluster_id), 4'd7, 1);
    link_cfg_set(b, 1, other, link_bit(other) | link_bit(third), 4'd7, 1);
    link_cfg_set(b, 1, third, link_bit(other), 4'd7, 1);
    link_expect_cfg(b, link_cfg_word(1, cluster_id, link_bit(cluster_id), 4'd6), "after refused enables");
    link_cfg_set(b, 0, third, link_bit(other), 4'd8);
    link_expect_cfg(b, link_cfg_word(0, third, link_bit(other), 4'd8), "disabled with a mask that lacks both");

    // Strobes merge with the value of the setup cycle, and the merged value is checked
    // ROOT shares the low byte with ENABLE
    link_cfg_raw(b, {24'hffffff, 2'b00, third, 4'b0001}, 4'b0001, 1, "ENABLE byte over a mask without this cluster");
    link_cfg_raw(b, {20'h0, pair | link_bit(third), 8'h0}, 4'b0010, 0, "MASK byte alone");
    link_expect_cfg(b, link_cfg_word(0, third, pair | link_bit(third), 4'd8), "after the MASK byte");
    link_cfg_raw(b, {24'hffffff, 2'b00, third, 4'b0001}, 4'b0001, 0, "ENABLE byte alone");
    link_cfg_raw(b, {24'hffffff, 2'b00, link_peer(3), 4'b0001}, 4'b0001, 1, "ROOT outside the mask in the low byte");
    link_expect_cfg(b, link_cfg_word(1, third, pair | link_bit(third), 4'd8), "after the ENABLE byte");
    link_cfg_raw(b, {20'h0, link_bit(cluster_id) | link_bit(other), 8'hff}, 4'b0010, 1,
                 "MASK byte that drops the root of an enabled entry");
    link_cfg_raw(b, {12'h0, 4'd9, 16'hffff}, 4'b0100, 0, "EPOCH byte alone");
    link_cfg_raw(b, '1, 4'b1000, 0, "top byte alone");
    link_expect_cfg(b, link_cfg_word(1, third, pair | link_bit(third), 4'd9), "after the byte writes");

    // LINK_STATE is read only
    csr_write(RegLinkState0 + 12'(4 * b), '1, 4'hf, 1);
    link_expect_state(b, '0, "after a write to LINK_STATE");

    // A LINK_CFG write clears arrived, generation and owed state
    obj_config(root_entry, MODE_BARRIER, 0, 1);
    link_cfg_set(root_entry, 1, cluster_id, pair, 4'd1);
    link_deliver(link_to_me(LINK_ARRIVE, other, root_entry, 4'd1, 1'b0));
    link_expect_state(root_entry, link_state_word(0, link_bit(other), '0), "member arrived");
    link_cfg_set(root_entry, 1, cluster_id, pair, 4'd1);
    link_expect_state(root_entry, '0, "rewritten after a member arrived");
    link_round_clear(round);
    link_arrivals(root_entry, 0, 1, round, "root completes locally");
    wait_cycles(20);
    link_expect_state(root_entry, link_state_word(0, link_bit(cluster_id), '0), "root arrived");
    link_deliver(link_to_me(LINK_ARRIVE, other, root_entry, 4'd1, 1'b0));
    link_expect_msg(LINK_RELEASE, other, root_entry, 4'd1, 1'b0, "RELEASE of a group of two");
    link_expect_released(round, 1'b0, "group of two");
    link_expect_state(root_entry, link_state_word(1, '0, '0), "after the release");
    link_cfg_set(root_entry, 1, cluster_id, pair, 4'd2);
    link_expect_state(root_entry, '0, "rewritten after a release");
    link_cfg_set(root_entry, 0, cluster_id, pair, 4'd2);
    link_expect_cfg(root_entry, link_cfg_word(0, cluster_id, pair, 4'd2), "disabled");
    link_expect_cfg(b, link_cfg_word(1, third, pair | link_bit(third), 4'd9), "other entry untouched");

    // No register write sent a message
    link_expect_quiet(20, "after the register writes");
    link_check_error_count("register accesses");
    link_finish("registers");
  endtask

  // This instance as a member

  // Core arrivals park, the one that reaches the local limit is kept and sends ARRIVE, and the
  // root's RELEASE wakes them all. Also a doorbell arrival that completes the local count.
  task automatic test_link_member();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(2));
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    dma_burst burst;
    string what;
    link_start();
    link_barrier(b, 4, root, mask, epoch);

    for (int g = 0; g < 4; g++) begin
      what = $sformatf("generation %0d", g);
      link_round_clear(round);
      link_arrivals(b, 3, 0, round, what);
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g), 1, 3, 0),
                 {what, ": READ with three arrivals parked"});
      link_expect_state(b, link_state_word(1'(g > 0 ? g - 1 : 0), '0, '0, 0, 0, 0, 1'(g > 0 ? g - 1 : 0)),
                        {what, ": before the local completion"});
      link_arrivals(b, 0, 1, round, what);
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(g), {what, ": ARRIVE to the root"});
      link_expect_open(round, {what, ": before the RELEASE"});
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g), 1, 0, 1),
                 {what, ": READ of the held barrier"});
      link_expect_object(b, MODE_BARRIER, 1'(g), 1, 0, 4, 1, {what, ": OBJ_CMD READ of the held barrier"});
      link_expect_state(b, link_state_word(1'(g), '0, '0, 0, 0, 0, 1'(g > 0 ? g - 1 : 0)), {what, ": ARRIVE sent"});
      link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'(g)));
      link_expect_released(round, 1'(g), what);
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g + 1), 0, 0, 0),
                 {what, ": READ after the release"});
    end

    // A doorbell arrival completes the local count, and a core READ sees it held
    link_round_clear(round);
    link_arrivals(b, 3, 0, round, "doorbell completes");
    burst = dma_post(3, b, 32'd1);
    dma_expect_b(burst, AXI_RESP_OKAY, "doorbell arrival that completes the local count");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE after a doorbell completion");
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
               "READ after a doorbell completion");
    burst = dma_read(4, b);
    dma_expect_r(burst, 0, AXI_RESP_OKAY, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
                 "doorbell read of the held barrier");
    link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
    link_expect_released(round, 1'b0, "doorbell completion");

    // A barrier of one: every arrival completes, is kept and answered at the RELEASE
    link_cfg_set(b, 0, root, mask, epoch);
    obj_config(b, MODE_BARRIER, 0, 1);
    link_expect_quiet(10, "reconfiguration with the entry disabled");
    link_cfg_set(b, 1, root, mask, epoch + 1);
    for (int g = 0; g < 3; g++) begin
      what = $sformatf("limit 1, generation %0d", g);
      link_round_clear(round);
      link_arrivals(b, 0, 1, round, what);
      link_expect_msg(LINK_ARRIVE, root, b, epoch + 1, 1'(g), {what, ": ARRIVE"});
      link_expect_open(round, what);
      link_send(link_to_me(LINK_RELEASE, root, b, epoch + 1, 1'(g)));
      link_expect_released(round, 1'(g), what);
    end
    link_check_error_count("member rounds", 0);
    link_finish("member");
  endtask

  // Arrivals on a held barrier: a core is refused with ERR_HELD, doorbells count for the next
  // generation up to the limit and are refused past it
  task automatic test_link_member_held();
    cluster_id_t root = link_peer(3);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    source_t source;
    tag_t tag;
    source_t first_source;
    tag_t first_tag;
    dma_burst burst;
    link_start();
    link_barrier(b, 3, root, mask, epoch);

    link_round_clear(round);
    link_arrivals(b, 2, 1, round, "generation 0");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE of generation 0");

    // A core arrival on the held barrier is refused and not counted
    link_clear_errors();
    obj_next_key(source, tag);
    obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, "core arrival on a held barrier");
    expect_error_log(ERR_HELD, source, tag, obj_addr(b), 1, "core arrival on a held barrier");
    first_source = source;
    first_tag = tag;
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
               "READ after the refused arrival");

    // Doorbells count for generation 1 while held, up to the limit
    for (int i = 1; i <= 3; i++) begin
      burst = dma_post(i, b, 32'd1);
      dma_expect_b(burst, AXI_RESP_OKAY, $sformatf("doorbell arrival %0d on the held barrier", i));
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, count_t'(i), 1),
                 $sformatf("READ after doorbell arrival %0d while held", i));
    end
    link_expect_object(b, MODE_BARRIER, 1'b0, 1, 3, 3, 1, "held with the count at the limit");
    link_expect_quiet(20, "doorbells that reach the limit while held");

    // Two generations ahead: refused
    burst = dma_post(5, b, 32'd1);
    dma_expect_b(burst, AXI_RESP_SLVERR, "doorbell arrival past the limit while held");
    obj_next_key(source, tag);
    obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, "core arrival past the limit while held");
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 3, 1),
               "READ after the refused arrivals");
    link_check_error_count("refused arrivals", 1);

    // The RELEASE finds the count at the limit: generation 1 completes at once
    link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
    link_expect_released(round, 1'b0, "generation 0");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b1, "ARRIVE of generation 1 right after the RELEASE");
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b1, 0, 0, 1),
               "READ with generation 1 complete");
    link_expect_state(b, link_state_word(1, '0, '0), "generation 1 sent");
    obj_next_key(source, tag);
    obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, "core arrival while generation 1 is held");
    link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'b1));
    wait_cycles(30);
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 0, 0, 0),
               "READ after the release of generation 1");
    link_check_error_count("refused arrivals", 1);
    expect_error_log(ERR_HELD, first_source, first_tag, obj_addr(b), 4, "first refusal still captured");

    // A held barrier stays held when software disables its entry, until it is written again
    link_round_clear(round);
    link_arrivals(b, 2, 1, round, "generation 0 again");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE before the entry is disabled");
    link_cfg_set(b, 0, root, mask, epoch);
    link_clear_errors();
    obj_next_key(source, tag);
    obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, "core arrival on a held barrier with its entry disabled");
    burst = dma_post(6, b, 32'd1);
    dma_expect_b(burst, AXI_RESP_OKAY, "doorbell arrival on a held barrier with its entry disabled");
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 1, 1),
               "READ of a held barrier with its entry disabled");
    link_drop_case(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0), DROP_DISABLED, "RELEASE for the disabled entry");
    link_expect_open(round, "arrivals of the held barrier with its entry disabled");
    link_clear_errors();
    obj_config(b, MODE_BARRIER, 0, 3);
    link_expect_failed(round, "arrivals flushed by the rewrite");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(b), 1, "rewrite of the held barrier");
    link_expect_quiet(20, "rewrite with the entry disabled");
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 0, 0, 0),
               "READ after the rewrite");
    link_finish("held barrier");
  endtask

  // DR-13: a member whose local limit is met by two doorbell channels, which ring again for the
  // next frame before the release
  task automatic test_link_doorbell_member();
    cluster_id_t root = link_peer(2);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(1));
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    int unsigned frames = 24;
    dma_burst first;
    dma_burst second;
    longint unsigned sent;
    longint unsigned accepted;
    int unsigned worst = 0;
    int unsigned early = 0;
    link_start();
    u_axi.b_ready_pct = 100;
    link_barrier(b, 2, root, mask, epoch);

    first = dma_post(0, b, 32'd1);
    second = dma_post(1, b, 32'd1);
    dma_expect_b(first, AXI_RESP_OKAY, "frame 0, first channel");
    dma_expect_b(second, AXI_RESP_OKAY, "frame 0, second channel");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE of frame 0");
    for (int f = 0; f < int'(frames); f++) begin
      // Both channels ring for the next frame before the release, or only one of them
      bit both = $urandom_range(3) != 0;
      first = dma_post(0, b, 32'd1);
      dma_expect_b(first, AXI_RESP_OKAY, $sformatf("frame %0d, first channel before the release", f + 1));
      if (both) begin
        second = dma_post(1, b, 32'd1);
        dma_expect_b(second, AXI_RESP_OKAY, $sformatf("frame %0d, second channel before the release", f + 1));
        early++;
      end
      wait_cycles($urandom_range(20));
      link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'(f)), 0);
      accepted = link_last_taken();
      if (!both) begin
        wait_cycles($urandom_range(30));
        second = dma_post(1, b, 32'd1);
        dma_expect_b(second, AXI_RESP_OKAY, $sformatf("frame %0d, second channel after the release", f + 1));
      end
      link_expect_out(LINK_ARRIVE, root, b, epoch, 1'(f + 1), $sformatf("ARRIVE of frame %0d", f + 1), sent);
      if (both && sent > accepted && sent - 1 - accepted > worst) worst = sent - 1 - accepted;
    end
    $display("doorbell member: %0d of %0d frames complete at the RELEASE, ARRIVE at most %0d cycles after it",
             early, frames, worst);
    if (early == 0) env.error("no frame completed by doorbells before its release");
    link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'(frames)));
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(frames + 1), 0, 0, 0),
               "READ after the last release");
    dma_wait_idle();
    link_check_error_count("doorbell member", 0);
    link_finish("doorbell member");
  endtask

  // DR-16: the arrival that completes the local count needs no pool entry
  task automatic test_link_pool_full();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    int unsigned credit = NumCombined + 4;
    epoch_t epoch = epoch_t'($urandom_range(15));
    int unsigned limit = 8;
    link_round_t round;
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    link_start();
    link_barrier(b, limit, root, mask, epoch);
    obj_config(credit, MODE_CREDIT, 0, 1000);

    for (int rep = 0; rep < 2; rep++) begin
      // Parked arrivals and takes fill the pool
      link_round_clear(round);
      link_arrivals(b, limit - 1, 0, round, "arrival before the pool fills");
      sources.delete();
      tags.delete();
      for (int i = 0; i < NumWaiters - int'(limit) + 1; i++) begin
        obj_next_key(source, tag);
        obj_send(OP_OBJ_TAKE, credit, 1, source, tag);
        sources.push_back(source);
        tags.push_back(tag);
      end
      wait_cycles(200);
      foreach (sources[i]) obj_expect_parked(sources[i], tags[i], "TAKE that fills the pool");
      obj_expect(OP_OBJ_TAKE, credit, 1, ST_RETRY, '0, "TAKE with the pool full");

      // The completing arrival is kept and answered at the RELEASE
      link_arrivals(b, 0, 1, round, "arrival that completes with the pool full");
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(rep), "ARRIVE with the pool full");
      obj_expect_parked(round.kept_source, round.kept_tag, "completer with the pool full");
      link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'(rep)));
      link_expect_released(round, 1'(rep), "release with the pool full");

      // The takes go when their credits come
      obj_expect(OP_OBJ_POST, credit, count_t'(sources.size()), ST_OK, 64'd0, "POST for every parked TAKE");
      obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs after the release");
    end
    link_check_error_count("full pool", 0);
    link_finish("full pool");
  endtask

  // This instance as the root

  // Members of a root group in ascending order, which is the order RELEASE and ABORT leave in
  function automatic void link_members(cluster_mask_t mask, output cluster_id_t members[$]);
    members.delete();
    for (int k = 0; k < NumClusters; k++)
      if (mask[k] && cluster_id_t'(k) != cluster_id) members.push_back(cluster_id_t'(k));
  endfunction

  // RELEASE of a generation to every member, lowest first, one per cycle while taken at once
  task automatic link_expect_releases(int unsigned barrier, cluster_mask_t mask, epoch_t epoch,
                                      logic generation, string what, output longint unsigned first,
                                      input bit check_spacing = 1);
    cluster_id_t members[$];
    longint unsigned cycle;
    longint unsigned last = 0;
    link_members(mask, members);
    first = 0;
    foreach (members[i]) begin
      link_expect_out(LINK_RELEASE, members[i], barrier, epoch, generation,
                      $sformatf("%s: RELEASE to member %0d", what, members[i]), cycle);
      if (i == 0) first = cycle;
      else if (check_spacing && cycle != last + 1)
        env.error($sformatf("%s: RELEASE to member %0d valid at cycle %0d, %0d after the one before it",
                            what, members[i], cycle, cycle - last));
      last = cycle;
    end
  endtask

  task automatic test_link_root();
    cluster_mask_t mask = '1;
    cluster_id_t members[$];
    cluster_id_t order[$];
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    longint unsigned first;
    longint unsigned request;
    longint unsigned arrive;
    string what;
    link_start();
    link_members(mask, members);
    link_barrier(b, 2, cluster_id, mask, epoch);

    for (int g = 0; g < 15; g++) begin
      int unsigned scenario = g < 6 ? g % 3 : 2;
      int unsigned delay = g < 6 ? $urandom_range(3) : g - 6;
      what = $sformatf("generation %0d (%s)", g, scenario == 0 ? "members first" :
                       scenario == 1 ? "root first" : $sformatf("last ARRIVE %0d cycles after the local one", delay));
      order = members;
      order.shuffle();
      link_round_clear(round);
      link_arrivals(b, 1, 0, round, what);
      if (scenario == 0) begin
        foreach (order[i]) link_send(link_to_me(LINK_ARRIVE, order[i], b, epoch, 1'(g)), $urandom_range(5));
        link_wait_taken();
        link_expect_state(b, link_state_word(1'(g), mask & ~link_bit(cluster_id), '0, 0, 0, 0, 1'(g > 0 ? g - 1 : 0)),
                          {what, ": members arrived"});
        link_arrivals(b, 0, 1, round, what);
      end else if (scenario == 1) begin
        link_arrivals(b, 0, 1, round, what);
        wait_cycles(20);
        link_expect_state(b, link_state_word(1'(g), link_bit(cluster_id), '0, 0, 0, 0, 1'(g > 0 ? g - 1 : 0)),
                          {what, ": root arrived"});
        foreach (order[i]) begin
          link_deliver(link_to_me(LINK_ARRIVE, order[i], b, epoch, 1'(g)), 0);
          if (i + 1 < order.size()) link_expect_quiet(2, {what, ": RELEASE before the last member"});
        end
      end else begin
        for (int i = 0; i + 1 < order.size(); i++) link_send(link_to_me(LINK_ARRIVE, order[i], b, epoch, 1'(g)));
        link_wait_taken();
        link_arrivals(b, 0, 1, round, what);
        link_send(link_to_me(LINK_ARRIVE, order[$], b, epoch, 1'(g)), delay);
        link_wait_taken(0);
        arrive = link_last_taken();
        for (int n = 0; n < 50 && !answered(round.kept_source, round.kept_tag) && u_link.out_seen.size() == 0; n++)
          @(posedge clk);
        request = dma_req_cycle.exists({round.kept_source, round.kept_tag}) ?
            dma_req_cycle[{round.kept_source, round.kept_tag}] : 0;
        $display("%s: completing request accepted at %0d, last ARRIVE at %0d", what, request, arrive);
      end
      link_expect_releases(b, mask, epoch, 1'(g), what, first);
      link_expect_released(round, 1'(g), what);
      link_expect_state(b, link_state_word(1'(g + 1), '0, '0, 0, 0, 0, 1'(g)), {what, ": after the RELEASEs"});
    end

    // A group of two, and a group of this cluster alone, which releases without a message
    link_unconfigure(b);
    mask = link_bit(cluster_id) | link_bit(link_peer(3));
    link_barrier(b, 2, cluster_id, mask, epoch + 1);
    for (int g = 0; g < 2; g++) begin
      link_round_clear(round);
      link_arrivals(b, 1, 1, round, "group of two");
      link_deliver(link_to_me(LINK_ARRIVE, link_peer(3), b, epoch + 1, 1'(g)));
      link_expect_releases(b, mask, epoch + 1, 1'(g), "group of two", first);
      link_expect_released(round, 1'(g), "group of two");
    end
    link_unconfigure(b);
    link_barrier(b, 3, cluster_id, link_bit(cluster_id), epoch + 2);
    for (int g = 0; g < 3; g++) begin
      link_round_clear(round);
      link_arrivals(b, 2, 1, round, "group of this cluster alone");
      link_expect_released(round, 1'(g), "group of this cluster alone");
    end
    link_expect_quiet(20, "group of this cluster alone");
    link_check_error_count("root rounds", 0);
    link_finish("root");
  endtask

  // A fast member's ARRIVE of the next generation while the RELEASE of this one is still owed
  // to a slower member, with link_out held
  task automatic test_link_root_fast_member();
    cluster_mask_t mask = '1;
    cluster_id_t members[$];
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    link_round_t next_round;
    longint unsigned unused;
    string what;
    link_start();
    link_members(mask, members);
    link_barrier(b, 2, cluster_id, mask, epoch);

    for (int g = 0; g < 4; g += 2) begin
      what = $sformatf("generation %0d", g);
      link_round_clear(round);
      link_arrivals(b, 1, 0, round, what);
      foreach (members[i]) link_send(link_to_me(LINK_ARRIVE, members[i], b, epoch, 1'(g)));
      link_wait_taken();

      // One transfer, then link_out held: the second RELEASE waits in the output register
      u_link.out_budget = 1;
      link_arrivals(b, 0, 1, round, what);
      link_expect_out(LINK_RELEASE, members[0], b, epoch, 1'(g), {what, ": RELEASE to the fast member"}, unused);
      link_expect_released(round, 1'(g), what);
      link_expect_out(LINK_RELEASE, members[1], b, epoch, 1'(g), {what, ": RELEASE held in link_out"}, unused);
      wait_cycles(10);
      if (!link_out_valid || link_out_ready) env.error($sformatf("%s: link_out not held", what));
      link_expect_state(b, link_state_word(1'(g + 1), '0, link_bit(members[2]), 0, 0, 0, 1'(g)),
                        {what, ": one RELEASE owed"});

      // The fast member's next ARRIVE counts at once
      link_deliver(link_to_me(LINK_ARRIVE, members[0], b, epoch, 1'(g + 1)));
      link_expect_state(b, link_state_word(1'(g + 1), link_bit(members[0]), link_bit(members[2]), 0, 0, 0, 1'(g)),
                        {what, ": fast member counted for the next generation"});
      link_round_clear(next_round);
      link_arrivals(b, 1, 0, next_round, {what, " + 1"});
      link_expect_quiet(5, {what, ": with link_out held"});
      u_link.out_budget = -1;
      link_expect_out(LINK_RELEASE, members[2], b, epoch, 1'(g), {what, ": RELEASE to the slow member"}, unused);

      // The next generation completes as usual
      what = $sformatf("generation %0d", g + 1);
      for (int i = 1; i < 3; i++) link_send(link_to_me(LINK_ARRIVE, members[i], b, epoch, 1'(g + 1)));
      link_wait_taken();
      link_arrivals(b, 0, 1, next_round, what);
      link_expect_releases(b, mask, epoch, 1'(g + 1), what, unused);
      link_expect_released(next_round, 1'(g + 1), what);
    end
    link_check_error_count("fast member", 0);
    link_finish("fast member");
  endtask

  // Errors

  // Every drop of a received message, each logged once with its reason and the message, and
  // a RELEASE operation with no effect
  task automatic test_link_drops();
    cluster_id_t first = link_peer(1);
    cluster_id_t second = link_peer(2);
    cluster_id_t outsider = link_peer(3);
    int unsigned root_entry = $urandom_range(3);
    int unsigned member_entry = 4 + $urandom_range(3);
    int unsigned off_entry = 8 + $urandom_range(3);
    int unsigned stuck_entry = 12 + $urandom_range(3);
    cluster_mask_t root_mask = link_bit(cluster_id) | link_bit(first) | link_bit(second);
    cluster_mask_t member_mask = link_bit(cluster_id) | link_bit(first);
    link_msg_t msg;
    link_round_t round;
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    logic [31:0] data;
    link_start();
    csr_write(RegIrqEnable, 32'h1);
    link_barrier(root_entry, 2, cluster_id, root_mask, 4'd3);
    link_barrier(member_entry, 1, first, member_mask, 4'd5);

    // Format: reserved kind, another destination
    msg = link_to_me(LINK_ARRIVE, first, root_entry, 4'd3, 1'b0);
    msg.kind = link_kind_e'(2'd3);
    link_drop_case(msg, DROP_FORMAT, "message of kind 3");
    link_drop_case(link_msg(LINK_ARRIVE, first, root_entry, 4'd3, 1'b0, second), DROP_FORMAT,
                   "ARRIVE for another cluster");
    if (!irq_error) env.error("irq_error_o low after a dropped message with the interrupt enabled");

    // Epochs and disabled entries
    link_drop_case(link_to_me(LINK_ABORT, first, root_entry, 4'd4, 1'b0), DROP_EPOCH, "ABORT of another epoch");
    link_expect_cfg(root_entry, link_cfg_word(1, cluster_id, root_mask, 4'd3), "after an ABORT of another epoch");
    link_drop_case(link_to_me(LINK_ARRIVE, first, off_entry, 4'd0, 1'b0), DROP_DISABLED, "ARRIVE for a disabled entry");
    link_drop_case(link_to_me(LINK_RELEASE, first, off_entry, 4'd0, 1'b0), DROP_DISABLED, "RELEASE for a disabled entry");
    link_drop_case(link_to_me(LINK_ARRIVE, first, root_entry, 4'd4, 1'b0), DROP_EPOCH, "ARRIVE of another epoch");
    link_drop_case(link_to_me(LINK_RELEASE, first, member_entry, 4'd6, 1'b0), DROP_EPOCH, "RELEASE of another epoch");
    link_drop_case(link_to_me(LINK_ABORT, first, off_entry, 4'd9, 1'b0), DROP_EPOCH,
                   "ABORT of another epoch for a disabled entry");
    link_clear_errors();
    link_deliver(link_to_me(LINK_ABORT, first, off_entry, 4'd0, 1'b0), 8);
    link_check_error_count("ABORT for a disabled entry of the same epoch");
    csr_expect(RegErrCount, 0, 32'hffff, "(ABORT for a disabled entry of the same epoch is ignored)");

    // ARRIVE checks
    link_drop_case(link_to_me(LINK_ARRIVE, first, member_entry, 4'd5, 1'b0), DROP_NOT_ROOT, "ARRIVE at a member");
    link_drop_case(link_to_me(LINK_ARRIVE, outsider, root_entry, 4'd3, 1'b0), DROP_SOURCE,
                   "ARRIVE from a cluster outside the mask");
    link_drop_case(link_to_me(LINK_ARRIVE, cluster_id, root_entry, 4'd3, 1'b0), DROP_SOURCE, "ARRIVE from the root");
    link_deliver(link_to_me(LINK_ARRIVE, first, root_entry, 4'd3, 1'b0));
    link_drop_case(link_to_me(LINK_ARRIVE, first, root_entry, 4'd3, 1'b0), DROP_COUNTED, "ARRIVE counted twice");
    link_drop_case(link_to_me(LINK_ARRIVE, second, root_entry, 4'd3, 1'b1), DROP_GENERATION,
                   "ARRIVE of the next generation");
    link_expect_state(root_entry, link_state_word(0, link_bit(first), '0), "root after the dropped ARRIVEs");

    // RELEASE checks
    link_drop_case(link_to_me(LINK_RELEASE, second, member_entry, 4'd5, 1'b0), DROP_SOURCE,
                   "RELEASE from a cluster that is not the root");
    link_drop_case(link_to_me(LINK_RELEASE, first, root_entry, 4'd3, 1'b0), DROP_SOURCE, "RELEASE at the root");

    // With the response channel stalled and the object engine's answers backed up, the local
    // operation of the first RELEASE stays owed when the second arrives
    link_round_clear(round);
    link_arrivals(member_entry, 0, 1, round, "member completes");
    link_expect_msg(LINK_ARRIVE, first, member_entry, 4'd5, 1'b0, "ARRIVE of the member entry");
    env.rsp_stall = 1;
    for (int i = 0; i < 40; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_READ, root_entry, 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(200);
    link_deliver(link_to_me(LINK_RELEASE, first, member_entry, 4'd5, 1'b0));
    link_expect_state(member_entry, link_state_word(0, '0, '0, 0, 1, 0, 0),
                      "local RELEASE owed while the engine has no room for an answer");
    link_drop_case(link_to_me(LINK_RELEASE, first, member_entry, 4'd5, 1'b0), DROP_OWED,
                   "RELEASE while the local operation is owed");
    env.rsp_stall = 0;
    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_OK, link_read_value(MODE_BARRIER, 1'b0, 0, 0, 0),
                    "READ behind the stalled response channel");
    link_expect_released(round, 1'b0, "member entry");

    // RELEASE operations with no effect: the barrier not held, then another generation
    link_clear_errors();
    link_deliver(link_to_me(LINK_RELEASE, first, member_entry, 4'd5, 1'b1), 20);
    expect_error_log(ERR_LINK, '0, tag_t'(DROP_NO_EFFECT), obj_addr(member_entry), 1,
                     "RELEASE operation on a barrier that is not held");
    link_check_error_count("RELEASE operation on a barrier that is not held");
    link_round_clear(round);
    link_arrivals(member_entry, 0, 1, round, "member completes generation 1");
    link_expect_msg(LINK_ARRIVE, first, member_entry, 4'd5, 1'b1, "ARRIVE of generation 1");
    link_clear_errors();
    link_deliver(link_to_me(LINK_RELEASE, first, member_entry, 4'd5, 1'b0), 20);
    expect_error_log(ERR_LINK, '0, tag_t'(DROP_NO_EFFECT), obj_addr(member_entry), 1,
                     "RELEASE operation of another generation");
    link_expect_open(round, "after the RELEASE of another generation");
    link_expect_object(member_entry, MODE_BARRIER, 1'b1, 0, 0, 1, 1, "still held");
    link_deliver(link_to_me(LINK_RELEASE, first, member_entry, 4'd5, 1'b1));
    link_expect_released(round, 1'b1, "member entry, generation 1");
    env.hit("link_drop_DROP_NO_EFFECT");

    // A local completion of another generation than the root collects
    obj_config(stuck_entry, MODE_BARRIER, 0, 1);
    obj_expect(OP_OBJ_ARRIVE, stuck_entry, 0, ST_OK, 64'd0, "arrival while the entry is disabled");
    link_cfg_set(stuck_entry, 1, cluster_id, member_mask, 4'd7);
    link_clear_errors();
    link_round_clear(round);
    link_arrivals(stuck_entry, 0, 1, round, "root completes generation 1 while collecting 0");
    wait_cycles(30);
    expect_error_log(ERR_LINK, '0, tag_t'(DROP_GENERATION),
                     link_drop_addr(link_msg(LINK_ARRIVE, cluster_id, stuck_entry, 4'd7, 1'b1, cluster_id)), 1,
                     "local completion of another generation");
    link_check_error_count("local completion of another generation");
    link_expect_state(stuck_entry, '0, "root after the dropped completion");
    link_expect_open(round, "completer of the dropped completion");
    link_cfg_set(stuck_entry, 0, cluster_id, member_mask, 4'd7);
    obj_config(stuck_entry, MODE_OFF, 0, 0);
    link_expect_failed(round, "completer flushed by the reconfiguration");

    // Nothing here sent a message
    link_expect_quiet(10, "after the drops");
    csr_read(RegErrInfo, data);
    link_finish("drops");
  endtask

  // DR-14: messages of an old epoch, delivered after a reconfiguration, are dropped and
  // nothing is counted
  task automatic test_link_epoch();
    cluster_id_t root = link_peer(1);
    cluster_id_t member = link_peer(2);
    cluster_mask_t member_mask = link_bit(cluster_id) | link_bit(root);
    cluster_mask_t root_mask = link_bit(cluster_id) | link_bit(member);
    int unsigned b = $urandom_range(7);
    int unsigned root_entry = 8 + $urandom_range(7);
    epoch_t old_epoch = epoch_t'($urandom_range(15));
    epoch_t new_epoch = old_epoch + 1;
    link_round_t round;
    longint unsigned unused;
    link_start();
    link_barrier(b, 2, root, member_mask, old_epoch);
    link_barrier(root_entry, 1, cluster_id, root_mask, old_epoch);

    // The member's ARRIVE and a member's ARRIVE at the root are in the fabric
    link_round_clear(round);
    link_arrivals(b, 1, 1, round, "member, old epoch");
    link_expect_msg(LINK_ARRIVE, root, b, old_epoch, 1'b0, "ARRIVE of the old epoch");
    link_deliver(link_to_me(LINK_ARRIVE, member, root_entry, old_epoch, 1'b0));
    link_expect_state(root_entry, link_state_word(0, link_bit(member), '0), "member counted in the old epoch");

    // Software reconfigures both: entries off, objects rewritten, entries on with a new epoch
    link_clear_errors();
    link_cfg_set(b, 0, root, member_mask, old_epoch);
    link_cfg_set(root_entry, 0, cluster_id, root_mask, old_epoch);
    obj_config(b, MODE_BARRIER, 0, 2);
    obj_config(root_entry, MODE_BARRIER, 0, 1);
    link_expect_failed(round, "arrivals flushed by the reconfiguration");
    link_cfg_set(b, 1, root, member_mask, new_epoch);
    link_cfg_set(root_entry, 1, cluster_id, root_mask, new_epoch);
    link_expect_quiet(20, "reconfiguration with the entries disabled");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(b), 1, "reconfiguration with arrivals parked");

    // The fabric delivers what it held
    link_drop_case(link_to_me(LINK_RELEASE, root, b, old_epoch, 1'b0), DROP_EPOCH, "RELEASE of the old epoch");
    link_drop_case(link_to_me(LINK_ABORT, root, b, old_epoch, 1'b0), DROP_EPOCH, "ABORT of the old epoch at a member");
    link_drop_case(link_to_me(LINK_ARRIVE, member, root_entry, old_epoch, 1'b0), DROP_EPOCH, "ARRIVE of the old epoch");
    link_drop_case(link_to_me(LINK_ABORT, member, root_entry, old_epoch, 1'b0), DROP_EPOCH, "ABORT of the old epoch at the root");
    link_expect_cfg(b, link_cfg_word(1, root, member_mask, new_epoch), "member entry after the old messages");
    link_expect_cfg(root_entry, link_cfg_word(1, cluster_id, root_mask, new_epoch), "root entry after the old messages");
    link_expect_state(b, '0, "member entry after the old messages");
    link_expect_state(root_entry, '0, "root entry after the old messages");
    link_expect_object(b, MODE_BARRIER, 1'b0, 0, 0, 2, 0, "member object after the old messages");

    // The new epoch runs
    link_round_clear(round);
    link_arrivals(b, 1, 1, round, "member, new epoch");
    link_expect_msg(LINK_ARRIVE, root, b, new_epoch, 1'b0, "ARRIVE of the new epoch");
    link_deliver(link_to_me(LINK_RELEASE, root, b, new_epoch, 1'b0));
    link_expect_released(round, 1'b0, "member, new epoch");
    link_round_clear(round);
    link_arrivals(root_entry, 0, 1, round, "root, new epoch");
    wait_cycles(20);
    link_expect_state(root_entry, link_state_word(0, link_bit(cluster_id), '0), "root arrived, member not counted");
    link_expect_open(round, "root before the member of the new epoch");
    link_deliver(link_to_me(LINK_ARRIVE, member, root_entry, new_epoch, 1'b0));
    link_expect_out(LINK_RELEASE, member, root_entry, new_epoch, 1'b0, "RELEASE of the new epoch", unused);
    link_expect_released(round, 1'b0, "root, new epoch");
    link_finish("epochs");
  endtask

  // ABORT received at the root and at a member with arrivals parked and a completer kept
  task automatic test_link_abort();
    cluster_mask_t mask = '1;
    cluster_id_t members[$];
    cluster_id_t sender;
    cluster_id_t counted;
    cluster_id_t root = link_peer(2);
    int unsigned b = $urandom_range(7);
    int unsigned member_entry = 8 + $urandom_range(7);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    link_start();
    link_members(mask, members);
    sender = members[$urandom_range(2)];

    // Root: its own arrivals complete, one member counted, another member aborts
    link_barrier(b, 3, cluster_id, mask, epoch);
    link_round_clear(round);
    link_arrivals(b, 2, 1, round, "root");
    counted = members[0] == sender ? members[1] : members[0];
    link_deliver(link_to_me(LINK_ARRIVE, counted, b, epoch, 1'b0));
    link_clear_errors();
    link_deliver(link_to_me(LINK_ABORT, sender, b, epoch, 1'b0));
    link_expect_failed(round, "root aborted by a member");
    foreach (members[i])
      if (members[i] != sender)
        link_expect_msg(LINK_ABORT, members[i], b, epoch, 1'b0, $sformatf("ABORT passed on to member %0d", members[i]));
    link_expect_quiet(10, "root after its ABORTs");
    expect_error_log(ERR_ABORT, '0, '0, obj_addr(b), 1, "ABORT received at the root");
    link_check_error_count("ABORT received at the root");
    link_expect_cfg(b, link_cfg_word(0, cluster_id, mask, epoch), "root entry after the ABORT");
    link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, "root object after the ABORT");
    // The abort leaves the arrived mask as it was, and the root passed it on
    link_expect_state(b, link_state_word(0, link_bit(cluster_id) | link_bit(counted), '0, 1, 0, 1),
                      "root entry after the ABORT");

    // A second ABORT of the same epoch meets a disabled entry
    link_deliver(link_to_me(LINK_ABORT, members[2] == sender ? members[0] : members[2], b, epoch, 1'b0), 10);
    link_expect_quiet(10, "second ABORT at the root");
    csr_expect(RegErrCount, 1, 32'hffff, "(second ABORT at the root is not logged)");

    // Member: completed and sent its ARRIVE, then the root aborts
    link_barrier(member_entry, 3, root, link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(1)), epoch + 1);
    link_round_clear(round);
    link_arrivals(member_entry, 2, 1, round, "member");
    link_expect_msg(LINK_ARRIVE, root, member_entry, epoch + 1, 1'b0, "member ARRIVE before the ABORT");
    link_clear_errors();
    link_deliver(link_to_me(LINK_ABORT, root, member_entry, epoch + 1, 1'b0));
    link_expect_failed(round, "member aborted by the root");
    link_expect_quiet(20, "member sends nothing on an ABORT");
    expect_error_log(ERR_ABORT, '0, '0, obj_addr(member_entry), 1, "ABORT received at a member");
    link_expect_cfg(member_entry, link_cfg_word(0, root, link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(1)),
                                                epoch + 1), "member entry after the ABORT");
    link_expect_object(member_entry, MODE_OFF, 1'b0, 0, 0, 0, 0, "member object after the ABORT");
    link_expect_state(member_entry, link_state_word(0, '0, '0, 0, 0, 1), "member entry after the ABORT");
    obj_expect(OP_OBJ_ARRIVE, member_entry, 0, ST_ERROR, '0, "arrival on the aborted object");
    link_deliver(link_to_me(LINK_ABORT, root, member_entry, epoch + 1, 1'b0), 10);
    link_check_error_count("ABORT received at a member");

    // Member aborted while it has nothing parked and no ARRIVE sent
    link_unconfigure(member_entry);
    link_barrier(member_entry, 3, root, link_bit(cluster_id) | link_bit(root), epoch + 2);
    link_clear_errors();
    link_deliver(link_to_me(LINK_ABORT, root, member_entry, epoch + 2, 1'b0));
    link_expect_object(member_entry, MODE_OFF, 1'b0, 0, 0, 0, 0, "idle member object after the ABORT");
    expect_error_log(ERR_ABORT, '0, '0, obj_addr(member_entry), 1, "ABORT of an idle member");

    // Two clusters abort at once: this member's own abort goes out, and the root's ABORT
    // that crosses it finds the entry disabled
    link_unconfigure(member_entry);
    link_barrier(member_entry, 3, root, link_bit(cluster_id) | link_bit(root), epoch + 4);
    link_round_clear(round);
    link_arrivals(member_entry, 2, 0, round, "member aborting with the root");
    link_clear_errors();
    obj_config(member_entry, MODE_BARRIER, 0, 3);
    link_expect_failed(round, "member aborting with the root");
    link_expect_msg(LINK_ABORT, root, member_entry, epoch + 4, 1'b0, "ABORT of the member to the root");
    link_deliver(link_to_me(LINK_ABORT, root, member_entry, epoch + 4, 1'b0), 10);
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(member_entry), 2, "member aborting with the root");
    link_check_error_count("ABORT crossing this member's own");
    link_expect_object(member_entry, MODE_BARRIER, 1'b0, 0, 0, 3, 0, "rewritten object after the crossing ABORT");
    link_expect_quiet(10, "after the crossing ABORT");

    // Both work again after a reconfiguration
    link_unconfigure(b);
    link_barrier(b, 1, cluster_id, link_bit(cluster_id) | link_bit(sender), epoch + 3);
    link_round_clear(round);
    link_arrivals(b, 0, 1, round, "root after the reconfiguration");
    link_deliver(link_to_me(LINK_ARRIVE, sender, b, epoch + 3, 1'b0));
    link_expect_msg(LINK_RELEASE, sender, b, epoch + 3, 1'b0, "RELEASE after the reconfiguration");
    link_expect_released(round, 1'b0, "root after the reconfiguration");
    link_finish("aborts received");
  endtask

  // Aborts started in this cluster: OBJ_CMD WRITE and a parity error on an enabled entry's
  // object, at a member and at the root, and an ABORT that replaces an owed ARRIVE
  task automatic test_link_abort_trigger();
    cluster_mask_t all = '1;
    cluster_id_t members[$];
    cluster_id_t root = link_peer(1);
    cluster_mask_t member_mask = link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(3));
    int unsigned b = $urandom_range(7);
    int unsigned blocker = 8 + $urandom_range(7);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    link_round_t blocked;
    source_t source;
    tag_t tag;
    link_start();
    link_members(all, members);

    for (int variant = 0; variant < 4; variant++) begin
      bit at_root = variant % 2 != 0;
      bit parity = variant >= 2;
      string what = $sformatf("%s at the %s", parity ? "parity error" : "OBJ_CMD WRITE", at_root ? "root" : "member");
      epoch = epoch + 1;
      if (at_root) link_barrier(b, 3, cluster_id, all, epoch);
      else link_barrier(b, 3, root, member_mask, epoch);
      link_round_clear(round);
      link_arrivals(b, 2, !at_root, round, what);
      if (!at_root) link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, {what, ": ARRIVE"});
      link_clear_errors();
      if (parity) begin
        csr_write(RegEccInject, 32'h1);
        obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, at_root ? 2 : 0, !at_root),
                   {what, ": READ whose write carries bad parity"});
        env.model.obj_mark_parity(b);
        obj_next_key(source, tag);
        obj_send(OP_OBJ_READ, b, 0, source, tag);
        expect_answer(source, tag, ST_ERROR, '0, {what, ": READ of the bad record"});
      end else begin
        obj_config(b, MODE_BARRIER, 0, 3);
      end
      link_expect_failed(round, what);
      if (at_root)
        foreach (members[i]) link_expect_msg(LINK_ABORT, members[i], b, epoch, 1'b0, $sformatf("%s: ABORT to %0d", what, members[i]));
      else
        link_expect_msg(LINK_ABORT, root, b, epoch, 1'b0, {what, ": ABORT to the root"});
      link_expect_quiet(10, what);
      if (parity) expect_error_log(ERR_ECC, source, tag, obj_addr(b), 2, what);
      else expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(b), 2, what);
      link_check_error_count(what);
      link_expect_cfg(b, at_root ? link_cfg_word(0, cluster_id, all, epoch) : link_cfg_word(0, root, member_mask, epoch),
                      {what, ": entry disabled"});
      link_expect_state(b, link_state_word(0, '0, '0, 1), {what, ": entry after the ABORT left"});
      if (parity) link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, {what, ": object off"});
      else link_expect_object(b, MODE_BARRIER, 1'b0, 0, 0, 3, 0, {what, ": object rewritten"});

      // The trigger on a disabled entry does nothing more
      obj_config(b, MODE_BARRIER, 0, 3);
      link_expect_quiet(10, {what, ": OBJ_CMD WRITE with the entry disabled"});
      link_unconfigure(b);
    end

    // An owed ARRIVE, behind a message held in link_out, is replaced by the ABORT
    link_barrier(blocker, 1, root, member_mask, epoch);
    link_barrier(b, 1, root, member_mask, epoch);
    u_link.out_stall = 1;
    link_round_clear(blocked);
    link_arrivals(blocker, 0, 1, blocked, "message that holds link_out");
    link_expect_msg(LINK_ARRIVE, root, blocker, epoch, 1'b0, "ARRIVE held in link_out");
    link_round_clear(round);
    link_arrivals(b, 0, 1, round, "ARRIVE owed behind it");
    wait_cycles(20);
    link_expect_state(b, link_state_word(0, '0, link_bit(root)), "ARRIVE owed");
    csr_expect(RegStatus, 32'h0, 32'h1, "(IDLE with a message held in link_out and another owed)");
    link_clear_errors();
    obj_config(b, MODE_BARRIER, 0, 1);
    link_expect_failed(round, "completer flushed while its ARRIVE is owed");
    link_expect_state(b, link_state_word(0, '0, link_bit(root), 1), "ABORT owed in place of the ARRIVE");
    u_link.out_stall = 0;
    link_expect_msg(LINK_ABORT, root, b, epoch, 1'b0, "ABORT in place of the owed ARRIVE");
    link_expect_quiet(10, "after the ABORT in place of the ARRIVE");
    link_deliver(link_to_me(LINK_RELEASE, root, blocker, epoch, 1'b0));
    link_expect_released(blocked, 1'b0, "entry that held link_out");
    wait_cycles(20);
    csr_expect(RegStatus, 32'h1, 32'h1, "(IDLE once every message left)");
    link_check_error_count("ABORT in place of an owed ARRIVE");
    link_finish("aborts started here");
  endtask

  // Races

  // A RELEASE operation and arrivals on the same object close together: a doorbell counts
  // either way, a core arrival is refused while held or parks for the next generation
  task automatic test_link_release_race();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    int unsigned limit = 3;
    int unsigned count = 0;
    int unsigned refused = 0;
    int unsigned parked_early = 0;
    link_round_t round;
    source_t carried_source[$];
    tag_t carried_tag[$];
    source_t source;
    tag_t tag;
    dma_burst burst;
    core_rsp_t rsp;
    link_start();
    link_barrier(b, limit, root, mask, epoch);

    for (int g = 0; g < 16; g++) begin
      int delay = int'($urandom_range(12)) - 4;
      string what = $sformatf("generation %0d, RELEASE %0d cycles after the arrivals", g, delay);

      // Complete the generation with a doorbell, on top of what the last race left
      link_round_clear(round);
      round.sources = carried_source;
      round.tags = carried_tag;
      carried_source.delete();
      carried_tag.delete();
      link_arrivals(b, limit - 1 - count, 0, round, what);
      burst = dma_post(2, b, 32'd1);
      dma_expect_b(burst, AXI_RESP_OKAY, {what, ": doorbell that completes"});
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(g), {what, ": ARRIVE"});

      // RELEASE, a doorbell arrival and a core arrival close together
      if (delay < 0) begin
        link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'(g)));
        wait_cycles(-delay);
      end
      obj_next_key(source, tag);
      obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
      burst = dma_post(3, b, 32'd1);
      if (delay >= 0) link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'(g)), delay);
      link_expect_released(round, 1'(g), what);
      dma_expect_b(burst, AXI_RESP_OKAY, {what, ": doorbell arrival in the race"});
      for (int n = 0; n < 60 && !answered(source, tag); n++) @(posedge clk);
      count = 1;
      if (answered(source, tag)) begin
        wait_answer(source, tag, rsp);
        if (rsp.status != ST_ERROR) env.error($sformatf("%s: core arrival in the race answered %s", what, rsp.status.name()));
        refused++;
      end else begin
        carried_source.push_back(source);
        carried_tag.push_back(tag);
        count = 2;
        parked_early++;
      end
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g + 1), count == 2, count, 0),
                 {what, ": READ after the race"});
    end
    $display("release race: %0d core arrivals refused while held, %0d parked for the next generation",
             refused, parked_early);
    if (refused == 0 || parked_early == 0) env.error("the race never went both ways");
    link_check_error_count("release race", 0);
    link_cfg_set(b, 0, root, mask, epoch);
    obj_config(b, MODE_OFF, 0, 0);
    foreach (carried_source[i]) expect_answer(carried_source[i], carried_tag[i], ST_ERROR, '0, "arrival flushed at the end");
    link_finish("release race");
  endtask

  // DR-17: the object is reconfigured while its released list is walked with the response
  // channel stalled, and no wake is answered twice
  task automatic test_link_walk_reconfigure();
    cluster_id_t root = link_peer(3);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    link_round_t late;
    int unsigned seen;
    int unsigned flushed;
    bit late_done[2];
    source_t source;
    tag_t tag;
    link_start();
    for (int variant = 0; variant < 4; variant++) begin
      bit abort = variant % 2 != 0;
      string what = abort ? "OBJ_CMD WRITE with the entry enabled" : "entry disabled, then OBJ_CMD WRITE";
      epoch = epoch + 1;
      link_barrier(b, 9, root, mask, epoch);
      link_round_clear(round);
      link_arrivals(b, 8, 1, round, what);
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, {what, ": ARRIVE"});
      link_clear_errors();

      // Stall the response channel once two or three answers have left
      fork
        begin
          do begin
            @(posedge clk);
            seen = 0;
            foreach (round.sources[i]) if (answered(round.sources[i], round.tags[i])) seen++;
          end while (seen < 2 + variant / 2);
          env.rsp_stall = 1;
        end
      join_none
      link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
      for (int n = 0; n < 500 && !env.rsp_stall; n++) @(posedge clk);
      if (!env.rsp_stall) env.error($sformatf("%s: fewer than two wakes after the RELEASE", what));

      // Arrivals of the next generation park behind the walk
      link_round_clear(late);
      for (int i = 0; i < 2; i++) begin
        obj_next_key(source, tag);
        obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
        late.sources.push_back(source);
        late.tags.push_back(tag);
      end
      wait_cycles(30);
      seen = 0;
      foreach (round.sources[i]) if (answered(round.sources[i], round.tags[i])) seen++;
      $display("%s: %0d of 8 wakes left before the reconfiguration", what, seen);
      if (seen >= 8) env.error($sformatf("%s: every wake left before the stall", what));
      if (!abort) link_cfg_set(b, 0, root, mask, epoch);
      obj_config(b, MODE_BARRIER, 0, 9);
      if (abort) link_expect_msg(LINK_ABORT, root, b, epoch, 1'b0, {what, ": ABORT to the root"});
      env.rsp_stall = 0;
      link_expect_released(round, 1'b0, what);

      // The flush answers only what parked after the release, if it parked before the rewrite
      flushed = 0;
      foreach (late.sources[i]) begin
        late_done[i] = 0;
        for (int n = 0; n < 100 && !answered(late.sources[i], late.tags[i]); n++) @(posedge clk);
        if (answered(late.sources[i], late.tags[i])) begin
          expect_answer(late.sources[i], late.tags[i], ST_ERROR, '0, {what, ": arrival parked after the release"});
          late_done[i] = 1;
          flushed++;
        end
      end
      wait_cycles(50);
      link_check_error_count(what);
      if (flushed != 0) begin
        expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(b), abort ? 2 : 1, {what, ": arrivals parked after the release"});
        env.hit("link_walk_late_arrivals_flushed");
      end
      if (abort) link_expect_cfg(b, link_cfg_word(0, root, mask, epoch), {what, ": entry disabled"});
      link_unconfigure(b);
      foreach (late.sources[i])
        if (!late_done[i])
          expect_answer(late.sources[i], late.tags[i], ST_ERROR, '0, {what, ": arrival parked after the rewrite"});
      env.hit("link_walk_reconfigured");
    end
    require_cover("link_walk_late_arrivals_flushed");
    link_finish("walk and reconfiguration");
  endtask

  // An ABORT received while an arrival completes the local count: an arrival before the
  // abort operation is handled as on the combined barrier and then answered ERROR by it, one
  // after it finds the object off, and none is released with OK
  task automatic test_link_abort_race();
    cluster_mask_t mask = '1;
    cluster_id_t members[$];
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    source_t source;
    tag_t tag;
    dma_burst burst;
    link_msg_t msg;
    int unsigned slverr;
    int unsigned kept_before = 0;
    int unsigned after = 0;
    link_start();
    link_members(mask, members);
    for (int rep = 0; rep < 16; rep++) begin
      bit at_root = rep % 2 != 0;
      bit doorbell = (rep / 2) % 3 == 2;
      int delay = int'($urandom_range(11)) - 3;
      cluster_id_t sender = at_root ? members[0] : members[1];
      string what = $sformatf("%s, %s arrival, ABORT %0d cycles after it", at_root ? "root" : "member",
                              doorbell ? "doorbell" : "core", delay);
      epoch = epoch + 1;
      link_barrier(b, 3, at_root ? cluster_id : sender, mask, epoch);
      link_round_clear(round);
      link_arrivals(b, 2, 0, round, what);
      link_clear_errors();
      msg = link_to_me(LINK_ABORT, sender, b, epoch, 1'b0);
      if (delay < 0) begin
        link_send(msg);
        wait_cycles(-delay);
      end
      if (doorbell) burst = dma_post(4, b, 32'd1);
      else begin
        obj_next_key(source, tag);
        obj_send(OP_OBJ_ARRIVE, b, 0, source, tag);
      end
      if (delay >= 0) link_send(msg, delay);
      link_wait_taken();
      link_expect_failed(round, what);
      slverr = 0;
      if (doorbell) begin
        u_axi.wait_done(burst);
        slverr = burst.done && burst.resp == AXI_RESP_SLVERR;
        if (slverr) after++;
        else kept_before++;
      end else begin
        expect_answer(source, tag, ST_ERROR, '0, {what, ": racing core arrival"});
      end
      wait_cycles(20);
      link_check_error_count(what, slverr);

      // Only the ABORTs the root passes on, and at a member perhaps its ARRIVE from before
      foreach (u_link.out_seen[i]) begin
        msg = u_link.out_seen[i].msg;
        if (at_root ? (msg.kind != LINK_ABORT || msg.destination == sender) : msg.kind != LINK_ARRIVE)
          env.error($sformatf("%s: unexpected link_out %s", what, link_text(msg)));
      end
      u_link.out_seen.delete();
      link_expect_cfg(b, link_cfg_word(0, at_root ? cluster_id : sender, mask, epoch), {what, ": entry disabled"});
      link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, {what, ": object off"});
      link_unconfigure(b);
    end
    $display("abort race: doorbell arrivals %0d applied before the abort operation, %0d refused after it",
             kept_before, after);
    link_finish("abort race");
  endtask

  // Reset

  // Reset with arrivals parked, ARRIVE held in link_out and messages on their way in
  task automatic test_link_reset();
    cluster_id_t root = link_peer(1);
    cluster_id_t member = link_peer(2);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root) | link_bit(member);
    int unsigned b = $urandom_range(7);
    int unsigned root_entry = 8 + $urandom_range(7);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    link_round_t lost;
    longint unsigned unused;
    for (int rep = 0; rep < 3; rep++) begin
      link_start();
      link_barrier(b, 3, root, mask, epoch);
      link_barrier(root_entry, 2, cluster_id, mask, epoch);
      link_round_clear(lost);

      // Atomics in flight at the reset too
      use_lines(4, 2);
      env.max_outstanding = 2;
      env.request_rate_pct = 20;
      env.ops_per_core = 100_000;
      env.generate_requests = 1;
      u_link.out_stall = 1;
      link_arrivals(b, 2, 1, lost, "member before the reset");
      link_arrivals(root_entry, 1, 0, lost, "root before the reset");
      link_deliver(link_to_me(LINK_ARRIVE, member, root_entry, epoch, 1'b0));
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE held in link_out at the reset");
      link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0), 3 + $urandom_range(10));
      link_send(link_to_me(LINK_ARRIVE, root, root_entry, epoch, 1'b0), $urandom_range(10));
      wait_cycles($urandom_range(8));
      if (!link_out_valid) env.error("no message held in link_out at the reset");
      if (env.model.outstanding() <= lost.sources.size() + 1) env.error("no atomic in flight at the reset");
      env.hit("link_reset_with_message_held");
      env.generate_requests = 0;

      apply_reset(1 + $urandom_range(8));
      link_reset_bases();
      u_link.out_stall = 0;
      u_link.out_seen.delete();
      obj_wait_init();
      link_expect_quiet(40, "after the reset");
      for (int e = 0; e < NumCombined; e++) begin
        link_expect_cfg(e, '0, "after the reset");
        link_expect_state(e, '0, "after the reset");
      end
      csr_expect(RegErrCount, 0, 32'hffff, "(after the reset)");
      link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, "member object after the reset");
      foreach (lost.sources[i])
        if (answered(lost.sources[i], lost.tags[i])) env.error("an arrival parked before the reset was answered");
      if (answered(lost.kept_source, lost.kept_tag)) env.error("the completer kept before the reset was answered");
      epoch = epoch + 1;
    end

    // Configured again, the barriers work
    link_start();
    link_barrier(b, 2, root, mask, epoch);
    link_barrier(root_entry, 1, cluster_id, mask, epoch);
    link_round_clear(round);
    link_arrivals(b, 1, 1, round, "member after the resets");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE after the resets");
    link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
    link_expect_released(round, 1'b0, "member after the resets");
    link_round_clear(round);
    link_arrivals(root_entry, 0, 1, round, "root after the resets");
    link_send(link_to_me(LINK_ARRIVE, root, root_entry, epoch, 1'b0));
    link_send(link_to_me(LINK_ARRIVE, member, root_entry, epoch, 1'b0));
    link_expect_releases(root_entry, mask, epoch, 1'b0, "root after the resets", unused);
    link_expect_released(round, 1'b0, "root after the resets");
    link_finish("reset");
    flush_and_check();
  endtask

  // A link message and a request presented through reset are taken at the first transfer edge
  task automatic test_link_first_cycle();
    source_t source = 5'd9;
    tag_t tag = 6'd17;
    link_msg_t msg;
    for (int rep = 0; rep < 2; rep++) begin
      msg = link_to_me(rep == 0 ? LINK_ARRIVE : LINK_RELEASE, link_peer(1), 3 + rep, 4'd0, 1'b0);
      u_link.keep_in_reset = 1;
      env.hold_in_reset[DirectedPort] = 1;
      fork
        apply_reset(rep == 0 ? 1 : 4);
        begin
          wait_cycles(1);
          link_send(msg);
          send(OP_AMO_ADD, SIZE_64, make_addr(fresh_line(), 3'd2, 1'b0), 64'd5, source, tag + 6'(rep));
        end
      join
      u_link.keep_in_reset = 0;
      env.hold_in_reset[DirectedPort] = 0;
      link_reset_bases();
      link_wait_taken();
      if (first_link_edge != FirstTransferEdge)
        env.error($sformatf("link_in message taken at edge %0d after rst_ni rose, expected %0d", first_link_edge,
                            FirstTransferEdge));
      if (first_request_edge != FirstTransferEdge)
        env.error($sformatf("request taken at edge %0d after rst_ni rose, expected %0d", first_request_edge,
                            FirstTransferEdge));
      expect_status(source, tag + 6'(rep), ST_OK, "atomic presented through reset");
      expect_error_log(ERR_LINK, '0, tag_t'(DROP_DISABLED), link_drop_addr(msg), 1,
                       "message presented through reset, for an entry that reset disabled");
      link_check_error_count("message presented through reset");
      link_clear_errors();
    end

    // An ABORT of epoch 0 through reset meets a disabled entry of epoch 0 and is ignored
    u_link.keep_in_reset = 1;
    fork
      apply_reset(2);
      begin
        wait_cycles(1);
        link_send(link_to_me(LINK_ABORT, link_peer(2), 6, 4'd0, 1'b0));
      end
    join
    u_link.keep_in_reset = 0;
    link_reset_bases();
    link_wait_taken(10);
    if (first_link_edge != FirstTransferEdge)
      env.error($sformatf("ABORT taken at edge %0d after rst_ni rose, expected %0d", first_link_edge, FirstTransferEdge));
    csr_expect(RegErrCount, 0, 32'hffff, "(ABORT of epoch 0 right after reset)");
    link_drop_case(link_to_me(LINK_ABORT, link_peer(2), 6, 4'd5, 1'b0), DROP_EPOCH, "ABORT of another epoch after reset");
    link_start();
    link_finish("first cycle");
  endtask

  // Budgets

  // Root: last ARRIVE taken to the first RELEASE valid. Member: RELEASE taken to the first
  // woken arrival's response valid on an idle port, and the completing arrival taken at the
  // object engine's port to ARRIVE valid. The same arrival from the block's own ports is
  // reported as a figure.
  task automatic test_link_budgets();
    cluster_id_t other = link_peer(1);
    cluster_id_t third = link_peer(2);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(other) | link_bit(third);
    int unsigned root_entry = $urandom_range(7);
    int unsigned member_entry = 8 + $urandom_range(7);
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    longint unsigned accepted;
    longint unsigned first;
    longint unsigned seen;
    longint unsigned woken;
    int unsigned root_worst = 0;
    int unsigned member_worst = 0;
    int unsigned completer_worst = 0;
    int unsigned core_worst = 0;
    int unsigned doorbell_worst = 0;
    int unsigned engine_core_worst = 0;
    int unsigned engine_doorbell_worst = 0;
    int unsigned engine_seen = 0;
    longint unsigned taken;
    dma_burst burst;
    link_start();
    env.rsp_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    u_axi.b_ready_pct = 100;
    link_barrier(root_entry, 2, cluster_id, mask, epoch);
    link_barrier(member_entry, 4, other, mask, epoch);

    for (int g = 0; g < 6; g++) begin
      // Root, with its own completion and the first member in before the last member
      link_round_clear(round);
      link_arrivals(root_entry, 1, 1, round, "root");
      link_deliver(link_to_me(LINK_ARRIVE, g % 2 ? third : other, root_entry, epoch, 1'(g)), 20);
      link_deliver(link_to_me(LINK_ARRIVE, g % 2 ? other : third, root_entry, epoch, 1'(g)), 0);
      accepted = link_last_taken();
      link_expect_releases(root_entry, mask, epoch, 1'(g), "root budget", first);
      if (first > accepted && first - 1 - accepted > root_worst) root_worst = first - 1 - accepted;
      if (first <= accepted) env.error($sformatf("RELEASE seen at %0d, not after the ARRIVE taken at %0d", first, accepted));
      link_expect_released(round, 1'(g), "root budget");

      // Member: a core arrival completes, then the RELEASE wakes the parked ones
      link_round_clear(round);
      link_arrivals(member_entry, 3, g % 2 == 0, round, "member");
      link_engine_doorbell.delete(member_entry);
      if (g % 2 == 0) begin
        link_expect_out(LINK_ARRIVE, other, member_entry, epoch, 1'(g), "ARRIVE after a core arrival", seen);
        accepted = dma_req_cycle[{round.kept_source, round.kept_tag}];
        if (seen - 1 - accepted > core_worst) core_worst = seen - 1 - accepted;
        if (!link_engine_core.exists({round.kept_source, round.kept_tag})) begin
          env.error($sformatf("generation %0d: asu_sobj's core port never took the completing arrival", g));
        end else begin
          taken = link_engine_core[{round.kept_source, round.kept_tag}];
          if (seen <= taken)
            env.error($sformatf("ARRIVE seen at %0d, not after the engine took the arrival at %0d", seen, taken));
          else if (seen - 1 - taken > engine_core_worst) engine_core_worst = seen - 1 - taken;
          engine_seen++;
        end
      end else begin
        burst = dma_post(1, member_entry, 32'd1);
        for (int n = 0; n < 200 && !burst.beat_sent[0]; n++) @(posedge clk);
        link_expect_out(LINK_ARRIVE, other, member_entry, epoch, 1'(g), "ARRIVE after a doorbell arrival", seen);
        accepted = dma_w_cycle;
        if (seen - 1 - accepted > doorbell_worst) doorbell_worst = seen - 1 - accepted;
        if (!link_engine_doorbell.exists(member_entry)) begin
          env.error($sformatf("generation %0d: asu_sobj's doorbell port never took the completing beat", g));
        end else begin
          taken = link_engine_doorbell[member_entry];
          if (seen <= taken)
            env.error($sformatf("ARRIVE seen at %0d, not after the engine took the doorbell at %0d", seen, taken));
          else if (seen - 1 - taken > engine_doorbell_worst) engine_doorbell_worst = seen - 1 - taken;
          engine_seen++;
        end
        dma_expect_b(burst, AXI_RESP_OKAY, "doorbell arrival that completes");
      end
      wait_cycles(30);
      link_deliver(link_to_me(LINK_RELEASE, other, member_entry, epoch, 1'(g)), 0);
      accepted = link_last_taken();
      for (int n = 0; n < 200 && !answered(round.sources[0], round.tags[0]); n++) @(posedge clk);
      if (answered(round.sources[0], round.tags[0])) begin
        woken = answers[int'({round.sources[0], round.tags[0]})].cycle - 1;
        if (woken - accepted > member_worst) member_worst = woken - accepted;
      end
      if (round.kept) begin
        for (int n = 0; n < 200 && !answered(round.kept_source, round.kept_tag); n++) @(posedge clk);
        if (answered(round.kept_source, round.kept_tag)) begin
          woken = answers[int'({round.kept_source, round.kept_tag})].cycle - 1;
          if (woken - accepted > completer_worst) completer_worst = woken - accepted;
        end
      end
      link_expect_released(round, 1'(g), "member budget");
    end
    if (engine_seen != 6)
      env.error($sformatf("the engine's handshake was found for %0d of 6 completing arrivals", engine_seen));
    metric("link_root_arrive_to_release_cycles", real'(root_worst), "cycles", "<=", 4.0);
    metric("link_member_release_to_wake_cycles", real'(member_worst), "cycles", "<=", 10.0);
    metric("link_engine_arrival_to_arrive_cycles",
           real'(engine_core_worst > engine_doorbell_worst ? engine_core_worst : engine_doorbell_worst), "cycles", "<=",
           4.0);
    $display("FIGURE link_engine_core_arrival_to_arrive_cycles %0d (asu_sobj's core port to ARRIVE valid)",
             engine_core_worst);
    $display("FIGURE link_engine_doorbell_arrival_to_arrive_cycles %0d (asu_sobj's doorbell port to ARRIVE valid)",
             engine_doorbell_worst);
    $display("FIGURE link_member_release_to_completer_answer_cycles %0d", completer_worst);
    $display("FIGURE link_core_request_to_arrive_cycles %0d (request taken at core_req to ARRIVE valid)", core_worst);
    $display("FIGURE link_doorbell_beat_to_arrive_cycles %0d (W beat taken at the AXI port to ARRIVE valid)",
             doorbell_worst);
    link_check_error_count("budgets", 0);
    link_finish("budgets");
  endtask

  // Aborts against partial LINK_CFG writes

  // An abort and a LINK_CFG write with some byte strobes clear, swept against each other one
  // cycle at a time, so that the abort reaches the entry before the write in some runs and
  // after it in others. The bytes the write leaves out come from the entry as it stands when
  // the write takes effect, so the abort is never undone. We also ask that the write cancels
  // nothing the abort owes: every ABORT leaves and every arrival parked here gets ERROR.

  typedef enum int unsigned {
    LINK_RACE_CMD,
    LINK_RACE_PARITY,
    LINK_RACE_RECEIVED
  } link_race_e;

  // The EPOCH byte or the two upper bytes written with the values they hold, or the EPOCH
  // byte written with the next epoch
  typedef enum int unsigned {
    LINK_WRITE_EPOCH_BYTE,
    LINK_WRITE_UPPER_BYTES,
    LINK_WRITE_NEW_EPOCH
  } link_write_e;

  int unsigned link_race_write_first;
  int unsigned link_race_abort_first;
  int unsigned link_race_failed_runs;

  function automatic string link_race_name(link_race_e trigger);
    case (trigger)
      LINK_RACE_CMD: return "OBJ_CMD WRITE";
      LINK_RACE_PARITY: return "parity error";
      default: return "received ABORT";
    endcase
  endfunction

  function automatic string link_write_name(link_write_e kind);
    case (kind)
      LINK_WRITE_EPOCH_BYTE: return "EPOCH byte";
      LINK_WRITE_UPPER_BYTES: return "upper bytes";
      default: return "new EPOCH byte";
    endcase
  endfunction

  // Unused bits and the bytes outside the strobes carry noise
  function automatic logic [31:0] link_race_word(link_write_e kind, epoch_t epoch, output logic [3:0] strb);
    logic [31:0] noise = $urandom;
    strb = kind == LINK_WRITE_UPPER_BYTES ? 4'b1100 : 4'b0100;
    return {noise[31:20], epoch, noise[15:0]};
  endfunction

  // Two arrivals of three parked here. As the root of all four clusters one member has
  // arrived too, and sender is a member that may abort. As a member the root is sender.
  task automatic link_race_setup(int unsigned b, bit at_root, epoch_t epoch, output cluster_id_t root,
                                 output cluster_mask_t mask, output cluster_id_t sender,
                                 output link_round_t round, input string what);
    cluster_id_t members[$];
    if (at_root) begin
      root = cluster_id;
      mask = '1;
      link_members(mask, members);
      members.shuffle();
      sender = members[0];
    end else begin
      root = link_peer(1);
      mask = link_bit(cluster_id) | link_bit(root) | link_bit(link_peer(2));
      sender = root;
    end
    link_barrier(b, 3, root, mask, epoch);
    link_round_clear(round);
    link_arrivals(b, 2, 0, round, what);
    if (at_root) link_deliver(link_to_me(LINK_ARRIVE, members[1], b, epoch, 1'b0));
  endtask

  // The ABORTs the abort owes: to the root from a member, and from the root to every other
  // member but the one whose ABORT started it
  function automatic void link_race_aborts(link_race_e trigger, bit at_root, cluster_id_t root,
                                           cluster_mask_t mask, cluster_id_t sender,
                                           output cluster_id_t expected[$]);
    cluster_id_t members[$];
    expected.delete();
    if (!at_root) begin
      if (trigger != LINK_RACE_RECEIVED) expected.push_back(root);
      return;
    end
    link_members(mask, members);
    foreach (members[i]) if (trigger != LINK_RACE_RECEIVED || members[i] != sender) expected.push_back(members[i]);
  endfunction

  // OBJ_CMD WRITE of the barrier, with the LINK_CFG write queued right behind it when delay is
  // negative, or delay cycles after it
  task automatic link_race_cmd(int unsigned b, int delay, logic [31:0] data, logic [3:0] strb, string what);
    logic [ApbAddrWidth-1:0] cfg_addr = RegLinkCfg0 + 12'(4 * b);
    logic [31:0] unused;
    logic slverr;
    int unsigned cmd_handle;
    int unsigned cfg_handle = 0;
    int unsigned cmd_ticket;
    int unsigned cfg_ticket = 0;
    csr_write(RegObjIndex, b);
    csr_write(RegObjMode, 32'(MODE_BARRIER));
    csr_write(RegObjCount, 0);
    csr_write(RegObjLimit, 3);
    csr_write(RegObjThreshold, 0);
    cmd_handle = env.model.obj_cmd_start(1, b, MODE_BARRIER, 0, 3, 0, env.cycle);
    cmd_ticket = u_apb.issue(1'b1, RegObjCmd, 32'd2, 4'hf);
    if (delay < 0) cfg_ticket = u_apb.issue(1'b1, cfg_addr, data, strb);
    while (!u_apb.take_result(cmd_ticket, unused, slverr)) @(posedge clk);
    if (slverr) env.error($sformatf("%s: OBJ_CMD WRITE answered PSLVERR", what));

    // The queued write's setup phase follows the command's access phase at once
    if (delay < 0) cfg_handle = env.model.link_reg_start(LINK_REG_CFG_WRITE, b, data, strb, env.cycle);
    env.model.obj_cmd_done(cmd_handle, 0, '0);
    if (delay >= 0) begin
      wait_cycles(delay);
      link_cfg_raw(b, data, strb, 0, what);
      return;
    end
    while (!u_apb.take_result(cfg_ticket, unused, slverr)) @(posedge clk);
    if (slverr) env.error($sformatf("%s: LINK_CFG[%0d] write %08h strobes %04b answered PSLVERR", what, b, data, strb));
    #1;
    env.model.link_reg_done(cfg_handle, slverr, '0, link_cfg_completed);
  endtask

  // One run: set up, race the trigger against the write, then check what the group needs
  task automatic link_race_run(link_race_e trigger, int unsigned b, bit at_root, int delay, link_write_e kind,
                               bit hold, inout epoch_t epoch);
    cluster_id_t root;
    cluster_mask_t mask;
    cluster_id_t sender;
    cluster_id_t expected[$];
    link_round_t round;
    link_msg_t msg;
    epoch_t written;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] state;
    source_t source;
    tag_t tag;
    source_t stranded_sources[$];
    tag_t stranded_tags[$];
    int unsigned sent[NumClusters];
    int unsigned answered_count = 0;
    int unsigned aborts_missing = 0;
    int unsigned errors_before = env.errors;
    bit write_first;
    string role = "member";
    string held = "";
    string order = "abort first";
    string timing;
    longint unsigned start;
    string verdict = "pass";
    string what;

    if (at_root) role = "root";
    if (hold) held = ", link_out held";
    what = $sformatf("%s at the %s, %s write %0d cycles after it%s", link_race_name(trigger), role,
                     link_write_name(kind), delay, held);
    epoch = epoch + 1;
    written = kind == LINK_WRITE_NEW_EPOCH ? epoch + 1 : epoch;
    link_race_setup(b, at_root, epoch, root, mask, sender, round, what);
    link_race_aborts(trigger, at_root, root, mask, sender, expected);
    data = link_race_word(kind, written, strb);
    if (trigger == LINK_RACE_PARITY) begin
      csr_write(RegEccInject, 32'h1);
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 2, 0),
                 {what, ": READ whose write carries bad parity"});
      env.model.obj_mark_parity(b);
    end
    link_clear_errors();
    u_link.out_seen.delete();

    // A held link output keeps the ABORTs owed, and a LINK_CFG write waits for them
    if (hold) begin
      u_link.out_stall = 1;
      fork
        begin
          wait_cycles(40);
          u_link.out_stall = 0;
        end
      join_none
    end
    link_watch_addr = RegLinkCfg0 + 12'(4 * b);
    link_watch_object = b;
    link_watch_setup = 0;
    link_watch_access = 0;

    // The race
    case (trigger)
      LINK_RACE_CMD: link_race_cmd(b, delay, data, strb, what);
      LINK_RACE_PARITY: begin
        obj_next_key(source, tag);
        fork
          begin
            wait_cycles(delay < 0 ? -delay : 0);
            obj_send(OP_OBJ_READ, b, 0, source, tag);
          end
          begin
            wait_cycles(delay > 0 ? delay : 0);
            link_cfg_raw(b, data, strb, 0, what);
          end
        join
        expect_answer(source, tag, ST_ERROR, '0, {what, ": READ of the bad record"});
      end
      default: begin
        fork
          begin
            wait_cycles(delay < 0 ? -delay : 0);
            link_send(link_to_me(LINK_ABORT, sender, b, epoch, 1'b0));
          end
          begin
            wait_cycles(delay > 0 ? delay : 0);
            link_cfg_raw(b, data, strb, 0, what);
          end
        join
      end
    endcase
    wait_cycles(hold ? 50 : 20);
    case (trigger)
      LINK_RACE_CMD: start = link_watch_cmd;
      LINK_RACE_PARITY: start = link_watch_read;
      default: start = link_last_taken();
    endcase
    timing = $sformatf("setup %0d, access %0d", int'(link_watch_setup - start), int'(link_watch_access - start));

    // Every arrival parked here answered ERROR
    for (int n = 0; n < 500; n++) begin
      answered_count = 0;
      foreach (round.sources[i]) if (answered(round.sources[i], round.tags[i])) answered_count++;
      if (answered_count == round.sources.size()) break;
      @(posedge clk);
    end
    foreach (round.sources[i])
      if (answered(round.sources[i], round.tags[i])) begin
        expect_answer(round.sources[i], round.tags[i], ST_ERROR, '0, {what, ": parked arrival"});
      end else begin
        stranded_sources.push_back(round.sources[i]);
        stranded_tags.push_back(round.tags[i]);
      end
    if (stranded_sources.size() != 0)
      env.error($sformatf("%s: %0d parked arrivals left without an answer", what, stranded_sources.size()));

    // Every ABORT the abort owes leaves once, with the epoch the other clusters hold, unless the
    // write moved this entry to another epoch
    wait_cycles(40);
    foreach (sent[k]) sent[k] = 0;
    foreach (u_link.out_seen[i]) begin
      msg = u_link.out_seen[i].msg;
      if (int'(msg.barrier) != b) continue;
      if (msg.kind != LINK_ABORT || (msg.epoch != epoch && !(kind == LINK_WRITE_NEW_EPOCH && msg.epoch == written)))
        env.error($sformatf("%s: unexpected link_out %s", what, link_text(msg)));
      else sent[msg.destination]++;
    end
    u_link.out_seen.delete();
    for (int k = 0; k < NumClusters; k++) begin
      bit owed = 0;
      foreach (expected[i]) if (int'(expected[i]) == k) owed = 1;
      if (sent[k] > 1 || (!owed && sent[k] != 0))
        env.error($sformatf("%s: %0d ABORTs to cluster %0d, expected %0d", what, sent[k], k, owed));
      if (owed && sent[k] == 0) aborts_missing++;
    end
    if (aborts_missing != 0)
      env.error($sformatf("%s: %0d of %0d ABORTs never left, so the arrivals parked there get no answer", what,
                          aborts_missing, expected.size()));

    // The entry stays disabled. Its state shows the abort only when the write came first.
    link_expect_cfg(b, link_cfg_word(0, root, mask, written), what);
    link_reg_read(LINK_REG_STATE_READ, b, state);
    write_first = state[12] || state[14];
    if (write_first) link_race_write_first++;
    else link_race_abort_first++;
    link_check_error_count(what);
    env.model.link_check_settled(b, what);

    // Software takes the barrier down, which answers what the abort left parked
    link_unconfigure(b);
    foreach (stranded_sources[i])
      expect_answer(stranded_sources[i], stranded_tags[i], ST_ERROR, '0, {what, ": arrival flushed by software"});
    if (env.errors != errors_before) link_race_failed_runs++;
    if (write_first) order = "write first";
    if (env.errors != errors_before) verdict = "FAIL";
    $display("race %s: %s (%s), %0d of %0d ABORTs, %0d of %0d arrivals answered, %s", what, order, timing,
             expected.size() - aborts_missing, expected.size(), round.sources.size() - stranded_sources.size(),
             round.sources.size(), verdict);
  endtask

  task automatic test_link_cfg_abort(link_race_e trigger);
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    int low = trigger == LINK_RACE_CMD ? -1 : trigger == LINK_RACE_RECEIVED ? -4 : -2;
    int high = trigger == LINK_RACE_PARITY ? 12 : 6;
    int unsigned kinds = trigger == LINK_RACE_RECEIVED ? 2 : 3;
    int unsigned runs = 0;
    link_start();
    link_race_write_first = 0;
    link_race_abort_first = 0;
    link_race_failed_runs = 0;

    // A received ABORT of another epoch would be dropped, so that trigger keeps the epoch
    for (int role = 0; role < 2; role++) begin
      for (int d = low; d <= high; d++) begin
        link_race_run(trigger, b, role != 0, d, link_write_e'((runs + role) % kinds), 0, epoch);
        runs++;
      end
      for (int k = 0; k < 2; k++) begin
        link_race_run(trigger, b, role != 0, (low + high) / 2 + k, link_write_e'(k), 1, epoch);
        runs++;
      end
    end

    $display("%s races: %0d runs, write first in %0d, abort first in %0d, %0d runs failed", link_race_name(trigger),
             runs, link_race_write_first, link_race_abort_first, link_race_failed_runs);
    // An OBJ_CMD WRITE always ends before the LINK_CFG write behind it on the one APB port
    if (trigger != LINK_RACE_CMD && (link_race_write_first == 0 || link_race_abort_first == 0))
      env.error("the sweep did not place the abort on both sides of the write");
    link_finish("abort and partial LINK_CFG write");
  endtask

  // Random traffic

  typedef struct {
    int unsigned barrier;
    cluster_id_t root;
    cluster_mask_t mask;
    epoch_t epoch;
    int unsigned cores;
    int unsigned doorbells;
    int unsigned generations;
    bit ring_ahead;
  } link_group_t;

  link_group_t link_groups[$];
  int link_group_of[NumCombined];
  bit link_traffic_stop;
  int unsigned link_lanes_running;
  int unsigned link_slverr_beats;
  int unsigned link_peer_delay = 0;

  // Progress of each group as the scripted peers see it. At a member group: ARRIVEs this
  // instance sent and RELEASEs the root sent. At a root group: ARRIVEs each member sent and
  // RELEASEs each member received. Either way, the cycle each generation was released.
  int unsigned link_arrives_seen[NumCombined];
  int unsigned link_releases_sent[NumCombined];
  int unsigned link_member_arrives[NumCombined][NumClusters];
  int unsigned link_member_releases[NumCombined][NumClusters];
  longint unsigned link_release_cycle[NumCombined][$];
  int unsigned link_doorbell_done[NumCombined][NumCombined];

  function automatic void link_traffic_reset();
    for (int b = 0; b < NumCombined; b++) begin
      link_group_of[b] = -1;
      link_arrives_seen[b] = 0;
      link_releases_sent[b] = 0;
      link_release_cycle[b].delete();
      for (int m = 0; m < NumClusters; m++) begin
        link_member_arrives[b][m] = 0;
        link_member_releases[b][m] = 0;
      end
      for (int lane = 0; lane < NumCombined; lane++) link_doorbell_done[b][lane] = 0;
    end
    link_groups.delete();
    link_slverr_beats = 0;
    link_peer_delay = 0;
  endfunction

  function automatic bit link_group_done(link_group_t group);
    if (group.root != cluster_id) return link_releases_sent[group.barrier] == group.generations;
    for (int k = 0; k < NumClusters; k++)
      if (group.mask[k] && cluster_id_t'(k) != cluster_id &&
          link_member_releases[group.barrier][k] != group.generations) return 0;
    return 1;
  endfunction

  // The root of a member group releases each generation once the other members are in
  task automatic link_root_releases(link_group_t group, int unsigned generation);
    wait_cycles(link_peer_delay + $urandom_range(60));
    link_send(link_to_me(LINK_RELEASE, group.root, group.barrier, group.epoch, 1'(generation)));
    link_releases_sent[group.barrier] = link_releases_sent[group.barrier] + 1;
    link_release_cycle[group.barrier].push_back(env.cycle);
  endtask

  // A member of a root group arrives for a generation
  task automatic link_member_sends(link_group_t group, cluster_id_t member, int unsigned generation);
    wait_cycles(link_peer_delay + $urandom_range(80));
    link_send(link_to_me(LINK_ARRIVE, member, group.barrier, group.epoch, 1'(generation)));
    link_member_arrives[group.barrier][member] = link_member_arrives[group.barrier][member] + 1;
  endtask

  // Messages of this instance, checked against the protocol by the peers they go to
  task automatic link_peer_message(link_msg_t msg);
    int group_index = link_group_of[msg.barrier];
    link_group_t group;
    int unsigned k;
    link_msg_t expected;
    if (group_index < 0) begin
      env.error($sformatf("link_out %s for a barrier of no group", link_text(msg)));
      return;
    end
    group = link_groups[group_index];
    if (group.root != cluster_id) begin
      k = link_arrives_seen[group.barrier];
      expected = link_msg(LINK_ARRIVE, cluster_id, group.barrier, group.epoch, 1'(k), group.root);
      if (msg != expected)
        env.error($sformatf("link_out %s, the root expects %s", link_text(msg), link_text(expected)));
      if (link_releases_sent[group.barrier] != k)
        env.error($sformatf("link_out %s: ARRIVE %0d before the RELEASE of generation %0d", link_text(msg), k,
                            k - 1));
      if (k >= group.generations) env.error($sformatf("link_out %s: more generations than arrivals", link_text(msg)));
      link_arrives_seen[group.barrier] = link_arrives_seen[group.barrier] + 1;
      fork
        link_root_releases(group, k);
      join_none
    end else begin
      k = link_member_releases[group.barrier][msg.destination];
      expected = link_msg(LINK_RELEASE, cluster_id, group.barrier, group.epoch, 1'(k), msg.destination);
      if (msg != expected || !group.mask[msg.destination])
        env.error($sformatf("link_out %s, member %0d expects %s", link_text(msg), msg.destination,
                            link_text(expected)));
      for (int m = 0; m < NumClusters; m++)
        if (group.mask[m] && cluster_id_t'(m) != cluster_id && link_member_arrives[group.barrier][m] <= k)
          env.error($sformatf("link_out %s before member %0d arrived for generation %0d", link_text(msg), m, k));
      link_member_releases[group.barrier][msg.destination] = link_member_releases[group.barrier][msg.destination] + 1;
      if (link_release_cycle[group.barrier].size() <= k) link_release_cycle[group.barrier].push_back(env.cycle);
      if (k + 1 < group.generations)
        fork
          link_member_sends(group, msg.destination, k + 1);
        join_none
    end
  endtask

  task automatic link_peer_dispatch();
    link_msg_t msg;
    while (!link_traffic_stop || u_link.out_seen.size() != 0) begin
      @(posedge clk);
      while (u_link.out_seen.size() != 0) begin
        msg = u_link.out_seen[0].msg;
        u_link.out_seen.delete(0);
        link_peer_message(msg);
      end
    end
  endtask

  // A core that arrives once per generation, each time after its last wake
  task automatic link_core_lane(link_group_t group, int requester);
    source_t source;
    tag_t tag;
    tb_req_t req;
    core_rsp_t rsp;
    int unsigned k;
    for (int g = 0; g < int'(group.generations); g++) begin
      wait_cycles($urandom_range(80));
      forever begin
        while (!env.pick_tag(requester, source, tag)) @(posedge clk);
        k = {source, tag};
        req = make_req(OP_OBJ_ARRIVE, SIZE_64, obj_addr(group.barrier), {$urandom, 32'($urandom)}, source, tag);
        req.requester = requester;
        answers.delete(k);
        env.push_request(requester, req);
        for (int n = 0; n < 40_000 && !answers.exists(k); n++) @(posedge clk);
        env.tag_busy[source][tag] = 1'b0;
        if (!answers.exists(k)) begin
          env.error($sformatf("barrier %0d: core arrival of generation %0d never answered", group.barrier, g));
          link_lanes_running--;
          return;
        end
        rsp = answers[k].rsp;
        answers.delete(k);
        if (rsp.status != ST_RETRY) break;
        wait_cycles(10 + $urandom_range(30));
      end
      if (rsp.status != ST_OK || rsp.data != 64'(g % 2))
        env.error($sformatf("barrier %0d: core arrival of generation %0d answered %s data %016h", group.barrier, g,
                            rsp.status.name(), rsp.data));
    end
    link_lanes_running--;
  endtask

  // A DMA channel that rings once per generation, after the last generation completed locally,
  // so it may run one generation ahead of the release. A channel that rings ahead waits only
  // until every channel of its group has rung for the previous generation. It can then be two
  // generations ahead of the release and get refused.
  function automatic bit link_doorbell_may_ring(link_group_t group, int unsigned generation);
    int unsigned b = group.barrier;
    if (generation == 0) return 1;
    if (group.ring_ahead) begin
      for (int lane = 0; lane < int'(group.doorbells); lane++) if (link_doorbell_done[b][lane] < generation) return 0;
      return 1;
    end
    if (group.root != cluster_id) return link_arrives_seen[b] >= generation;
    if (group.cores != 0)
      return link_release_cycle[b].size() >= generation && env.cycle > link_release_cycle[b][generation - 1] + 50;
    for (int lane = 0; lane < int'(group.doorbells); lane++) if (link_doorbell_done[b][lane] < generation) return 0;
    return generation < 2 || (link_release_cycle[b].size() >= generation - 1 &&
                              env.cycle > link_release_cycle[b][generation - 2] + 100);
  endfunction

  task automatic link_doorbell_lane(link_group_t group, int lane, int channel);
    dma_burst burst;
    for (int g = 0; g < int'(group.generations); g++) begin
      while (!link_doorbell_may_ring(group, g)) @(posedge clk);
      wait_cycles($urandom_range(40));
      forever begin
        burst = dma_post(channel, group.barrier, 32'd1);
        u_axi.wait_done(burst);
        if (!burst.done) begin
          env.error($sformatf("barrier %0d: doorbell arrival of generation %0d never answered", group.barrier, g));
          link_lanes_running--;
          return;
        end
        if (burst.resp == AXI_RESP_OKAY) break;
        link_slverr_beats++;
        env.hit("link_doorbell_refused");
        wait_cycles(20 + $urandom_range(60));
      end
      link_doorbell_done[group.barrier][lane] = g + 1;
    end
    link_lanes_running--;
  endtask

  // Core READs of the group objects and LINK_STATE reads, checked by the model
  task automatic link_reader();
    source_t source;
    tag_t tag;
    tb_req_t req;
    int unsigned k;
    int requester;
    link_group_t group;
    logic [31:0] data;
    while (!link_traffic_stop) begin
      wait_cycles(50 + $urandom_range(200));
      group = link_groups[$urandom_range(link_groups.size() - 1)];
      if ($urandom_range(3) == 0) begin
        link_reg_read(LINK_REG_STATE_READ, group.barrier, data);
        continue;
      end
      requester = $urandom_range(NumCores - 1);
      while (!env.pick_tag(requester, source, tag)) @(posedge clk);
      k = {source, tag};
      req = make_req(OP_OBJ_READ, SIZE_64, obj_addr(group.barrier), {$urandom, $urandom}, source, tag);
      req.requester = requester;
      answers.delete(k);
      env.push_request(requester, req);
      for (int n = 0; n < 40_000 && !answers.exists(k); n++) @(posedge clk);
      env.tag_busy[source][tag] = 1'b0;
      answers.delete(k);
    end
  endtask

  // Stretches of link_out held low
  task automatic link_staller();
    while (!link_traffic_stop) begin
      wait_cycles(200 + $urandom_range(800));
      u_link.out_stall = 1;
      env.hit("link_out_stalled");
      wait_cycles(20 + $urandom_range(200));
      u_link.out_stall = 0;
    end
  endtask

  // Peers, readers, stalls and one lane per participant, until every lane is done and every
  // group released its last generation
  task automatic link_traffic_run();
    int unsigned lanes = 0;
    int unsigned channel = 0;
    longint unsigned start;
    link_group_t group;
    link_traffic_stop = 0;
    fork
      link_peer_dispatch();
      link_reader();
      link_staller();
    join_none
    foreach (link_groups[i]) begin
      group = link_groups[i];
      for (int lane = 0; lane < int'(group.cores); lane++) begin
        lanes++;
        fork
          automatic link_group_t lane_group = group;
          automatic int requester = (i * 3 + lane) % NumCores;
          link_core_lane(lane_group, requester);
        join_none
      end
      for (int lane = 0; lane < int'(group.doorbells); lane++) begin
        lanes++;
        fork
          automatic link_group_t lane_group = group;
          automatic int lane_index = lane;
          automatic int lane_channel = channel;
          link_doorbell_lane(lane_group, lane_index, lane_channel);
        join_none
        channel = (channel + 1) % 16;
      end
      if (group.root == cluster_id)
        for (int m = 0; m < NumClusters; m++)
          if (group.mask[m] && cluster_id_t'(m) != cluster_id)
            fork
              automatic link_group_t member_group = group;
              automatic cluster_id_t member = cluster_id_t'(m);
              link_member_sends(member_group, member, 0);
            join_none
    end
    link_lanes_running = lanes;

    start = env.cycle;
    forever begin
      bit done = link_lanes_running == 0;
      foreach (link_groups[i]) if (!link_group_done(link_groups[i])) done = 0;
      if (done) break;
      if (env.cycle - start > 400_000) begin
        env.error($sformatf("random link traffic did not finish: %0d lanes still running", link_lanes_running));
        foreach (link_groups[i])
          if (!link_group_done(link_groups[i])) $display("group %0d not done", i);
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic test_link_random();
    int unsigned groups = 3 + $urandom_range(2);
    int unsigned barriers[$];
    int unsigned limit;
    link_group_t group;
    link_start(20);
    env.rsp_ready_pct = 50 + $urandom_range(50);
    u_link.out_ready_pct = 30 + $urandom_range(70);
    dma_backpressure(50, 100);
    for (int b = 0; b < NumCombined; b++) barriers.push_back(b);
    link_traffic_reset();
    barriers.shuffle();

    // Groups: root here or elsewhere, every mask with another cluster, participants split
    // between cores and DMA channels
    for (int i = 0; i < int'(groups); i++) begin
      group.barrier = barriers[i];
      group.root = $urandom_range(1) ? cluster_id : cluster_id_t'($urandom);
      group.mask = link_bit(cluster_id) | link_bit(group.root) | cluster_mask_t'($urandom);
      if (group.mask == link_bit(cluster_id)) group.mask |= link_bit(link_peer(1 + $urandom_range(2)));
      group.epoch = epoch_t'($urandom);
      limit = 1 + $urandom_range(4);
      group.cores = $urandom_range(limit);
      group.doorbells = limit - group.cores;
      group.generations = 12 + $urandom_range(20);
      link_groups.push_back(group);
      link_group_of[group.barrier] = i;
      link_barrier(group.barrier, limit, group.root, group.mask, group.epoch);
      $display("group %0d: barrier %0d root %0d mask %04b epoch %0d, %0d cores and %0d channels, %0d generations", i,
               group.barrier, group.root, group.mask, group.epoch, group.cores, group.doorbells, group.generations);
      if (group.cores == 0) env.hit("link_doorbell_only_group");
      if (group.root == cluster_id) env.hit("link_root_group");
      else env.hit("link_member_group");
    end

    // Atomics in the background
    use_lines(4, 2);
    env.max_outstanding = 1;
    env.request_rate_pct = 3;
    env.ops_per_core = 100_000;
    env.generate_requests = 1;

    link_traffic_run();
    env.generate_requests = 0;
    link_traffic_stop = 1;
    u_link.out_stall = 0;
    wait_cycles(300);
    $display("link traffic: %0d messages in, %0d out, %0d doorbell arrivals refused and sent again",
             env.model.link_received, env.model.link_sent_count, link_slverr_beats);
    link_finish("random traffic");
    dma_wait_idle();
    flush_and_check();
    link_check_error_count("random traffic", link_slverr_beats);
    require_cover("link_out_backpressure");
  endtask

  // Each test runs from its own process, as in the other test files
  initial begin
    wait (link_selected == 0);
    test_link_registers();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 1);
    test_link_member();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 2);
    test_link_member_held();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 3);
    test_link_doorbell_member();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 4);
    test_link_pool_full();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 5);
    test_link_root();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 6);
    test_link_root_fast_member();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 7);
    test_link_drops();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 8);
    test_link_epoch();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 9);
    test_link_abort();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 10);
    test_link_abort_trigger();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 11);
    test_link_release_race();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 12);
    test_link_walk_reconfigure();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 13);
    test_link_reset();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 14);
    test_link_first_cycle();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 15);
    test_link_budgets();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 16);
    test_link_random();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 17);
    test_link_abort_race();
    test_done = 1;
  end

  // Stale link operations

  localparam int unsigned StaleReadObject = 40;

  // A member whose barrier is held and completed, with core responses stalled behind six
  // READs of another object, so the engine cannot take the RELEASE operation
  task automatic link_stale_setup(int unsigned b, cluster_id_t root, cluster_mask_t mask, epoch_t epoch,
                                  output link_round_t round, output source_t sources[$], output tag_t tags[$]);
    dma_burst burst;
    source_t source;
    tag_t tag;
    obj_config(StaleReadObject, MODE_FLAG, 0, 0);
    link_barrier(b, 2, root, mask, epoch);
    link_round_clear(round);
    link_arrivals(b, 1, 0, round, "first configuration");
    burst = dma_post(1, b, 32'd1);
    dma_expect_b(burst, AXI_RESP_OKAY, "doorbell that completes the local count");
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, "ARRIVE of the first configuration");

    env.rsp_stall = 1;
    sources.delete();
    tags.delete();
    for (int i = 0; i < 6; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_READ, StaleReadObject, 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(60);
    link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0), 10);
    link_expect_state(b, link_state_word(0, '0, '0, 0, 1, 0, 1'b0), "RELEASE operation waits for the engine");
  endtask

  // LOCAL_OWED of a detached entry shows whether the operation was handed over before the
  // detach. Either is allowed, and only a handed one is still waiting here.
  task automatic link_stale_handed(int unsigned b, string what, output bit handed);
    logic [31:0] data;
    link_reg_read(LINK_REG_STATE_READ, b, data);
    handed = data[13];
    if (handed) $display("%s: RELEASE operation handed over, still waiting", what);
    else $display("%s: RELEASE operation not handed over", what);
    if (handed && data[15:14] != 2'b00)
      env.error($sformatf("%s: LINK_STATE[%0d] reads %08h, expected the waiting RELEASE of generation 0",
                          what, b, data));
  endtask

  // Software step 2: LOCAL_OWED stays 1 while responses stall, then clears once they flow
  task automatic link_stale_drain(int unsigned b, bit handed, source_t sources[$], tag_t tags[$],
                                  string what);
    logic [31:0] data;
    for (int i = 0; i < 3; i++) begin
      wait_cycles(40);
      link_reg_read(LINK_REG_STATE_READ, b, data);
      if (data[13] !== handed)
        env.error($sformatf("%s: LINK_STATE[%0d] reads %08h with responses stalled, LOCAL_OWED expected %0b",
                            what, b, data, handed));
    end
    env.rsp_stall = 0;
    data = 32'h2000;
    for (int i = 0; i < 50 && data[13]; i++) begin
      wait_cycles(10);
      link_reg_read(LINK_REG_STATE_READ, b, data);
    end
    if (data[13]) env.error($sformatf("%s: LOCAL_OWED still 1 after responses flowed", what));
    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_OK, link_read_value(MODE_FLAG, 1'b0, 0, 0, 0),
                    $sformatf("%s: READ %0d behind the stall", what, i));
  endtask

  // Software steps 3 and 4, then one generation of the new epoch
  task automatic link_stale_new_epoch(int unsigned b, cluster_id_t root, cluster_mask_t mask, epoch_t epoch,
                                      string what);
    link_round_t round;
    dma_burst burst;
    obj_config(b, MODE_BARRIER, 0, 2);
    link_cfg_set(b, 1, root, mask, epoch);
    link_expect_object(b, MODE_BARRIER, 1'b0, 0, 0, 2, 0, {what, ": object of the new epoch"});
    link_round_clear(round);
    link_arrivals(b, 1, 0, round, {what, ": new epoch"});
    burst = dma_post(2, b, 32'd1);
    dma_expect_b(burst, AXI_RESP_OKAY, {what, ": doorbell of the new epoch"});
    link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, {what, ": ARRIVE of the new epoch"});
    link_expect_state(b, link_state_word(0, '0, '0), {what, ": new epoch completed"});
    link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
    link_expect_released(round, 1'b0, {what, ": new epoch"});
    link_expect_object(b, MODE_BARRIER, 1'b1, 0, 0, 2, 0, {what, ": object after the new epoch's release"});
  endtask

  // A RELEASE operation handed to a stalled engine outlives software's LINK_CFG disable
  task automatic test_link_stale_release();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = 7;
    epoch_t epoch = 4;
    link_round_t round;
    source_t sources[$];
    tag_t tags[$];
    bit handed;
    string what = "RELEASE across a disable";
    link_start();
    link_stale_setup(b, root, mask, epoch, round, sources, tags);

    link_cfg_set(b, 0, root, mask, epoch);
    link_clear_errors();
    link_stale_handed(b, what, handed);
    if (handed) link_expect_object(b, MODE_BARRIER, 1'b0, 1, 0, 2, 1, {what, ": object held while it waits"});
    link_stale_drain(b, handed, sources, tags, what);

    // The old release ran on the held barrier, or never reached the engine
    if (handed) begin
      link_expect_released(round, 1'b0, what);
      link_expect_object(b, MODE_BARRIER, 1'b1, 0, 0, 2, 0, {what, ": object after the old release"});
    end else begin
      link_expect_open(round, what);
      link_expect_object(b, MODE_BARRIER, 1'b0, 1, 0, 2, 1, {what, ": object still held"});
    end
    link_check_error_count(what);

    link_stale_new_epoch(b, root, mask, epoch + 1, what);
    if (!handed) link_expect_failed(round, {what, ": rewrite of the held object"});
    link_finish(what);
  endtask

  // A RELEASE operation handed to a stalled engine outlives an abort that an OBJ_CMD WRITE
  // started here, and then finds no held barrier
  task automatic test_link_stale_after_trigger();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = 9;
    epoch_t epoch = 6;
    link_round_t round;
    source_t sources[$];
    tag_t tags[$];
    bit handed;
    core_rsp_t rsp;
    string what = "RELEASE across an abort";
    link_start();
    link_stale_setup(b, root, mask, epoch, round, sources, tags);

    obj_config(b, MODE_BARRIER, 0, 2);
    link_expect_msg(LINK_ABORT, root, b, epoch, 1'b0, {what, ": ABORT to the root"});
    link_stale_handed(b, what, handed);
    if (handed) link_expect_object(b, MODE_BARRIER, 1'b0, 0, 0, 2, 0, {what, ": rewritten object while it waits"});
    link_cfg_set(b, 0, root, mask, epoch);
    link_clear_errors();
    link_stale_drain(b, handed, sources, tags, what);

    // A handed release runs on the rewritten record, so it has no effect
    if (handed) begin
      link_expect_failed(round, what);
      expect_error_log(ERR_LINK, '0, tag_t'(DROP_NO_EFFECT), obj_addr(b), 1, {what, ": release with no effect"});
    end else begin
      wait_answer(round.sources[0], round.tags[0], rsp);
    end
    link_expect_object(b, MODE_BARRIER, 1'b0, 0, 0, 2, 0, {what, ": object after the old release"});
    link_check_error_count(what);

    link_stale_new_epoch(b, root, mask, epoch + 1, what);
    link_finish(what);
  endtask

  initial begin
    wait (link_selected == 18);
    test_link_stale_release();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 19);
    test_link_stale_after_trigger();
    test_done = 1;
  end

  // Owed operations detached before they were handed over

  localparam int unsigned StaleOwedBarriers = 4;
  localparam int unsigned StaleOwedRounds = 6;

  // Counts by detach (0 LINK_CFG write, 1 abort) and outcome (0 still owed, 1 handed over)
  int unsigned link_stale_outcomes[2][2];

  // RELEASE operations of four member entries wait behind one stalled response channel, and
  // software then detaches each entry with a LINK_CFG write or an OBJ_CMD WRITE. Whether an
  // operation was handed to the engine or was still owed in the link table shows in LOCAL_OWED
  // after the detach, and the test checks the outcome that goes with it.
  task automatic link_stale_owed_round(int unsigned round_index, int unsigned barriers[$], cluster_id_t root,
                                       cluster_mask_t mask, ref epoch_t epochs[StaleOwedBarriers],
                                       ref link_round_t rounds[StaleOwedBarriers],
                                       ref bit leftover[StaleOwedBarriers]);
    int unsigned order[$];
    bit abort[StaleOwedBarriers];
    bit handed[StaleOwedBarriers];
    source_t sources[$];
    tag_t tags[$];
    source_t source;
    tag_t tag;
    dma_burst burst;
    logic [31:0] data;
    bit waiting;
    int unsigned logged;
    string what;

    // Software steps 3 and 4, then every barrier held with one arrival parked
    foreach (barriers[i]) begin
      what = $sformatf("round %0d barrier %0d", round_index, barriers[i]);
      epochs[i] = epochs[i] + 1;
      obj_config(barriers[i], MODE_BARRIER, 0, 2);
      if (leftover[i]) link_expect_failed(rounds[i], {what, ": arrival left by the last round"});
      leftover[i] = 0;
      link_cfg_set(barriers[i], 1, root, mask, epochs[i]);
      link_round_clear(rounds[i]);
      link_arrivals(barriers[i], 1, 0, rounds[i], what);
      burst = dma_post(i, barriers[i], 32'd1);
      dma_expect_b(burst, AXI_RESP_OKAY, {what, ": doorbell that completes the local count"});
      link_expect_msg(LINK_ARRIVE, root, barriers[i], epochs[i], 1'b0, {what, ": ARRIVE"});
    end
    link_clear_errors();

    // Responses stall behind READs, and every RELEASE comes in
    env.rsp_stall = 1;
    for (int i = 0; i < 6; i++) begin
      obj_next_key(source, tag);
      obj_send(OP_OBJ_READ, StaleReadObject, 0, source, tag);
      sources.push_back(source);
      tags.push_back(tag);
    end
    wait_cycles(60);
    foreach (barriers[i]) order.push_back(i);
    order.shuffle();
    foreach (order[k])
      link_send(link_to_me(LINK_RELEASE, root, barriers[order[k]], epochs[order[k]], 1'b0), $urandom_range(3));
    link_wait_taken(10);
    foreach (barriers[i])
      link_expect_state(barriers[i], link_state_word(0, '0, '0, 0, 1, 0, 1'b0),
                        $sformatf("round %0d barrier %0d: RELEASE operation owed", round_index, barriers[i]));

    // Detach in another order
    order.shuffle();
    foreach (order[k]) begin
      int unsigned i = order[k];
      what = $sformatf("round %0d barrier %0d", round_index, barriers[i]);
      abort[i] = $urandom_range(2) == 0;
      if (abort[i]) begin
        obj_config(barriers[i], MODE_BARRIER, 0, 2);
        link_expect_msg(LINK_ABORT, root, barriers[i], epochs[i], 1'b0, {what, ": ABORT to the root"});
      end else begin
        link_cfg_set(barriers[i], 0, root, mask, epochs[i]);
      end
      link_stale_handed(barriers[i], {what, abort[i] ? " (abort)" : " (LINK_CFG)"}, handed[i]);
      link_stale_outcomes[abort[i]][handed[i]]++;
      if (!handed[i]) env.hit(abort[i] ? "link_stale_cancelled_by_abort" : "link_stale_dropped_by_cfg");
    end

    // LOCAL_OWED holds while responses stall and clears once they flow
    wait_cycles(40);
    foreach (barriers[i]) begin
      link_reg_read(LINK_REG_STATE_READ, barriers[i], data);
      if (data[13] !== handed[i])
        env.error($sformatf("round %0d: LINK_STATE[%0d] reads %08h with responses stalled, LOCAL_OWED expected %0b",
                            round_index, barriers[i], data, handed[i]));
    end
    env.rsp_stall = 0;
    waiting = 1;
    for (int n = 0; n < 50 && waiting; n++) begin
      wait_cycles(10);
      waiting = 0;
      foreach (barriers[i]) begin
        link_reg_read(LINK_REG_STATE_READ, barriers[i], data);
        if (data[13]) waiting = 1;
      end
    end
    if (waiting) env.error($sformatf("round %0d: LOCAL_OWED still 1 after responses flowed", round_index));
    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_OK, link_read_value(MODE_FLAG, 1'b0, 0, 0, 0),
                    $sformatf("round %0d: READ %0d behind the stall", round_index, i));

    // Outcome of each detach
    foreach (barriers[i]) begin
      what = $sformatf("round %0d barrier %0d", round_index, barriers[i]);
      if (abort[i]) begin
        link_expect_failed(rounds[i], {what, ": abort"});
        link_expect_object(barriers[i], MODE_BARRIER, 1'b0, 0, 0, 2, 0, {what, ": rewritten object"});
      end else if (handed[i]) begin
        link_expect_released(rounds[i], 1'b0, what);
        link_expect_object(barriers[i], MODE_BARRIER, 1'b1, 0, 0, 2, 0, {what, ": object after the old release"});
      end else begin
        link_expect_open(rounds[i], what);
        link_expect_object(barriers[i], MODE_BARRIER, 1'b0, 1, 0, 2, 1, {what, ": object still held"});
        leftover[i] = 1;
      end
    end
    link_check_error_count($sformatf("round %0d", round_index));

    // An abort logs ERR_RECONFIG for the parked arrival and ERR_ABORT, and a handed RELEASE
    // operation then logs NO_EFFECT. A LINK_CFG write logs nothing either way.
    logged = 0;
    foreach (barriers[i]) if (abort[i]) logged += handed[i] ? 3 : 2;
    csr_read(RegErrCount, data);
    if (data[15:0] != logged)
      env.error($sformatf("round %0d: ERR_COUNT %0d, expected %0d", round_index, data[15:0], logged));
  endtask

  task automatic test_link_stale_owed();
    cluster_id_t root = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned all[$];
    int unsigned barriers[$];
    epoch_t epochs[StaleOwedBarriers];
    link_round_t rounds[StaleOwedBarriers];
    bit leftover[StaleOwedBarriers];
    link_start();
    obj_config(StaleReadObject, MODE_FLAG, 0, 0);
    for (int b = 0; b < NumCombined; b++) all.push_back(b);
    all.shuffle();
    for (int i = 0; i < StaleOwedBarriers; i++) begin
      barriers.push_back(all[i]);
      epochs[i] = epoch_t'($urandom);
      leftover[i] = 0;
    end
    link_stale_outcomes = '{default: 0};

    for (int r = 0; r < StaleOwedRounds; r++)
      link_stale_owed_round(r, barriers, root, mask, epochs, rounds, leftover);

    // A clean generation of every barrier, then software's reconfiguration
    foreach (barriers[i]) begin
      link_stale_new_epoch(barriers[i], root, mask, epochs[i] + 1, "last round");
      if (leftover[i]) link_expect_failed(rounds[i], "rewrite after the last round");
      link_cfg_set(barriers[i], 0, root, mask, epochs[i] + 1);
    end

    $display("stale owed: LINK_CFG write %0d still owed, %0d handed over; abort %0d still owed, %0d handed over",
             link_stale_outcomes[0][0], link_stale_outcomes[0][1], link_stale_outcomes[1][0],
             link_stale_outcomes[1][1]);
    if (link_stale_outcomes[0][0] == 0 || link_stale_outcomes[1][0] == 0)
      env.error("a LINK_CFG write or an abort never found its RELEASE operation still owed");
    link_finish("stale owed");
  endtask

  // Refused doorbell arrivals

  // Two channels ring barrier b (limit 2) and run up to two frames ahead of the release.
  // With the held generation's successor at the limit, a ring is refused, and it is sent
  // again until the release lets it count.
  task automatic link_refused_frames(int unsigned b, bit root_here, epoch_t epoch, int unsigned frames,
                                     inout int unsigned refused);
    cluster_id_t peer = link_peer(2);
    cluster_id_t root = root_here ? cluster_id : peer;
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(peer);
    int channels[2] = '{2 * int'(root_here), 2 * int'(root_here) + 1};
    string role = root_here ? "root" : "member";
    string what;
    dma_burst burst;
    int unsigned tries;
    int lead;
    link_barrier(b, 2, root, mask, epoch);

    // Frame 0 completes, and frame 1 fills the held barrier
    for (int f = 0; f < 2; f++)
      foreach (channels[c]) begin
        burst = dma_post(channels[c], b, 32'd1);
        dma_expect_b(burst, AXI_RESP_OKAY, $sformatf("%s: frame %0d, channel %0d", role, f, channels[c]));
      end
    if (root_here)
      link_expect_state(b, link_state_word(1'b0, link_bit(cluster_id), '0), {role, ": own completion of frame 0"});
    else
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, {role, ": ARRIVE of frame 0"});

    for (int f = 0; f < int'(frames); f++) begin
      what = $sformatf("%s frame %0d", role, f + 2);
      lead = channels[f % 2];
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(f), 0, 2, 1),
                 {what, ": READ with the next frame at the limit"});

      // Refused while generation f is held, and again when sent again before the release
      link_clear_errors();
      tries = 1 + $urandom_range(2);
      for (int t = 0; t < int'(tries); t++) begin
        burst = dma_post(lead, b, 32'd1);
        dma_expect_b(burst, AXI_RESP_SLVERR, $sformatf("%s: ring %0d two frames ahead", what, t));
        if (t == 0) expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(b), 1, {what, ": refused ring"});
        env.hit("link_doorbell_refused");
        wait_cycles($urandom_range(30));
      end
      refused += tries;
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(f), 0, 2, 1),
                 {what, ": READ after the refused rings"});

      // The release of generation f completes frame f + 1 at once
      if (root_here) begin
        link_deliver(link_to_me(LINK_ARRIVE, peer, b, epoch, 1'(f)));
        link_expect_msg(LINK_RELEASE, peer, b, epoch, 1'(f), {what, ": RELEASE"});
        wait_cycles(20);
        link_expect_state(b, link_state_word(1'(f + 1), link_bit(cluster_id), '0, 0, 0, 0, 1'(f)),
                          {what, ": own completion right after the release"});
      end else begin
        link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'(f)));
        link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(f + 1), {what, ": ARRIVE right after the RELEASE"});
        wait_cycles(20);
        link_expect_state(b, link_state_word(1'(f + 1), '0, '0, 0, 0, 0, 1'(f)), {what, ": next frame sent"});
      end
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(f + 1), 0, 0, 1),
                 {what, ": READ after the release"});

      // The refused ring sent again counts, and the other channel follows
      burst = dma_post(lead, b, 32'd1);
      dma_expect_b(burst, AXI_RESP_OKAY, {what, ": refused ring sent after the release"});
      burst = dma_post(channels[(f + 1) % 2], b, 32'd1);
      dma_expect_b(burst, AXI_RESP_OKAY, {what, ": other channel"});
      link_check_error_count(what, tries);
    end

    // The last two generations
    link_clear_errors();
    for (int f = int'(frames); f < int'(frames) + 2; f++) begin
      what = $sformatf("%s generation %0d", role, f);
      if (root_here) begin
        link_deliver(link_to_me(LINK_ARRIVE, peer, b, epoch, 1'(f)));
        link_expect_msg(LINK_RELEASE, peer, b, epoch, 1'(f), {what, ": RELEASE"});
      end else begin
        link_deliver(link_to_me(LINK_RELEASE, root, b, epoch, 1'(f)));
        if (f == int'(frames)) link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(f + 1), {what, ": last ARRIVE"});
      end
    end
    wait_cycles(20);
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(frames + 2), 0, 0, 0),
               {role, ": READ after the last release"});
    link_expect_state(b, link_state_word(root_here ? 1'(frames + 2) : 1'(frames + 1), '0, '0, 0, 0, 0, 1'(frames + 1)),
                      {role, ": entry after the last release"});
    link_check_error_count({role, ": last generations"});
  endtask

  // Groups whose channels ring ahead, beside a group of cores and channels that does not
  task automatic link_refused_traffic();
    link_group_t group;
    int unsigned barriers[$];
    int unsigned limit;
    string note;
    link_traffic_reset();
    for (int b = 0; b < NumCombined; b++) barriers.push_back(b);
    barriers.shuffle();
    env.rsp_ready_pct = 60 + $urandom_range(40);
    u_link.out_ready_pct = 40 + $urandom_range(60);
    dma_backpressure(50, 100);

    // Slow peers leave the channels time to run two generations ahead
    link_peer_delay = 100;

    for (int i = 0; i < 4; i++) begin
      group.barrier = barriers[i];
      group.root = i % 2 ? cluster_id : link_peer(1 + $urandom_range(2));
      group.mask = link_bit(cluster_id) | link_bit(group.root) | cluster_mask_t'($urandom);
      if (group.mask == link_bit(cluster_id)) group.mask |= link_bit(link_peer(1 + $urandom_range(2)));
      group.epoch = epoch_t'($urandom);
      group.ring_ahead = i < 3;
      limit = group.ring_ahead ? 1 + $urandom_range(2) : 2 + $urandom_range(2);
      group.cores = group.ring_ahead ? 0 : limit - 1;
      group.doorbells = limit - group.cores;
      group.generations = 12 + $urandom_range(12);
      link_groups.push_back(group);
      link_group_of[group.barrier] = i;
      link_barrier(group.barrier, limit, group.root, group.mask, group.epoch);
      note = "in step";
      if (group.ring_ahead) note = "ringing ahead";
      $display("group %0d: barrier %0d root %0d mask %04b epoch %0d, %0d cores and %0d channels %s, %0d generations",
               i, group.barrier, group.root, group.mask, group.epoch, group.cores, group.doorbells, note,
               group.generations);
    end
    link_traffic_run();
    link_traffic_stop = 1;
    u_link.out_stall = 0;
    wait_cycles(300);
    $display("refused traffic: %0d messages in, %0d out, %0d doorbell arrivals refused and sent again",
             env.model.link_received, env.model.link_sent_count, link_slverr_beats);
    if (link_slverr_beats == 0) env.error("no doorbell arrival was refused in the traffic part");
    link_finish("refused traffic");
    dma_wait_idle();
  endtask

  task automatic test_link_doorbell_refused();
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    int unsigned refused = 0;
    link_start();
    u_axi.b_ready_pct = 100;
    link_refused_frames(b, 0, epoch, 6, refused);
    link_unconfigure(b);
    link_refused_frames((b + 1) % NumCombined, 1, epoch + 1, 6, refused);
    link_unconfigure((b + 1) % NumCombined);
    $display("directed frames: %0d doorbell arrivals refused and sent again", refused);

    link_clear_errors();
    link_refused_traffic();
    link_check_error_count("refused traffic", link_slverr_beats);
  endtask

  initial begin
    wait (link_selected == 20);
    test_link_doorbell_refused();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 21);
    test_link_stale_owed();
    test_done = 1;
  end

  initial begin
    wait (link_selected == 22);
    test_link_cfg_abort(LINK_RACE_CMD);
    test_done = 1;
  end

  initial begin
    wait (link_selected == 23);
    test_link_cfg_abort(LINK_RACE_PARITY);
    test_done = 1;
  end

  initial begin
    wait (link_selected == 24);
    test_link_cfg_abort(LINK_RACE_RECEIVED);
    test_done = 1;
  end
