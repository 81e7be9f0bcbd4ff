// Read half of the doorbell port.
// Every read beat is one object read at the engine, and its R beat is queued
// when the result comes back. The engine result has no ready, so we count the
// R queue entries and the reads in flight together and issue a beat only
// while that count leaves room for it.

`include "asu_assert.svh"

module asu_dma_read
  import asu_pkg::*;
#(
    parameter int unsigned ArDepth = 2,
    parameter int unsigned RDepth = 2,
    parameter int unsigned TicketWidth = AxiIdWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t                   obj_base_i,
    input domain_t [NumAxiIds-1:0] id_domain_i,
    input logic                    accept_i,

    // AXI read channels
    input  logic    axi_ar_valid_i,
    output logic    axi_ar_ready_o,
    input  axi_ax_t axi_ar_i,
    output logic    axi_r_valid_o,
    input  logic    axi_r_ready_i,
    output axi_r_t  axi_r_o,

    // Slot arbitration
    output logic next_ok_o,
    output logic next_port_o,
    input  logic slot_i,

    // Object engine
    output logic                       issue_o,
    output obj_idx_t                   issue_obj_o,
    output domain_t                    issue_domain_o,
    output logic     [TicketWidth-1:0] issue_ticket_o,
    input  logic                       rsp_valid_i,
    input  logic     [TicketWidth-1:0] rsp_ticket_i,
    input  logic                       rsp_fail_i,
    input  data_t                      rsp_data_i,

    // Error log
    output logic  log_o,
    output addr_t log_addr_o,

    output logic idle_o
);

  localparam int unsigned UsedWidth = $clog2(RDepth + 1);

  typedef logic [UsedWidth-1:0] used_t;

  typedef struct packed {
    axi_id_t id;
    logic    last;
  } ticket_t;

  // Burst sequencer
  logic      step;
  logic      beat_valid;
  logic      beat_next_valid;
  logic      beat_first;
  logic      beat_last;
  axi_id_t   beat_id;
  domain_t   beat_domain;
  axi_resp_e burst_resp;
  logic      beat_fail;
  obj_idx_t  beat_obj;
  addr_t     beat_addr;
  logic      queue_idle;

  asu_dma_burst #(
      .Depth(ArDepth)
  ) u_burst (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .obj_base_i       (obj_base_i),
      .id_domain_i      (id_domain_i),
      .accept_i         (accept_i),
      .ax_valid_i       (axi_ar_valid_i),
      .ax_ready_o       (axi_ar_ready_o),
      .ax_i             (axi_ar_i),
      .step_i           (step),
      .beat_valid_o     (beat_valid),
      .beat_next_valid_o(beat_next_valid),
      .beat_first_o     (beat_first),
      .beat_last_o      (beat_last),
      .beat_id_o        (beat_id),
      .beat_domain_o    (beat_domain),
      .burst_resp_o     (burst_resp),
      .beat_fail_o      (beat_fail),
      .beat_obj_o       (beat_obj),
      .log_addr_o       (beat_addr),
      .idle_o           (queue_idle)
  );

  // Beat step. A beat answered here must wait until no read is in flight,
  // because its R beat would otherwise pass theirs.
  used_t   used_q;
  used_t   used_d;
  used_t   flight_q;
  used_t   flight_d;
  logic    refused;
  logic    engine;
  logic    local_beat;
  ticket_t ticket;

  assign refused = burst_resp != AXI_RESP_OKAY;
  assign engine = !refused && !beat_fail;
  assign step = slot_i && (used_q != used_t'(RDepth)) && (engine || (flight_q == '0));
  assign local_beat = step && !engine;

  assign ticket.id = beat_id;
  assign ticket.last = beat_last;

  assign issue_o = step && engine;
  assign issue_obj_o = beat_obj;
  assign issue_domain_o = beat_domain;
  assign issue_ticket_o = ticket;

  assign log_o = step && (refused ? beat_first : beat_fail);
  assign log_addr_o = beat_addr;

  // R queue
  ticket_t rsp_ticket;
  axi_r_t  r_entry;
  logic    r_push;
  logic    r_pop;
  logic    r_full;
  logic    r_empty;
  used_t   r_fill;

  assign rsp_ticket = ticket_t'(rsp_ticket_i);
  assign r_push = rsp_valid_i || local_beat;

  always_comb begin
    if (rsp_valid_i) begin
      r_entry.id   = rsp_ticket.id;
      r_entry.data = rsp_fail_i ? '0 : rsp_data_i;
      r_entry.resp = rsp_fail_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_entry.last = rsp_ticket.last;
    end else begin
      r_entry.id   = beat_id;
      r_entry.data = '0;
      r_entry.resp = refused ? burst_resp : AXI_RESP_SLVERR;
      r_entry.last = beat_last;
    end
  end

  axi_r_t r_head;

  asu_fifo #(
      .Depth  (RDepth),
      .entry_t(axi_r_t)
  ) u_r_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_push),
      .data_i (r_entry),
      .full_o (r_full),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .fill_o (r_fill)
  );

  // The queue entries have no reset, so RRESP and RLAST are held at OKAY and
  // 0 while the queue is empty. They are then known from reset on, which AXI
  // does not ask for but the integration's X checks do.
  always_comb begin
    axi_r_o = r_head;
    if (r_empty) begin
      axi_r_o.resp = AXI_RESP_OKAY;
      axi_r_o.last = 1'b0;
    end
  end

  assign axi_r_valid_o = !r_empty;
  assign r_pop = axi_r_valid_o && axi_r_ready_i;

  // Room in the R queue, reads in flight included. We keep this sum in its own
  // register, so that no adder of the queue fill and the reads in flight sits
  // on the slot arbiter path.
  assign used_d = used_q + used_t'(step) - used_t'(r_pop);
  assign flight_d = flight_q + used_t'(issue_o) - used_t'(rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      flight_q <= '0;
    end else begin
      used_q   <= used_d;
      flight_q <= flight_d;
    end
  end

  assign next_ok_o = beat_next_valid && (used_d != used_t'(RDepth)) &&
      (!refused || (flight_d == '0));
  assign next_port_o = !refused;

  assign idle_o = queue_idle && (used_q == '0);

  // Assertions
  `ASU_ASSERT_HANDSHAKE(RStable_A, axi_r_valid_o, axi_r_ready_i, axi_r_o)
  `ASU_ASSERT_KNOWN(RReadyKnown_A, axi_r_ready_i)
  `ASU_ASSERT_KNOWN(RValidKnown_A, axi_r_valid_o)
  `ASU_ASSERT_NEVER(SlotWithoutBurst_A, slot_i && !beat_valid)
  `ASU_ASSERT_NEVER(RQueueOverflow_A, r_push && r_full)
  `ASU_ASSERT_NEVER(TwoPushes_A, rsp_valid_i && local_beat)
  `ASU_ASSERT_NEVER(RspWithoutRead_A, rsp_valid_i && (flight_q == '0))
  `ASU_ASSERT_NEVER(UsedOverflow_A, used_q > used_t'(RDepth))
  `ASU_ASSERT_NEVER(FlightAboveUsed_A, flight_q > used_q)
  `ASU_ASSERT(UsedIsQueueAndFlight_A, used_q == r_fill + flight_q)
  `ASU_COVER(EngineRead_C, issue_o)
  `ASU_COVER(RefusedRead_C, local_beat && refused)
  `ASU_COVER(FailedRead_C, rsp_valid_i && rsp_fail_i)
  `ASU_COVER(LocalWaits_C, slot_i && !engine && (flight_q != '0))
  `ASU_COVER(RStalled_C, axi_r_valid_o && !axi_r_ready_i)
  `ASU_COVER(RoomFull_C, beat_valid && (used_q == used_t'(RDepth)))

`ifndef SYNTHESIS
  // Every read burst returns len + 1 beats on its own ID, the last one marked
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowIdxWidth = $clog2(ShadowDepth);

  typedef logic [ShadowIdxWidth-1:0] shadow_idx_t;
  typedef logic [$bits(axi_ar_i.len)-1:0] len_t;

  axi_id_t     [ ShadowDepth-1:0] shadow_id_q;
  len_t        [ ShadowDepth-1:0] shadow_len_q;
  shadow_idx_t                    shadow_head_q;
  shadow_idx_t                    shadow_tail_q;
  logic        [ShadowIdxWidth:0] shadow_fill_q;
  len_t                           shadow_beat_q;
  logic                           ar_fire;
  logic                           r_done;

  assign ar_fire = axi_ar_valid_i && axi_ar_ready_o;
  assign r_done  = r_pop && axi_r_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_id_q   <= '0;
      shadow_len_q  <= '0;
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      shadow_fill_q <= '0;
      shadow_beat_q <= '0;
    end else begin
      if (ar_fire) begin
        shadow_id_q[shadow_tail_q]  <= axi_ar_i.id;
        shadow_len_q[shadow_tail_q] <= axi_ar_i.len;
        shadow_tail_q               <= shadow_tail_q + 1'b1;
      end
      if (r_done) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      shadow_fill_q <= shadow_fill_q + (ShadowIdxWidth + 1)'(ar_fire) -
          (ShadowIdxWidth + 1)'(r_done);
      if (r_pop) begin
        shadow_beat_q <= axi_r_o.last ? '0 : shadow_beat_q + 1'b1;
      end
    end
  end

  `ASU_ASSERT_NEVER(ShadowOverflow_A,
                    ar_fire && (shadow_fill_q == (ShadowIdxWidth + 1)'(ShadowDepth)))
  `ASU_ASSERT_NEVER(RWithoutAr_A, r_pop && (shadow_fill_q == '0))
  `ASU_ASSERT(RLastOnFinalBeat_A,
              r_pop |-> (axi_r_o.last == (shadow_beat_q == shadow_len_q[shadow_head_q])))
  `ASU_ASSERT(RIdInOrder_A, r_pop |-> (axi_r_o.id == shadow_id_q[shadow_head_q]))
`endif

endmodule
