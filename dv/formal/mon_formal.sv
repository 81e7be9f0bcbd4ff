// Formal harness of asu_mon against a reference of its monitors

module mon_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic tick_i,

    // Arm at the head of its chain
    input logic    alloc_valid_i,
    input line_t   alloc_line_i,
    input source_t alloc_source_i,
    input arg_t    alloc_timeout_i,
    input domain_t alloc_domain_i,

    // Domain maps and caps, free in every cycle
    input domain_cfg_t dom_cfg_i,

    // ALU compare of a pending arm
    input logic        resolve_valid_i,
    input mon_handle_t resolve_handle_i,
    input logic        resolve_equal_i,

    // Write notices
    input logic  home_notice_valid_i,
    input line_t home_notice_line_i,
    input logic  int_notice_valid_i,
    input line_t int_notice_line_i,

    input logic rsp_ready_i
);

  localparam int unsigned NumEntries = NumMonitors + NumSources;
  localparam int unsigned NumPorts = 2;

  // A woken monitor reaches the output register within this many cycles in
  // which the register can load, one for itself and one for every other entry
  localparam int unsigned WakeBound = NumEntries;

  localparam line_t MiddleBits = {1'b0, {(LineAddrWidth - 9) {1'b1}}, 8'h00};

  typedef enum logic [1:0] {
    REF_FREE,
    REF_PENDING,
    REF_ARMED,
    REF_WOKEN
  } ref_state_e;

  // A wake whose notice and deadline were applied in the same cycle may
  // carry either status
  typedef enum logic [1:0] {
    WAKE_NOTICE,
    WAKE_TIMEOUT,
    WAKE_EITHER
  } wake_cause_e;

  typedef logic [NumEntries-1:0] entry_vec_t;

  localparam entry_vec_t OverflowSlots = ~entry_vec_t'((1 << NumMonitors) - 1);
  typedef logic [$clog2(WakeBound + 2)-1:0] age_t;
  typedef logic [ArgWidth:0] wide_arg_t;

  localparam int unsigned NumPieces = (LineAddrWidth + FilterIdxWidth - 1) / FilterIdxWidth;

  // Filter index of a line, folded in FilterIdxWidth-bit pieces from bit 0 up
  function automatic filter_idx_t fold(input line_t line);
    logic [NumPieces*FilterIdxWidth-1:0] padded;
    filter_idx_t folded;
    padded = '0;
    padded[LineAddrWidth-1:0] = line;
    folded = '0;
    for (int unsigned piece = 0; piece < NumPieces; piece++) begin
      folded ^= padded[piece*FilterIdxWidth+:FilterIdxWidth];
    end
    return folded;
  endfunction

  // A cap above the number of monitors acts as that number
  function automatic mon_cap_t acting_cap(input mon_cap_t cap);
    return (cap > mon_cap_t'(NumMonitors)) ? mon_cap_t'(NumMonitors) : cap;
  endfunction

  function automatic int unsigned entry_of(input mon_handle_t handle);
    return handle.overflow ? NumMonitors + int'(handle.index) : int'(handle.index);
  endfunction

  // Design under test
  mon_alloc_t                   alloc;
  logic                         alloc_ok;
  mon_handle_t                  alloc_handle;
  logic                         resolve_hit;
  logic                         home_notice_ready;
  logic                         rsp_valid;
  core_rsp_t                    rsp;
  logic                         idle;
  mon_cap_t    [NumDomains-1:0] mon_use;
  tag_t                         alloc_count_q;

  always_comb begin
    alloc.line    = alloc_line_i;
    alloc.source  = alloc_source_i;
    alloc.tag     = alloc_count_q;
    alloc.timeout = alloc_timeout_i;
    alloc.domain  = alloc_domain_i;
  end

  asu_mon dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tick_i             (tick_i),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc),
      .alloc_ok_o         (alloc_ok),
      .alloc_handle_o     (alloc_handle),
      .resolve_valid_i    (resolve_valid_i),
      .resolve_handle_i   (resolve_handle_i),
      .resolve_equal_i    (resolve_equal_i),
      .resolve_hit_o      (resolve_hit),
      .home_notice_valid_i(home_notice_valid_i),
      .home_notice_ready_o(home_notice_ready),
      .home_notice_i      (home_notice_t'(home_notice_line_i)),
      .int_notice_valid_i (int_notice_valid_i),
      .int_notice_line_i  (int_notice_line_i),
      .rsp_valid_o        (rsp_valid),
      .rsp_ready_i        (rsp_ready_i),
      .rsp_o              (rsp),
      .dom_cfg_i          (dom_cfg_i),
      .mon_use_o          (mon_use),
      .idle_o             (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Reference monitors
  ref_state_e                   ref_state_q       [NumEntries];
  tag_t                         ref_tag_q         [NumEntries];
  source_t                      ref_source_q      [NumEntries];
  line_t                        ref_line_q        [NumEntries];
  arg_t                         ref_timeout_q     [NumEntries];
  domain_t                      ref_domain_q      [NumEntries];
  arg_t                         ref_ticks_q       [NumEntries];
  wake_cause_e                  ref_cause_q       [NumEntries];
  age_t                         ref_age_q         [NumEntries];
  logic                         ref_first_q       [NumEntries];
  entry_vec_t                   owed_q;
  entry_vec_t                   exact_free_prev_q;

  // Notices as they reach the compare, one cycle after the port
  logic        [  NumPorts-1:0] seen_valid_q;
  line_t       [  NumPorts-1:0] seen_line_q;

  // Response handshake
  logic                         rsp_hold_q;
  core_rsp_t                    rsp_prev_q;

  // Domain use by the reference, and the use and caps of the cycle before
  mon_cap_t    [NumDomains-1:0] ref_use;
  mon_cap_t    [NumDomains-1:0] cap_now;
  logic                         exact_room;
  logic        [NumDomains-1:0] charge_now;
  mon_cap_t    [NumDomains-1:0] use_prev_q;
  mon_cap_t    [NumDomains-1:0] cap_prev_q;
  logic        [NumDomains-1:0] charge_prev_q;

  // Marks for the cover points
  arg_t                         tick_count_q;
  entry_vec_t                   late_notice_q;
  entry_vec_t                   dr7_alloc_q;
  entry_vec_t                   wrapped_q;

  // Cycle events
  logic                         alloc_take;
  int unsigned                  alloc_entry;
  int unsigned                  resolve_entry;
  logic                         new_rsp;
  entry_vec_t                   live;
  entry_vec_t                   meet;
  entry_vec_t  [  NumPorts-1:0] port_meet;
  entry_vec_t                   rsp_hit;
  entry_vec_t                   free_now;
  entry_vec_t                   expire;
  entry_vec_t                   exact_free;
  logic                         load_open;
  filter_idx_t [  NumPorts-1:0] seen_hash;
  filter_idx_t                  alloc_hash;
  int unsigned                  woken_count;
  entry_vec_t                   woken_by_notice;
  entry_vec_t                   woken_by_timeout;

  assign alloc_take    = alloc_valid_i && alloc_ok;
  assign alloc_entry   = entry_of(alloc_handle);
  assign resolve_entry = entry_of(resolve_handle_i);
  assign new_rsp       = rsp_valid && !rsp_hold_q;
  assign load_open     = !rsp_valid || rsp_ready_i;
  assign alloc_hash    = fold(alloc_line_i);

  for (genvar p = 0; p < NumPorts; p++) begin : g_seen_hash
    assign seen_hash[p] = fold(seen_line_q[p]);
  end

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      live[e]     = (ref_state_q[e] == REF_PENDING) || (ref_state_q[e] == REF_ARMED);
      rsp_hit[e]  = new_rsp && (ref_state_q[e] == REF_WOKEN) && (ref_tag_q[e] == rsp.tag);
      free_now[e] = (ref_state_q[e] == REF_FREE) || rsp_hit[e];
      expire[e]   = tick_i && (ref_timeout_q[e] != '0) && (ref_ticks_q[e] == arg_t'(1));
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (e < NumMonitors) begin
          port_meet[p][e] = seen_valid_q[p] && live[e] && (seen_line_q[p] == ref_line_q[e]);
        end else begin
          port_meet[p][e] = seen_valid_q[p] && live[e] && (seen_hash[p] == fold(ref_line_q[e]));
        end
      end
      meet[e] = port_meet[0][e] || port_meet[1][e];
    end
    exact_free  = free_now & ~OverflowSlots;
    woken_count = 0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      woken_count += int'(ref_state_q[e] == REF_WOKEN);
      woken_by_notice[e]  = ref_first_q[e] && (ref_cause_q[e] == WAKE_NOTICE);
      woken_by_timeout[e] = ref_first_q[e] && (ref_cause_q[e] == WAKE_TIMEOUT);
    end
  end

  // An exact monitor counts against its domain from its allocation until it is
  // free again
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      ref_use[d] = '0;
      for (int unsigned e = 0; e < NumMonitors; e++) begin
        ref_use[d] += mon_cap_t'(!free_now[e] && (ref_domain_q[e] == domain_t'(d)));
      end
      cap_now[d]    = acting_cap(dom_cfg_i.limit[d].monitor);
      charge_now[d] = alloc_take && !alloc_handle.overflow && (alloc_domain_i == domain_t'(d));
    end
    // The room test takes the unit's own use, which mon-domain proves equal to
    // the reference. With the reference count here, mon-alloc did not get
    // past cycle 8 in 25 minutes.
    exact_room = (|exact_free_prev_q) && (mon_use[alloc_domain_i] < cap_now[alloc_domain_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_prev_q    <= '0;
      cap_prev_q    <= '0;
      charge_prev_q <= '0;
    end else begin
      use_prev_q    <= mon_use;
      cap_prev_q    <= cap_now;
      charge_prev_q <= charge_now;
    end
  end

  // Notice and handshake registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= '0;
      rsp_hold_q   <= 1'b0;
    end else begin
      seen_valid_q[0] <= home_notice_valid_i && home_notice_ready;
      seen_valid_q[1] <= int_notice_valid_i;
      rsp_hold_q      <= rsp_valid && !rsp_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    seen_line_q[0] <= home_notice_line_i;
    seen_line_q[1] <= int_notice_line_i;
    rsp_prev_q     <= rsp;
  end

  // Reference state machines. A notice met at the compare is applied in the
  // next cycle, so an armed monitor wakes then, and a pending one has its hit
  // reported by any later resolution.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q     <= '0;
      owed_q            <= '0;
      exact_free_prev_q <= ~OverflowSlots;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        ref_state_q[e] <= REF_FREE;
        ref_first_q[e] <= 1'b0;
      end
    end else begin
      exact_free_prev_q <= exact_free & ~(alloc_take ? entry_vec_t'(1) << alloc_entry : '0);
      if (alloc_take) begin
        alloc_count_q <= alloc_count_q + 1'b1;
      end

      for (int unsigned e = 0; e < NumEntries; e++) begin
        ref_first_q[e] <= 1'b0;
        owed_q[e]      <= owed_q[e] || meet[e];

        case (ref_state_q[e])
          REF_PENDING: begin
            if (resolve_valid_i && (resolve_entry == e)) begin
              if (!resolve_equal_i || owed_q[e] || resolve_hit) begin
                ref_state_q[e] <= REF_FREE;
              end else begin
                ref_state_q[e] <= REF_ARMED;
                ref_ticks_q[e] <= ref_timeout_q[e];
              end
            end
          end
          REF_ARMED: begin
            if (owed_q[e] || expire[e]) begin
              ref_state_q[e] <= REF_WOKEN;
              ref_first_q[e] <= 1'b1;
              ref_cause_q[e] <= !expire[e] ? WAKE_NOTICE : !owed_q[e] ? WAKE_TIMEOUT : WAKE_EITHER;
            end else if (tick_i) begin
              ref_ticks_q[e] <= ref_ticks_q[e] - 1'b1;
            end
          end
          REF_WOKEN: begin
            if (rsp_hit[e]) begin
              ref_state_q[e] <= REF_FREE;
            end
          end
          default: ;
        endcase

        if (alloc_take && (alloc_entry == e)) begin
          ref_state_q[e] <= REF_PENDING;
          owed_q[e]      <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (load_open && (ref_age_q[e] != '1)) begin
        ref_age_q[e] <= ref_age_q[e] + 1'b1;
      end
      if ((ref_state_q[e] == REF_ARMED) && (owed_q[e] || expire[e])) begin
        ref_age_q[e] <= '0;
      end
      if (alloc_take && (alloc_entry == e)) begin
        ref_tag_q[e]     <= alloc_count_q;
        ref_source_q[e]  <= alloc_source_i;
        ref_line_q[e]    <= alloc_line_i;
        ref_timeout_q[e] <= alloc_timeout_i;
        ref_domain_q[e]  <= alloc_domain_i;
      end
    end
  end

  // Marks for the cover points
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q  <= '0;
      late_notice_q <= '0;
      dr7_alloc_q   <= '0;
      wrapped_q     <= '0;
    end else begin
      if (tick_i) begin
        tick_count_q <= tick_count_q + 1'b1;
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (resolve_valid_i && (resolve_entry == e)) begin
          late_notice_q[e] <= meet[e];
          wrapped_q[e] <= (wide_arg_t'(ref_timeout_q[e]) + wide_arg_t'(tick_count_q)
                           + wide_arg_t'(tick_i)) > wide_arg_t'({ArgWidth{1'b1}});
        end
        if (alloc_take && (alloc_entry == e)) begin
          dr7_alloc_q[e] <= 1'b0;
          for (int unsigned p = 0; p < NumPorts; p++) begin
            if ((e >= NumMonitors) && (seen_hash[p] == alloc_hash) &&
                (|(port_meet[p] & OverflowSlots))) begin
              dr7_alloc_q[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Environment. The tracker resolves only pending monitors, sources name
  // an overflow slot, and the home holds a notice until it is taken. Lines
  // agree on bits 32 to 8, which halves the proof time, and still differ in
  // the top bit and the low byte, which share hash bits.
  line_t line_middle_q;

  always_ff @(posedge clk_i) begin
    line_middle_q <= line_middle_q;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (alloc_source_i < source_t'(NumSources));
    assume ((alloc_line_i & MiddleBits) == line_middle_q);
    assume ((home_notice_line_i & MiddleBits) == line_middle_q);
    assume ((int_notice_line_i & MiddleBits) == line_middle_q);
    assume ((line_middle_q & ~MiddleBits) == '0);
    if (resolve_valid_i) begin
      assume (resolve_handle_i.overflow ? (resolve_handle_i.index < NumSources)
                                        : (resolve_handle_i.index < NumMonitors));
      assume (ref_state_q[resolve_entry] == REF_PENDING);
    end
  end

  logic  notice_hold_q;
  line_t notice_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_hold_q <= 1'b0;
    end else begin
      notice_hold_q <= home_notice_valid_i && !home_notice_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    notice_prev_q <= home_notice_line_i;
  end

  always_comb begin
    if (notice_hold_q) begin
      assume (home_notice_valid_i && (home_notice_line_i == notice_prev_q));
    end
  end

`ifdef ALLOC
  // Allocation takes a free monitor, the overflow slot only when no exact
  // monitor was free or the arm's domain was at its cap, and refuses only when
  // neither was free
  always_comb begin
    if (rst_ni && !first_q) begin
      if (alloc_valid_i) begin
        assert (alloc_ok == (exact_room || free_now[NumMonitors+alloc_source_i]));
        assert (alloc_handle.overflow == !exact_room);
        if (alloc_handle.overflow) begin
          assert (alloc_handle.index == MonSlotIdxWidth'(alloc_source_i));
        end else begin
          assert (alloc_handle.index < NumMonitors);
        end
      end
      if (alloc_take) begin
        assert (free_now[alloc_entry]);
      end
    end
  end
`endif

`ifdef DOMAIN
  // Each domain's use equals its busy exact monitors, rises only to at most
  // the cap as it acted in the cycle of the charge, and is at or below that
  // cap after every charge. Caps change freely, also below use.
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        assert (mon_use[d] == ref_use[d]);
        assert ((mon_use[d] <= use_prev_q[d]) || (mon_use[d] <= cap_prev_q[d]));
        assert (!charge_prev_q[d] || (mon_use[d] <= cap_prev_q[d]));
      end
    end
  end
`endif

`ifdef WAKE
  // A pending monitor met by a notice reports its hit at resolution, unless
  // the notice reached the compare in that cycle, in which case the monitor
  // is armed and woken. A hit is reported only for a met monitor. Every
  // woken monitor leaves within the bound.
  always_comb begin
    if (rst_ni && !first_q) begin
      if (resolve_valid_i && resolve_equal_i) begin
        assert (resolve_hit == owed_q[resolve_entry]);
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (ref_state_q[e] == REF_WOKEN) begin
          assert (ref_age_q[e] <= age_t'(WakeBound));
        end
        if (ref_first_q[e]) begin
          assert (dut.waking[e]);
        end
        if (dut.waking[e]) begin
          assert (ref_state_q[e] == REF_WOKEN);
        end
      end
    end
  end
`endif

`ifdef ONCE
  // Every response answers one woken monitor, once, with its source, tag and
  // cause, and holds until its handshake
  always_comb begin
    if (rst_ni && !first_q) begin
      if (rsp_hold_q) begin
        assert (rsp_valid && (rsp == rsp_prev_q));
      end
      if (new_rsp) begin
        assert ((rsp_hit != '0) && ((rsp_hit & (rsp_hit - 1'b1)) == '0));
        assert (rsp.data == '0);
        for (int unsigned e = 0; e < NumEntries; e++) begin
          if (rsp_hit[e]) begin
            assert (rsp.source == ref_source_q[e]);
            if (ref_cause_q[e] == WAKE_NOTICE) begin
              assert (rsp.status == ST_OK);
            end else if (ref_cause_q[e] == WAKE_TIMEOUT) begin
              assert (rsp.status == ST_TIMEOUT);
            end else begin
              assert (rsp.status inside {ST_OK, ST_TIMEOUT});
            end
          end
        end
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (ref_state_q[e] == REF_WOKEN) begin
          assert (ref_age_q[e] <= age_t'(WakeBound));
        end
      end
    end
  end
`endif

`ifdef TIMEOUT
  // A timed monitor that no notice met wakes with TIMEOUT in the cycle after
  // the timeout-th tick that follows its resolution, and never earlier
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (ref_first_q[e] && (ref_cause_q[e] == WAKE_TIMEOUT)) begin
          assert (dut.waking[e] && dut.wake_rows[e].timeout);
        end
        if (dut.waking[e] && dut.wake_rows[e].timeout) begin
          assert ((ref_state_q[e] == REF_WOKEN) && (ref_cause_q[e] != WAKE_NOTICE));
        end
      end
    end
  end
`endif

  // Reachable within the bounded depth. The two deepest have a task of
  // their own, which runs beside the others.
  always_comb begin
    if (rst_ni && !first_q) begin
`ifdef DEEP_COVER
      cover (|(woken_by_notice & dr7_alloc_q));
      cover (|(woken_by_timeout & wrapped_q));
`else
      cover (new_rsp && |(rsp_hit & late_notice_q));
      cover (resolve_valid_i && resolve_equal_i && resolve_hit && resolve_handle_i.overflow);
      cover (alloc_take && alloc_handle.overflow && (|exact_free_prev_q));
      cover (alloc_valid_i && !alloc_ok && (|exact_free_prev_q));
      cover (charge_prev_q[alloc_domain_i] && alloc_valid_i && (|exact_free_prev_q)
             && (ref_use[alloc_domain_i] == cap_now[alloc_domain_i]));
      cover (alloc_valid_i && !alloc_ok && !(|exact_free_prev_q));
      for (int unsigned d = 0; d < NumDomains; d++) begin
        cover (mon_use[d] > cap_now[d]);
        cover (mon_use[d] + 2'd2 <= use_prev_q[d]);
      end
      cover (&seen_valid_q && (|meet));
      cover (new_rsp && (rsp.status == ST_OK) && (woken_count > 2));
      for (int unsigned e = 0; e < NumEntries; e++) begin
        cover (ref_first_q[e] && (ref_cause_q[e] == WAKE_EITHER));
      end
`endif
    end
  end

endmodule
