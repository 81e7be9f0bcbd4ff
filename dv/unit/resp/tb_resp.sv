// Unit testbench of asu_resp

module tb_resp;
  import asu_pkg::*;

  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned NumProducers = 5;

  // Producer numbers in the order that wins a tie
  localparam int unsigned ProducerAlu = 0;
  localparam int unsigned ProducerWake = 1;
  localparam int unsigned ProducerSobj = 2;
  localparam int unsigned ProducerMon = 3;
  localparam int unsigned ProducerIng = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic      [NumProducers-1:0] in_valid;
  core_rsp_t [NumProducers-1:0] in_rsp;
  logic      [NumProducers-1:0] in_ready;
  logic                         alu_pop;
  logic                         core_valid;
  logic                         core_ready;
  core_rsp_t                    core_rsp;
  logic                         idle;

  assign in_ready[ProducerAlu] = 1'b1;

  asu_resp dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ing_valid_i     (in_valid[ProducerIng]),
      .ing_ready_o     (in_ready[ProducerIng]),
      .ing_rsp_i       (in_rsp[ProducerIng]),
      .alu_valid_i     (in_valid[ProducerAlu]),
      .alu_rsp_i       (in_rsp[ProducerAlu]),
      .alu_pop_o       (alu_pop),
      .sobj_valid_i    (in_valid[ProducerSobj]),
      .sobj_ready_o    (in_ready[ProducerSobj]),
      .sobj_rsp_i      (in_rsp[ProducerSobj]),
      .wake_valid_i    (in_valid[ProducerWake]),
      .wake_ready_o    (in_ready[ProducerWake]),
      .wake_rsp_i      (in_rsp[ProducerWake]),
      .mon_valid_i     (in_valid[ProducerMon]),
      .mon_ready_o     (in_ready[ProducerMon]),
      .mon_rsp_i       (in_rsp[ProducerMon]),
      .core_rsp_valid_o(core_valid),
      .core_rsp_ready_i(core_ready),
      .core_rsp_o      (core_rsp),
      .idle_o          (idle)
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

  // Test state
  string                          test_name;
  int unsigned                    seed;
  int unsigned                    cycle;
  int unsigned                    errors;
  core_rsp_t                      expected        [           $];
  logic        [NumProducers-1:0] accepted;
  int unsigned                    sequence_number [NumProducers];
  int unsigned                    offer_percent   [NumProducers];
  int unsigned                    ready_percent;
  int unsigned                    stall_left;
  int unsigned                    credits;
  int unsigned                    target;
  int unsigned                    pushed;
  int unsigned                    delivered;
  int unsigned                    alu_pushed;
  int unsigned                    alu_popped;
  int unsigned                    resets_left;
  int unsigned                    reset_countdown;

  // Coverage tallies
  int unsigned                    count_ties;
  int unsigned                    count_alu_full;
  int unsigned                    count_refused;
  logic                           tie_pairs       [NumProducers] [NumProducers];

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      finish_test();
    end
  endtask

  task automatic finish_test();
    $display("pushed %0d, delivered %0d, ties %0d, ALU out of credit %0d, refused %0d", pushed,
             delivered, count_ties, count_alu_full, count_refused);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // Each response carries its producer and a running number in its data, so
  // a lost, doubled or reordered response shows up at once.
  function automatic core_rsp_t make_rsp(int unsigned producer);
    core_rsp_t item;

    item.data   = {8'(producer), 24'(rand64()), 32'(sequence_number[producer])};
    item.status = status_e'(rand_below(5));
    item.source = source_t'(rand64());
    item.tag    = tag_t'(rand64());
    sequence_number[producer]++;
    return item;
  endfunction

  // Producers. A refused offer is held unchanged until it is taken.
  task automatic drive_producers();
    for (int unsigned p = 0; p < NumProducers; p++) begin
      if (p == ProducerAlu) begin
        in_valid[p] = 1'b0;
        if (credits != 0 && pushed < target && chance(offer_percent[p])) begin
          in_valid[p] = 1'b1;
          in_rsp[p]   = make_rsp(p);
          credits--;
        end
      end else if (!in_valid[p]) begin
        if (pushed < target && chance(offer_percent[p])) begin
          in_valid[p] = 1'b1;
          in_rsp[p]   = make_rsp(p);
        end
      end
    end
  endtask

  // Handshakes at the coming clock edge, entered in tie order
  task automatic record_pushes();
    int unsigned taken;

    taken    = 0;
    accepted = in_valid & in_ready;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      if (accepted[p]) begin
        expected.push_back(in_rsp[p]);
        pushed++;
        taken++;
        if (p == ProducerAlu) begin
          alu_pushed++;
        end
      end else if (in_valid[p]) begin
        count_refused++;
      end
    end
    if (taken > 1) begin
      count_ties++;
    end
    for (int unsigned p = 0; p < NumProducers; p++) begin
      for (int unsigned q = p + 1; q < NumProducers; q++) begin
        if (accepted[p] && accepted[q]) begin
          tie_pairs[p][q] = 1'b1;
        end
      end
    end
  endtask

  task automatic retire_pushes();
    for (int unsigned p = 0; p < NumProducers; p++) begin
      if (accepted[p]) begin
        in_valid[p] = 1'b0;
      end
    end
  endtask

  task automatic check_core();
    core_rsp_t item;

    if (core_valid && core_ready) begin
      if (expected.size() == 0) begin
        fail($sformatf("response %h with nothing outstanding", core_rsp.data));
      end else begin
        item = expected.pop_front();
        if (core_rsp !== item) begin
          fail($sformatf(
               "response %h %0d %0d %0d, expected %h %0d %0d %0d",
               core_rsp.data,
               core_rsp.status,
               core_rsp.source,
               core_rsp.tag,
               item.data,
               item.status,
               item.source,
               item.tag
               ));
        end
        delivered++;
      end
    end
  endtask

  task automatic drive_core();
    if (stall_left != 0) begin
      stall_left--;
      core_ready = 1'b0;
    end else if (test_name == "resp_stall" && chance(4)) begin
      stall_left = rand_below(60);
      core_ready = 1'b0;
    end else begin
      core_ready = chance(ready_percent);
    end
  endtask

  task automatic check_reset_outputs();
    if (core_valid || alu_pop || in_ready[NumProducers-1:1] != '0) begin
      fail($sformatf("port active in reset: valid %b pop %b ready %b", core_valid, alu_pop, in_ready
           ));
    end
  endtask

  // Reset in mid-traffic. The producers are reset with us and drop what
  // they offered. They offer again in the first cycle after reset.
  task automatic apply_reset();
    rst_n    = 1'b0;
    in_valid = '0;
    accepted = '0;
    expected.delete();
    credits = AluRspDepth;
    alu_pushed = 0;
    alu_popped = 0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      check_reset_outputs();
    end
    rst_n = 1'b1;
    for (int unsigned p = 1; p < NumProducers; p++) begin
      in_valid[p] = 1'b1;
      in_rsp[p]   = make_rsp(p);
    end
  endtask

  // Main loop
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "resp_order";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    prng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    $display("test %s seed %0d", test_name, seed);

    cycle      = 0;
    errors     = 0;
    pushed     = 0;
    delivered  = 0;
    alu_pushed = 0;
    alu_popped = 0;
    credits    = AluRspDepth;
    stall_left = 0;
    in_valid   = '0;
    in_rsp     = '0;
    accepted   = '0;
    core_ready = 1'b0;
    for (int unsigned p = 0; p < NumProducers; p++) begin
      sequence_number[p] = 0;
      for (int unsigned q = 0; q < NumProducers; q++) begin
        tie_pairs[p][q] = 1'b0;
      end
    end

    case (test_name)
      "resp_order": begin
        target        = 20_000;
        ready_percent = 70;
        for (int unsigned p = 0; p < NumProducers; p++) begin
          offer_percent[p] = 10 + rand_below(25);
        end
      end
      "resp_stall": begin
        target        = 20_000;
        ready_percent = 90;
        for (int unsigned p = 0; p < NumProducers; p++) begin
          offer_percent[p] = 40 + rand_below(50);
        end
      end
      "resp_reset": begin
        target        = 10_000;
        ready_percent = 60;
        for (int unsigned p = 0; p < NumProducers; p++) begin
          offer_percent[p] = 20 + rand_below(40);
        end
      end
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    resets_left     = (test_name == "resp_reset") ? 10 : 0;
    reset_countdown = 300 + rand_below(700);

    // Ports stay closed in reset
    repeat (4) begin
      @(negedge clk);
      check_reset_outputs();
    end
    rst_n = 1'b1;

    while (pushed < target || expected.size() != 0 || in_valid != '0) begin
      @(negedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        fail("watchdog expired");
        finish_test();
      end

      // State after the last clock edge
      if (idle !== (expected.size() == 0)) begin
        fail($sformatf("idle_o %b with %0d responses outstanding", idle, expected.size()));
      end
      if (alu_pop) begin
        alu_popped++;
        credits++;
      end
      if (credits == 0) begin
        count_alu_full++;
      end
      if (credits > AluRspDepth || alu_popped > alu_pushed) begin
        fail("ALU credit returned without a response taken");
      end
      retire_pushes();

      if (resets_left != 0 && --reset_countdown == 0) begin
        apply_reset();
        resets_left--;
        reset_countdown = 300 + rand_below(700);
        #1;
        record_pushes();
        continue;
      end

      // Inputs for the next clock edge
      drive_producers();
      drive_core();
      #1;
      check_core();
      record_pushes();
    end

    // Drained: every credit is back
    core_ready = 1'b1;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (alu_pop) begin
        alu_popped++;
        credits++;
      end
      if (core_valid) begin
        fail("response left over");
      end
    end
    if (credits != AluRspDepth || alu_popped != alu_pushed || !idle) begin
      fail($sformatf(
           "after drain: credits %0d, ALU pushed %0d popped %0d, idle %b",
           credits,
           alu_pushed,
           alu_popped,
           idle
           ));
    end

    if (count_ties == 0 || count_refused == 0) begin
      fail("same-cycle arrivals or full FIFOs never exercised");
    end
    if (test_name == "resp_order") begin
      for (int unsigned p = 0; p < NumProducers; p++) begin
        for (int unsigned q = p + 1; q < NumProducers; q++) begin
          if (!tie_pairs[p][q]) begin
            fail($sformatf("producers %0d and %0d never arrived in the same cycle", p, q));
          end
        end
      end
    end
    if (test_name == "resp_stall" && count_alu_full == 0) begin
      fail("ALU FIFO never filled");
    end
    finish_test();
  end

endmodule
