// Test sequences of tb_mon

function automatic line_t fresh_line();
  return line_t'(rand64());
endfunction

task automatic test_arm_wake();
  mon_handle_t handle;
  tag_t        tag;
  logic        ok;
  logic        hit;
  logic        got;
  status_e     status;
  line_t       line;
  int unsigned notice_step;

  for (int unsigned round = 0; round < 4; round++) begin
    // Home notice wakes an armed monitor
    line = fresh_line();
    arm_armed(1, 0, line, '0, 1'b0, handle, tag);
    idle_cycles(rand_below(8));
    home_queue.push_back(line);
    expect_answer(1, tag, ST_OK);

    // Internal notice
    line = fresh_line();
    arm_armed(2, 0, line, '0, 1'b0, handle, tag);
    idle_cycles(rand_below(8));
    notice_int(line);
    expect_answer(2, tag, ST_OK);

    // Unequal value answered at resolution, never woken
    line = fresh_line();
    arm(3, 0, line, '0, ok, handle, tag);
    expect_true(ok && !handle.overflow, "arm on an idle unit refused");
    idle_cycles(rand_below(3));
    resolve(handle, 1'b0, hit);
    expect_true(ref_state[entry_of(handle)] == REF_FREE, "unequal arm kept its monitor");
    notice_int(line);
    home_queue.push_back(line);
    idle_cycles(30);
    expect_silent(3, tag);

    // Notice while pending, reported at resolution
    line = fresh_line();
    arm(4, 0, line, '0, ok, handle, tag);
    expect_true(ok, "arm on an idle unit refused");
    if (round % 2 == 0) begin
      notice_int(line);
    end else begin
      home_queue.push_back(line);
      step();
    end
    idle_cycles(2 + rand_below(3));
    resolve(handle, 1'b1, hit);
    expect_true(hit, $sformatf("notice before the resolution of source 4 tag %0d not reported",
                               tag));
    idle_cycles(30);
    expect_silent(4, tag);

    // Notice on another line leaves an exact monitor armed
    line = fresh_line();
    arm_armed(5, 0, line, '0, 1'b0, handle, tag);
    notice_int(line ^ HashPartner);
    home_queue.push_back(line ^ line_t'(1));
    idle_cycles(30);
    expect_silent(5, tag);
    home_queue.push_back(line);
    expect_answer(5, tag, ST_OK);
  end

  // Notices from three cycles before the resolution to three after it get
  // exactly one answer, a hit or a wake
  for (int offset = -3; offset <= 3; offset++) begin
    for (int unsigned port = 0; port < 2; port++) begin
      line = fresh_line();
      arm(6, 0, line, '0, ok, handle, tag);
      expect_true(ok, "arm on an idle unit refused");
      hit         = 1'b0;
      notice_step = 4 + offset;
      for (int unsigned k = 1; k <= 8; k++) begin
        if (k == notice_step) begin
          if (port == 0) begin
            int_valid = 1'b1;
            int_line  = line;
          end else begin
            home_queue.push_back(line);
          end
        end
        if (k == 4) begin
          resolve_valid  = 1'b1;
          resolve_handle = handle;
          resolve_equal  = 1'b1;
        end
        step();
        if (k == 4) begin
          hit = last_resolve_hit;
        end
      end
      wait_answer(6, tag, 200, got, status);
      expect_true(hit != got, $sformatf("notice at offset %0d port %0d: hit %b, wake %b", offset,
                                        port, hit, got));
      if (offset <= -2) begin
        expect_true(hit, $sformatf("notice at offset %0d not reported at resolution", offset));
      end
      if (got) begin
        expect_true(status == ST_OK, $sformatf("wake at offset %0d has status %0d", offset,
                                               status));
      end
      idle_cycles(10);
      expect_true(delivered_count[key_of(6, tag)] <= 1, "wake sent twice");
    end
  end

  // Random arms, resolutions and notices on a few lines
  make_pool(6);
  num_sources = 8;
  random_phase(20_000);

  expect_true(count_hit_at_resolve != 0 && count_unequal != 0 && count_wake_ok != 0,
              "hits, unequal values or wakes never seen");
  expect_true(count_stalled_wake != 0, "no wake waited behind a stalled response");
endtask

task automatic test_timeout();
  mon_handle_t handle;
  tag_t        tag;
  logic        got;
  status_e     status;
  line_t       line;
  int unsigned resolved;
  int unsigned deadline;
  arg_t        lengths  [5] = '{1, 2, 3, 5, 17};

  // Ticks in every cycle: the wake follows the timeout-th tick
  tick_period = 1;
  foreach (lengths[i]) begin
    line = fresh_line();
    arm(1, 0, line, lengths[i], got, handle, tag);
    expect_true(got, "arm on an idle unit refused");
    idle_cycles(rand_below(3));
    resolved = cycle;
    resolve(handle, 1'b1, got);
    expect_answer(1, tag, ST_TIMEOUT);
    expect_true(appear_cycle[key_of(1, tag)] > resolved + int'(lengths[i]), $sformatf(
                "timeout %0d resolved in cycle %0d woke in cycle %0d", lengths[i], resolved,
                appear_cycle[key_of(1, tag)]));
  end

  // Ticks every third cycle
  tick_period = 3;
  for (int unsigned round = 0; round < 4; round++) begin
    line = fresh_line();
    arm_armed(2, 0, line, arg_t'(1 + rand_below(6)), 1'b0, handle, tag);
    expect_answer(2, tag, ST_TIMEOUT);
  end

  // Longest timeout, across the wrap of the tick count
  tick_period = 1;
  idle_cycles(rand_below(200));
  line = fresh_line();
  arm_armed(3, 0, line, arg_t'(255), 1'b0, handle, tag);
  resolved = cycle - 1;
  idle_cycles(240);
  expect_silent(3, tag);
  expect_answer(3, tag, ST_TIMEOUT);
  expect_true(appear_cycle[key_of(3, tag)] > resolved + 255, "timeout 255 woke early");

  // A notice before the deadline wakes with OK, and no TIMEOUT follows
  line = fresh_line();
  arm_armed(4, 0, line, arg_t'(20), 1'b0, handle, tag);
  idle_cycles(5);
  notice_int(line);
  expect_answer(4, tag, ST_OK);
  idle_cycles(40);
  expect_true(delivered_count[key_of(4, tag)] == 1, "timed monitor answered twice");

  // Notices around the deadline: exactly one answer
  for (int offset = -3; offset <= 1; offset++) begin
    line = fresh_line();
    arm(5, 0, line, arg_t'(10), got, handle, tag);
    resolved = cycle;
    resolve(handle, 1'b1, got);
    deadline = resolved + 10;
    while (cycle < deadline + offset) begin
      step();
    end
    notice_int(line);
    idle_cycles(40);
    expect_true(delivered_count[key_of(5, tag)] == 1, $sformatf(
                "notice at deadline offset %0d: %0d answers", offset,
                delivered_count[key_of(5, tag)]));
  end

  // No timeout
  line = fresh_line();
  arm_armed(6, 0, line, '0, 1'b0, handle, tag);
  idle_cycles(300);
  expect_silent(6, tag);
  notice_int(line);
  expect_answer(6, tag, ST_OK);

  // Random timeouts and tick rates
  for (int unsigned phase = 0; phase < 2; phase++) begin
    make_pool(8);
    tick_period = 1 + rand_below(3);
    p_timeout   = 60;
    max_timeout = 12;
    p_home      = 5;
    p_int       = 4;
    random_phase(10_000);
  end

  expect_true(count_wake_timeout != 0 && count_either != 0, "no TIMEOUT or no shared cause seen");
endtask

task automatic test_overflow();
  mon_handle_t handles[NumMonitors];
  tag_t        tags   [NumMonitors];
  line_t       lines  [NumMonitors];
  mon_handle_t handle;
  tag_t        tag;
  tag_t        slot_tag;
  line_t       slot_line;
  line_t       line;
  logic        ok;
  logic        hit;

  // Every exact monitor busy
  for (int unsigned i = 0; i < NumMonitors; i++) begin
    lines[i] = fresh_line();
    arm_armed(i % NumSources, 0, lines[i], '0, 1'b0, handles[i], tags[i]);
  end

  // The next arm takes its source's slot, and the busy slot refuses
  slot_line = fresh_line();
  arm_armed(NumSources - 3, 0, slot_line, '0, 1'b1, handle, slot_tag);
  expect_true(handle.index == MonSlotIdxWidth'(NumSources - 3), "overflow slot of another source");
  arm(NumSources - 3, 0, fresh_line(), '0, ok, handle, tag);
  expect_true(!ok, "arm taken while every monitor and its slot are busy");

  // Another source has a slot of its own, whose hash meets notices
  line = fresh_line();
  arm(NumSources - 2, 0, line, '0, ok, handle, tag);
  expect_true(ok && handle.overflow && handle.index == MonSlotIdxWidth'(NumSources - 2),
              "second source did not get its own slot");
  notice_int(line ^ HashPartner);
  idle_cycles(2);
  resolve(handle, 1'b1, hit);
  expect_true(hit, "notice on the slot's hash not reported at resolution");

  // A write to another line with the same hash wakes the armed slot
  home_queue.push_back(slot_line ^ HashPartner);
  expect_answer(NumSources - 3, slot_tag, ST_OK);
  idle_cycles(1);
  arm_armed(NumSources - 3, 0, fresh_line(), '0, 1'b1, handle, tag);

  // A monitor freed by a wake is taken again
  notice_int(lines[3]);
  expect_answer(3 % NumSources, tags[3], ST_OK);
  idle_cycles(2);
  arm_armed(7, 0, fresh_line(), '0, 1'b0, handle, tag);
  arm_armed(7, 0, fresh_line(), '0, 1'b1, handle, tag);
  arm(7, 0, fresh_line(), '0, ok, handle, tag);
  expect_true(!ok, "second overflow arm of source 7 taken");
  drain();

  // Many sources near a full unit
  make_pool(12);
  num_sources = NumSources;
  p_alloc     = 70;
  p_resolve   = 60;
  p_equal     = 90;
  p_home      = 4;
  p_int       = 2;
  p_timeout   = 50;
  max_timeout = 40;
  tick_period = 2;
  random_phase(20_000);

  expect_true(count_overflow != 0 && count_retry != 0 && count_filter_wake != 0,
              "overflow, RETRY or filter wakes never seen");
endtask

task automatic test_domain_cap();
  mon_handle_t handles[3];
  tag_t        tags   [3];
  line_t       lines  [3];
  mon_handle_t handle;
  mon_handle_t pending;
  tag_t        tag;
  tag_t        tag_a;
  tag_t        tag_b;
  line_t       line;
  line_t       line_a;
  line_t       line_b;
  logic        ok;
  logic        hit;
  int unsigned use_before [NumDomains];
  int unsigned doubles;

  for (int unsigned s = 0; s < NumSources; s++) begin
    src_domain[s] = domain_t'(s / 8);
  end
  set_cap(0, 4);
  set_cap(1, 2);
  set_cap(2, 0);
  set_cap(3, 40);
  idle_cycles(2);

  // Back-to-back arms of domain 1: two monitors, then the slot
  for (int unsigned i = 0; i < 3; i++) begin
    lines[i] = fresh_line();
    set_alloc(8 + i, 1, lines[i], '0);
    tags[i] = alloc.tag;
    step();
    expect_true(last_alloc_ok, $sformatf("back-to-back arm %0d of domain 1 refused", i));
    handles[i] = last_handle;
    expect_true(last_handle.overflow == (i == 2), $sformatf(
                "back-to-back arm %0d of domain 1: overflow %b", i, last_handle.overflow));
  end
  for (int unsigned i = 0; i < 3; i++) begin
    resolve(handles[i], 1'b1, hit);
  end

  // Domain 2 has no monitor at all, the others are not affected
  arm_armed(16, 2, fresh_line(), '0, 1'b1, handle, tag);
  arm_armed(0, 0, fresh_line(), '0, 1'b0, handle, tag);
  arm_armed(24, 3, fresh_line(), '0, 1'b0, handle, tag);
  expect_true(mon_use[0] == 1 && mon_use[1] == 2 && mon_use[2] == 0 && mon_use[3] == 1,
              $sformatf("use %0d %0d %0d %0d", mon_use[0], mon_use[1], mon_use[2], mon_use[3]));

  // Charge returned by a wake
  notice_int(lines[0]);
  expect_answer(8, tags[0], ST_OK);
  idle_cycles(1);
  expect_true(mon_use[1] == 1, "charge of a woken monitor not returned");
  line = fresh_line();
  arm_armed(11, 1, line, '0, 1'b0, handle, tag);

  // By a timeout
  notice_int(line);
  expect_answer(11, tag, ST_OK);
  idle_cycles(1);
  tick_period = 1;
  arm_armed(12, 1, fresh_line(), arg_t'(3), 1'b0, handle, tag);
  expect_true(mon_use[1] == 2, "domain 1 not at its cap");
  expect_answer(12, tag, ST_TIMEOUT);
  idle_cycles(1);
  expect_true(mon_use[1] == 1, "charge of a timed-out monitor not returned");
  tick_period = 0;

  // By an unequal value
  arm(13, 1, fresh_line(), '0, ok, handle, tag);
  expect_true(ok && !handle.overflow, "domain 1 below its cap got no monitor");
  resolve(handle, 1'b0, hit);
  expect_true(mon_use[1] == 1, "charge of an unequal arm not returned");
  arm_armed(14, 1, fresh_line(), '0, 1'b0, handle, tag);
  arm(15, 1, fresh_line(), '0, ok, handle, tag);
  expect_true(ok && handle.overflow, "domain 1 at its cap got an exact monitor");
  resolve(handle, 1'b0, hit);
  drain();

  // Two charges returned in one cycle: a wake picked while a resolution frees
  // another monitor, of the same domain and then of another one
  for (int unsigned variant = 0; variant < 2; variant++) begin
    doubles    = count_double_return;
    ready_mode = READY_LOW;
    line_b     = fresh_line();
    line_a     = fresh_line();
    arm_armed(1, 0, line_b, '0, 1'b0, handle, tag_b);
    arm_armed(2, 0, line_a, '0, 1'b0, handle, tag_a);
    arm((variant == 0) ? 3 : 9, domain_t'(variant), fresh_line(), '0, ok, pending, tag);
    expect_true(ok && !pending.overflow, "arm for the double return got no monitor");
    notice_int(line_b);
    idle_cycles(8);
    notice_int(line_a);
    idle_cycles(8);
    expect_true(ref_state[entry_of(handle)] == REF_WOKEN, "second wake not waiting");
    ready_mode = READY_HIGH;
    resolve(pending, 1'b0, hit);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      use_before[d] = use_prev[d];
    end
    step();
    if (variant == 0) begin
      expect_true(use_prev[0] + 2 == use_before[0], $sformatf(
                  "domain 0 use %0d -> %0d, expected two charges back", use_before[0], use_prev[0]));
    end else begin
      expect_true(use_prev[0] + 1 == use_before[0] && use_prev[1] + 1 == use_before[1],
                  $sformatf("use %0d/%0d -> %0d/%0d, expected one charge back in each",
                            use_before[0], use_before[1], use_prev[0], use_prev[1]));
    end
    expect_answer(2, tag_a, ST_OK);
    expect_answer(1, tag_b, ST_OK);
    ready_mode = READY_RANDOM;
    drain();
  end
  expect_true(count_double_return != 0, "two charges of a domain never returned in one cycle");

  // A cap of NumMonitors or more is no cap
  for (int unsigned round = 0; round < 3; round++) begin
    set_cap(3, (round == 0) ? NumMonitors : (round == 1) ? 40 : 63);
    for (int unsigned i = 0; i < NumMonitors; i++) begin
      set_alloc(24 + i % 8, 3, fresh_line(), '0);
      step();
      expect_true(last_alloc_ok && !last_handle.overflow, $sformatf(
                  "arm %0d of domain 3 with cap %0d: ok %b overflow %b", i,
                  dom_cfg.limit[3].monitor, last_alloc_ok, last_handle.overflow));
    end
    idle_cycles(1);
    arm(31, 3, fresh_line(), '0, ok, handle, tag);
    expect_true(ok && handle.overflow, "arm after every monitor was taken did not overflow");
    drain();
  end

  // Random caps, fixed while the traffic runs
  for (int unsigned phase = 0; phase < 2; phase++) begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      set_cap(d, chance(20) ? NumMonitors + rand_below(32) : rand_below(12));
    end
    make_pool(10);
    num_sources = NumSources;
    p_alloc     = 50;
    p_resolve   = 50;
    p_equal     = 80;
    p_home      = 8;
    p_int       = 5;
    p_timeout   = 30;
    max_timeout = 20;
    tick_period = 2;
    random_phase(12_000);
  end

  expect_true(count_cap_overflow != 0, "no arm sent to its slot at the cap");
  expect_true(count_use_above_cap == 0, "use above a fixed cap");
endtask

task automatic test_cap_lowered();
  mon_handle_t handles[6];
  tag_t        tags   [6];
  line_t       lines  [6];
  mon_handle_t handle;
  tag_t        tag;
  logic        ok;
  logic        hit;
  int unsigned steps;

  for (int unsigned s = 0; s < NumSources; s++) begin
    src_domain[s] = domain_t'(s / 8);
  end
  for (int unsigned d = 0; d < NumDomains; d++) begin
    set_cap(d, 8);
  end

  for (int unsigned i = 0; i < 6; i++) begin
    lines[i] = fresh_line();
    arm_armed(i, 0, lines[i], '0, 1'b0, handles[i], tags[i]);
  end
  expect_true(mon_use[0] == 6, "domain 0 does not hold six monitors");

  // Lowered below use: overflow only, and use does not rise
  set_cap(0, 3);
  arm_armed(6, 0, fresh_line(), '0, 1'b1, handle, tag);
  arm(6, 0, fresh_line(), '0, ok, handle, tag);
  expect_true(!ok, "arm of domain 0 above its cap taken with its slot busy");
  arm_armed(7, 0, fresh_line(), '0, 1'b1, handle, tag);
  arm_armed(8, 1, fresh_line(), '0, 1'b0, handle, tag);

  // Wakes bring use down to the cap, still with no new monitor
  for (int unsigned i = 0; i < 3; i++) begin
    notice_int(lines[i]);
    expect_answer(i, tags[i], ST_OK);
    idle_cycles(2);
    expect_true(mon_use[0] == 5 - i, $sformatf("domain 0 use %0d after %0d wakes", mon_use[0],
                                               i + 1));
    arm(i, 0, fresh_line(), '0, ok, handle, tag);
    expect_true(ok && handle.overflow, $sformatf("arm of domain 0 at use %0d, cap 3: overflow %b",
                                                 mon_use[0], handle.overflow));
    resolve(handle, 1'b0, hit);
  end

  // Below the cap again
  notice_int(lines[3]);
  expect_answer(3, tags[3], ST_OK);
  idle_cycles(2);
  arm_armed(3, 0, fresh_line(), '0, 1'b0, handle, tag);
  arm(4, 0, fresh_line(), '0, ok, handle, tag);
  expect_true(ok && handle.overflow, "arm of domain 0 at its cap got an exact monitor");
  resolve(handle, 1'b0, hit);

  // Lowered to zero, then raised
  set_cap(0, 0);
  arm(4, 0, fresh_line(), '0, ok, handle, tag);
  expect_true(ok && handle.overflow, "arm of domain 0 with cap 0 got an exact monitor");
  resolve(handle, 1'b0, hit);
  set_cap(0, 8);
  arm_armed(5, 0, fresh_line(), '0, 1'b0, handle, tag);
  drain();

  // Caps changed under traffic, often below use
  make_pool(10);
  num_sources = NumSources;
  p_alloc     = 50;
  p_resolve   = 50;
  p_equal     = 85;
  p_home      = 6;
  p_int       = 4;
  p_timeout   = 30;
  max_timeout = 20;
  tick_period = 2;
  traffic_on  = 1'b1;
  steps       = 0;
  while (steps < 25_000) begin
    int unsigned length;
    int unsigned domain;
    length = 50 + rand_below(250);
    idle_cycles(length);
    steps += length;
    domain = rand_below(NumDomains);
    set_cap(domain, chance(15) ? NumMonitors + rand_below(32) : rand_below(ref_use[domain] + 3));
  end
  drain();

  expect_true(count_use_above_cap != 0 && count_cap_overflow != 0,
              "use never above a lowered cap, or no arm sent to its slot at the cap");
endtask

task automatic test_reset();
  mon_handle_t handle;
  tag_t        tag;
  line_t       line;
  logic        ok;
  int unsigned source;

  make_pool(8);
  num_sources = 16;
  p_alloc     = 40;
  p_timeout   = 30;
  max_timeout = 10;
  tick_period = 2;
  for (int unsigned round = 0; round < 8; round++) begin
    traffic_on = 1'b1;
    idle_cycles(300 + rand_below(1200));
    traffic_on = 1'b0;
    apply_reset(1 + rand_below(4));

    // Allocation in the first cycle after reset
    line   = fresh_line();
    source = rand_below(NumSources);
    arm(source, 0, line, '0, ok, handle, tag);
    expect_true(ok && !handle.overflow, "arm in the first cycle after reset got no monitor");
    step();
    resolve(handle, 1'b1, ok);
    notice_int(line);
    expect_answer(source, tag, ST_OK);
  end
  drain();

  expect_true(count_resets == 8, "resets not applied");
endtask
