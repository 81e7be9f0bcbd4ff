// Waiter pool of the object engine. Parked requests sit in flop entries
// linked into one FIFO list per object, whose head and tail live in the
// object record. Released waiters are queued as segments, and a walker turns
// one entry per cycle into a wake until it reaches the segment tail, and a
// popped ring take carries its first slot into the wake data. A flush
// finds the parked entries of an object by compare, without the list
// pointers, and wakes them with ERROR when no segment is waiting.

`include "asu_assert.svh"

module asu_wait
  import asu_pkg::*;
#(
    parameter int unsigned SegmentDepth = 4,
    localparam int unsigned SegmentCountWidth = $clog2(SegmentDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head lookups for the registered read stage, one for the record read
    // from the SRAM and one for the record in the write stage
    input  waiter_idx_t read_head_i,
    output count_t      read_amount_o,
    output waiter_idx_t read_next_o,
    input  waiter_idx_t write_head_i,
    output count_t      write_amount_o,
    output waiter_idx_t write_next_o,

    // List command from the compute stage
    input  obj_idx_t    obj_i,
    input  wait_req_t   req_i,
    output logic        parked_any_o,
    output logic        free_valid_o,
    output waiter_idx_t free_idx_o,

    output logic [SegmentCountWidth-1:0] segment_room_o,

    // Wakes
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output core_rsp_t wake_o,

    // Pool charges per domain
    input  pool_cap_t [NumDomains-1:0] pool_cap_i,
    output logic      [NumDomains-1:0] pool_room_o,
    output pool_cap_t [NumDomains-1:0] pool_use_o,

    output logic idle_o
);

  typedef logic [NumWaiters-1:0] waiter_vec_t;
  typedef logic [SegmentCountWidth-1:0] segment_count_t;
  typedef pool_cap_t [NumDomains-1:0] pool_use_t;

  function automatic waiter_idx_t lowest_index(input waiter_vec_t vec);
    waiter_idx_t index;
    index = '0;
    for (int i = NumWaiters - 1; i >= 0; i--) begin
      if (vec[i]) begin
        index = waiter_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Entries
  waiter_state_e state_q      [NumWaiters];
  waiter_state_e state_d      [NumWaiters];
  source_t       source_q     [NumWaiters];
  tag_t          tag_q        [NumWaiters];
  obj_idx_t      obj_q        [NumWaiters];
  count_t        amount_q     [NumWaiters];
  waiter_idx_t   next_q       [NumWaiters];
  domain_t       domain_q     [NumWaiters];

  waiter_vec_t   parked;
  waiter_vec_t   match;
  waiter_vec_t   flushed;
  waiter_vec_t   free_now;

  logic          free_valid_q;
  waiter_idx_t   free_idx_q;

  for (genvar i = 0; i < NumWaiters; i++) begin : g_vec
    assign parked[i]   = state_q[i] == WAITER_PARKED;
    assign match[i]    = parked[i] && (obj_q[i] == obj_i);
    assign flushed[i]  = state_q[i] == WAITER_FLUSHED;
    assign free_now[i] = state_q[i] == WAITER_FREE;
  end

  assign parked_any_o   = |match;
  assign read_amount_o  = amount_q[read_head_i];
  assign read_next_o    = next_q[read_head_i];
  assign write_amount_o = amount_q[write_head_i];
  assign write_next_o   = next_q[write_head_i];

  // Segment queue
  logic           segment_push;
  logic           segment_pop;
  logic           segment_full;
  logic           segment_empty;
  wait_segment_t  segment_in;
  wait_segment_t  segment_head;
  segment_count_t segment_fill;

  assign segment_push = (req_i.cmd == WAIT_POP) || (req_i.cmd == WAIT_DETACH);

  always_comb begin
    segment_in.head       = req_i.head;
    segment_in.tail       = (req_i.cmd == WAIT_POP) ? req_i.head : req_i.tail;
    segment_in.generation = (req_i.cmd == WAIT_POP) ? 1'b0 : req_i.generation;
    segment_in.error      = (req_i.cmd == WAIT_DETACH) && req_i.error;
    segment_in.slot       = (req_i.cmd == WAIT_POP) ? req_i.slot : '0;
  end

  asu_fifo #(
      .Depth  (SegmentDepth),
      .entry_t(wait_segment_t)
  ) u_segments (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (segment_push),
      .data_i (segment_in),
      .full_o (segment_full),
      .pop_i  (segment_pop),
      .data_o (segment_head),
      .empty_o(segment_empty),
      .fill_o (segment_fill)
  );

  assign segment_room_o = segment_count_t'(SegmentDepth) - segment_fill;

  // Walker and flush scan. The walker continues an active segment or takes
  // the queue head in the same cycle, and flushed entries go out only when
  // no segment is waiting.
  logic        walk_active_q;
  waiter_idx_t walk_cur_q;
  waiter_idx_t walk_tail_q;
  logic        walk_generation_q;
  logic        walk_error_q;

  logic        out_valid_q;
  core_rsp_t   out_q;

  logic        load;
  logic        walk_take;
  logic        flush_take;
  waiter_idx_t walk_cur;
  waiter_idx_t walk_tail;
  logic        walk_generation;
  logic        walk_error;
  ring_idx_t   walk_slot;
  data_t       walk_data;
  waiter_idx_t flush_idx;
  waiter_idx_t wake_idx;

  assign load            = !out_valid_q || wake_ready_i;
  assign walk_cur        = walk_active_q ? walk_cur_q : segment_head.head;
  assign walk_tail       = walk_active_q ? walk_tail_q : segment_head.tail;
  assign walk_generation = walk_active_q ? walk_generation_q : segment_head.generation;
  assign walk_error      = walk_active_q ? walk_error_q : segment_head.error;
  assign walk_take       = load && (walk_active_q || !segment_empty);
  assign flush_idx       = lowest_index(flushed);
  assign flush_take      = load && !walk_take && (|flushed);
  assign segment_pop     = walk_take && !walk_active_q;
  assign wake_idx        = walk_take ? walk_cur : flush_idx;

  // A pop is a segment of one entry, so a slot only ever comes with a fresh
  // segment and the walker keeps no copy of it.
  assign walk_slot       = walk_active_q ? '0 : segment_head.slot;

  always_comb begin
    walk_data = data_t'(walk_generation);
    walk_data[DataWidth-1:SlotFieldLsb] = SlotFieldWidth'(walk_slot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (walk_take) begin
        walk_active_q <= walk_cur != walk_tail;
      end
      if (load) begin
        out_valid_q <= walk_take || flush_take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_take) begin
      walk_cur_q        <= next_q[walk_cur];
      walk_tail_q       <= walk_tail;
      walk_generation_q <= walk_generation;
      walk_error_q      <= walk_error;
    end
    if (walk_take || flush_take) begin
      out_q.data   <= (walk_take && !walk_error) ? walk_data : '0;
      out_q.status <= (walk_take && !walk_error) ? ST_OK : ST_ERROR;
      out_q.source <= source_q[wake_idx];
      out_q.tag    <= tag_q[wake_idx];
    end
  end

  assign wake_valid_o = out_valid_q;
  assign wake_o       = out_q;

  // Entry states
  always_comb begin
    for (int unsigned i = 0; i < NumWaiters; i++) begin
      state_d[i] = state_q[i];
      case (req_i.cmd)
        WAIT_DETACH: begin
          if (match[i]) begin
            state_d[i] = WAITER_WAKING;
          end
        end
        WAIT_FLUSH: begin
          if (match[i]) begin
            state_d[i] = WAITER_FLUSHED;
          end
        end
        default: ;
      endcase
    end

    case (req_i.cmd)
      WAIT_APPEND: state_d[free_idx_q] = WAITER_PARKED;
      WAIT_POP:    state_d[req_i.head] = WAITER_WAKING;
      default:     ;
    endcase

    if (walk_take || flush_take) begin
      state_d[wake_idx] = WAITER_FREE;
    end
  end

  // The free entry is picked from the state of the last cycle, to keep the
  // compute stage off this path. Appends come at least two cycles apart, so
  // a taken entry is never offered twice, and an entry freed in the last
  // cycle is offered one cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumWaiters; i++) begin
        state_q[i] <= WAITER_FREE;
      end
      free_valid_q <= 1'b1;
      free_idx_q   <= '0;
    end else begin
      state_q      <= state_d;
      free_valid_q <= |free_now;
      free_idx_q   <= lowest_index(free_now);
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;

  // Entry payload
  always_ff @(posedge clk_i) begin
    if (req_i.cmd == WAIT_APPEND) begin
      source_q[free_idx_q] <= req_i.source;
      tag_q[free_idx_q]    <= req_i.tag;
      obj_q[free_idx_q]    <= obj_i;
      amount_q[free_idx_q] <= req_i.amount;
      domain_q[free_idx_q] <= req_i.domain;
      if (req_i.linked) begin
        next_q[req_i.tail] <= free_idx_q;
      end
    end
  end

  // Domain charges. An append charges its domain, and the entry gives the
  // charge back when the walker or the flush drain loads its wake into the
  // output register and frees it, never when a detach or flush marks it. Use
  // then equals what a domain occupies, and at most one charge comes back per
  // cycle.
  logic                       charge;
  logic                       entry_freed;
  domain_t                    freed_domain;
  logic      [NumDomains-1:0] charged;
  logic      [NumDomains-1:0] returned;
  pool_use_t                  use_q;
  pool_use_t                  use_d;

  assign charge       = req_i.cmd == WAIT_APPEND;
  assign entry_freed  = walk_take || flush_take;
  assign freed_domain = domain_q[wake_idx];

  for (genvar d = 0; d < NumDomains; d++) begin : g_use
    assign charged[d]  = charge && (req_i.domain == domain_t'(d));
    assign returned[d] = entry_freed && (freed_domain == domain_t'(d));
    assign use_d[d]    = use_q[d] + pool_cap_t'(charged[d]) - pool_cap_t'(returned[d]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= use_d;
    end
  end

  // A cap above the pool size acts as the size
  for (genvar d = 0; d < NumDomains; d++) begin : g_room
    assign pool_room_o[d] = (use_q[d] < pool_cap_i[d]) && (use_q[d] < pool_cap_t'(NumWaiters));
  end

  assign pool_use_o = use_q;

  assign idle_o = segment_empty && !walk_active_q && !out_valid_q && !(|flushed);

  // Assertions
  `ASU_ASSERT_KNOWN(CmdKnown_A, req_i.cmd)
  `ASU_ASSERT_KNOWN(WakeValidKnown_A, wake_valid_o)
  `ASU_ASSERT_HANDSHAKE(WakeStable_A, wake_valid_o, wake_ready_i, wake_o)
  `ASU_ASSERT_NEVER(AppendFull_A, (req_i.cmd == WAIT_APPEND) && !free_valid_q)
  `ASU_ASSERT_NEVER(AppendNoRoom_A, (req_i.cmd == WAIT_APPEND) && !pool_room_o[req_i.domain])
  `ASU_ASSERT_NEVER(UseUnderflow_A, entry_freed && (use_q[freed_domain] == '0))
  `ASU_ASSERT_NEVER(UseOverflow_A, charge && (use_q[req_i.domain] >= pool_cap_t'(NumWaiters)))
  `ASU_ASSERT(AppendSpacing_A, (req_i.cmd == WAIT_APPEND) |=> (req_i.cmd != WAIT_APPEND))
  `ASU_ASSERT_NEVER(AppendTaken_A,
                    (req_i.cmd == WAIT_APPEND) && (state_q[free_idx_q] != WAITER_FREE))
  `ASU_ASSERT_NEVER(AppendTailStale_A,
                    (req_i.cmd == WAIT_APPEND) && req_i.linked && !match[req_i.tail])
  `ASU_ASSERT_NEVER(PopNotParked_A, (req_i.cmd == WAIT_POP) && !match[req_i.head])
  `ASU_ASSERT_NEVER(SlotOutsidePop_A,
                    (req_i.cmd inside {WAIT_APPEND, WAIT_DETACH, WAIT_FLUSH}) && (req_i.slot != '0))
  `ASU_ASSERT_NEVER(
      SlotInLongSegment_A,
      !segment_empty && (segment_head.head != segment_head.tail) && (segment_head.slot != '0))
  `ASU_ASSERT_NEVER(DetachNotParked_A,
                    (req_i.cmd == WAIT_DETACH) && !(match[req_i.head] && match[req_i.tail]))
  `ASU_ASSERT_NEVER(SegmentOverflow_A, segment_push && segment_full)
  `ASU_ASSERT_NEVER(SegmentCount_A, segment_fill > segment_count_t'(SegmentDepth))
  `ASU_ASSERT_NEVER(WalkNotWaking_A, walk_take && (state_q[walk_cur] != WAITER_WAKING))
  `ASU_ASSERT_NEVER(WalkTailNotWaking_A, walk_take && (state_q[walk_tail] != WAITER_WAKING))
  `ASU_ASSERT_NEVER(FlushNotFlushed_A, flush_take && (state_q[flush_idx] != WAITER_FLUSHED))
  `ASU_ASSERT(SegmentEmpty_A, segment_empty == (segment_fill == '0))

  // The queue holds full for the first cycle after reset
  `ASU_ASSERT(SegmentFull_A, $past(rst_ni)
                             |-> segment_full == (segment_fill == segment_count_t'(SegmentDepth)))

  `ASU_COVER(PoolFull_C, !free_valid_q)
  `ASU_COVER(LongSegment_C, walk_take && walk_active_q)
  `ASU_COVER(FlushWake_C, flush_take)
  `ASU_COVER(FlushBehindWalk_C, load && walk_take && (|flushed))

`ifndef SYNTHESIS
  // Every entry that a segment holds is waking, so the waking entries cover
  // the active segment and at least one entry per queued segment.
  int unsigned waking_count;
  int unsigned free_count;

  always_comb begin
    waking_count = 0;
    free_count   = 0;
    for (int unsigned i = 0; i < NumWaiters; i++) begin
      waking_count += int'(state_q[i] == WAITER_WAKING);
      free_count += int'(state_q[i] == WAITER_FREE);
    end
  end

  `ASU_ASSERT(WakingCovered_A, waking_count >= int'(segment_fill) + int'(walk_active_q))
  `ASU_ASSERT(FreeFlag_A, !free_valid_q |-> free_count <= 1)
  `ASU_ASSERT(IdleNoWaking_A, idle_o |-> (waking_count == 0))

  // The offered entry is free unless the append of the last cycle took it
  `ASU_ASSERT(FreeOffered_A, free_valid_q && $past(req_i.cmd != WAIT_APPEND)
                             |-> state_q[free_idx_q] == WAITER_FREE)

  // Entries of each domain that are not free, and those of them still to be
  // woken
  int unsigned held_count    [NumDomains];
  int unsigned draining_count[NumDomains];

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      held_count[d]     = 0;
      draining_count[d] = 0;
      for (int unsigned i = 0; i < NumWaiters; i++) begin
        if ((domain_q[i] == domain_t'(d)) && (state_q[i] != WAITER_FREE)) begin
          held_count[d]++;
          if (state_q[i] != WAITER_PARKED) begin
            draining_count[d]++;
          end
        end
      end
    end
  end

  pool_use_t acting_cap;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain_check
    assign acting_cap[d] = (pool_cap_i[d] > pool_cap_t'(NumWaiters)) ?
        pool_cap_t'(NumWaiters) : pool_cap_i[d];

    `ASU_ASSERT(UseOccupancy_A, int'(use_q[d]) == held_count[d])
    `ASU_ASSERT(RoomAtCap_A, pool_room_o[d] == (use_q[d] < acting_cap[d]))
    `ASU_ASSERT(UseWithinCap_A, charged[d] |=> use_q[d] <= $past(acting_cap[d]))

    // Room lost at the cap with free entries left, and a cap lowered below use
    `ASU_COVER(CapReached_C, free_valid_q && (acting_cap[d] != '0) && (use_q[d] == acting_cap[d]))
    `ASU_COVER(CapBelowUse_C, use_q[d] > acting_cap[d])
  end

  // The same domain appends again while a detached or flushed list of its own
  // drains behind a held wake
  `ASU_COVER(AppendWhileDraining_C,
             charge && out_valid_q && !wake_ready_i && (draining_count[req_i.domain] >= 2))
  `ASU_COVER(FreeAndAppend_C, charge && entry_freed && (req_i.domain == freed_domain))
`endif

endmodule
