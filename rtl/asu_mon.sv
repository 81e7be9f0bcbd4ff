// Monitor unit. We give each arm at the head of its chain a free exact
// monitor, or its source's overflow slot when every monitor is busy or the
// arm's domain holds its cap of monitors, and the ALU later resolves it into
// armed or answered. A notice on the line marks a pending monitor hit and wakes
// an armed one. Wakes and timeouts leave one per cycle through an output
// register.

`include "asu_assert.svh"

module asu_mon
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic tick_i,

    // Allocation at the head of an arm's chain
    input  logic        alloc_valid_i,
    input  mon_alloc_t  alloc_i,
    output logic        alloc_ok_o,
    output mon_handle_t alloc_handle_o,

    // Resolution after the arm's compare
    input  logic        resolve_valid_i,
    input  mon_handle_t resolve_handle_i,
    input  logic        resolve_equal_i,
    output logic        resolve_hit_o,

    // Write notices
    input  logic         home_notice_valid_i,
    output logic         home_notice_ready_o,
    input  home_notice_t home_notice_i,
    input  logic         int_notice_valid_i,
    input  line_t        int_notice_line_i,

    // Wakes
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output core_rsp_t rsp_o,

    // Software domains
    input  domain_cfg_t                  dom_cfg_i,
    output mon_cap_t    [NumDomains-1:0] mon_use_o,

    output logic idle_o
);

  // Exact monitors come first, then one overflow slot per source
  localparam int unsigned NumEntries = NumMonitors + NumSources;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortHome = 0;
  localparam int unsigned PortInternal = 1;

  typedef logic [NumEntries-1:0] entry_mask_t;

  typedef enum logic [2:0] {
    MON_FREE         = 3'd0,
    MON_PENDING      = 3'd1,
    MON_HIT          = 3'd2,
    MON_ARMED        = 3'd3,
    MON_ARMED_TIMED  = 3'd4,
    MON_WAKE_OK      = 3'd5,
    MON_WAKE_TIMEOUT = 3'd6
  } mon_state_e;

  typedef struct packed {
    logic    timeout;
    source_t source;
    tag_t    tag;
  } wake_t;

  // Lines fold into the filter index by XOR of consecutive 10-bit pieces, so
  // up to 1,024 neighbouring lines never share a bit.
  function automatic filter_idx_t line_hash(line_t line);
    filter_idx_t hash;
    hash = '0;
    for (int unsigned bit_index = 0; bit_index < LineAddrWidth; bit_index++) begin
      hash[bit_index%FilterIdxWidth] ^= line[bit_index];
    end
    return hash;
  endfunction

  // Entry state
  mon_state_e  [ NumEntries-1:0] state_q;
  mon_state_e  [ NumEntries-1:0] state_d;
  tag_t        [ NumEntries-1:0] tag_q;
  arg_t        [ NumEntries-1:0] timeout_q;
  line_t       [NumMonitors-1:0] line_q;
  source_t     [NumMonitors-1:0] source_q;
  filter_idx_t [ NumSources-1:0] hash_q;
  entry_mask_t                   free;
  entry_mask_t                   live;
  entry_mask_t                   pending;
  entry_mask_t                   hit;
  entry_mask_t                   armed;
  entry_mask_t                   timed;
  entry_mask_t                   waking;

  // Allocation
  logic                          exact_free_q;
  mon_idx_t                      exact_index_q;
  logic        [NumMonitors-1:0] exact_open;
  logic        [NumMonitors-1:0] exact_first;
  mon_idx_t                      exact_index_d;
  logic        [ NumSources-1:0] overflow_open;
  logic                          overflow_free;
  logic                          allocate_exact;
  logic                          allocate_overflow;
  filter_idx_t                   allocate_hash;
  entry_mask_t                   allocate_entry;

  // Domain charges
  domain_t     [NumMonitors-1:0] domain_q;
  mon_cap_t    [ NumDomains-1:0] use_q;
  mon_cap_t    [ NumDomains-1:0] use_d;
  logic        [ NumDomains-1:0] room;
  logic                          exact_ok;
  logic        [ NumDomains-1:0] charge;
  logic        [ NumDomains-1:0] resolve_return;
  logic        [ NumDomains-1:0] wake_return;
  logic        [NumMonitors-1:0] release_exact;
  logic                          resolve_release;
  domain_t                       resolve_domain;
  logic                          wake_release;
  domain_t                       wake_domain;

  // Notice pipeline
  logic                          notice_ready_q;
  logic        [   NumPorts-1:0] notice_valid_q;
  line_t       [   NumPorts-1:0] notice_line_q;
  filter_idx_t [   NumPorts-1:0] notice_hash;
  logic        [   NumPorts-1:0] filter_hit;
  logic        [ FilterBits-1:0] filter_bits;
  entry_mask_t                   match_d;
  entry_mask_t                   match_q;

  // Resolution and timeouts
  entry_mask_t                   resolve_entry;
  arg_t                          resolve_timeout;
  arg_t                          deadline;
  arg_t                          tick_count_q;
  arg_t                          tick_next;
  entry_mask_t                   expire;

  // Wake output
  entry_mask_t                   wake_request;
  entry_mask_t                   wake_grant;
  logic                          wake_any;
  wake_t       [ NumEntries-1:0] wake_rows;
  wake_t                         wake_pick;
  logic                          out_load;
  logic                          out_valid_q;
  wake_t                         out_q;

  // State classes
  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      free[entry]    = (state_q[entry] == MON_FREE);
      pending[entry] = (state_q[entry] == MON_PENDING);
      hit[entry]     = (state_q[entry] == MON_HIT);
      armed[entry]   = (state_q[entry] inside {MON_ARMED, MON_ARMED_TIMED});
      timed[entry]   = (state_q[entry] == MON_ARMED_TIMED);
      waking[entry]  = (state_q[entry] inside {MON_WAKE_OK, MON_WAKE_TIMEOUT});
    end
  end

  assign live = pending | armed;

  // Domain room, compared from the use counters and the caps, which are both
  // flops. A cap above NumMonitors acts as NumMonitors.
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_room
    assign room[domain] = (use_q[domain] < dom_cfg_i.limit[domain].monitor)
        & (use_q[domain] < mon_cap_t'(NumMonitors));
  end

  // Allocation takes the registered first free monitor when the arm's domain
  // has room, so alloc_ok_o depends on flops, the source and the domain only.
  // The overflow slot is the fallback.
  assign exact_ok          = exact_free_q & room[alloc_i.domain];
  assign overflow_open     = free[NumEntries-1:NumMonitors];
  assign overflow_free     = overflow_open[alloc_i.source];
  assign alloc_ok_o        = exact_ok | overflow_free;
  assign allocate_exact    = alloc_valid_i & exact_ok;
  assign allocate_overflow = alloc_valid_i & ~exact_ok & overflow_free;
  assign allocate_hash     = line_hash(alloc_i.line);

  always_comb begin
    alloc_handle_o.overflow = ~exact_ok;
    alloc_handle_o.index    = exact_ok ? MonSlotIdxWidth'(exact_index_q) : alloc_i.source;
  end

  always_comb begin
    allocate_entry = '0;
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      allocate_entry[entry] = allocate_exact & (exact_index_q == mon_idx_t'(entry));
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      allocate_entry[NumMonitors+source] = allocate_overflow & (alloc_i.source == source_t'(source));
    end
  end

  // Next free monitor, leaving out the one taken in this cycle
  assign exact_open = free[NumMonitors-1:0] & ~allocate_entry[NumMonitors-1:0];

  asu_priority_pick #(
      .Width(NumMonitors)
  ) u_free_pick (
      .request_i(exact_open),
      .grant_o  (exact_first)
  );

  asu_onehot_index #(
      .Width(NumMonitors)
  ) u_free_index (
      .onehot_i(exact_first),
      .index_o (exact_index_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_free_q  <= 1'b1;
      exact_index_q <= '0;
    end else begin
      exact_free_q  <= |exact_open;
      exact_index_q <= exact_index_d;
    end
  end

  // Notice input registers. Home notices are taken in every cycle from the one
  // after the internal reset ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_ready_q <= 1'b0;
      notice_valid_q <= '0;
    end else begin
      notice_ready_q               <= 1'b1;
      notice_valid_q[PortHome]     <= home_notice_valid_i & notice_ready_q;
      notice_valid_q[PortInternal] <= int_notice_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    notice_line_q[PortHome]     <= home_notice_i.line;
    notice_line_q[PortInternal] <= int_notice_line_i;
  end

  assign home_notice_ready_o = notice_ready_q;

  // Filter lookup. A lookup clears its bit, and a slot allocated in the same
  // cycle sets it again.
  for (genvar port = 0; port < NumPorts; port++) begin : g_hash
    assign notice_hash[port] = line_hash(notice_line_q[port]);
  end

  asu_mon_filter #(
      .NumPorts(NumPorts)
  ) u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(notice_valid_q),
      .lookup_index_i(notice_hash),
      .lookup_hit_o  (filter_hit),
      .set_valid_i   (allocate_overflow),
      .set_index_i   (allocate_hash),
      .bits_o        (filter_bits)
  );

  // Both notice ports are compared with every live entry and looked up in the
  // filter. The matches are registered and applied a cycle later.
  always_comb begin
    match_d = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
        match_d[entry] |= notice_valid_q[port] & (line_q[entry] == notice_line_q[port]);
      end
      for (int unsigned source = 0; source < NumSources; source++) begin
        match_d[NumMonitors+source] |= filter_hit[port] & (hash_q[source] == notice_hash[port]);
      end
    end
    match_d &= live;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  // Resolution. The hit covers matches waiting to be applied in this cycle.
  // Matches still in the compare stage reach the monitor after it is armed.
  always_comb begin
    resolve_entry = '0;
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      resolve_entry[entry] = ~resolve_handle_i.overflow
          & (resolve_handle_i.index == MonSlotIdxWidth'(entry));
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      resolve_entry[NumMonitors+source] = resolve_handle_i.overflow
          & (resolve_handle_i.index == MonSlotIdxWidth'(source));
    end
    resolve_entry &= {NumEntries{resolve_valid_i}};
  end

  assign resolve_hit_o = |(resolve_entry & (hit | match_q));

  asu_onehot_mux #(
      .Rows (NumEntries),
      .Width(ArgWidth)
  ) u_timeout_mux (
      .select_i(resolve_entry),
      .rows_i  (timeout_q),
      .row_o   (resolve_timeout)
  );

  // A tick in the arming cycle is not counted, so the deadline lies arg ticks
  // after the count as it stands after this edge.
  assign deadline = resolve_timeout + tick_count_q + arg_t'(tick_i);

  // Timeouts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick_i) begin
      tick_count_q <= tick_next;
    end
  end

  assign tick_next = tick_count_q + 1'b1;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      expire[entry] = tick_i & (timeout_q[entry] == tick_next);
    end
  end

  // Entry state machines
  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      state_d[entry] = state_q[entry];
      case (state_q[entry])
        MON_FREE: begin
          if (allocate_entry[entry]) begin
            state_d[entry] = MON_PENDING;
          end
        end
        MON_PENDING: begin
          if (resolve_entry[entry]) begin
            if (!resolve_equal_i || match_q[entry]) begin
              state_d[entry] = MON_FREE;
            end else if (resolve_timeout == '0) begin
              state_d[entry] = MON_ARMED;
            end else begin
              state_d[entry] = MON_ARMED_TIMED;
            end
          end else if (match_q[entry]) begin
            state_d[entry] = MON_HIT;
          end
        end
        MON_HIT: begin
          if (resolve_entry[entry]) begin
            state_d[entry] = MON_FREE;
          end
        end
        MON_ARMED: begin
          if (match_q[entry]) begin
            state_d[entry] = MON_WAKE_OK;
          end
        end
        MON_ARMED_TIMED: begin
          if (match_q[entry]) begin
            state_d[entry] = MON_WAKE_OK;
          end else if (expire[entry]) begin
            state_d[entry] = MON_WAKE_TIMEOUT;
          end
        end
        MON_WAKE_OK, MON_WAKE_TIMEOUT: begin
          if (wake_grant[entry]) begin
            state_d[entry] = MON_FREE;
          end
        end
        default: begin
          state_d[entry] = MON_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumEntries{MON_FREE}};
    end else begin
      state_q <= state_d;
    end
  end

  // Entry payload. The timeout field holds the arm's tick count while the
  // entry is pending and its deadline once it is armed.
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (allocate_entry[entry]) begin
        tag_q[entry]     <= alloc_i.tag;
        timeout_q[entry] <= alloc_i.timeout;
      end else if (resolve_entry[entry]) begin
        timeout_q[entry] <= deadline;
      end
    end
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      if (allocate_entry[entry]) begin
        line_q[entry]   <= alloc_i.line;
        source_q[entry] <= alloc_i.source;
        domain_q[entry] <= alloc_i.domain;
      end
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (allocate_entry[NumMonitors+source]) begin
        hash_q[source] <= allocate_hash;
      end
    end
  end

  // Domain use. A monitor's charge is returned in the cycle it becomes free,
  // which happens at most once by resolution and once by the wake pick.
  always_comb begin
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      release_exact[entry] = ~free[entry] & (state_d[entry] == MON_FREE);
    end
  end

  assign resolve_release = |(release_exact & resolve_entry[NumMonitors-1:0]);
  assign wake_release    = |(release_exact & wake_grant[NumMonitors-1:0]);

  asu_onehot_mux #(
      .Rows (NumMonitors),
      .Width(DomainWidth)
  ) u_resolve_domain_mux (
      .select_i(resolve_entry[NumMonitors-1:0]),
      .rows_i  (domain_q),
      .row_o   (resolve_domain)
  );

  asu_onehot_mux #(
      .Rows (NumMonitors),
      .Width(DomainWidth)
  ) u_wake_domain_mux (
      .select_i(wake_grant[NumMonitors-1:0]),
      .rows_i  (domain_q),
      .row_o   (wake_domain)
  );

  always_comb begin
    for (int unsigned domain = 0; domain < NumDomains; domain++) begin
      charge[domain]         = allocate_exact & (alloc_i.domain == domain_t'(domain));
      resolve_return[domain] = resolve_release & (resolve_domain == domain_t'(domain));
      wake_return[domain]    = wake_release & (wake_domain == domain_t'(domain));
    end
  end

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_use
    assign use_d[domain] = use_q[domain] + mon_cap_t'(charge[domain])
        - mon_cap_t'(resolve_return[domain]) - mon_cap_t'(wake_return[domain]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= use_d;
    end
  end

  assign mon_use_o    = use_q;

  // Wake select, round robin over every entry. The request is held back while
  // the output register cannot load, so the pointer moves only on a grant, and
  // the grant frees the entry.
  assign out_load     = ~out_valid_q | rsp_ready_i;
  assign wake_request = waking & {NumEntries{out_load}};

  asu_rr_pick #(
      .Width(NumEntries)
  ) u_wake_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(wake_request),
      .take_i   (1'b1),
      .grant_o  (wake_grant),
      .valid_o  (wake_any)
  );

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      wake_rows[entry].timeout = (state_q[entry] == MON_WAKE_TIMEOUT);
      wake_rows[entry].tag     = tag_q[entry];
    end
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      wake_rows[entry].source = source_q[entry];
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      wake_rows[NumMonitors+source].source = source_t'(source);
    end
  end

  asu_onehot_mux #(
      .Rows (NumEntries),
      .Width($bits(wake_t))
  ) u_wake_mux (
      .select_i(wake_grant),
      .rows_i  (wake_rows),
      .row_o   (wake_pick)
  );

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= wake_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && wake_any) begin
      out_q <= wake_pick;
    end
  end

  always_comb begin
    rsp_o        = '0;
    rsp_o.status = out_q.timeout ? ST_TIMEOUT : ST_OK;
    rsp_o.source = out_q.source;
    rsp_o.tag    = out_q.tag;
  end

  assign rsp_valid_o = out_valid_q;

  // Only the monitor caps are used here
  logic unused_cfg;

  always_comb begin
    unused_cfg = ^{dom_cfg_i.src_domain, dom_cfg_i.dma_domain};
    for (int unsigned domain = 0; domain < NumDomains; domain++) begin
      unused_cfg ^= ^{dom_cfg_i.limit[domain].tracker, dom_cfg_i.limit[domain].pool};
    end
  end

  // Armed monitors do not count
  assign idle_o = ~|notice_valid_q & ~|match_q & ~|waking & ~out_valid_q;

  // Assertions
  `ASU_ASSERT_KNOWN(AllocValidKnown_A, alloc_valid_i)
  `ASU_ASSERT_KNOWN(ResolveValidKnown_A, resolve_valid_i)
  `ASU_ASSERT_KNOWN(NoticeValidKnown_A, {home_notice_valid_i, int_notice_valid_i})
  `ASU_ASSERT_KNOWN(TickKnown_A, tick_i)
  `ASU_ASSERT_KNOWN(RspReadyKnown_A, rsp_ready_i)
  `ASU_ASSERT_KNOWN(AllocKnown_A, alloc_valid_i ? alloc_i : '0)
  `ASU_ASSERT_KNOWN(ResolveKnown_A, resolve_valid_i ? {resolve_handle_i, resolve_equal_i} : '0)
  `ASU_ASSERT_HANDSHAKE(RspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `ASU_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `ASU_ASSERT_KNOWN(RspKnown_A, rsp_valid_o ? rsp_o : '0)
  `ASU_ASSERT_KNOWN(AllocOkKnown_A, alloc_valid_i ? {alloc_ok_o, alloc_handle_o} : '0)
  `ASU_ASSERT_KNOWN(ResolveHitKnown_A, resolve_hit_o)
  `ASU_ASSERT_KNOWN(IdleKnown_A, idle_o)
  `ASU_ASSERT_NEVER(AllocBusy_A, |(allocate_entry & ~free))
  `ASU_ASSERT_NEVER(ResolveNotPending_A, resolve_valid_i && !(|(resolve_entry & (pending | hit))))
  `ASU_ASSERT_NEVER(GrantNotWaking_A, |(wake_grant & ~waking))
  `ASU_ASSERT_KNOWN(StateKnown_A, state_q)

  // A notice for the line of a live monitor is answered within two cycles of
  // the compare: the monitor is woken, or it stays pending with its hit
  // reported at resolution. The overflow check uses the stored hash and not
  // the filter, so a filter bit lost under a live slot shows up here.
  for (genvar port = 0; port < NumPorts; port++) begin : g_notice_check
    for (genvar entry = 0; entry < NumMonitors; entry++) begin : g_exact
      `ASU_ASSERT(NoticeWakes_A,
                  notice_valid_q[port] && live[entry] && (line_q[entry] == notice_line_q[port])
                  |-> ##2 !armed[entry])
    end

    for (genvar source = 0; source < NumSources; source++) begin : g_overflow
      `ASU_ASSERT(NoticeWakes_A,
                  notice_valid_q[port] && live[NumMonitors+source]
                  && (hash_q[source] == notice_hash[port]) |-> ##2 !armed[NumMonitors+source])
    end
  end

  // Every live overflow slot keeps its filter bit, unless a match that will
  // wake it or mark it hit is already registered.
  for (genvar source = 0; source < NumSources; source++) begin : g_filter_check
    `ASU_ASSERT(
        FilterCovers_A,
        live[NumMonitors+source] && !match_q[NumMonitors+source] |-> filter_bits[hash_q[source]])
  end

`ifndef SYNTHESIS
  // Notices met by each live entry, kept until the entry is allocated again.
  // Overflow slots are met through their stored hash, never the filter.
  localparam int unsigned AgeWidth = $clog2(NumEntries + 1);

  entry_mask_t                                meet;
  entry_mask_t                                owed_q;
  arg_t        [NumEntries-1:0]               arg_q;
  arg_t        [NumEntries-1:0]               ticks_left_q;
  logic        [NumEntries-1:0][AgeWidth-1:0] age_q;
  entry_mask_t                                waking_next;
  int unsigned                                wakes_entering;
  int unsigned                                wakes_open_q;

  always_comb begin
    meet = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
        meet[entry] |= notice_valid_q[port] & (line_q[entry] == notice_line_q[port]);
      end
      for (int unsigned source = 0; source < NumSources; source++) begin
        meet[NumMonitors+source] |= notice_valid_q[port] & (hash_q[source] == notice_hash[port]);
      end
    end
    meet &= live;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      waking_next[entry] = state_d[entry] inside {MON_WAKE_OK, MON_WAKE_TIMEOUT};
    end
  end

  assign wakes_entering = $countones(waking_next & ~waking);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      age_q        <= '0;
      wakes_open_q <= 0;
    end else begin
      owed_q       <= (owed_q | meet) & ~allocate_entry;
      wakes_open_q <= wakes_open_q + wakes_entering - int'(rsp_valid_o && rsp_ready_i);
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        if (!waking[entry]) begin
          age_q[entry] <= '0;
        end else if (out_load && (age_q[entry] != '1)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (allocate_entry[entry]) begin
        arg_q[entry] <= alloc_i.timeout;
      end
      if (resolve_entry[entry]) begin
        ticks_left_q[entry] <= arg_q[entry];
      end else if (tick_i) begin
        ticks_left_q[entry] <= ticks_left_q[entry] - 1'b1;
      end
    end
  end

  // A resolution reports a hit exactly when a notice met the pending entry in
  // an earlier cycle. One that meets it in the resolution cycle wakes it once
  // it is armed.
  `ASU_ASSERT(ResolveHitExact_A,
              resolve_valid_i && resolve_equal_i |-> resolve_hit_o == |(resolve_entry & owed_q))

  // No lost wake, and no wake without a notice or a deadline
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_wake_check
    `ASU_ASSERT(ArmedMetWakes_A, armed[entry] && owed_q[entry] |=> waking[entry])
    `ASU_ASSERT(ArmedStays_A,
                armed[entry] && !owed_q[entry] && !(timed[entry] && tick_i
                && ticks_left_q[entry] == arg_t'(1)) |=> armed[entry])
    `ASU_ASSERT(TimeoutAtDeadline_A,
                timed[entry] && !owed_q[entry] && tick_i && ticks_left_q[entry] == arg_t'(1)
                |=> state_q[entry] == MON_WAKE_TIMEOUT)
    `ASU_ASSERT(WakeLeavesInTime_A, waking[entry] |-> age_q[entry] < AgeWidth'(NumEntries))
  end

  // Every wake leaves exactly once: wakes decided and not yet taken at the
  // port are the waking entries and the output register
  `ASU_ASSERT(WakeOnce_A, wakes_open_q == $countones(waking) + int'(out_valid_q))
`endif

`ifndef SYNTHESIS
  // Domain use. A charge leaves the domain at or below its cap as it acts,
  // and the counter always equals the busy exact monitors of the domain.
  function automatic int unsigned acting_cap(mon_cap_t cap);
    return (int'(cap) > NumMonitors) ? NumMonitors : int'(cap);
  endfunction

  function automatic int unsigned busy_count(domain_t domain);
    int unsigned count;
    count = 0;
    for (int unsigned entry = 0; entry < NumMonitors; entry++) begin
      count += int'(!free[entry] && (domain_q[entry] == domain));
    end
    return count;
  endfunction

  int unsigned                  cap_acting      [NumDomains];
  logic        [NumDomains-1:0] over_cap;
  logic                         repeat_at_cap;
  logic                         charge_last_q;
  domain_t                      charge_domain_q;

  always_comb begin
    for (int unsigned domain = 0; domain < NumDomains; domain++) begin
      cap_acting[domain] = acting_cap(dom_cfg_i.limit[domain].monitor);
      over_cap[domain]   = (int'(use_q[domain]) > cap_acting[domain]);
    end
  end

  // An arm of the domain charged in the cycle before finds it at its cap
  assign repeat_at_cap = charge_last_q & alloc_valid_i & (alloc_i.domain == charge_domain_q)
      & exact_free_q & ~room[alloc_i.domain];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_last_q   <= 1'b0;
      charge_domain_q <= '0;
    end else begin
      charge_last_q   <= allocate_exact;
      charge_domain_q <= alloc_i.domain;
    end
  end

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_use_check
    `ASU_ASSERT_NEVER(UseOverCap_A, charge[domain] && int'(use_d[domain]) > cap_acting[domain])
    `ASU_ASSERT(UseIsOccupancy_A, int'(use_q[domain]) == busy_count(domain_t'(domain)))
    `ASU_ASSERT_NEVER(UseUnderflow_A,
                      int'(use_q[domain]) + int'(charge[domain])
                      < int'(resolve_return[domain]) + int'(wake_return[domain]))
  end

  // Every monitor that becomes free returns its charge through one of the two
  // paths counted above
  `ASU_ASSERT_NEVER(
      ReleaseUncounted_A,
      |(release_exact & ~resolve_entry[NumMonitors-1:0] & ~wake_grant[NumMonitors-1:0]))
  `ASU_ASSERT_KNOWN(DomainCapsKnown_A, dom_cfg_i.limit)
  `ASU_ASSERT_KNOWN(UseKnown_A, use_q)

  `ASU_COVER(OverflowAtCap_C, allocate_overflow && exact_free_q)
  `ASU_COVER(CapBelowUse_C, |over_cap)
  `ASU_COVER(BackToBackAtCap_C, repeat_at_cap)
`endif

`ifndef SYNTHESIS
  // Coverage
  logic [  NumPorts-1:0] same_hash;
  logic [NumSources-1:0] overflow_woken;

  for (genvar port = 0; port < NumPorts; port++) begin : g_same_hash
    assign same_hash[port] = (notice_hash[port] == allocate_hash);
  end

  assign overflow_woken = match_q[NumEntries-1:NumMonitors] & armed[NumEntries-1:NumMonitors];

  `ASU_COVER(HitWhilePending_C, |(pending & match_q))
  `ASU_COVER(ResolveHit_C, resolve_valid_i && resolve_hit_o)
  `ASU_COVER(ResolveArmed_C, resolve_valid_i && resolve_equal_i && !resolve_hit_o)
  `ASU_COVER(OverflowAlloc_C, allocate_overflow)
  `ASU_COVER(AllocRefused_C, alloc_valid_i && !alloc_ok_o)
  `ASU_COVER(FilterClearRealloc_C, allocate_overflow && |(filter_hit & same_hash))
  `ASU_COVER(HashCollision_C, allocate_overflow && filter_bits[allocate_hash])
  `ASU_COVER(OverflowMultiWake_C, $countones(overflow_woken) > 1)
  `ASU_COVER(Timeout_C, |(timed & expire & ~match_q))
  `ASU_COVER(BothNotices_C, &notice_valid_q)
  `ASU_COVER(WakeStalled_C, rsp_valid_o && !rsp_ready_i)
`endif

endmodule
