// Formal harness of asu_resp with free producers and a free core

module resp_formal
  import asu_pkg::*;
#(
    parameter int unsigned AluDepth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      alu_valid_i,
    input core_rsp_t alu_rsp_i,
    input logic      wake_valid_i,
    input core_rsp_t wake_rsp_i,
    input logic      sobj_valid_i,
    input core_rsp_t sobj_rsp_i,
    input logic      mon_valid_i,
    input core_rsp_t mon_rsp_i,
    input logic      ing_valid_i,
    input core_rsp_t ing_rsp_i,

    input logic core_rsp_ready_i,

    // The response to follow is picked by a free choice in the cycle it is
    // taken, so every response of every trace gets followed in some trace.
    input logic       choose_i,
    input logic [2:0] choice_i
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned NumProducers = 5;

  // Producers in the order that wins a tie
  localparam int unsigned ProducerAlu = 0;
  localparam int unsigned ProducerWake = 1;
  localparam int unsigned ProducerSobj = 2;
  localparam int unsigned ProducerMon = 3;
  localparam int unsigned ProducerIng = 4;

  // Four queues of FifoDepth, the ALU queue and the output register
  localparam int unsigned HeldMax = AluDepth + 4 * FifoDepth + 1;

  typedef logic [NumProducers-1:0] producer_mask_t;
  typedef logic [4:0] count_t;
  typedef logic [3:0] credit_t;

  // Design under test
  logic      wake_ready;
  logic      sobj_ready;
  logic      mon_ready;
  logic      ing_ready;
  logic      alu_pop;
  logic      alu_sent;
  source_t   alu_sent_source;
  logic      core_rsp_valid;
  core_rsp_t core_rsp;
  logic      idle;

  asu_resp #(
      .AluDepth (AluDepth),
      .IngDepth (FifoDepth),
      .SobjDepth(FifoDepth),
      .WakeDepth(FifoDepth),
      .MonDepth (FifoDepth)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ing_valid_i      (ing_valid_i),
      .ing_ready_o      (ing_ready),
      .ing_rsp_i        (ing_rsp_i),
      .alu_valid_i      (alu_valid_i),
      .alu_rsp_i        (alu_rsp_i),
      .alu_pop_o        (alu_pop),
      .alu_sent_o       (alu_sent),
      .alu_sent_source_o(alu_sent_source),
      .sobj_valid_i     (sobj_valid_i),
      .sobj_ready_o     (sobj_ready),
      .sobj_rsp_i       (sobj_rsp_i),
      .wake_valid_i     (wake_valid_i),
      .wake_ready_o     (wake_ready),
      .wake_rsp_i       (wake_rsp_i),
      .mon_valid_i      (mon_valid_i),
      .mon_ready_o      (mon_ready),
      .mon_rsp_i        (mon_rsp_i),
      .core_rsp_valid_o (core_rsp_valid),
      .core_rsp_ready_i (core_rsp_ready_i),
      .core_rsp_o       (core_rsp),
      .idle_o           (idle)
  );

  // Handshakes
  producer_mask_t taken;
  core_rsp_t      offered[NumProducers];
  logic           sent;

  assign taken[ProducerAlu]    = alu_valid_i;
  assign taken[ProducerWake]   = wake_valid_i && wake_ready;
  assign taken[ProducerSobj]   = sobj_valid_i && sobj_ready;
  assign taken[ProducerMon]    = mon_valid_i && mon_ready;
  assign taken[ProducerIng]    = ing_valid_i && ing_ready;

  assign offered[ProducerAlu]  = alu_rsp_i;
  assign offered[ProducerWake] = wake_rsp_i;
  assign offered[ProducerSobj] = sobj_rsp_i;
  assign offered[ProducerMon]  = mon_rsp_i;
  assign offered[ProducerIng]  = ing_rsp_i;

  assign sent                  = core_rsp_valid && core_rsp_ready_i;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Responses held by the unit, and ALU credits not yet given back
  count_t  held_q;
  credit_t alu_charged_q;
  count_t  taken_count;

  always_comb begin
    taken_count = '0;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      taken_count = taken_count + count_t'(taken[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      alu_charged_q <= '0;
    end else begin
      held_q        <= held_q + taken_count - count_t'(sent);
      alu_charged_q <= alu_charged_q + credit_t'(alu_valid_i) - credit_t'(alu_pop);
    end
  end

  // Previous cycle of every handshake
  logic           core_hold_q;
  producer_mask_t in_hold_q;
  core_rsp_t      core_prev_q;
  core_rsp_t      offered_prev_q[NumProducers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_hold_q <= 1'b0;
      in_hold_q   <= '0;
    end else begin
      core_hold_q             <= core_rsp_valid && !core_rsp_ready_i;
      in_hold_q[ProducerAlu]  <= 1'b0;
      in_hold_q[ProducerWake] <= wake_valid_i && !wake_ready;
      in_hold_q[ProducerSobj] <= sobj_valid_i && !sobj_ready;
      in_hold_q[ProducerMon]  <= mon_valid_i && !mon_ready;
      in_hold_q[ProducerIng]  <= ing_valid_i && !ing_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    core_prev_q    <= core_rsp;
    offered_prev_q <= offered;
  end

  // Followed response. Its place in line is the number of responses held
  // and not leaving this cycle, plus those taken in the same cycle from
  // producers that win the tie.
  logic            tracked_q;
  logic            left_q;
  logic      [2:0] chosen_producer_q;
  core_rsp_t       chosen_q;
  count_t          ahead_q;
  count_t          ahead_at_take_q;
  count_t          ready_cycles_q;
  logic            take;
  count_t          ahead_at_take;

  assign take = !tracked_q && !left_q && choose_i && (choice_i < 3'(NumProducers)) &&
      taken[choice_i];

  always_comb begin
    ahead_at_take = held_q - count_t'(sent);
    for (int unsigned p = 0; p < NumProducers; p++) begin
      if (p < 32'(choice_i)) begin
        ahead_at_take = ahead_at_take + count_t'(taken[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= 1'b0;
      left_q         <= 1'b0;
      ahead_q        <= '0;
      ready_cycles_q <= '0;
    end else if (take) begin
      tracked_q      <= 1'b1;
      ahead_q        <= ahead_at_take;
      ready_cycles_q <= '0;
    end else if (tracked_q) begin
      if (sent) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
          left_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (core_rsp_ready_i) begin
        ready_cycles_q <= ready_cycles_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      chosen_producer_q <= choice_i;
      chosen_q          <= offered[choice_i];
      ahead_at_take_q   <= ahead_at_take;
    end
  end

  // Producer rules. The tracker reserves a place before the ALU answers, and
  // a credit given back can be spent in the same cycle.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume ((alu_charged_q - credit_t'(alu_pop)) < credit_t'(AluDepth) || !alu_valid_i);
    if (in_hold_q[ProducerWake]) begin
      assume (wake_valid_i && (wake_rsp_i == offered_prev_q[ProducerWake]));
    end
    if (in_hold_q[ProducerSobj]) begin
      assume (sobj_valid_i && (sobj_rsp_i == offered_prev_q[ProducerSobj]));
    end
    if (in_hold_q[ProducerMon]) begin
      assume (mon_valid_i && (mon_rsp_i == offered_prev_q[ProducerMon]));
    end
    if (in_hold_q[ProducerIng]) begin
      assume (ing_valid_i && (ing_rsp_i == offered_prev_q[ProducerIng]));
    end
  end

  // Properties
  always_comb begin
    if (!rst_ni) begin
      // Nothing is taken or offered in reset
      assert (!wake_ready && !sobj_ready && !mon_ready && !ing_ready);
      assert (!core_rsp_valid && !alu_pop && !alu_sent);
    end else begin
`ifdef CHECK_FLOW
      // Output holds until its handshake
      if (core_hold_q) begin
        assert (core_rsp_valid && (core_rsp == core_prev_q));
      end

      // Nothing leaves that was not taken, and idle means nothing is held
      assert (held_q <= count_t'(HeldMax));
      assert (idle == (held_q == '0));
      if (core_rsp_valid) begin
        assert (held_q != '0);
      end

      // Every ALU credit comes back once, before the unit is idle again
      if (alu_pop) begin
        assert (alu_charged_q != '0);
      end
      if (alu_sent) begin
        assert (sent);
      end
      if (idle) begin
        assert (alu_charged_q == '0);
      end

      // With ready high the followed response leaves by the cycle after
      // those ahead of it, with one more cycle when the output register
      // was empty
      if (tracked_q) begin
        assert (ready_cycles_q <= ahead_at_take_q + 1'b1);
      end
`endif

`ifdef CHECK_ORDER
      // The followed response stays held until all older ones have left,
      // then leaves unchanged, and the ALU release names its source
      if (tracked_q) begin
        assert (ahead_q < held_q);
        if (sent && (ahead_q == '0)) begin
          assert (core_rsp == chosen_q);
          assert (alu_sent == (chosen_producer_q == 3'(ProducerAlu)));
          if (alu_sent) begin
            assert (alu_sent_source == chosen_q.source);
          end
        end
      end
`endif
    end
  end

`ifdef INVARIANTS
  // Invariants on the unit's own queues. With them the flow properties are
  // 1-inductive, so they hold at every depth.
  `define RESP_FIFO_INVARIANT(fifo, size) \
      assert (6'(fifo.fill_q) <= 6'(size)); \
      assert (6'(fifo.read_ptr_q) < 6'(size)); \
      assert (wrap(6'(fifo.read_ptr_q) + 6'(fifo.fill_q), 6'(size)) == 6'(fifo.write_ptr_q)); \
      assert (fifo.empty_q == (fifo.fill_q == '0)); \
      assert (live_q ? (fifo.full_q == (6'(fifo.fill_q) == 6'(size))) : (fifo.fill_q == '0));

  localparam int unsigned OrderDepth = AluDepth + 4 * FifoDepth;

  function automatic logic [5:0] wrap(logic [5:0] value, logic [5:0] size);
    return (value >= size) ? value - size : value;
  endfunction

  // The full flags are still high in the first cycle after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Queue fills, and the producers named by the order queue entries
  count_t       fill          [NumProducers];
  count_t       fill_sum;
  count_t       listed        [NumProducers];
  logic         entries_named;
  logic   [5:0] position;

  always_comb begin
    fill[0]  = count_t'(dut.g_fifo[0].u_fifo.fill_q);
    fill[1]  = count_t'(dut.g_fifo[1].u_fifo.fill_q);
    fill[2]  = count_t'(dut.g_fifo[2].u_fifo.fill_q);
    fill[3]  = count_t'(dut.g_fifo[3].u_fifo.fill_q);
    fill[4]  = count_t'(dut.g_fifo[4].u_fifo.fill_q);
    fill_sum = '0;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      fill_sum = fill_sum + fill[p];
    end
  end

  always_comb begin
    entries_named = 1'b1;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      listed[p] = '0;
    end
    for (int unsigned i = 0; i < OrderDepth; i++) begin
      position = wrap(6'(i) + 6'(OrderDepth) - 6'(dut.u_order.read_ptr_q), 6'(OrderDepth));
      if (position < 6'(dut.u_order.fill_q)) begin
        if (dut.u_order.storage_q[i] == '0) begin
          entries_named = 1'b0;
        end
        for (int unsigned p = 0; p < NumProducers; p++) begin
          listed[p] = listed[p] + count_t'(dut.u_order.storage_q[i][p]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      `RESP_FIFO_INVARIANT(dut.u_order, OrderDepth)
      `RESP_FIFO_INVARIANT(dut.g_fifo[0].u_fifo, AluDepth)
      `RESP_FIFO_INVARIANT(dut.g_fifo[1].u_fifo, FifoDepth)
      `RESP_FIFO_INVARIANT(dut.g_fifo[2].u_fifo, FifoDepth)
      `RESP_FIFO_INVARIANT(dut.g_fifo[3].u_fifo, FifoDepth)
      `RESP_FIFO_INVARIANT(dut.g_fifo[4].u_fifo, FifoDepth)

      // Every live order entry names a producer, and a producer's bits in
      // the live entries count its queued responses plus a head served
      assert (entries_named);
      for (int unsigned p = 0; p < NumProducers; p++) begin
        assert (listed[p] == fill[p] + count_t'(dut.served_q[p]));
      end
      if (dut.u_order.empty_q) begin
        assert (dut.served_q == '0);
      end else begin
        assert ((dut.served_q & ~dut.order_head) == '0);
        assert ((dut.order_head & ~dut.served_q) != '0);
      end

      // Harness counts against the queues
      assert (held_q == fill_sum + count_t'(dut.out_valid_q));
      assert (alu_charged_q == credit_t'(fill[0]) + credit_t'(dut.alu_pop_q));

      // Every cycle with ready high takes one response off the followed
      // one's place, except a first cycle with the output register empty
      if (tracked_q) begin
        assert (ahead_q < held_q);
        assert (ahead_q <= ahead_at_take_q);
        assert (ahead_at_take_q < count_t'(HeldMax));
        assert (6'(ready_cycles_q) + 6'(ahead_q) <= 6'(ahead_at_take_q) + 6'd1);
        if (!dut.out_valid_q) begin
          assert (ready_cycles_q == '0);
        end
      end
    end
  end

  `undef RESP_FIFO_INVARIANT
`endif

  // Reachable within the bounded depth
  always_comb begin
    if (rst_ni) begin
      for (int unsigned p = 0; p < NumProducers; p++) begin
        cover (tracked_q && sent && (ahead_q == '0) && (chosen_producer_q == 3'(p)));
      end
      cover (held_q == count_t'(HeldMax));
      cover (taken == '1);
      cover (tracked_q && sent && (ahead_q == '0) && (chosen_producer_q == 3'(ProducerIng)) &&
             (ahead_at_take_q >= count_t'(NumProducers - 1)));
      cover (tracked_q && sent && (ahead_q == '0) && (ahead_at_take_q != '0) &&
             (ready_cycles_q == ahead_at_take_q + 1'b1));
      cover (idle && left_q && (alu_charged_q == '0) && (chosen_producer_q == 3'(ProducerAlu)));
    end
  end

endmodule
