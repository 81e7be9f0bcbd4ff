// Tests of the doorbell port

  string dma_test_names[] = '{
    "dma_bursts",
    "dma_narrow",
    "dma_strobes",
    "dma_refused",
    "dma_mixed_burst",
    "dma_wake_latency",
    "dma_core_progress",
    "dma_fast_core",
    "dma_reset_mid_burst",
    "frame_scenario",
    "dma_doorbell_wakes",
    "dma_parity",
    "dma_long_bursts",
    "dma_corners",
    "dma_saturate"
  };

  // Handshake cycles, all sampled in one process so that they compare exactly
  longint unsigned dma_cycle = 0;
  longint unsigned dma_aw_cycle = 0;
  longint unsigned dma_w_cycle = 0;
  longint unsigned dma_req_cycle[int unsigned];
  longint unsigned dma_rsp_cycle[int unsigned];
  longint unsigned dma_first_ready = 0;

  always @(posedge clk) begin
    dma_cycle++;
    if (axi_aw_valid && axi_aw_ready) dma_aw_cycle = dma_cycle;
    if (axi_w_valid && axi_w_ready) dma_w_cycle = dma_cycle;
    if (core_req_valid && core_req_ready) dma_req_cycle[{core_req.source, core_req.tag}] = dma_cycle;
    if (core_rsp_valid && core_rsp_ready) dma_rsp_cycle[{core_rsp.source, core_rsp.tag}] = dma_cycle;
    if (!rst_n) dma_first_ready = 0;
    else if (dma_first_ready == 0 && (axi_aw_ready || axi_w_ready || axi_ar_ready)) dma_first_ready = dma_cycle;
  end

  // Threads of a scenario stop when a reset bumps the epoch
  int dma_epoch = 0;
  int dma_live = 0;

  function automatic addr_t dma_addr(int unsigned index);
    return {env.model.obj_base[AddrWidth-1:ObjWindowOffsetWidth], ObjWindowIdxWidth'(index), 3'b000};
  endfunction

  function automatic axi_id_t dma_id(int channel);
    return ($urandom_range(3) == 0) ? axi_id_t'($urandom) : axi_id_t'(channel);
  endfunction

  // Object configuration through OBJ_CMD WRITE. A known object is followed by the
  // doorbell side too, so only the doorbell port may work on it.
  task automatic dma_configure(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                               bit known = 1);
    int unsigned handle;
    csr_write(RegObjIndex, 32'(index));
    csr_write(RegObjMode, 32'(mode));
    csr_write(RegObjCount, count);
    csr_write(RegObjLimit, limit);
    csr_write(RegObjThreshold, '0);
    handle = env.model.obj_cmd_start(1, index, mode, count, limit, '0, env.cycle);
    csr_write(RegObjCmd, 32'd2);
    env.model.obj_cmd_done(handle, 0, '0);
    if (known) dma.know(index, mode, count, limit);
    else dma.forget(index);
  endtask

  // Object state through OBJ_CMD READ, in the format of OP_OBJ_READ
  int unsigned dma_cmd_wait_states;

  task automatic dma_state(int unsigned index, output data_t state);
    logic [31:0] mode;
    logic [31:0] count;
    logic [31:0] limit;
    logic [31:0] threshold;
    logic [31:0] ring;
    int unsigned handle;
    csr_write(RegObjIndex, 32'(index));
    handle = env.model.obj_cmd_start(0, index, MODE_OFF, '0, '0, '0, env.cycle);
    csr_write(RegObjCmd, 32'd1);
    dma_cmd_wait_states = u_apb.last_wait_states;
    csr_read(RegObjMode, mode);
    csr_read(RegObjCount, count);
    csr_read(RegObjLimit, limit);
    csr_read(RegObjThreshold, threshold);
    csr_read(RegObjRing, ring);
    env.model.obj_cmd_done(handle, 1, '{domain: mode[9:8], held: mode[6], mode: obj_mode_e'(mode[2:0]), generation: mode[4],
                                        waiters: mode[5], count: count, limit: limit,
                                        threshold: threshold, head: ring_idx_t'(ring[15:0]),
                                        tail: ring_idx_t'(ring[31:16])});
    state = dma_state_value(obj_mode_e'(mode[2:0]), mode[4], count, mode[5], ring[15:0]);
  endtask

  // READ layout without the held bit, which these tests never set
  function automatic data_t dma_state_value(obj_mode_e mode, logic generation, count_t count,
                                            bit waiters = 0, logic [15:0] head = '0);
    return {head, 10'h0, mode[2], 1'b0, waiters, mode[1:0], generation, count};
  endfunction

  task automatic dma_expect_state(int unsigned index, data_t expected, string what);
    data_t state;
    dma_state(index, state);
    if (state != expected)
      env.error($sformatf("%s: object %0d reads %09h through OBJ_CMD, expected %09h", what, index,
                          state, expected));
  endtask

  // Every known object against its shadow
  task automatic dma_check_shadow(string what);
    foreach (dma.shadow[index])
      dma_expect_state(index, dma_state_value(dma.shadow[index].mode, dma.shadow[index].generation,
                                              dma.shadow[index].count), what);
  endtask

  function automatic dma_burst dma_post(int channel, int unsigned index, count_t amount,
                                        logic [AxiStrbWidth-1:0] strb = '1);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strobes[$];
    data.push_back({$urandom, amount});
    strobes.push_back(strb);
    return u_axi.write_burst(channel, dma_id(channel), dma_addr(index), 3'd3, AXI_BURST_INCR, data,
                             strobes);
  endfunction

  function automatic dma_burst dma_read(int channel, int unsigned index, int unsigned beats = 1,
                                        logic [2:0] size = 3'd3, axi_burst_e burst = AXI_BURST_INCR);
    return u_axi.read_burst(channel, dma_id(channel), dma_addr(index), beats, size, burst);
  endfunction

  task automatic dma_expect_b(dma_burst b, axi_resp_e resp, string what);
    u_axi.wait_done(b);
    if (b.done && b.resp != resp)
      env.error($sformatf("%s: B %s, expected %s", what, b.resp.name(), resp.name()));
  endtask

  task automatic dma_expect_r(dma_burst b, int unsigned beat, axi_resp_e resp, data_t data,
                              string what);
    u_axi.wait_done(b);
    if (!b.done) return;
    if (b.rresp[beat] != resp || b.rdata[beat] != data)
      env.error($sformatf("%s: R beat %0d %s data %016h, expected %s data %016h", what, beat,
                          b.rresp[beat].name(), b.rdata[beat], resp.name(), data));
  endtask

  task automatic dma_wait_idle(int unsigned timeout = 100_000);
    for (int unsigned n = 0; n < timeout && !u_axi.idle(); n++) @(posedge clk);
    if (!u_axi.idle())
      env.error($sformatf("doorbell port still busy: %0d AW, %0d W, %0d AR queued, %0d B and %0d R owed",
                          u_axi.aw_queue.size(), u_axi.w_queue.size(), u_axi.ar_queue.size(),
                          u_axi.b_expect.size(), u_axi.r_expect.size()));
  endtask

  // A core object operation, sent again after RETRY. Returns alive = 0 when a reset ends it.
  task automatic dma_core_op(int requester, logic [4:0] opcode, int unsigned index, count_t amount,
                             source_t source, inout tag_t tag, input int epoch,
                             output core_rsp_t rsp, output bit alive);
    tb_req_t req;
    int unsigned k;
    longint unsigned start;
    alive = 0;
    forever begin
      req = make_req(opcode, SIZE_64, dma_addr(index), {$urandom, amount}, source, tag);
      req.requester = requester;
      k = {source, tag};
      tag++;
      env.push_request(requester, req);
      start = env.cycle;
      while (!answers.exists(k) && epoch == dma_epoch && env.cycle - start < 50_000) @(posedge clk);
      if (epoch != dma_epoch) return;
      if (!answers.exists(k)) begin
        env.error($sformatf("no response for %s", req_text(req)));
        return;
      end
      rsp = answers[k].rsp;
      answers.delete(k);
      if (rsp.status != ST_RETRY) break;
      repeat (4 + $urandom_range(16)) @(posedge clk);
      if (epoch != dma_epoch) return;
    end
    alive = 1;
  endtask

  task automatic dma_pause(int unsigned cycles, int epoch);
    for (int unsigned n = 0; n < cycles && epoch == dma_epoch; n++) @(posedge clk);
  endtask

  task automatic dma_wait_burst(dma_burst b, int epoch);
    while (!b.done && !b.lost && epoch == dma_epoch) @(posedge clk);
  endtask

  function automatic void dma_backpressure(int unsigned ready_low, int unsigned ready_high);
    u_axi.b_ready_pct = ready_low + $urandom_range(ready_high - ready_low);
    u_axi.r_ready_pct = ready_low + $urandom_range(ready_high - ready_low);
    u_axi.w_valid_pct = ready_low + $urandom_range(ready_high - ready_low);
    u_axi.ax_valid_pct = ready_low + $urandom_range(ready_high - ready_low);
  endfunction

  // Random bursts of one channel over objects 0 to objects-1, never past the last one
  task automatic dma_random_channel(int channel, int unsigned bursts, int unsigned objects,
                                    int unsigned write_pct);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    for (int unsigned n = 0; n < bursts; n++) begin
      bit write = $urandom_range(99) < write_pct;
      logic [2:0] size = ($urandom_range(9) < 7) ? 3'd3 : 3'd2;
      axi_burst_e burst = ($urandom_range(9) < 7) ? AXI_BURST_INCR : AXI_BURST_FIXED;
      int unsigned beats = ($urandom_range(9) == 0) ? 9 + $urandom_range(7) : 1 + $urandom_range(7);
      int unsigned span = burst == AXI_BURST_FIXED ? 1 : size == 3'd3 ? beats : (beats + 2) / 2;
      int unsigned first = $urandom_range(objects - span);
      addr_t addr = dma_addr(first);
      if (size == 3'd2) addr[2] = 1'($urandom);

      repeat ($urandom_range(12)) @(posedge clk);
      while (u_axi.outstanding[channel] >= 3) @(posedge clk);
      if (write) begin
        data.delete();
        strb.delete();
        for (int unsigned i = 0; i < beats; i++) begin
          addr_t beat_addr = burst == AXI_BURST_FIXED ? addr :
              (addr & ~addr_t'((1 << size) - 1)) + addr_t'(i * (1 << size));
          if (i == 0) beat_addr = addr;
          data.push_back({$urandom, 32'($urandom_range(15))});
          strb.push_back(u_axi.lanes(beat_addr, size));
        end
        b = u_axi.write_burst(channel, dma_id(channel), addr, size, burst, data, strb);
      end else begin
        b = u_axi.read_burst(channel, dma_id(channel), addr, beats, size, burst);
      end
    end
    dma_live--;
  endtask

  // Random INCR and FIXED bursts of 4 and 8 bytes from 16 channels on credit, flag and barrier
  // objects that only the doorbell port touches, checked beat by beat
  task automatic test_dma_bursts();
    int unsigned objects = 24;
    random_home(10, 100);
    for (int i = 0; i < 16; i++) dma_configure(i, MODE_CREDIT, count_t'(i), 32'hfff0_0000);
    for (int i = 16; i < 20; i++) dma_configure(i, MODE_FLAG, '0, 32'd1);
    for (int i = 20; i < 24; i++) dma_configure(i, MODE_BARRIER, '0, count_t'(2 + i % 3));
    dma_backpressure(50, 90);
    clear_error_log();

    // Phases of writes only, reads only and both
    for (int phase = 0; phase < 6; phase++) begin
      dma_live = 16;
      for (int c = 0; c < 16; c++) begin
        automatic int channel = c;
        automatic int unsigned write_pct = phase % 3 == 0 ? 100 : phase % 3 == 1 ? 0 : 60;
        fork
          dma_random_channel(channel, 6, objects, write_pct);
        join_none
      end
      while (dma_live > 0) @(posedge clk);
      dma_wait_idle();
    end
    dma_wait_idle();
    $display("doorbell: %0d AW, %0d W, %0d AR, %0d B, %0d R (%0d checked against the test); B stalled %0d, R stalled %0d cycles",
             u_axi.aw_transfers, u_axi.w_transfers, u_axi.ar_transfers, u_axi.b_transfers,
             u_axi.r_transfers, dma.reads_known, u_axi.b_stalled, u_axi.r_stalled);
    if (dma.reads_known < u_axi.r_transfers / 2)
      env.error($sformatf("only %0d of %0d read beats had a known value", dma.reads_known,
                          u_axi.r_transfers));
    if (u_axi.b_stalled == 0 || u_axi.r_stalled == 0) env.error("B or R never met backpressure");
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(no doorbell error)");
    dma_check_shadow("after the bursts");
    flush_and_check();
  endtask

  // 4-byte beats: INCR rings each object once with its low word, the high word is ignored
  task automatic test_dma_narrow();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    random_home(10, 100);
    for (int i = 0; i < 16; i++) dma_configure(i, MODE_CREDIT, '0, 32'd1000);
    dma_configure(16, MODE_FLAG, '0, 32'd1);
    clear_error_log();

    // INCR over objects 0 to 7, amounts 1 to 8 in the low words and noise in the high words
    for (int i = 0; i < 16; i++) begin
      data.push_back(i % 2 ? {32'(i + 1000), $urandom} : {$urandom, 32'(i / 2 + 1)});
      strb.push_back(i % 2 ? 8'hf0 : 8'h0f);
    end
    b = u_axi.write_burst(0, 4'd1, dma_addr(0), 3'd2, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "INCR of 4-byte beats");

    // FIXED on the low word applies every beat, on the high word none
    data.delete();
    strb.delete();
    repeat (4) begin
      data.push_back({$urandom, 32'd2});
      strb.push_back(8'h0f);
    end
    b = u_axi.write_burst(1, 4'd2, dma_addr(8), 3'd2, AXI_BURST_FIXED, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "FIXED on a low word");
    foreach (strb[i]) strb[i] = 8'hf0;
    b = u_axi.write_burst(1, 4'd2, dma_addr(8) + 40'd4, 3'd2, AXI_BURST_FIXED, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "FIXED on a high word");

    // INCR from a high word: objects 10 and 11 are rung, 9 is not
    data.delete();
    strb.delete();
    for (int i = 0; i < 5; i++) begin
      data.push_back({32'd7, 32'd3});
      strb.push_back(i % 2 ? 8'h0f : 8'hf0);
    end
    b = u_axi.write_burst(2, 4'd3, dma_addr(9) + 40'd4, 3'd2, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "INCR from a high word");

    // Flag set and clear through 4-byte beats
    data.delete();
    strb.delete();
    data.push_back({32'd0, 32'd1});
    strb.push_back(8'h0f);
    b = u_axi.write_burst(3, 4'd4, dma_addr(16), 3'd2, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "flag set by a 4-byte beat");
    dma_wait_idle();

    // Reads of either size return the whole state on all lanes
    b = dma_read(4, 0, 4, 3'd2, AXI_BURST_INCR);
    dma_expect_r(b, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd1), "4-byte read, low word");
    dma_expect_r(b, 1, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd1), "4-byte read, high word");
    dma_expect_r(b, 3, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd2), "4-byte read of object 1");
    b = dma_read(4, 8, 3, 3'd2, AXI_BURST_FIXED);
    dma_expect_r(b, 2, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd8), "FIXED 4-byte read");
    b = dma_read(5, 9, 3, 3'd3, AXI_BURST_INCR);
    dma_expect_r(b, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd0), "object 9");
    dma_expect_r(b, 1, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd3), "object 10");
    dma_expect_r(b, 2, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd3), "object 11");
    b = dma_read(6, 16, 1, 3'd2, AXI_BURST_INCR);
    dma_expect_r(b, 0, AXI_RESP_OKAY, dma_state_value(MODE_FLAG, 1'b0, 32'd1), "flag");
    dma_wait_idle();

    csr_expect(RegErrCount, 32'h0, 32'hffff, "(no doorbell error)");
    dma_check_shadow("after the 4-byte bursts");
    flush_and_check();
  endtask

  // Strobes: all ones applies, all zero is ignored, anything else on the low word fails
  task automatic test_dma_strobes();
    logic [AxiStrbWidth-1:0] strobes[] = '{8'hff, 8'h00, 8'h0f, 8'hf0, 8'h07, 8'h1e, 8'hf8, 8'h8f,
                                            8'h01, 8'hff};
    axi_resp_e expected[] = '{AXI_RESP_OKAY, AXI_RESP_OKAY, AXI_RESP_OKAY, AXI_RESP_OKAY,
                              AXI_RESP_SLVERR, AXI_RESP_SLVERR, AXI_RESP_SLVERR, AXI_RESP_OKAY,
                              AXI_RESP_SLVERR, AXI_RESP_OKAY};
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    int unsigned failing = 0;
    addr_t first_failing = '0;
    dma_burst b;
    random_home(10, 100);
    dma_configure(3, MODE_CREDIT, '0, 32'd1000);
    dma_configure(4, MODE_CREDIT, '0, 32'd1000);
    clear_error_log();

    // One beat per burst
    foreach (strobes[i]) begin
      b = dma_post(i % 16, 3, count_t'(i + 1), strobes[i]);
      dma_expect_b(b, expected[i], $sformatf("single beat, WSTRB %02h", strobes[i]));
      if (expected[i] == AXI_RESP_SLVERR) begin
        if (failing == 0) first_failing = dma_addr(3);
        failing++;
      end
    end
    dma_expect_state(3, dma_state_value(MODE_CREDIT, 1'b0, 32'd22),
                     "strobes one by one");
    expect_error_log(ERR_DOORBELL, '0, '0, first_failing, failing, "partial strobes");

    // The same beats in one FIXED burst: SLVERR, the good beats still apply
    clear_error_log();
    foreach (strobes[i]) begin
      data.push_back({$urandom, 32'(i + 1)});
      strb.push_back(strobes[i]);
    end
    b = u_axi.write_burst(7, 4'd7, dma_addr(4), 3'd3, AXI_BURST_FIXED, data, strb);
    dma_expect_b(b, AXI_RESP_SLVERR, "FIXED burst with partial strobes");
    dma_expect_state(4, dma_state_value(MODE_CREDIT, 1'b0, 32'd22), "strobes in one burst");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(4), failing, "partial strobes in one burst");
    if (dma.logged_always != 2 * failing)
      env.error($sformatf("the doorbell model logged %0d errors, the test counts %0d",
                          dma.logged_always, 2 * failing));
    flush_and_check();
  endtask

  // WRAP, sizes other than 4 and 8 bytes, and bursts outside the window apply nothing
  task automatic test_dma_refused();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    logic [2:0] sizes[] = '{3'd0, 3'd1, 3'd4};
    addr_t outside[] = '{40'h10_0000_0000, dma_addr(0) - 40'd8, {dma_addr(0)} ^ 40'h800};
    int unsigned last_index = ObjWindowBytes / ObjStrideBytes - 1;
    dma_burst b;
    random_home(10, 100);
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, 32'd5, 32'd1000);
    dma_backpressure(40, 100);
    for (int i = 0; i < 4; i++) begin
      data.push_back({$urandom, 32'd1});
      strb.push_back('1);
    end

    clear_error_log();
    b = u_axi.write_burst(1, 4'd1, dma_addr(4), 3'd3, AXI_BURST_WRAP, data, strb);
    dma_expect_b(b, AXI_RESP_SLVERR, "WRAP write");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(4), 1, "WRAP write");
    env.hit("dma_refused_wrap");

    clear_error_log();
    b = u_axi.read_burst(2, 4'd2, dma_addr(4), 4, 3'd3, AXI_BURST_WRAP);
    u_axi.wait_done(b);
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(4), 1, "WRAP read");

    foreach (sizes[s]) begin
      clear_error_log();
      b = u_axi.write_burst(3, 4'd3, dma_addr(2), sizes[s], AXI_BURST_INCR, data, strb);
      dma_expect_b(b, AXI_RESP_SLVERR, $sformatf("write of size %0d", sizes[s]));
      b = u_axi.read_burst(4, 4'd4, dma_addr(2), 2, sizes[s], AXI_BURST_FIXED);
      u_axi.wait_done(b);
      expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(2), 2, $sformatf("size %0d", sizes[s]));
      env.hit("dma_refused_size");
    end

    foreach (outside[k]) begin
      clear_error_log();
      b = u_axi.write_burst(5, 4'd5, outside[k], 3'd3, AXI_BURST_INCR, data, strb);
      dma_expect_b(b, AXI_RESP_DECERR, $sformatf("write at %010h", outside[k]));
      b = u_axi.read_burst(6, 4'd6, outside[k], 3, 3'd3, AXI_BURST_INCR);
      u_axi.wait_done(b);
      expect_error_log(ERR_DOORBELL, '0, '0, outside[k], 2, $sformatf("outside at %010h", outside[k]));
      env.hit("dma_refused_decerr");
    end

    // Refused bursts back to back with good ones, none of them applied
    clear_error_log();
    for (int n = 0; n < 12; n++) begin
      case (n % 4)
        0: b = u_axi.write_burst(n, axi_id_t'(n), dma_addr(1), 3'd3, AXI_BURST_WRAP, data, strb);
        1: b = u_axi.write_burst(n, axi_id_t'(n), outside[0], 3'd3, AXI_BURST_INCR, data, strb);
        2: b = u_axi.read_burst(n, axi_id_t'(n), dma_addr(6), 2, 3'd1, AXI_BURST_INCR);
        default: b = u_axi.write_burst(n, axi_id_t'(n), dma_addr(6), 3'd3, AXI_BURST_FIXED, data, strb);
      endcase
    end
    dma_wait_idle();
    csr_expect(RegErrCount, 32'd9, 32'hffff, "(nine refused bursts)");

    // Outside the window and WRAP at once: the window decides
    clear_error_log();
    b = u_axi.write_burst(12, 4'd12, outside[0], 3'd3, AXI_BURST_WRAP, data, strb);
    dma_expect_b(b, AXI_RESP_DECERR, "WRAP write outside the window");
    b = u_axi.read_burst(13, 4'd13, outside[0], 4, 3'd1, AXI_BURST_WRAP);
    u_axi.wait_done(b);
    expect_error_log(ERR_DOORBELL, '0, '0, outside[0], 2, "WRAP outside the window");

    // The reduced build refuses indices from NumObjects on, whatever the strobes
    if (NumObjects < last_index + 1) begin
      dma_configure(NumObjects - 2, MODE_CREDIT, '0, 32'd100);
      dma_configure(NumObjects - 1, MODE_CREDIT, '0, 32'd100);
      clear_error_log();
      strb[1] = '0;
      strb[3] = '0;
      b = u_axi.write_burst(11, 4'd11, dma_addr(NumObjects - 2), 3'd3, AXI_BURST_INCR, data, strb);
      strb[1] = '1;
      strb[3] = '1;
      dma_expect_b(b, AXI_RESP_SLVERR, "INCR write past the last object");
      b = u_axi.read_burst(12, 4'd12, dma_addr(NumObjects - 1), 2, 3'd3, AXI_BURST_INCR);
      dma_expect_r(b, 1, AXI_RESP_SLVERR, '0, "read past the last object");
      expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(NumObjects), 3, "beats past the last object");
      env.hit("dma_index_limit");
    end

    // With OBJ_BASE[11] clear an INCR burst can run past the end of the window, and those
    // beats fail
    csr_write(RegObjBaseLo, 32'hffff_f000);
    if (NumObjects > last_index) begin
      dma_configure(last_index - 1, MODE_CREDIT, '0, 32'd100);
      dma_configure(last_index, MODE_CREDIT, '0, 32'd100);
    end
    clear_error_log();
    b = u_axi.write_burst(14, 4'd14, dma_addr(last_index - 1), 3'd3, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_SLVERR, "INCR write past the end of the window");
    b = u_axi.read_burst(15, 4'd15, dma_addr(last_index - 1), 4, 3'd3, AXI_BURST_INCR);
    if (NumObjects > last_index)
      dma_expect_r(b, 1, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd1), "last object");
    dma_expect_r(b, 2, AXI_RESP_SLVERR, '0, "first beat past the window");
    if (NumObjects > last_index)
      expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(0) + 40'h800, 4, "beats past the window");
    else
      expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(last_index - 1), 8, "beats past the window");
    env.hit("dma_window_end");
    dma_check_shadow("after refused bursts");
    flush_and_check();
  endtask

  // One burst over objects of every kind, one of them off and one at its limit
  task automatic test_dma_mixed_burst();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    random_home(10, 100);
    dma_configure(0, MODE_CREDIT, '0, 32'd100);
    dma_configure(1, MODE_CREDIT, 32'd7, 32'd100);
    dma_configure(2, MODE_CREDIT, '0, 32'd100);
    dma.know(3, MODE_OFF, '0, '0);
    dma_configure(4, MODE_CREDIT, '0, 32'd100);
    dma_configure(5, MODE_FLAG, '0, 32'd1);
    dma_configure(6, MODE_BARRIER, '0, 32'd2);
    dma_configure(7, MODE_CREDIT, 32'd10, 32'd10);
    clear_error_log();

    for (int i = 0; i < 8; i++) begin
      data.push_back({$urandom, 32'(i + 1)});
      strb.push_back('1);
    end
    b = u_axi.write_burst(9, 4'd9, dma_addr(0), 3'd3, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_SLVERR, "burst over an off object and a full one");
    dma_expect_state(0, dma_state_value(MODE_CREDIT, 1'b0, 32'd1), "beat 0");
    dma_expect_state(1, dma_state_value(MODE_CREDIT, 1'b0, 32'd9), "beat 1");
    dma_expect_state(2, dma_state_value(MODE_CREDIT, 1'b0, 32'd3), "beat 2");
    dma_expect_state(3, dma_state_value(MODE_OFF, 1'b0, 32'd0), "beat 3 on the off object");
    dma_expect_state(4, dma_state_value(MODE_CREDIT, 1'b0, 32'd5), "beat 4");
    dma_expect_state(5, dma_state_value(MODE_FLAG, 1'b0, 32'd0), "beat 5 clears the flag");
    dma_expect_state(6, dma_state_value(MODE_BARRIER, 1'b0, 32'd1), "beat 6 arrives");
    dma_expect_state(7, dma_state_value(MODE_CREDIT, 1'b0, 32'd10), "beat 7 past the limit");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(3), 2, "failing beats of the burst");

    // The same burst again, now the barrier releases and the flag is set by an odd amount
    clear_error_log();
    data.delete();
    strb.delete();
    for (int i = 0; i < 8; i++) begin
      data.push_back({$urandom, 32'(2 * i + 1)});
      strb.push_back('1);
    end
    b = u_axi.write_burst(10, 4'd10, dma_addr(0), 3'd3, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_SLVERR, "second burst");
    dma_expect_state(5, dma_state_value(MODE_FLAG, 1'b0, 32'd1), "flag set");
    dma_expect_state(6, dma_state_value(MODE_BARRIER, 1'b1, 32'd0), "barrier released");
    expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(3), 2, "failing beats of the second burst");

    // Without the bad objects the burst answers OKAY
    data.delete();
    strb.delete();
    for (int i = 0; i < 3; i++) begin
      data.push_back({$urandom, 32'(1 - i % 2)});
      strb.push_back('1);
    end
    b = u_axi.write_burst(11, 4'd11, dma_addr(4), 3'd3, AXI_BURST_INCR, data, strb);
    dma_expect_b(b, AXI_RESP_OKAY, "burst over good objects");
    dma_check_shadow("after the mixed bursts");
    flush_and_check();
  endtask

  // Cycles from an accepted beat to a response, or a value that fails every target when the
  // response never came
  function automatic int unsigned dma_latency(int unsigned k, longint unsigned accepted,
                                              int unsigned worst);
    int unsigned latency = 1000;
    if (dma_rsp_cycle.exists(k) && dma_rsp_cycle[k] >= accepted) latency = dma_rsp_cycle[k] - accepted;
    return latency > worst ? latency : worst;
  endfunction

  // From the beat's handshake (AW and W both done) to the wake at the core response port
  task automatic test_dma_wake_latency();
    int unsigned worst = 0;
    int unsigned first_wake;
    int unsigned last_wake;
    int unsigned gap = 0;
    longint unsigned accepted;
    longint unsigned previous;
    core_rsp_t rsp;
    dma_burst b;
    random_home(10, 100);
    env.rsp_ready_pct = 100;

    // A parked take woken by a posted credit
    for (int n = 0; n < 8; n++) begin
      dma_configure(n, MODE_CREDIT, '0, 32'd4, 0);
      send(OP_OBJ_TAKE, SIZE_64, dma_addr(n), 64'd1, 5'(n), 6'd1);
      wait_cycles(40);
      if (answered(5'(n), 6'd1)) env.error($sformatf("take on empty object %0d answered at once", n));
      b = dma_post(n, n, 32'd1);
      expect_answer(5'(n), 6'd1, ST_OK, 64'd0, "take woken by a doorbell post");
      accepted = dma_aw_cycle > dma_w_cycle ? dma_aw_cycle : dma_w_cycle;
      worst = dma_latency({5'(n), 6'd1}, accepted, worst);
      dma_expect_b(b, AXI_RESP_OKAY, "post that wakes a take");
      wait_cycles(10);
    end
    metric("dma_wake_latency", real'(worst), "cycles", "<=", 10.0);

    // A doorbell arrival releasing seven parked core arrivals
    dma_configure(10, MODE_BARRIER, '0, 32'd8, 0);
    for (int n = 0; n < 7; n++) send(OP_OBJ_ARRIVE, SIZE_64, dma_addr(10), 64'd0, 5'(8 + n), 6'd2);
    wait_cycles(60);
    b = dma_post(3, 10, 32'd1);
    for (int n = 0; n < 7; n++) expect_answer(5'(8 + n), 6'd2, ST_OK, 64'd0, "barrier wake");
    accepted = dma_aw_cycle > dma_w_cycle ? dma_aw_cycle : dma_w_cycle;
    first_wake = '1;
    last_wake = 0;
    for (int n = 0; n < 7; n++) begin
      int unsigned latency = dma_latency({5'(8 + n), 6'd2}, accepted, 0);
      if (latency < first_wake) first_wake = latency;
      if (latency > last_wake) last_wake = latency;
    end
    dma_expect_b(b, AXI_RESP_OKAY, "releasing arrival");
    metric("dma_barrier_first_wake", real'(first_wake), "cycles", "<=", 10.0);
    metric("dma_barrier_last_wake", real'(last_wake), "cycles", "<=", 16.0);
    flush_and_check();
  endtask

  bit dma_flooding = 0;
  bit dma_apb_running = 0;

  task automatic dma_flood_channel(int channel);
    while (dma_flooding) begin
      if (u_axi.outstanding[channel] < 4) void'(dma_post(channel, channel % 8, 32'd1));
      @(posedge clk);
    end
    dma_live--;
  endtask

  // A core operation waits behind at most four doorbell or continuation operations in a
  // row, so its latency under a doorbell flood stays within the idle latency plus five
  // passes of two cycles
  task automatic test_dma_core_progress();
    int unsigned idle_worst = 0;
    int unsigned busy_worst = 0;
    int unsigned apb_idle = 0;
    int unsigned apb_busy = 0;
    int unsigned operations = 0;
    int unsigned mixed_worst = 0;
    tag_t tag = '0;
    core_rsp_t rsp;
    bit alive;
    data_t state;
    random_home(10, 100);
    env.rsp_ready_pct = 100;
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, 32'd4, 32'd4, 0);

    // Idle latency of the same operations
    for (int n = 0; n < 24; n++) begin
      int unsigned k = {5'd20, tag};
      dma_core_op(DirectedPort, n % 2 ? OP_OBJ_READ : OP_OBJ_TRY_TAKE, n % 8, 32'd1, 5'd20, tag,
                  dma_epoch, rsp, alive);
      if (!alive) break;
      idle_worst = dma_latency(k, dma_req_cycle.exists(k) ? dma_req_cycle[k] : 0, idle_worst);
      wait_cycles(3);
    end
    for (int n = 0; n < 4; n++) begin
      dma_state(n, state);
      if (dma_cmd_wait_states > apb_idle) apb_idle = dma_cmd_wait_states;
    end
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, 32'd4, 32'd4, 0);

    // Sixteen channels post to full rings back to back while one core takes and reads
    u_axi.b_ready_pct = 100;
    u_axi.r_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    dma_flooding = 1;
    dma_live = 16;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        dma_flood_channel(channel);
      join_none
    end
    wait_cycles(50);
    for (int n = 0; n < 200; n++) begin
      int unsigned k = {5'd21, tag};
      dma_core_op(DirectedPort, $urandom_range(2) == 0 ? OP_OBJ_READ : OP_OBJ_TRY_TAKE, $urandom_range(7),
                  32'd1, 5'd21, tag, dma_epoch, rsp, alive);
      busy_worst = dma_latency(k, dma_req_cycle.exists(k) ? dma_req_cycle[k] : 0, busy_worst);
      if (!alive) break;
      operations++;
      if (n % 2 == 0) wait_cycles($urandom_range(3));
    end
    for (int n = 0; n < 16; n++) begin
      dma_state(n % 8, state);
      if (dma_cmd_wait_states > apb_busy) apb_busy = dma_cmd_wait_states;
    end

    // With OBJ_CMD reads waiting too, a core operation may also wait for one of them and
    // four more doorbell operations
    dma_apb_running = 1;
    fork
      while (dma_apb_running) dma_state($urandom_range(7), state);
    join_none
    for (int n = 0; n < 100; n++) begin
      int unsigned k = {5'd22, tag};
      dma_core_op(DirectedPort, $urandom_range(2) == 0 ? OP_OBJ_READ : OP_OBJ_TRY_TAKE, $urandom_range(7),
                  32'd1, 5'd22, tag, dma_epoch, rsp, alive);
      if (!alive) break;
      mixed_worst = dma_latency(k, dma_req_cycle.exists(k) ? dma_req_cycle[k] : 0, mixed_worst);
      if (n % 2 == 0) wait_cycles($urandom_range(3));
    end
    dma_apb_running = 0;
    wait_cycles(100);
    dma_flooding = 0;
    while (dma_live > 0) @(posedge clk);
    dma_wait_idle();

    $display("core operation latency: idle %0d, under doorbells %0d cycles over %0d operations; OBJ_CMD wait states idle %0d, under doorbells %0d; %0d doorbell beats",
             idle_worst, busy_worst, operations, apb_idle, apb_busy, u_axi.w_transfers);
    metric("dma_core_op_worst_cycles", real'(busy_worst), "cycles", "<=", real'(idle_worst + 10));
    metric("dma_obj_cmd_worst_wait_states", real'(apb_busy), "cycles", "<=", real'(apb_idle + 10));
    metric("dma_core_op_worst_with_obj_cmd", real'(mixed_worst), "cycles", "<=", real'(idle_worst + 20));
    if (dma.bursts_failed == 0) env.error("no post found a full ring");
    flush_and_check();
  endtask

  // A fast core reaches the next generation's barrier before the slow cores of the last one
  // are woken. It parks in the new generation, which doorbell arrivals then release.
  task automatic test_dma_fast_core();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    random_home(10, 100);
    dma_configure(12, MODE_BARRIER, '0, 32'd8, 0);
    for (int round = 0; round < 2; round++) begin
      for (int n = 0; n < 7; n++) send(OP_OBJ_ARRIVE, SIZE_64, dma_addr(12), 64'd0, 5'(n), 6'(round));
      wait_cycles(40);

      // Hold the wakes back while the releasing arrival and the fast core's next one go in
      env.rsp_stall = 1;
      wait_cycles(2);
      send(OP_OBJ_ARRIVE, SIZE_64, dma_addr(12), 64'd0, 5'd7, 6'(round));
      send(OP_OBJ_ARRIVE, SIZE_64, dma_addr(12), 64'd0, 5'd7, 6'(round + 8));
      wait_cycles(30);
      env.rsp_stall = 0;
      for (int n = 0; n < 8; n++)
        expect_answer(5'(n), 6'(round), ST_OK, 64'd0, "arrival of the old generation");
      wait_cycles(40);
      if (answered(5'd7, 6'(round + 8))) env.error("the fast core was answered before its generation ended");

      // Seven doorbell arrivals release the new generation
      data.delete();
      strb.delete();
      repeat (7) begin
        data.push_back(64'($urandom));
        strb.push_back('1);
      end
      b = u_axi.write_burst(round, 4'(round), dma_addr(12), 3'd3, AXI_BURST_FIXED, data, strb);
      expect_answer(5'd7, 6'(round + 8), ST_OK, 64'd1, "fast core, new generation");
      dma_expect_b(b, AXI_RESP_OKAY, "doorbell arrivals");
      dma_expect_state(12, dma_state_value(MODE_BARRIER, 1'b0, 32'd0), "barrier after two generations");
    end
    flush_and_check();
  endtask

  // Reset in mid-burst, with W ahead of AW, and an access from the first cycle after reset
  task automatic test_dma_reset_mid_burst();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    logic [31:0] status;
    longint unsigned busy_seen;
    dma_burst b;
    dma_burst late_write;
    dma_burst late_read;
    random_home(10, 100);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 4; i++) dma_configure(i, MODE_CREDIT, '0, 32'd100_000);
      u_axi.w_valid_pct = 30;
      u_axi.ax_valid_pct = round == 1 ? 5 : 60;
      u_axi.b_ready_pct = round == 2 ? 10 : 100;
      u_axi.r_ready_pct = round == 2 ? 10 : 100;
      for (int c = 0; c < 6; c++) begin
        data.delete();
        strb.delete();
        repeat (16) begin
          data.push_back({$urandom, 32'd1});
          strb.push_back('1);
        end
        b = u_axi.write_burst(c, axi_id_t'(c), dma_addr(c % 4), 3'd3, AXI_BURST_FIXED, data, strb);
        if (c % 2 == 0) b = dma_read(c, c % 4, 4);
      end
      for (int n = 0; n < 20_000 && u_axi.w_transfers < 20 + 5 * round; n++) @(posedge clk);
      if (u_axi.w_transfers < 20 + 5 * round) env.error("the doorbell port took too few W beats");
      if (round == 1 && u_axi.aw_transfers * 16 >= u_axi.w_transfers)
        $display("note: W did not lead AW at the reset (%0d AW, %0d W)", u_axi.aw_transfers,
                 u_axi.w_transfers);
      env.hit("dma_reset_mid_burst");

      // The late accesses are queued while rst_ni is low and presented from the first edge.
      // The last round resets a second time while the sweep runs and the accesses wait.
      for (int again = 0; again < (round == 3 ? 2 : 1); again++) begin
        if (again > 0) wait_cycles(10 + $urandom_range(60));
        dma_epoch++;
        fork
          apply_reset(2 + round);
          begin
            @(negedge rst_n);
            @(posedge rst_n);
            u_axi.clear_statistics();
            dma.know(1, MODE_OFF, '0, '0);
            late_write = dma_post(7, 1, 32'd1);
            late_read = dma_read(8, 2);
          end
        join
      end
      u_axi.w_valid_pct = 100;
      u_axi.ax_valid_pct = 100;
      u_axi.b_ready_pct = 100;
      u_axi.r_ready_pct = 100;

      // STATUS is read through a register stage, so a ready up to two cycles before the last
      // INIT_BUSY reading is still allowed
      busy_seen = 0;
      do begin
        csr_read(RegStatus, status);
        if (status[2]) busy_seen = dma_cycle;
      end while (status[2]);
      if (busy_seen == 0) env.error("STATUS.INIT_BUSY was not seen after reset");
      if (dma_first_ready != 0 && dma_first_ready + 2 <= busy_seen)
        env.error($sformatf("a doorbell ready rose at cycle %0d, INIT_BUSY read 1 at %0d",
                            dma_first_ready, busy_seen));

      dma_expect_b(late_write, AXI_RESP_SLVERR, "post to an off object right after reset");
      u_axi.wait_done(late_read);
      if (late_read.done && late_read.rresp[0] == AXI_RESP_OKAY &&
          late_read.rdata[0] != dma_state_value(MODE_OFF, 1'b0, '0))
        env.error($sformatf("object 2 read %016h after reset, expected an off object",
                            late_read.rdata[0]));
      $display("round %0d: first doorbell ready at cycle %0d, INIT_BUSY last seen at %0d", round,
               dma_first_ready, busy_seen);

      // Every object is off after the sweep, and the port works again
      for (int i = 0; i < 4; i++)
        dma_expect_state(i, dma_state_value(MODE_OFF, 1'b0, '0), "after reset");
      dma_configure(2, MODE_CREDIT, '0, 32'd10);
      b = dma_post(9, 2, 32'd3);
      dma_expect_b(b, AXI_RESP_OKAY, "post after reset");
      b = dma_read(10, 2);
      dma_expect_r(b, 0, AXI_RESP_OKAY, dma_state_value(MODE_CREDIT, 1'b0, 32'd3), "read after reset");
      dma_wait_idle();
    end
    flush_and_check();
  endtask

  // Wakes caused by doorbell beats leave in list order: a flag set wakes every WAIT, a barrier
  // arrival every parked arrival, and one post of several credits the takes it covers
  task automatic dma_expect_order(int unsigned keys[$], string what);
    for (int i = 1; i < keys.size(); i++)
      if (dma_rsp_cycle.exists(keys[i]) && dma_rsp_cycle.exists(keys[i-1]) &&
          dma_rsp_cycle[keys[i]] <= dma_rsp_cycle[keys[i-1]])
        env.error($sformatf("%s: waiter %0d woken at cycle %0d, before or with waiter %0d at %0d", what,
                            i, dma_rsp_cycle[keys[i]], i - 1, dma_rsp_cycle[keys[i-1]]));
  endtask

  task automatic test_dma_doorbell_wakes();
    int unsigned keys[$];
    count_t amounts[] = '{32'd1, 32'd2, 32'd1, 32'd3, 32'd1};
    dma_burst b;
    random_home(10, 100);
    dma_configure(20, MODE_FLAG, '0, 32'd1, 0);
    dma_configure(21, MODE_CREDIT, '0, 32'd8, 0);
    dma_configure(22, MODE_BARRIER, '0, 32'd5, 0);
    for (int round = 0; round < 4; round++) begin
      env.rsp_ready_pct = round % 2 ? 40 : 100;

      // Flag: WAITs park, a doorbell set wakes them all, a doorbell clear lets them park again
      keys.delete();
      for (int n = 0; n < 6; n++) begin
        send(OP_OBJ_WAIT, SIZE_64, dma_addr(20), 64'($urandom), 5'(n), 6'(round));
        keys.push_back({5'(n), 6'(round)});
      end
      wait_cycles(30);
      b = dma_post(round, 20, 32'd1);
      for (int n = 0; n < 6; n++) expect_answer(5'(n), 6'(round), ST_OK, 64'd0, "WAIT woken by a doorbell set");
      dma_expect_order(keys, "flag set");
      dma_expect_b(b, AXI_RESP_OKAY, "doorbell set");
      b = dma_post(round, 20, 32'd2);
      dma_expect_b(b, AXI_RESP_OKAY, "doorbell clear");

      // Credit: takes of 1, 2, 1, 3, 1 park, one post of 4 covers the first three only
      keys.delete();
      foreach (amounts[n]) begin
        send(OP_OBJ_TAKE, SIZE_64, dma_addr(21), {$urandom, amounts[n]}, 5'(8 + n), 6'(round));
        keys.push_back({5'(8 + n), 6'(round)});
      end
      wait_cycles(30);
      b = dma_post(round, 21, 32'd4);
      for (int n = 0; n < 3; n++) expect_answer(5'(8 + n), 6'(round), ST_OK, 64'd0, "take covered by the post");
      wait_cycles(30);
      if (answered(5'd11, 6'(round))) env.error("the take of 3 woke with only 0 credits left");
      dma_expect_b(b, AXI_RESP_OKAY, "post of 4");
      b = dma_post(round, 21, 32'd4);
      for (int n = 3; n < 5; n++) expect_answer(5'(8 + n), 6'(round), ST_OK, 64'd0, "take covered by the second post");
      dma_expect_order(keys, "credit posts");
      dma_expect_b(b, AXI_RESP_OKAY, "second post of 4");

      // Barrier: four core arrivals park, a doorbell arrival releases them
      keys.delete();
      for (int n = 0; n < 4; n++) begin
        send(OP_OBJ_ARRIVE, SIZE_64, dma_addr(22), 64'd0, 5'(16 + n), 6'(round));
        keys.push_back({5'(16 + n), 6'(round)});
      end
      wait_cycles(30);
      b = dma_post(round, 22, 32'd0);
      for (int n = 0; n < 4; n++)
        expect_answer(5'(16 + n), 6'(round), ST_OK, 64'(round % 2), "arrival released by a doorbell");
      dma_expect_order(keys, "barrier release");
      dma_expect_b(b, AXI_RESP_OKAY, "releasing doorbell arrival");
    end
    // Two posts of 2 back to back in one burst, limit 2, two takes of 1 parked. The second
    // post must see the count after the first one's wakes, so both apply.
    for (int round = 0; round < 3; round++) begin
      logic [AxiDataWidth-1:0] data[$];
      logic [AxiStrbWidth-1:0] strb[$];
      dma_configure(23, MODE_CREDIT, '0, 32'd2, 0);
      send(OP_OBJ_TAKE, SIZE_64, dma_addr(23), 64'd1, 5'd24, 6'(round));
      send(OP_OBJ_TAKE, SIZE_64, dma_addr(23), 64'd1, 5'd25, 6'(round));
      wait_cycles(30);
      repeat (2) begin
        data.push_back({$urandom, 32'd2});
        strb.push_back('1);
      end
      b = u_axi.write_burst(round, 4'(round), dma_addr(23), 3'd3, AXI_BURST_FIXED, data, strb);
      expect_answer(5'd24, 6'(round), ST_OK, 64'd0, "first take freed by back-to-back posts");
      expect_answer(5'd25, 6'(round), ST_OK, 64'd0, "second take freed by back-to-back posts");
      dma_expect_b(b, AXI_RESP_OKAY, "two posts of 2 back to back");
      dma_expect_state(23, dma_state_value(MODE_CREDIT, 1'b0, 32'd2), "after back-to-back posts");
    end

    dma_expect_state(20, dma_state_value(MODE_FLAG, 1'b0, '0), "flag at the end");
    dma_expect_state(21, dma_state_value(MODE_CREDIT, 1'b0, 32'd0), "credit at the end");
    dma_expect_state(22, dma_state_value(MODE_BARRIER, 1'b0, '0), "barrier at the end");
    flush_and_check();
  endtask

  // A doorbell post writes a record with bad parity, and the next doorbell read finds it: the
  // read fails, the object turns off and its parked take is answered ERROR
  task automatic test_dma_parity();
    dma_burst b;
    random_home(10, 100);
    for (int round = 0; round < 2; round++) begin
      dma_configure(5, MODE_CREDIT, '0, 32'd10, 0);
      send(OP_OBJ_TAKE, SIZE_64, dma_addr(5), 64'd5, 5'd3, 6'(round));
      wait_cycles(30);
      csr_write(RegEccInject, 32'h1);
      b = dma_post(round, 5, 32'd1);
      dma_expect_b(b, AXI_RESP_OKAY, "post that writes the bad record");
      env.model.obj_mark_parity(5);
      csr_expect(RegEccInject, 32'h0, 32'h1, "(ARM after the corrupted write)");
      if (answered(5'd3, 6'(round))) env.error("the take woke without enough credits");

      clear_error_log();
      b = round == 0 ? dma_read(round, 5) : dma_post(round, 5, 32'd1);
      u_axi.wait_done(b);
      if (b.done && (b.write ? b.resp != AXI_RESP_SLVERR :
                     b.rresp[0] != AXI_RESP_SLVERR || b.rdata[0] != '0))
        env.error($sformatf("doorbell %s on a bad record: %s", b.write ? "post" : "read",
                            b.write ? b.resp.name() : b.rresp[0].name()));
      expect_answer(5'd3, 6'(round), ST_ERROR, 64'd0, "take parked on the bad record");
      expect_error_log(ERR_ECC, '0, '0, dma_addr(5), 1, "parity error met by a doorbell beat");
      dma_expect_state(5, '0, "object after the parity error");

      clear_error_log();
      b = dma_post(round, 5, 32'd1);
      dma_expect_b(b, AXI_RESP_SLVERR, "post to the object turned off");
      expect_error_log(ERR_DOORBELL, '0, '0, dma_addr(5), 1, "post to the object turned off");
    end
    flush_and_check();
  endtask

  // Bursts of 256 beats, the longest AXI4 allows, over the whole window and on one object
  task automatic test_dma_long_bursts();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    int unsigned logged;
    dma_burst b;
    random_home(10, 100);
    for (int i = 0; i < NumObjects; i++) dma.know(i, MODE_OFF, '0, '0);
    for (int i = 0; i < 16; i++) dma_configure(i, MODE_CREDIT, '0, 32'd100_000);
    dma_backpressure(30, 90);
    clear_error_log();
    logged = dma.logged_always;

    for (int i = 0; i < 256; i++) begin
      data.push_back({$urandom, 32'(i % 7 + 1)});
      strb.push_back('1);
    end
    b = u_axi.write_burst(0, axi_id_t'($urandom), dma_addr(0), 3'd3, AXI_BURST_INCR, data, strb);
    b = u_axi.write_burst(1, axi_id_t'($urandom), dma_addr(5), 3'd3, AXI_BURST_FIXED, data, strb);
    for (int i = 0; i < 256; i++) strb[i] = i % 2 ? 8'hf0 : 8'h0f;
    b = u_axi.write_burst(2, axi_id_t'($urandom), dma_addr(0), 3'd2, AXI_BURST_INCR, data, strb);
    b = dma_read(3, 0, 256, 3'd3, AXI_BURST_INCR);
    b = dma_read(4, 0, 256, 3'd2, AXI_BURST_INCR);
    b = dma_read(5, 9, 256, 3'd3, AXI_BURST_FIXED);
    dma_wait_idle();
    env.hit("dma_long_burst");
    csr_expect(RegErrCount, 32'(dma.logged_always - logged), 32'hffff, "(beats on off objects)");
    dma_check_shadow("after 256-beat bursts");
    flush_and_check();
  endtask

  // Object operations from one core, four in flight at a time, to keep the engine busy
  task automatic dma_busy_core(int core, int unsigned rounds);
    tag_t tag = '0;
    int unsigned keys[$];
    for (int unsigned n = 0; n < rounds; n++) begin
      keys.delete();
      repeat (4) begin
        logic [4:0] opcode = $urandom_range(2) == 0 ? OP_OBJ_READ :
            $urandom_range(1) ? OP_OBJ_TRY_TAKE : OP_OBJ_POST;
        tb_req_t req = make_req(opcode, SIZE_64, dma_addr(8 + core), 64'd1, source_t'(core), tag);
        req.requester = core;
        keys.push_back({source_t'(core), tag});
        tag++;
        env.push_request(core, req);
      end
      foreach (keys[i]) begin
        core_rsp_t rsp;
        wait_answer(keys[i][TagWidth+SourceWidth-1:TagWidth], keys[i][TagWidth-1:0], rsp);
      end
    end
    dma_live--;
  endtask

  // Port corners: read bursts that mix engine beats and beats the port answers itself,
  // queued behind engine reads, and write doorbells piling up while cores keep the engine
  // busy
  task automatic test_dma_corners();
    int unsigned last_index = ObjWindowBytes / ObjStrideBytes - 1;
    int unsigned logged;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    random_home(10, 100);

    // Reads past the end of a window with OBJ_BASE[11] clear, behind reads of the engine
    csr_write(RegObjBaseLo, 32'hffff_f000);
    for (int i = last_index - 7; i <= last_index; i++)
      if (i < NumObjects) dma_configure(i, MODE_CREDIT, count_t'(i % 5), 32'd100);
    u_axi.r_ready_pct = 20;
    clear_error_log();
    logged = dma.logged_always;
    for (int round = 0; round < 8; round++) begin
      b = dma_read(0, last_index - 7, 8);
      b = dma_read(1, last_index - 3, 8);
      b = dma_read(2, last_index - 7, 4, 3'd3, AXI_BURST_WRAP);
      b = dma_read(3, last_index, 4, 3'd3, AXI_BURST_FIXED);
      b = dma_read(4, last_index, 2);
      b = dma_read(5, last_index - 1, 8, 3'd2, AXI_BURST_INCR);
      b = dma_read(6, last_index - 7, 16, 3'd3, AXI_BURST_FIXED);
      if (round % 2) begin
        data.delete();
        strb.delete();
        repeat (3) begin
          data.push_back({$urandom, 32'd1});
          strb.push_back('1);
        end
        b = u_axi.write_burst(7, 4'd7, dma_addr(last_index - 1), 3'd3, AXI_BURST_INCR, data, strb);
      end
    end
    dma_wait_idle();
    env.hit("dma_read_mixed_port_engine");
    csr_expect(RegErrCount, 32'(dma.logged_always - logged), 32'hffff, "(beats past the window)");
    dma_check_shadow("after reads past the window");
    csr_write(RegObjBaseLo, 32'hffff_f800);
    u_axi.r_ready_pct = 100;

    // Sixteen channels post back to back while eight cores keep four operations each in flight
    for (int i = 0; i < 8; i++) dma_configure(i, MODE_CREDIT, '0, 32'd1_000_000);
    for (int i = 8; i < 16; i++) dma_configure(i, MODE_CREDIT, 32'd1000, 32'd1_000_000, 0);
    u_axi.b_ready_pct = 100;
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    dma_flooding = 1;
    dma_live = 16 + NumCores;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        dma_flood_channel(channel);
      join_none
    end
    for (int i = 0; i < NumCores; i++) begin
      automatic int core = i;
      fork
        dma_busy_core(core, 40);
      join_none
    end
    while (dma_live > 16) @(posedge clk);
    dma_flooding = 0;
    while (dma_live > 0) @(posedge clk);
    dma_wait_idle();
    env.hit("dma_doorbells_pile_up");
    $display("doorbell beats while the cores were busy: %0d", u_axi.w_transfers);
    dma_check_shadow("after the doorbell pile-up");
    flush_and_check();
  endtask

  // Saturation of the doorbell port and the object engine. Objects 0 to 3 are credit, 4 and 5
  // flag, 6 and 7 barrier, all shared by the cores and the doorbell port. Objects 16 to 47 are
  // credit objects that only the doorbell port touches.
  parameter int unsigned SatShared = 8;
  parameter int unsigned SatKnownFirst = 16;
  parameter int unsigned SatKnown = 32;
  parameter int unsigned SatLanes = 4;

  bit sat_running = 0;
  bit sat_scarce = 0;
  bit sat_wakes = 0;
  int sat_channels_live = 0;
  int sat_lanes_live = 0;
  int unsigned sat_ops[string];

  // W channel use while the traffic runs
  int unsigned sat_w_beats = 0;
  int unsigned sat_w_refused = 0;
  int unsigned sat_w_empty = 0;

  always @(posedge clk) begin
    if (sat_running) begin
      if (axi_w_valid && axi_w_ready) sat_w_beats++;
      else if (axi_w_valid) sat_w_refused++;
      else sat_w_empty++;
    end
  end

  function automatic void sat_count(string what);
    sat_ops[what] = sat_ops.exists(what) ? sat_ops[what] + 1 : 1;
  endfunction

  function automatic obj_mode_e sat_mode(int unsigned index);
    if (index < 4) return MODE_CREDIT;
    if (index < 6) return MODE_FLAG;
    return MODE_BARRIER;
  endfunction

  // Doorbell data for a shared object, zero posts included
  function automatic logic [AxiDataWidth-1:0] sat_beat(int unsigned index);
    count_t amount;
    int unsigned pick = $urandom_range(9);
    case (sat_mode(index))
      MODE_CREDIT: amount = pick < 2 ? 4 + $urandom_range(4) : pick < 4 ? 0 : 1 + $urandom_range(1);
      MODE_FLAG: amount = 32'($urandom_range(99) < 60);
      default: amount = '0;
    endcase
    if (sat_mode(index) == MODE_CREDIT && amount == 0) sat_count("zero doorbell post");
    return {$urandom, amount};
  endfunction

  function automatic dma_burst sat_write(int channel, int unsigned first, int unsigned beats,
                                         axi_burst_e burst, bit shared);
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    for (int unsigned i = 0; i < beats; i++) begin
      int unsigned index = burst == AXI_BURST_FIXED ? first : first + i;
      data.push_back(shared ? sat_beat(index) : {$urandom, 32'(1 + $urandom_range(2))});
      strb.push_back('1);
    end
    return u_axi.write_burst(channel, dma_id(channel), dma_addr(first), 3'd3, burst, data, strb);
  endfunction

  // Write bursts on each shared object past AW without B, and the most seen at once
  dma_burst sat_open[SatShared][$];
  int unsigned sat_open_peak[SatShared];

  always @(posedge clk) begin
    if (sat_running) begin
      foreach (sat_open[index]) begin
        int unsigned open;
        open = 0;
        for (int i = sat_open[index].size() - 1; i >= 0; i--)
          if (sat_open[index][i].done || sat_open[index][i].lost) sat_open[index].delete(i);
          else if (sat_open[index][i].aw_done) open++;
        if (open > sat_open_peak[index]) sat_open_peak[index] = open;
      end
    end
  end

  // A FIXED burst on a shared object. While credits are scarce the credit objects get no
  // post, so takes pile up on their lists, and the first posts after that free many of them
  // at once.
  function automatic dma_burst sat_shared_write(int channel, int unsigned index);
    dma_burst b;
    if (sat_scarce && sat_mode(index) == MODE_CREDIT) index = 4 + index % 4;
    b = sat_write(channel, index, 1 + $urandom_range(7), AXI_BURST_FIXED, 1);
    sat_open[index].push_back(b);
    sat_count("shared FIXED write");
    return b;
  endfunction

  function automatic dma_burst sat_read(int channel);
    bit fixed = 1'($urandom);
    bit shared = 1'($urandom);
    int unsigned span = shared ? SatShared : SatKnown;
    int unsigned beats = fixed ? 1 + $urandom_range(7) : 1 + $urandom_range(span / 2 - 1);
    int unsigned first = (shared ? 0 : SatKnownFirst) + $urandom_range(fixed ? span - 1 : span - beats);
    return dma_read(channel, first, beats, 3'd3, fixed ? AXI_BURST_FIXED : AXI_BURST_INCR);
  endfunction

  // One DMA channel keeps three bursts queued: long bursts on its own objects, shorter ones
  // on the shared objects, and reads of both. With sat_wakes set every write goes to a shared
  // object, mostly the credit object where most takes park.
  task automatic sat_channel(int channel);
    dma_burst b;
    while (sat_running) begin
      int unsigned pick = $urandom_range(99);
      int unsigned beats;
      int unsigned first;
      while (u_axi.outstanding[channel] >= 3 && sat_running) @(posedge clk);
      if (!sat_running) break;
      if (sat_wakes) begin
        b = sat_shared_write(channel, pick < 60 ? 0 : pick < 80 ? 4 + pick % 2 : 6 + pick % 2);
      end else if (pick < 20) begin
        beats = 8 + $urandom_range(24);
        first = SatKnownFirst + $urandom_range(SatKnown - beats);
        b = sat_write(channel, first, beats, AXI_BURST_INCR, 0);
        sat_count("long INCR write");
      end else if (pick < 30) begin
        beats = 8 + $urandom_range(24);
        b = sat_write(channel, SatKnownFirst + $urandom_range(SatKnown - 1), beats, AXI_BURST_FIXED, 0);
        sat_count("long FIXED write");
      end else if (pick < 70) begin
        b = sat_shared_write(channel, $urandom_range(1) == 0 ? 0 : $urandom_range(SatShared - 1));
      end else if (pick < 85) begin
        beats = 2 + $urandom_range(SatShared / 2 - 2);
        first = sat_scarce ? SatShared / 2 : $urandom_range(SatShared - beats);
        b = sat_write(channel, first, beats, AXI_BURST_INCR, 1);
        sat_count("shared INCR write");
      end else begin
        b = sat_read(channel);
        sat_count("read");
      end
      @(posedge clk);
    end
    sat_channels_live--;
  endtask

  // One lane of a core: object operations back to back on the shared objects, each lane on
  // its own source so that the lanes of a core never wait for each other
  task automatic sat_lane(int core, int lane);
    source_t source = source_t'(core + NumCores * lane);
    tag_t tag = '0;
    core_rsp_t rsp;
    bit alive = 1;
    int epoch = dma_epoch;
    opcode_e name;
    while (sat_running && alive) begin
      int unsigned pick = $urandom_range(99);
      int unsigned index;
      logic [4:0] opcode;
      count_t amount = '0;
      if (pick < 35) begin
        opcode = OP_OBJ_TAKE;
        index = $urandom_range(9) < 7 ? 0 : $urandom_range(3);
        amount = 1 + $urandom_range(1);
      end else if (pick < 45 || (pick < 52 && sat_scarce)) begin
        opcode = OP_OBJ_TRY_TAKE;
        index = $urandom_range(3);
        amount = $urandom_range(2);
      end else if (pick < 52) begin
        opcode = OP_OBJ_POST;
        index = $urandom_range(3);
        amount = $urandom_range(3);
      end else if (pick < 66) begin
        opcode = OP_OBJ_WAIT;
        index = 4 + $urandom_range(1);
      end else if (pick < 71) begin
        opcode = $urandom_range(99) < 70 ? OP_OBJ_SET : OP_OBJ_CLEAR;
        index = 4 + $urandom_range(1);
      end else if (pick < 86) begin
        opcode = OP_OBJ_ARRIVE;
        index = 6 + $urandom_range(1);
      end else begin
        opcode = OP_OBJ_READ;
        index = $urandom_range(SatShared - 1);
      end
      dma_core_op(core, opcode, index, amount, source, tag, epoch, rsp, alive);
      name = opcode_e'(opcode);
      if (alive) sat_count($sformatf("core %s %s", name.name(), rsp.status.name()));
    end
    sat_lanes_live--;
  endtask

  // Credits scarce and plentiful in turn, and stalls of the core response channel
  task automatic sat_rhythm(bit stalls);
    while (sat_running) begin
      sat_scarce = !sat_scarce;
      for (int n = 200 + $urandom_range(200); n > 0 && sat_running; n--) begin
        if (stalls && !env.rsp_stall && $urandom_range(99) < 2) begin
          env.rsp_stall = 1;
          sat_count("response stall");
        end else if (env.rsp_stall && $urandom_range(99) < 4) begin
          env.rsp_stall = 0;
        end
        @(posedge clk);
      end
    end
    env.rsp_stall = 0;
    sat_scarce = 0;
  endtask

  // One stretch of traffic with the given B, R and core response readiness, OBJ_CMD reads
  // running alongside
  task automatic sat_stretch(int unsigned cycles, int unsigned axi_ready_pct,
                             int unsigned rsp_ready_pct, bit stalls, bit wakes);
    longint unsigned start = env.cycle;
    int unsigned beats = u_axi.w_transfers;
    string kind = "";
    data_t state;
    if (wakes) kind = ", writes on shared objects only";
    u_axi.b_ready_pct = axi_ready_pct;
    u_axi.r_ready_pct = axi_ready_pct;
    env.rsp_ready_pct = rsp_ready_pct;
    sat_wakes = wakes;
    sat_running = 1;
    sat_channels_live = 16;
    sat_lanes_live = NumCores * SatLanes;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        sat_channel(channel);
      join_none
    end
    for (int i = 0; i < NumCores * SatLanes; i++) begin
      automatic int core = i % NumCores;
      automatic int lane = i / NumCores;
      fork
        sat_lane(core, lane);
      join_none
    end
    fork
      sat_rhythm(stalls);
    join_none

    while (env.cycle - start < longint'(cycles)) begin
      int unsigned pick = $urandom_range(SatShared + SatKnown - 1);
      dma_state(pick < SatShared ? pick : SatKnownFirst + pick - SatShared, state);
      sat_count("OBJ_CMD READ");
    end
    sat_running = 0;
    $display("stretch of %0d cycles, B and R ready %0d%%, responses %0d%%%s: %0d W beats", cycles,
             axi_ready_pct, rsp_ready_pct, kind, u_axi.w_transfers - beats);
    while (sat_channels_live > 0) @(posedge clk);
    env.rsp_ready_pct = 100;
    u_axi.b_ready_pct = 100;
    u_axi.r_ready_pct = 100;
    sat_release();
  endtask

  // Wake every lane that is still parked: credits, a set flag and full generations
  task automatic sat_release();
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];
    dma_burst b;
    for (int round = 0; round < 40 && sat_lanes_live > 0; round++) begin
      data.delete();
      strb.delete();
      for (int i = 0; i < 4; i++) data.push_back({$urandom, 32'd16});
      data.push_back({$urandom, 32'd1});
      data.push_back({$urandom, 32'd1});
      for (int i = 0; i < 6; i++) strb.push_back('1);
      b = u_axi.write_burst(0, 4'd0, dma_addr(0), 3'd3, AXI_BURST_INCR, data, strb);
      for (int i = 6; i < SatShared; i++) b = sat_write(1, i, 9, AXI_BURST_FIXED, 1);
      dma_wait_idle();
      wait_cycles(50);
    end
    if (sat_lanes_live > 0) env.error($sformatf("%0d core lanes still parked after the release", sat_lanes_live));
  endtask

  task automatic test_dma_saturate();
    data_t state;
    int unsigned busiest;
    random_home(10, 100);
    for (int i = 0; i < SatShared; i++)
      dma_configure(i, sat_mode(i), '0, sat_mode(i) == MODE_FLAG ? 32'd1 :
                    sat_mode(i) == MODE_BARRIER ? count_t'(4 + 5 * (i % 2)) : 32'd1_000_000, 0);
    for (int i = SatKnownFirst; i < SatKnownFirst + SatKnown; i++)
      dma_configure(i, MODE_CREDIT, '0, 32'd1_000_000);
    u_axi.w_valid_pct = 100;
    u_axi.ax_valid_pct = 100;
    clear_error_log();

    // Full rate, then B, R and responses under backpressure, then only wake-heavy writes
    // with response stalls
    sat_stretch(2000, 100, 100, 0, 0);
    sat_stretch(2500, 40, 50, 1, 0);
    sat_stretch(2000, 100, 100, 1, 1);
    dma_wait_idle();

    foreach (sat_ops[what]) $display("saturate: %0d %s", sat_ops[what], what);
    $display("W channel under traffic: %0d cycles with a beat, %0d refused, %0d without valid",
             sat_w_beats, sat_w_refused, sat_w_empty);
    $display("doorbell: %0d AW, %0d W, %0d AR, %0d B, %0d R; B stalled %0d, R stalled %0d cycles",
             u_axi.aw_transfers, u_axi.w_transfers, u_axi.ar_transfers, u_axi.b_transfers,
             u_axi.r_transfers, u_axi.b_stalled, u_axi.r_stalled);

    // The port must have been the bottleneck, with W valid in nearly every cycle
    if (sat_w_refused == 0 || 50 * sat_w_empty > sat_w_beats + sat_w_refused + sat_w_empty)
      env.error("the W channel was not kept busy");
    if (u_axi.b_stalled == 0 || u_axi.r_stalled == 0) env.error("B or R never met backpressure");
    csr_expect(RegErrCount, 32'h0, 32'hffff, "(no error in the saturation)");

    // Full load on the shared objects: zero posts, and more than three write bursts open on one
    if (!sat_ops.exists("zero doorbell post")) env.error("no zero doorbell post was sent");
    busiest = 0;
    foreach (sat_open_peak[i]) begin
      $display("object %0d: at most %0d write bursts open at once", i, sat_open_peak[i]);
      if (sat_open_peak[i] > busiest) busiest = sat_open_peak[i];
    end
    if (busiest <= 3) env.error("no shared object had more than three write bursts open");
    dma_check_shadow("after the saturation");
    for (int i = 0; i < SatShared; i++) dma_state(i, state);
    flush_and_check();
  endtask

  // Frame scenario: 16 channels fill eight 4-slot rings, eight cores take from them, run a
  // stage and meet at a barrier of 8 every frame
  parameter int unsigned FrameRings = NumCores;
  parameter int unsigned FrameBarrier = FrameRings;
  parameter int unsigned FrameSlots = 4;

  int unsigned frame_posted[FrameRings];
  int unsigned frame_in_flight[FrameRings];
  int unsigned frame_taken[FrameRings];
  int unsigned frame_done[NumCores];
  int unsigned frame_stage_max;

  function automatic void frame_clear();
    foreach (frame_posted[r]) begin
      frame_posted[r] = 0;
      frame_in_flight[r] = 0;
      frame_taken[r] = 0;
    end
    foreach (frame_done[i]) frame_done[i] = 0;
  endfunction

  task automatic frame_setup();
    for (int r = 0; r < FrameRings; r++) dma_configure(r, MODE_CREDIT, '0, FrameSlots, 0);
    dma_configure(FrameBarrier, MODE_BARRIER, '0, NumCores, 0);
    frame_clear();
  endtask

  // A channel posts its share of credits, looking at the ring first or retrying after SLVERR
  task automatic frame_channel(int channel, int unsigned share, int epoch);
    int unsigned ring = channel / 2;
    int unsigned posted = 0;
    int unsigned amount;
    dma_burst b;
    while (posted < share && epoch == dma_epoch) begin
      dma_pause($urandom_range(20), epoch);
      if (epoch != dma_epoch) break;
      if ($urandom_range(1)) begin
        b = dma_read(channel, ring);
        dma_wait_burst(b, epoch);
        if (!b.done) break;
        if (b.rresp[0] != AXI_RESP_OKAY || b.rdata[0][34:33] != MODE_CREDIT ||
            b.rdata[0][31:0] > FrameSlots) begin
          env.error($sformatf("ring %0d read %s data %016h", ring, b.rresp[0].name(), b.rdata[0]));
        end else if (b.rdata[0][31:0] == FrameSlots) begin
          env.hit("frame_ring_full_read");
          continue;
        end
      end

      amount = (share - posted >= 2 && $urandom_range(3) == 0) ? 2 : 1;
      frame_in_flight[ring] += amount;
      b = dma_post(channel, ring, amount);
      dma_wait_burst(b, epoch);
      if (!b.done) break;
      frame_in_flight[ring] -= amount;
      if (b.resp == AXI_RESP_OKAY) begin
        posted += amount;
        frame_posted[ring] += amount;
      end else begin
        env.hit("frame_post_slverr");
      end
    end
    dma_live--;
  endtask

  // A consumer core takes a frame's credits, runs its stage and arrives at the barrier
  task automatic frame_core(int core, int unsigned frames, int epoch);
    tag_t tag = '0;
    core_rsp_t rsp;
    bit alive;
    for (int unsigned frame = 0; frame < frames; frame++) begin
      int unsigned need = FrameSlots;
      while (need > 0) begin
        int unsigned amount = (need >= 2 && $urandom_range(2) == 0) ? 2 : 1;
        bit try_first = $urandom_range(3) == 0;
        dma_core_op(core, try_first ? OP_OBJ_TRY_TAKE : OP_OBJ_TAKE, core, amount, source_t'(core), tag,
                    epoch, rsp, alive);
        if (alive && try_first && rsp.status == ST_FAIL) begin
          env.hit("frame_try_take_fail");
          dma_core_op(core, OP_OBJ_TAKE, core, amount, source_t'(core), tag, epoch, rsp, alive);
        end
        if (!alive) begin
          dma_live--;
          return;
        end
        if (rsp.status != ST_OK) begin
          env.error($sformatf("core %0d take of %0d: %s", core, amount, rsp.status.name()));
          dma_live--;
          return;
        end
        need -= amount;
        frame_taken[core] += amount;
        if (frame_taken[core] > frame_posted[core] + frame_in_flight[core])
          env.error($sformatf("ring %0d granted %0d credits, only %0d posted and %0d in flight", core,
                              frame_taken[core], frame_posted[core], frame_in_flight[core]));
      end

      dma_pause($urandom_range(frame_stage_max), epoch);
      dma_core_op(core, OP_OBJ_ARRIVE, FrameBarrier, '0, source_t'(core), tag, epoch, rsp, alive);
      if (!alive) break;
      if (rsp.status != ST_OK || rsp.data != 64'(frame % 2))
        env.error($sformatf("core %0d arrival of frame %0d: %s data %016h, expected OK data %0d",
                            core, frame, rsp.status.name(), rsp.data, frame % 2));
      frame_done[core] = frame + 1;
    end
    dma_live--;
  endtask

  task automatic frame_start(int unsigned frames);
    int epoch = dma_epoch;
    dma_live += 16 + NumCores;
    for (int c = 0; c < 16; c++) begin
      automatic int channel = c;
      fork
        frame_channel(channel, frames * FrameSlots / 2, epoch);
      join_none
    end
    for (int i = 0; i < NumCores; i++) begin
      automatic int core = i;
      fork
        frame_core(core, frames, epoch);
      join_none
    end
  endtask

  function automatic int unsigned frame_slowest();
    int unsigned slowest = '1;
    foreach (frame_done[i]) if (frame_done[i] < slowest) slowest = frame_done[i];
    return slowest;
  endfunction

  task automatic test_frame_scenario();
    int unsigned frames = 10;
    int unsigned reset_frame = 2 + $urandom_range(2);
    longint unsigned start;
    data_t state;
    dma_burst b;
    random_home(10, 100);
    env.rsp_ready_pct = 50 + $urandom_range(45);
    dma_backpressure(40, 95);
    frame_stage_max = 10 + $urandom_range(60);
    $display("frame mix: responses %0d%%, B %0d%%, R %0d%%, W %0d%%, stage up to %0d cycles, reset in frame %0d",
             env.rsp_ready_pct, u_axi.b_ready_pct, u_axi.r_ready_pct, u_axi.w_valid_pct,
             frame_stage_max, reset_frame);

    // First run, cut by a reset under traffic
    frame_setup();
    frame_start(frames);
    start = env.cycle;
    while (frame_slowest() < reset_frame && env.cycle - start < 200_000) @(posedge clk);
    wait_cycles($urandom_range(150));
    env.hit("reset_under_traffic");
    $display("reset at cycle %0d, frames done %0d, %0d threads running", env.cycle, frame_slowest(),
             dma_live);
    dma_epoch++;
    apply_reset(3);
    while (dma_live > 0) @(posedge clk);

    // Second run from a fresh configuration, to the end
    frame_setup();
    frame_start(frames);
    start = env.cycle;
    while (dma_live > 0 && env.cycle - start < 400_000) @(posedge clk);
    if (dma_live > 0) begin
      env.error($sformatf("frame scenario stuck: frames done %0d, %0d threads running",
                          frame_slowest(), dma_live));
      dma_epoch++;
    end
    dma_wait_idle();

    // Rings empty, barrier back at count 0 in the right generation
    for (int r = 0; r < FrameRings; r++) begin
      if (frame_posted[r] != frames * FrameSlots || frame_taken[r] != frames * FrameSlots)
        env.error($sformatf("ring %0d: %0d posted, %0d taken, expected %0d each", r, frame_posted[r],
                            frame_taken[r], frames * FrameSlots));
      dma_expect_state(r, dma_state_value(MODE_CREDIT, 1'b0, '0), "ring at the end");
    end
    dma_expect_state(FrameBarrier, dma_state_value(MODE_BARRIER, 1'(frames % 2), '0),
                     "barrier at the end");
    b = dma_read(0, 0, FrameRings + 1);
    u_axi.wait_done(b);
    for (int r = 0; r <= FrameRings; r++)
      if (b.done && b.rdata[r] != (r < FrameRings ? dma_state_value(MODE_CREDIT, 1'b0, '0) :
                                   dma_state_value(MODE_BARRIER, 1'(frames % 2), '0)))
        env.error($sformatf("doorbell read of object %0d at the end: %016h", r, b.rdata[r]));
    require_cover("frame_ring_full_read");
    require_cover("frame_post_slverr");
    flush_and_check();
  endtask

  // Each test waits on the index of its name. A wait on the string compare itself does not
  // compile in some coroutines of this simulator version.
  int dma_selected = -1;

  initial begin
    wait (selected_name != "");
    foreach (dma_test_names[k]) if (dma_test_names[k] == selected_name) dma_selected = k;
  end

  initial begin
    wait (dma_selected == 0);
    test_dma_bursts();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 1);
    test_dma_narrow();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 2);
    test_dma_strobes();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 3);
    test_dma_refused();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 4);
    test_dma_mixed_burst();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 5);
    test_dma_wake_latency();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 6);
    test_dma_core_progress();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 7);
    test_dma_fast_core();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 8);
    test_dma_reset_mid_burst();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 9);
    test_frame_scenario();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 10);
    test_dma_doorbell_wakes();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 11);
    test_dma_parity();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 12);
    test_dma_long_bursts();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 13);
    test_dma_corners();
    test_done = 1;
  end

  initial begin
    wait (dma_selected == 14);
    test_dma_saturate();
    test_done = 1;
  end
