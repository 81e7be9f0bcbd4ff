// Four-cluster testbench of barriers combined across clusters

module tb_group;
  import asu_pkg::*;
  import tb_group_pkg::*;

  localparam longint unsigned DefaultWatchdog = 3_000_000;
  localparam longint unsigned ProgressLimit = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [NumClusters-1:0] link_out_valid;
  logic [NumClusters-1:0] link_out_ready;
  link_msg_t link_out[NumClusters];
  logic [NumClusters-1:0] link_in_valid;
  logic [NumClusters-1:0] link_in_ready;
  link_msg_t link_in[NumClusters];
  logic [NumClusters-1:0] irq_error;

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    tb_group_cluster #(
      .Cluster(c)
    ) u_cluster (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_out_valid_o(link_out_valid[c]),
      .link_out_ready_i(link_out_ready[c]),
      .link_out_o      (link_out[c]),
      .link_in_valid_i (link_in_valid[c]),
      .link_in_ready_o (link_in_ready[c]),
      .link_in_i       (link_in[c]),
      .irq_error_o     (irq_error[c])
    );
  end

  tb_group_fabric u_fabric (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .out_valid_i(link_out_valid),
    .out_ready_o(link_out_ready),
    .out_i      (link_out),
    .in_valid_o (link_in_valid),
    .in_ready_i (link_in_ready),
    .in_o       (link_in)
  );

  always #5 clk = ~clk;

  // Cycle count, model failures and the watchdog
  longint unsigned test_start_cycle = 0;
  int unsigned seed = 1;
  longint unsigned watchdog_cycles = DefaultWatchdog;
  bit trace = $test$plusargs("trace");

  function automatic void watchdog_fail(string reason);
    group.collect_model_failures();
    $display("TEST FAILED: watchdog, %s at cycle %0d (%0d requests outstanding, %0d messages in the fabric)",
             reason, group.cycle, group.model.outstanding(), group.pool.size());
    $finish;
  endfunction

  always @(posedge clk) begin
    bit stalled = 0;
    group.cycle++;
    group.model.cycle = group.cycle;
    tb_pkg::env.cycle = group.cycle;
    group.collect_model_failures();
    foreach (group.rsp_stall[c]) if (group.rsp_stall[c]) stalled = 1;
    if (trace)
      for (int c = 0; c < NumClusters; c++) begin
        if (link_out_valid[c] && link_out_ready[c] && rst_n)
          $display("%0d: cluster %0d sends %s", group.cycle, c, msg_text(link_out[c]));
        if (link_in_valid[c] && link_in_ready[c] && rst_n)
          $display("%0d: cluster %0d takes %s", group.cycle, c, msg_text(link_in[c]));
      end
    if (group.cycle - test_start_cycle > watchdog_cycles) watchdog_fail("cycle limit reached");
    if (group.model.outstanding() > 0 && !stalled && group.held_count() == 0 &&
        group.cycle - group.last_answer_cycle > ProgressLimit &&
        group.cycle - group.last_link_cycle > ProgressLimit)
      watchdog_fail("no answer and no link message");
  end

  // Bench tasks

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic addr_t obj_addr(int unsigned index);
    return ObjBaseReset + addr_t'(8 * index);
  endfunction

  function automatic core_req_t obj_beat(opcode_e opcode, int unsigned index, source_t source,
                                         tag_t tag, count_t amount = 0);
    core_req_t beat;
    beat = '0;
    beat.opcode = opcode;
    beat.size = SIZE_64;
    beat.addr = obj_addr(index);
    beat.data = {32'($urandom), amount};
    beat.source = source;
    beat.tag = tag;
    return beat;
  endfunction

  // APB access to one cluster's register block. We write the wait once for the four
  // masters, because a blocking task call per cluster put four copies of the master's
  // wait loop into every caller Verilator inlines, and that was most of the bench's C++.
  function automatic int unsigned apb_issue(int c, bit write, logic [ApbAddrWidth-1:0] addr,
                                            logic [31:0] wdata, logic [3:0] strb);
    if (!write) begin
      wdata = '0;
      strb = '0;
    end
    case (c)
      0: return g_cluster[0].u_cluster.u_apb.issue(write, addr, wdata, strb);
      1: return g_cluster[1].u_cluster.u_apb.issue(write, addr, wdata, strb);
      2: return g_cluster[2].u_cluster.u_apb.issue(write, addr, wdata, strb);
      default: return g_cluster[3].u_cluster.u_apb.issue(write, addr, wdata, strb);
    endcase
  endfunction

  task automatic apb_wait(int c, int unsigned ticket, output logic [31:0] rdata, output logic slverr);
    bit done;
    forever begin
      case (c)
        0: done = g_cluster[0].u_cluster.u_apb.take_result(ticket, rdata, slverr);
        1: done = g_cluster[1].u_cluster.u_apb.take_result(ticket, rdata, slverr);
        2: done = g_cluster[2].u_cluster.u_apb.take_result(ticket, rdata, slverr);
        default: done = g_cluster[3].u_cluster.u_apb.take_result(ticket, rdata, slverr);
      endcase
      if (done) break;
      @(posedge clk);
    end
  endtask

  task automatic apb_transfer(int c, bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata,
                              logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    logic [31:0] data;
    apb_wait(c, apb_issue(c, write, addr, wdata, strb), data, slverr);
    rdata = write ? '0 : data;
  endtask

  task automatic csr_write(int c, logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                           bit expect_slverr = 0, logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    logic slverr;
    apb_transfer(c, 1, addr, data, strb, unused, slverr);
    if (trace) $display("%0d: cluster %0d APB write %03h %08h PSLVERR %0b", group.cycle, c, addr, data, slverr);
    if (slverr !== expect_slverr)
      group.error($sformatf("cluster %0d: APB write %03h data %08h: PSLVERR %0b, expected %0b", c, addr,
                            data, slverr, expect_slverr));
  endtask

  task automatic csr_read(int c, logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb_transfer(c, 0, addr, '0, '0, data, slverr);
    if (slverr !== 1'b0)
      group.error($sformatf("cluster %0d: APB read %03h answered PSLVERR", c, addr));
  endtask

  task automatic csr_expect(int c, logic [ApbAddrWidth-1:0] addr, logic [31:0] expected,
                            logic [31:0] mask, string what);
    logic [31:0] data;
    csr_read(c, addr, data);
    if ((data & mask) !== (expected & mask))
      group.error($sformatf("cluster %0d: %s reads %08h, expected %08h (mask %08h)", c, what, data,
                            expected, mask));
  endtask

  // Objects and link entries, told to the single-instance model as the top bench does
  task automatic obj_write(int c, int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                           bit expect_slverr = 0);
    int unsigned handle;
    csr_write(c, RegObjIndex, 32'(index));
    csr_write(c, RegObjMode, 32'(mode));
    csr_write(c, RegObjCount, count);
    csr_write(c, RegObjLimit, limit);
    csr_write(c, RegObjThreshold, '0);
    if (group.single_on && !expect_slverr)
      handle = group.single[c].obj_cmd_start(1, index, mode, count, limit, '0, group.cycle);
    csr_write(c, RegObjCmd, 32'd2, expect_slverr);
    if (group.single_on && !expect_slverr) group.single[c].obj_cmd_done(handle, 0, '0);
  endtask

  task automatic obj_read(int c, int unsigned index, output logic [31:0] mode, output count_t count,
                          output count_t limit);
    int unsigned handle;
    count_t threshold;
    logic [31:0] ring;
    csr_write(c, RegObjIndex, 32'(index));
    if (group.single_on)
      handle = group.single[c].obj_cmd_start(0, index, MODE_OFF, '0, '0, '0, group.cycle);
    csr_write(c, RegObjCmd, 32'd1);
    csr_read(c, RegObjMode, mode);
    csr_read(c, RegObjCount, count);
    csr_read(c, RegObjLimit, limit);
    csr_read(c, RegObjThreshold, threshold);
    csr_read(c, RegObjRing, ring);
    if (group.single_on)
      group.single[c].obj_cmd_done(handle, 1, '{domain: domain_t'(mode[9:8]), held: mode[6],
                                               mode: obj_mode_e'(mode[2:0]),
                                               generation: mode[4], waiters: mode[5], count: count,
                                               limit: limit, threshold: threshold,
                                               head: ring_idx_t'(ring[15:0]),
                                               tail: ring_idx_t'(ring[31:16])}, 1, 1);
  endtask

  // OBJ_MODE: [2:0] mode, [4] generation, [5] waiters, [6] held
  task automatic obj_expect(int c, int unsigned index, obj_mode_e mode, logic generation, bit held,
                            count_t count, count_t limit, string what);
    logic [31:0] mode_reg;
    count_t count_reg;
    count_t limit_reg;
    logic [31:0] expected;
    obj_read(c, index, mode_reg, count_reg, limit_reg);
    expected = 32'(mode) | (32'(generation) << 4) | (32'(held) << 6);
    if ((mode_reg & 32'h5f) != expected || count_reg != count || limit_reg != limit)
      group.error($sformatf("cluster %0d object %0d %s: OBJ_MODE %08h count %0d limit %0d, expected %08h %0d %0d",
                            c, index, what, mode_reg, count_reg, limit_reg, expected, count, limit));
  endtask

  function automatic logic [31:0] link_cfg_value(bit enable, int unsigned root, cluster_mask_t mask,
                                                 epoch_t epoch);
    return 32'(enable) | (32'(root) << 4) | (32'(mask) << 8) | (32'(epoch) << 16);
  endfunction

  task automatic link_cfg_raw(int c, int unsigned b, logic [31:0] data, logic [3:0] strb,
                              bit expect_slverr = 0);
    logic [31:0] unused;
    logic slverr;
    int unsigned handle;
    if (group.single_on)
      handle = group.single[c].link_reg_start(tb_pkg::LINK_REG_CFG_WRITE, b, data, strb, group.cycle);
    apb_transfer(c, 1, RegLinkCfg0 + 12'(4 * b), data, strb, unused, slverr);
    if (slverr !== expect_slverr)
      group.error($sformatf("cluster %0d: LINK_CFG[%0d] write %08h strobes %04b: PSLVERR %0b, expected %0b", c,
                            b, data, strb, slverr, expect_slverr));
    if (group.single_on) group.single[c].link_reg_done(handle, slverr, '0);
    if (!slverr) group.model.link_cfg_written(c, b);
  endtask

  task automatic link_cfg(int c, int unsigned b, bit enable, int unsigned root, cluster_mask_t mask,
                          epoch_t epoch, bit expect_slverr = 0);
    link_cfg_raw(c, b, link_cfg_value(enable, root, mask, epoch), 4'hf, expect_slverr);
  endtask

  task automatic link_reg_read(int c, int unsigned b, bit state, output logic [31:0] data,
                               output logic slverr);
    int unsigned handle;
    tb_pkg::link_reg_e kind = state ? tb_pkg::LINK_REG_STATE_READ : tb_pkg::LINK_REG_CFG_READ;
    if (group.single_on) handle = group.single[c].link_reg_start(kind, b, '0, '0, group.cycle);
    apb_transfer(c, 0, (state ? RegLinkState0 : RegLinkCfg0) + 12'(4 * b), '0, '0, data, slverr);
    if (group.single_on) group.single[c].link_reg_done(handle, slverr, data);
  endtask

  task automatic link_reg_expect(int c, int unsigned b, bit state, logic [31:0] expected,
                                 logic [31:0] mask, string what);
    logic [31:0] data;
    logic slverr;
    link_reg_read(c, b, state, data, slverr);
    if (slverr || (data & mask) !== (expected & mask))
      group.error($sformatf("cluster %0d: %s[%0d] %s reads %08h%s, expected %08h (mask %08h)", c,
                            state ? "LINK_STATE" : "LINK_CFG", b, what, data, slverr ? " with PSLVERR" : "",
                            expected, mask));
  endtask

  // LINK_STATE: [0] generation, [7:4] arrived, [11:8] owed, [12] owed abort, [13] local owed,
  // [14] local abort, [15] local generation. Bits 12, 14 and 15 are left to the link
  // unit bench and the top bench, which follow them through aborts and epochs.
  task automatic link_state_expect(int c, int unsigned b, logic generation, string what);
    link_reg_expect(c, b, 1, 32'(generation), 32'h2ff1, what);
  endtask

  task automatic clear_errors(int c);
    csr_write(c, RegErrInfo, 32'h1);
    csr_write(c, RegErrCount, 32'h0);
    csr_write(c, RegIrqStatus, 32'h1);
  endtask

  task automatic clear_all_errors();
    fork
      clear_errors(0);
      clear_errors(1);
      clear_errors(2);
      clear_errors(3);
    join
  endtask

  // ERR_INFO: [0] valid, [7:4] code, [12:8] source, [21:16] tag
  task automatic expect_error_count(int c, int unsigned count, string what);
    csr_expect(c, RegErrCount, count, 32'hffff, $sformatf("ERR_COUNT %s", what));
    csr_expect(c, RegIrqStatus, count > 0, 32'h1, $sformatf("IRQ_STATUS.ERROR %s", what));
  endtask

  // The captured error is one of the listed codes, with source 0 and its tag and address
  task automatic expect_error_info(int c, err_code_e codes[$], int unsigned tags[$], addr_t addrs[$],
                                   string what);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    bit found = 0;
    csr_read(c, RegErrInfo, info);
    csr_read(c, RegErrAddrLo, low);
    csr_read(c, RegErrAddrHi, high);
    foreach (codes[i])
      if (info[0] && info[7:4] == codes[i] && info[12:8] == 0 && info[21:16] == tags[i] &&
          {high[7:0], low} == addrs[i] && high[31:8] == 0)
        found = 1;
    if (!found) begin
      string expected = "";
      foreach (codes[i])
        expected = {expected, $sformatf(" %s tag %0d addr %010h;", codes[i].name(), tags[i], addrs[i])};
      group.error($sformatf("cluster %0d %s: ERR_INFO %08h ERR_ADDR %08h_%08h, expected one of%s", c,
                            what, info, high, low, expected));
    end
  endtask

  task automatic expect_link_drop(int c, link_drop_e reason, link_msg_t m, string what);
    err_code_e codes[$] = '{ERR_LINK};
    int unsigned tags[$] = '{int'(reason)};
    addr_t addrs[$] = '{addr_t'(m)};
    expect_error_count(c, 1, what);
    expect_error_info(c, codes, tags, addrs, what);
  endtask

  task automatic wait_sweep(int c);
    logic [31:0] status;
    int unsigned n = 0;
    do begin
      csr_read(c, RegStatus, status);
      if (++n > 2000) begin
        group.error($sformatf("cluster %0d: STATUS.INIT_BUSY stays high", c));
        break;
      end
    end while (status[2]);
    if (group.cycle < group.single[c].obj_sweep_end) group.single[c].obj_sweep_end = group.cycle;
  endtask

  task automatic wait_idle(int c, int unsigned timeout = 50_000);
    logic [31:0] status;
    longint unsigned start = group.cycle;
    do begin
      csr_read(c, RegStatus, status);
      if (group.cycle - start > timeout) begin
        group.error($sformatf("cluster %0d: STATUS.IDLE not reached, STATUS %08h", c, status));
        break;
      end
    end while (!status[0]);
  endtask

  // Nothing queued for the ports, the fabric empty and every ASU idle. Parked arrivals
  // may stay, as they do not count against STATUS.IDLE.
  task automatic wait_link_quiet(bit all_answered = 0, longint unsigned timeout = 400_000);
    longint unsigned start = group.cycle;
    int unsigned calm = 0;
    while (calm < 8) begin
      @(posedge clk);
      calm = ((!all_answered || group.model.outstanding() == 0) && group.requesters_idle() &&
              group.pool.size() == 0 && link_out_valid == '0) ? calm + 1 : 0;
      if (group.cycle - start > timeout) begin
        group.error($sformatf("not quiet after %0d cycles: %0d requests open, %0d messages in the fabric",
                              timeout, group.model.outstanding(), group.pool.size()));
        return;
      end
    end
    fork
      wait_idle(0);
      wait_idle(1);
      wait_idle(2);
      wait_idle(3);
    join
  endtask

  // Every request answered as well
  task automatic wait_quiet(longint unsigned timeout = 400_000);
    wait_link_quiet(1, timeout);
  endtask

  // Reset of the whole group. The assertion falls between clock edges, and the task
  // returns at the second edge after the release.
  task automatic group_reset(int unsigned low_cycles);
    #3;
    rst_n = 1'b0;
    group.model.group_reset();
    foreach (group.beat_queue[i]) if (!group.hold_in_reset[i]) group.beat_queue[i].delete();
    foreach (group.dma_queue[c]) group.dma_queue[c].delete();
    foreach (group.home_jobs[c]) group.home_jobs[c].delete();
    repeat (low_cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    group.single_reset({seed, ~seed}, group.cycle + tb_pkg::ObjSweepCycles);
    repeat (2) @(posedge clk);
  endtask

  // Combined barrier setup as software does it: objects, then entries, in every member
  task automatic configure_member(int c, int unsigned b, int unsigned root, cluster_mask_t mask,
                                  epoch_t epoch, int unsigned limit);
    if (!mask[c]) return;
    obj_write(c, b, MODE_BARRIER, 0, limit);
    link_cfg(c, b, 1, root, mask, epoch);
  endtask

  task automatic configure_combined(int unsigned b, int unsigned root, cluster_mask_t mask,
                                    epoch_t epoch, int unsigned limits[NumClusters],
                                    output group_barrier bar);
    fork
      configure_member(0, b, root, mask, epoch, limits[0]);
      configure_member(1, b, root, mask, epoch, limits[1]);
      configure_member(2, b, root, mask, epoch, limits[2]);
      configure_member(3, b, root, mask, epoch, limits[3]);
    join
    bar = group.model.configure_combined(b, root, mask, epoch, limits);
  endtask

  task automatic disable_member(int c, int unsigned b, cluster_mask_t mask);
    if (mask[c]) link_cfg(c, b, 0, 0, '0, '0);
  endtask

  // Software waits until the entry owes nothing, no message and no object operation
  task automatic wait_unowed(int c, int unsigned b, cluster_mask_t mask);
    logic [31:0] data;
    logic slverr;
    longint unsigned start = group.cycle;
    if (!mask[c]) return;
    forever begin
      link_reg_read(c, b, 1, data, slverr);
      if ((data & 32'h2f00) == 0) break;
      if (group.cycle - start > 20_000) begin
        group.error($sformatf("cluster %0d: LINK_STATE[%0d] reads %08h, OWED and LOCAL_OWED do not clear",
                              c, b, data));
        break;
      end
    end
  endtask

  task automatic rewrite_member(int c, int unsigned b, cluster_mask_t mask, int unsigned limit);
    if (mask[c]) obj_write(c, b, MODE_BARRIER, 0, limit);
  endtask

  // Reconfiguration as software does it: every entry disabled, nothing owed any more, then
  // every object rewritten, which answers what is still parked with ERROR
  task automatic deconfigure_combined(group_barrier bar);
    bar.flushing = 1;
    fork
      disable_member(0, bar.object, bar.mask);
      disable_member(1, bar.object, bar.mask);
      disable_member(2, bar.object, bar.mask);
      disable_member(3, bar.object, bar.mask);
    join
    group.model.disable_combined(bar.object);
    fork
      wait_unowed(0, bar.object, bar.mask);
      wait_unowed(1, bar.object, bar.mask);
      wait_unowed(2, bar.object, bar.mask);
      wait_unowed(3, bar.object, bar.mask);
    join
    fork
      rewrite_member(0, bar.object, bar.mask, bar.limit[0]);
      rewrite_member(1, bar.object, bar.mask, bar.limit[1]);
      rewrite_member(2, bar.object, bar.mask, bar.limit[2]);
      rewrite_member(3, bar.object, bar.mask, bar.limit[3]);
    join
  endtask

  // Participants

  int unsigned running = 0;
  int unsigned next_tag[NumClusters * NumSources];

  // Each thread owns a source and tag of its core, reused after every answer
  function automatic void thread_id(int c, int core, output source_t source, output tag_t tag);
    for (int k = 0; k < NumSources / GroupCores; k++) begin
      int unsigned s = (core + GroupCores * k) % NumSources;
      if (next_tag[c * NumSources + s] < 64) begin
        source = source_t'(s);
        tag = tag_t'(next_tag[c * NumSources + s]++);
        return;
      end
    end
    group.error($sformatf("cluster %0d core %0d has no source and tag left", c, core));
  endfunction

  function automatic void free_threads();
    foreach (next_tag[i]) next_tag[i] = 0;
  endfunction

  // One arrival, sent again after RETRY
  task automatic core_arrive(int c, int core, source_t source, tag_t tag, group_barrier bar,
                             int unsigned round, bit allow_retry, output group_request r);
    forever begin
      r = group.model.arrival(c, core, source, tag, bar, round);
      r.allow_retry = allow_retry;
      group.model.send(r);
      group.push_beat(c, core, obj_beat(OP_OBJ_ARRIVE, bar.object, source, tag));
      while (!r.answered && !r.lost) @(posedge clk);
      if (r.lost || r.status != ST_RETRY) return;
      wait_cycles(1 + $urandom_range(30));
    end
  endtask

  task automatic core_participant(int c, int core, group_barrier bar, int unsigned rounds,
                                  int unsigned delay_min, int unsigned delay_max);
    source_t source;
    tag_t tag;
    group_request r;
    thread_id(c, core, source, tag);
    for (int unsigned round = 0; round < rounds; round++) begin
      wait_cycles($urandom_range(delay_max, delay_min));
      core_arrive(c, core, source, tag, bar, round, 0, r);
      if (r.lost || r.status != ST_OK) break;
    end
    running--;
  endtask

  // A doorbell participant rings its round once the round before (lead 1) or the one
  // before that (lead 2) is released in its cluster
  task automatic dma_participant(int c, int channel, group_barrier bar, int unsigned rounds,
                                 int unsigned lead, int unsigned delay_min, int unsigned delay_max);
    group_request r;
    for (int unsigned round = 0; round < rounds; round++) begin
      wait_cycles($urandom_range(delay_max, delay_min));
      while (bar.settled_rounds(c, group.cycle) + lead <= round && !bar.closed) @(posedge clk);
      if (bar.closed) break;
      r = group.model.ring(c, channel, bar);
      group.model.send(r);
      group.dma_queue[c].push_back(r);
      while (!r.answered && !r.lost) @(posedge clk);
      if (r.lost || r.status != ST_OK) break;
    end
    running--;
  endtask

  task automatic start_core(int c, int core, group_barrier bar, int unsigned rounds,
                            int unsigned delay_min, int unsigned delay_max);
    running++;
    fork
      core_participant(c, core, bar, rounds, delay_min, delay_max);
    join_none
  endtask

  task automatic start_dma(int c, int channel, group_barrier bar, int unsigned rounds,
                           int unsigned lead, int unsigned delay_min, int unsigned delay_max);
    running++;
    fork
      dma_participant(c, channel, bar, rounds, lead, delay_min, delay_max);
    join_none
  endtask

  task automatic wait_participants(longint unsigned timeout);
    longint unsigned start = group.cycle;
    while (running > 0) begin
      @(posedge clk);
      if (group.cycle - start > timeout) begin
        group.error($sformatf("%0d participants still running after %0d cycles", running, timeout));
        return;
      end
    end
  endtask

  // A single arrival that the test watches itself
  task automatic send_arrival(int c, int core, group_barrier bar, int unsigned round,
                              output group_request r);
    source_t source;
    tag_t tag;
    thread_id(c, core, source, tag);
    r = group.model.arrival(c, core, source, tag, bar, round);
    group.model.send(r);
    group.push_beat(c, core, obj_beat(OP_OBJ_ARRIVE, bar.object, source, tag));
  endtask

  task automatic wait_accepted(group_request list[$], longint unsigned timeout = 20_000);
    longint unsigned start = group.cycle;
    foreach (list[i])
      while (!list[i].accepted && !list[i].answered) begin
        @(posedge clk);
        if (group.cycle - start > timeout) begin
          group.error($sformatf("%s not accepted after %0d cycles", list[i].text(), timeout));
          return;
        end
      end
  endtask

  task automatic wait_answered(group_request list[$], longint unsigned timeout = 50_000);
    longint unsigned start = group.cycle;
    foreach (list[i])
      while (!list[i].answered) begin
        @(posedge clk);
        if (group.cycle - start > timeout) begin
          group.error($sformatf("%s not answered after %0d cycles", list[i].text(), timeout));
          return;
        end
      end
  endtask

  function automatic int unsigned count_status(group_request list[$], status_e status);
    int unsigned n = 0;
    foreach (list[i]) if (list[i].answered && list[i].status == status) n++;
    return n;
  endfunction

  function automatic int unsigned count_answered(group_request list[$]);
    int unsigned n = 0;
    foreach (list[i]) if (list[i].answered) n++;
    return n;
  endfunction

  task automatic wait_held(int unsigned count, longint unsigned timeout = 20_000);
    longint unsigned start = group.cycle;
    while (group.held_count() < count) begin
      @(posedge clk);
      if (group.cycle - start > timeout) begin
        group.error($sformatf("the fabric holds %0d messages, expected %0d", group.held_count(), count));
        return;
      end
    end
  endtask

  function automatic link_msg_t held_message(int unsigned i);
    int unsigned n = 0;
    foreach (group.pool[k])
      if (group.pool[k].held) begin
        if (n == i) return group.pool[k].msg;
        n++;
      end
    return '0;
  endfunction

  function automatic void require_cover(string name, int unsigned at_least = 1);
    if (group.model.covered(name) < at_least)
      group.error($sformatf("cover point %s hit %0d times, the test needs %0d", name,
                            group.model.covered(name), at_least));
  endfunction

  function automatic void metric(string name, real value, string unit, string op, real target);
    bit pass = (op == "<=") ? value <= target : value >= target;
    $display("METRIC %s %.3f %s target %s %.1f %s", name, value, unit, op, target,
             pass ? "PASS" : "FAIL");
    if (!pass) group.error($sformatf("%s is %.3f %s, target %s %.1f", name, value, unit, op, target));
  endfunction

  task automatic finish_test();
    group.model.final_check();
    if (group.single_on) foreach (group.single[c]) group.single[c].final_check(1);
    group.collect_model_failures();
    foreach (group.model.cover_hits[name]) $display("COVER %s %0d", name, group.model.cover_hits[name]);
    $display("cycles %0d, generations %0d, link messages %0d taken %0d delivered (%0d stale, %0d reordered, %0d in flight at most, %0d ready-low cycles)",
             group.cycle - test_start_cycle, group.model.generations(), u_fabric.taken,
             u_fabric.delivered, group.model.messages_stale, u_fabric.reordered,
             u_fabric.max_in_flight, u_fabric.stalled_cycles);
    if (tb_pkg::env.errors != 0) group.errors += tb_pkg::env.errors;
    if (group.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", group.errors);
    $finish;
  endtask

  `include "tb_group_tests.svh"

  initial begin
    string name;
    longint unsigned limit;

    if (!$value$plusargs("test=%s", name)) name = "frame";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("no_single_model")) group.single_on = 0;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    void'($urandom(seed));
    tb_pkg::env.seed = {seed, ~seed};
    foreach (next_tag[i]) next_tag[i] = 0;
    $display("test %s seed %0d", name, seed);

    group_reset(4);
    test_start_cycle = group.cycle;
    fork
      wait_sweep(0);
      wait_sweep(1);
      wait_sweep(2);
      wait_sweep(3);
    join
    run_test(name);
    finish_test();
  end

endmodule
