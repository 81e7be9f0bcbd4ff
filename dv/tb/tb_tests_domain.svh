// Tests of software domains

  string dom_test_names[] = '{
    "dom_registers",
    "dom_first_cycle",
    "dom_core_errors",
    "dom_doorbell_errors",
    "dom_tracker_cap",
    "dom_pool_cap",
    "dom_monitor_cap",
    "dom_cap_lowered",
    "dom_remap_in_flight",
    "dom_move_parked",
    "dom_parity",
    "dom_threshold_lines",
    "dom_dr22_flood",
    "dom_dr23_flush",
    "dom_dr24_tracker_full",
    "dom_compat",
    "dom_monitor_cap_lowered",
    "dom_tracker_two_domains",
    "dom_remap_axi_in_flight",
    "dom_dr22_long_bursts"
  };

  int dom_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (dom_test_names[i]) if (dom_test_names[i] == selected_name) dom_selected = i;
  end

  // Domain registers, mirrored into the model

  task automatic dom_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    csr_write(addr, data, strb);
    env.model.dom_write(addr, data, strb);
  endtask

  function automatic logic [31:0] dom_limit_value(int unsigned pool, int unsigned monitor,
                                                  int unsigned tracker);
    return {10'h0, 6'(tracker), 2'h0, 6'(monitor), 1'b0, 7'(pool)};
  endfunction

  function automatic logic [31:0] dom_limit_reset();
    return dom_limit_value(PoolCapReset, MonCapReset, TrkCapReset);
  endfunction

  task automatic dom_caps(domain_t d, int unsigned pool, int unsigned monitor, int unsigned tracker);
    dom_write(RegDomainLimit0 + 12'(4 * d), dom_limit_value(pool, monitor, tracker));
  endtask

  // Domain d owns sources 8d to 8d + 7 and AXI IDs 4d to 4d + 3
  function automatic source_t dom_source(domain_t d, int unsigned i);
    return source_t'(8 * d + i);
  endfunction

  function automatic axi_id_t dom_id(domain_t d, int unsigned i);
    return axi_id_t'(4 * d + i);
  endfunction

  task automatic dom_standard_map();
    dom_write(RegSrcDomain0, 32'h5555_0000);
    dom_write(RegSrcDomain0 + 12'h4, 32'hffff_aaaa);
    dom_write(RegDmaDomain, 32'hffaa_5500);
  endtask

  task automatic dom_map_source(source_t source, domain_t d);
    logic [ApbAddrWidth-1:0] addr = source < 16 ? RegSrcDomain0 : RegSrcDomain0 + 12'h4;
    logic [31:0] value = '0;
    int unsigned first = source < 16 ? 0 : 16;
    for (int s = 0; s < 16; s++) value[2*s+:2] = env.model.src_domain[first + s];
    value[2*(source%16)+:2] = d;
    dom_write(addr, value);
  endtask

  // Object configuration and OBJ_CMD READ with OBJ_MODE.DOMAIN

  task automatic dom_config(int unsigned index, domain_t d, obj_mode_e mode, count_t count,
                            count_t limit, count_t threshold = 0);
    int unsigned handle;
    csr_write(RegObjIndex, index);
    csr_write(RegObjMode, {22'h0, d, 5'h0, 3'(mode)});
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, threshold);
    handle = env.model.obj_cmd_start(1, index, mode, count, limit, threshold, env.cycle, '0, d);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
  endtask

  task automatic dom_cmd_read(int unsigned index, output obj_state_t state);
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
    state.domain = mode[9:8];
    state.held = mode[6];
    state.mode = obj_mode_e'(mode[2:0]);
    state.generation = mode[4];
    state.waiters = mode[5];
    state.count = count;
    state.limit = limit;
    state.threshold = threshold;
    state.head = ring[15:0];
    state.tail = ring[31:16];
    env.model.obj_cmd_done(handle, 1, state, 0, 1, 1);
  endtask

  task automatic dom_expect_record(int unsigned index, domain_t d, obj_mode_e mode, count_t count,
                                   string what);
    obj_state_t state;
    dom_cmd_read(index, state);
    if (state.domain != d || state.mode != mode || state.count != count)
      env.error($sformatf("%s: OBJ_CMD READ of object %0d gives domain %0d mode %0d count %0d, expected domain %0d mode %0d count %0d",
                          what, index, state.domain, state.mode, state.count, d, mode, count));
  endtask

  // Requests from a chosen source

  int unsigned dom_tag_next[NumSources];

  // A while loop, because Verilator unrolls a for loop of 64 steps at every call site, and
  // the bench's largest C++ file then took several GB to compile
  function automatic tag_t dom_tag(source_t source);
    tag_t tag;
    int unsigned k;
    int n = 0;
    while (n < 64) begin
      n++;
      tag = tag_t'(dom_tag_next[source] % 64);
      dom_tag_next[source]++;
      k = {source, tag};
      if (env.tag_busy[source][tag] || env.model.pending.exists(k) || env.model.refused.exists(k) ||
          env.model.obj_key_op.exists(k))
        continue;
      answers.delete(k);
      return tag;
    end
    env.error($sformatf("source %0d has no free tag", source));
    return '0;
  endfunction

  function automatic tag_t dom_send(logic [4:0] opcode, int unsigned index, count_t amount,
                                    source_t source);
    tag_t tag = dom_tag(source);
    send(opcode, SIZE_64, obj_addr(index), {$urandom, amount}, source, tag);
    return tag;
  endfunction

  task automatic dom_expect(logic [4:0] opcode, int unsigned index, count_t amount, source_t source,
                            status_e status, data_t data, string what);
    tag_t tag = dom_send(opcode, index, amount, source);
    expect_answer(source, tag, status, data, what);
  endtask

  function automatic tag_t dom_atomic(source_t source, line_t line, data_t operand = 64'd1);
    tag_t tag = dom_tag(source);
    send(OP_AMO_ADD, SIZE_64, make_addr(line, 3'd0, 1'b0), operand, source, tag);
    return tag;
  endfunction

  task automatic dom_expect_open(source_t source, tag_t tag, string what);
    if (answered(source, tag))
      env.error($sformatf("%s: answered %s, expected no answer yet", what,
                          answers[int'({source, tag})].rsp.status.name()));
  endtask

  // Register checks

  function automatic domain_caps_t dom_fields(logic [31:0] data);
    domain_caps_t caps;
    caps.pool = data[6:0];
    caps.monitor = data[13:8];
    caps.tracker = data[21:16];
    return caps;
  endfunction

  task automatic dom_read_use(domain_t d, output domain_caps_t held);
    logic [31:0] data;
    csr_read(RegDomainUse0 + 12'(4 * d), data);
    if ((data & ~32'h003f_3f7f) != '0) env.error($sformatf("DOMAIN_USE[%0d] reads %08h, unused bits set", d, data));
    held = dom_fields(data);
  endtask

  // Exact use where the test knows it, -1 for a field it does not check
  task automatic dom_expect_use(domain_t d, int pool, int monitor, int tracker, string what);
    domain_caps_t held;
    dom_read_use(d, held);
    if ((pool >= 0 && int'(held.pool) != pool) || (monitor >= 0 && int'(held.monitor) != monitor) ||
        (tracker >= 0 && int'(held.tracker) != tracker))
      env.error($sformatf("%s: DOMAIN_USE[%0d] pool %0d monitor %0d tracker %0d, expected %0d %0d %0d (-1 not checked)",
                          what, d, held.pool, held.monitor, held.tracker, pool, monitor, tracker));
  endtask

  // Every domain's use within what the model allows, at a point where traffic holds still
  task automatic dom_check_use(string what);
    domain_caps_t held;
    domain_caps_t low;
    domain_caps_t high;
    for (int d = 0; d < NumDomains; d++) begin
      env.model.dom_use_bounds(domain_t'(d), low, high);
      dom_read_use(domain_t'(d), held);
      if (held.pool < low.pool || held.pool > high.pool || held.monitor > high.monitor ||
          held.tracker > high.tracker)
        env.error($sformatf("%s: DOMAIN_USE[%0d] pool %0d monitor %0d tracker %0d, the model allows pool %0d to %0d, monitor up to %0d, tracker up to %0d",
                            what, d, held.pool, held.monitor, held.tracker, low.pool, high.pool,
                            high.monitor, high.tracker));
    end
  endtask

  task automatic dom_check_violations(string what);
    logic [31:0] data;
    int unsigned low;
    int unsigned high;
    for (int d = 0; d < NumDomains; d++) begin
      env.model.dom_violation_bounds(domain_t'(d), low, high);
      csr_read(RegDomainViolation0 + 12'(4 * d), data);
      if (data[31:16] != '0 || data[15:0] < low || data[15:0] > high)
        env.error($sformatf("%s: DOMAIN_VIOLATION[%0d] reads %08h, the model counts %0d to %0d", what,
                            d, data, low, high));
    end
  endtask

  task automatic dom_expect_violations(int unsigned expected[NumDomains], string what);
    for (int d = 0; d < NumDomains; d++)
      csr_expect(RegDomainViolation0 + 12'(4 * d), expected[d], '1,
                 $sformatf("(DOMAIN_VIOLATION[%0d] %s)", d, what));
    dom_check_violations(what);
  endtask

  task automatic dom_clear_violations();
    for (int d = 0; d < NumDomains; d++) dom_write(RegDomainViolation0 + 12'(4 * d), '0);
  endtask

  function automatic bit dom_line_enabled(logic [31:0] enable, int d);
    return d == 0 ? enable[1] : enable[2+d];
  endfunction

  // IRQ_STATUS and both interrupt outputs against the model and each other
  task automatic dom_check_irq(string what);
    logic [31:0] status;
    logic [31:0] enable;
    int expected;
    csr_read(RegIrqEnable, enable);
    csr_read(RegIrqStatus, status);
    expected = env.model.dom_flag_expect();
    if (expected != 2 && status[2] != expected[0])
      env.error($sformatf("%s: IRQ_STATUS.DOMAIN reads %0b, expected %0d", what, status[2], expected));
    for (int d = 0; d < NumDomains; d++) begin
      expected = env.model.dom_thresh_expect(domain_t'(d));
      if (expected != 2 && status[4+d] != expected[0])
        env.error($sformatf("%s: IRQ_STATUS.THRESHOLD of domain %0d reads %0b, expected %0d", what, d,
                            status[4+d], expected));
    end
    if (status[1] != |status[7:4])
      env.error($sformatf("%s: IRQ_STATUS %08h, THRESHOLD is not the OR of the domains' bits", what, status));
    if (status[31:8] != '0)
      env.error($sformatf("%s: IRQ_STATUS %08h has unused bits set", what, status));
    wait_cycles(2);
    for (int d = 0; d < NumDomains; d++)
      if (irq_threshold_line[d] !== (status[4+d] & dom_line_enabled(enable, d)))
        env.error($sformatf("%s: irq_threshold_o[%0d] is %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", what,
                            d, irq_threshold_line[d], status, enable));
    if (irq_error !== ((status[0] & enable[0]) | (status[2] & enable[2]) | (status[3] & enable[6])))
      env.error($sformatf("%s: irq_error_o is %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", what,
                          irq_error, status, enable));
  endtask

  task automatic dom_expect_irq_status(logic [31:0] expected, logic [31:0] mask, string what);
    csr_expect(RegIrqStatus, expected, mask, what);
    dom_check_irq(what);
  endtask

  // ERR_INFO holds no error, and ERR_COUNT none since the last clear
  task automatic dom_expect_no_log(string what);
    csr_expect(RegErrInfo, 32'h0, 32'h1, {"(no error captured ", what, ")"});
    csr_expect(RegErrCount, 32'h0, 32'hffff, {"(no error counted ", what, ")"});
  endtask

  // Registers

  task automatic test_dom_registers();
    logic [ApbAddrWidth-1:0] maps[3] = '{RegSrcDomain0, RegSrcDomain0 + 12'h4, RegDmaDomain};
    logic [ApbAddrWidth-1:0] unmapped[4] = '{12'h08c, 12'h0cc, 12'h0dc, 12'h0fc};
    logic [31:0] pattern;
    logic [31:0] data;
    int unsigned counts[NumDomains] = '{0, 0, 0, 0};

    // Reset values, the limits giving each domain the whole of every resource
    foreach (maps[i]) csr_expect(maps[i], 32'h0, '1, "(map after reset)");
    for (int d = 0; d < NumDomains; d++) begin
      csr_expect(RegDomainLimit0 + 12'(4 * d), dom_limit_reset(), '1, "(DOMAIN_LIMIT after reset)");
      csr_expect(RegDomainUse0 + 12'(4 * d), 32'h0, '1, "(DOMAIN_USE after reset)");
      csr_expect(RegDomainViolation0 + 12'(4 * d), 32'h0, '1, "(DOMAIN_VIOLATION after reset)");
    end
    if (NumMonitors == NumMonitorsFull && dom_limit_reset() != 32'h0020_2040)
      env.error("full build: DOMAIN_LIMIT reset value is not 0x0020_2040");
    if (NumMonitors == NumMonitorsReduced && dom_limit_reset() != 32'h0020_0840)
      env.error("reduced build: DOMAIN_LIMIT reset value is not 0x0020_0840");
    csr_expect(RegIrqStatus, 32'h0, '1, "(IRQ_STATUS after reset)");
    csr_expect(RegIrqEnable, 32'h0, '1, "(IRQ_ENABLE after reset)");
    if (irq_error !== 1'b0 || irq_threshold_line !== '0) env.error("an interrupt line is high after reset");
    obj_start();

    // Maps read back as written, whole and by byte
    foreach (maps[i]) begin
      pattern = $urandom;
      dom_write(maps[i], pattern);
      csr_expect(maps[i], pattern, '1, "(map written)");
      dom_write(maps[i], ~pattern, 4'b0010);
      csr_expect(maps[i], {pattern[31:16], ~pattern[15:8], pattern[7:0]}, '1, "(map byte 1 written)");
      dom_write(maps[i], '0);
    end

    // Limits keep their fields as written, above the size too
    for (int d = 0; d < NumDomains; d++) begin
      pattern = $urandom;
      dom_write(RegDomainLimit0 + 12'(4 * d), pattern);
      csr_expect(RegDomainLimit0 + 12'(4 * d), pattern & 32'h003f_3f7f, '1, "(DOMAIN_LIMIT written)");
      dom_write(RegDomainLimit0 + 12'(4 * d), dom_limit_value(127, 63, 63));
      csr_expect(RegDomainLimit0 + 12'(4 * d), 32'h003f_3f7f, '1, "(DOMAIN_LIMIT above every size)");
      dom_write(RegDomainLimit0 + 12'(4 * d), 32'h0, 4'b0100);
      csr_expect(RegDomainLimit0 + 12'(4 * d), 32'h0000_3f7f, '1, "(DOMAIN_LIMIT byte 2 written)");
      dom_write(RegDomainLimit0 + 12'(4 * d), dom_limit_reset());
      if (u_apb.last_wait_states != 0) env.error("a DOMAIN_LIMIT write took wait states");
    end

    // IRQ_ENABLE takes the new enables, OBJ_MODE the domain
    csr_write(RegIrqEnable, '1);
    csr_expect(RegIrqEnable, 32'h7f, '1, "(IRQ_ENABLE written with ones)");
    csr_write(RegIrqEnable, '0);
    csr_write(RegObjMode, '1);
    csr_expect(RegObjMode, 32'h307, '1, "(OBJ_MODE written with ones)");
    csr_write(RegObjMode, '0);

    // DOMAIN_USE is read-only
    for (int d = 0; d < NumDomains; d++) begin
      csr_write(RegDomainUse0 + 12'(4 * d), '1, 4'hf, 1);
      csr_expect(RegDomainUse0 + 12'(4 * d), 32'h0, '1, "(DOMAIN_USE after a refused write)");
    end
    foreach (unmapped[i]) begin
      csr_read(unmapped[i], data, 1);
      if (data !== 32'h0) env.error($sformatf("unmapped offset %03h reads %08h", unmapped[i], data));
      csr_write(unmapped[i], '1, 4'hf, 1);
    end

    // DOMAIN_VIOLATION counts, clears on a write with any byte enabled and not without one
    dom_standard_map();
    dom_config(3, 1, MODE_CREDIT, 2, 8);
    for (int d = 0; d < NumDomains; d++) begin
      if (d == 1) continue;
      for (int n = 0; n <= d; n++)
        dom_expect(OP_OBJ_READ, 3, 0, dom_source(domain_t'(d), n), ST_ERROR, '0, "READ from another domain");
      counts[d] = d + 1;
    end
    dom_expect_violations(counts, "after READs from other domains");
    dom_write(RegDomainViolation0, '1, 4'h0);
    dom_write(RegDomainViolation0 + 12'h8, '0, 4'b1000);
    counts[2] = 0;
    dom_expect_violations(counts, "after writes with no byte and with byte 3");
    dom_write(RegDomainViolation0 + 12'hc, 32'h1234, 4'b0001);
    counts[3] = 0;
    dom_expect_violations(counts, "after a write of a non-zero value");
    dom_clear_violations();

    // IRQ_STATUS.DOMAIN is write-one-to-clear and the per-domain THRESHOLD bits are read-only
    csr_expect(RegIrqStatus, 32'h4, 32'h7, "(DOMAIN after domain errors)");
    dom_write(RegIrqStatus, 32'hf2);
    csr_expect(RegIrqStatus, 32'h4, '1, "(after writing ones to the read-only bits)");
    dom_write(RegIrqStatus, 32'h4);
    csr_expect(RegIrqStatus, 32'h0, '1, "(DOMAIN cleared)");
    dom_expect_no_log("after domain errors");
    dom_check_irq("at the end");
    dom_check_use("at the end");
    wait_quiet();
  endtask

  // Registers written in the first cycle after reset
  task automatic test_dom_first_cycle();
    tag_t first;
    tag_t second;
    apply_reset(3 + $urandom_range(5));
    dom_write(RegSrcDomain0, 32'h0000_0c00);
    dom_write(RegDomainLimit0 + 12'h8, dom_limit_value(1, 2, 3));
    dom_write(RegDmaDomain, 32'h0000_0030);
    csr_expect(RegSrcDomain0, 32'h0000_0c00, '1, "(SRC_DOMAIN0 written in the first cycle)");
    csr_expect(RegDomainLimit0 + 12'h8, dom_limit_value(1, 2, 3), '1, "(DOMAIN_LIMIT[2] written in the first cycle)");
    csr_expect(RegDmaDomain, 32'h0000_0030, '1, "(DMA_DOMAIN written in the first cycle)");
    obj_start();

    // Source 5 and AXI ID 2 are in domain 3, and domain 2 may park one request
    dom_config(9, 3, MODE_CREDIT, 1, 4);
    dom_config(10, 2, MODE_CREDIT, 0, 4);
    dom_map_source(5'd16, 2);
    dom_map_source(5'd17, 2);
    dom_expect(OP_OBJ_READ, 9, 0, 5'd5, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1), "READ by its own domain");
    dom_expect(OP_OBJ_READ, 9, 0, 5'd4, ST_ERROR, '0, "READ by domain 0");
    first = dom_send(OP_OBJ_TAKE, 10, 1, 5'd16);
    second = dom_send(OP_OBJ_TAKE, 10, 1, 5'd17);
    expect_answer(5'd17, second, ST_RETRY, '0, "second park of domain 2 at a pool cap of 1");
    dom_expect_open(5'd16, first, "first park of domain 2");
    dom_expect_use(2, 1, 0, 0, "one park of domain 2");
    dom_expect(OP_OBJ_POST, 10, 1, 5'd17, ST_OK, 64'd0, "POST by domain 2");
    expect_answer(5'd16, first, ST_OK, '0, "TAKE woken");
    dom_expect_violations('{1, 0, 0, 0}, "after the READ by domain 0");
    dom_expect_no_log("after the domain error");
    dom_check_use("at the end");
    wait_quiet();
  endtask

  // Core operations on objects of another domain
  task automatic test_dom_core_errors();
    logic [4:0] opcodes[8] = '{OP_OBJ_POST, OP_OBJ_TAKE, OP_OBJ_TRY_TAKE, OP_OBJ_SET, OP_OBJ_CLEAR,
                               OP_OBJ_WAIT, OP_OBJ_ARRIVE, OP_OBJ_READ};
    int unsigned objects[4] = '{40, 41, 42, 43};
    source_t source;
    tag_t tag;
    line_t line = fresh_line();
    obj_start();
    dom_standard_map();
    dom_config(40, 1, MODE_CREDIT, 5, 10);
    dom_config(41, 1, MODE_FLAG, 0, 0);
    dom_config(42, 1, MODE_BARRIER, 1, 3);
    dom_config(43, 1, MODE_OFF, 0, 0);
    dom_config(44, 0, MODE_CREDIT, 0, 10);

    // Every opcode from domain 0 on every mode of domain 1, off included: ERROR, nothing logged
    foreach (objects[o])
      foreach (opcodes[i])
        dom_expect(opcodes[i], objects[o], 1, dom_source(0, i), ST_ERROR, '0,
                   $sformatf("%s from domain 0 on object %0d of domain 1", op_name(opcodes[i]), objects[o]));
    dom_expect(OP_OBJ_TAKE, 40, 0, dom_source(2, 0), ST_ERROR, '0, "TAKE of 0 from domain 2");
    dom_expect(OP_OBJ_POST, 40, 100, dom_source(2, 1), ST_ERROR, '0, "POST past the limit from domain 2");
    dom_expect_violations('{32, 0, 2, 0}, "after operations on another domain's objects");
    dom_expect_no_log("after domain errors");
    dom_expect_irq_status(32'h4, 32'h7, "(DOMAIN set, ERROR clear)");

    // The objects are unchanged for their own domain
    dom_expect(OP_OBJ_READ, 40, 0, dom_source(1, 0), ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 5), "credit READ by its domain");
    dom_expect(OP_OBJ_READ, 41, 0, dom_source(1, 1), ST_OK, obj_read_value(MODE_FLAG, 0, 0, 0), "flag READ by its domain");
    dom_expect(OP_OBJ_READ, 42, 0, dom_source(1, 2), ST_OK, obj_read_value(MODE_BARRIER, 0, 0, 1), "barrier READ by its domain");
    dom_expect_record(40, 1, MODE_CREDIT, 5, "credit object after foreign operations");

    // Atomics are not checked against any object
    tag = dom_atomic(dom_source(1, 3), line, 64'd7);
    expect_status(dom_source(1, 3), tag, ST_OK, "atomic from domain 1");
    tag = dom_atomic(dom_source(3, 3), line, 64'd9);
    expect_status(dom_source(3, 3), tag, ST_OK, "atomic from domain 3");

    // The own domain's error on an off object is logged, the domain errors before it are not
    source = dom_source(1, 4);
    tag = dom_send(OP_OBJ_TAKE, 43, 1, source);
    expect_answer(source, tag, ST_ERROR, '0, "TAKE by domain 1 on its off object");
    expect_error_log(ERR_OBJ_OFF, source, tag, obj_addr(43), 1, "own off object after domain errors");
    dom_expect_irq_status(32'h5, 32'h7, "(ERROR and DOMAIN)");

    // irq_error_o from either status bit with its own enable
    csr_write(RegIrqEnable, 32'h4);
    dom_check_irq("DOMAIN enabled");
    if (!irq_error) env.error("irq_error_o low with IRQ_STATUS.DOMAIN and its enable set");
    dom_write(RegIrqStatus, 32'h4);
    dom_check_irq("DOMAIN cleared");
    if (irq_error) env.error("irq_error_o high after IRQ_STATUS.DOMAIN was cleared, ERROR not enabled");
    csr_write(RegIrqEnable, 32'h1);
    dom_check_irq("ERROR enabled");
    dom_expect(OP_OBJ_READ, 40, 0, dom_source(0, 7), ST_ERROR, '0, "READ from domain 0 again");
    csr_write(RegIrqStatus, 32'h1);
    dom_check_irq("ERROR cleared, DOMAIN set but not enabled");
    if (irq_error) env.error("irq_error_o high with only IRQ_STATUS.DOMAIN set and not enabled");
    csr_write(RegIrqEnable, 32'h5);
    dom_check_irq("both enabled");
    dom_write(RegIrqStatus, 32'h4);
    csr_write(RegIrqEnable, 32'h0);
    dom_expect_violations('{33, 0, 2, 0}, "at the end");

    // An index past the reduced build's objects is refused before the engine, as before
    if (NumObjects < NumObjectsFull) begin
      source = dom_source(2, 5);
      tag = dom_send(OP_OBJ_READ, NumObjects, 0, source);
      expect_answer(source, tag, ST_ERROR, '0, "READ of an index past the objects");
      csr_write(RegErrInfo, 32'h1);
      tag = dom_send(OP_OBJ_POST, NumObjects + 1, 1, source);
      expect_answer(source, tag, ST_ERROR, '0, "POST to an index past the objects");
      expect_error_log(ERR_OBJ_OFF, source, tag, obj_addr(NumObjects + 1), 3, "index past the objects");
      dom_expect_violations('{33, 0, 2, 0}, "after indexes past the objects");
    end
    obj_check_error_count("at the end");
    dom_check_use("at the end");
    wait_quiet();
  endtask

  // Doorbell beats of another domain: write beats not applied, read beats SLVERR
  task automatic test_dom_doorbell_errors();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    dma_burst burst;
    random_home(10, 100);
    obj_wait_init();
    obj_clear_errors();
    dom_standard_map();
    dom_config(50, 1, MODE_CREDIT, 0, 100);
    dom_config(51, 1, MODE_FLAG, 0, 0);
    dom_config(52, 1, MODE_BARRIER, 0, 5);
    dom_config(53, 0, MODE_CREDIT, 0, 100);
    dma.know(50, MODE_CREDIT, 0, 100, '0, 1);
    dma.know(51, MODE_FLAG, 0, 0, '0, 1);
    dma.know(52, MODE_BARRIER, 0, 5, '0, 1);
    dma.know(53, MODE_CREDIT, 0, 100, '0, 0);

    // Domain 1 rings its own objects
    for (int i = 0; i < 3; i++) begin
      data.push_back({$urandom, 32'd1});
      strobes.push_back('1);
    end
    burst = u_axi.write_burst(1, dom_id(1, 0), dma_addr(50), 3'd3, AXI_BURST_INCR, data, strobes);
    dma_expect_b(burst, AXI_RESP_OKAY, "domain 1 burst on its own objects");

    // Domain 0 over objects 52 and 53: the first beat fails, the second applies
    data = '{{$urandom, 32'd3}, {$urandom, 32'd4}};
    strobes = '{'1, '1};
    burst = u_axi.write_burst(2, dom_id(0, 1), dma_addr(52), 3'd3, AXI_BURST_INCR, data, strobes);
    dma_expect_b(burst, AXI_RESP_SLVERR, "domain 0 burst over objects of domains 1 and 0");

    // Domain 2, five beats on one object of domain 1
    data.delete();
    strobes.delete();
    for (int i = 0; i < 5; i++) begin
      data.push_back({$urandom, 32'd1});
      strobes.push_back('1);
    end
    burst = u_axi.write_burst(3, dom_id(2, 2), dma_addr(52), 3'd3, AXI_BURST_FIXED, data, strobes);
    dma_expect_b(burst, AXI_RESP_SLVERR, "domain 2 FIXED burst on a barrier of domain 1");

    // 4-byte beats of domain 3: the upper half of each word is ignored, the lower one fails
    data = '{{$urandom, 32'd1}, {32'd1, $urandom}};
    strobes = '{8'h0f, 8'hf0};
    burst = u_axi.write_burst(4, dom_id(3, 0), dma_addr(51), 3'd2, AXI_BURST_INCR, data, strobes);
    dma_expect_b(burst, AXI_RESP_SLVERR, "domain 3 narrow burst on a flag of domain 1");
    dma_wait_idle();
    dom_expect_violations('{1, 0, 5, 1}, "after write beats of other domains");
    dom_expect_no_log("after write beats of other domains");

    // Read beats: another domain's object answers SLVERR with data 0, the others are served
    burst = u_axi.read_burst(5, dom_id(0, 2), dma_addr(52), 2, 3'd3, AXI_BURST_INCR);
    dma_expect_r(burst, 0, AXI_RESP_SLVERR, '0, "domain 0 read of barrier 52 of domain 1");
    dma_expect_r(burst, 1, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd4), "domain 0 read of its object 53");
    burst = u_axi.read_burst(6, dom_id(1, 3), dma_addr(50), 4, 3'd3, AXI_BURST_INCR);
    dma_expect_r(burst, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd1), "domain 1 read of object 50");
    dma_expect_r(burst, 1, AXI_RESP_OKAY, dma_state_value(MODE_FLAG, 1'b0, 32'd1), "domain 1 read of its flag");
    dma_expect_r(burst, 2, AXI_RESP_OKAY, dma_state_value(MODE_BARRIER, 1'b0, 32'd1), "domain 1 read of its barrier");
    dma_expect_r(burst, 3, AXI_RESP_SLVERR, '0, "domain 1 read of object 53 of domain 0");
    burst = u_axi.read_burst(7, dom_id(3, 1), dma_addr(52), 3, 3'd3, AXI_BURST_FIXED);
    for (int i = 0; i < 3; i++)
      dma_expect_r(burst, i, AXI_RESP_SLVERR, '0, "domain 3 reads of a barrier of domain 1");
    dma_wait_idle();
    dom_expect_violations('{2, 1, 5, 4}, "after read beats of other domains");
    dom_expect_no_log("after read beats of other domains");
    dom_expect_irq_status(32'h4, 32'h7, "(DOMAIN after doorbell domain errors)");

    // Objects as domain 1 left them
    dom_expect_record(50, 1, MODE_CREDIT, 1, "credit object after foreign beats");
    dom_expect_record(52, 1, MODE_BARRIER, 1, "barrier object after foreign beats");
    dom_expect(OP_OBJ_READ, 51, 0, dom_source(1, 0), ST_OK, obj_read_value(MODE_FLAG, 0, 0, 1), "flag READ by domain 1");

    // A remapped ID changes the domain of later bursts
    dom_write(RegDmaDomain, 32'hffaa_5501);
    burst = u_axi.write_burst(8, dom_id(0, 0), dma_addr(50), 3'd3, AXI_BURST_INCR, '{{$urandom, 32'd2}}, '{'1});
    dma_expect_b(burst, AXI_RESP_OKAY, "post from AXI ID 0 remapped to domain 1");
    dma_wait_idle();
    dom_check_violations("at the end");
    obj_check_error_count("at the end");
    dom_check_use("at the end");
    wait_quiet();
  endtask

  // Tracker cap at its edge, with back-to-back atomics of one domain
  task automatic test_dom_tracker_cap();
    tag_t tags[$];
    tag_t tag;
    tag_t cas_tag;
    source_t source;
    data_t operand;
    obj_start();
    dom_standard_map();
    dom_caps(1, NumWaiters, NumMonitors, 5);
    dom_config(30, 1, MODE_CREDIT, 3, 10);
    env.home_freeze = 1;

    // Six atomics of domain 1 back to back, each from its own source: five fit the cap
    for (int i = 0; i < 6; i++) tags.push_back(dom_atomic(dom_source(1, i), fresh_line()));
    wait_cycles(60);
    for (int i = 0; i < 5; i++) dom_expect_open(dom_source(1, i), tags[i], "atomic within the tracker cap");
    expect_answer(dom_source(1, 5), tags[5], ST_RETRY, '0, "sixth atomic of domain 1 at a tracker cap of 5");
    dom_expect_use(1, 0, 0, 5, "domain 1 at its tracker cap");

    // An arm and a 64-bit CAS pair of the domain are refused too, another domain is not
    source = dom_source(1, 6);
    tag = dom_tag(source);
    env.push_request(DirectedPort, make_req(OP_ARM, SIZE_64, make_addr(fresh_line(), 3'd1, 1'b0), '0, source, tag));
    expect_answer(source, tag, ST_RETRY, '0, "arm of domain 1 at its tracker cap");
    source = dom_source(1, 7);
    cas_tag = dom_tag(source);
    send(OP_CAS, SIZE_64, make_addr(fresh_line(), 3'd2, 1'b0), 64'd0, source, cas_tag, 64'd5);
    expect_answer(source, cas_tag, ST_RETRY, '0, "64-bit CAS pair of domain 1 at its tracker cap");
    for (int i = 0; i < 3; i++) tags.push_back(dom_atomic(dom_source(2, i), fresh_line()));
    wait_cycles(40);
    for (int i = 0; i < 3; i++) dom_expect_open(dom_source(2, i), tags[6+i], "atomic of domain 2");
    dom_expect_use(2, 0, 0, 3, "domain 2 beside domain 1 at its cap");
    dom_expect_use(0, 0, 0, 0, "domain 0 idle");

    // Object operations take no tracker entry
    dom_expect(OP_OBJ_TRY_TAKE, 30, 1, dom_source(1, 6), ST_OK, 64'd3, "TRY_TAKE of domain 1 at its tracker cap");
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(RETRY is not logged)");

    env.home_freeze = 0;
    for (int i = 0; i < 5; i++) expect_status(dom_source(1, i), tags[i], ST_OK, "atomic of domain 1 after the home thaws");
    for (int i = 0; i < 3; i++) expect_status(dom_source(2, i), tags[6+i], ST_OK, "atomic of domain 2 after the home thaws");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every charge returned");

    // Room again: the sixth source gets its entry now
    tag = dom_atomic(dom_source(1, 5), fresh_line());
    expect_status(dom_source(1, 5), tag, ST_OK, "atomic of domain 1 below its cap");

    // A cap of 0 refuses every memory request of the domain
    dom_caps(1, NumWaiters, NumMonitors, 0);
    tag = dom_atomic(dom_source(1, 0), fresh_line());
    expect_answer(dom_source(1, 0), tag, ST_RETRY, '0, "atomic at a tracker cap of 0");
    source = dom_source(1, 1);
    tag = dom_tag(source);
    env.push_request(DirectedPort, make_req(OP_ARM, SIZE_64, make_addr(fresh_line(), 3'd1, 1'b0), '0, source, tag));
    expect_answer(source, tag, ST_RETRY, '0, "arm at a tracker cap of 0");

    // At 32 and above there is no cap
    dom_caps(1, NumWaiters, NumMonitors, 63);
    env.home_freeze = 1;
    tags.delete();
    for (int i = 0; i < 8; i++) tags.push_back(dom_atomic(dom_source(1, i), fresh_line()));
    wait_cycles(60);
    for (int i = 0; i < 8; i++) dom_expect_open(dom_source(1, i), tags[i], "atomic with a tracker cap of 63");
    dom_expect_use(1, 0, 0, 8, "eight atomics held at a cap of 63");
    env.home_freeze = 0;
    for (int i = 0; i < 8; i++) expect_status(dom_source(1, i), tags[i], ST_OK, "atomic with a tracker cap of 63");
    wait_quiet();
    dom_check_use("at the end");
    flush_and_check();
  endtask

  // Pool cap at its edge, with back-to-back parks of one domain
  task automatic test_dom_pool_cap();
    tag_t tags[$];
    tag_t other[$];
    tag_t tag;
    obj_start();
    dom_standard_map();
    dom_caps(1, 3, NumMonitors, NumTrackers);
    dom_config(60, 1, MODE_CREDIT, 0, 50);
    dom_config(61, 1, MODE_BARRIER, 0, 10);
    dom_config(62, 1, MODE_FLAG, 0, 0);
    dom_config(63, 2, MODE_CREDIT, 0, 50);

    // Five TAKEs back to back: three park, two get RETRY
    for (int i = 0; i < 5; i++) tags.push_back(dom_send(OP_OBJ_TAKE, 60, 1, dom_source(1, i)));
    wait_cycles(60);
    for (int i = 0; i < 3; i++) dom_expect_open(dom_source(1, i), tags[i], "TAKE within the pool cap");
    for (int i = 3; i < 5; i++) expect_answer(dom_source(1, i), tags[i], ST_RETRY, '0, "TAKE of domain 1 at a pool cap of 3");
    dom_expect_use(1, 3, 0, 0, "domain 1 at its pool cap");

    // A barrier arrival at the cap is not counted, a WAIT is refused, a TRY_TAKE is not affected
    dom_expect(OP_OBJ_ARRIVE, 61, 0, dom_source(1, 5), ST_RETRY, '0, "ARRIVE at the pool cap");
    dom_expect(OP_OBJ_READ, 61, 0, dom_source(1, 5), ST_OK, obj_read_value(MODE_BARRIER, 0, 0, 0), "barrier after the refused ARRIVE");
    dom_expect(OP_OBJ_WAIT, 62, 0, dom_source(1, 6), ST_RETRY, '0, "WAIT at the pool cap");
    dom_expect(OP_OBJ_TRY_TAKE, 60, 1, dom_source(1, 6), ST_FAIL, 64'd0, "TRY_TAKE at the pool cap");
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(RETRY is not logged)");

    // Another domain parks freely
    for (int i = 0; i < 5; i++) other.push_back(dom_send(OP_OBJ_TAKE, 63, 1, dom_source(2, i)));
    wait_cycles(40);
    foreach (other[i]) dom_expect_open(dom_source(2, i), other[i], "TAKE of domain 2");
    dom_expect_use(2, 5, 0, 0, "domain 2 beside domain 1 at its cap");

    // A post frees the entries, and the domain parks again up to its cap
    dom_expect(OP_OBJ_POST, 60, 3, dom_source(1, 7), ST_OK, 64'd0, "POST that wakes the three TAKEs");
    for (int i = 0; i < 3; i++) expect_answer(dom_source(1, i), tags[i], ST_OK, '0, "TAKE woken");
    wait_cycles(10);
    dom_expect_use(1, 0, 0, 0, "domain 1 after the wakes");
    tags.delete();
    for (int i = 0; i < 4; i++) tags.push_back(dom_send(OP_OBJ_ARRIVE, 61, 0, dom_source(1, i)));
    wait_cycles(60);
    for (int i = 0; i < 3; i++) dom_expect_open(dom_source(1, i), tags[i], "ARRIVE within the pool cap");
    expect_answer(dom_source(1, 3), tags[3], ST_RETRY, '0, "fourth ARRIVE at the pool cap");
    dom_expect(OP_OBJ_READ, 61, 0, dom_source(1, 5), ST_OK, obj_read_value(MODE_BARRIER, 0, 1, 3), "barrier with three arrivals");
    dom_check_use("three arrivals parked");

    // A cap of 0 refuses every park, while a grant at once needs no entry
    dom_caps(2, 0, NumMonitors, NumTrackers);
    dom_expect(OP_OBJ_TAKE, 63, 1, dom_source(2, 6), ST_RETRY, '0, "TAKE at a pool cap of 0");
    dom_expect(OP_OBJ_POST, 63, 7, dom_source(2, 6), ST_OK, 64'd0, "POST by domain 2");
    foreach (other[i]) expect_answer(dom_source(2, i), other[i], ST_OK, '0, "TAKE of domain 2 woken");
    dom_expect(OP_OBJ_TAKE, 63, 2, dom_source(2, 7), ST_OK, 64'd2, "TAKE granted at once at a pool cap of 0");

    // Flush the arrivals
    dom_config(61, 1, MODE_BARRIER, 0, 10);
    for (int i = 0; i < 3; i++) expect_answer(dom_source(1, i), tags[i], ST_ERROR, '0, "arrival flushed");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every entry returned");
    dom_check_violations("at the end");
    obj_check_error_count("at the end");
  endtask

  // Monitor cap at its edge: the arm past it takes its source's overflow slot
  task automatic test_dom_monitor_cap();
    mon_arm_t arms[$];
    mon_arm_t arm;
    line_t lines[$];
    mon_setup();
    obj_wait_init();
    dom_standard_map();
    dom_caps(1, NumWaiters, 2, NumTrackers);
    for (int i = 0; i < 5; i++) lines.push_back(fresh_line());

    // Three arms of domain 1 back to back: two exact monitors, then an overflow slot
    for (int i = 0; i < 3; i++) arms.push_back(arm_equal(SIZE_64, lines[i], 3'd0, 1'b0, dom_source(1, i)));
    arm = arm_equal(SIZE_64, lines[3], 3'd0, 1'b0, dom_source(1, 2));
    expect_answer(arm.source, arm.tag, ST_RETRY, '0, "arm whose source's overflow slot is busy, domain at its monitor cap");
    wait_arms_read(arms);
    wait_cycles(20);
    foreach (arms[i]) expect_waiting(arms[i], "arm of domain 1");
    dom_expect_use(1, 0, 2, 0, "domain 1 at its monitor cap");

    // Domain 0 still gets an exact monitor
    arms.push_back(arm_equal(SIZE_64, lines[4], 3'd0, 1'b0, dom_source(0, 1)));
    wait_arm_read(arms[3]);
    dom_expect_use(0, 0, 1, 0, "domain 0 beside domain 1 at its cap");

    // A notice on another line of the third arm's hash wakes only the overflow arm
    push_notice(colliding_line(lines[2]));
    expect_answered(arms[2], "overflow arm woken by a line of its hash");
    wait_cycles(40);
    expect_waiting(arms[0], "exact arm after a notice of another hash");
    expect_waiting(arms[1], "exact arm after a notice of another hash");
    dom_expect_use(1, 0, 2, 0, "domain 1 after the overflow arm's wake");

    // A wake frees an exact monitor, which the next arm of the domain takes
    push_notice(lines[0]);
    expect_answered(arms[0], "exact arm woken by a notice");
    wait_cycles(10);
    dom_expect_use(1, 0, 1, 0, "domain 1 after one exact wake");
    arms[0] = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(1, 3));
    wait_arm_read(arms[0]);
    dom_expect_use(1, 0, 2, 0, "domain 1 back at its cap");

    // A cap of 0 sends every arm to the overflow slot
    dom_caps(3, NumWaiters, 0, NumTrackers);
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(3, 0));
    arms.push_back(arm);
    wait_arm_read(arm);
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(3, 0));
    expect_answer(arm.source, arm.tag, ST_RETRY, '0, "second arm of a source at a monitor cap of 0");
    dom_expect_use(3, 0, 0, 0, "domain 3 at a monitor cap of 0");
    dom_check_use("arms waiting");
    mon_sweep();
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every monitor returned");
  endtask

  // A cap lowered below use takes nothing back
  task automatic test_dom_cap_lowered();
    tag_t tags[$];
    tag_t atomics[$];
    tag_t tag;
    obj_start();
    dom_standard_map();
    dom_config(70, 1, MODE_CREDIT, 0, 50);
    for (int i = 0; i < 4; i++) tags.push_back(dom_send(OP_OBJ_TAKE, 70, 1, dom_source(1, i)));
    env.home_freeze = 1;
    for (int i = 0; i < 4; i++) atomics.push_back(dom_atomic(dom_source(1, 4 + i), fresh_line()));
    wait_cycles(60);
    dom_expect_use(1, 4, 0, 4, "four parks and four atomics");

    dom_caps(1, 2, NumMonitors, 2);
    dom_expect_use(1, 4, 0, 4, "after the caps fell to 2");
    foreach (tags[i]) dom_expect_open(dom_source(1, i), tags[i], "TAKE parked before the cap fell");
    foreach (atomics[i]) dom_expect_open(dom_source(1, 4 + i), atomics[i], "atomic held before the cap fell");
    dom_expect(OP_OBJ_TAKE, 70, 1, dom_source(1, 0), ST_RETRY, '0, "TAKE above the lowered pool cap");
    tag = dom_atomic(dom_source(1, 0), fresh_line());
    expect_answer(dom_source(1, 0), tag, ST_RETRY, '0, "atomic above the lowered tracker cap");

    // Use falls below the cap before a new charge is taken
    dom_expect(OP_OBJ_POST, 70, 3, dom_source(1, 5), ST_OK, 64'd0, "POST that wakes three TAKEs");
    for (int i = 0; i < 3; i++) expect_answer(dom_source(1, i), tags[i], ST_OK, '0, "TAKE woken");
    wait_cycles(10);
    dom_expect_use(1, 1, 0, 4, "one park left");
    tags[0] = dom_send(OP_OBJ_TAKE, 70, 1, dom_source(1, 0));
    wait_cycles(40);
    dom_expect_open(dom_source(1, 0), tags[0], "TAKE below the lowered cap");
    dom_expect(OP_OBJ_TAKE, 70, 1, dom_source(1, 1), ST_RETRY, '0, "TAKE at the lowered cap");
    env.home_freeze = 0;
    foreach (atomics[i]) expect_status(dom_source(1, 4 + i), atomics[i], ST_OK, "atomic after the home thaws");
    wait_cycles(20);
    dom_expect_use(1, 2, 0, 0, "atomics done");
    tag = dom_atomic(dom_source(1, 1), fresh_line());
    expect_status(dom_source(1, 1), tag, ST_OK, "atomic below the lowered tracker cap");
    dom_expect(OP_OBJ_POST, 70, 2, dom_source(1, 5), ST_OK, 64'd0, "POST that wakes the rest");
    expect_answer(dom_source(1, 3), tags[3], ST_OK, '0, "TAKE woken");
    expect_answer(dom_source(1, 0), tags[0], ST_OK, '0, "TAKE woken");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every charge returned");
    flush_and_check();
  endtask

  // A source remapped with requests in flight: charges return to the old domain
  task automatic test_dom_remap_in_flight();
    tag_t atomics[$];
    tag_t tag;
    tag_t park;
    source_t moved = dom_source(1, 0);
    obj_start();
    dom_standard_map();
    dom_config(71, 1, MODE_CREDIT, 0, 10);

    // Atomics held at the home and a parked TAKE, then the source moves to domain 2
    env.home_freeze = 1;
    for (int i = 0; i < 3; i++) atomics.push_back(dom_atomic(moved, fresh_line()));
    park = dom_send(OP_OBJ_TAKE, 71, 2, dom_source(1, 1));
    wait_cycles(60);
    dom_expect_use(1, 1, 0, 3, "before the remap");
    dom_map_source(moved, 2);
    dom_map_source(dom_source(1, 1), 2);
    dom_expect_use(1, 1, 0, 3, "after the remap, requests still in flight");
    dom_expect_use(2, 0, 0, 0, "new domain after the remap");

    // Later requests of the source belong to domain 2
    atomics.push_back(dom_atomic(moved, fresh_line()));
    wait_cycles(40);
    dom_expect_use(2, 0, 0, 1, "one atomic after the remap");
    dom_expect(OP_OBJ_READ, 71, 0, moved, ST_ERROR, '0, "READ of the old domain's object after the remap");
    dom_expect(OP_OBJ_POST, 71, 2, dom_source(1, 2), ST_OK, 64'd0, "POST by domain 1");
    expect_answer(dom_source(1, 1), park, ST_OK, '0, "TAKE parked before the remap woken");
    env.home_freeze = 0;
    foreach (atomics[i]) expect_status(moved, atomics[i], ST_OK, "atomic of the remapped source");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every charge returned to its domain");
    dom_expect_violations('{0, 0, 1, 0}, "after the READ of the remapped source");

    // The same with the response channel held, so the answers wait in the block
    env.rsp_stall = 1;
    dom_map_source(moved, 1);
    for (int i = 0; i < 3; i++) atomics[i] = dom_atomic(moved, fresh_line());
    wait_cycles(200);
    dom_map_source(moved, 3);
    tag = dom_atomic(moved, fresh_line());
    wait_cycles(100);
    dom_check_use("answers held on the response channel");
    env.rsp_stall = 0;
    for (int i = 0; i < 3; i++) expect_status(moved, atomics[i], ST_OK, "atomic answered after the remap");
    expect_status(moved, tag, ST_OK, "atomic of domain 3");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every charge returned after the stall");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // An object moved to another domain with waiters parked
  task automatic test_dom_move_parked();
    tag_t tags[$];
    int unsigned handle;
    obj_start();
    dom_standard_map();
    dom_config(80, 1, MODE_CREDIT, 0, 10);
    dom_config(81, 1, MODE_BARRIER, 0, 5);
    for (int i = 0; i < 3; i++) tags.push_back(dom_send(OP_OBJ_TAKE, 80, 2, dom_source(1, i)));
    for (int i = 0; i < 2; i++) tags.push_back(dom_send(OP_OBJ_ARRIVE, 81, 0, dom_source(1, 3 + i)));
    wait_cycles(60);
    dom_expect_use(1, 5, 0, 0, "five waiters of domain 1");

    dom_config(80, 2, MODE_CREDIT, 2, 10);
    for (int i = 0; i < 3; i++) expect_answer(dom_source(1, i), tags[i], ST_ERROR, '0, "TAKE flushed by the move");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(80), 1, "move with waiters parked");
    dom_expect_record(80, 2, MODE_CREDIT, 2, "object after its move");
    dom_expect(OP_OBJ_READ, 80, 0, dom_source(1, 5), ST_ERROR, '0, "READ by the old domain");
    dom_expect(OP_OBJ_TAKE, 80, 2, dom_source(2, 0), ST_OK, 64'd2, "TAKE by the new domain");

    // A move of a barrier flushes its arrivals, and the new domain arrives from 0
    dom_config(81, 3, MODE_BARRIER, 0, 2);
    for (int i = 3; i < 5; i++) expect_answer(dom_source(1, i), tags[i], ST_ERROR, '0, "ARRIVE flushed by the move");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(80), 2, "second move with waiters parked");
    tags[0] = dom_send(OP_OBJ_ARRIVE, 81, 0, dom_source(3, 0));
    wait_cycles(40);
    dom_expect_open(dom_source(3, 0), tags[0], "first ARRIVE of domain 3");
    dom_expect(OP_OBJ_ARRIVE, 81, 0, dom_source(1, 5), ST_ERROR, '0, "ARRIVE by the old domain");
    dom_expect(OP_OBJ_ARRIVE, 81, 0, dom_source(3, 1), ST_OK, 64'd0, "releasing ARRIVE of domain 3");
    expect_answer(dom_source(3, 0), tags[0], ST_OK, 64'd0, "ARRIVE of domain 3 released");

    // A read and write-back keeps the domain, and a move without waiters logs nothing
    dom_expect_record(80, 2, MODE_CREDIT, 0, "object before its write-back");
    handle = env.model.obj_cmd_start(1, 80, MODE_CREDIT, 0, 10, 0, env.cycle, '0, 2);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
    dom_expect(OP_OBJ_POST, 80, 1, dom_source(2, 1), ST_OK, 64'd0, "POST by domain 2 after the write-back");
    dom_config(80, 0, MODE_FLAG, 0, 0);
    dom_expect_record(80, 0, MODE_FLAG, 0, "object moved to domain 0");
    dom_expect(OP_OBJ_SET, 80, 0, dom_source(0, 2), ST_OK, 64'd0, "SET by domain 0");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every entry returned");
    dom_expect_violations('{0, 2, 0, 0}, "after the old domain's operations");
    obj_check_error_count("at the end");
  endtask

  // A parity error on a domain's object keeps its domain
  task automatic test_dom_parity();
    tag_t tags[$];
    tag_t tag;
    source_t owner = dom_source(1, 0);
    source_t other = dom_source(2, 0);
    obj_start();
    dom_standard_map();
    dom_config(90, 1, MODE_CREDIT, 3, 10);

    // The owner's operation meets the bad record and is logged, later ones find the object off
    csr_write(RegEccInject, 32'h1);
    env.model.obj_arm_parity(90);
    dom_expect(OP_OBJ_READ, 90, 0, owner, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 3), "READ that writes the bad record");
    tag = dom_send(OP_OBJ_READ, 90, 0, owner);
    expect_answer(owner, tag, ST_ERROR, '0, "READ that meets the parity error");
    expect_error_log(ERR_ECC, owner, tag, obj_addr(90), 1, "parity error on an object of domain 1");
    dom_expect(OP_OBJ_READ, 90, 0, owner, ST_ERROR, '0, "owner's READ of the object turned off");
    dom_expect(OP_OBJ_READ, 90, 0, other, ST_ERROR, '0, "other domain's READ of the object turned off");
    expect_error_log(ERR_ECC, owner, tag, obj_addr(90), 2, "ERR_OBJ_OFF counted, ERR_DOMAIN not");
    dom_expect_record(90, 1, MODE_OFF, 0, "object turned off by the parity error");
    dom_expect_violations('{0, 0, 1, 0}, "after the other domain's READ");

    // Parity comes before the domain check, and the flush answers the owner's waiters
    clear_error_log();
    obj_clear_errors();
    dom_config(91, 1, MODE_CREDIT, 0, 10);
    for (int i = 0; i < 2; i++) tags.push_back(dom_send(OP_OBJ_TAKE, 91, 1, dom_source(1, 1 + i)));
    wait_cycles(40);
    csr_write(RegEccInject, 32'h1);
    env.model.obj_arm_parity(91);
    dom_expect(OP_OBJ_TRY_TAKE, 91, 1, owner, ST_FAIL, 64'd0, "TRY_TAKE that writes the bad record");
    tag = dom_send(OP_OBJ_READ, 91, 0, other);
    expect_answer(other, tag, ST_ERROR, '0, "other domain's READ that meets the parity error");
    for (int i = 0; i < 2; i++) expect_answer(dom_source(1, 1 + i), tags[i], ST_ERROR, '0, "TAKE flushed by the parity error");
    expect_error_log(ERR_ECC, other, tag, obj_addr(91), 1, "parity error met by another domain");
    dom_expect(OP_OBJ_READ, 91, 0, other, ST_ERROR, '0, "other domain after the parity error");
    dom_expect_record(91, 1, MODE_OFF, 0, "object kept in domain 1");
    dom_expect_violations('{0, 0, 2, 0}, "parity error not counted as a domain error");

    // DR-25: domain errors around a later parity error leave the first-error record to it
    clear_error_log();
    obj_clear_errors();
    dom_config(92, 1, MODE_CREDIT, 1, 10);
    for (int i = 0; i < 4; i++) dom_expect(OP_OBJ_POST, 92, 1, dom_source(3, i), ST_ERROR, '0, "POST from domain 3");
    csr_write(RegEccInject, 32'h1);
    env.model.obj_arm_parity(92);
    dom_expect(OP_OBJ_READ, 92, 0, owner, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1), "READ that writes the bad record");
    tag = dom_send(OP_OBJ_POST, 92, 1, owner);
    for (int i = 4; i < 7; i++) dom_expect(OP_OBJ_POST, 92, 1, dom_source(3, i), ST_ERROR, '0, "POST from domain 3");
    expect_answer(owner, tag, ST_ERROR, '0, "POST that meets the parity error");
    expect_error_log(ERR_ECC, owner, tag, obj_addr(92), 1, "parity error after domain errors");
    dom_expect_violations('{0, 0, 2, 7}, "domain errors around the parity error");
    dom_expect_irq_status(32'h5, 32'h7, "(ERROR and DOMAIN)");
    obj_check_error_count("at the end");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every entry returned");
  endtask

  // Each threshold line with its own enable, and the pending bit of a moved object
  task automatic test_dom_threshold_lines();
    logic [31:0] enables[NumDomains] = '{32'h02, 32'h08, 32'h10, 32'h20};
    obj_start();
    dom_standard_map();
    for (int d = 0; d < NumDomains; d++) dom_config(40 + d, domain_t'(d), MODE_CREDIT, 0, 20, 5);

    // Each domain crosses its own threshold with no line enabled
    for (int d = 0; d < NumDomains; d++) begin
      dom_expect(OP_OBJ_POST, 40 + d, 5, dom_source(domain_t'(d), 0), ST_OK, 64'd0, "POST to the threshold");
      dom_expect_irq_status(32'h2 | (32'h10 << d), 32'hff, $sformatf("(THRESHOLD of domain %0d)", d));
      obj_clear_thresh(40 + d);
    end

    // Every line alone, then all of them
    for (int d = 0; d < NumDomains; d++)
      dom_expect(OP_OBJ_POST, 40 + d, 1, dom_source(domain_t'(d), 1), ST_OK, 64'd5, "POST from the threshold up");
    for (int d = 0; d < NumDomains; d++) begin
      dom_config(40 + d, domain_t'(d), MODE_CREDIT, 4, 20, 5);
      dom_expect(OP_OBJ_POST, 40 + d, 1, dom_source(domain_t'(d), 2), ST_OK, 64'd4, "POST to the threshold");
    end
    dom_expect_irq_status(32'hf2, 32'hff, "(THRESHOLD of every domain)");
    for (int d = 0; d < NumDomains; d++) begin
      csr_write(RegIrqEnable, enables[d]);
      dom_check_irq($sformatf("only the line of domain %0d enabled", d));
      if (irq_threshold_line !== 4'(1 << d))
        env.error($sformatf("irq_threshold_o %b with only the enable of domain %0d", irq_threshold_line, d));
    end
    csr_write(RegIrqEnable, 32'h3a);
    dom_check_irq("every line enabled");
    if (irq_threshold_line !== 4'hf) env.error($sformatf("irq_threshold_o %b with every line enabled", irq_threshold_line));

    // DR-25: a move clears the pending bit and drops the old domain's line
    dom_config(41, 2, MODE_CREDIT, 5, 20, 5);
    obj_check_thresh("after object 41 moved to domain 2");
    dom_expect_irq_status(32'hd2, 32'hff, "(THRESHOLD of domain 1 after its object moved)");
    if (irq_threshold_line[1] !== 1'b0) env.error("line of domain 1 high after its object moved away");

    // A write that keeps the domain keeps the bit, and a crossing after the move is the new domain's
    dom_config(43, 3, MODE_CREDIT, 0, 20, 5);
    obj_check_thresh("after object 43 was written in its own domain");
    dom_expect_irq_status(32'hd2, 32'hff, "(THRESHOLD of domain 3 after a write that keeps its domain)");
    obj_clear_thresh(42);
    dom_expect_irq_status(32'h92, 32'hff, "(THRESHOLD of domain 2 gone)");
    dom_config(41, 2, MODE_CREDIT, 0, 20, 5);
    dom_expect(OP_OBJ_POST, 41, 6, dom_source(2, 3), ST_OK, 64'd0, "POST by domain 2 across the threshold");
    dom_expect_irq_status(32'hd2, 32'hff, "(THRESHOLD of domain 2 from the moved object)");
    if (irq_threshold_line !== 4'b1101) env.error($sformatf("irq_threshold_o %b, expected 1101", irq_threshold_line));

    // Clearing every bit drops every line
    for (int k = 0; k < NumThreshPendRegs; k++) csr_write(RegThreshPend0 + 12'(4 * k), '1);
    for (int i = 0; i < NumObjects; i++) env.model.obj_thresh_clear(i);
    dom_expect_irq_status(32'h0, 32'hff, "(every pending bit cleared)");
    if (irq_threshold_line !== 4'h0) env.error("a threshold line high with no pending bit");
    csr_write(RegIrqEnable, 32'h0);
    obj_check_thresh("at the end");
    obj_check_error_count("at the end");
    wait_quiet();
  endtask

  // DR-22: core object operations of domain 0 under a doorbell flood of domain 1
  bit dom_flooding = 0;
  int dom_flood_live = 0;

  task automatic dom_flood_channel(int channel);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    axi_id_t id = dom_id(1, channel % 4);
    while (dom_flooding) begin
      if (u_axi.outstanding[channel] < 3) begin
        if (channel % 8 == 6) begin
          void'(u_axi.read_burst(channel, id, dma_addr(8), 8, 3'd3, AXI_BURST_INCR));
        end else if (channel % 2 == 0) begin
          void'(u_axi.read_burst(channel, id, dma_addr(channel % 4), 16, 3'd3, AXI_BURST_FIXED));
        end else begin
          data.delete();
          strobes.delete();
          for (int i = 0; i < 8; i++) begin
            data.push_back({$urandom, 32'd1});
            strobes.push_back('1);
          end
          void'(u_axi.write_burst(channel, id, dma_addr(4 + channel % 4), 3'd3, AXI_BURST_FIXED, data, strobes));
        end
      end
      @(posedge clk);
    end
    dom_flood_live--;
  endtask

  task automatic dom_core_latency(source_t source, int unsigned operations, ref tag_t tag,
                                  inout int unsigned worst);
    core_rsp_t rsp;
    bit alive;
    for (int n = 0; n < int'(operations); n++) begin
      int unsigned k = {source, tag};
      dma_core_op(DirectedPort, n % 2 ? OP_OBJ_READ : OP_OBJ_TRY_TAKE, 8 + n % 8, 32'd1, source, tag,
                  dma_epoch, rsp, alive);
      if (!alive) break;
      if (rsp.status != ST_OK && rsp.status != ST_FAIL)
        env.error($sformatf("core operation of domain 0 under the flood answered %s", rsp.status.name()));
      worst = dma_latency(k, dma_req_cycle.exists(k) ? dma_req_cycle[k] : 0, worst);
      if (n % 2 == 0) wait_cycles($urandom_range(3));
    end
  endtask

  task automatic test_dom_dr22_flood();
    int unsigned idle_worst = 0;
    int unsigned busy_worst = 0;
    tag_t tag = '0;
    random_home(10, 100);
    obj_wait_init();
    obj_clear_errors();
    dom_write(RegDmaDomain, 32'h0000_5500);
    for (int i = 0; i < 8; i++) dom_config(i, 1, MODE_CREDIT, 0, 32'hffff_0000);
    for (int i = 8; i < 16; i++) dom_config(i, 0, MODE_CREDIT, 1_000_000, 32'hffff_fff0);

    // Idle latency of the victim's operations
    dom_core_latency(5'd3, 24, tag, idle_worst);

    // Domain 1 floods its own objects with read bursts and posts, and reads the victim's
    u_axi.b_ready_pct = 100;
    u_axi.r_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    dom_flooding = 1;
    dom_flood_live = 16;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        dom_flood_channel(channel);
      join_none
    end
    wait_cycles(50);
    dom_core_latency(5'd4, 200, tag, busy_worst);
    dom_flooding = 0;
    while (dom_flood_live > 0) @(posedge clk);
    dma_wait_idle();

    $display("domain 0 core operation latency: idle %0d, under the flood of domain 1 %0d cycles; %0d doorbell beats",
             idle_worst, busy_worst, u_axi.w_transfers);
    metric("dom_core_op_worst_under_flood", real'(busy_worst), "cycles", "<=", real'(idle_worst + 10));
    dom_check_violations("after the flood");
    obj_check_error_count("after the flood");
    flush_and_check();
  endtask

  // DR-23: a long list flushed behind a held response channel while its domain parks again
  task automatic test_dom_dr23_flush();
    tag_t first[$];
    tag_t victim[$];
    tag_t again[$];
    domain_caps_t held;
    obj_start();
    dom_standard_map();
    dom_caps(0, 0, NumMonitors, NumTrackers);
    dom_caps(1, 40, NumMonitors, NumTrackers);
    dom_caps(2, 24, NumMonitors, NumTrackers);
    dom_caps(3, 0, NumMonitors, NumTrackers);
    dom_config(110, 1, MODE_CREDIT, 0, 100);
    dom_config(111, 1, MODE_CREDIT, 0, 100);
    dom_config(112, 2, MODE_CREDIT, 0, 100);

    // Domain 1 fills its cap on object 110
    for (int i = 0; i < 40; i++) first.push_back(dom_send(OP_OBJ_TAKE, 110, 1, dom_source(1, i % 8)));
    wait_cycles(150);
    foreach (first[i]) dom_expect_open(dom_source(1, i % 8), first[i], "TAKE of domain 1 within its cap");
    dom_expect_use(1, 40, 0, 0, "domain 1 at its pool cap");

    // The move flushes the list, whose ERROR wakes wait behind the held response channel
    env.rsp_stall = 1;
    dom_config(110, 3, MODE_CREDIT, 0, 100);
    for (int i = 0; i < 24; i++) victim.push_back(dom_send(OP_OBJ_TAKE, 112, 1, dom_source(2, i % 8)));
    for (int i = 0; i < 24; i++) again.push_back(dom_send(OP_OBJ_TAKE, 111, 1, dom_source(1, i % 8)));
    wait_cycles(300);
    dom_read_use(1, held);
    if (held.pool > 40) env.error($sformatf("DOMAIN_USE[1] pool %0d above its cap of 40 while the flush drains", held.pool));
    dom_expect_use(2, 24, 0, 0, "domain 2 parked while domain 1 drains");
    env.rsp_stall = 0;

    foreach (first[i]) expect_answer(dom_source(1, i % 8), first[i], ST_ERROR, '0, "TAKE flushed by the move");
    wait_cycles(100);
    foreach (victim[i]) dom_expect_open(dom_source(2, i % 8), victim[i], "TAKE of domain 2, never RETRY");
    dom_expect(OP_OBJ_POST, 112, 24, dom_source(2, 0), ST_OK, 64'd0, "POST that wakes domain 2");
    foreach (victim[i]) expect_answer(dom_source(2, i % 8), victim[i], ST_OK, '0, "TAKE of domain 2 woken");
    dom_expect(OP_OBJ_POST, 111, 24, dom_source(1, 0), ST_OK, 64'd0, "POST that wakes what domain 1 parked again");
    foreach (again[i]) begin
      core_rsp_t rsp;
      wait_answer(dom_source(1, i % 8), again[i], rsp);
      if (rsp.status != ST_OK && rsp.status != ST_RETRY)
        env.error($sformatf("TAKE of domain 1 behind the flush: %s", rsp.status.name()));
    end
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(110), 1, "move of a list of 40");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every entry returned");
    obj_check_error_count("at the end");
  endtask

  // DR-24: at the reset caps a full tracker stalls the channel, and nothing gets RETRY
  task automatic test_dom_dr24_tracker_full();
    tag_t tags[$];
    tag_t last;
    line_t lines[$];
    domain_caps_t held;
    int unsigned stalled = 0;
    int unsigned retries = env.retry_count;
    random_home(10, 100);
    for (int l = 0; l < 8; l++) lines.push_back(fresh_line());
    env.rsp_stall = 1;
    for (int t = 0; t < 4; t++)
      for (int s = 0; s < 16; s++)
        tags.push_back(dom_atomic(5'(s), lines[(s + t) % 8], 64'(s + 1)));
    last = dom_atomic(5'd20, lines[0], 64'd100);
    for (int n = 0; n < 400; n++) begin
      @(posedge clk);
      if (core_req_valid && !core_req_ready) stalled++;
    end
    if (stalled < 200) env.error($sformatf("request channel stalled in only %0d of 400 cycles with the tracker full", stalled));
    dom_read_use(0, held);
    if (held.tracker != NumTrackers)
      env.error($sformatf("DOMAIN_USE[0] tracker %0d with the tracker full, expected %0d", held.tracker, NumTrackers));
    if (env.model.pending.exists({5'd20, last}))
      env.error("the atomic behind the full tracker was accepted during the stall");
    env.rsp_stall = 0;
    for (int t = 0; t < 4; t++)
      for (int s = 0; s < 16; s++) expect_status(5'(s), tags[16 * t + s], ST_OK, "atomic at the reset caps");
    expect_status(5'd20, last, ST_OK, "atomic behind the full tracker");
    wait_quiet();
    if (env.retry_count != retries)
      env.error($sformatf("%0d RETRY at the reset caps", env.retry_count - retries));
    dom_expect_use(0, 0, 0, 0, "after the stall");
    flush_and_check();
  endtask

  // Reset values: object, monitor and atomic traffic as before domains, with no domain
  // register written
  task automatic test_dom_compat();
    obj_start(30);
    fork
      obj_collect_answers();
    join_none
    env.rsp_ready_pct = 60 + $urandom_range(40);
    obj_park_heavy = 1;
    obj_setup_pool(9);
    use_lines(6, 2);
    env.max_outstanding = 1;
    env.request_rate_pct = 4;
    env.ops_per_core = 100_000;
    env.generate_requests = 1;
    obj_random_traffic(80, 4, 0);
    env.generate_requests = 0;
    for (int n = 0; n < 20_000 && (env.model.pending.size() != 0 || !env.requesters_idle()); n++) @(posedge clk);
    wait_cycles(50);
    dom_check_use("after object traffic at the reset caps");
    obj_drain();
    obj_collecting = 0;
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "after the traffic");
    dom_expect_violations('{0, 0, 0, 0}, "at the reset maps");
    dom_check_irq("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // A monitor cap lowered below use takes nothing back, and new arms spill until use is below it
  task automatic test_dom_monitor_cap_lowered();
    mon_arm_t arms[$];
    mon_arm_t spill;
    mon_arm_t arm;
    line_t lines[$];
    mon_setup();
    obj_wait_init();
    dom_standard_map();
    for (int i = 0; i < 3; i++) lines.push_back(fresh_line());

    // Three exact monitors of domain 1 at the reset caps
    for (int i = 0; i < 3; i++) arms.push_back(arm_equal(SIZE_64, lines[i], 3'd0, 1'b0, dom_source(1, i)));
    wait_arms_read(arms);
    wait_cycles(20);
    foreach (arms[i]) expect_waiting(arms[i], "exact arm of domain 1");
    dom_expect_use(1, 0, 3, 0, "three exact arms of domain 1");

    // The cap falls to 1 and every held monitor keeps waiting
    dom_caps(1, NumWaiters, 1, NumTrackers);
    csr_expect(RegDomainLimit0 + 12'h4, dom_limit_value(NumWaiters, 1, NumTrackers), '1,
               "(DOMAIN_LIMIT[1] lowered below use)");
    wait_cycles(20);
    foreach (arms[i]) expect_waiting(arms[i], "exact arm held when the cap fell");
    dom_expect_use(1, 0, 3, 0, "after the monitor cap fell to 1");

    // Above the cap a new arm takes its source's overflow slot and is not charged
    spill = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(1, 3));
    wait_arm_read(spill);
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(1, 3));
    expect_answer(arm.source, arm.tag, ST_RETRY, '0, "second arm of a source above the lowered cap");
    dom_expect_use(1, 0, 3, 0, "arm above the lowered cap");
    push_notice(colliding_line(spill.line));
    expect_answered(spill, "overflow arm above the lowered cap woken by a line of its hash");
    wait_cycles(40);
    foreach (arms[i]) expect_waiting(arms[i], "exact arm after a notice of another hash");

    // Two wakes bring use down to the cap, which still takes no new charge
    for (int i = 0; i < 2; i++) begin
      push_notice(lines[i]);
      expect_answered(arms[i], "exact arm woken under the lowered cap");
    end
    wait_cycles(10);
    dom_expect_use(1, 0, 1, 0, "use at the lowered cap");
    spill = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(1, 4));
    wait_arm_read(spill);
    dom_expect_use(1, 0, 1, 0, "arm at the lowered cap");
    push_notice(colliding_line(spill.line));
    expect_answered(spill, "overflow arm at the lowered cap woken by a line of its hash");
    expect_waiting(arms[2], "exact arm after a notice of another hash");

    // Below the cap the next arm is charged an exact monitor again
    push_notice(lines[2]);
    expect_answered(arms[2], "last exact arm woken");
    wait_cycles(10);
    dom_expect_use(1, 0, 0, 0, "every exact arm woken");
    arm = arm_equal(SIZE_64, fresh_line(), 3'd0, 1'b0, dom_source(1, 5));
    wait_arm_read(arm);
    wait_cycles(20);
    expect_waiting(arm, "arm below the lowered cap");
    dom_expect_use(1, 0, 1, 0, "arm below the lowered cap");
    dom_check_use("arms waiting");
    mon_sweep();
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every monitor returned");
  endtask

  // Domains 0 and 1 hold tracker entries at once, each up to its own cap
  task automatic test_dom_tracker_two_domains();
    tag_t first[$];
    tag_t second[$];
    obj_start();
    dom_standard_map();
    dom_caps(0, NumWaiters, NumMonitors, 3);
    dom_caps(1, NumWaiters, NumMonitors, 5);
    env.home_freeze = 1;

    // Atomics of the two domains interleaved, one past each cap
    for (int i = 0; i < 6; i++) begin
      if (i < 4) first.push_back(dom_atomic(dom_source(0, i), fresh_line()));
      second.push_back(dom_atomic(dom_source(1, i), fresh_line()));
    end
    wait_cycles(60);
    for (int i = 0; i < 3; i++) dom_expect_open(dom_source(0, i), first[i], "atomic of domain 0 within its cap");
    expect_answer(dom_source(0, 3), first[3], ST_RETRY, '0, "fourth atomic of domain 0 at a tracker cap of 3");
    for (int i = 0; i < 5; i++) dom_expect_open(dom_source(1, i), second[i], "atomic of domain 1 within its cap");
    expect_answer(dom_source(1, 5), second[5], ST_RETRY, '0, "sixth atomic of domain 1 at a tracker cap of 5");
    dom_expect_use(0, 0, 0, 3, "domain 0 at its tracker cap");
    dom_expect_use(1, 0, 0, 5, "domain 1 at its tracker cap");
    dom_expect_use(2, 0, 0, 0, "domain 2 idle");
    dom_expect_use(3, 0, 0, 0, "domain 3 idle");
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(RETRY is not logged)");

    env.home_freeze = 0;
    for (int i = 0; i < 3; i++) expect_status(dom_source(0, i), first[i], ST_OK, "atomic of domain 0 after the home thaws");
    for (int i = 0; i < 5; i++) expect_status(dom_source(1, i), second[i], ST_OK, "atomic of domain 1 after the home thaws");
    wait_quiet();
    for (int d = 0; d < NumDomains; d++) dom_expect_use(domain_t'(d), 0, 0, 0, "every charge returned");
    flush_and_check();
  endtask

  // Bursts of AXI ID 4 in flight while DMA_DOMAIN moves the ID between domains 1 and 2
  function automatic logic [31:0] dom_dma_map(domain_t moved);
    logic [31:0] value = 32'hffaa_5500;
    value[2*4+:2] = moved;
    return value;
  endfunction

  function automatic dma_burst dom_post_burst(int channel, axi_id_t id, int unsigned index,
                                              int unsigned beats, count_t amount);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    for (int unsigned i = 0; i < beats; i++) begin
      data.push_back({$urandom, amount});
      strobes.push_back('1);
    end
    return u_axi.write_burst(channel, id, dma_addr(index), 3'd3, AXI_BURST_FIXED, data, strobes);
  endfunction

  // W and R held until every burst has its AW or AR accepted, then a few beats pass and both
  // channels are held again. A port that takes no further address while data waits gets a
  // trickle of beats after 300 cycles.
  task automatic dom_accept_and_hold(dma_burst bursts[$], string what);
    longint unsigned start = env.cycle;
    int unsigned w_base;
    int unsigned r_base;
    bit accepted = 0;
    u_axi.w_valid_pct = 0;
    u_axi.r_ready_pct = 0;
    while (!accepted && env.cycle - start < 5000) begin
      accepted = 1;
      foreach (bursts[i]) if (!bursts[i].aw_done) accepted = 0;
      if (env.cycle - start == 300) begin
        u_axi.w_valid_pct = 5;
        u_axi.r_ready_pct = 5;
      end
      @(posedge clk);
    end
    u_axi.w_valid_pct = 0;
    u_axi.r_ready_pct = 0;
    if (!accepted) env.error($sformatf("%s: not every AW and AR accepted after 5000 cycles", what));

    // The model takes a write burst's domain at its first beat, which has not come yet
    foreach (bursts[i]) if (bursts[i].aw_done) dma.take_domain(bursts[i]);

    // A few beats under the old map
    w_base = u_axi.w_transfers;
    r_base = u_axi.r_transfers;
    u_axi.w_valid_pct = 100;
    u_axi.r_ready_pct = 100;
    for (int n = 0; n < 100 && (u_axi.w_valid_pct != 0 || u_axi.r_ready_pct != 0); n++) begin
      @(posedge clk);
      if (u_axi.w_transfers >= w_base + 3) u_axi.w_valid_pct = 0;
      if (u_axi.r_transfers >= r_base + 3) u_axi.r_ready_pct = 0;
    end
    u_axi.w_valid_pct = 0;
    u_axi.r_ready_pct = 0;
    wait_cycles(4);
  endtask

  // Bursts with beats still to transfer, so that the remap meets them in flight
  task automatic dom_expect_in_flight(dma_burst bursts[$], string what);
    int unsigned writes = 0;
    int unsigned reads = 0;
    foreach (bursts[i]) begin
      if (bursts[i].write && bursts[i].beats_sent < bursts[i].beats()) writes++;
      if (!bursts[i].write && bursts[i].beats_returned < bursts[i].beats()) reads++;
    end
    $display("%s: %0d write and %0d read bursts in flight at the remap", what, writes, reads);
    if (writes == 0 || reads == 0)
      env.error($sformatf("%s: the remap met %0d write and %0d read bursts in flight, expected some of each",
                          what, writes, reads));
  endtask

  task automatic dom_release_axi();
    u_axi.b_ready_pct = 100;
    u_axi.ax_valid_pct = 100;
    u_axi.w_valid_pct = 50 + $urandom_range(50);
    u_axi.r_ready_pct = 50 + $urandom_range(50);
  endtask

  task automatic test_dom_remap_axi_in_flight();
    dma_burst held[$];
    dma_burst later[$];
    tag_t takes[2];
    tag_t take;
    axi_id_t moved = dom_id(1, 0);
    data_t five = dma_state_value(MODE_CREDIT, 1'b0, 32'd5);
    data_t seven = dma_state_value(MODE_CREDIT, 1'b0, 32'd7);
    obj_start();
    dom_standard_map();
    dom_config(80, 1, MODE_CREDIT, 0, 1000);
    dom_config(81, 1, MODE_CREDIT, 5, 1000);
    dom_config(82, 2, MODE_CREDIT, 7, 1000);
    dom_config(83, 1, MODE_CREDIT, 0, 1000);
    dom_config(84, 2, MODE_CREDIT, 0, 1000);
    dom_config(85, 2, MODE_CREDIT, 0, 1000);
    dma.know(80, MODE_CREDIT, 0, 1000, '0, 1);
    dma.know(81, MODE_CREDIT, 5, 1000, '0, 1);
    dma.know(82, MODE_CREDIT, 7, 1000, '0, 2);
    dma.know(84, MODE_CREDIT, 0, 1000, '0, 2);
    u_axi.b_ready_pct = 100;
    u_axi.ax_valid_pct = 100;

    // Two takes of domain 1 that only the held posts of ID 4 can wake
    takes[0] = dom_send(OP_OBJ_TAKE, 83, 2, dom_source(1, 1));
    takes[1] = dom_send(OP_OBJ_TAKE, 83, 2, dom_source(1, 2));
    wait_cycles(60);
    dom_expect_open(dom_source(1, 1), takes[0], "first take on object 83");
    dom_expect_open(dom_source(1, 2), takes[1], "second take on object 83");
    dom_expect_use(1, 2, 0, 0, "two takes parked");

    // Bursts of ID 4 accepted in domain 1
    u_axi.w_valid_pct = 0;
    u_axi.r_ready_pct = 0;
    held.push_back(dom_post_burst(0, moved, 80, 16, 32'd1));
    held.push_back(dom_post_burst(1, moved, 83, 4, 32'd1));
    held.push_back(u_axi.read_burst(2, moved, dma_addr(81), 32, 3'd3, AXI_BURST_FIXED));
    held.push_back(u_axi.read_burst(3, moved, dma_addr(81), 2, 3'd3, AXI_BURST_INCR));
    dom_accept_and_hold(held, "bursts of domain 1");

    // Remap to domain 2 with the bursts in flight
    dom_write(RegDmaDomain, dom_dma_map(2));
    csr_expect(RegDmaDomain, dom_dma_map(2), '1, "(DMA_DOMAIN with ID 4 in domain 2)");
    dom_expect_in_flight(held, "ID 4 to domain 2");
    dom_expect_use(1, 2, 0, 0, "after the remap, posts still held");
    dom_expect_use(2, 0, 0, 0, "new domain after the remap");

    // Bursts of ID 4 accepted from now on are domain 2's, ID 5 stays in domain 1
    later.push_back(dom_post_burst(4, moved, 80, 3, 32'd1));
    later.push_back(dom_post_burst(5, moved, 84, 2, 32'd1));
    later.push_back(u_axi.read_burst(6, moved, dma_addr(81), 2, 3'd3, AXI_BURST_INCR));
    later.push_back(dom_post_burst(7, dom_id(1, 1), 80, 2, 32'd1));
    dom_release_axi();

    expect_answer(dom_source(1, 1), takes[0], ST_OK, '0, "take woken by a post accepted before the remap");
    expect_answer(dom_source(1, 2), takes[1], ST_OK, '0, "second take woken by a post accepted before the remap");
    dma_expect_b(held[0], AXI_RESP_OKAY, "posts of ID 4 to object 80 of domain 1, accepted before the remap");
    dma_expect_b(held[1], AXI_RESP_OKAY, "posts of ID 4 to object 83 of domain 1, accepted before the remap");
    for (int i = 0; i < 32; i++)
      dma_expect_r(held[2], i, AXI_RESP_OKAY, five, "read of object 81 accepted before the remap");
    dma_expect_r(held[3], 0, AXI_RESP_OKAY, five, "read of object 81 of domain 1 accepted before the remap");
    dma_expect_r(held[3], 1, AXI_RESP_SLVERR, '0, "read of object 82 of domain 2 accepted before the remap");
    dma_expect_b(later[0], AXI_RESP_SLVERR, "posts of ID 4 in domain 2 to object 80 of domain 1");
    dma_expect_b(later[1], AXI_RESP_OKAY, "posts of ID 4 in domain 2 to object 84 of domain 2");
    dma_expect_r(later[2], 0, AXI_RESP_SLVERR, '0, "read of object 81 of domain 1 by ID 4 in domain 2");
    dma_expect_r(later[2], 1, AXI_RESP_OKAY, seven, "read of object 82 of domain 2 by ID 4 in domain 2");
    dma_expect_b(later[3], AXI_RESP_OKAY, "posts of ID 5 to object 80, both in domain 1");
    dma_wait_idle();
    wait_quiet();
    for (int d = 0; d < NumDomains; d++)
      dom_expect_use(domain_t'(d), 0, 0, 0, "every pool charge returned after the wakes");
    dom_expect_violations('{0, 1, 4, 0}, "after ID 4 moved to domain 2");
    dom_expect_no_log("after ID 4 moved to domain 2");
    dom_expect_irq_status(32'h4, 32'h7, "(DOMAIN after the remapped bursts)");
    dom_expect_record(80, 1, MODE_CREDIT, 18, "object 80 after posts of both maps");
    dom_expect_record(83, 1, MODE_CREDIT, 0, "object 83 after its takes were woken");
    dom_expect_record(84, 2, MODE_CREDIT, 2, "object 84 after posts of domain 2");
    dma_check_shadow("after ID 4 moved to domain 2");

    // ID 4 back to domain 1 while bursts of domain 2 are held
    take = dom_send(OP_OBJ_TAKE, 85, 8, dom_source(2, 0));
    wait_cycles(60);
    dom_expect_open(dom_source(2, 0), take, "take on object 85");
    dom_expect_use(2, 1, 0, 0, "one take of domain 2 parked");
    held.delete();
    later.delete();
    u_axi.w_valid_pct = 0;
    u_axi.r_ready_pct = 0;
    held.push_back(dom_post_burst(0, moved, 85, 8, 32'd1));
    held.push_back(u_axi.read_burst(1, moved, dma_addr(82), 16, 3'd3, AXI_BURST_FIXED));
    dom_accept_and_hold(held, "bursts of domain 2");
    dom_write(RegDmaDomain, dom_dma_map(1));
    csr_expect(RegDmaDomain, dom_dma_map(1), '1, "(DMA_DOMAIN with ID 4 back in domain 1)");
    dom_expect_in_flight(held, "ID 4 back to domain 1");
    dom_expect_use(1, 0, 0, 0, "domain 1 after the second remap");
    dom_expect_use(2, 1, 0, 0, "domain 2 after the second remap, its post still held");

    later.push_back(dom_post_burst(2, moved, 85, 2, 32'd1));
    later.push_back(u_axi.read_burst(3, moved, dma_addr(81), 2, 3'd3, AXI_BURST_INCR));
    later.push_back(dom_post_burst(4, moved, 80, 1, 32'd1));
    dom_release_axi();

    expect_answer(dom_source(2, 0), take, ST_OK, '0, "take woken by posts of domain 2 accepted before the remap");
    dma_expect_b(held[0], AXI_RESP_OKAY, "posts of ID 4 to object 85 of domain 2, accepted before the remap");
    for (int i = 0; i < 16; i++)
      dma_expect_r(held[1], i, AXI_RESP_OKAY, seven, "read of object 82 accepted before the remap");
    dma_expect_b(later[0], AXI_RESP_SLVERR, "posts of ID 4 in domain 1 to object 85 of domain 2");
    dma_expect_r(later[1], 0, AXI_RESP_OKAY, five, "read of object 81 by ID 4 back in domain 1");
    dma_expect_r(later[1], 1, AXI_RESP_SLVERR, '0, "read of object 82 by ID 4 back in domain 1");
    dma_expect_b(later[2], AXI_RESP_OKAY, "post of ID 4 back in domain 1 to object 80");
    dma_wait_idle();
    wait_quiet();
    for (int d = 0; d < NumDomains; d++)
      dom_expect_use(domain_t'(d), 0, 0, 0, "every pool charge returned after the second remap");
    dom_expect_violations('{0, 4, 4, 0}, "after ID 4 moved back to domain 1");
    dom_expect_no_log("after ID 4 moved back to domain 1");
    dom_expect_record(80, 1, MODE_CREDIT, 19, "object 80 at the end");
    dom_expect_record(85, 2, MODE_CREDIT, 0, "object 85 after its take was woken");
    dom_expect(OP_OBJ_READ, 82, 0, dom_source(2, 3), ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 7),
               "core READ of object 82 by domain 2");
    dma_check_shadow("at the end");
    dom_check_irq("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // DR-22 with the longest bursts: 256-beat doorbell reads of domain 1 on its own object
  // against core operations and OBJ_CMD READs of domain 0
  bit dom_long_reading = 0;
  bit dom_long_scrub = 0;
  int unsigned dom_long_scrub_command_idle = 0;
  int dom_long_live = 0;
  int unsigned dom_long_most = 0;
  dma_burst dom_long_open[$];
  bit dom_long_commands = 0;
  bit dom_long_commands_done = 0;
  int unsigned dom_long_command_worst = 0;
  int unsigned dom_long_command_count = 0;

  task automatic dom_long_channel(int channel);
    axi_id_t id = dom_id(1, channel % 4);
    while (dom_long_reading) begin
      if (u_axi.outstanding[channel] < 2)
        dom_long_open.push_back(u_axi.read_burst(channel, id, dma_addr(0), 256, 3'd3, AXI_BURST_FIXED));
      @(posedge clk);
    end
    dom_long_live--;
  endtask

  // Most read bursts accepted and not finished at once
  task automatic dom_long_watch();
    int unsigned open;
    while (dom_long_reading) begin
      open = 0;
      while (dom_long_open.size() > 0 && dom_long_open[0].done) void'(dom_long_open.pop_front());
      foreach (dom_long_open[i]) if (dom_long_open[i].aw_done && !dom_long_open[i].done) open++;
      if (open > dom_long_most) dom_long_most = open;
      @(posedge clk);
    end
  endtask

  task automatic dom_long_command_loop();
    data_t state;
    while (dom_long_commands) begin
      dma_state(8 + $urandom_range(7), state);
      if (dma_cmd_wait_states > dom_long_command_worst) dom_long_command_worst = dma_cmd_wait_states;
      dom_long_command_count++;
    end
    dom_long_commands_done = 1;
  endtask

  task automatic test_dom_dr22_long_bursts();
    int unsigned core_idle = 0;
    int unsigned command_idle = 0;
    int unsigned core_alone = 0;
    int unsigned core_beside = 0;
    int unsigned beats;
    longint unsigned start;
    tag_t tag = '0;
    data_t state;
    random_home(10, 100);
    env.rsp_ready_pct = 100;
    obj_wait_init();
    obj_clear_errors();
    dom_write(RegDmaDomain, 32'h0000_5500);
    dom_config(0, 1, MODE_CREDIT, 3, 100);
    dma.know(0, MODE_CREDIT, 3, 100, '0, 1);
    for (int i = 8; i < 16; i++) dom_config(i, 0, MODE_CREDIT, 1_000_000, 32'hffff_fff0);

    // Idle engine, each kind alone. These latencies hold every fixed cycle of the request,
    // response and APB paths, so the bounds below add only the engine's own wait.
    dom_core_latency(5'd3, 32, tag, core_idle);
    for (int n = 0; n < 16; n++) begin
      dma_state(8 + n % 8, state);
      if (dma_cmd_wait_states > command_idle) command_idle = dma_cmd_wait_states;
      wait_cycles($urandom_range(3));
    end

    // With the scrub variant a scrub falls due at every tick from here on
    if (dom_long_scrub) scrub_beside_start(dom_long_scrub_command_idle);

    // Four IDs of domain 1, two 256-beat reads outstanding on each
    u_axi.b_ready_pct = 100;
    u_axi.r_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    dom_long_reading = 1;
    dom_long_live = 4;
    for (int c = 0; c < 4; c++) begin
      automatic int channel = c;
      fork
        dom_long_channel(channel);
      join_none
    end
    fork
      dom_long_watch();
    join_none
    wait_cycles(100);
    beats = u_axi.r_transfers;
    start = env.cycle;

    // Core operations alone beside the reads, then with OBJ_CMD READs beside them too
    dom_core_latency(5'd4, 150, tag, core_alone);
    dom_long_commands = 1;
    fork
      dom_long_command_loop();
    join_none
    dom_core_latency(5'd5, 150, tag, core_beside);
    dom_long_commands = 0;
    while (!dom_long_commands_done) @(posedge clk);
    beats = u_axi.r_transfers - beats;
    $display("domain 1 read %0d beats in %0d cycles with up to %0d 256-beat bursts accepted at once",
             beats, env.cycle - start, dom_long_most);
    if (dom_long_most < 2) env.error($sformatf("at most %0d read bursts were outstanding", dom_long_most));
    if (beats < (env.cycle - start) / 4)
      env.error($sformatf("only %0d doorbell read beats in %0d cycles, the engine was not kept busy",
                          beats, env.cycle - start));
    dom_long_reading = 0;
    while (dom_long_live > 0) @(posedge clk);
    dma_wait_idle();

    // Four doorbell grants of two cycles ahead of a waiting operation, nine cycles in all, or
    // nineteen when a core operation and an OBJ_CMD wait together
    $display("domain 0 core operations: idle %0d, beside the reads %0d, with OBJ_CMD too %0d cycles; OBJ_CMD READ wait states: idle %0d, beside %0d over %0d commands",
             core_idle, core_alone, core_beside, command_idle, dom_long_command_worst,
             dom_long_command_count);
    metric("dom_long_core_op_worst", real'(core_alone), "cycles", "<=",
           real'(core_idle + (dom_long_scrub ? 19 : 9)));
    metric("dom_long_core_op_worst_with_obj_cmd", real'(core_beside), "cycles", "<=",
           real'(core_idle + 19));
    metric("dom_long_obj_cmd_worst_wait_states", real'(dom_long_command_worst), "cycles", "<=",
           real'(dom_long_scrub ? dom_long_scrub_command_idle + 38 : command_idle + 19));
    if (dom_long_scrub) scrub_beside_stop("scrub beside the long reads");
    dom_expect_violations('{0, 0, 0, 0}, "after the long reads");
    dom_expect_no_log("after the long reads");
    dma_check_shadow("after the long reads");
    dom_check_use("after the long reads");
    obj_check_error_count("after the long reads");
    flush_and_check();
  endtask

  initial begin
    wait (dom_selected >= 0);
    case (dom_selected)
      0: test_dom_registers();
      1: test_dom_first_cycle();
      2: test_dom_core_errors();
      3: test_dom_doorbell_errors();
      4: test_dom_tracker_cap();
      5: test_dom_pool_cap();
      6: test_dom_monitor_cap();
      7: test_dom_cap_lowered();
      8: test_dom_remap_in_flight();
      9: test_dom_move_parked();
      10: test_dom_parity();
      11: test_dom_threshold_lines();
      12: test_dom_dr22_flood();
      13: test_dom_dr23_flush();
      14: test_dom_dr24_tracker_full();
      15: test_dom_compat();
      16: test_dom_monitor_cap_lowered();
      17: test_dom_tracker_two_domains();
      18: test_dom_remap_axi_in_flight();
      default: test_dom_dr22_long_bursts();
    endcase
    test_done = 1;
  end
