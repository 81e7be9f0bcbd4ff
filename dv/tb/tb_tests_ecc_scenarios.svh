// ECC scenarios: design review cases, the patrol scrub under load and random single errors

  string ecc_scen_test_names[] = '{
    "ecc_dr26_bypass",
    "ecc_dr27_scrub_flood",
    "ecc_dr28_scrub_off",
    "ecc_dr29_kept_completer",
    "ecc_dr30_domain_bits",
    "ecc_link_release_single",
    "frame_scenario_ecc",
    "ring_frame_ecc",
    "dom_partition_ecc",
    "dom_dr22_long_bursts_scrub",
    "ecc_cmd_wait_shared"
  };

  int ecc_scen_selected = -1;

  function automatic bit ecc_scen_test(string name);
    foreach (ecc_scen_test_names[i]) if (ecc_scen_test_names[i] == name) return 1;
    return 0;
  endfunction

  initial begin
    wait (selected_name.len() != 0);
    foreach (ecc_scen_test_names[i]) if (ecc_scen_test_names[i] == selected_name) ecc_scen_selected = i;
  end

  // Registers

  function automatic logic [31:0] scrub_word(bit enable, int unsigned interval);
    return {16'h0, 8'(interval), 7'h0, enable};
  endfunction

  // A codeword bit other than the ones given
  function automatic int unsigned other_code_bit(int unsigned first, int unsigned second = EccCodeBits);
    int unsigned pick;
    do pick = $urandom_range(EccCodeBits - 1); while (pick == first || pick == second);
    return pick;
  endfunction

  function automatic string inject_text(logic [31:0] value);
    if (!value[1] && !value[2]) return "check bits 0 and 1";
    if (value[1] && value[2]) return $sformatf("bits %0d and %0d", value[14:8], value[22:16]);
    return $sformatf("bit %0d", value[1] ? value[14:8] : value[22:16]);
  endfunction

  // ECC_INJECT written while the engine has nothing else to do, so the next write is index's
  task automatic inject_arm(int unsigned index, logic [31:0] value);
    csr_write(RegEccInject, value);
    env.model.ecc_arm(index, value);
  endtask

  task automatic inject_expect_disarmed(string what);
    csr_expect(RegEccInject, 32'h0, 32'h1, {"(ECC_INJECT.ARM after ", what, ")"});
  endtask

  task automatic correction_clear();
    csr_write(RegEccCount, 32'h0);
    env.model.ecc_count_cleared();
    csr_write(RegIrqStatus, 32'h8);
    env.model.ecc_status_cleared();
  endtask

  // ECC_COUNT, ECC_LAST and IRQ_STATUS.CORRECTED against the model
  task automatic correction_check(string what);
    logic [31:0] count;
    logic [31:0] last;
    logic [31:0] status;
    string text;
    csr_read(RegEccCount, count);
    csr_read(RegEccLast, last);
    csr_read(RegIrqStatus, status);
    text = env.model.ecc_mismatch(count, last, status[3]);
    if (text != "") env.error({what, ": ", text});
  endtask

  task automatic correction_expect(int unsigned count, int unsigned last, bit corrected, string what);
    csr_expect(RegEccCount, count, '1, {"(ECC_COUNT ", what, ")"});
    if (count != 0) csr_expect(RegEccLast, last, '1, {"(ECC_LAST ", what, ")"});
    csr_expect(RegIrqStatus, {28'h0, corrected, 3'h0}, 32'h8, {"(IRQ_STATUS.CORRECTED ", what, ")"});
    correction_check(what);
  endtask

  // Cycles from a request's transfer to its response
  function automatic int unsigned request_latency(source_t source, tag_t tag);
    int unsigned k = {source, tag};
    if (!dma_req_cycle.exists(k) || !dma_rsp_cycle.exists(k) || dma_rsp_cycle[k] < dma_req_cycle[k])
      return 1000;
    return dma_rsp_cycle[k] - dma_req_cycle[k];
  endfunction

  // Patrol scrub watch
  //
  // The watch polls SCRUB and counts the steps of NEXT. With every scrub taken before the
  // next one falls due, NEXT steps exactly once per period, so a count that falls behind the
  // periods elapsed shows a dropped scrub. The model is told of a scrub on the objects that
  // the test planted errors in, from before the scrub is enabled until NEXT has passed them.
  int unsigned scrub_period;
  longint unsigned scrub_enabled_at;
  longint unsigned scrub_steps;
  int unsigned scrub_first_next;
  int unsigned scrub_last_next;
  bit scrub_due_check;
  int unsigned scrub_behind_worst;
  longint unsigned scrub_pending_since;
  int unsigned scrub_wait_seen;
  int unsigned scrub_watched[$];
  int unsigned scrub_watch_handle[$];
  longint unsigned scrub_watch_step[$];
  bit scrub_watch_done[$];

  function automatic int unsigned scrub_distance(int unsigned from, int unsigned to);
    return (to + NumObjects - from) % NumObjects;
  endfunction

  // The model learns of the scrub of index as soon as the scrub may reach it
  function automatic void scrub_watch(int unsigned index);
    scrub_watched.push_back(index);
    scrub_watch_handle.push_back(env.model.ecc_scrub_start(index, env.cycle));
    scrub_watch_step.push_back(0);
    scrub_watch_done.push_back(0);
  endfunction

  task automatic scrub_enable(int unsigned tick_div, int unsigned interval, bit due_check);
    logic [31:0] value;
    csr_write(RegTickDiv, 32'(tick_div));
    csr_read(RegScrub, value);
    if (value[1]) env.error($sformatf("SCRUB reads %08h before it is enabled, PENDING set", value));
    scrub_first_next = value[23:16];
    scrub_last_next = value[23:16];
    scrub_steps = 0;
    scrub_behind_worst = 0;
    scrub_pending_since = 0;
    scrub_wait_seen = 0;
    foreach (scrub_watched[i])
      if (!scrub_watch_done[i]) scrub_watch_step[i] = scrub_distance(scrub_first_next, scrub_watched[i]) + 1;
    scrub_period = tick_div * (interval == 0 ? 1 : interval);
    scrub_due_check = due_check;
    csr_write(RegScrub, scrub_word(1, interval));
    scrub_enabled_at = env.cycle;
  endtask

  task automatic scrub_poll(output logic [31:0] value);
    longint unsigned asked = env.cycle;
    longint unsigned due;
    longint unsigned seen;
    csr_read(RegScrub, value);

    // From the first poll that saw a scrub pending to the first that saw NEXT move on, which
    // is its wait to within the time between two polls
    if (value[23:16] != scrub_last_next[7:0] && scrub_pending_since != 0) begin
      if (env.cycle - scrub_pending_since > scrub_wait_seen) scrub_wait_seen = env.cycle - scrub_pending_since;
      scrub_pending_since = 0;
    end
    if (value[1] && scrub_pending_since == 0) scrub_pending_since = env.cycle;
    scrub_steps += scrub_distance(scrub_last_next, value[23:16]);
    scrub_last_next = value[23:16];

    // A scrub falls due once per period, the first within a period of the enable. Counted up
    // to the cycle the read started, the scrubs due are never more than SCRUB shows unless
    // one was dropped.
    if (scrub_due_check) begin
      due = asked > scrub_enabled_at ? (asked - scrub_enabled_at) / scrub_period : 0;
      seen = scrub_steps + value[1];
      if (due > seen && due - seen > scrub_behind_worst) scrub_behind_worst = due - seen;
      due = (env.cycle - scrub_enabled_at) / scrub_period;
      if (seen > due + 1)
        env.error($sformatf("SCRUB.NEXT stepped %0d times in %0d cycles, more than one per %0d cycles",
                            scrub_steps, env.cycle - scrub_enabled_at, scrub_period));
    end

    foreach (scrub_watched[i])
      if (!scrub_watch_done[i] && scrub_steps >= scrub_watch_step[i]) begin
        env.model.ecc_scrub_done(scrub_watch_handle[i]);
        scrub_watch_done[i] = 1;
      end
  endtask

  // Disabled, with the pending scrub taken or dropped
  task automatic scrub_disable();
    logic [31:0] value;
    int n = 0;
    csr_write(RegScrub, scrub_word(0, 1));
    scrub_due_check = 0;
    do begin
      scrub_poll(value);
      n++;
    end while (value[1] && n < 200);
    if (value[1]) env.error($sformatf("SCRUB.PENDING still set 200 polls after the disable (%08h)", value));
    wait_cycles(20);
    scrub_poll(value);
    foreach (scrub_watched[i])
      if (!scrub_watch_done[i]) env.error($sformatf("the scrub never reached object %0d", scrub_watched[i]));
    scrub_watched.delete();
    scrub_watch_handle.delete();
    scrub_watch_step.delete();
    scrub_watch_done.delete();
  endtask

  task automatic scrub_expect_on_time(string what);
    $display("%s: SCRUB.NEXT stepped %0d times in %0d cycles at one scrub per %0d cycles, at most %0d behind, a scrub seen pending for at most %0d cycles",
             what, scrub_steps, env.cycle - scrub_enabled_at, scrub_period, scrub_behind_worst,
             scrub_wait_seen);
    if (scrub_behind_worst != 0)
      env.error($sformatf("%s: the scrub fell %0d periods behind, so scrubs were dropped", what,
                          scrub_behind_worst));
  endtask

  // DR-26: the bypassed record and the injection

  typedef struct {
    core_rsp_t post;
    core_rsp_t take;
    source_t take_source;
    tag_t take_tag;
    int unsigned post_latency;
    int unsigned take_latency;
  } bypass_pair_t;

  // POST 1 then TAKE 1 on one object, the take right behind the post or after its answer
  task automatic post_take_pair(int unsigned index, bit back_to_back, output bypass_pair_t pair);
    source_t post_source;
    tag_t post_tag;
    obj_next_key(post_source, post_tag);
    obj_next_key(pair.take_source, pair.take_tag);
    obj_send(OP_OBJ_POST, index, 32'd1, post_source, post_tag);
    if (!back_to_back) begin
      wait_answer(post_source, post_tag, pair.post);
      wait_cycles(12);
    end
    obj_send(OP_OBJ_TAKE, index, 32'd1, pair.take_source, pair.take_tag);
    if (back_to_back) wait_answer(post_source, post_tag, pair.post);
    wait_answer(pair.take_source, pair.take_tag, pair.take);
    pair.post_latency = request_latency(post_source, post_tag);
    pair.take_latency = request_latency(pair.take_source, pair.take_tag);
  endtask

  // One injection under a post and a take on a credit object at count 3. Returns the outcome
  // class it showed.
  task automatic bypass_case(int unsigned index, logic [31:0] value, bit back_to_back,
                               int unsigned base_latency, inout int unsigned corrections,
                               inout int unsigned last, output bypass_pair_t pair);
    ecc_class_e expected = ecc_inject_class(value);
    string what = $sformatf("%s on object %0d, take %s", inject_text(value), index,
                            back_to_back ? "by the bypass" : "from the SRAM");
    obj_config(index, MODE_CREDIT, 3, 10);
    obj_clear_errors();
    inject_arm(index, value);
    post_take_pair(index, back_to_back, pair);
    inject_expect_disarmed(what);
    if (pair.post.status != ST_OK || pair.post.data != 64'd3)
      env.error($sformatf("%s: POST answered %s data %0d, expected OK 3", what, pair.post.status.name(),
                          pair.post.data));
    if (expected == ECC_UNCORRECTABLE) begin
      if (pair.take.status != ST_ERROR)
        env.error($sformatf("%s: TAKE answered %s, expected ERROR", what, pair.take.status.name()));
      expect_error_log(ERR_ECC, pair.take_source, pair.take_tag, obj_addr(index), 1, what);
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, {what, ": object off"});
    end else begin
      if (pair.take.status != ST_OK || pair.take.data != 64'd4)
        env.error($sformatf("%s: TAKE answered %s data %0d, expected OK 4 with the post counted", what,
                            pair.take.status.name(), pair.take.data));
      obj_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 3), {what, ": READ"});
      obj_check_error_count(what);
    end

    // The cycle the correction costs is saved on the bypass
    if (expected == ECC_CORRECTED) begin
      corrections++;
      last = index;
    end
    if (expected != ECC_UNCORRECTABLE && back_to_back && pair.take_latency > base_latency)
      env.error($sformatf("%s: TAKE answered after %0d cycles, %0d without the injection", what,
                          pair.take_latency, base_latency));
    if (expected != ECC_UNCORRECTABLE && !back_to_back &&
        pair.take_latency != base_latency + (expected == ECC_CORRECTED ? 1 : 0))
      env.error($sformatf("%s: TAKE answered after %0d cycles, %0d without the injection", what,
                          pair.take_latency, base_latency));
    correction_expect(corrections, last, corrections != 0, what);
    if (back_to_back) env.hit($sformatf("ecc_pair_%s_bypass", expected.name()));
    else env.hit($sformatf("ecc_pair_%s_sram", expected.name()));
  endtask

  task automatic test_ecc_dr26_bypass();
    logic [31:0] cases[$];
    bypass_pair_t pair;
    bypass_pair_t bypass;
    int unsigned base_bypass;
    int unsigned base_sram;
    int unsigned corrections = 0;
    int unsigned last = 0;
    int unsigned position;
    int unsigned unused;
    obj_start();
    env.rsp_ready_pct = 100;

    // Latencies without an injection
    obj_config(20, MODE_CREDIT, 3, 10);
    post_take_pair(20, 1, pair);
    base_bypass = pair.take_latency;
    obj_config(20, MODE_CREDIT, 3, 10);
    post_take_pair(20, 0, pair);
    base_sram = pair.take_latency;
    $display("TAKE latency without injection: %0d cycles right behind the POST, %0d alone", base_bypass,
             base_sram);
    correction_expect(0, 0, 0, "before any injection");

    // The review's case: Z posts 1 to object 7 at count 3, A takes right behind it
    position = $urandom_range(EccCodeBits - 1);
    bypass_case(7, ecc_inject_value(1, position), 1, base_bypass, corrections, last, pair);
    bypass_case(7, ecc_inject_value(1, position), 0, base_sram, corrections, last, pair);

    // Every kind of mask, unused bits among them, on the bypass and from the SRAM
    unused = EccCodeBits + $urandom_range(EccWordBits - EccCodeBits - 1);
    cases.push_back(ecc_inject_value(1, $urandom_range(EccDomainLow - 1)));
    cases.push_back(ecc_inject_value(0, 0, 1, EccDomainLow + $urandom_range(1)));
    cases.push_back(ecc_inject_value(1, EccDataBits + $urandom_range(EccCheckWidth - 1)));
    cases.push_back(ecc_inject_value(1, $urandom_range(EccCodeBits - 1), 1, unused));
    cases.push_back(ecc_inject_value(1, unused, 1, EccCodeBits + (unused + 1 - EccCodeBits) % 4));
    cases.push_back(ecc_inject_value(1, unused));
    cases.push_back(ecc_inject_value(1, unused, 1, unused));
    position = $urandom_range(EccCodeBits - 1);
    cases.push_back(ecc_inject_value(1, position, 1, position));
    position = $urandom_range(EccDataBits - 1);
    cases.push_back(ecc_inject_value(1, position, 1, other_code_bit(position, EccDataBits)));
    cases.push_back(ecc_inject_value(1, $urandom_range(EccDataBits - 1), 1, EccDataBits + $urandom_range(7)));
    position = EccDataBits + $urandom_range(7);
    cases.push_back(ecc_inject_value(1, position, 1, EccDataBits + (position - EccDataBits + 1 + $urandom_range(6)) % 8));
    cases.push_back(ecc_inject_value(1, EccCodeBits - 1, 1, unused));
    cases.push_back(EccInjectArm);
    foreach (cases[i]) begin
      bypass_case(24 + i, cases[i], 1, base_bypass, corrections, last, bypass);
      bypass_case(64 + i, cases[i], 0, base_sram, corrections, last, pair);
      if (bypass.take.status != pair.take.status || bypass.take.data != pair.take.data)
        env.error($sformatf("%s: TAKE by the bypass answered %s data %0d, from the SRAM %s data %0d",
                            inject_text(cases[i]), bypass.take.status.name(), bypass.take.data,
                            pair.take.status.name(), pair.take.data));
    end
    require_cover("ecc_pair_ECC_CLEAN_bypass");
    require_cover("ecc_pair_ECC_CORRECTED_bypass");
    require_cover("ecc_pair_ECC_UNCORRECTABLE_bypass");
    wait_quiet();
    flush_and_check();
  endtask

  // DR-30: a domain bit and another bit flipped, read from the SRAM and by the bypass

  typedef struct {
    status_e first;
    status_e second;
    status_e owner;
    status_e stored;
    domain_t domain;
    int unsigned violations[NumDomains];
  } domain_flip_outcome_t;

  task automatic domain_flip_case(int unsigned index, logic [31:0] value, bit back_to_back,
                                 output domain_flip_outcome_t seen);
    domain_t stored = 2'd1 ^ ecc_inject_domain_flip(value);
    string what = $sformatf("%s on object %0d of domain 1, read %s", inject_text(value), index,
                            back_to_back ? "by the bypass" : "from the SRAM");
    source_t first_source = dom_source(1, 0);
    source_t second_source = dom_source(1, 1);
    source_t stored_source = dom_source(stored, 2);
    tag_t first_tag;
    tag_t second_tag;
    tag_t tag;
    core_rsp_t rsp;
    logic [31:0] violations_before[NumDomains];
    logic [31:0] violations_after;
    obj_state_t state;

    dom_config(index, 1, MODE_CREDIT, 3, 10);
    for (int d = 0; d < NumDomains; d++) csr_read(RegDomainViolation0 + 12'(4 * d), violations_before[d]);
    obj_clear_errors();

    // A post of domain 1 writes the flipped record, and a READ of domain 1 meets it
    inject_arm(index, value);
    first_tag = dom_send(OP_OBJ_POST, index, 1, first_source);
    if (!back_to_back) begin
      wait_answer(first_source, first_tag, rsp);
      seen.first = rsp.status;
      wait_cycles(12);
    end
    second_tag = dom_send(OP_OBJ_READ, index, 0, second_source);
    if (back_to_back) begin
      wait_answer(first_source, first_tag, rsp);
      seen.first = rsp.status;
    end
    wait_answer(second_source, second_tag, rsp);
    seen.second = rsp.status;
    inject_expect_disarmed(what);
    if (seen.first != ST_OK) env.error($sformatf("%s: POST answered %s, expected OK", what, seen.first.name()));
    if (seen.second != ST_ERROR || rsp.data != '0)
      env.error($sformatf("%s: READ answered %s data %016h, expected ERROR", what, seen.second.name(), rsp.data));
    expect_error_log(ERR_ECC, second_source, second_tag, obj_addr(index), 1, what);

    // The object is off in the domain the stored bits name
    tag = dom_send(OP_OBJ_POST, index, 1, first_source);
    wait_answer(first_source, tag, rsp);
    seen.owner = rsp.status;
    if (stored != 2'd1) begin
      tag = dom_send(OP_OBJ_POST, index, 1, stored_source);
      wait_answer(stored_source, tag, rsp);
    end
    seen.stored = rsp.status;
    if (seen.owner != ST_ERROR || seen.stored != ST_ERROR)
      env.error($sformatf("%s: POSTs after the error answered %s (domain 1) and %s (domain %0d), expected ERROR",
                          what, seen.owner.name(), seen.stored.name(), stored));
    expect_error_log(ERR_ECC, second_source, second_tag, obj_addr(index), 2, {what, ", then a post of the stored domain"});
    dom_cmd_read(index, state);
    seen.domain = state.domain;
    if (state.mode != MODE_OFF || state.domain != stored || state.count != '0 || state.limit != '0)
      env.error($sformatf("%s: OBJ_CMD READ gives %s domain %0d count %0d limit %0d, expected off in domain %0d",
                          what, state.mode.name(), state.domain, state.count, state.limit, stored));
    for (int d = 0; d < NumDomains; d++) begin
      csr_read(RegDomainViolation0 + 12'(4 * d), violations_after);
      seen.violations[d] = violations_after[15:0] - violations_before[d][15:0];
      if (seen.violations[d] != (d == 1 && stored != 2'd1 ? 1 : 0))
        env.error($sformatf("%s: DOMAIN_VIOLATION[%0d] rose by %0d", what, d, seen.violations[d]));
    end
    dom_check_violations(what);
    correction_check(what);
  endtask

  task automatic test_ecc_dr30_domain_bits();
    logic [31:0] values[$];
    domain_flip_outcome_t sram;
    domain_flip_outcome_t bypass;
    int unsigned other;
    obj_start();
    env.rsp_ready_pct = 100;
    dom_standard_map();

    // Each domain bit with a data, a check or the other domain bit
    for (int b = 0; b < 2; b++) begin
      values.push_back(ecc_inject_value(1, EccDomainLow + b, 1, $urandom_range(EccDomainLow - 1)));
      values.push_back(ecc_inject_value(1, EccDataBits + $urandom_range(7), 1, EccDomainLow + b));
    end
    values.push_back(ecc_inject_value(1, EccDomainLow, 1, EccDomainLow + 1));
    other = other_code_bit(EccDomainLow, EccDomainLow + 1);
    values.push_back(ecc_inject_value(1, EccDomainLow + 1, 1, other));

    foreach (values[i]) begin
      domain_flip_case(5, values[i], 0, sram);
      domain_flip_case(6, values[i], 1, bypass);
      if (sram.first != bypass.first || sram.second != bypass.second || sram.owner != bypass.owner ||
          sram.stored != bypass.stored || sram.domain != bypass.domain || sram.violations != bypass.violations)
        env.error($sformatf("%s: the SRAM path left object 5 in domain %0d, the bypass object 6 in domain %0d, or their answers differ",
                            inject_text(values[i]), sram.domain, bypass.domain));
      env.hit("domain_flip_case");
    end

    // A single flip of a domain bit is corrected, and no domain error follows
    dom_config(5, 1, MODE_CREDIT, 3, 10);
    correction_clear();
    inject_arm(5, ecc_inject_value(1, EccDomainLow + $urandom_range(1)));
    dom_expect(OP_OBJ_POST, 5, 1, dom_source(1, 3), ST_OK, 64'd3, "POST that writes a single domain flip");
    dom_expect(OP_OBJ_READ, 5, 0, dom_source(1, 4), ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 4),
               "READ of domain 1 over the single domain flip");
    correction_expect(1, 5, 1, "single domain flip");
    dom_check_violations("single domain flip");
    wait_quiet();
    flush_and_check();
  endtask

  // Planted errors and what the watch found of them

  int unsigned planted[$];
  bit planted_double[$];
  bit planted_found[$];
  int unsigned corrections_seen;
  int unsigned errors_seen;
  bit watch_errors;

  // The flips go into an idle record through an OBJ_CMD READ, whose write takes them
  task automatic plant_error(int unsigned index, logic [31:0] value);
    obj_state_t state;
    inject_arm(index, value);
    dom_cmd_read(index, state);
    inject_expect_disarmed($sformatf("the OBJ_CMD READ of object %0d", index));
    planted.push_back(index);
    planted_double.push_back(ecc_inject_class(value) == ECC_UNCORRECTABLE);
    planted_found.push_back(0);
  endtask

  function automatic logic [31:0] random_single_flip();
    return ecc_inject_value(1, $urandom_range(EccCodeBits - 1));
  endfunction

  function automatic logic [31:0] random_double_flip();
    int unsigned first = $urandom_range(EccCodeBits - 1);
    return ecc_inject_value(1, first, 1, other_code_bit(first));
  endfunction

  // A planted object that the scrub has reached, found once
  function automatic void scrub_found(int unsigned index, bit double, string what);
    int found = -1;
    foreach (planted[i])
      if (found < 0 && planted[i] == index && planted_double[i] == double && !planted_found[i])
        found = i;
    if (found < 0) begin
      env.error($sformatf("%s: %s object %0d, which holds no planted %s error still to find", what,
                          double ? "error log names" : "ECC_LAST names", index, double ? "double" : "single"));
      return;
    end
    planted_found[found] = 1;
    if (found < scrub_watch_step.size() && scrub_steps + 1 < scrub_watch_step[found])
      env.error($sformatf("%s: object %0d reported at NEXT step %0d, before the scrub could reach it at step %0d",
                          what, index, scrub_steps, scrub_watch_step[found]));
    env.hit(double ? "ecc_scrub_double" : "ecc_scrub_single");
  endfunction

  function automatic void planted_expect_found(string what);
    foreach (planted[i])
      if (!planted_found[i])
        env.error($sformatf("%s: the %s error planted in object %0d was never reported", what,
                            planted_double[i] ? "double" : "single", planted[i]));
  endfunction

  // Every planted object goes to the model's watch, in the order planted
  function automatic void planted_watch();
    foreach (planted[i]) scrub_watch(planted[i]);
  endfunction

  // The planted single that the scrub corrects last, from where it started
  function automatic int unsigned planted_last_single();
    int unsigned last = 0;
    bit any = 0;
    foreach (planted[i])
      if (!planted_double[i] &&
          (!any || scrub_distance(scrub_first_next, planted[i]) >= scrub_distance(scrub_first_next, last))) begin
        last = planted[i];
        any = 1;
      end
    return last;
  endfunction

  function automatic void planted_clear();
    planted.delete();
    planted_double.delete();
    planted_found.delete();
  endfunction

  // Polls the scrub, ECC_COUNT and, when asked, the error log, until NEXT has made steps steps
  task automatic scrub_watch_pass(longint unsigned steps, longint unsigned timeout, string what);
    logic [31:0] value;
    logic [31:0] count;
    logic [31:0] last;
    logic [31:0] errors;
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned start = env.cycle;
    while (scrub_steps < steps && env.cycle - start < timeout) begin
      scrub_poll(value);
      csr_read(RegEccCount, count);
      if (count[15:0] != corrections_seen) begin
        csr_read(RegEccLast, last);
        if (count[15:0] != corrections_seen + 1)
          env.error($sformatf("%s: ECC_COUNT went from %0d to %0d between two polls", what, corrections_seen,
                              count[15:0]));
        scrub_found(last, 0, what);
        corrections_seen = count[15:0];
      end
      if (watch_errors) begin
        csr_read(RegErrCount, errors);
        if (errors[15:0] != errors_seen) begin
          csr_read(RegErrInfo, info);
          csr_read(RegErrAddrLo, low);
          csr_read(RegErrAddrHi, high);
          if (errors[15:0] != errors_seen + 1 || info[0] !== 1'b1 || info[7:4] != ERR_ECC ||
              info[12:8] != '0 || info[21:16] != '0)
            env.error($sformatf("%s: ERR_COUNT %0d after %0d, ERR_INFO %08h, expected one ERR_ECC with source and tag 0",
                                what, errors[15:0], errors_seen, info));
          if ({high[7:0], low} >= obj_addr(0) && {high[7:0], low} <= obj_addr(NumObjects - 1))
            scrub_found(int'(low[ObjWindowOffsetWidth-1:3]), 1, what);
          else
            env.error($sformatf("%s: ERR_ADDR %02h%08h is no object", what, high[7:0], low));
          csr_write(RegErrInfo, 32'h1);
          errors_seen = errors[15:0];
        end
      end
    end
    if (scrub_steps < steps)
      env.error($sformatf("%s: SCRUB.NEXT made %0d of %0d steps in %0d cycles", what, scrub_steps, steps, timeout));
  endtask

  // Sixteen channels post 1 to objects 0 to 7 for as long as the flood lasts
  bit flooding = 0;
  int flood_live = 0;

  task automatic flood_channel(int channel);
    while (flooding) begin
      if (u_axi.outstanding[channel] < 4) void'(dma_post(channel, channel % 8, 32'd1));
      @(posedge clk);
    end
    flood_live--;
  endtask

  task automatic flood_start();
    u_axi.b_ready_pct = 100;
    u_axi.r_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    flooding = 1;
    flood_live = 16;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        flood_channel(channel);
      join_none
    end
  endtask

  task automatic flood_stop();
    flooding = 0;
    while (flood_live > 0) @(posedge clk);
    dma_wait_idle();
  endtask

  // Core operations on objects 8 to 15 for as long as they run, with their worst latency
  bit core_stream_running = 0;
  bit core_stream_done = 0;
  tag_t core_stream_tag = '0;
  int unsigned core_stream_worst = 0;
  int unsigned core_stream_count = 0;

  task automatic core_stream(source_t source);
    core_stream_done = 0;
    while (core_stream_running) begin
      dom_core_latency(source, 2, core_stream_tag, core_stream_worst);
      core_stream_count += 2;
    end
    core_stream_done = 1;
  endtask

  task automatic core_stream_stop();
    core_stream_running = 0;
    while (!core_stream_done) @(posedge clk);
  endtask

  // Planted objects of a pass: configured in every domain or left off
  task automatic plant_spread(int unsigned first, int unsigned step, int unsigned objects);
    for (int k = 0; k < int'(objects); k++) begin
      int unsigned index = first + step * k;
      if (k % 2 == 0) dom_config(index, domain_t'(k / 2), MODE_CREDIT, count_t'(k), 100);
      plant_error(index, random_single_flip());
    end
  endtask

  // The configured ones still hold what they were written with
  task automatic spread_expect(int unsigned first, int unsigned step, int unsigned objects, string what);
    for (int k = 0; k < int'(objects); k++) begin
      int unsigned index = first + step * k;
      if (k % 2 == 0) dom_expect_record(index, domain_t'(k / 2), MODE_CREDIT, count_t'(k), what);
      else dom_expect_record(index, 0, MODE_OFF, 0, what);
    end
  endtask

  // DR-27: every object scrubbed in time while sixteen doorbell channels saturate the engine,
  // first alone, then with a core operation waiting beside them
  task automatic test_ecc_dr27_scrub_flood();
    int unsigned idle_worst = 0;
    int unsigned beats;
    longint unsigned start;
    tag_t tag = '0;
    obj_start();
    env.rsp_ready_pct = 100;
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, '0, 32'hffff_fff0);
    for (int i = 8; i < 16; i++) obj_config(i, MODE_CREDIT, 1_000_000, 32'hffff_fff0);
    dom_core_latency(5'd3, 24, tag, idle_worst);
    correction_clear();
    corrections_seen = 0;
    watch_errors = 1;
    errors_seen = 0;
    obj_clear_errors();

    // Doorbells alone: a scrub every 16 cycles, which a bound of 9 cycles keeps free of drops
    planted_clear();
    plant_spread(20, 15, 15);
    planted_watch();
    flood_start();
    wait_cycles(100);
    beats = u_axi.w_transfers;
    start = env.cycle;
    scrub_enable(2, 8, 1);
    scrub_watch_pass(NumObjects + 8, 40 * NumObjects * 16, "scrub beside doorbells");
    beats = u_axi.w_transfers - beats;
    scrub_disable();
    scrub_expect_on_time("scrub beside doorbells");
    if (beats < (env.cycle - start) / 4)
      env.error($sformatf("only %0d doorbell beats in %0d cycles, the engine was not saturated", beats,
                          env.cycle - start));
    flood_stop();
    planted_expect_found("scrub beside doorbells");
    correction_expect(planted.size(), planted_last_single(), 1, "after the scrub beside doorbells");
    spread_expect(20, 15, 15, "after the scrub beside doorbells");
    $display("scrub beside doorbells: %0d doorbell beats in %0d cycles", beats, env.cycle - start);

    // Doorbells and core operations: a scrub every 28 cycles against a bound of 19
    planted_clear();
    plant_spread(27, 15, 15);
    planted_watch();
    corrections_seen = 15;
    flood_start();
    core_stream_running = 1;
    core_stream_worst = 0;
    fork
      core_stream(5'd4);
    join_none
    wait_cycles(100);
    beats = u_axi.w_transfers;
    start = env.cycle;
    scrub_enable(4, 7, 1);
    scrub_watch_pass(NumObjects + 8, 40 * NumObjects * 28, "scrub beside doorbells and cores");
    beats = u_axi.w_transfers - beats;
    scrub_disable();
    scrub_expect_on_time("scrub beside doorbells and cores");
    core_stream_stop();
    flood_stop();
    planted_expect_found("scrub beside doorbells and cores");
    correction_expect(30, planted_last_single(), 1, "after the scrub beside doorbells and cores");
    spread_expect(27, 15, 15, "after the scrub beside doorbells and cores");
    $display("scrub beside doorbells and cores: %0d doorbell beats and %0d core operations in %0d cycles",
             beats, core_stream_count, env.cycle - start);

    // The scrub ahead of a core operation may be one that corrects a planted error, and its
    // extra cycle is not part of the bound
    metric("ecc_dr27_core_op_worst", real'(core_stream_worst), "cycles", "<=", real'(idle_worst + 19 + 1));

    csr_write(RegTickDiv, TickDivReset);
    dom_expect_no_log("after the scrubs under the flood");
    dma_check_shadow("after the scrubs under the flood");
    obj_check_error_count("after the scrubs under the flood");
    require_cover("ecc_scrub_single", 30);
    flush_and_check();
  endtask

  // DR-28: the scrub over off objects and objects of every domain logs only its double errors

  typedef struct {
    int unsigned index;
    domain_t domain;
    obj_mode_e mode;
    count_t count;
    count_t limit;
  } scrub_object_t;

  // OBJ_CMD WRITE of any mode in any domain
  task automatic object_write(int unsigned index, domain_t d, obj_mode_e mode, count_t count, count_t limit,
                            ring_idx_t head = '0);
    int unsigned handle;
    csr_write(RegObjIndex, index);
    csr_write(RegObjMode, {22'h0, d, 5'h0, 3'(mode)});
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, '0);
    csr_write(RegObjRing, 32'(head));
    handle = env.model.obj_cmd_start(1, index, mode, count, limit, '0, env.cycle, head, d);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
  endtask

  task automatic test_ecc_dr28_scrub_off();
    scrub_object_t objects[$];
    tag_t credit_tags[$];
    tag_t doomed_tags[$];
    tag_t wait_tag;
    tag_t arrive_tag;
    obj_state_t state;
    int unsigned singles = 0;
    int unsigned last = 0;
    tag_t second_arrival;
    obj_start();
    env.rsp_ready_pct = 100;
    dom_standard_map();

    // Twenty objects in every domain and mode, the rest off after the sweep
    for (int k = 0; k < 20; k++) begin
      scrub_object_t o;
      o.index = 12 + 7 * k;
      o.domain = domain_t'(k % 4);
      o.mode = k % 5 == 4 ? MODE_RING : obj_mode_e'(1 + (k / 4) % 3);
      case (o.mode)
        MODE_CREDIT: begin
          o.count = k % 3;
          o.limit = 8;
        end
        MODE_FLAG: begin
          o.count = k % 2;
          o.limit = 0;
        end
        MODE_BARRIER: begin
          o.count = 0;
          o.limit = 3;
        end
        default: begin
          o.count = 2;
          o.limit = 5;
        end
      endcase
      objects.push_back(o);
      object_write(o.index, o.domain, o.mode, o.count, o.limit, o.mode == MODE_RING ? 16'd3 : 16'd0);
    end

    // Parked waiters: two takes on a credit object of domain 1 whose record gets a single error,
    // one on a credit object of domain 3 whose record gets a double, a flag wait and an arrival
    dom_config(200, 1, MODE_CREDIT, 0, 8);
    dom_config(205, 3, MODE_CREDIT, 0, 8);
    dom_config(210, 2, MODE_FLAG, 0, 0);
    dom_config(215, 0, MODE_BARRIER, 0, 3);
    for (int i = 0; i < 2; i++) credit_tags.push_back(dom_send(OP_OBJ_TAKE, 200, 1, dom_source(1, i)));
    doomed_tags.push_back(dom_send(OP_OBJ_TAKE, 205, 2, dom_source(3, 0)));
    wait_tag = dom_send(OP_OBJ_WAIT, 210, 0, dom_source(2, 0));
    arrive_tag = dom_send(OP_OBJ_ARRIVE, 215, 0, dom_source(0, 0));
    wait_cycles(60);

    // Singles and doubles in off records, in records of every domain and in the parked ones
    planted_clear();
    plant_error(43, random_single_flip());
    plant_error(objects[6].index, random_single_flip());
    plant_error(objects[13].index, random_single_flip());
    plant_error(200, random_single_flip());
    plant_error(100, random_double_flip());
    plant_error(objects[10].index, random_double_flip());
    plant_error(205, random_double_flip());
    plant_error(180, random_single_flip());
    plant_error(240, random_double_flip());
    foreach (planted_double[i]) if (!planted_double[i]) singles++;
    dom_check_irq("after the errors were planted");

    obj_clear_errors();
    dom_clear_violations();
    dom_write(RegIrqStatus, 32'h4);
    correction_clear();
    corrections_seen = 0;
    errors_seen = 0;
    watch_errors = 1;

    // Two passes: the first finds every planted error, the second finds nothing more
    planted_watch();
    scrub_enable(2, 4, 1);
    scrub_watch_pass(2 * NumObjects + 8, 40 * NumObjects * 8, "scrub over every domain and off objects");
    scrub_disable();
    scrub_expect_on_time("scrub over every domain and off objects");
    planted_expect_found("scrub over every domain and off objects");
    last = planted_last_single();

    // Nothing else logged, no domain error
    csr_expect(RegErrCount, 32'd4, 32'hffff, "(ERR_COUNT after the scrub passes: the four doubles)");
    dom_expect_violations('{0, 0, 0, 0}, "after the scrub passes");
    csr_expect(RegIrqStatus, 32'h0, 32'h4, "(IRQ_STATUS.DOMAIN after the scrub passes)");
    correction_expect(singles, last, 1, "after the scrub passes");
    obj_check_error_count("after the scrub passes");

    // The double on the parked take flushed it, the others still wait
    expect_answer(dom_source(3, 0), doomed_tags[0], ST_ERROR, '0, "TAKE flushed by the scrub's double error");
    foreach (credit_tags[i]) dom_expect_open(dom_source(1, i), credit_tags[i], "TAKE beside a single error");
    dom_expect_open(dom_source(2, 0), wait_tag, "flag WAIT beside the scrub");
    dom_expect_open(dom_source(0, 0), arrive_tag, "ARRIVE beside the scrub");

    // Doubles leave their objects off in the stored domain, singles leave them as they were
    foreach (planted[i]) begin
      dom_cmd_read(planted[i], state);
      if (planted_double[i] && state.mode != MODE_OFF)
        env.error($sformatf("object %0d still %s after the scrub met its double error", planted[i],
                            state.mode.name()));
    end
    foreach (objects[i]) begin
      dom_cmd_read(objects[i].index, state);
      if (objects[i].index != objects[10].index &&
          (state.mode != objects[i].mode || state.domain != objects[i].domain || state.count != objects[i].count))
        env.error($sformatf("object %0d reads %s domain %0d count %0d after the scrub, written %s domain %0d count %0d",
                            objects[i].index, state.mode.name(), state.domain, state.count,
                            objects[i].mode.name(), objects[i].domain, objects[i].count));
    end

    // The waiters of the scrubbed objects are served as before
    dom_expect(OP_OBJ_POST, 200, 2, dom_source(1, 5), ST_OK, 64'd0, "POST that wakes the two takes");
    foreach (credit_tags[i]) expect_answer(dom_source(1, i), credit_tags[i], ST_OK, '0, "TAKE woken after the scrub");
    dom_expect(OP_OBJ_SET, 210, 0, dom_source(2, 5), ST_OK, 64'd0, "SET that wakes the wait");
    expect_answer(dom_source(2, 0), wait_tag, ST_OK, '0, "WAIT woken after the scrub");
    second_arrival = dom_send(OP_OBJ_ARRIVE, 215, 0, dom_source(0, 6));
    dom_expect(OP_OBJ_ARRIVE, 215, 0, dom_source(0, 5), ST_OK, 64'd0, "ARRIVE that releases the barrier");
    expect_answer(dom_source(0, 0), arrive_tag, ST_OK, '0, "ARRIVE parked before the scrub");
    expect_answer(dom_source(0, 6), second_arrival, ST_OK, '0, "ARRIVE parked after the scrub");
    wait_quiet();
    csr_write(RegTickDiv, TickDivReset);
    dom_check_violations("at the end");
    flush_and_check();
  endtask

  // DR-29: a double error at a member that keeps its completer, found before the RELEASE by a
  // core READ, by the RELEASE itself, by the scrub and by a doorbell arrival, and at the root

  // Polls until the scrub has passed every watched object
  task automatic scrub_until_watched(string what);
    logic [31:0] value;
    bit open;
    longint unsigned start = env.cycle;
    do begin
      scrub_poll(value);
      open = 0;
      foreach (scrub_watch_done[i]) if (!scrub_watch_done[i]) open = 1;
    end while (open && env.cycle - start < 20 * NumObjects);
    scrub_disable();
  endtask

  task automatic test_ecc_dr29_kept_completer();
    cluster_id_t root = link_peer(1);
    cluster_id_t member = link_peer(2);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    epoch_t epoch = epoch_t'($urandom_range(15));
    string finders[4] = '{"core READ", "RELEASE", "scrub", "doorbell arrival"};
    link_round_t round;
    logic [31:0] value;
    source_t source;
    tag_t tag;
    dma_burst burst;
    string what;
    link_start();
    env.rsp_ready_pct = 100;

    for (int finder = 0; finder < 4; finder++) begin
      what = $sformatf("double error found by the %s at a member with a kept completer", finders[finder]);
      epoch = epoch + 1;
      value = random_double_flip();
      $display("%s: %s", what, inject_text(value));
      link_barrier(b, 3, root, mask, epoch);
      link_round_clear(round);
      link_arrivals(b, 2, 0, round, what);

      // The RELEASE finds the error in the record that the completer wrote, the others in
      // the record of a READ of the held barrier
      if (finder == 1) inject_arm(b, value);
      link_arrivals(b, 0, 1, round, what);
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'b0, {what, ": ARRIVE"});
      link_clear_errors();
      if (finder != 1) begin
        inject_arm(b, value);
        obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
                   {what, ": READ whose write takes the flips"});
      end
      inject_expect_disarmed(what);
      link_expect_open(round, {what, ": before the error is found"});

      case (finder)
        0: begin
          obj_next_key(source, tag);
          obj_send(OP_OBJ_READ, b, 0, source, tag);
          expect_answer(source, tag, ST_ERROR, '0, {what, ": READ of the record"});
        end
        1: link_send(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0));
        2: begin
          scrub_watch(b);
          scrub_enable(2, 1, 0);
          scrub_until_watched(what);
        end
        default: begin
          burst = dma_post(3, b, 32'd1);
          dma_expect_b(burst, AXI_RESP_SLVERR, {what, ": doorbell arrival on the record"});
        end
      endcase

      // Completer and parked arrivals answered ERROR once, the abort goes to the root
      link_expect_failed(round, what);
      link_expect_msg(LINK_ABORT, root, b, epoch, 1'b0, {what, ": ABORT to the root"});
      link_expect_quiet(10, what);
      if (finder == 0) expect_error_log(ERR_ECC, source, tag, obj_addr(b), 2, what);
      else expect_error_log(ERR_ECC, '0, '0, obj_addr(b), 2, what);
      // The bench counts a failed doorbell beat's log itself
      link_check_error_count(what, finder == 3);
      link_expect_state(b, link_state_word(0, '0, '0, 1), {what, ": entry after the ABORT left"});

      // The root's ABORT is ignored, and a RELEASE still in the fabric is dropped
      link_deliver(link_to_me(LINK_ABORT, root, b, epoch, 1'b0), 10);
      link_check_error_count({what, ", then the root's ABORT"}, finder == 3);
      if (finder != 1) begin
        link_drop_case(link_to_me(LINK_RELEASE, root, b, epoch, 1'b0), DROP_DISABLED,
                       {what, ", then the RELEASE"});
      end
      wait_cycles(50);
      if (answered(round.kept_source, round.kept_tag))
        env.error($sformatf("%s: the completer was answered a second time", what));
      link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, {what, ": object off"});
      correction_check(what);
      link_unconfigure(b);
      env.hit("ecc_dr29_finder");
    end

    // At the root, whose completer waits for the member's ARRIVE
    what = "double error at the root with a kept completer";
    epoch = epoch + 1;
    mask = link_bit(cluster_id) | link_bit(member);
    link_barrier(b, 2, cluster_id, mask, epoch);
    link_round_clear(round);
    link_arrivals(b, 1, 1, round, what);
    link_clear_errors();
    value = random_double_flip();
    $display("%s: %s", what, inject_text(value));
    inject_arm(b, value);
    obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
               {what, ": READ whose write takes the flips"});
    obj_next_key(source, tag);
    obj_send(OP_OBJ_READ, b, 0, source, tag);
    expect_answer(source, tag, ST_ERROR, '0, {what, ": READ of the record"});
    link_expect_failed(round, what);
    link_expect_msg(LINK_ABORT, member, b, epoch, 1'b0, {what, ": ABORT to the member"});
    expect_error_log(ERR_ECC, source, tag, obj_addr(b), 2, what);
    link_drop_case(link_to_me(LINK_ARRIVE, member, b, epoch, 1'b0), DROP_DISABLED,
                   {what, ", then the member's ARRIVE"});
    link_expect_object(b, MODE_OFF, 1'b0, 0, 0, 0, 0, {what, ": object off"});
    link_unconfigure(b);
    csr_write(RegTickDiv, TickDivReset);
    require_cover("ecc_dr29_finder", 4);
    link_finish("double errors with a kept completer");
  endtask

  // A single error before a RELEASE is corrected and the release completes as without it

  // RELEASE delivered, with the cycles from its acceptance to the first wake
  task automatic release_round(int unsigned b, cluster_id_t root, epoch_t epoch, logic generation,
                                   link_round_t round, int unsigned delay, output int unsigned latency,
                                   input string what);
    longint unsigned accepted;
    link_send(link_to_me(LINK_RELEASE, root, b, epoch, generation), delay);
    link_wait_taken(0);
    accepted = link_last_taken();
    latency = 1000;
    for (int n = 0; n < 200 && !answered(round.sources[0], round.tags[0]); n++) @(posedge clk);
    if (answered(round.sources[0], round.tags[0]))
      latency = answers[int'({round.sources[0], round.tags[0]})].cycle - 1 - accepted;
    link_expect_released(round, generation, what);
  endtask

  task automatic test_ecc_link_release_single();
    cluster_id_t root = link_peer(3);
    cluster_id_t member = link_peer(1);
    cluster_mask_t mask = link_bit(cluster_id) | link_bit(root);
    int unsigned b = $urandom_range(NumCombined - 1);
    int unsigned root_entry = (b + 1 + $urandom_range(NumCombined - 2)) % NumCombined;
    epoch_t epoch = epoch_t'($urandom_range(15));
    link_round_t round;
    int unsigned clean = 0;
    int unsigned latency;
    int unsigned worst = 0;
    int unsigned corrections = 0;
    string what;
    link_start();
    env.rsp_ready_pct = 100;
    correction_clear();
    link_barrier(b, 3, root, mask, epoch);

    for (int g = 0; g < 8; g++) begin
      int unsigned place = g < 2 ? 0 : 1 + (g % 3);
      what = $sformatf("generation %0d, %s", g,
                       place == 0 ? "no error" : place == 1 ? "single error in the completer's record" :
                       place == 2 ? "single error in a READ's record" : "single error right before the RELEASE");
      link_round_clear(round);
      link_arrivals(b, 2, 0, round, what);
      if (place == 1) inject_arm(b, random_single_flip());
      link_arrivals(b, 0, 1, round, what);
      link_expect_msg(LINK_ARRIVE, root, b, epoch, 1'(g), {what, ": ARRIVE"});
      if (place == 2) begin
        inject_arm(b, random_single_flip());
        obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g), 1, 0, 1),
                   {what, ": READ of the held barrier"});
      end

      // A READ that takes the flips, with the RELEASE close behind it, so either may come first
      if (place == 3) begin
        source_t source;
        tag_t tag;
        core_rsp_t rsp;
        inject_arm(b, random_single_flip());
        obj_next_key(source, tag);
        obj_send(OP_OBJ_READ, b, 0, source, tag);
        release_round(b, root, epoch, 1'(g), round, $urandom_range(3), latency, what);
        wait_answer(source, tag, rsp);
        if (rsp.status != ST_OK) env.error($sformatf("%s: READ answered %s", what, rsp.status.name()));
        inject_expect_disarmed(what);
      end else begin
        if (place != 0) inject_expect_disarmed(what);
        release_round(b, root, epoch, 1'(g), round, 20, latency, what);
      end
      if (place == 0 && latency > clean) clean = latency;
      if ((place == 1 || place == 2) && latency > worst) worst = latency;
      if (place != 0) corrections++;
      obj_expect(OP_OBJ_READ, b, 0, ST_OK, link_read_value(MODE_BARRIER, 1'(g + 1), 0, 0, 0),
                 {what, ": READ after the release"});
      correction_expect(corrections, b, corrections != 0, what);
    end
    link_check_error_count("single errors before the RELEASE");
    metric("ecc_release_wake_with_single_error", real'(worst), "cycles", "<=", real'(clean + 1));

    // At the root, the member's ARRIVE owes the release that meets the corrected record
    what = "single error at the root before its own release";
    mask = link_bit(cluster_id) | link_bit(member);
    link_barrier(root_entry, 2, cluster_id, mask, epoch);
    link_round_clear(round);
    link_arrivals(root_entry, 1, 1, round, what);
    inject_arm(root_entry, random_single_flip());
    obj_expect(OP_OBJ_READ, root_entry, 0, ST_OK, link_read_value(MODE_BARRIER, 1'b0, 1, 0, 1),
               {what, ": READ of the held barrier"});
    inject_expect_disarmed(what);
    link_send(link_to_me(LINK_ARRIVE, member, root_entry, epoch, 1'b0));
    link_expect_msg(LINK_RELEASE, member, root_entry, epoch, 1'b0, {what, ": RELEASE to the member"});
    link_expect_released(round, 1'b0, what);
    corrections++;
    correction_expect(corrections, root_entry, 1, what);
    link_check_error_count(what);
    link_finish("single errors before a release");
  endtask

  // Scenarios with random single errors
  //
  // While a scenario runs, single flips at random codeword positions are armed at random
  // times, each after the one before has been taken. The scenario's own checks must all pass,
  // and at the end every record is read once more, so every flip taken has been corrected
  // exactly once by then.
  bit random_flip_on = 0;
  bit random_flip_busy = 0;
  bit random_flip_armed = 0;
  int unsigned random_flip_taken = 0;
  logic [31:0] random_flip_value;

  task automatic random_flip_injector(int unsigned gap_min, int unsigned gap_max);
    logic [31:0] value;
    random_flip_busy = 1;
    while (random_flip_on) begin
      for (int unsigned n = $urandom_range(gap_max, gap_min); n > 0 && random_flip_on; n--) @(posedge clk);
      if (!random_flip_on) break;
      random_flip_value = random_single_flip();
      csr_write(RegEccInject, random_flip_value);
      random_flip_armed = 1;
      do begin
        wait_cycles(4 + $urandom_range(12));
        csr_read(RegEccInject, value);
      end while (value[0] && random_flip_on);
      if (!value[0]) random_flip_take();
    end
    random_flip_busy = 0;
  endtask

  function automatic void random_flip_take();
    random_flip_armed = 0;
    random_flip_taken++;
    env.model.ecc_arm_unknown(random_flip_value);
    env.hit("random_single_flip");
  endfunction

  task automatic random_flip_start(int unsigned gap_min, int unsigned gap_max);
    random_flip_on = 1;
    fork
      random_flip_injector(gap_min, gap_max);
    join_none
  endtask

  task automatic random_flip_stop();
    random_flip_on = 0;
    while (random_flip_busy) @(posedge clk);
  endtask

  // Every record read through OBJ_CMD READ, each correction named in ECC_LAST, and nothing
  // but the corrections of the flips taken. The caller checks ERR_COUNT as its scenario does.
  task automatic random_flip_final(string what);
    logic [31:0] value;
    logic [31:0] count;
    logic [31:0] last;
    logic [31:0] errors;
    obj_state_t state;
    int unsigned seen;
    int unsigned swept = 0;
    random_flip_stop();
    csr_read(RegEccInject, value);
    if (random_flip_armed && !value[0]) random_flip_take();
    if (value[0]) csr_write(RegEccInject, 32'h0);
    csr_read(RegEccCount, count);
    seen = count[15:0];
    for (int o = 0; o < int'(NumObjects); o++) begin
      dom_cmd_read(o, state);
      csr_read(RegEccCount, count);
      if (count[15:0] != seen) begin
        csr_read(RegEccLast, last);
        if (count[15:0] != seen + 1 || last != 32'(o))
          env.error($sformatf("%s: OBJ_CMD READ of object %0d moved ECC_COUNT from %0d to %0d with ECC_LAST %0d",
                              what, o, seen, count[15:0], last));
        seen = count[15:0];
        swept++;
      end
    end
    $display("%s: %0d single errors armed and taken, %0d of them corrected by the final reads, ECC_COUNT %0d",
             what, random_flip_taken, swept, seen);
    if (seen != random_flip_taken)
      env.error($sformatf("%s: ECC_COUNT %0d after %0d single errors were taken", what, seen, random_flip_taken));
    if (random_flip_taken < 10) env.error($sformatf("%s: only %0d single errors were taken", what, random_flip_taken));
    csr_expect(RegIrqStatus, {28'h0, random_flip_taken != 0, 3'h0}, 32'h8, {"(IRQ_STATUS.CORRECTED ", what, ")"});
    correction_check(what);
    csr_read(RegErrInfo, value);
    if (value[0] && value[7:4] == ERR_ECC)
      env.error($sformatf("%s: ERR_INFO %08h holds an ECC error", what, value));
    csr_read(RegErrCount, errors);
    $display("%s: ERR_COUNT %0d", what, errors[15:0]);
  endtask

  // The frame scenario's first run is cut by a reset once its slowest core has done frame 2
  // to 4. Flips go in during frame 0 of that run only, so that no APB access of the injector
  // meets the reset, and through the whole second run.
  int unsigned frame_refused_before;

  task automatic test_frame_scenario_ecc();
    fork
      begin
        wait (dma_live > 0);
        random_flip_start(10, 150);
        while (frame_slowest() < 1) @(posedge clk);
        random_flip_stop();
        wait (!rst_n);
        wait (dma_live == 0);
        wait (dma_live > 0);
        frame_refused_before = env.covered("frame_post_slverr");
        random_flip_taken = 0;
        random_flip_armed = 0;
        random_flip_start(10, 150);
      end
    join_none
    test_frame_scenario();
    random_flip_final("frame scenario with single errors");

    // Each refused post of the second run is one failed beat, logged once
    csr_expect(RegErrCount, env.covered("frame_post_slverr") - frame_refused_before, 32'hffff,
               "(ERR_COUNT against the refused posts of the second run)");
  endtask

  task automatic test_ring_frame_ecc();
    fork
      begin
        wait (dma_live > 0);
        random_flip_start(50, 600);
      end
    join_none
    test_ring_frame();
    random_flip_final("ring frames with single errors");
    ring_frame_check_errors();
  endtask

  task automatic test_dom_partition_ecc();
    fork
      begin
        wait (part_live > 0);
        random_flip_start(50, 600);
      end
    join_none
    test_dom_partition();
    random_flip_final("partitioned scenario with single errors");
    dom_expect_no_log("after the partitioned scenario with single errors");
    obj_check_error_count("after the partitioned scenario with single errors");
  endtask

  // Port waits with the scrub on

  // The long-burst port-wait test with a scrub due at every tick. On the idle engine the
  // OBJ_CMD wait states are measured again with the scrubs running, because an OBJ_CMD may
  // find one on the port even there.
  bit scrub_beside_on = 0;
  bit scrub_beside_polling = 0;

  // NEXT is polled often enough that it never moves a whole lap between two polls
  task automatic scrub_beside_poller();
    logic [31:0] value;
    scrub_beside_polling = 1;
    while (scrub_beside_on) begin
      scrub_poll(value);
      wait_cycles(8);
    end
    scrub_beside_polling = 0;
  endtask

  task automatic scrub_beside_start(output int unsigned command_idle);
    data_t state;
    command_idle = 0;
    scrub_enable(3, 1, 0);
    scrub_beside_on = 1;
    fork
      scrub_beside_poller();
    join_none
    for (int n = 0; n < 32; n++) begin
      dma_state(8 + n % 8, state);
      if (dma_cmd_wait_states > command_idle) command_idle = dma_cmd_wait_states;
      wait_cycles($urandom_range(5));
    end
  endtask

  task automatic scrub_beside_stop(string what);
    longint unsigned cycles = env.cycle - scrub_enabled_at;
    scrub_beside_on = 0;
    while (scrub_beside_polling) @(posedge clk);
    scrub_disable();
    $display("%s: %0d scrubs in %0d cycles", what, scrub_steps, cycles);
    if (scrub_steps < cycles / 100)
      env.error($sformatf("%s: only %0d scrubs in %0d cycles", what, scrub_steps, cycles));
    csr_write(RegTickDiv, TickDivReset);
  endtask

  task automatic test_dom_dr22_long_bursts_scrub();
    dom_long_scrub = 1;
    test_dom_dr22_long_bursts();
  endtask

  // An OBJ_CMD that waits the whole shared bound: a core operation is granted ahead of it
  // between two full streaks of doorbells

  // OBJ_CMD READ of index with one core READ of another object skew cycles after it, or
  // before it when skew is negative. Returns the OBJ_CMD's wait states. A primed command
  // follows another OBJ_CMD READ straight away, with no core operation in flight, so the
  // engine's last core or APB grant was an APB one and a core operation that arrives during
  // the first streak of doorbells goes ahead of the command.
  task automatic command_beside_core(int unsigned index, int skew, bit primed, output int unsigned waits);
    source_t source = 5'd5;
    tag_t tag;
    int unsigned handle;
    core_rsp_t rsp;
    csr_write(RegObjIndex, index);
    if (primed) begin
      handle = env.model.obj_cmd_start(0, index, MODE_OFF, '0, '0, '0, env.cycle);
      csr_write(RegObjCmd, 32'd1);
      env.model.obj_cmd_done(handle, 0, '0);
    end
    handle = env.model.obj_cmd_start(0, index, MODE_OFF, '0, '0, '0, env.cycle);
    if (skew < 0) begin
      tag = dom_send(OP_OBJ_READ, 8 + (index + 1) % 8, 0, source);
      wait_cycles(-skew);
    end
    fork
      begin
        csr_write(RegObjCmd, 32'd1);
        waits = u_apb.last_wait_states;
      end
      begin
        if (skew >= 0) begin
          wait_cycles(skew);
          tag = dom_send(OP_OBJ_READ, 8 + (index + 1) % 8, 0, source);
        end
      end
    join
    env.model.obj_cmd_done(handle, 0, '0);
    wait_answer(source, tag, rsp);
  endtask

  // Scrubs due at every cycle for the given time, NEXT polled throughout. Returns the
  // cycles per scrub.
  task automatic scrub_spacing(int unsigned cycles, output real spacing);
    logic [31:0] value;
    scrub_enable(1, 1, 0);
    scrub_beside_on = 1;
    fork
      scrub_beside_poller();
    join_none
    wait_cycles(cycles);
    scrub_beside_on = 0;
    while (scrub_beside_polling) @(posedge clk);
    scrub_poll(value);
    spacing = scrub_steps == 0 ? real'(cycles) : real'(env.cycle - scrub_enabled_at) / real'(scrub_steps);
    scrub_disable();
  endtask

  task automatic test_ecc_cmd_wait_shared();
    string names[5] = '{"an OBJ_CMD and one core operation", "an OBJ_CMD right after another and one core operation",
                        "OBJ_CMDs with core operations waiting",
                        "OBJ_CMDs with core operations and scrubs every other cycle",
                        "OBJ_CMDs with core operations and scrubs every cycle"};
    int unsigned worst[5] = '{0, 0, 0, 0, 0};
    int unsigned whole[5] = '{0, 0, 0, 0, 0};
    int unsigned primed_worst[int];
    int unsigned command_idle = 0;
    int unsigned command_scrub_idle = 0;
    int unsigned core_idle = 0;
    int unsigned waits;
    int skew;
    real scrub_idle;
    real scrub_shared;
    string text;
    tag_t tag = '0;
    data_t state;
    random_home(10, 100);
    env.rsp_ready_pct = 100;
    obj_wait_init();
    obj_clear_errors();
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, '0, 32'hffff_fff0);
    for (int i = 8; i < 16; i++) obj_config(i, MODE_CREDIT, 1_000_000, 32'hffff_fff0);

    // Idle engine, with and without scrubs
    dom_core_latency(5'd3, 24, tag, core_idle);
    for (int n = 0; n < 16; n++) begin
      dma_state(8 + n % 8, state);
      if (dma_cmd_wait_states > command_idle) command_idle = dma_cmd_wait_states;
      wait_cycles($urandom_range(3));
    end
    scrub_beside_start(command_scrub_idle);
    scrub_beside_stop("scrub on the idle engine");
    scrub_spacing(1000, scrub_idle);

    flood_start();
    wait_cycles(100);
    for (int pattern = 0; pattern < 5; pattern++) begin
      if (pattern == 2) begin
        core_stream_running = 1;
        core_stream_worst = 0;
        fork
          core_stream(5'd4);
        join_none
      end
      if (pattern >= 3) scrub_enable(5 - pattern, 1, 0);
      for (int n = 0; n < 250; n++) begin
        if (pattern == 0) begin
          command_beside_core(8 + n % 8, $urandom_range(20) - 6, 0, waits);
        end else if (pattern == 1) begin
          skew = $urandom_range(14) - 2;
          command_beside_core(8 + n % 8, skew, 1, waits);
          if (!primed_worst.exists(skew) || waits > primed_worst[skew]) primed_worst[skew] = waits;
        end else begin
          dma_state(8 + n % 8, state);
          waits = dma_cmd_wait_states;
        end
        if (waits > worst[pattern]) worst[pattern] = waits;
        if (waits == (pattern >= 3 ? command_scrub_idle : command_idle) + 19) whole[pattern]++;
        wait_cycles($urandom_range(4));
      end
      if (pattern >= 3) scrub_disable();
    end

    // Scrubs due at every cycle beside the core operations, with no OBJ_CMD on the port. Each
    // scrub is due when the one before is taken, so it is taken at most 19 cycles later than
    // on the idle engine.
    scrub_spacing(4000, scrub_shared);
    csr_write(RegTickDiv, TickDivReset);
    core_stream_stop();
    flood_stop();

    $display("OBJ_CMD wait states: idle %0d, idle with scrubs %0d", command_idle, command_scrub_idle);
    foreach (names[p])
      $display("%s: worst %0d wait states, %0d at the idle figure plus 19", names[p], worst[p], whole[p]);
    text = "";
    foreach (primed_worst[k]) text = {text, $sformatf(" %0d:%0d", k, primed_worst[k])};
    $display("worst wait states of a primed OBJ_CMD by the core operation's skew:%s", text);
    $display("cycles per scrub with scrubs always due: %.2f idle, %.2f beside doorbells and core operations",
             scrub_idle, scrub_shared);
    metric("ecc_cmd_wait_beside_core", real'(worst[0] > worst[1] ? worst[0] : worst[1]), "cycles", "<=",
           real'(command_idle + 19));
    metric("ecc_cmd_wait_cores_waiting", real'(worst[2]), "cycles", "<=", real'(command_idle + 19));
    metric("ecc_cmd_wait_with_scrubs", real'(worst[3] > worst[4] ? worst[3] : worst[4]), "cycles", "<=",
           real'(command_scrub_idle + 38));
    metric("ecc_cmd_core_op_worst", real'(core_stream_worst), "cycles", "<=", real'(core_idle + 19));
    metric("ecc_scrub_spacing_shared", scrub_shared, "cycles", "<=", $ceil(scrub_idle * 10.0) / 10.0 + 19.0);
    if (whole[1] == 0)
      env.error($sformatf("no primed OBJ_CMD waited the whole shared bound, %0d wait states", command_idle + 19));
    dom_expect_no_log("after the OBJ_CMD waits");
    dma_check_shadow("after the OBJ_CMD waits");
    obj_check_error_count("after the OBJ_CMD waits");
    flush_and_check();
  endtask

  initial begin
    wait (ecc_scen_selected >= 0);
    case (ecc_scen_selected)
      0: test_ecc_dr26_bypass();
      1: test_ecc_dr27_scrub_flood();
      2: test_ecc_dr28_scrub_off();
      3: test_ecc_dr29_kept_completer();
      4: test_ecc_dr30_domain_bits();
      5: test_ecc_link_release_single();
      6: test_frame_scenario_ecc();
      7: test_ring_frame_ecc();
      8: test_dom_partition_ecc();
      9: test_dom_dr22_long_bursts_scrub();
      default: test_ecc_cmd_wait_shared();
    endcase
    test_done = 1;
  end
