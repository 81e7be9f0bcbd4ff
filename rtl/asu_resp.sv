// Response arbiter of the block.
// Every producer has its own FIFO, and an order queue holds one mask of
// producers for each cycle in which a response arrived, so the heads leave
// oldest first. Responses that arrived in the same cycle leave in the order
// ALU, wake, sobj, mon, ingress. The chosen head goes through an output
// register to the core response port.

`include "asu_assert.svh"

module asu_resp
  import asu_pkg::*;
#(
    // The tracker hands out AluRspDepth credits, so only a proof harness
    // without the tracker may set a smaller ALU queue.
    parameter int unsigned AluDepth  = AluRspDepth,
    parameter int unsigned IngDepth  = 2,
    parameter int unsigned SobjDepth = 2,
    parameter int unsigned WakeDepth = 2,
    parameter int unsigned MonDepth  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      ing_valid_i,
    output logic      ing_ready_o,
    input  core_rsp_t ing_rsp_i,

    input  logic      alu_valid_i,
    input  core_rsp_t alu_rsp_i,
    output logic      alu_pop_o,
    output logic      alu_sent_o,
    output source_t   alu_sent_source_o,

    input  logic      sobj_valid_i,
    output logic      sobj_ready_o,
    input  core_rsp_t sobj_rsp_i,

    input  logic      wake_valid_i,
    output logic      wake_ready_o,
    input  core_rsp_t wake_rsp_i,

    input  logic      mon_valid_i,
    output logic      mon_ready_o,
    input  core_rsp_t mon_rsp_i,

    output logic      core_rsp_valid_o,
    input  logic      core_rsp_ready_i,
    output core_rsp_t core_rsp_o,

    output logic idle_o
);

  // Producers, highest priority first
  localparam int unsigned NumProducers = 5;
  localparam int unsigned ProducerAlu = 0;
  localparam int unsigned ProducerWake = 1;
  localparam int unsigned ProducerSobj = 2;
  localparam int unsigned ProducerMon = 3;
  localparam int unsigned ProducerIng = 4;

  localparam int unsigned FifoDepth[NumProducers] = '{
      AluDepth,
      WakeDepth,
      SobjDepth,
      MonDepth,
      IngDepth
  };

  // The ALU has no ready because the tracker reserves its space
  localparam logic [NumProducers-1:0] HasReady = ~(NumProducers'(1) << ProducerAlu);

  // Every queued response belongs to one mask, so the order queue never
  // needs more entries than the FIFOs together.
  localparam int unsigned OrderDepth = AluDepth + WakeDepth + SobjDepth + MonDepth + IngDepth;

  localparam int unsigned RspWidth = $bits(core_rsp_t);
  localparam int unsigned FillWidth = $clog2(OrderDepth + 1);

  typedef logic [NumProducers-1:0] producer_mask_t;
  typedef logic [RspWidth-1:0] rsp_bits_t;
  typedef logic [FillWidth-1:0] fill_t;

  producer_mask_t                    in_valid;
  core_rsp_t      [NumProducers-1:0] in_rsp;
  producer_mask_t                    push;
  producer_mask_t                    pop;
  producer_mask_t                    full;
  producer_mask_t                    empty;
  core_rsp_t      [NumProducers-1:0] head;
  fill_t          [NumProducers-1:0] fill;

  // Producer FIFOs
  assign in_valid[ProducerAlu] = alu_valid_i;
  assign in_valid[ProducerWake] = wake_valid_i;
  assign in_valid[ProducerSobj] = sobj_valid_i;
  assign in_valid[ProducerMon] = mon_valid_i;
  assign in_valid[ProducerIng] = ing_valid_i;

  assign in_rsp[ProducerAlu] = alu_rsp_i;
  assign in_rsp[ProducerWake] = wake_rsp_i;
  assign in_rsp[ProducerSobj] = sobj_rsp_i;
  assign in_rsp[ProducerMon] = mon_rsp_i;
  assign in_rsp[ProducerIng] = ing_rsp_i;

  assign push = in_valid & ~(full & HasReady);

  for (genvar p = 0; p < NumProducers; p++) begin : g_fifo
    logic [$clog2(FifoDepth[p] + 1)-1:0] fifo_fill;

    asu_fifo #(
        .Depth  (FifoDepth[p]),
        .entry_t(core_rsp_t)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[p]),
        .data_i (in_rsp[p]),
        .full_o (full[p]),
        .pop_i  (pop[p]),
        .data_o (head[p]),
        .empty_o(empty[p]),
        .fill_o (fifo_fill)
    );

    assign fill[p] = fill_t'(fifo_fill);
  end

  assign wake_ready_o = !full[ProducerWake];
  assign sobj_ready_o = !full[ProducerSobj];
  assign mon_ready_o  = !full[ProducerMon];
  assign ing_ready_o  = !full[ProducerIng];

  // Order queue
  logic           order_pop;
  logic           order_full;
  logic           order_empty;
  producer_mask_t order_head;
  fill_t          order_fill;

  asu_fifo #(
      .Depth  (OrderDepth),
      .entry_t(producer_mask_t)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (|push),
      .data_i (push),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .fill_o (order_fill)
  );

  // Oldest group, lowest producer index first
  producer_mask_t served_q;
  producer_mask_t served_d;
  producer_mask_t waiting;
  producer_mask_t pick;
  logic           last;
  logic           send;
  logic           out_valid_q;
  logic           out_alu_q;
  core_rsp_t      out_rsp_q;
  rsp_bits_t      selected;

  assign waiting   = order_empty ? '0 : (order_head & ~served_q);
  assign pick      = waiting & (~waiting + 1'b1);
  assign last      = (waiting & ~pick) == '0;
  assign send      = !order_empty && (!out_valid_q || core_rsp_ready_i);

  assign pop       = send ? pick : '0;
  assign order_pop = send && last;

  always_comb begin
    served_d = served_q;
    if (send) begin
      served_d = last ? '0 : (served_q | pick);
    end
  end

  always_comb begin
    selected = '0;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      selected = selected | (rsp_bits_t'(head[p]) & {RspWidth{pick[p]}});
    end
  end

  // Output register
  logic alu_pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q    <= '0;
      out_valid_q <= 1'b0;
      out_alu_q   <= 1'b0;
      alu_pop_q   <= 1'b0;
    end else begin
      served_q  <= served_d;
      alu_pop_q <= pop[ProducerAlu];
      if (!out_valid_q || core_rsp_ready_i) begin
        out_valid_q <= send;
        out_alu_q   <= pop[ProducerAlu];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_rsp_q <= core_rsp_t'(selected);
    end
  end

  assign core_rsp_valid_o  = out_valid_q;
  assign core_rsp_o        = out_rsp_q;
  assign idle_o            = order_empty && !out_valid_q;

  // The credit goes back a cycle after the pop, which is always safe for
  // the tracker and keeps alu_pop_o on a flop.
  assign alu_pop_o         = alu_pop_q;

  // An ALU response that leaves the block ends its source's quota charge
  assign alu_sent_o        = out_valid_q && core_rsp_ready_i && out_alu_q;
  assign alu_sent_source_o = out_rsp_q.source;

  // The order queue is sized to never fill, so its count is not needed
  logic unused_fill;
  assign unused_fill = ^order_fill;

  // Assertions
  `ASU_ASSERT_HANDSHAKE(CoreRspStable_A, core_rsp_valid_o, core_rsp_ready_i, core_rsp_o)
  `ASU_ASSERT_HANDSHAKE(IngStable_A, ing_valid_i, ing_ready_o, ing_rsp_i)
  `ASU_ASSERT_HANDSHAKE(SobjStable_A, sobj_valid_i, sobj_ready_o, sobj_rsp_i)
  `ASU_ASSERT_HANDSHAKE(WakeStable_A, wake_valid_i, wake_ready_o, wake_rsp_i)
  `ASU_ASSERT_HANDSHAKE(MonStable_A, mon_valid_i, mon_ready_o, mon_rsp_i)
  `ASU_ASSERT_KNOWN(InValidKnown_A, {in_valid, core_rsp_ready_i})
  `ASU_ASSERT_NEVER(AluOverflow_A, alu_valid_i && full[ProducerAlu])
  `ASU_ASSERT_NEVER(OrderOverflow_A, (|push) && order_full)
  `ASU_ASSERT_NEVER(OrderHeadEmpty_A, !order_empty && (waiting == '0))
  `ASU_ASSERT_NEVER(OrderHeadStale_A, (waiting & empty) != '0)
  `ASU_ASSERT_NEVER(Stranded_A, order_empty && !(&empty))
  `ASU_COVER(SameCyclePushes_C, !$onehot0(push))
  `ASU_COVER(AluFull_C, full[ProducerAlu])

`ifndef SYNTHESIS
  // Every pushed response leaves exactly once. The responses taken in and not
  // yet handed out must be those in the FIFOs and the output register.
  localparam int TallyWidth = $clog2(OrderDepth + 2);

  logic [TallyWidth-1:0] outstanding_q;
  logic [TallyWidth-1:0] queued_q;
  logic [TallyWidth-1:0] push_count;
  logic [TallyWidth-1:0] pop_count;
  logic [TallyWidth-1:0] sent_count;

  always_comb begin
    push_count = '0;
    pop_count  = '0;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      push_count = push_count + TallyWidth'(push[p]);
      pop_count  = pop_count + TallyWidth'(pop[p]);
    end
  end

  assign sent_count = TallyWidth'(core_rsp_valid_o && core_rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      queued_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + push_count - sent_count;
      queued_q      <= queued_q + push_count - pop_count;
    end
  end

  `ASU_ASSERT(OutstandingTally_A, outstanding_q == queued_q + TallyWidth'(out_valid_q))
  `ASU_ASSERT(QueuedEmpty_A, (queued_q == '0) == order_empty)
  `ASU_ASSERT(QueuedBound_A, queued_q <= TallyWidth'(OrderDepth))
  `ASU_ASSERT(IdleEmpty_A, idle_o == (outstanding_q == '0))

  // A queued response keeps the output valid in the next cycle, so with
  // ready high one response leaves in every cycle
  `ASU_ASSERT(NoBubble_A, (queued_q != '0) |=> core_rsp_valid_o)

  // Age tickets. A response gets the next number in leaving order when it is
  // pushed, with producers of one cycle numbered by priority, and every pop
  // must carry the number due next. A ticket follows its response through a
  // shadow FIFO of the same depth.
  typedef logic [TallyWidth-1:0] ticket_t;

  ticket_t                           next_ticket_q;
  ticket_t                           due_ticket_q;
  ticket_t        [NumProducers-1:0] ticket_in;
  ticket_t        [NumProducers-1:0] ticket_head;
  producer_mask_t                    ticket_full;
  producer_mask_t                    ticket_empty;
  fill_t          [NumProducers-1:0] ticket_fill;

  always_comb begin
    ticket_t ticket;
    ticket = next_ticket_q;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      ticket_in[p] = ticket;
      ticket       = ticket + TallyWidth'(push[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_ticket_q <= '0;
      due_ticket_q  <= '0;
    end else begin
      next_ticket_q <= next_ticket_q + push_count;
      due_ticket_q  <= due_ticket_q + pop_count;
    end
  end

  for (genvar p = 0; p < NumProducers; p++) begin : g_ticket
    logic [$clog2(FifoDepth[p] + 1)-1:0] fifo_fill;

    asu_fifo #(
        .Depth  (FifoDepth[p]),
        .entry_t(ticket_t)
    ) u_ticket (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[p]),
        .data_i (ticket_in[p]),
        .full_o (ticket_full[p]),
        .pop_i  (pop[p]),
        .data_o (ticket_head[p]),
        .empty_o(ticket_empty[p]),
        .fill_o (fifo_fill)
    );

    assign ticket_fill[p] = fill_t'(fifo_fill);

    `ASU_ASSERT(PopInAge_A, !pop[p] || (ticket_head[p] == due_ticket_q))
  end

  `ASU_ASSERT(PopOneHot_A, $onehot0(pop))
  `ASU_ASSERT(TicketShadow_A,
              (ticket_full == full) && (ticket_empty == empty) && (ticket_fill == fill))
`endif

endmodule
