// Unit testbench of asu_mon

module tb_mon;
  import asu_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned NumEntries = NumMonitors + NumSources;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumKeys = 1 << (SourceWidth + TagWidth);
  localparam int unsigned NumPieces = (LineAddrWidth + FilterIdxWidth - 1) / FilterIdxWidth;

  // A woken monitor reaches the output register within this many cycles in
  // which the register can load, one for itself and one for every other entry
  localparam int unsigned WakeBound = NumEntries;

  // Two lines that differ in bits 0 and 10 share their filter hash
  localparam line_t HashPartner = line_t'(34'h401);

  typedef logic [NumEntries-1:0] entry_vec_t;

  localparam entry_vec_t ExactMonitors = entry_vec_t'((65'd1 << NumMonitors) - 1);

  typedef enum logic [1:0] {
    REF_FREE,
    REF_PENDING,
    REF_ARMED,
    REF_WOKEN
  } ref_state_e;

  // A wake whose notice and deadline fall within the window of the
  // specification may carry either status
  typedef enum logic [1:0] {
    WAKE_NOTICE,
    WAKE_TIMEOUT,
    WAKE_EITHER
  } wake_cause_e;

  typedef enum logic [1:0] {
    READY_RANDOM,
    READY_LOW,
    READY_HIGH
  } ready_mode_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                          tick;
  logic                          alloc_valid;
  mon_alloc_t                    alloc;
  logic                          alloc_ok;
  mon_handle_t                   alloc_handle;
  logic                          resolve_valid;
  mon_handle_t                   resolve_handle;
  logic                          resolve_equal;
  logic                          resolve_hit;
  logic                          home_valid;
  logic                          home_ready;
  home_notice_t                  home_notice;
  logic                          int_valid;
  line_t                         int_line;
  logic                          rsp_valid;
  logic                          rsp_ready;
  core_rsp_t                     rsp;
  domain_cfg_t                   dom_cfg;
  mon_cap_t     [NumDomains-1:0] mon_use;
  logic                          idle;

  asu_mon dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tick_i             (tick),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc),
      .alloc_ok_o         (alloc_ok),
      .alloc_handle_o     (alloc_handle),
      .resolve_valid_i    (resolve_valid),
      .resolve_handle_i   (resolve_handle),
      .resolve_equal_i    (resolve_equal),
      .resolve_hit_o      (resolve_hit),
      .home_notice_valid_i(home_valid),
      .home_notice_ready_o(home_ready),
      .home_notice_i      (home_notice),
      .int_notice_valid_i (int_valid),
      .int_notice_line_i  (int_line),
      .rsp_valid_o        (rsp_valid),
      .rsp_ready_i        (rsp_ready),
      .rsp_o              (rsp),
      .dom_cfg_i          (dom_cfg),
      .mon_use_o          (mon_use),
      .idle_o             (idle)
  );

  // Random numbers, xorshift64
  logic [63:0] prng_state;

  function automatic logic [63:0] rand64();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 7);
    prng_state = prng_state ^ (prng_state << 17);
    return prng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Filter index of a line, folded in FilterIdxWidth-bit pieces from bit 0 up
  function automatic filter_idx_t fold(input line_t line);
    logic [NumPieces*FilterIdxWidth-1:0] padded;
    filter_idx_t                         folded;
    padded                    = '0;
    padded[LineAddrWidth-1:0] = line;
    folded                    = '0;
    for (int unsigned piece = 0; piece < NumPieces; piece++) begin
      folded ^= padded[piece*FilterIdxWidth+:FilterIdxWidth];
    end
    return folded;
  endfunction

  // A cap above the number of monitors acts as that number
  function automatic int unsigned acting_cap(input mon_cap_t cap);
    return (int'(cap) > NumMonitors) ? NumMonitors : int'(cap);
  endfunction

  function automatic int unsigned entry_of(input mon_handle_t handle);
    return handle.overflow ? NumMonitors + int'(handle.index) : int'(handle.index);
  endfunction

  function automatic int unsigned key_of(input source_t source, input tag_t tag);
    return {source, tag};
  endfunction

  // Test state
  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;

  // Reference monitors
  ref_state_e  ref_state          [NumEntries];
  tag_t        ref_tag            [NumEntries];
  source_t     ref_source         [NumEntries];
  line_t       ref_line           [NumEntries];
  arg_t        ref_timeout        [NumEntries];
  domain_t     ref_domain         [NumEntries];
  arg_t        ref_ticks          [NumEntries];
  wake_cause_e ref_cause          [NumEntries];
  int unsigned ref_age            [NumEntries];
  logic        ref_owed           [NumEntries];
  entry_vec_t  exact_free_prev;

  // Notices as they reach the compare, one cycle after the port
  logic        seen_valid         [  NumPorts];
  line_t       seen_line          [  NumPorts];

  // Response handshake and domain use of the cycle before
  logic        rsp_hold;
  core_rsp_t   rsp_prev;
  int unsigned use_prev           [NumDomains];
  int unsigned cap_prev           [NumDomains];
  logic        charge_prev        [NumDomains];
  int unsigned ref_use            [NumDomains];

  // Answers per source and tag: a wake delivered, or the monitor freed at
  // its resolution
  logic        key_busy           [   NumKeys];
  int unsigned delivered_count    [   NumKeys];
  status_e     delivered_status   [   NumKeys];
  int unsigned appear_cycle       [   NumKeys];
  logic        answered_at_resolve[   NumKeys];
  tag_t        tag_next           [NumSources];

  // Results of the last cycle
  logic        last_alloc_ok;
  mon_handle_t last_handle;
  logic        last_resolve_hit;
  logic        home_taken;

  // Stimulus knobs
  logic        traffic_on;
  int unsigned p_alloc;
  int unsigned p_resolve;
  int unsigned p_equal;
  int unsigned p_home;
  int unsigned p_int;
  int unsigned p_timeout;
  int unsigned max_timeout;
  int unsigned num_sources;
  int unsigned tick_period;
  int unsigned tick_phase;
  ready_mode_e ready_mode;
  int unsigned ready_percent;
  int unsigned stall_percent;
  int unsigned stall_left;
  domain_t     src_domain         [NumSources];
  line_t       pool               [           $];
  line_t       home_queue         [           $];

  // Coverage tallies
  int unsigned count_exact;
  int unsigned count_overflow;
  int unsigned count_retry;
  int unsigned count_cap_overflow;
  int unsigned count_cap_retry;
  int unsigned count_hit_at_resolve;
  int unsigned count_unequal;
  int unsigned count_wake_ok;
  int unsigned count_wake_timeout;
  int unsigned count_either;
  int unsigned count_double_return;
  int unsigned count_use_above_cap;
  int unsigned count_stalled_wake;
  int unsigned count_filter_wake;
  int unsigned count_resets;

  // The checker process ends the test once MaxErrors are counted
  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(input logic condition, input string message);
    if (!condition) begin
      fail(message);
    end
  endfunction

  task automatic finish_test();
    $display("exact %0d, overflow %0d, RETRY %0d, overflow at cap %0d, RETRY at cap %0d",
             count_exact, count_overflow, count_retry, count_cap_overflow, count_cap_retry);
    $display("hit at resolution %0d, unequal %0d, wakes OK %0d, TIMEOUT %0d, either %0d",
             count_hit_at_resolve, count_unequal, count_wake_ok, count_wake_timeout,
             count_either);
    $display("filter wakes %0d, stalled wakes %0d, two returns in a cycle %0d, use above cap %0d",
             count_filter_wake, count_stalled_wake, count_double_return, count_use_above_cap);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  function automatic logic line_meets(input int unsigned entry, input line_t line);
    if (entry < NumMonitors) begin
      return line == ref_line[entry];
    end
    return fold(line) == fold(ref_line[entry]);
  endfunction

  function automatic mon_handle_t handle_of(input int unsigned entry);
    mon_handle_t handle;
    handle.overflow = entry >= NumMonitors;
    handle.index    = (entry >= NumMonitors) ? MonSlotIdxWidth'(entry - NumMonitors)
                                             : MonSlotIdxWidth'(entry);
    return handle;
  endfunction

  task automatic model_reset();
    for (int unsigned e = 0; e < NumEntries; e++) begin
      ref_state[e] = REF_FREE;
      ref_owed[e]  = 1'b0;
      ref_age[e]   = 0;
    end
    exact_free_prev = ExactMonitors;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      seen_valid[p] = 1'b0;
    end
    rsp_hold = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      use_prev[d]    = 0;
      cap_prev[d]    = 0;
      charge_prev[d] = 1'b0;
    end
    for (int unsigned k = 0; k < NumKeys; k++) begin
      key_busy[k] = 1'b0;
    end
    home_queue.delete();
  endtask

  // Reference step of one cycle, after the inputs have settled. It checks
  // the outputs of the cycle and moves the reference to the next one.
  task automatic model_cycle();
    logic                           new_rsp;
    logic                           load_open;
    logic                           alloc_take;
    int unsigned                    alloc_entry;
    int unsigned                    resolve_entry;
    entry_vec_t                     live;
    entry_vec_t                     meet;
    entry_vec_t                     port_now;
    entry_vec_t                     rsp_hit;
    entry_vec_t                     free_now;
    entry_vec_t                     expire;
    int unsigned                    cap_now   [NumDomains];
    logic                           exact_room;
    int unsigned                    hits;
    int unsigned                    key;
    logic        [NumDomains-1:0]   charge_now;

    new_rsp    = rsp_valid && !rsp_hold;
    load_open  = !rsp_valid || rsp_ready;
    home_taken = home_valid && home_ready;
    alloc_take = alloc_valid && alloc_ok;
    alloc_entry = entry_of(alloc_handle);

    // Output register holds until its handshake
    if (rsp_hold && !(rsp_valid && (rsp == rsp_prev))) begin
      fail($sformatf("response changed while stalled: %0d/%0d -> valid %b %0d/%0d", rsp_prev.source,
                     rsp_prev.tag, rsp_valid, rsp.source, rsp.tag));
    end

    for (int unsigned e = 0; e < NumEntries; e++) begin
      live[e]     = (ref_state[e] == REF_PENDING) || (ref_state[e] == REF_ARMED);
      rsp_hit[e]  = new_rsp && (ref_state[e] == REF_WOKEN) && (ref_tag[e] == rsp.tag)
                    && (ref_source[e] == rsp.source);
      free_now[e] = (ref_state[e] == REF_FREE) || rsp_hit[e];
      expire[e]   = tick && (ref_timeout[e] != '0) && (ref_ticks[e] == arg_t'(1));
      meet[e]     = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (seen_valid[p] && live[e] && line_meets(e, seen_line[p])) begin
          meet[e] = 1'b1;
        end
      end
      port_now[e] = (home_taken && line_meets(e, home_notice.line))
                    || (int_valid && line_meets(e, int_line));
    end

    // A new response answers exactly one woken monitor
    if (new_rsp) begin
      hits = 0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        hits += int'(rsp_hit[e]);
      end
      if (hits != 1) begin
        fail($sformatf("response source %0d tag %0d status %0d answers %0d woken monitors",
                       rsp.source, rsp.tag, rsp.status, hits));
      end
      if (rsp.data != '0) begin
        fail($sformatf("wake of source %0d tag %0d carries data %h", rsp.source, rsp.tag,
                       rsp.data));
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (rsp_hit[e]) begin
          appear_cycle[key_of(rsp.source, rsp.tag)] = cycle;
          case (ref_cause[e])
            WAKE_NOTICE: begin
              expect_true(rsp.status == ST_OK, $sformatf(
                          "wake of entry %0d (source %0d tag %0d) by a notice has status %0d",
                          e, rsp.source, rsp.tag, rsp.status));
            end
            WAKE_TIMEOUT: begin
              expect_true(rsp.status == ST_TIMEOUT, $sformatf(
                          "wake of entry %0d (source %0d tag %0d) at its deadline has status %0d",
                          e, rsp.source, rsp.tag, rsp.status));
            end
            default: begin
              expect_true(rsp.status inside {ST_OK, ST_TIMEOUT}, $sformatf(
                          "wake of entry %0d has status %0d", e, rsp.status));
              count_either++;
            end
          endcase
          if (rsp.status == ST_OK) begin
            count_wake_ok++;
          end else begin
            count_wake_timeout++;
          end
          if (e >= NumMonitors) begin
            count_filter_wake++;
          end
        end
      end
    end

    // Use per domain against the reference
    charge_now = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      ref_use[d] = 0;
      for (int unsigned e = 0; e < NumMonitors; e++) begin
        ref_use[d] += int'(!free_now[e] && (ref_domain[e] == domain_t'(d)));
      end
      cap_now[d] = acting_cap(dom_cfg.limit[d].monitor);
      if (int'(mon_use[d]) != ref_use[d]) begin
        fail($sformatf("mon_use_o[%0d] is %0d, domain holds %0d exact monitors", d, mon_use[d],
                       ref_use[d]));
      end
      if ((int'(mon_use[d]) > use_prev[d]) && (int'(mon_use[d]) > cap_prev[d])) begin
        fail($sformatf("use of domain %0d rose from %0d to %0d past cap %0d", d, use_prev[d],
                       mon_use[d], cap_prev[d]));
      end
      if (charge_prev[d] && (int'(mon_use[d]) > cap_prev[d])) begin
        fail($sformatf("charge left domain %0d at %0d above cap %0d", d, mon_use[d], cap_prev[d]));
      end
      if (use_prev[d] >= ref_use[d] + 2) begin
        count_double_return++;
      end
      if (ref_use[d] > cap_now[d]) begin
        count_use_above_cap++;
      end
    end

    // Allocation: a free exact monitor while one was free in the cycle before
    // and the domain is below its cap, else the source's overflow slot
    if (alloc_valid) begin
      exact_room = (|(exact_free_prev & ExactMonitors)) && (ref_use[alloc.domain] < cap_now[alloc.domain]);
      if (alloc_ok !== (exact_room || free_now[NumMonitors+alloc.source])) begin
        fail($sformatf("arm of source %0d domain %0d: alloc_ok %b, expected %b (exact room %b, slot free %b)",
                       alloc.source, alloc.domain, alloc_ok, !alloc_ok, exact_room,
                       free_now[NumMonitors+alloc.source]));
      end
      if (alloc_ok) begin
        if (exact_room) begin
          if (alloc_handle.overflow || (alloc_handle.index >= NumMonitors)) begin
            fail($sformatf("arm of source %0d got handle %0d/%0d while an exact monitor was free",
                           alloc.source, alloc_handle.overflow, alloc_handle.index));
          end
        end else if (!alloc_handle.overflow || (alloc_handle.index != MonSlotIdxWidth'(alloc.source))) begin
          fail($sformatf("arm of source %0d got handle %0d/%0d instead of its overflow slot",
                         alloc.source, alloc_handle.overflow, alloc_handle.index));
        end
        if (alloc_entry < NumEntries && !free_now[alloc_entry]) begin
          fail($sformatf("arm of source %0d got busy entry %0d", alloc.source, alloc_entry));
        end
      end
      if (|(exact_free_prev & ExactMonitors) && !exact_room) begin
        if (alloc_ok) begin
          count_cap_overflow++;
        end else begin
          count_cap_retry++;
        end
      end
      if (!alloc_ok) begin
        count_retry++;
      end else if (alloc_handle.overflow) begin
        count_overflow++;
      end else begin
        count_exact++;
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      charge_now[d] = alloc_take && !alloc_handle.overflow && (alloc.domain == domain_t'(d));
    end

    // Resolution: a hit is reported exactly for a monitor met before
    resolve_entry = entry_of(resolve_handle);
    if (resolve_valid) begin
      if (ref_state[resolve_entry] != REF_PENDING) begin
        fail($sformatf("bench resolved entry %0d, which is not pending", resolve_entry));
      end
      if (resolve_equal && (resolve_hit !== ref_owed[resolve_entry])) begin
        fail($sformatf("resolution of entry %0d (source %0d tag %0d): hit %b, expected %b",
                       resolve_entry, ref_source[resolve_entry], ref_tag[resolve_entry],
                       resolve_hit, ref_owed[resolve_entry]));
      end
    end

    // Next state
    exact_free_prev = free_now & ExactMonitors;
    if (alloc_take && alloc_entry < NumEntries) begin
      exact_free_prev[alloc_entry] = 1'b0;
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      logic owed_next;
      owed_next = ref_owed[e] || meet[e];
      case (ref_state[e])
        REF_PENDING: begin
          if (resolve_valid && (resolve_entry == e)) begin
            if (!resolve_equal || ref_owed[e] || resolve_hit) begin
              ref_state[e] = REF_FREE;
              key = key_of(ref_source[e], ref_tag[e]);
              key_busy[key] = 1'b0;
              answered_at_resolve[key] = 1'b1;
              if (resolve_equal) begin
                count_hit_at_resolve++;
              end else begin
                count_unequal++;
              end
            end else begin
              ref_state[e] = REF_ARMED;
              ref_ticks[e] = ref_timeout[e];
            end
          end
        end
        REF_ARMED: begin
          if (ref_owed[e] || expire[e]) begin
            ref_state[e] = REF_WOKEN;
            ref_age[e]   = 0;
            if (!expire[e]) begin
              ref_cause[e] = WAKE_NOTICE;
            end else if (!ref_owed[e] && !meet[e] && !port_now[e]) begin
              ref_cause[e] = WAKE_TIMEOUT;
            end else begin
              ref_cause[e] = WAKE_EITHER;
            end
          end else if (tick) begin
            ref_ticks[e] = ref_ticks[e] - 1'b1;
          end
        end
        REF_WOKEN: begin
          if (rsp_hit[e]) begin
            ref_state[e] = REF_FREE;
          end else begin
            if (rsp_valid && !rsp_ready) begin
              count_stalled_wake++;
            end
            if (load_open) begin
              ref_age[e]++;
            end
            if (ref_age[e] == WakeBound + 1) begin
              fail($sformatf("woken entry %0d (source %0d tag %0d) not sent within %0d cycles",
                             e, ref_source[e], ref_tag[e], WakeBound));
            end
          end
        end
        default: ;
      endcase
      ref_owed[e] = owed_next;

      if (alloc_take && (alloc_entry == e)) begin
        ref_state[e]   = REF_PENDING;
        ref_owed[e]    = 1'b0;
        ref_tag[e]     = alloc.tag;
        ref_source[e]  = alloc.source;
        ref_line[e]    = alloc.line;
        ref_timeout[e] = alloc.timeout;
        ref_domain[e]  = alloc.domain;
        key            = key_of(alloc.source, alloc.tag);
        key_busy[key]            = 1'b1;
        delivered_count[key]     = 0;
        answered_at_resolve[key] = 1'b0;
      end
    end

    // Handshake
    if (rsp_valid && rsp_ready) begin
      key = key_of(rsp.source, rsp.tag);
      delivered_count[key]++;
      delivered_status[key] = rsp.status;
      key_busy[key] = 1'b0;
    end

    seen_valid[0] = home_taken;
    seen_line[0]  = home_notice.line;
    seen_valid[1] = int_valid;
    seen_line[1]  = int_line;
    rsp_hold      = rsp_valid && !rsp_ready;
    rsp_prev      = rsp;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      use_prev[d]    = int'(mon_use[d]);
      cap_prev[d]    = cap_now[d];
      charge_prev[d] = charge_now[d];
    end
  endtask

  // Stimulus
  function automatic tag_t next_tag(input source_t source);
    for (int unsigned i = 0; i < (1 << TagWidth); i++) begin
      tag_t tag;
      tag = tag_next[source];
      tag_next[source] = tag_next[source] + 1'b1;
      if (!key_busy[key_of(source, tag)]) begin
        return tag;
      end
    end
    $fatal(1, "no free tag for source %0d", source);
    return '0;
  endfunction

  // Notices now and then go to a line that no arm uses
  function automatic line_t pick_line(input logic stray);
    if (stray && chance(3)) begin
      return line_t'(rand64());
    end
    return pool[rand_below(pool.size())];
  endfunction

  task automatic make_pool(input int unsigned bases);
    pool.delete();
    for (int unsigned i = 0; i < bases; i++) begin
      line_t base;
      base = line_t'(rand64());
      pool.push_back(base);
      if (i % 2 == 0) begin
        pool.push_back(base ^ HashPartner);
      end
    end
  endtask

  task automatic set_alloc(input int unsigned source, input domain_t domain, input line_t line,
                           input arg_t timeout);
    alloc_valid    = 1'b1;
    alloc.source   = source_t'(source);
    alloc.domain   = domain;
    alloc.line     = line;
    alloc.timeout  = timeout;
    alloc.tag      = next_tag(source_t'(source));
  endtask

  task automatic drive_traffic();
    int unsigned pending[$];
    int unsigned source;

    if (!alloc_valid && chance(p_alloc)) begin
      source = rand_below(num_sources);
      set_alloc(source, src_domain[source], pick_line(1'b0),
                chance(p_timeout) ? arg_t'(1 + rand_below(max_timeout)) : '0);
    end
    if (!resolve_valid && chance(p_resolve)) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (ref_state[e] == REF_PENDING) begin
          pending.push_back(e);
        end
      end
      if (pending.size() != 0) begin
        resolve_valid  = 1'b1;
        resolve_handle = handle_of(pending[rand_below(pending.size())]);
        resolve_equal  = chance(p_equal);
      end
    end
    if (!home_valid && home_queue.size() == 0 && chance(p_home)) begin
      home_queue.push_back(pick_line(1'b1));
    end
    if (!int_valid && chance(p_int)) begin
      int_valid = 1'b1;
      int_line  = pick_line(1'b1);
    end
  endtask

  task automatic drive_ready();
    case (ready_mode)
      READY_LOW:  rsp_ready = 1'b0;
      READY_HIGH: rsp_ready = 1'b1;
      default: begin
        if (stall_left != 0) begin
          stall_left--;
          rsp_ready = 1'b0;
        end else if (chance(stall_percent)) begin
          stall_left = rand_below(40);
          rsp_ready  = 1'b0;
        end else begin
          rsp_ready = chance(ready_percent);
        end
      end
    endcase
  endtask

  task automatic drive_tick();
    if (tick_period == 0) begin
      tick = 1'b0;
    end else begin
      tick = (tick_phase == 0);
      tick_phase = (tick_phase + 1 >= tick_period) ? 0 : tick_phase + 1;
    end
  endtask

  // One clock cycle with the inputs set so far. The checker process drives
  // the rest and runs the reference 1 and 2 time units after the falling
  // edge, so the tests hand their inputs over at the edge itself.
  task automatic step();
    #3;
    last_alloc_ok    = alloc_ok;
    last_handle      = alloc_handle;
    last_resolve_hit = resolve_hit;
    @(negedge clk);
    alloc_valid   = 1'b0;
    resolve_valid = 1'b0;
    int_valid     = 1'b0;
    if (home_taken) begin
      home_valid = 1'b0;
    end
  endtask

  // Checker process
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        fail("watchdog expired");
        finish_test();
      end
      #1;
      home_taken = 1'b0;
      if (rst_n) begin
        if (traffic_on) begin
          drive_traffic();
        end
        if (!home_valid && home_queue.size() != 0) begin
          home_valid       = 1'b1;
          home_notice.line = home_queue.pop_front();
        end
        drive_tick();
        drive_ready();
        #1;
        model_cycle();
      end
      if (errors >= MaxErrors) begin
        finish_test();
      end
    end
  end

  task automatic idle_cycles(input int unsigned count);
    repeat (count) begin
      step();
    end
  endtask

  // Directed operations, one cycle each
  task automatic arm(input int unsigned source, input domain_t domain, input line_t line,
                     input arg_t timeout, output logic ok, output mon_handle_t handle,
                     output tag_t tag);
    set_alloc(source, domain, line, timeout);
    tag = alloc.tag;
    step();
    ok     = last_alloc_ok;
    handle = last_handle;
  endtask

  task automatic resolve(input mon_handle_t handle, input logic equal, output logic hit);
    resolve_valid  = 1'b1;
    resolve_handle = handle;
    resolve_equal  = equal;
    step();
    hit = last_resolve_hit;
  endtask

  task automatic notice_int(input line_t line);
    int_valid = 1'b1;
    int_line  = line;
    step();
  endtask

  // Arm and resolve equal in the next cycle, expecting an armed monitor
  task automatic arm_armed(input int unsigned source, input domain_t domain, input line_t line,
                           input arg_t timeout, input logic want_overflow,
                           output mon_handle_t handle, output tag_t tag);
    logic ok;
    logic hit;
    arm(source, domain, line, timeout, ok, handle, tag);
    expect_true(ok, $sformatf("arm of source %0d refused", source));
    expect_true(handle.overflow == want_overflow, $sformatf(
                "arm of source %0d domain %0d: overflow %b, expected %b", source, domain,
                handle.overflow, want_overflow));
    resolve(handle, 1'b1, hit);
    expect_true(!hit, $sformatf("arm of source %0d hit without a notice", source));
  endtask

  task automatic wait_answer(input int unsigned source, input tag_t tag, input int unsigned limit,
                             output logic got, output status_e status);
    int unsigned key;
    key = key_of(source_t'(source), tag);
    got = 1'b0;
    for (int unsigned i = 0; i < limit; i++) begin
      if (delivered_count[key] != 0) begin
        break;
      end
      step();
    end
    got    = delivered_count[key] != 0;
    status = delivered_status[key];
  endtask

  task automatic expect_answer(input int unsigned source, input tag_t tag, input status_e want);
    logic    got;
    status_e status;
    wait_answer(source, tag, 400, got, status);
    expect_true(got, $sformatf("no wake for source %0d tag %0d", source, tag));
    if (got) begin
      expect_true(status == want, $sformatf("wake for source %0d tag %0d has status %0d, expected %0d",
                                            source, tag, status, want));
    end
  endtask

  task automatic expect_silent(input int unsigned source, input tag_t tag);
    expect_true(delivered_count[key_of(source_t'(source), tag)] == 0, $sformatf(
                "source %0d tag %0d was woken", source, tag));
  endtask

  task automatic set_cap(input int unsigned domain, input int unsigned cap);
    dom_cfg.limit[domain].monitor = mon_cap_t'(cap);
  endtask

  // Every monitor answered: pending ones resolved unequal, armed ones noticed
  task automatic drain();
    traffic_on = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      logic hit;
      if (ref_state[e] == REF_PENDING) begin
        resolve(handle_of(e), 1'b0, hit);
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (ref_state[e] == REF_ARMED) begin
        notice_int(ref_line[e]);
      end
    end
    ready_mode = READY_RANDOM;
    idle_cycles(8 * WakeBound);
    ready_mode = READY_HIGH;
    idle_cycles(2 * WakeBound);
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (ref_state[e] != REF_FREE) begin
        fail($sformatf("entry %0d (source %0d tag %0d) still busy after the drain", e,
                       ref_source[e], ref_tag[e]));
      end
    end
    expect_true(!rsp_valid, "response left over after the drain");
    ready_mode = READY_RANDOM;
  endtask

  task automatic random_phase(input int unsigned cycles);
    traffic_on = 1'b1;
    idle_cycles(cycles);
    drain();
  endtask

  // Reset in mid-traffic. The arms and notices in flight are lost with it.
  task automatic apply_reset(input int unsigned cycles);
    rst_n       = 1'b0;
    alloc_valid = 1'b0;
    resolve_valid = 1'b0;
    int_valid   = 1'b0;
    home_valid  = 1'b0;
    model_reset();
    count_resets++;
    repeat (cycles) begin
      #1;
      expect_true(!rsp_valid, "rsp_valid_o high in reset");
      for (int unsigned d = 0; d < NumDomains; d++) begin
        expect_true(mon_use[d] == '0, $sformatf("mon_use_o[%0d] is %0d in reset", d, mon_use[d]));
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  `include "tb_mon_tests.svh"

  // Main
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "mon_arm_wake";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    prng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    $display("test %s seed %0d", test_name, seed);

    cycle         = 0;
    errors        = 0;
    tick          = 1'b0;
    alloc_valid   = 1'b0;
    alloc         = '0;
    resolve_valid = 1'b0;
    resolve_handle = '0;
    resolve_equal = 1'b0;
    home_valid    = 1'b0;
    home_notice   = '0;
    int_valid     = 1'b0;
    int_line      = '0;
    rsp_ready     = 1'b0;
    traffic_on    = 1'b0;
    p_alloc       = 30;
    p_resolve     = 40;
    p_equal       = 70;
    p_home        = 15;
    p_int         = 10;
    p_timeout     = 0;
    max_timeout   = 8;
    num_sources   = 8;
    tick_period   = 0;
    tick_phase    = 0;
    ready_mode    = READY_RANDOM;
    ready_percent = 70;
    stall_percent = 3;
    stall_left    = 0;
    count_exact   = 0;
    count_overflow = 0;
    count_retry   = 0;
    count_cap_overflow = 0;
    count_cap_retry = 0;
    count_hit_at_resolve = 0;
    count_unequal = 0;
    count_wake_ok = 0;
    count_wake_timeout = 0;
    count_either  = 0;
    count_double_return = 0;
    count_use_above_cap = 0;
    count_stalled_wake = 0;
    count_filter_wake = 0;
    count_resets  = 0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      tag_next[s]   = tag_t'(rand64());
      src_domain[s] = '0;
    end
    for (int unsigned k = 0; k < NumKeys; k++) begin
      delivered_count[k]     = 0;
      delivered_status[k]    = ST_OK;
      appear_cycle[k]        = 0;
      answered_at_resolve[k] = 1'b0;
    end
    dom_cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_cfg.limit[d].pool    = pool_cap_t'(PoolCapReset);
      dom_cfg.limit[d].monitor = mon_cap_t'(MonCapReset);
      dom_cfg.limit[d].tracker = trk_cap_t'(TrkCapReset);
    end
    model_reset();
    make_pool(6);

    // The example of the specification
    if (fold(line_t'(34'h12345)) != filter_idx_t'(10'h30D) || fold(line_t'(34'h0030D)) != filter_idx_t'(10'h30D)) begin
      fail("bench hash does not fold the example lines to 0x30D");
    end

    repeat (3) begin
      @(negedge clk);
    end
    rst_n = 1'b1;

    case (test_name)
      "mon_arm_wake":    test_arm_wake();
      "mon_timeout":     test_timeout();
      "mon_overflow":    test_overflow();
      "mon_domain_cap":  test_domain_cap();
      "mon_cap_lowered": test_cap_lowered();
      "mon_reset":       test_reset();
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule
