// Release channel of the home agent. RELEASE and RECALL_ACK with data wait in a short queue
// that takes up to two messages a cycle, and stale recalls wait in a queue of line
// addresses. One output register feeds the home. A stale acknowledgement goes first when the
// line has no release left in the queue, because the home must see the data before it learns
// that the recall crossed a release.

`include "asu_assert.svh"

module asu_own_release
  import asu_pkg::*;
#(
    parameter int unsigned QueueDepth = ReleaseQueueDepth,
    parameter int unsigned StaleDepth = StaleQueueDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Messages with data
    input  logic      evict_valid_i,
    input  home_rel_t evict_message_i,
    input  logic      give_up_valid_i,
    input  home_rel_t give_up_message_i,
    output logic      space_one_o,
    output logic      space_two_o,

    // Stale recalls
    input logic  stale_valid_i,
    input line_t stale_line_i,

    // Pending release of a line
    input  line_t query_line_i,
    output logic  query_match_o,
    output logic  accept_valid_o,
    output line_t accept_line_o,

    // Home release channel
    output logic      home_release_valid_o,
    input  logic      home_release_ready_i,
    output home_rel_t home_release_o,

    output logic empty_o
);

  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned StaleIdxWidth = $clog2(StaleDepth);
  localparam int unsigned StaleCountWidth = $clog2(StaleDepth + 1);

  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [StaleIdxWidth-1:0] stale_idx_t;
  typedef logic [StaleCountWidth-1:0] stale_count_t;

  function automatic stale_idx_t next_stale(stale_idx_t index);
    return (index == stale_idx_t'(StaleDepth - 1)) ? '0 : index + stale_idx_t'(1);
  endfunction

  // Release queue
  home_rel_t    [QueueDepth-1:0] queue_q;
  logic         [QueueDepth-1:0] queue_valid_q;
  logic         [QueueDepth-1:0] queue_valid_d;
  queue_idx_t                    queue_head_q;
  queue_idx_t                    queue_head_d;
  queue_idx_t                    queue_tail_q;
  queue_idx_t                    queue_tail_d;
  queue_count_t                  queue_count_q;
  queue_count_t                  queue_count_d;
  logic                          first_valid;
  home_rel_t                     first_message;
  logic                          second_valid;
  queue_count_t                  push_count;
  logic                          queue_pop;

  // Stale queue
  line_t        [StaleDepth-1:0] stale_q;
  stale_idx_t                    stale_head_q;
  stale_idx_t                    stale_head_d;
  stale_idx_t                    stale_tail_q;
  stale_idx_t                    stale_tail_d;
  stale_count_t                  stale_count_q;
  stale_count_t                  stale_count_d;
  logic                          stale_blocked;
  logic                          stale_ready;
  logic                          stale_pop;

  // Output register
  logic                          out_valid_q;
  logic                          out_valid_d;
  home_rel_t                     out_q;
  home_rel_t                     out_d;
  logic                          out_free;
  logic                          out_accept;
  logic                          out_pending;

  assign out_accept  = out_valid_q && home_release_ready_i;
  assign out_free    = !out_valid_q || home_release_ready_i;
  assign out_pending = out_valid_q && out_q.has_data;

  // Space is judged on the registered count alone, so a pop in the same cycle is not counted.
  // The count repeats the number of valid bits in a register of its own, which keeps an adder
  // of those bits off the give-up path in asu_own.
  assign space_one_o = queue_count_q <= queue_count_t'(QueueDepth - 1);
  assign space_two_o = queue_count_q <= queue_count_t'(QueueDepth - 2);

  // Pushes
  assign first_valid  = evict_valid_i || give_up_valid_i;
  assign first_message = evict_valid_i ? evict_message_i : give_up_message_i;
  assign second_valid = evict_valid_i && give_up_valid_i;
  assign push_count   = queue_count_t'(first_valid) + queue_count_t'(second_valid);

  // Output selection
  always_comb begin
    stale_blocked = out_pending && (out_q.line == stale_q[stale_head_q]);
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      if (queue_valid_q[e] && queue_q[e].line == stale_q[stale_head_q]) begin
        stale_blocked = 1'b1;
      end
    end
  end

  assign stale_ready = (stale_count_q != '0) && !stale_blocked;
  assign stale_pop   = out_free && stale_ready;
  assign queue_pop   = out_free && !stale_ready && (queue_count_q != '0);

  always_comb begin
    out_valid_d = out_valid_q && !home_release_ready_i;
    out_d       = out_q;
    if (stale_pop) begin
      out_valid_d    = 1'b1;
      out_d          = '0;
      out_d.kind     = HREL_RECALL_ACK;
      out_d.line     = stale_q[stale_head_q];
      out_d.has_data = 1'b0;
    end else if (queue_pop) begin
      out_valid_d = 1'b1;
      out_d       = queue_q[queue_head_q];
    end
  end

  // Release queue pointers
  always_comb begin
    queue_valid_d = queue_valid_q;
    queue_head_d  = queue_head_q;
    queue_tail_d  = queue_tail_q;
    if (queue_pop) begin
      queue_valid_d[queue_head_q] = 1'b0;
      queue_head_d                = queue_head_q + queue_idx_t'(1);
    end
    if (first_valid) begin
      queue_valid_d[queue_tail_q] = 1'b1;
      queue_tail_d                = queue_tail_q + queue_idx_t'(1);
    end
    if (second_valid) begin
      queue_valid_d[queue_tail_q+queue_idx_t'(1)] = 1'b1;
      queue_tail_d                                = queue_tail_q + queue_idx_t'(2);
    end
    queue_count_d = queue_count_q + push_count - queue_count_t'(queue_pop);
  end

  // Stale queue pointers
  always_comb begin
    stale_head_d = stale_head_q;
    stale_tail_d = stale_tail_q;
    if (stale_pop) begin
      stale_head_d = next_stale(stale_head_q);
    end
    if (stale_valid_i) begin
      stale_tail_d = next_stale(stale_tail_q);
    end
    stale_count_d = stale_count_q + stale_count_t'(stale_valid_i) - stale_count_t'(stale_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      stale_head_q  <= '0;
      stale_tail_q  <= '0;
      stale_count_q <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      queue_valid_q <= queue_valid_d;
      queue_head_q  <= queue_head_d;
      queue_tail_q  <= queue_tail_d;
      queue_count_q <= queue_count_d;
      stale_head_q  <= stale_head_d;
      stale_tail_q  <= stale_tail_d;
      stale_count_q <= stale_count_d;
      out_valid_q   <= out_valid_d;
    end
  end

  // Payload registers
  always_ff @(posedge clk_i) begin
    if (first_valid) begin
      queue_q[queue_tail_q] <= first_message;
    end
    if (second_valid) begin
      queue_q[queue_tail_q+queue_idx_t'(1)] <= give_up_message_i;
    end
    if (stale_valid_i) begin
      stale_q[stale_tail_q] <= stale_line_i;
    end
    out_q <= out_d;
  end

  // Pending release lookup. A message accepted in this cycle no longer counts.
  always_comb begin
    query_match_o = out_pending && !home_release_ready_i && (out_q.line == query_line_i);
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      if (queue_valid_q[e] && queue_q[e].line == query_line_i) begin
        query_match_o = 1'b1;
      end
    end
  end

  assign accept_valid_o       = out_accept && out_q.has_data;
  assign accept_line_o        = out_q.line;

  assign home_release_valid_o = out_valid_q;
  assign home_release_o       = out_q;

  assign empty_o              = (queue_count_q == '0) && (stale_count_q == '0) && !out_valid_q;

`ifndef SYNTHESIS
  if ((QueueDepth & (QueueDepth - 1)) != 0 || QueueDepth < 2) begin : g_depth_check
    $error("QueueDepth must be a power of two of at least 2");
  end

  `ASU_ASSERT(QueueNoOverflow_A, queue_count_q + push_count <= queue_count_t'(QueueDepth))
  `ASU_ASSERT(QueueCountValid_A, int'(queue_count_q) == $countones(queue_valid_q))
  `ASU_ASSERT(StaleNoOverflow_A, !stale_valid_i || stale_count_q < stale_count_t'(StaleDepth))
  `ASU_ASSERT(GiveUpNeedsTwo_A, !give_up_valid_i || space_two_o)
  `ASU_ASSERT(EvictNeedsOne_A, !evict_valid_i || space_one_o)
  `ASU_ASSERT(QueueDataOnly_A, !first_valid || first_message.has_data)
  `ASU_ASSERT_HANDSHAKE(ReleaseHandshake_A, home_release_valid_o, home_release_ready_i,
                        home_release_o)
  `ASU_ASSERT_KNOWN(ReleaseValidKnown_A, home_release_valid_o)
  `ASU_ASSERT(ReleasePayloadKnown_A, !home_release_valid_o || !$isunknown(home_release_o))
`endif

endmodule
