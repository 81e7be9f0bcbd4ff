// Directed tests of ECC on object records

  string ecc_test_names[] = '{
    "ecc_positions",
    "ecc_positions_bypass",
    "ecc_every_operation",
    "ecc_domain_bits",
    "ecc_two_corrections",
    "ecc_double_errors",
    "ecc_count_saturation",
    "ecc_clear_in_correction_cycle",
    "ecc_first_cycle"
  };

  int ecc_selected = -1;

  initial begin
    wait (selected_name.len() != 0);
    foreach (ecc_test_names[i]) if (ecc_test_names[i] == selected_name) ecc_selected = i;
  end

  // Source of the directed ECC requests, in domain 0 at the reset maps
  localparam source_t EccSource = 5'd30;

  // Injection and register checks

  function automatic logic [31:0] ecc_single(int unsigned position);
    return ecc_inject_value(1, position);
  endfunction

  function automatic logic [31:0] ecc_pair(int unsigned first, int unsigned second);
    return ecc_inject_value(1, first, 1, second);
  endfunction

  // ECC_INJECT written while the engine has no other work, so the next operation on the
  // object writes the flipped record
  task automatic ecc_inject(int unsigned index, logic [31:0] value);
    csr_write(RegEccInject, value);
    env.model.ecc_arm(index, value);
  endtask

  task automatic ecc_check_registers(string what);
    logic [31:0] count;
    logic [31:0] last;
    logic [31:0] status;
    string problem;
    csr_read(RegEccCount, count);
    csr_read(RegEccLast, last);
    csr_read(RegIrqStatus, status);
    problem = env.model.ecc_mismatch(count, last, status[3]);
    if (problem != "") env.error($sformatf("%s: %s", what, problem));
  endtask

  task automatic ecc_expect_disarmed(string what);
    csr_expect(RegEccInject, 32'h0, 32'h1, $sformatf("(ECC_INJECT.ARM %s)", what));
  endtask

  task automatic ecc_clear_count();
    csr_write(RegEccCount, 32'h0);
    env.model.ecc_count_cleared();
  endtask

  task automatic ecc_clear_status();
    csr_write(RegIrqStatus, 32'h8);
    env.model.ecc_status_cleared();
  endtask

  // Directed core requests, with the cycles from the request's transfer to the response's

  function automatic tag_t ecc_send(logic [4:0] opcode, int unsigned index, count_t amount,
                                    source_t source = EccSource);
    return dom_send(opcode, index, amount, source);
  endfunction

  task automatic ecc_answer(source_t source, tag_t tag, status_e status, data_t data, string what,
                            output longint unsigned latency);
    int unsigned k = {source, tag};
    expect_answer(source, tag, status, data, what);
    latency = dma_rsp_cycle.exists(k) && dma_req_cycle.exists(k) ? dma_rsp_cycle[k] - dma_req_cycle[k] : 0;
  endtask

  task automatic ecc_expect(logic [4:0] opcode, int unsigned index, count_t amount, status_e status,
                            data_t data, string what, source_t source = EccSource);
    longint unsigned unused;
    tag_t tag = ecc_send(opcode, index, amount, source);
    ecc_answer(source, tag, status, data, what, unused);
  endtask

  task automatic ecc_timed(logic [4:0] opcode, int unsigned index, count_t amount, status_e status,
                           data_t data, string what, output longint unsigned latency);
    tag_t tag = ecc_send(opcode, index, amount);
    ecc_answer(EccSource, tag, status, data, what, latency);
  endtask

  // A parked request from a source of its own, so the parking order is the sending order
  function automatic tag_t ecc_park(logic [4:0] opcode, int unsigned index, count_t amount,
                                    source_t source);
    return dom_send(opcode, index, amount, source);
  endfunction

  task automatic ecc_expect_open(source_t sources[$], tag_t tags[$], string what);
    wait_cycles(30);
    foreach (sources[i]) dom_expect_open(sources[i], tags[i], what);
  endtask

  // The flips go into the record by a READ, and the next operation reads them from the SRAM
  task automatic ecc_plant(int unsigned index, logic [31:0] value, data_t read_value,
                           source_t source = EccSource);
    ecc_inject(index, value);
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ that writes the flipped record", source);
  endtask

  // A random position of a kind: 0 data, 1 check, 2 unused. The domain bits are left out
  // unless asked for, so a double error keeps the object in its domain.
  function automatic int unsigned ecc_position(int kind, bit domain_bits = 0);
    int unsigned p;
    case (kind)
      0: begin
        do p = $urandom_range(EccDataBits - 1);
        while (!domain_bits && (p == EccDomainLow || p == EccDomainLow + 1));
      end
      1: p = EccDataBits + $urandom_range(EccCodeBits - EccDataBits - 1);
      default: p = EccCodeBits + $urandom_range(EccWordBits - EccCodeBits - 1);
    endcase
    return p;
  endfunction

  function automatic logic [31:0] ecc_random_pair(int first_kind, int second_kind);
    int unsigned first = ecc_position(first_kind);
    int unsigned second;
    do second = ecc_position(second_kind);
    while (second == first);
    return ecc_pair(first, second);
  endfunction

  function automatic string ecc_value_text(logic [31:0] value);
    if (!value[1] && !value[2]) return "check bits 0 and 1";
    if (value[1] && value[2]) return $sformatf("bits %0d and %0d", value[14:8], value[22:16]);
    return $sformatf("bit %0d", value[1] ? value[14:8] : value[22:16]);
  endfunction

  function automatic int unsigned ecc_tail(int unsigned head, int unsigned count, int unsigned size);
    return (head + count) % size;
  endfunction

  // A single error at each bit of the word, read from the SRAM

  // Four objects of four modes, each with two requests parked, so the list bits and the
  // head and tail indices are live while their flips are corrected
  typedef struct {
    int unsigned index;
    obj_mode_e mode;
    logic generation;
    count_t count;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
    count_t amount;
    logic [4:0] opcode;
    bit parked;
  } ecc_object_t;

  // Object i parks from sources 8 + 2i and 9 + 2i
  tag_t ecc_parked_tags[4][2];

  function automatic source_t ecc_parked_source(int unsigned i, int unsigned n);
    return source_t'(8 + 2 * i + n);
  endfunction

  function automatic data_t ecc_object_read(ecc_object_t object);
    return obj_read_value(object.mode, object.generation, object.parked, object.count, object.head);
  endfunction

  task automatic ecc_object_state(ecc_object_t object, string what);
    obj_expect_state(object.index, object.mode, object.generation, object.parked,
                     object.count, object.limit, object.threshold, what, object.head,
                     object.mode == MODE_RING ? ring_idx_t'(ecc_tail(object.head, object.count, object.limit)) : '0);
  endtask

  task automatic ecc_setup_objects(output ecc_object_t objects[4]);
    tag_t first_phase[2];
    source_t sources[$];
    tag_t tags[$];
    objects[0] = '{3, MODE_CREDIT, 1'b0, 32'h1234_5678, 32'h9abc_def0, 32'h7fff_0001, '0,
                   32'h2000_0000, OP_OBJ_TAKE, 1'b1};
    objects[1] = '{NumObjects / 4 + 5, MODE_RING, 1'b0, 32'h1357, 32'hffff, 32'hf00d, 16'ha5a5,
                   32'h2000, OP_OBJ_TAKE, 1'b1};
    objects[2] = '{NumObjects / 2 + 9, MODE_BARRIER, 1'b1, 32'h2, 32'h3, 32'hc3c3_c3c3, '0, '0,
                   OP_OBJ_ARRIVE, 1'b1};
    objects[3] = '{NumObjects - 2, MODE_FLAG, 1'b0, 32'h0, 32'hdead_beef, 32'h0f0f_0f0f, '0, '0,
                   OP_OBJ_WAIT, 1'b1};
    for (int i = 0; i < 4; i++) begin
      obj_config(objects[i].index, objects[i].mode, objects[i].mode == MODE_BARRIER ? '0 : objects[i].count,
                 objects[i].limit, objects[i].threshold, objects[i].head);

      // The barrier goes through one phase first, so its generation bit is 1
      if (objects[i].mode == MODE_BARRIER) begin
        first_phase[0] = ecc_park(OP_OBJ_ARRIVE, objects[i].index, 0, 5'd20);
        wait_cycles(10);
        first_phase[1] = ecc_park(OP_OBJ_ARRIVE, objects[i].index, 0, 5'd21);
        wait_cycles(10);
        ecc_expect(OP_OBJ_ARRIVE, objects[i].index, 0, ST_OK, 64'd0, "ARRIVE that ends the first phase", 5'd22);
        expect_answer(5'd20, first_phase[0], ST_OK, 64'd0, "ARRIVE of the first phase");
        expect_answer(5'd21, first_phase[1], ST_OK, 64'd0, "ARRIVE of the first phase");
      end
      sources.delete();
      tags.delete();
      for (int n = 0; n < 2; n++) begin
        ecc_parked_tags[i][n] = ecc_park(objects[i].opcode, objects[i].index, objects[i].amount,
                                         ecc_parked_source(i, n));
        sources.push_back(ecc_parked_source(i, n));
        tags.push_back(ecc_parked_tags[i][n]);
        wait_cycles(10);
      end
      ecc_expect_open(sources, tags, "request parked under the flips");
    end
  endtask

  // Frees every parked request of the four objects
  task automatic ecc_release_objects(ref ecc_object_t objects[4]);
    ecc_expect(OP_OBJ_POST, objects[0].index, 32'h4000_0000, ST_OK, data_t'(objects[0].count),
               "POST that frees both TAKEs");
    ecc_expect(OP_OBJ_POST, objects[1].index, 32'h3000, ST_OK,
               {ring_idx_t'(ecc_tail(objects[1].head, objects[1].count, objects[1].limit)), 16'h0,
                objects[1].count}, "ring POST that frees both TAKEs");
    ecc_expect(OP_OBJ_ARRIVE, objects[2].index, 0, ST_OK, 64'd1, "ARRIVE that releases the barrier");
    ecc_expect(OP_OBJ_SET, objects[3].index, 0, ST_OK, 64'd0, "SET that wakes both WAITs");
    for (int i = 0; i < 4; i++) begin
      for (int n = 0; n < 2; n++)
        expect_status(ecc_parked_source(i, n), ecc_parked_tags[i][n], ST_OK, "parked request freed at the end");
      objects[i].parked = 0;
    end
  endtask

  task automatic test_ecc_positions();
    ecc_object_t objects[4];
    ecc_object_t object;
    longint unsigned clean;
    longint unsigned first;
    longint unsigned corrected;
    int unsigned position = 0;
    string what;
    obj_start();
    env.rsp_ready_pct = 100;
    ecc_setup_objects(objects);
    ecc_check_registers("before any injection");

    while (position < EccWordBits) begin
      object = objects[position % 4];
      what = $sformatf("single error at bit %0d of object %0d", position, object.index);
      ecc_timed(OP_OBJ_READ, object.index, 0, ST_OK, ecc_object_read(object), {what, ": clean READ"}, clean);
      ecc_inject(object.index, ecc_single(position));
      ecc_timed(OP_OBJ_READ, object.index, 0, ST_OK, ecc_object_read(object),
                {what, ": READ that writes it"}, first);
      ecc_expect_disarmed($sformatf("after the write of bit %0d", position));
      ecc_timed(OP_OBJ_READ, object.index, 0, ST_OK, ecc_object_read(object),
                {what, ": READ that meets it"}, corrected);
      if (first != clean)
        env.error($sformatf("%s: the READ that writes it took %0d cycles, a clean READ %0d", what, first, clean));
      if (position == 0) $display("READ from the SRAM: %0d cycles clean, %0d with a single error", clean, corrected);
      if (corrected != clean + (position < EccCodeBits ? 1 : 0))
        env.error($sformatf("%s: the READ that meets it took %0d cycles, a clean READ %0d, expected %0d",
                            what, corrected, clean, clean + (position < EccCodeBits ? 1 : 0)));
      ecc_object_state(object, {what, ": record after the correction"});
      ecc_check_registers(what);
      if (position < EccCodeBits) csr_expect(RegEccLast, object.index, '1, $sformatf("(ECC_LAST after %s)", what));
      position++;
    end

    csr_expect(RegEccCount, EccCodeBits, '1, "(ECC_COUNT after every codeword bit once)");
    ecc_release_objects(objects);
    objects[1].count = 32'h357;
    objects[1].head = 16'he5a5;
    foreach (objects[i]) begin
      if (objects[i].mode == MODE_BARRIER) begin
        objects[i].count = 0;
        objects[i].generation = 1'b0;
      end
      if (objects[i].mode == MODE_FLAG) objects[i].count = 1;
      ecc_object_state(objects[i], "after the parked requests were freed");
    end
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // A sample of positions on the bypass: the second of two back-to-back requests takes the
  // flipped record from the first one's write, and gets no extra cycle

  task automatic ecc_pair_timed(logic [4:0] first_opcode, count_t first_amount, data_t first_data,
                                logic [4:0] second_opcode, count_t second_amount, status_e second_status,
                                data_t second_data, int unsigned index, string what,
                                output longint unsigned first_latency, output longint unsigned second_latency);
    tag_t first_tag = ecc_send(first_opcode, index, first_amount);
    tag_t second_tag = ecc_send(second_opcode, index, second_amount);
    ecc_answer(EccSource, first_tag, ST_OK, first_data, {what, ": first request"}, first_latency);
    ecc_answer(EccSource, second_tag, second_status, second_data, {what, ": second request"}, second_latency);
  endtask

  task automatic test_ecc_positions_bypass();
    int unsigned positions[$] = '{0, 1, 31, 32, 63, 64, 95, 96, 101, 102, 107, 108, 109, 110, 112,
                                  113, 114, 115, 116, 117, 122, 123, 124, 125, 126, 127};
    int unsigned credit = 11;
    int unsigned ring = 12;
    int unsigned dbl = 13;
    longint unsigned clean_first;
    longint unsigned clean_second;
    longint unsigned first;
    longint unsigned second;
    source_t parked_source = 5'd9;
    tag_t parked_tag;
    data_t read_value;
    dma_burst b;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    int unsigned i = 0;
    string what;
    obj_start();
    env.rsp_ready_pct = 100;
    repeat (6) positions.push_back($urandom_range(EccWordBits - 1));

    obj_config(credit, MODE_CREDIT, 3, 32'h8000_0000, 32'h0101_0101);
    obj_config(ring, MODE_RING, 2, 5, 0, 16'd4);
    dma_configure(dbl, MODE_CREDIT, '0, 32'd1000);
    parked_tag = ecc_park(OP_OBJ_TAKE, credit, 32'h10, parked_source);
    wait_cycles(30);
    dom_expect_open(parked_source, parked_tag, "TAKE parked under the flips");
    read_value = obj_read_value(MODE_CREDIT, 0, 1, 3);

    while (i < positions.size()) begin
      what = $sformatf("bit %0d on the bypass", positions[i]);

      // Two READs
      ecc_pair_timed(OP_OBJ_READ, 0, read_value, OP_OBJ_READ, 0, ST_OK, read_value, credit,
                     {what, ", clean READs"}, clean_first, clean_second);
      ecc_inject(credit, ecc_single(positions[i]));
      ecc_pair_timed(OP_OBJ_READ, 0, read_value, OP_OBJ_READ, 0, ST_OK, read_value, credit,
                     {what, ", READs"}, first, second);
      if (first != clean_first || second != clean_second)
        env.error($sformatf("%s: READs back to back took %0d and %0d cycles, clean ones %0d and %0d",
                            what, first, second, clean_first, clean_second));
      ecc_expect_disarmed(what);
      ecc_check_registers({what, ", READs"});

      // The sequence of DR-26: a POST of 1 on a count of 2 writes the flipped record, and a
      // TAKE of 3 right behind it must see the count of 3 (ring of 5 slots, head 4)
      obj_config(ring, MODE_RING, 2, 5, 0, 16'd4);
      ecc_pair_timed(OP_OBJ_POST, 1, {16'd1, 16'h0, 32'd2}, OP_OBJ_TAKE, 3, ST_OK, {16'd4, 16'h0, 32'd3},
                     ring, {what, ", clean POST and TAKE"}, clean_first, clean_second);
      obj_config(ring, MODE_RING, 2, 5, 0, 16'd4);
      ecc_inject(ring, ecc_single(positions[i]));
      ecc_pair_timed(OP_OBJ_POST, 1, {16'd1, 16'h0, 32'd2}, OP_OBJ_TAKE, 3, ST_OK, {16'd4, 16'h0, 32'd3},
                     ring, {what, ", POST and TAKE"}, first, second);
      if (first != clean_first || second != clean_second)
        env.error($sformatf("%s: POST and TAKE back to back took %0d and %0d cycles, clean ones %0d and %0d",
                            what, first, second, clean_first, clean_second));
      ecc_expect(OP_OBJ_READ, ring, 0, ST_OK, obj_read_value(MODE_RING, 0, 0, 0, 16'd2), {what, ": ring after"});
      ecc_check_registers({what, ", POST and TAKE"});

      // Two doorbell beats of one burst, and two read beats. Whether the second beat took
      // the bypass is not seen at the port.
      if (i % 4 == 0) begin
        data.delete();
        strobes.delete();
        repeat (2) begin
          data.push_back({$urandom, 32'd1});
          strobes.push_back('1);
        end
        ecc_inject(dbl, ecc_single(positions[i]));
        b = u_axi.write_burst(1, 4'd1, dma_addr(dbl), 3'd3, AXI_BURST_FIXED, data, strobes);
        dma_expect_b(b, AXI_RESP_OKAY, {what, ": two doorbell posts"});
        ecc_inject(dbl, ecc_single(positions[i]));
        b = dma_read(2, dbl, 2, 3'd3, AXI_BURST_FIXED);
        u_axi.wait_done(b);
        ecc_check_registers({what, ", doorbell beats"});
      end
      i++;
    end

    ecc_expect(OP_OBJ_POST, credit, 32'h10, ST_OK, 64'd3, "POST that frees the TAKE");
    expect_answer(parked_source, parked_tag, ST_OK, '0, "TAKE freed at the end");
    obj_expect_state(credit, MODE_CREDIT, 0, 0, 3, 32'h8000_0000, 32'h0101_0101, "record at the end");
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // A single error before every kind of operation. Each check of the registers also tells
  // that the correction was counted exactly once.

  task automatic test_ecc_every_operation();
    source_t sources[$];
    tag_t tags[$];
    tag_t tag;
    dma_burst b;
    int unsigned index;
    obj_start();

    // TAKE that parks, later freed by a POST
    index = 20;
    obj_config(index, MODE_CREDIT, 1, 10);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 0, 1));
    tag = ecc_park(OP_OBJ_TAKE, index, 3, 5'd1);
    wait_cycles(30);
    dom_expect_open(5'd1, tag, "TAKE 3 of 1 after a single error");
    ecc_check_registers("TAKE that parks");
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_CREDIT, 0, 1, 1));
    ecc_expect(OP_OBJ_POST, index, 2, ST_OK, 64'd1, "POST that frees the TAKE after a single error");
    expect_answer(5'd1, tag, ST_OK, '0, "TAKE freed");
    ecc_check_registers("POST that frees one TAKE");

    // POST that frees three TAKEs, the error before the POST
    index = 21;
    obj_config(index, MODE_CREDIT, 0, 10);
    sources = '{5'd2, 5'd3, 5'd4};
    tags.delete();
    foreach (sources[i]) begin
      tags.push_back(ecc_park(OP_OBJ_TAKE, index, 1, sources[i]));
      wait_cycles(10);
    end
    ecc_expect_open(sources, tags, "TAKE of 1 on 0");
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 1, 0));
    ecc_expect(OP_OBJ_POST, index, 3, ST_OK, 64'd0, "POST 3 after a single error");
    obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs freed by the POST");
    ecc_check_registers("POST that frees three TAKEs");

    // The same with the flips in the POST's own write, met by its first continuation pass
    tags.delete();
    foreach (sources[i]) begin
      tags.push_back(ecc_park(OP_OBJ_TAKE, index, 1, sources[i]));
      wait_cycles(10);
    end
    ecc_expect_open(sources, tags, "TAKE of 1 on 0");
    ecc_inject(index, ecc_single(ecc_position(0)));
    ecc_expect(OP_OBJ_POST, index, 3, ST_OK, 64'd0, "POST 3 whose write carries a single error");
    obj_expect_wakes(sources, tags, ST_OK, '0, "TAKEs freed by the POST and its continuation passes");
    ecc_expect_disarmed("after the POST");
    ecc_check_registers("continuation pass that meets a single error");
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ after the passes");
    ecc_check_registers("READ after the continuation passes");

    // TRY_TAKE granted and refused
    index = 22;
    obj_config(index, MODE_CREDIT, 5, 10);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 0, 5));
    ecc_expect(OP_OBJ_TRY_TAKE, index, 4, ST_OK, 64'd5, "TRY_TAKE 4 of 5 after a single error");
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_CREDIT, 0, 0, 1));
    ecc_expect(OP_OBJ_TRY_TAKE, index, 4, ST_FAIL, 64'd1, "TRY_TAKE 4 of 1 after a single error");
    ecc_check_registers("TRY_TAKE");

    // Flag WAIT that parks, SET, WAIT on a set flag and CLEAR
    index = 23;
    obj_config(index, MODE_FLAG, 0, 0);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_FLAG, 0, 0, 0));
    tag = ecc_park(OP_OBJ_WAIT, index, 0, 5'd5);
    wait_cycles(30);
    dom_expect_open(5'd5, tag, "WAIT on a clear flag after a single error");
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_FLAG, 0, 1, 0));
    ecc_expect(OP_OBJ_SET, index, 0, ST_OK, 64'd0, "SET after a single error");
    expect_answer(5'd5, tag, ST_OK, '0, "WAIT woken by the SET");
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_FLAG, 0, 0, 1));
    ecc_expect(OP_OBJ_WAIT, index, 0, ST_OK, 64'd1, "WAIT on a set flag after a single error");
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_FLAG, 0, 0, 1));
    ecc_expect(OP_OBJ_CLEAR, index, 0, ST_OK, 64'd1, "CLEAR after a single error");
    ecc_check_registers("flag operations");

    // Barrier arrival that releases two parked arrivals
    index = 24;
    obj_config(index, MODE_BARRIER, 0, 3);
    sources = '{5'd6, 5'd7};
    tags.delete();
    foreach (sources[i]) begin
      tags.push_back(ecc_park(OP_OBJ_ARRIVE, index, 0, sources[i]));
      wait_cycles(10);
    end
    ecc_expect_open(sources, tags, "ARRIVE of 3");
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_BARRIER, 0, 1, 2));
    ecc_expect(OP_OBJ_ARRIVE, index, 0, ST_OK, 64'd0, "ARRIVE that releases after a single error");
    obj_expect_wakes(sources, tags, ST_OK, 64'd0, "arrivals released");
    ecc_check_registers("barrier release");

    // Ring TAKE across the wrap: 4 slots, head 3, count 3, a TAKE of 2 gets slots 3 and 0
    index = 25;
    obj_config(index, MODE_RING, 3, 4, 0, 16'd3);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_RING, 0, 0, 3, 16'd3));
    ecc_expect(OP_OBJ_TAKE, index, 2, ST_OK, {16'd3, 16'h0, 32'd3}, "ring TAKE across the wrap after a single error");
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_RING, 0, 0, 1, 16'd1));
    ecc_expect(OP_OBJ_POST, index, 3, ST_OK, {16'd2, 16'h0, 32'd1}, "ring POST across the wrap after a single error");
    obj_expect_state(index, MODE_RING, 0, 0, 4, 4, 0, "ring after the wrap", 16'd1, 16'd1);
    ecc_check_registers("ring");

    // READ
    index = 26;
    obj_config(index, MODE_CREDIT, 32'h8765_4321, 32'hffff_ffff, 32'h1);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 0, 32'h8765_4321));
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 32'h8765_4321),
               "READ after a single error");
    ecc_check_registers("READ");

    // Doorbell write and read, followed by the doorbell model's shadow too
    index = 27;
    dma_configure(index, MODE_CREDIT, 32'd4, 32'd100);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 0, 4));
    b = dma_post(3, index, 32'd5);
    dma_expect_b(b, AXI_RESP_OKAY, "doorbell post after a single error");
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_CREDIT, 0, 0, 9));
    b = dma_read(3, index);
    dma_expect_r(b, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd9), "doorbell read after a single error");
    ecc_check_registers("doorbell write and read");

    // OBJ_CMD READ and WRITE, each with a TAKE parked
    index = 28;
    obj_config(index, MODE_CREDIT, 2, 50, 7);
    tag = ecc_park(OP_OBJ_TAKE, index, 9, 5'd1);
    wait_cycles(30);
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 1, 2));
    obj_expect_state(index, MODE_CREDIT, 0, 1, 2, 50, 7, "OBJ_CMD READ after a single error");
    ecc_check_registers("OBJ_CMD READ");
    obj_clear_errors();
    ecc_plant(index, ecc_single(ecc_position(1)), obj_read_value(MODE_CREDIT, 0, 1, 2));
    obj_config(index, MODE_CREDIT, 6, 60, 8);
    expect_answer(5'd1, tag, ST_ERROR, '0, "TAKE flushed by OBJ_CMD WRITE");
    expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(index), 1, "OBJ_CMD WRITE after a single error");
    obj_expect_state(index, MODE_CREDIT, 0, 0, 6, 60, 8, "record written over a single error");
    ecc_check_registers("OBJ_CMD WRITE");

    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // A single flip of a domain bit is corrected before the domain compare. The object is in
  // domain 1, so a flip of bit 114 names domain 0 and a flip of bit 115 domain 3.
  task automatic test_ecc_domain_bits();
    int unsigned index = 60;
    source_t owner = dom_source(1, 0);
    count_t count = 5;
    domain_t named;
    int unsigned position;
    dma_burst b;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    obj_start();
    dom_standard_map();
    dom_config(index, 1, MODE_CREDIT, count, 100);
    data.push_back({$urandom, 32'd1});
    strobes.push_back('1);

    for (int flip = 0; flip < 2; flip++) begin
      position = EccDomainLow + flip;
      named = domain_t'(1) ^ domain_t'(1 << flip);

      ecc_plant(index, ecc_single(position), obj_read_value(MODE_CREDIT, 0, 0, count), owner);
      ecc_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, count),
                 $sformatf("READ by the owner after a flip of bit %0d", position), owner);
      ecc_check_registers($sformatf("owner after a flip of bit %0d", position));
      dom_expect_no_log($sformatf("after the owner's READ over bit %0d", position));

      ecc_plant(index, ecc_single(position), obj_read_value(MODE_CREDIT, 0, 0, count), owner);
      ecc_expect(OP_OBJ_READ, index, 0, ST_ERROR, '0,
                 $sformatf("READ by domain %0d, which the flipped bit %0d names", named, position),
                 dom_source(named, 1));
      ecc_check_registers($sformatf("domain %0d after a flip of bit %0d", named, position));

      ecc_plant(index, ecc_single(position), obj_read_value(MODE_CREDIT, 0, 0, count), owner);
      ecc_expect(OP_OBJ_POST, index, 1, ST_ERROR, '0,
                 $sformatf("POST by domain 2 after a flip of bit %0d", position), dom_source(2, 2));
      ecc_check_registers($sformatf("domain 2 after a flip of bit %0d", position));

      // Doorbell posts of the owner's AXI ID and of domain 0's
      ecc_plant(index, ecc_single(position), obj_read_value(MODE_CREDIT, 0, 0, count), owner);
      b = u_axi.write_burst(4, dom_id(1, 0), dma_addr(index), 3'd3, AXI_BURST_INCR, data, strobes);
      dma_expect_b(b, AXI_RESP_OKAY, $sformatf("owner's doorbell post after a flip of bit %0d", position));
      count++;
      ecc_plant(index, ecc_single(position), obj_read_value(MODE_CREDIT, 0, 0, count), owner);
      b = u_axi.write_burst(5, dom_id(0, 1), dma_addr(index), 3'd3, AXI_BURST_INCR, data, strobes);
      dma_expect_b(b, AXI_RESP_SLVERR, $sformatf("domain 0's doorbell post after a flip of bit %0d", position));
      ecc_check_registers($sformatf("doorbell posts after a flip of bit %0d", position));

      dom_expect_record(index, 1, MODE_CREDIT, count, $sformatf("record after the flips of bit %0d", position));
      dom_check_violations($sformatf("after the flips of bit %0d", position));
    end

    dom_expect_violations('{3, 0, 2, 1}, "at the end");
    dom_expect_no_log("at the end");
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // Two objects corrected back to back, and one object corrected twice in a row

  task automatic test_ecc_two_corrections();
    int unsigned first = 30;
    int unsigned second = 31;
    data_t first_value = obj_read_value(MODE_CREDIT, 0, 0, 1);
    data_t second_value = obj_read_value(MODE_FLAG, 0, 0, 1);
    tag_t tags[2];
    obj_start();
    obj_config(first, MODE_CREDIT, 1, 10);
    obj_config(second, MODE_FLAG, 1, 0);

    // Two objects, the second one last
    for (int order = 0; order < 2; order++) begin
      int unsigned early = order == 0 ? first : second;
      int unsigned late = order == 0 ? second : first;
      ecc_plant(first, ecc_single(ecc_position(order)), first_value);
      ecc_plant(second, ecc_single(ecc_position(1 - order)), second_value);
      tags[0] = ecc_send(OP_OBJ_READ, early, 0);
      tags[1] = ecc_send(OP_OBJ_READ, late, 0);
      expect_answer(EccSource, tags[0], ST_OK, early == first ? first_value : second_value,
                    "READ of the first object corrected");
      expect_answer(EccSource, tags[1], ST_OK, late == first ? first_value : second_value,
                    "READ of the second object corrected");
      csr_expect(RegEccLast, late, '1, "(ECC_LAST after two objects back to back)");
      ecc_check_registers("two objects back to back");
    end

    // One object twice, from the SRAM: the READ that corrects the first error writes the second
    ecc_plant(first, ecc_single(ecc_position(0)), first_value);
    ecc_inject(first, ecc_single(ecc_position(1)));
    ecc_expect(OP_OBJ_READ, first, 0, ST_OK, first_value, "READ that corrects and writes a second error");
    ecc_check_registers("first of two corrections in a row");
    ecc_expect(OP_OBJ_READ, first, 0, ST_OK, first_value, "READ that corrects the second error");
    ecc_check_registers("second of two corrections in a row");

    // The same with the second READ right behind the first
    ecc_plant(second, ecc_single(ecc_position(1)), second_value);
    ecc_inject(second, ecc_single(ecc_position(0)));
    tags[0] = ecc_send(OP_OBJ_READ, second, 0);
    tags[1] = ecc_send(OP_OBJ_WAIT, second, 0);
    expect_answer(EccSource, tags[0], ST_OK, second_value, "READ that corrects and writes a second error");
    expect_answer(EccSource, tags[1], ST_OK, 64'd1, "WAIT right behind it on the bypass");
    ecc_check_registers("two corrections in a row back to back");
    csr_expect(RegEccCount, 8, '1, "(ECC_COUNT after eight corrections)");

    obj_expect_state(first, MODE_CREDIT, 0, 0, 1, 10, 0, "first object at the end");
    obj_expect_state(second, MODE_FLAG, 0, 0, 1, 0, 0, "second object at the end");
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // Double errors with requests parked. Every kind of pair is planted before every kind of
  // operation, and the operation takes the path of the 1.0 parity error.

  typedef enum int {
    ECC_OP_TAKE,
    ECC_OP_POST,
    ECC_OP_TRY_TAKE,
    ECC_OP_READ,
    ECC_OP_WAIT,
    ECC_OP_SET,
    ECC_OP_ARRIVE,
    ECC_OP_RING_TAKE,
    ECC_OP_DOORBELL_WRITE,
    ECC_OP_DOORBELL_READ,
    ECC_OP_CMD_READ,
    ECC_OP_CMD_WRITE,
    ECC_OP_CONTINUATION,
    NumEccOps
  } ecc_op_e;

  task automatic ecc_double_case(ecc_op_e operation, int first_kind, int second_kind, int unsigned index);
    logic [31:0] value = ecc_random_pair(first_kind, second_kind);
    string what = $sformatf("%s after a double error at %s", operation.name(), ecc_value_text(value));
    source_t sources[$];
    tag_t tags[$];
    tag_t tag;
    obj_mode_e mode = MODE_CREDIT;
    logic [4:0] parker = OP_OBJ_TAKE;
    count_t amount = 1;
    count_t count = '0;
    dma_burst b;

    case (operation)
      ECC_OP_WAIT, ECC_OP_SET: begin
        mode = MODE_FLAG;
        parker = OP_OBJ_WAIT;
      end
      ECC_OP_ARRIVE: begin
        mode = MODE_BARRIER;
        parker = OP_OBJ_ARRIVE;
        count = 2;
      end
      ECC_OP_RING_TAKE: mode = MODE_RING;
      ECC_OP_CMD_WRITE: begin
        amount = 5;
        count = 1;
      end
      default: ;
    endcase
    obj_config(index, mode, '0, mode == MODE_RING ? 32'd4 : 32'd10, operation == ECC_OP_CMD_WRITE ? 32'd1 : '0,
               mode == MODE_RING ? 16'd3 : '0);
    sources.push_back(5'd1);
    sources.push_back(5'd2);
    if (operation == ECC_OP_CONTINUATION) sources.push_back(5'd3);
    foreach (sources[i]) begin
      tags.push_back(ecc_park(parker, index, amount, sources[i]));
      wait_cycles(10);
    end
    ecc_expect_open(sources, tags, {what, ": request parked"});

    // The pending bit is set by a POST that the parked TAKEs of 5 do not take
    if (operation == ECC_OP_CMD_WRITE) begin
      ecc_expect(OP_OBJ_POST, index, 1, ST_OK, 64'd0, {what, ": POST that crosses the threshold"});
      obj_check_thresh({what, ": threshold crossed"});
    end

    obj_clear_errors();
    if (operation == ECC_OP_CONTINUATION) ecc_inject(index, value);
    else ecc_plant(index, value, obj_read_value(mode, 0, 1, count, mode == MODE_RING ? 16'd3 : '0));

    case (operation)
      // The doorbell model keeps its own log, so the count starts again after these
      ECC_OP_DOORBELL_WRITE: begin
        b = dma_post(6, index, 32'd1);
        dma_expect_b(b, AXI_RESP_SLVERR, what);
        expect_error_log(ERR_ECC, '0, '0, obj_addr(index), 1, what);
        obj_clear_errors();
      end
      ECC_OP_DOORBELL_READ: begin
        b = dma_read(6, index);
        dma_expect_r(b, 0, AXI_RESP_SLVERR, '0, what);
        expect_error_log(ERR_ECC, '0, '0, obj_addr(index), 1, what);
        obj_clear_errors();
      end
      ECC_OP_CMD_READ: begin
        obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, what);
        expect_error_log(ERR_ECC, '0, '0, obj_addr(index), 1, what);
      end
      ECC_OP_CMD_WRITE: begin
        obj_config(index, MODE_CREDIT, 3, 10);
        expect_error_log(ERR_RECONFIG, '0, '0, obj_addr(index), 1, what);
        obj_check_thresh({what, ": pending bit cleared"});
      end
      ECC_OP_CONTINUATION: begin
        ecc_expect(OP_OBJ_POST, index, 3, ST_OK, 64'd0, what);
        expect_answer(sources[0], tags[0], ST_OK, 64'd0, {what, ": TAKE granted in the POST's own pass"});
        void'(sources.pop_front());
        void'(tags.pop_front());
        expect_error_log(ERR_ECC, '0, '0, obj_addr(index), 1, what);
      end
      default: begin
        case (operation)
          ECC_OP_TAKE: tag = ecc_send(OP_OBJ_TAKE, index, 1);
          ECC_OP_POST: tag = ecc_send(OP_OBJ_POST, index, 1);
          ECC_OP_TRY_TAKE: tag = ecc_send(OP_OBJ_TRY_TAKE, index, 1);
          ECC_OP_READ: tag = ecc_send(OP_OBJ_READ, index, 0);
          ECC_OP_WAIT: tag = ecc_send(OP_OBJ_WAIT, index, 0);
          ECC_OP_SET: tag = ecc_send(OP_OBJ_SET, index, 0);
          ECC_OP_ARRIVE: tag = ecc_send(OP_OBJ_ARRIVE, index, 0);
          default: tag = ecc_send(OP_OBJ_TAKE, index, 2);
        endcase
        expect_answer(EccSource, tag, ST_ERROR, '0, what);
        expect_error_log(ERR_ECC, EccSource, tag, obj_addr(index), 1, what);
      end
    endcase

    foreach (sources[i])
      expect_answer(sources[i], tags[i], ST_ERROR, '0, {what, ": parked request flushed"});
    if (operation == ECC_OP_CMD_WRITE) begin
      obj_expect_state(index, MODE_CREDIT, 0, 0, 3, 10, 0, {what, ": record written over it"});
    end else begin
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, {what, ": object off"});
      ecc_expect(OP_OBJ_POST, index, 1, ST_ERROR, '0, {what, ": POST to the object turned off"});
    end
    ecc_expect_disarmed(what);
    ecc_check_registers(what);
    obj_check_error_count(what);
  endtask

  // A double error with a domain bit: the object goes off in the domain the stored bits name,
  // read from the SRAM and from the bypass alike
  task automatic ecc_double_domain(int unsigned index, int unsigned position, bit bypass);
    source_t owner = dom_source(1, 0);
    logic [31:0] value = ecc_pair(position, ecc_position(0));
    domain_t named = domain_t'(1) ^ domain_t'(1 << (position - EccDomainLow));
    string what = $sformatf("double error at %s%s", ecc_value_text(value), bypass ? " on the bypass" : "");
    tag_t parked;
    tag_t first;
    tag_t second;
    dom_config(index, 1, MODE_CREDIT, 0, 10);
    parked = ecc_park(OP_OBJ_TAKE, index, 1, dom_source(1, 3));
    wait_cycles(30);
    obj_clear_errors();
    if (bypass) begin
      ecc_inject(index, value);
      first = ecc_send(OP_OBJ_READ, index, 0, owner);
      second = ecc_send(OP_OBJ_READ, index, 0, owner);
      expect_answer(owner, first, ST_OK, obj_read_value(MODE_CREDIT, 0, 1, 0), {what, ": READ that writes it"});
    end else begin
      ecc_plant(index, value, obj_read_value(MODE_CREDIT, 0, 1, 0), owner);
      second = ecc_send(OP_OBJ_READ, index, 0, owner);
    end
    expect_answer(owner, second, ST_ERROR, '0, {what, ": READ that meets it"});
    expect_answer(dom_source(1, 3), parked, ST_ERROR, '0, {what, ": TAKE flushed"});
    expect_error_log(ERR_ECC, owner, second, obj_addr(index), 1, what);
    dom_expect_record(index, named, MODE_OFF, 0, {what, ": object off with the stored domain bits"});
    ecc_expect(OP_OBJ_READ, index, 0, ST_ERROR, '0, {what, ": owner's READ afterwards"}, owner);
    ecc_expect(OP_OBJ_READ, index, 0, ST_ERROR, '0, {what, ": READ of the named domain afterwards"},
               dom_source(named, 4));
    ecc_check_registers(what);
    obj_check_error_count(what);
    dom_check_violations(what);
  endtask

  // Flips that are no double error: a codeword bit with an unused one, one bit twice, two
  // unused bits
  task automatic ecc_not_double(int unsigned index, logic [31:0] value, bit bypass);
    string what = $sformatf("flips at %s%s", ecc_value_text(value), bypass ? " on the bypass" : "");
    data_t read_value = obj_read_value(MODE_CREDIT, 0, 1, 2);
    tag_t first;
    tag_t second;
    obj_config(index, MODE_CREDIT, 2, 10);
    first = ecc_park(OP_OBJ_TAKE, index, 3, 5'd1);
    wait_cycles(30);
    obj_clear_errors();
    if (bypass) begin
      ecc_inject(index, value);
      second = ecc_send(OP_OBJ_READ, index, 0);
      ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, {what, ": READ right behind"});
      expect_answer(EccSource, second, ST_OK, read_value, {what, ": READ that writes them"});
    end else begin
      ecc_plant(index, value, read_value);
      ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, {what, ": READ that meets them"});
    end
    ecc_expect(OP_OBJ_POST, index, 1, ST_OK, 64'd2, {what, ": POST that frees the TAKE"});
    expect_answer(5'd1, first, ST_OK, '0, {what, ": TAKE freed"});
    ecc_expect_disarmed(what);
    ecc_check_registers(what);
    obj_check_error_count(what);
  endtask

  task automatic test_ecc_double_errors();
    int kinds[3][2] = '{'{0, 0}, '{0, 1}, '{1, 1}};
    int unsigned index = NumObjects / 4;
    int unsigned unused;
    int unsigned position;
    tag_t tags[4];
    obj_start();

    for (int kind = 0; kind < 3; kind++) begin
      int op = 0;
      while (op < int'(NumEccOps)) begin
        ecc_double_case(ecc_op_e'(op), kinds[kind][0], kinds[kind][1], index);
        index = index + 1 < NumObjects ? index + 1 : NumObjects / 4;
        op++;
      end
    end

    // Each kind on the bypass: the second READ gets ERROR
    for (int kind = 0; kind < 3; kind++) begin
      obj_config(index, MODE_CREDIT, 0, 10);
      tags[0] = ecc_park(OP_OBJ_TAKE, index, 1, 5'd1);
      wait_cycles(30);
      obj_clear_errors();
      ecc_inject(index, ecc_random_pair(kinds[kind][0], kinds[kind][1]));
      tags[1] = ecc_send(OP_OBJ_READ, index, 0);
      tags[2] = ecc_send(OP_OBJ_READ, index, 0);
      expect_answer(EccSource, tags[1], ST_OK, obj_read_value(MODE_CREDIT, 0, 1, 0), "READ that writes a double error");
      expect_answer(EccSource, tags[2], ST_ERROR, '0, "READ right behind it");
      expect_answer(5'd1, tags[0], ST_ERROR, '0, "TAKE flushed by the double error on the bypass");
      expect_error_log(ERR_ECC, EccSource, tags[2], obj_addr(index), 1, "double error on the bypass");
      obj_expect_state(index, MODE_OFF, 0, 0, 0, 0, 0, "object off after a double error on the bypass");
      ecc_check_registers("double error on the bypass");
      index = index + 1 < NumObjects ? index + 1 : NumObjects / 4;
    end

    // No double errors
    for (int bypass = 0; bypass < 2; bypass++) begin
      unused = ecc_position(2);
      position = $urandom_range(EccCodeBits - 1);
      ecc_not_double(index, ecc_pair(position, unused), bypass);
      ecc_not_double(index, ecc_pair(unused, position), bypass);
      ecc_not_double(index, ecc_pair(position, position), bypass);
      ecc_not_double(index, ecc_pair(unused, unused), bypass);
      ecc_not_double(index, ecc_pair(EccCodeBits, EccWordBits - 1), bypass);
    end

    // A domain bit with another bit, from the SRAM and from the bypass. The source map puts
    // the directed source in domain 3 from here on.
    dom_standard_map();
    for (int flip = 0; flip < 2; flip++)
      for (int bypass = 0; bypass < 2; bypass++) begin
        ecc_double_domain(index, EccDomainLow + flip, bypass);
        index = index + 1 < NumObjects ? index + 1 : NumObjects / 4;
      end

    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // ECC_COUNT up to a budget of corrections (+ecc_arms=N, 512 by default), and on into
  // saturation when the budget passes 65,535. Doorbell bursts post 0 to one object without a
  // gap, so the engine writes its record every two cycles and the next beat reads it back
  // by the bypass. We write ECC_INJECT back to back at the same pace and never poll it in
  // between, because a poll per arm made the saturating run take tens of minutes. Each arm
  // is taken by the record write that falls between it and the next write, and a write in
  // the cycle in which ARM clears wins over the clear.
  function automatic int unsigned ecc_saturation_next_check(int unsigned done, int unsigned budget);
    int unsigned next = (done / 8192 + 1) * 8192;
    int unsigned marks[4] = '{256, 32'hfffe, 32'hffff, budget};
    foreach (marks[i]) if (marks[i] > done && marks[i] < next) next = marks[i];
    return next;
  endfunction

  task automatic ecc_saturation_take_results(ref int unsigned tickets[$]);
    logic [31:0] unused;
    logic slverr;
    while (tickets.size() != 0 && u_apb.take_result(tickets[0], unused, slverr)) begin
      if (slverr) env.error($sformatf("ECC_INJECT write %0d answered PSLVERR", tickets[0]));
      void'(tickets.pop_front());
    end
  endtask

  // Writes of ECC_INJECT back to back, the first issued on an edge of the given parity, so
  // that every write ends on that parity
  task automatic ecc_saturation_arm(int unsigned writes, bit parity, inout int unsigned arms);
    int unsigned tickets[$];
    logic [31:0] value;
    @(posedge clk);
    if (env.cycle % 2 != parity) @(posedge clk);
    repeat (writes) begin
      while (u_apb.commands.size() >= 2) @(posedge clk);
      value = ecc_single(arms % EccCodeBits);
      tickets.push_back(u_apb.issue(1'b1, RegEccInject, value, 4'hf));
      env.model.ecc_arm_unknown(value);
      arms++;
      ecc_saturation_take_results(tickets);
    end
    while (tickets.size() != 0) begin
      @(posedge clk);
      ecc_saturation_take_results(tickets);
    end
  endtask

  // The last arm is read back by the beat after its write, so the count is final a few
  // cycles after ARM has cleared
  task automatic ecc_saturation_count(int unsigned arms, output logic [31:0] count);
    logic [31:0] inject;
    int unsigned polls = 0;
    do begin
      csr_read(RegEccInject, inject);
      polls++;
    end while (inject[0] && polls < 20);
    if (inject[0]) env.error($sformatf("ECC_INJECT.ARM still set during the doorbell stream (write %0d)", arms));
    wait_cycles(8);
    csr_read(RegEccCount, count);
  endtask

  task automatic test_ecc_count_saturation();
    int unsigned index = 40;
    int unsigned other = 41;
    int unsigned budget = 512;
    int unsigned arms = 0;
    int unsigned corrections = 0;
    int unsigned next;
    int unsigned taken[2];
    int unsigned target;
    bit parity;
    logic [31:0] count;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    dma_burst bursts[$];
    bit streaming = 1;
    longint unsigned start;
    obj_start();
    if ($value$plusargs("ecc_arms=%d", budget)) $display("ECC injection budget %0d", budget);
    dma_configure(index, MODE_CREDIT, '0, 32'd1);
    obj_config(other, MODE_CREDIT, 1, 2);
    repeat (16) begin
      data.push_back({$urandom, 32'd0});
      strobes.push_back('1);
    end

    fork
      while (streaming) begin
        while (bursts.size() > 0 && bursts[0].done) begin
          if (bursts[0].resp != AXI_RESP_OKAY) env.error($sformatf("burst of posts of 0: B %s", bursts[0].resp.name()));
          void'(bursts.pop_front());
        end
        if (bursts.size() < 8)
          bursts.push_back(u_axi.write_burst(bursts.size(), axi_id_t'(bursts.size()), dma_addr(index), 3'd3,
                                             AXI_BURST_FIXED, data, strobes));
        @(posedge clk);
      end
      begin
        wait_cycles(40);
        start = env.cycle;

        // Back to back on the wrong cycle parity, every second write lands while ARM is still
        // set from the one before, outside the cycle in which it clears, and is lost. A pair
        // of writes on each parity finds the one that keeps them all, and the stream holds
        // that phase because it never stalls.
        for (int p = 0; p < 2; p++) begin
          ecc_saturation_arm(2, p, arms);
          ecc_saturation_count(arms, count);
          taken[p] = count - corrections;
          if (taken[p] < 1 || taken[p] > 2)
            env.error($sformatf("ECC_COUNT %08h after two more writes of ECC_INJECT, %0d before", count, corrections));
          corrections = count;
        end
        parity = taken[0] == 2 ? 0 : 1;
        $display("back-to-back writes of ECC_INJECT on cycle parity 0 and 1: %0d and %0d corrections",
                 taken[0], taken[1]);
        if (taken[parity] != 2) env.error("no cycle parity keeps two writes of ECC_INJECT back to back");

        // Runs up to each check
        while (corrections < budget) begin
          next = ecc_saturation_next_check(corrections, budget);
          ecc_saturation_arm(next - corrections, parity, arms);
          corrections = next;
          ecc_saturation_count(arms, count);
          if (count != (corrections > 32'hffff ? 32'hffff : corrections))
            env.error($sformatf("ECC_COUNT %08h after %0d corrections during the doorbell stream", count,
                                corrections));
        end
        $display("%0d corrections from %0d writes of ECC_INJECT in %0d cycles", corrections, arms,
                 env.cycle - start);
        streaming = 0;
      end
    join
    dma_wait_idle();

    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ after the stream");
    ecc_expect_disarmed("after the stream");
    csr_read(RegEccCount, count);
    if (count != (corrections > 32'hffff ? 32'hffff : corrections))
      env.error($sformatf("ECC_COUNT %08h after %0d corrections", count, corrections));
    csr_expect(RegEccLast, index, '1, "(ECC_LAST after the stream)");

    // At saturation a correction still moves ECC_LAST and sets CORRECTED
    if (corrections > 32'hffff) begin
      for (int n = 0; n < 4; n++) begin
        target = n % 2 == 0 ? other : index;
        ecc_clear_status();
        csr_expect(RegIrqStatus, 32'h0, 32'h8, "(CORRECTED cleared at saturation)");
        ecc_plant(target, ecc_single(ecc_position(n % 2)), obj_read_value(MODE_CREDIT, 0, 0, target == other));
        ecc_expect(OP_OBJ_READ, target, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, target == other),
                   "READ corrected at saturation");
        csr_expect(RegEccCount, 32'hffff, '1, "(ECC_COUNT saturated)");
        csr_expect(RegEccLast, target, '1, "(ECC_LAST at saturation)");
        csr_expect(RegIrqStatus, 32'h8, 32'h8, "(CORRECTED at saturation)");
      end
    end else begin
      $display("NOTE: ECC_COUNT reached %0d of 65535, saturation not checked", count);
    end
    ecc_check_registers("after the stream");

    // A clear starts the count again
    ecc_clear_count();
    env.model.ecc_unknown_resolved();
    csr_expect(RegEccCount, 32'h0, '1, "(ECC_COUNT cleared)");
    ecc_plant(index, ecc_single(ecc_position(0)), obj_read_value(MODE_CREDIT, 0, 0, 0));
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 0), "READ corrected after the clear");
    csr_expect(RegEccCount, 32'h1, '1, "(ECC_COUNT after the clear and one correction)");
    ecc_plant(other, ecc_single(ecc_position(1)), obj_read_value(MODE_CREDIT, 0, 0, 1));
    ecc_expect(OP_OBJ_READ, other, 0, ST_OK, obj_read_value(MODE_CREDIT, 0, 0, 1), "second READ corrected after the clear");
    csr_expect(RegEccCount, 32'h2, '1, "(ECC_COUNT after the clear and two corrections)");
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // A clearing write in the cycle of a correction. We sweep the write across the correction
  // and take the correction's cycle from irq_error_o, which is high exactly while CORRECTED
  // and its enable are set. Edges are counted here, so the write's edge and the first edge
  // after which irq_error_o is high compare exactly.
  longint unsigned ecc_edges = 0;
  longint unsigned ecc_write_edge = 0;
  longint unsigned ecc_rise_edge = 0;
  logic [ApbAddrWidth-1:0] ecc_watch_addr = '0;
  bit ecc_watching = 0;

  always @(posedge clk) begin
    ecc_edges++;
    if (ecc_watching && ecc_write_edge == 0 && apb_req.psel && apb_req.penable && apb_req.pwrite &&
        apb_rsp.pready && apb_req.paddr == ecc_watch_addr)
      ecc_write_edge = ecc_edges;
  end

  always @(negedge clk)
    if (ecc_watching && ecc_rise_edge == 0 && irq_error === 1'b1) ecc_rise_edge = ecc_edges;

  // Returns -1, 0 or 1 for a write before, in or after the correction's cycle
  task automatic ecc_clear_race(bit status_register, int unsigned index, int unsigned delay,
                                output int relation);
    data_t read_value = obj_read_value(MODE_CREDIT, 0, 0, 4);
    logic [ApbAddrWidth-1:0] addr = status_register ? RegIrqStatus : RegEccCount;
    logic [31:0] rdata;
    logic slverr;
    int unsigned ticket;
    tag_t tag;
    string what;

    // One correction first, so a lost clear would show, then CORRECTED cleared
    ecc_plant(index, ecc_single(ecc_position(0)), read_value);
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ before the race");
    ecc_clear_status();
    wait_cycles(2);
    if (irq_error !== 1'b0) env.error("irq_error_o high after CORRECTED was cleared");
    ecc_plant(index, ecc_single(ecc_position(1)), read_value);
    env.model.ecc_collect();

    ecc_write_edge = 0;
    ecc_rise_edge = 0;
    ecc_watch_addr = addr;
    ecc_watching = 1;
    tag = ecc_send(OP_OBJ_READ, index, 0);
    wait_cycles(delay);
    ticket = u_apb.issue(1'b1, addr, status_register ? 32'h8 : 32'h0, 4'hf);
    while (!u_apb.take_result(ticket, rdata, slverr)) @(posedge clk);
    if (slverr) env.error($sformatf("clearing write of %03h answered PSLVERR", addr));
    expect_answer(EccSource, tag, ST_OK, read_value, "READ that meets the single error");
    wait_cycles(4);
    ecc_watching = 0;

    relation = ecc_write_edge < ecc_rise_edge ? -1 : ecc_write_edge == ecc_rise_edge ? 0 : 1;
    what = $sformatf("%s cleared at edge %0d, correction seen at edge %0d", status_register ?
                     "CORRECTED" : "ECC_COUNT", ecc_write_edge, ecc_rise_edge);
    if (ecc_write_edge == 0 || ecc_rise_edge == 0) begin
      env.error($sformatf("%s: the write or the rise of irq_error_o was not seen", what));
      relation = 2;
    end

    // A clear in the correction's cycle comes first
    env.model.ecc_collect();
    if (status_register) begin
      env.model.ecc_flag = relation <= 0;
      if (irq_error !== (relation <= 0))
        env.error($sformatf("%s: irq_error_o is %b", what, irq_error));
    end else begin
      env.model.ecc_total = relation <= 0 ? 1 : 0;
    end
    ecc_check_registers(what);
  endtask

  task automatic test_ecc_clear_in_correction_cycle();
    int unsigned index = 33;
    int relation;
    int unsigned seen[2][3];
    obj_start();
    env.rsp_ready_pct = 100;
    obj_config(index, MODE_CREDIT, 4, 8);
    csr_write(RegIrqEnable, 32'h40);
    foreach (seen[r, k]) seen[r][k] = 0;

    for (int status_register = 0; status_register < 2; status_register++) begin
      int unsigned delay = 0;
      while (delay < 24) begin
        ecc_clear_race(status_register, index, delay, relation);
        if (relation <= 1) seen[status_register][relation+1]++;
        delay++;
      end
      $display("clear of %s before, in and after the correction's cycle: %0d, %0d and %0d runs",
               status_register ? "CORRECTED" : "ECC_COUNT", seen[status_register][0], seen[status_register][1],
               seen[status_register][2]);
      if (seen[status_register][0] == 0 || seen[status_register][1] == 0 || seen[status_register][2] == 0)
        env.error($sformatf("the clear of %s fell %0d times before, %0d times in and %0d times after the correction's cycle",
                            status_register ? "CORRECTED" : "ECC_COUNT", seen[status_register][0],
                            seen[status_register][1], seen[status_register][2]));
    end

    csr_write(RegIrqEnable, 32'h0);
    wait_cycles(2);
    if (irq_error !== 1'b0) env.error("irq_error_o high with IRQ_ENABLE clear");
    ecc_check_registers("at the end");
    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  // Each register written in the first cycle after reset

  task automatic test_ecc_first_cycle();
    logic [31:0] value = ecc_single(77);
    logic [31:0] data;
    int unsigned index = 5;
    data_t read_value = obj_read_value(MODE_CREDIT, 0, 0, 3);
    longint unsigned start;

    // ECC_INJECT: the sweep leaves ARM set, and OBJ_CMD WRITE, the first operation, takes it
    apply_reset(3 + $urandom_range(5));
    csr_write(RegEccInject, value);
    csr_expect(RegEccInject, value, '1, "(ECC_INJECT written in the first cycle)");
    obj_start();
    csr_expect(RegEccInject, value, '1, "(ECC_INJECT after the sweep)");
    env.model.ecc_arm(index, value);
    obj_config(index, MODE_CREDIT, 3, 9);
    ecc_expect_disarmed("after the first OBJ_CMD WRITE");
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ of the record written with bit 77 flipped");
    csr_expect(RegEccLast, index, '1, "(ECC_LAST after the first correction)");
    ecc_check_registers("ECC_INJECT written in the first cycle");

    // ECC_COUNT: a clearing write
    apply_reset(3 + $urandom_range(5));
    csr_write(RegEccCount, 32'hffff_ffff);
    csr_expect(RegEccCount, 32'h0, '1, "(ECC_COUNT written in the first cycle)");
    obj_start();
    obj_config(index, MODE_CREDIT, 3, 9);
    ecc_plant(index, ecc_single(ecc_position(1)), read_value);
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ corrected after ECC_COUNT was written");
    csr_expect(RegEccCount, 32'h1, '1, "(ECC_COUNT after one correction)");
    ecc_check_registers("ECC_COUNT written in the first cycle");

    // ECC_LAST is read-only
    apply_reset(3 + $urandom_range(5));
    csr_write(RegEccLast, 32'hffff_ffff, 4'hf, 1);
    csr_expect(RegEccLast, 32'h0, '1, "(ECC_LAST after a write in the first cycle)");
    obj_start();
    ecc_check_registers("ECC_LAST written in the first cycle");

    // SCRUB with ENABLE and an INTERVAL of 1: a scrub of every tick walks the off records
    // and logs nothing
    apply_reset(3 + $urandom_range(5));
    csr_write(RegScrub, 32'hffff_ff01);
    csr_expect(RegScrub, 32'h0000_ff01, '1, "(SCRUB written in the first cycle)");
    csr_write(RegScrub, 32'h0000_0101);
    start = env.cycle;
    obj_start();
    wait_cycles(TickDivReset * 12);
    csr_read(RegScrub, data);
    if (data[0] !== 1'b1 || data[15:8] != 8'h01 || data[23:16] == 8'h0 ||
        longint'(data[23:16]) > (env.cycle - start) / TickDivReset + 1 || data[31:24] != '0 || data[7:2] != '0)
      env.error($sformatf("SCRUB reads %08h %0d cycles after it was enabled with an interval of 1 tick",
                          data, env.cycle - start));
    csr_write(RegScrub, 32'h0);
    wait_cycles(TickDivReset * 2);
    csr_expect(RegScrub, 32'h0, 32'h0000_ff03, "(SCRUB disabled)");
    csr_expect(RegErrCount, 32'h0, '1, "(ERR_COUNT after scrubs of off records)");
    obj_config(index, MODE_CREDIT, 3, 9);
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ after the scrubs");
    ecc_check_registers("SCRUB written in the first cycle");

    // IRQ_ENABLE.CORRECTED
    apply_reset(3 + $urandom_range(5));
    csr_write(RegIrqEnable, 32'h40);
    csr_expect(RegIrqEnable, 32'h40, '1, "(IRQ_ENABLE.CORRECTED written in the first cycle)");
    obj_start();
    if (irq_error !== 1'b0) env.error("irq_error_o high with no correction");
    obj_config(index, MODE_CREDIT, 3, 9);
    ecc_plant(index, ecc_single(ecc_position(0)), read_value);
    ecc_expect(OP_OBJ_READ, index, 0, ST_OK, read_value, "READ corrected with CORRECTED enabled");
    wait_cycles(2);
    if (irq_error !== 1'b1) env.error("irq_error_o low with CORRECTED and its enable set");
    ecc_check_registers("IRQ_ENABLE.CORRECTED written in the first cycle");
    ecc_clear_status();
    wait_cycles(2);
    if (irq_error !== 1'b0) env.error("irq_error_o high after CORRECTED was cleared");
    csr_expect(RegIrqStatus, 32'h0, 32'h8, "(CORRECTED cleared)");

    obj_check_error_count("at the end");
    flush_and_check();
  endtask

  initial begin
    wait (ecc_selected >= 0);
    case (ecc_selected)
      0: test_ecc_positions();
      1: test_ecc_positions_bypass();
      2: test_ecc_every_operation();
      3: test_ecc_domain_bits();
      4: test_ecc_two_corrections();
      5: test_ecc_double_errors();
      6: test_ecc_count_saturation();
      7: test_ecc_clear_in_correction_cycle();
      default: test_ecc_first_cycle();
    endcase
    test_done = 1;
  end
