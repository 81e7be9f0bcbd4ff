// Rate and wake latency of operations that meet a corrected record

  string ecc_perf_test_names[] = '{
    "perf_ecc_rate",
    "ecc_wake_latency"
  };

  int ecc_perf_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (ecc_perf_test_names[i])
      if (ecc_perf_test_names[i] == selected_name) ecc_perf_selected = i;
  end

  // ECC_COUNT, ECC_LAST and IRQ_STATUS.CORRECTED against the model
  task automatic ecc_perf_check_reporting(string what, output logic [31:0] count);
    logic [31:0] last;
    logic [31:0] status;
    string mismatch;
    csr_read(RegEccCount, count);
    csr_read(RegEccLast, last);
    csr_read(RegIrqStatus, status);
    mismatch = env.model.ecc_mismatch(count, last, status[3]);
    if (mismatch != "") env.error($sformatf("%s: %s", what, mismatch));
  endtask

  // A single flip of one codeword bit goes into the record of index. The READ reads the clean
  // record and writes the flipped one, so the next operation on the object meets it.
  task automatic ecc_perf_plant(int unsigned index, data_t read_value, int unsigned bit_index);
    logic [31:0] value = ecc_inject_value(1, bit_index);
    csr_write(RegEccInject, value);
    env.model.ecc_arm(index, value);
    obj_expect(OP_OBJ_READ, index, 0, ST_OK, read_value,
               $sformatf("READ of object %0d that writes a flip of bit %0d", index, bit_index));
    csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the flipped write)");
  endtask

  // Rate with a correction in every operation

  // Every object is configured as credit and met once per run, so no operation follows
  // another on its object and none takes the bypass. The eight cores post to their own
  // share of the objects with nothing held back. A run is measured from the first accepted
  // request to the last response, and also between the 10th and 90th percent of the
  // responses as the other rate tests are, which leaves out the pipeline latency.
  count_t ecc_rate_count[NumObjects];

  task automatic ecc_rate_run(string name, int unsigned first_tag, output real steady);
    int unsigned keys[$];
    data_t expected[$];
    longint unsigned answered_at[$];
    longint unsigned first_accept = '1;
    longint unsigned last_answer = 0;
    int unsigned total = NumObjects;
    int unsigned low = total / 10;
    int unsigned high = total - total / 10;
    real whole;
    core_rsp_t rsp;
    tb_req_t req;

    for (int unsigned index = 0; index < total; index++) begin
      int core = int'(index % NumCores);
      source_t source = source_t'(core);
      tag_t tag = tag_t'(first_tag + index / NumCores);
      count_t amount = count_t'(1 + $urandom_range(2));
      int unsigned k = int'({source, tag});
      req = make_req(OP_OBJ_POST, SIZE_64, obj_addr(index), {$urandom, amount}, source, tag);
      req.requester = core;
      answers.delete(k);
      dma_req_cycle.delete(k);
      dma_rsp_cycle.delete(k);
      keys.push_back(k);
      expected.push_back(64'(ecc_rate_count[index]));
      ecc_rate_count[index] += amount;
      env.push_request(core, req);
    end

    for (int n = 0; n < 20_000 && !answers.exists(keys[$]); n++) @(posedge clk);
    wait_quiet();
    foreach (keys[i]) begin
      if (!dma_req_cycle.exists(keys[i]) || !dma_rsp_cycle.exists(keys[i])) begin
        env.error($sformatf("%s: POST to object %0d not accepted or not answered", name, i));
        steady = 1000.0;
        return;
      end
      if (dma_req_cycle[keys[i]] < first_accept) first_accept = dma_req_cycle[keys[i]];
      if (dma_rsp_cycle[keys[i]] > last_answer) last_answer = dma_rsp_cycle[keys[i]];
      answered_at.push_back(dma_rsp_cycle[keys[i]]);
      wait_answer(source_t'(keys[i] >> TagWidth), tag_t'(keys[i]), rsp);
      if (rsp.status != ST_OK || rsp.data != expected[i])
        env.error($sformatf("%s: POST to object %0d answered %s data %016h, expected OK data %016h",
                            name, i, rsp.status.name(), rsp.data, expected[i]));
    end

    answered_at.sort();
    whole = real'(last_answer - first_accept) / real'(total);
    steady = real'(answered_at[high] - answered_at[low]) / real'(high - low);
    $display("perf_ecc_rate %s: %0d POSTs, %.3f cycles per operation from the first accept to the last response, %.3f between the 10th and 90th percent of the responses",
             name, total, whole, steady);
  endtask

  task automatic test_perf_ecc_rate();
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] settled;
    int unsigned bit_index;
    real clean;
    real corrected;
    real again;
    obj_start();
    env.rsp_ready_pct = 100;

    for (int unsigned index = 0; index < NumObjects; index++) begin
      ecc_rate_count[index] = count_t'($urandom_range(100));
      obj_config(index, MODE_CREDIT, ecc_rate_count[index], 32'd1000);
    end
    ecc_perf_check_reporting("before the runs", count_before);
    ecc_rate_run("clean", 0, clean);
    metric("ecc_clean_cycles_per_op", clean, "cycles", "<=", 2.0);

    // One planted single error per object, on a random codeword bit
    for (int unsigned index = 0; index < NumObjects; index++) begin
      bit_index = $urandom_range(EccCodeBits - 1);
      ecc_perf_plant(index, obj_read_value(MODE_CREDIT, 1'b0, 0, ecc_rate_count[index]), bit_index);
    end
    ecc_perf_check_reporting("after the planting", count_before);

    ecc_rate_run("corrected", 32, corrected);
    ecc_perf_check_reporting("after the run over corrected records", count_after);
    if (count_after[15:0] - count_before[15:0] != 16'(NumObjects))
      env.error($sformatf("ECC_COUNT grew from %0d to %0d over %0d planted errors",
                          count_before[15:0], count_after[15:0], NumObjects));

    // Each correction wrote its record back clean, so a third run corrects nothing
    csr_write(RegIrqStatus, 32'h8);
    env.model.ecc_status_cleared();
    ecc_rate_run("clean again", 0, again);
    ecc_perf_check_reporting("after the run over scrubbed records", settled);
    if (settled != count_after)
      env.error($sformatf("ECC_COUNT went from %0d to %0d over records already corrected",
                          count_after[15:0], settled[15:0]));
    csr_expect(RegIrqStatus, 32'h0, 32'h8, "(CORRECTED after the run over scrubbed records)");
    $display("perf_ecc_rate: %.3f cycles per operation with a correction in each, %.3f clean, %.3f after the corrections",
             corrected, clean, again);

    obj_check_error_count("after the rate runs");
    flush_and_check();
  endtask

  // Wake latency through a corrected record

  // A TAKE parks on an empty credit object and a post of 1 frees it. With bit_index of 0 or
  // more, a READ that leaves the TAKE parked writes that flip first, so the post corrects the
  // record. Latencies are taken as obj_wake_latency and ring_wake_latency take them.
  task automatic ecc_wake_case(int unsigned index, bit doorbell, int bit_index,
                               output int unsigned latency);
    source_t source;
    tag_t tag;
    source_t post_source;
    tag_t post_tag;
    logic [31:0] count_before;
    logic [31:0] count_after;
    longint unsigned accepted;
    longint unsigned woken = 0;
    int unsigned k;
    string what = bit_index < 0 ? "clean record" : $sformatf("flip of bit %0d", bit_index);
    dma_burst b;

    obj_park(OP_OBJ_TAKE, index, 1, source, tag, "TAKE 1 of 0");
    k = int'({source, tag});
    if (bit_index >= 0) ecc_perf_plant(index, obj_read_value(MODE_CREDIT, 1'b0, 1, '0), bit_index);
    ecc_perf_check_reporting($sformatf("before the post, %s", what), count_before);
    wait_cycles(4);

    if (doorbell) begin
      b = dma_post(3, index, 32'd1);
    end else begin
      obj_next_key(post_source, post_tag);
      obj_send(OP_OBJ_POST, index, 32'd1, post_source, post_tag);
    end
    for (int n = 0; n < 400 && !answered(source, tag); n++) @(posedge clk);

    if (doorbell) begin
      accepted = dma_aw_cycle > dma_w_cycle ? dma_aw_cycle : dma_w_cycle;
      if (dma_rsp_cycle.exists(k)) woken = dma_rsp_cycle[k];
    end else begin
      accepted = last_request_cycle;
      if (answered(source, tag)) woken = answers[k].cycle - 1;
    end
    latency = woken >= accepted && woken != 0 ? int'(woken - accepted) : 1000;

    expect_answer(source, tag, ST_OK, '0, $sformatf("TAKE woken by a %s, %s",
                                                    doorbell ? "doorbell post" : "core post",
                                                    what));
    if (doorbell) dma_expect_b(b, AXI_RESP_OKAY, $sformatf("doorbell post that wakes, %s", what));
    else expect_answer(post_source, post_tag, ST_OK, '0,
                       $sformatf("core post that wakes, %s", what));

    ecc_perf_check_reporting($sformatf("after the wake, %s", what), count_after);
    if (count_after[15:0] != count_before[15:0] + 16'(bit_index >= 0))
      env.error($sformatf("%s: ECC_COUNT went from %0d to %0d", what, count_before[15:0],
                          count_after[15:0]));
  endtask

  // Bits of the list and its head first, since the wake is looked up from the corrected head
  int ecc_wake_bits[] = '{108, 102, 107, 96, 101, 64, 32, 0, 110, 114, 116, 123};

  task automatic test_ecc_wake_latency();
    int unsigned index = 50;
    int unsigned latency;
    int unsigned worst[2][2];
    string port_name[2] = '{"core post", "doorbell beat"};
    obj_start();
    env.rsp_ready_pct = 100;
    obj_config(index, MODE_CREDIT, '0, 32'd8);
    foreach (worst[i, j]) worst[i][j] = 0;

    for (int doorbell = 0; doorbell < 2; doorbell++) begin
      for (int rep = 0; rep < 4; rep++) begin
        ecc_wake_case(index, doorbell[0], -1, latency);
        if (latency > worst[doorbell][0]) worst[doorbell][0] = latency;
      end
      foreach (ecc_wake_bits[i]) begin
        ecc_wake_case(index, doorbell[0], ecc_wake_bits[i], latency);
        if (latency > worst[doorbell][1]) worst[doorbell][1] = latency;
      end
      for (int rep = 0; rep < 4; rep++) begin
        ecc_wake_case(index, doorbell[0], int'($urandom_range(EccCodeBits - 1)), latency);
        if (latency > worst[doorbell][1]) worst[doorbell][1] = latency;
      end
    end

    for (int doorbell = 0; doorbell < 2; doorbell++)
      $display("ecc_wake_latency %s: %0d cycles through a corrected record, %0d clean",
               port_name[doorbell], worst[doorbell][1], worst[doorbell][0]);
    metric("ecc_post_to_wake_cycles", real'(worst[0][1]), "cycles", "<=", 10.0);
    metric("ecc_doorbell_to_wake_cycles", real'(worst[1][1]), "cycles", "<=", 10.0);
    metric("ecc_clean_post_to_wake_cycles", real'(worst[0][0]), "cycles", "<=", 10.0);
    metric("ecc_clean_doorbell_to_wake_cycles", real'(worst[1][0]), "cycles", "<=", 10.0);

    wait_quiet();
    obj_expect_state(index, MODE_CREDIT, 1'b0, 0, '0, 32'd8, '0, "object after the wakes");
    obj_check_error_count("after the wakes");
    flush_and_check();
  endtask

  initial begin
    wait (ecc_perf_selected == 0);
    test_perf_ecc_rate();
    test_done = 1;
  end

  initial begin
    wait (ecc_perf_selected == 1);
    test_ecc_wake_latency();
    test_done = 1;
  end
