// Top-level testbench of the atomics and synchronization unit

module tb_top;
  import asu_pkg::*;
  import tb_pkg::*;

  localparam longint unsigned DefaultWatchdog = 2_000_000;
  localparam longint unsigned ProgressLimit = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Core channels
  logic core_req_valid;
  logic core_req_ready;
  core_req_t core_req;
  logic core_rsp_valid;
  logic core_rsp_ready = 1'b0;
  core_rsp_t core_rsp;

  // Home port
  logic home_req_valid;
  logic home_req_ready;
  home_req_t home_req;
  logic home_rel_valid;
  logic home_rel_ready;
  home_rel_t home_rel;
  logic home_rsp_valid;
  logic home_rsp_ready;
  home_rsp_t home_rsp;
  logic home_notice_valid;
  logic home_notice_ready;
  home_notice_t home_notice;

  // Doorbell port
  logic axi_aw_valid;
  logic axi_aw_ready;
  axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  axi_b_t axi_b;
  logic axi_ar_valid;
  logic axi_ar_ready;
  axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  axi_r_t axi_r;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq_error;
  logic [NumDomains-1:0] irq_threshold_line;
  logic irq_threshold;

  // Cluster link
  cluster_id_t cluster_id = '0;
  logic link_out_valid;
  logic link_out_ready;
  link_msg_t link_out;
  logic link_in_valid;
  logic link_in_ready;
  link_msg_t link_in;

  asu_top u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .core_req_valid_i   (core_req_valid),
    .core_req_ready_o   (core_req_ready),
    .core_req_i         (core_req),
    .core_rsp_valid_o   (core_rsp_valid),
    .core_rsp_ready_i   (core_rsp_ready),
    .core_rsp_o         (core_rsp),
    .home_req_valid_o   (home_req_valid),
    .home_req_ready_i   (home_req_ready),
    .home_req_o         (home_req),
    .home_rel_valid_o   (home_rel_valid),
    .home_rel_ready_i   (home_rel_ready),
    .home_rel_o         (home_rel),
    .home_rsp_valid_i   (home_rsp_valid),
    .home_rsp_ready_o   (home_rsp_ready),
    .home_rsp_i         (home_rsp),
    .home_notice_valid_i(home_notice_valid),
    .home_notice_ready_o(home_notice_ready),
    .home_notice_i      (home_notice),
    .axi_aw_valid_i     (axi_aw_valid),
    .axi_aw_ready_o     (axi_aw_ready),
    .axi_aw_i           (axi_aw),
    .axi_w_valid_i      (axi_w_valid),
    .axi_w_ready_o      (axi_w_ready),
    .axi_w_i            (axi_w),
    .axi_b_valid_o      (axi_b_valid),
    .axi_b_ready_i      (axi_b_ready),
    .axi_b_o            (axi_b),
    .axi_ar_valid_i     (axi_ar_valid),
    .axi_ar_ready_o     (axi_ar_ready),
    .axi_ar_i           (axi_ar),
    .axi_r_valid_o      (axi_r_valid),
    .axi_r_ready_i      (axi_r_ready),
    .axi_r_o            (axi_r),
    .apb_i              (apb_req),
    .apb_o              (apb_rsp),
    .cluster_id_i       (cluster_id),
    .link_out_valid_o   (link_out_valid),
    .link_out_ready_i   (link_out_ready),
    .link_out_o         (link_out),
    .link_in_valid_i    (link_in_valid),
    .link_in_ready_o    (link_in_ready),
    .link_in_i          (link_in),
    .irq_error_o        (irq_error),
    .irq_threshold_o    (irq_threshold_line)
  );

  // Domain 0's line is the threshold interrupt of 1.0
  assign irq_threshold = irq_threshold_line[0];

  // Requesters and their arbiter
  logic [NumRequesters-1:0] requester_valid;
  logic [NumRequesters-1:0] requester_hold;
  logic [NumRequesters-1:0] requester_ready;
  core_req_t requester_req[NumRequesters];
  int grant;

  for (genvar i = 0; i < NumRequesters; i++) begin : gen_requester
    tb_core #(
      .Index(i)
    ) u_core (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_o(requester_valid[i]),
      .req_o      (requester_req[i]),
      .req_hold_o (requester_hold[i]),
      .req_ready_i(requester_ready[i])
    );
  end

  tb_req_arbiter u_arbiter (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(requester_valid),
    .req_i  (requester_req),
    .hold_i (requester_hold),
    .ready_o(requester_ready),
    .valid_o(core_req_valid),
    .req_o  (core_req),
    .ready_i(core_req_ready),
    .grant_o(grant)
  );

  tb_home u_home (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .req_valid_i   (home_req_valid),
    .req_ready_o   (home_req_ready),
    .req_i         (home_req),
    .rel_valid_i   (home_rel_valid),
    .rel_ready_o   (home_rel_ready),
    .rel_i         (home_rel),
    .rsp_valid_o   (home_rsp_valid),
    .rsp_ready_i   (home_rsp_ready),
    .rsp_o         (home_rsp),
    .notice_valid_o(home_notice_valid),
    .notice_ready_i(home_notice_ready),
    .notice_o      (home_notice)
  );

  tb_apb_master u_apb (
    .clk_i(clk),
    .apb_o(apb_req),
    .apb_i(apb_rsp)
  );

  tb_axi_master u_axi (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .aw_valid_o(axi_aw_valid),
    .aw_ready_i(axi_aw_ready),
    .aw_o      (axi_aw),
    .w_valid_o (axi_w_valid),
    .w_ready_i (axi_w_ready),
    .w_o       (axi_w),
    .b_valid_i (axi_b_valid),
    .b_ready_o (axi_b_ready),
    .b_i       (axi_b),
    .ar_valid_o(axi_ar_valid),
    .ar_ready_i(axi_ar_ready),
    .ar_o      (axi_ar),
    .r_valid_i (axi_r_valid),
    .r_ready_o (axi_r_ready),
    .r_i       (axi_r)
  );

  tb_link u_link (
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

  // Reset window and port checks
  int unsigned edges_after_reset = 0;
  longint unsigned test_start_cycle = 0;
  longint unsigned watchdog_cycles = DefaultWatchdog;
  longint unsigned last_request_cycle = 0;
  int unsigned first_request_edge = 0;
  int unsigned first_notice_edge = 0;
  tb_answer_t answers[int unsigned];
  bit trace = $test$plusargs("trace");

  function automatic string active_ports();
    string names = "";
    if (core_req_ready) names = {names, " core_req_ready_o"};
    if (core_rsp_valid) names = {names, " core_rsp_valid_o"};
    if (home_req_valid) names = {names, " home_req_valid_o"};
    if (home_rel_valid) names = {names, " home_rel_valid_o"};
    if (home_rsp_ready) names = {names, " home_rsp_ready_o"};
    if (home_notice_ready) names = {names, " home_notice_ready_o"};
    if (axi_aw_ready || axi_w_ready || axi_ar_ready) names = {names, " axi_*_ready_o"};
    if (axi_b_valid || axi_r_valid) names = {names, " axi_b/r_valid_o"};
    if (link_out_valid) names = {names, " link_out_valid_o"};
    if (link_in_ready) names = {names, " link_in_ready_o"};
    if (apb_req.psel && apb_rsp.pready) names = {names, " pready"};
    return names;
  endfunction

  function automatic void report_reset(string text);
    env.hit("reset_port_fault");
    env.error(text);
  endfunction

  function automatic void check_ports();
    string active = active_ports();

    // From random initial state the synchronized reset may be low from time zero, so the
    // outputs mean nothing until the first clock edge has let the reset act
    if (env.cycle <= 1) return;

    if (!rst_n || edges_after_reset < FirstTransferEdge) begin
      if (active != "") begin
        if (rst_n) report_reset($sformatf("ready or valid at edge %0d after rst_ni rose:%s",
                                          edges_after_reset, active));
        else report_reset($sformatf("ready or valid while rst_ni is low:%s", active));
      end
      return;
    end
    if (edges_after_reset == FirstTransferEdge && !core_req_ready)
      report_reset("core_req_ready_o low at the first edge after reset");
    if (!home_rsp_ready || !home_notice_ready) begin
      if (edges_after_reset == FirstTransferEdge)
        report_reset($sformatf("home_rsp_ready_o %0b home_notice_ready_o %0b at the first edge after reset",
                               home_rsp_ready, home_notice_ready));
      else
        env.error($sformatf("home_rsp_ready_o %0b home_notice_ready_o %0b outside reset",
                            home_rsp_ready, home_notice_ready));
    end
    if (!link_in_ready) begin
      if (edges_after_reset == FirstTransferEdge) report_reset("link_in_ready_o low at the first edge after reset");
      else env.error("link_in_ready_o low outside reset");
    end
  endfunction

  // Link messages into the model: accepted at link_in, and new in the link output register
  bit link_out_holding = 0;
  int unsigned first_link_edge = 0;

  function automatic void link_observe();
    if (!rst_n) begin
      link_out_holding = 0;
      return;
    end
    if (link_in_valid && link_in_ready) begin
      if (first_link_edge == 0) first_link_edge = edges_after_reset;
      if (trace) $display("%0d: link_in %s", env.cycle, env.model.link_msg_text(link_in));
      env.model.link_receive(link_in, env.cycle);
      env.hit("link_in_accepted");
    end
    if (link_out_valid && !link_out_holding) begin
      if (trace) $display("%0d: link_out %s", env.cycle, env.model.link_msg_text(link_out));
      env.model.link_sent(link_out, env.cycle);
      env.hit("link_out_message");
    end
    if (link_out_valid && !link_out_ready) env.hit("link_out_backpressure");
    link_out_holding = link_out_valid && !link_out_ready;
  endfunction

  // Open requests by source and tag. The second beat of a 64-bit CAS belongs to the first,
  // also when it breaks the pair, so it is never taken as a reuse.
  int unsigned open_tags[int unsigned];
  longint unsigned open_since[int unsigned];
  bit cas_first_open = 0;
  core_req_t cas_first_beat;

  function automatic void open_tag(core_req_t beat, int requester);
    int unsigned k = {beat.source, beat.tag};
    bit partner = cas_first_open && beat.opcode == OP_CAS_NEW &&
        beat.source == cas_first_beat.source && beat.tag == cas_first_beat.tag;
    bit joined = partner && beat.addr == cas_first_beat.addr && beat.size == cas_first_beat.size;

    cas_first_open = 0;
    if (joined) return;
    if (!partner && open_tags.exists(k))
      env.error($sformatf("requester %0d reuses source %0d tag %0d, open since cycle %0d", requester,
                          beat.source, beat.tag, open_since[k]));
    if (beat.opcode == OP_CAS && beat.size == SIZE_64) begin
      cas_first_open = 1;
      cas_first_beat = beat;
    end
    if (!open_tags.exists(k)) begin
      open_tags[k] = 0;
      open_since[k] = env.cycle;
    end
    open_tags[k]++;
  endfunction

  function automatic void close_tag(core_rsp_t rsp);
    int unsigned k = {rsp.source, rsp.tag};
    if (!open_tags.exists(k)) return;
    if (--open_tags[k] == 0) begin
      open_tags.delete(k);
      open_since.delete(k);
    end
  endfunction

  function automatic void watchdog_fail(string reason);
    env.collect_model_failures();
    $display("TEST FAILED: watchdog, %s at cycle %0d (%0d requests outstanding)", reason, env.cycle,
             env.model.outstanding());
    $finish;
  endfunction

  always @(posedge clk) begin
    bit rsp_fire;
    bit req_fire;
    bit in_reset_window;
    tb_req_t req;
    int requester;

    env.cycle++;
    if (!rst_n) edges_after_reset = 0;
    else if (edges_after_reset < 1_000_000) edges_after_reset++;
    in_reset_window = !rst_n || edges_after_reset < FirstTransferEdge;
    check_ports();
    env.model.mon_cycle(env.cycle, core_rsp_ready);

    rsp_fire = core_rsp_valid && core_rsp_ready;
    req_fire = core_req_valid && core_req_ready;

    if (req_fire) begin
      if (trace)
        $display("%0d: request %s%0d addr %010h src %0d tag %0d", env.cycle, op_name(core_req.opcode),
                 core_req.size == SIZE_64 ? 64 : 32, core_req.addr, core_req.source, core_req.tag);
      open_tag(core_req, grant);
      env.model.accept_beat(core_req, grant, env.cycle,
                            rsp_fire ? int'({core_rsp.source, core_rsp.tag}) : -1);
      env.hit($sformatf("request_%s_%0d", op_name(core_req.opcode),
                        core_req.size == SIZE_64 ? 64 : 32));
      last_request_cycle = env.cycle;
      if (first_request_edge == 0) first_request_edge = edges_after_reset;
    end

    if (rsp_fire) begin
      if (trace)
        $display("%0d: response %s data %016h src %0d tag %0d", env.cycle, core_rsp.status.name(),
                 core_rsp.data, core_rsp.source, core_rsp.tag);
      close_tag(core_rsp);
      requester = env.model.check_response(core_rsp, req);
      case (core_rsp.status)
        ST_OK: begin
          env.ok_count++;
          env.ok_cycles.push_back(env.cycle);
          env.hit($sformatf("response_ok_%s_%0d", op_name(req.opcode), req.size == SIZE_64 ? 64 : 32));
        end
        ST_RETRY: begin
          env.retry_count++;
          env.hit("response_retry");
        end
        ST_ERROR: begin
          env.error_count++;
          env.hit("response_error");
        end
        default: ;
      endcase
      if (requester >= 0) begin
        env.response_queue[requester].push_back('{rsp: core_rsp, req: req, cycle: env.cycle});
        answers[{core_rsp.source, core_rsp.tag}] = '{rsp: core_rsp, req: req, cycle: env.cycle};
      end
      env.last_response_cycle = env.cycle;
    end
    if (core_rsp_valid && !core_rsp_ready) env.hit("response_backpressure");
    if (core_req_valid && !core_req_ready && !in_reset_window) env.hit("request_stalled");
    if (home_notice_valid && home_notice_ready && first_notice_edge == 0)
      first_notice_edge = edges_after_reset;
    if (home_notice_valid && home_notice_ready) env.model.mon_notice(home_notice.line);
    link_observe();

    env.collect_model_failures();

    core_rsp_ready <= !env.rsp_stall && ($urandom_range(99) < env.rsp_ready_pct);

    if (env.cycle - test_start_cycle > watchdog_cycles) watchdog_fail("cycle limit reached");
    if (env.model.outstanding() > 0 && !env.rsp_stall && !env.home_freeze &&
        env.cycle - env.last_response_cycle > ProgressLimit &&
        env.cycle - last_request_cycle > ProgressLimit)
      watchdog_fail("no response");
    if (!env.rsp_stall && u_axi.stuck(ProgressLimit)) watchdog_fail("no AXI transfer");
  end

  // A threshold line is high only while IRQ_ENABLE enables it. Tests that never enable the
  // lines of domains 1 to 3 thus see only line 0 rise. The line is registered after the
  // enable, so the enable of the cycle before counts too.
  logic [NumDomains-1:0] irq_threshold_enable_q = '0;
  logic [NumDomains-1:0] irq_threshold_enable_prev_q = '0;

  always @(posedge clk) begin
    if (rst_n && !$isunknown(irq_threshold_line) && env.cycle > 1 &&
        (irq_threshold_line & ~(irq_threshold_enable_q | irq_threshold_enable_prev_q)) != '0)
      env.error($sformatf("irq_threshold_o %b with IRQ_ENABLE threshold enables %b",
                          irq_threshold_line, irq_threshold_enable_q));
    irq_threshold_enable_prev_q <= irq_threshold_enable_q;
    if (!rst_n) begin
      irq_threshold_enable_q <= '0;
    end else if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
                 !apb_rsp.pslverr && apb_req.paddr == RegIrqEnable && apb_req.pstrb[0]) begin
      irq_threshold_enable_q <= {apb_req.pwdata[5:3], apb_req.pwdata[1]};
    end
  end

  // Register mirror for the model's decode and quota
  logic [31:0] csr_shadow[logic [ApbAddrWidth-1:0]];

  function automatic void reset_csr_shadow();
    csr_shadow.delete();
    csr_shadow[RegMemBaseLo] = '0;
    csr_shadow[RegMemBaseHi] = '0;
    csr_shadow[RegMemMaskLo] = '0;
    csr_shadow[RegMemMaskHi] = '0;
    csr_shadow[RegObjBaseLo] = 32'hffff_f800;
    csr_shadow[RegObjBaseHi] = 32'h0000_00ff;
    csr_shadow[RegQuota] = QuotaReset;
    csr_shadow[RegTickDiv] = TickDivReset;
  endfunction

  function automatic void mirror_csr(logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                                     logic [3:0] strb);
    if (!csr_shadow.exists(addr)) return;
    for (int b = 0; b < 4; b++) if (strb[b]) csr_shadow[addr][8*b+:8] = data[8*b+:8];
    env.model.mem_base = {csr_shadow[RegMemBaseHi][7:0], csr_shadow[RegMemBaseLo][31:6], 6'b0};
    env.model.mem_mask = {csr_shadow[RegMemMaskHi][7:0], csr_shadow[RegMemMaskLo][31:6], 6'b0};
    env.model.obj_base = {csr_shadow[RegObjBaseHi][7:0], csr_shadow[RegObjBaseLo][31:11], 11'b0};
    dma.obj_base = env.model.obj_base;
    env.model.quota = csr_shadow[RegQuota][5:0];
    env.model.set_tick_div(csr_shadow[RegTickDiv][15:0]);
  endfunction

  // Bench tasks
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Reset of the ASU and the home together. The assertion falls between clock edges.
  task automatic apply_reset(int unsigned low_cycles);
    #3;
    rst_n = 1'b0;
    env.reset_traffic();
    dma.reset();
    reset_csr_shadow();
    answers.delete();
    open_tags.delete();
    open_since.delete();
    cas_first_open = 0;
    first_request_edge = 0;
    first_notice_edge = 0;
    first_link_edge = 0;
    repeat (low_cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    env.model.obj_sweep_end = env.cycle + ObjSweepCycles;

    // Return at the second edge, so that an APB access started now has its setup phase at
    // the third edge and completes at the first edge that allows a transfer
    repeat (2) @(posedge clk);
  endtask

  task automatic csr_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                           logic [3:0] strb = 4'hf, bit expect_slverr = 0);
    logic slverr;
    u_apb.write(addr, data, strb, slverr);
    if (slverr !== expect_slverr)
      env.error($sformatf("APB write %03h: PSLVERR %0b, expected %0b", addr, slverr, expect_slverr));
    if (!slverr) mirror_csr(addr, data, strb);
  endtask

  task automatic csr_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data,
                          input bit expect_slverr = 0);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== expect_slverr)
      env.error($sformatf("APB read %03h: PSLVERR %0b, expected %0b", addr, slverr, expect_slverr));
  endtask

  task automatic csr_expect(logic [ApbAddrWidth-1:0] addr, logic [31:0] expected,
                            logic [31:0] mask = '1, string what = "");
    logic [31:0] data;
    csr_read(addr, data);
    if ((data & mask) !== (expected & mask))
      env.error($sformatf("register %03h%s reads %08h, expected %08h (mask %08h)", addr,
                          what == "" ? "" : {" ", what}, data, expected, mask));
  endtask

  function automatic bit requests_done();
    return env.model.outstanding() == 0 && env.requesters_idle() && !core_req_valid &&
        !env.model.cas_held;
  endfunction

  task automatic wait_quiet(longint unsigned timeout = 200_000);
    longint unsigned start = env.cycle;
    int unsigned calm = 0;
    while (calm < 4) begin
      @(posedge clk);
      calm = requests_done() ? calm + 1 : 0;
      if (env.cycle - start > timeout) begin
        env.error($sformatf("requests still outstanding after %0d cycles (%0d in the model)",
                            timeout, env.model.outstanding()));
        return;
      end
    end
  endtask

  task automatic wait_answer(source_t source, tag_t tag, output core_rsp_t rsp,
                             input int unsigned timeout = 20_000);
    int unsigned k = {source, tag};
    for (int unsigned n = 0; n < timeout; n++) begin
      if (answers.exists(k)) begin
        rsp = answers[k].rsp;
        answers.delete(k);
        return;
      end
      @(posedge clk);
    end
    rsp = '0;
    rsp.status = ST_TIMEOUT;
    env.error($sformatf("no response for source %0d tag %0d", source, tag));
  endtask

  function automatic bit answered(source_t source, tag_t tag);
    return answers.exists({source, tag});
  endfunction

  task automatic run_traffic(int unsigned ops_per_core, longint unsigned timeout = 1_000_000);
    longint unsigned start = env.cycle;
    bit done = 0;
    foreach (env.issued[i]) env.issued[i] = 0;
    env.ops_per_core = ops_per_core;
    env.generate_requests = 1;
    while (!done) begin
      @(posedge clk);
      done = 1;
      for (int i = 0; i < NumCores; i++)
        if (env.core_mask[i] && env.issued[i] < ops_per_core) done = 0;
      if (env.cycle - start > timeout) begin
        env.error("traffic did not complete in time");
        break;
      end
    end
    wait_quiet(timeout);
    env.generate_requests = 0;
  endtask

  task automatic flush(longint unsigned timeout = 100_000);
    logic [31:0] status;
    longint unsigned start;
    csr_write(RegCtrl, 32'h1);
    start = env.cycle;
    do begin
      csr_read(RegStatus, status);
      if (env.cycle - start > timeout) begin
        env.error($sformatf("STATUS %08h: flush or idle not reached", status));
        break;
      end
    end while (!status[0] || status[1]);
  endtask

  // Flush, then hold the home and the model side by side
  task automatic flush_and_check();
    env.cache_stop = 1;
    env.generate_requests = 0;
    wait_quiet();
    flush();
    for (int n = 0; n < 2000 && !u_home.quiet(); n++) @(posedge clk);
    if (u_home.lines_held_by_asu() != 0)
      env.error($sformatf("%0d lines still held by the ASU after the flush", u_home.lines_held_by_asu()));
    csr_expect(RegCtrl, 32'h0, 32'h1, "(FLUSH after the flush)");
    env.model.final_check(1);
    u_home.drain_and_compare();
    env.collect_model_failures();
  endtask

  function automatic void metric(string name, real value, string unit, string op, real target);
    bit pass = (op == "<=") ? value <= target : value >= target;
    $display("METRIC %s %.3f %s target %s %.1f %s", name, value, unit, op, target,
             pass ? "PASS" : "FAIL");
    if (!pass) env.error($sformatf("%s is %.3f %s, target %s %.1f", name, value, unit, op, target));
  endfunction

  function automatic void require_cover(string name, int unsigned at_least = 1);
    if (env.covered(name) < at_least)
      env.error($sformatf("cover point %s hit %0d times, the test needs %0d", name,
                          env.covered(name), at_least));
  endfunction

  task automatic finish_test();
    env.collect_model_failures();
    foreach (env.cover_hits[name]) $display("COVER %s %0d", name, env.cover_hits[name]);
    $display("responses: %0d OK, %0d RETRY, %0d ERROR; home: %0d grants, %0d releases, %0d recalls",
             env.ok_count, env.retry_count, env.error_count, u_home.grants, u_home.releases,
             u_home.recalls);
    if (env.model.arm_accepted != 0) $display("%s", env.model.arm_summary());
    if (env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", env.errors);
    $finish;
  endtask

  `include "tb_tests.svh"
  `include "tb_tests_link.svh"
  `include "tb_tests_ecc_scenarios.svh"

  initial begin
    string name;
    int unsigned seed;
    longint unsigned limit;
    int unsigned cluster;

    if (!$value$plusargs("test=%s", name)) name = "amo_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    if ($value$plusargs("cluster=%d", cluster)) cluster_id = cluster_id_t'(cluster);
    env.model.link_cluster = cluster_id;
    void'($urandom(seed));
    env.seed = {seed, ~seed};
    env.model.seed = env.seed;
    reset_csr_shadow();
    $display("test %s seed %0d", name, seed);

    apply_reset(4);
    test_start_cycle = env.cycle;
    if (link_test(name)) link_run_test(name);
    else run_test(name);
    finish_test();
  end

endmodule
