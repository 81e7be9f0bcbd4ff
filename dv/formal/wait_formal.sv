// Formal harness of asu_wait driven the way the object engine drives it

module wait_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Compute stage of the engine, narrowed to two objects
    input wait_cmd_e cmd_i,
    input logic      object_i,
    input source_t   source_i,
    input logic      generation_i,
    input logic      error_i,
    input domain_t   domain_i,

    // Pool caps, rewritten in any cycle
    input pool_cap_t [NumDomains-1:0] pool_cap_i,

    // Head lookups of the read stage
    input waiter_idx_t read_head_i,
    input waiter_idx_t write_head_i,

    input logic wake_ready_i
);

  localparam int unsigned NumLists = 2;
  localparam int unsigned SegmentDepth = 4;
  localparam int unsigned SegmentCountWidth = $clog2(SegmentDepth + 1);

  // A released or flushed entry leaves within this many cycles with
  // wake_ready_i high, counted from the cycle after its command
  localparam int unsigned WakeBound = NumWaiters;

  typedef logic list_idx_t;
  typedef logic [5:0] event_t;
  typedef logic [$clog2(WakeBound + 2)-1:0] age_t;
  typedef logic [NumWaiters-1:0] waiter_vec_t;
  typedef pool_cap_t [NumDomains-1:0] pool_use_t;

  // Index of the lowest set bit, isolated by the two's complement trick
  function automatic waiter_idx_t lowest_index(input waiter_vec_t vec);
    waiter_vec_t lowest;
    waiter_idx_t index;
    lowest = vec & (~vec + 1'b1);
    index  = '0;
    for (int unsigned i = 0; i < NumWaiters; i++) begin
      index |= lowest[i] ? waiter_idx_t'(i) : '0;
    end
    return index;
  endfunction

  // Two distinct object indices, held as free constants
  obj_idx_t object_id_q[NumLists];

  always_ff @(posedge clk_i) begin
    object_id_q <= object_id_q;
  end

  // Appends are numbered, and the n-th one carries n as its tag and amount,
  // so a wake names the request it answers
  tag_t          append_count_q;
  event_t        release_count_q;

  // Object records as the engine keeps them
  logic          list_valid_q    [  NumLists];
  waiter_idx_t   head_q          [  NumLists];
  waiter_idx_t   tail_q          [  NumLists];

  // Reference pool
  waiter_state_e ref_state_q     [NumWaiters];
  tag_t          ref_tag_q       [NumWaiters];
  source_t       ref_source_q    [NumWaiters];
  list_idx_t     ref_list_q      [NumWaiters];
  waiter_idx_t   ref_next_q      [NumWaiters];
  event_t        ref_release_q   [NumWaiters];
  logic          ref_generation_q[NumWaiters];
  logic          ref_error_q     [NumWaiters];
  domain_t       ref_domain_q    [NumWaiters];
  age_t          ref_age_q       [NumWaiters];
  waiter_vec_t   ref_free_prev_q;

  // Request as the compute stage builds it
  wait_req_t     req;
  obj_idx_t      obj;

  always_comb begin
    obj     = object_id_q[object_i];
    req     = '0;
    req.cmd = cmd_i;
    case (cmd_i)
      WAIT_APPEND: begin
        req.source = source_i;
        req.domain = domain_i;
        req.tag    = append_count_q;
        req.amount = count_t'(append_count_q);
        req.linked = list_valid_q[object_i];
        req.tail   = tail_q[object_i];
      end
      WAIT_POP: begin
        req.head = head_q[object_i];
      end
      WAIT_DETACH: begin
        req.head       = head_q[object_i];
        req.tail       = tail_q[object_i];
        req.generation = generation_i;
        req.error      = error_i;
      end
      default: ;
    endcase
  end

  // Design under test
  count_t                              read_amount;
  waiter_idx_t                         read_next;
  count_t                              write_amount;
  waiter_idx_t                         write_next;
  logic                                parked_any;
  logic                                free_valid;
  waiter_idx_t                         free_idx;
  logic        [SegmentCountWidth-1:0] segment_room;
  logic                                wake_valid;
  core_rsp_t                           wake;
  logic                                idle;
  logic        [       NumDomains-1:0] pool_room;
  pool_use_t                           pool_use;

  asu_wait #(
      .SegmentDepth(SegmentDepth)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_head_i   (read_head_i),
      .read_amount_o (read_amount),
      .read_next_o   (read_next),
      .write_head_i  (write_head_i),
      .write_amount_o(write_amount),
      .write_next_o  (write_next),
      .obj_i         (obj),
      .req_i         (req),
      .parked_any_o  (parked_any),
      .free_valid_o  (free_valid),
      .free_idx_o    (free_idx),
      .segment_room_o(segment_room),
      .wake_valid_o  (wake_valid),
      .wake_ready_i  (wake_ready_i),
      .wake_o        (wake),
      .pool_cap_i    (pool_cap_i),
      .pool_room_o   (pool_room),
      .pool_use_o    (pool_use),
      .idle_o        (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Last cycle of the command and of the wake handshake
  logic      command_prev_q;
  logic      wake_hold_q;
  core_rsp_t wake_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_prev_q <= 1'b0;
      wake_hold_q    <= 1'b0;
    end else begin
      command_prev_q <= cmd_i != WAIT_NONE;
      wake_hold_q    <= wake_valid && !wake_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wake_prev_q <= wake;
  end

  // Entries of the reference in each state, and the entry a new wake answers
  logic        new_wake;
  waiter_vec_t parked;
  waiter_vec_t released;
  waiter_vec_t flushed;
  waiter_vec_t free_now;
  waiter_vec_t wake_hit;
  waiter_vec_t list_match;
  waiter_idx_t hit_idx;
  logic        hit_earlier;

  assign new_wake = wake_valid && !wake_hold_q;

  for (genvar e = 0; e < NumWaiters; e++) begin : g_ref
    assign parked[e]     = ref_state_q[e] == WAITER_PARKED;
    assign released[e]   = ref_state_q[e] == WAITER_WAKING;
    assign flushed[e]    = ref_state_q[e] == WAITER_FLUSHED;
    assign wake_hit[e]   = new_wake && (released[e] || flushed[e]) && (ref_tag_q[e] == wake.tag);
    assign free_now[e]   = (ref_state_q[e] == WAITER_FREE) || wake_hit[e];
    assign list_match[e] = parked[e] && (ref_list_q[e] == object_i);
  end

  always_comb begin
    hit_idx = '0;
    for (int unsigned e = 0; e < NumWaiters; e++) begin
      hit_idx |= wake_hit[e] ? waiter_idx_t'(e) : '0;
    end
  end

  // Another released entry that is due before the one just woken
  always_comb begin
    hit_earlier = 1'b0;
    for (int unsigned e = 0; e < NumWaiters; e++) begin
      if (released[e] && (waiter_idx_t'(e) != hit_idx) &&
          ({ref_release_q[e], ref_tag_q[e]} < {ref_release_q[hit_idx], ref_tag_q[hit_idx]})) begin
        hit_earlier = 1'b1;
      end
    end
  end

  // Occupancy of each domain in the reference, and its acting cap
  pool_use_t occupancy;
  pool_use_t draining;
  pool_use_t acting_cap;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      occupancy[d] = '0;
      draining[d] = '0;
      acting_cap[d] = (pool_cap_i[d] > pool_cap_t'(NumWaiters)) ?
          pool_cap_t'(NumWaiters) : pool_cap_i[d];
      for (int unsigned e = 0; e < NumWaiters; e++) begin
        if (!free_now[e] && (ref_domain_q[e] == domain_t'(d))) begin
          occupancy[d] += 1'b1;
          if (!parked[e]) begin
            draining[d] += 1'b1;
          end
        end
      end
    end
  end

  // Records and reference pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_count_q  <= '0;
      release_count_q <= '0;
      ref_free_prev_q <= '1;
      for (int unsigned o = 0; o < NumLists; o++) begin
        list_valid_q[o] <= 1'b0;
      end
      for (int unsigned e = 0; e < NumWaiters; e++) begin
        ref_state_q[e] <= WAITER_FREE;
      end
    end else begin
      ref_free_prev_q <= free_now;

      for (int unsigned e = 0; e < NumWaiters; e++) begin
        if (wake_hit[e]) begin
          ref_state_q[e] <= WAITER_FREE;
        end
      end

      case (cmd_i)
        WAIT_APPEND: begin
          append_count_q        <= append_count_q + 1'b1;
          ref_state_q[free_idx] <= WAITER_PARKED;
          tail_q[object_i]      <= free_idx;
          if (!list_valid_q[object_i]) begin
            head_q[object_i]       <= free_idx;
            list_valid_q[object_i] <= 1'b1;
          end
        end
        WAIT_POP: begin
          release_count_q               <= release_count_q + 1'b1;
          ref_state_q[head_q[object_i]] <= WAITER_WAKING;
          if (head_q[object_i] == tail_q[object_i]) begin
            list_valid_q[object_i] <= 1'b0;
          end else begin
            head_q[object_i] <= ref_next_q[head_q[object_i]];
          end
        end
        WAIT_DETACH: begin
          release_count_q        <= release_count_q + 1'b1;
          list_valid_q[object_i] <= 1'b0;
          for (int unsigned e = 0; e < NumWaiters; e++) begin
            if (list_match[e]) begin
              ref_state_q[e] <= WAITER_WAKING;
            end
          end
        end
        WAIT_FLUSH: begin
          list_valid_q[object_i] <= 1'b0;
          for (int unsigned e = 0; e < NumWaiters; e++) begin
            if (list_match[e]) begin
              ref_state_q[e] <= WAITER_FLUSHED;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Entry payload and the age of released and flushed entries, counted in
  // cycles with wake_ready_i high
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumWaiters; e++) begin
      if (wake_ready_i && (ref_age_q[e] != '1)) begin
        ref_age_q[e] <= ref_age_q[e] + 1'b1;
      end
      if ((cmd_i == WAIT_DETACH || cmd_i == WAIT_FLUSH) && list_match[e]) begin
        ref_release_q[e]    <= release_count_q;
        ref_generation_q[e] <= generation_i;
        ref_error_q[e]      <= error_i;
        ref_age_q[e]        <= '0;
      end
    end

    case (cmd_i)
      WAIT_APPEND: begin
        ref_tag_q[free_idx]    <= append_count_q;
        ref_source_q[free_idx] <= source_i;
        ref_domain_q[free_idx] <= domain_i;
        ref_list_q[free_idx]   <= object_i;
        if (list_valid_q[object_i]) begin
          ref_next_q[tail_q[object_i]] <= free_idx;
        end
      end
      WAIT_POP: begin
        ref_release_q[head_q[object_i]]    <= release_count_q;
        ref_generation_q[head_q[object_i]] <= 1'b0;
        ref_error_q[head_q[object_i]]      <= 1'b0;
        ref_age_q[head_q[object_i]]        <= '0;
      end
      default: ;
    endcase
  end

  // Engine rules. Commands come at most every other cycle, a pop or detach
  // finds a list and room in the segment queue, and an append finds a free
  // entry.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (cmd_i inside {WAIT_NONE, WAIT_APPEND, WAIT_POP, WAIT_DETACH, WAIT_FLUSH});
    if (command_prev_q) begin
      assume (cmd_i == WAIT_NONE);
    end
    if (cmd_i == WAIT_APPEND) begin
      assume (free_valid);
    end
    if (cmd_i == WAIT_POP || cmd_i == WAIT_DETACH) begin
      assume (list_valid_q[object_i]);
      assume (segment_room != '0);
    end
    for (int unsigned o = 0; o < NumLists; o++) begin
      for (int unsigned p = o + 1; p < NumLists; p++) begin
        assume (object_id_q[o] != object_id_q[p]);
      end
    end
  end

`ifdef POOL
  // Entries handed out, head lookups and the wake handshake
  always_comb begin
    if (rst_ni) begin
      if (wake_hold_q) begin
        assert (wake_valid && (wake == wake_prev_q));
      end

      // Only a free entry is handed out, and the free flag follows the pool
      if (cmd_i == WAIT_APPEND) begin
        assert (ref_state_q[free_idx] == WAITER_FREE);
      end
      assert (free_valid == (|ref_free_prev_q));
      if (free_valid) begin
        assert (free_idx == lowest_index(ref_free_prev_q));
      end

      if (ref_state_q[read_head_i] == WAITER_PARKED) begin
        assert (read_amount == count_t'(ref_tag_q[read_head_i]));
        if (read_head_i != tail_q[ref_list_q[read_head_i]]) begin
          assert (read_next == ref_next_q[read_head_i]);
        end
      end
      if (ref_state_q[write_head_i] == WAITER_PARKED) begin
        assert (write_amount == count_t'(ref_tag_q[write_head_i]));
        if (write_head_i != tail_q[ref_list_q[write_head_i]]) begin
          assert (write_next == ref_next_q[write_head_i]);
        end
      end
    end
  end
`endif

`ifdef WAKE
  // Every wake answers one released or flushed request, once. A released
  // entry is woken in release order and list order with the status of its
  // release, a flushed one with ERROR.
  always_comb begin
    if (rst_ni) begin
      if (new_wake) begin
        assert (|wake_hit);
        assert (wake.source == ref_source_q[hit_idx]);
        if (released[hit_idx]) begin
          assert (!hit_earlier);
          if (ref_error_q[hit_idx]) begin
            assert ((wake.status == ST_ERROR) && (wake.data == '0));
          end else begin
            assert ((wake.status == ST_OK) && (wake.data == data_t'(ref_generation_q[hit_idx])));
          end
        end else begin
          assert ((wake.status == ST_ERROR) && (wake.data == '0));
        end
      end
    end
  end
`endif

`ifdef BOUND
  // Released and flushed entries leave within the bound
  always_comb begin
    if (rst_ni) begin
      for (int unsigned e = 0; e < NumWaiters; e++) begin
        if (released[e] || flushed[e]) begin
          assert (ref_age_q[e] <= age_t'(WakeBound));
        end
      end
    end
  end
`endif

`ifdef PARKED
  // The object reports parked waiters exactly when its list holds some
  always_comb begin
    if (rst_ni) begin
      assert (parked_any == (|list_match));
    end
  end
`endif

`ifdef IDLE
  // Idle exactly when nothing is left to wake
  always_comb begin
    if (rst_ni) begin
      assert (idle == !(wake_valid || (|released) || (|flushed)));
    end
  end
`endif

`ifdef DOMAIN
  // The engine appends only for a domain with room. The other proofs leave
  // this out, because it only narrows them and slows them down.
  always_comb begin
    if (cmd_i == WAIT_APPEND) begin
      assume (pool_room[domain_i]);
    end
  end

  // Acting cap at the last charge of each domain
  pool_use_t charge_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_cap_q <= '0;
    end else if (cmd_i == WAIT_APPEND) begin
      charge_cap_q[domain_i] <= acting_cap[domain_i];
    end
  end

  // Entries of each domain that are not free, as the pool holds them
  pool_use_t held;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      held[d] = '0;
      for (int unsigned e = 0; e < NumWaiters; e++) begin
        if ((dut.state_q[e] != WAITER_FREE) && (dut.domain_q[e] == domain_t'(d))) begin
          held[d] += 1'b1;
        end
      end
    end
  end

  // Each domain is charged exactly for the entries it holds, and never holds
  // more than the acting cap of its last charge, however the caps move
  always_comb begin
    if (rst_ni) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        assert (pool_use[d] == held[d]);
        assert (pool_room[d] == (held[d] < acting_cap[d]));
        assert (pool_use[d] <= charge_cap_q[d]);
      end
    end
  end
`endif

  // Reachable within the bounded depth
  logic    walked_prev_q;
  event_t  walked_release_q;
  logic    append_prev_q;
  domain_t append_domain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_prev_q <= 1'b0;
    end else begin
      append_prev_q   <= cmd_i == WAIT_APPEND;
      append_domain_q <= domain_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_prev_q <= 1'b0;
    end else if (new_wake) begin
      walked_prev_q    <= released[hit_idx];
      walked_release_q <= ref_release_q[hit_idx];
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (new_wake && released[hit_idx] && walked_prev_q &&
             (walked_release_q == ref_release_q[hit_idx]));
      cover ((cmd_i == WAIT_FLUSH) && (|list_match) && (|released));
      cover (new_wake && flushed[hit_idx] && (|released));
      cover (!free_valid);
      cover (new_wake && released[hit_idx] && ref_error_q[hit_idx]);
      cover (new_wake && released[hit_idx] && (ref_age_q[hit_idx] == age_t'(WakeBound)));
      cover ((cmd_i == WAIT_APPEND) && wake_valid && !wake_ready_i &&
             (draining[domain_i] >= pool_cap_t'(2)));
      cover (append_prev_q && new_wake && (ref_domain_q[hit_idx] == append_domain_q));
      cover (free_valid && (acting_cap[domain_i] != '0) &&
             (occupancy[domain_i] == acting_cap[domain_i]));
      cover (occupancy[domain_i] > acting_cap[domain_i]);
    end
  end

endmodule
