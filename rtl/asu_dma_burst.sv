// Address queue and beat sequencer of one direction of the doorbell port.
// Each accepted AW or AR is decoded at once (window, size, burst type and the
// domain of its ID) and queued. The head of the queue is the burst being
// served, and we walk its beat addresses with a beat counter and a window
// offset until the last beat pops it.

`include "asu_assert.svh"

module asu_dma_burst
  import asu_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t                   obj_base_i,
    input domain_t [NumAxiIds-1:0] id_domain_i,
    input logic                    accept_i,

    // AXI address channel
    input  logic    ax_valid_i,
    output logic    ax_ready_o,
    input  axi_ax_t ax_i,

    // Head burst and its current beat
    input  logic      step_i,
    output logic      beat_valid_o,
    output logic      beat_next_valid_o,
    output logic      beat_first_o,
    output logic      beat_last_o,
    output axi_id_t   beat_id_o,
    output domain_t   beat_domain_o,
    output axi_resp_e burst_resp_o,
    output logic      beat_fail_o,
    output obj_idx_t  beat_obj_o,
    output addr_t     log_addr_o,

    output logic idle_o
);

  localparam int unsigned WordBit = $clog2(ObjStrideBytes);
  localparam int unsigned LaneBytes = 4;
  localparam int unsigned LaneOffsetWidth = $clog2(LaneBytes);
  localparam int unsigned LaneWidth = ObjWindowOffsetWidth - LaneOffsetWidth;
  localparam int unsigned LanesPerWord = WordBytes / LaneBytes;
  localparam int unsigned QueueFillWidth = $clog2(Depth + 1);

  typedef logic [ObjWindowOffsetWidth-1:0] offset_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [$bits(ax_i.len)-1:0] len_t;
  typedef logic [$bits(ax_i.size)-1:0] size_t;
  typedef logic [QueueFillWidth-1:0] queue_fill_t;

  // AXI size codes of a 4-byte and an 8-byte beat
  localparam size_t SizeLane = size_t'(LaneOffsetWidth);
  localparam size_t SizeWord = size_t'($clog2(WordBytes));

  typedef struct packed {
    axi_id_t   id;
    domain_t   domain;
    addr_t     addr;
    len_t      len;
    logic      wide;
    logic      fixed;
    axi_resp_e resp;
  } burst_t;

  // Decode at acceptance
  burst_t incoming;
  logic   in_window;
  logic   size_ok;
  logic   type_ok;

  assign in_window = ax_i.addr[AddrWidth-1:ObjWindowOffsetWidth] ==
      obj_base_i[AddrWidth-1:ObjWindowOffsetWidth];
  assign size_ok = (ax_i.size == SizeLane) || (ax_i.size == SizeWord);
  assign type_ok = (ax_i.burst == AXI_BURST_INCR) || (ax_i.burst == AXI_BURST_FIXED);

  always_comb begin
    incoming.id     = ax_i.id;
    incoming.domain = id_domain_i[ax_i.id];
    incoming.addr   = ax_i.addr;
    incoming.len    = ax_i.len;
    incoming.wide   = ax_i.size == SizeWord;
    incoming.fixed  = ax_i.burst == AXI_BURST_FIXED;
    if (!in_window) begin
      incoming.resp = AXI_RESP_DECERR;
    end else if (!size_ok || !type_ok) begin
      incoming.resp = AXI_RESP_SLVERR;
    end else begin
      incoming.resp = AXI_RESP_OKAY;
    end
  end

  // Address queue
  logic        queue_full;
  logic        queue_empty;
  queue_fill_t queue_fill;
  logic        push;
  logic        pop;
  burst_t      head;

  assign push = ax_valid_i && ax_ready_o;

  asu_fifo #(
      .Depth  (Depth),
      .entry_t(burst_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (incoming),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(queue_empty),
      .fill_o (queue_fill)
  );

  assign ax_ready_o = accept_i && !queue_full;

  // Beat walk
  len_t    beat_q;
  offset_t offset_q;
  logic    past_q;
  logic    first;
  logic    last;
  offset_t offset;
  logic    past;
  lane_t   lane_base;
  lane_t   lane_next;
  lane_t   lane_step;
  logic    carry;

  assign first = beat_q == '0;
  assign last = beat_q == head.len;
  assign offset = first ? head.addr[ObjWindowOffsetWidth-1:0] : offset_q;
  assign past = !first && past_q;

  // An 8-byte beat steps two lanes from its aligned address, a 4-byte beat one
  assign lane_base = offset[ObjWindowOffsetWidth-1:LaneOffsetWidth] & ~lane_t'(head.wide);
  assign lane_step = head.wide ? lane_t'(LanesPerWord) : lane_t'(1);
  assign {carry, lane_next} = {1'b0, lane_base} + {1'b0, lane_step};

  assign pop = step_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      offset_q <= '0;
      past_q   <= 1'b0;
    end else if (step_i) begin
      beat_q <= last ? '0 : beat_q + 1'b1;
      if (!head.fixed) begin
        offset_q <= {lane_next, LaneOffsetWidth'(0)};
        past_q   <= past || carry;
      end else begin
        offset_q <= offset;
        past_q   <= past;
      end
    end
  end

  // An INCR burst can run past the window end when the window is the lower
  // half of a 4 KiB page. Those beats fail instead of wrapping to object 0,
  // and so does an index that the reduced build does not hold.
  obj_window_idx_t window_idx;

  assign window_idx = offset[ObjWindowOffsetWidth-1:WordBit];

  assign beat_valid_o = !queue_empty;
  assign beat_next_valid_o = !queue_empty && !pop;
  assign beat_first_o = first;
  assign beat_last_o = last;
  assign beat_id_o = head.id;
  assign beat_domain_o = head.domain;
  assign burst_resp_o = head.resp;
  assign beat_fail_o = past || (32'(window_idx) >= NumObjects);
  assign beat_obj_o = obj_idx_t'(window_idx);

  // A refused burst logs its start address, a failed beat its own address
  always_comb begin
    log_addr_o = head.addr;
    if (head.resp == AXI_RESP_OKAY) begin
      log_addr_o[ObjWindowOffsetWidth-1:0] = offset;
      log_addr_o[ObjWindowOffsetWidth] = head.addr[ObjWindowOffsetWidth] || past;
    end
  end

  assign idle_o = queue_empty;

  // Attributes and the low base bits have no meaning here
  logic unused_ax;
  assign unused_ax = ^{ax_i.lock, ax_i.cache, ax_i.prot, ax_i.qos,
                       obj_base_i[ObjWindowOffsetWidth-1:0], queue_fill};

  // Assertions
  `ASU_ASSERT_HANDSHAKE(AxStable_A, ax_valid_i, ax_ready_o, ax_i)
  `ASU_ASSERT_KNOWN(AxValidKnown_A, ax_valid_i)
  `ASU_ASSERT_NEVER(StepEmpty_A, step_i && queue_empty)
  `ASU_ASSERT_NEVER(AcceptClosed_A, push && !accept_i)
  `ASU_COVER(Decerr_C, push && incoming.resp == AXI_RESP_DECERR)
  `ASU_COVER(Slverr_C, push && incoming.resp == AXI_RESP_SLVERR)
  `ASU_COVER(PastWindow_C, step_i && past && head.resp == AXI_RESP_OKAY)
  `ASU_COVER(LongBurst_C, pop && head.len == '1)
  `ASU_COVER(QueueFull_C, queue_full && accept_i)

  // A burst keeps the domain it was accepted with, whatever the map does later
  `ASU_ASSERT(DomainSteady_A, (beat_valid_o && !pop) |=> (beat_domain_o == $past(beat_domain_o)))
  `ASU_COVER(TwoDomainsQueued_C, push && !queue_empty && (incoming.domain != head.domain))

endmodule
