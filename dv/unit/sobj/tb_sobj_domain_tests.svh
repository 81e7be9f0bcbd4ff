// Software domain tests of the asu_sobj unit testbench

// Domain of an object in the model
function automatic void expect_domain(string what, int obj, domain_t domain);
  if (m_obj[obj].domain != domain) begin
    fail($sformatf(
         "%s: model of object %0d is in domain %0d, expected %0d",
         what,
         obj,
         m_obj[obj].domain,
         domain
         ));
  end
endfunction

// The owner reads each object from every port
task automatic owner_reads(int first, int last, int domain);
  for (int obj = first; obj <= last; obj++) begin
    core(OP_OBJ_READ, obj, 0, domain);
    doorbell(1'b1, obj, 0, domain);
    command_read(obj);
  end
  settle();
endtask

// Every core opcode and both doorbell beats of the other three domains fail
// on objects of every mode, with and without waiters parked, and change
// nothing. None of them is logged.
task automatic test_domain_errors();
  int errors_before;
  int thresholds_before;
  configure(40, MODE_CREDIT, 2, 8, 4, 0, 2);
  configure(41, MODE_FLAG, 0, 0, 1, 0, 2);
  configure(42, MODE_BARRIER, 1, 3, 2, 0, 2);
  configure(43, MODE_RING, 1, 4, 2, 2, 2);
  configure(44, MODE_OFF, 3, 5, 0, 0, 2);
  core(OP_OBJ_TAKE, 40, 5, 2);
  core(OP_OBJ_WAIT, 41, 0, 2);
  core(OP_OBJ_ARRIVE, 42, 0, 2);
  core(OP_OBJ_TAKE, 43, 3, 2);
  settle();
  errors_before = tally_err;
  thresholds_before = tally_thresh;

  for (int domain = 0; domain < int'(NumDomains); domain++) begin
    if (domain == 2) continue;
    for (int obj = 40; obj <= 44; obj++) begin
      for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) begin
        core(opcode_e'(op), obj, (op == int'(OP_OBJ_POST)) ? 6 : 1, domain);
      end
      doorbell(1'b0, obj, 3, domain);
      doorbell(1'b0, obj, 32'hffff_ffff, domain);
      doorbell(1'b1, obj, 0, domain);
    end
  end
  settle();
  if (tally_err != errors_before) fail("a domain error was logged");
  if (tally_dom_err != 3 * 5 * 11)
    fail($sformatf("%0d domain errors, expected 165", tally_dom_err));
  if (tally_thresh != thresholds_before) fail("threshold crossed by another domain");
  if (tally_wake != 0) fail("waiter woken by another domain");
  expect_state("foreign credit", 40, MODE_CREDIT, 2, 1);
  expect_state("foreign flag", 41, MODE_FLAG, 0, 1);
  expect_state("foreign barrier", 42, MODE_BARRIER, 2, 1);
  expect_state("foreign ring", 43, MODE_RING, 1, 1);
  expect_state("foreign off", 44, MODE_OFF, 3);
  owner_reads(40, 44, 2);

  // The owner still gets its own outcomes, and a later foreign READ of the
  // changed object still fails
  core(OP_OBJ_POST, 40, 6, 2);
  core(OP_OBJ_SET, 41, 0, 2);
  core(OP_OBJ_ARRIVE, 42, 0, 2);
  doorbell(1'b0, 43, 2, 2);
  core(OP_OBJ_READ, 44, 0, 2);
  settle();
  core(OP_OBJ_READ, 40, 0, 0);
  doorbell(1'b1, 43, 0, 3);
  settle();
  expect_state("owner credit", 40, MODE_CREDIT, 3, 0);
  expect_state("owner barrier", 42, MODE_BARRIER, 0, 0);
  if (tally_wake != 4) fail($sformatf("%0d of 4 waiters woken by the owner", tally_wake));
endtask

// Parity error before domain, domain before an off object, and domain before
// the checks of the mode
task automatic test_domain_precedence();
  // The sweep left object 45 off in domain 0
  core(OP_OBJ_READ, 45, 0, 1);
  core(OP_OBJ_POST, 45, 1, 0);
  doorbell(1'b0, 45, 1, 3);
  doorbell(1'b1, 45, 0, 3);
  doorbell(1'b0, 45, 1, 0);
  doorbell(1'b1, 45, 0, 0);
  settle();
  if (tally_dom_err != 3) fail($sformatf("%0d domain errors on an off object", tally_dom_err));

  // An off object of domain 2 refuses other domains for their domain
  configure(45, MODE_OFF, 0, 0, 0, 0, 2);
  core(OP_OBJ_READ, 45, 0, 0);
  core(OP_OBJ_READ, 45, 0, 2);
  settle();

  // Post past the limit, take of 0, and an opcode the mode refuses
  configure(46, MODE_CREDIT, 4, 4, 0, 0, 1);
  core(OP_OBJ_POST, 46, 1, 2);
  core(OP_OBJ_TAKE, 46, 0, 2);
  core(OP_OBJ_TAKE, 46, 5, 3);
  core(OP_OBJ_SET, 46, 0, 2);
  doorbell(1'b0, 46, 1, 0);
  settle();
  core(OP_OBJ_POST, 46, 1, 1);
  core(OP_OBJ_TAKE, 46, 0, 1);
  core(OP_OBJ_SET, 46, 0, 1);
  doorbell(1'b0, 46, 1, 1);
  settle();
  expect_state("limits", 46, MODE_CREDIT, 4, 0);

  // A foreign core operation meets a parity error. It is logged as a parity
  // error with its source and tag, the object is turned off in its own
  // domain and its waiters are flushed.
  configure(47, MODE_CREDIT, 0, 8, 0, 0, 1);
  core(OP_OBJ_TAKE, 47, 2, 1);
  core(OP_OBJ_TAKE, 47, 3, 1);
  settle();
  inject_parity();
  core(OP_OBJ_READ, 47, 0, 1);
  settle();
  core(OP_OBJ_POST, 47, 1, 3);
  settle();
  expect_state("parity first", 47, MODE_OFF, 0, 0);
  expect_domain("parity first", 47, 1);
  core(OP_OBJ_READ, 47, 0, 3);
  core(OP_OBJ_READ, 47, 0, 1);
  settle();
  command_read(47);
  settle();
  if (tally_wake != 2) fail($sformatf("%0d of 2 waiters flushed", tally_wake));

  // A foreign doorbell read meets it
  configure(48, MODE_FLAG, 1, 0, 0, 0, 2);
  inject_parity();
  core(OP_OBJ_READ, 48, 0, 2);
  settle();
  doorbell(1'b1, 48, 0, 0);
  settle();
  doorbell(1'b0, 48, 1, 0);
  doorbell(1'b0, 48, 1, 2);
  settle();
  expect_domain("doorbell parity", 48, 2);

  // A command READ meets it, and loads the off state in the kept domain
  configure(49, MODE_BARRIER, 0, 3, 0, 0, 3);
  core(OP_OBJ_ARRIVE, 49, 0, 3);
  settle();
  inject_parity();
  core(OP_OBJ_READ, 49, 0, 3);
  settle();
  command_read(49);
  settle();
  expect_domain("command parity", 49, 3);
  if (last_cmd_state.domain != 2'd3) fail("command READ after a parity error lost the domain");
endtask

// OBJ_CMD WRITE that moves an object with waiters parked flushes them with
// ERROR and reports the move. A write in the same domain flushes them too
// but reports no move.
task automatic test_domain_move();
  configure(50, MODE_CREDIT, 0, 6, 0, 0, 1);
  configure(51, MODE_FLAG, 0, 0, 0, 0, 1);
  configure(52, MODE_BARRIER, 0, 4, 0, 0, 1);
  configure(53, MODE_RING, 0, 4, 0, 1, 1);
  for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 50, 1 + i % 2, 1);
  for (int i = 0; i < 2; i++) core(OP_OBJ_WAIT, 51, 0, 1);
  for (int i = 0; i < 2; i++) core(OP_OBJ_ARRIVE, 52, 0, 1);
  for (int i = 0; i < 2; i++) core(OP_OBJ_TAKE, 53, 1, 1);
  settle();

  @(negedge clk);
  wake_ready_pct = 0;
  command_write(50, MODE_CREDIT, 1, 6, 0, 0, 2);
  command_write(51, MODE_FLAG, 0, 0, 0, 0, 3);
  command_write(52, MODE_BARRIER, 0, 4, 0, 0, 1);
  command_write(53, MODE_RING, 0, 4, 0, 3, 0);
  command_read(50);
  cycles(60);
  wake_ready_pct = 30;
  settle();
  wake_ready_pct = 100;
  if (tally_wake != 9) fail($sformatf("%0d of 9 waiters answered", tally_wake));
  expect_domain("moved credit", 50, 2);
  expect_domain("moved flag", 51, 3);
  expect_domain("kept barrier", 52, 1);
  expect_domain("moved ring", 53, 0);

  // Only the new domain is served
  core(OP_OBJ_TAKE, 50, 1, 1);
  core(OP_OBJ_TAKE, 50, 1, 2);
  doorbell(1'b0, 51, 1, 1);
  doorbell(1'b0, 51, 1, 3);
  core(OP_OBJ_ARRIVE, 52, 0, 1);
  core(OP_OBJ_POST, 53, 2, 1);
  core(OP_OBJ_POST, 53, 2, 0);
  settle();
  expect_state("new domain", 50, MODE_CREDIT, 0, 0);
  expect_state("new domain", 53, MODE_RING, 2, 0);

  // Moves without waiters, and back
  for (int i = 0; i < 8; i++) begin
    command_write(54, MODE_CREDIT, 0, 4, 0, 0, i % 4);
    command_read(54);
  end
  settle();
endtask

// OBJ_CMD READ loads the domain, and a READ written back keeps it
task automatic test_domain_commands();
  for (int i = 0; i < 16; i++) command_read(i);
  settle();
  for (int i = 0; i < 16; i++) begin
    obj_cmd_t c;
    c        = random_config(i);
    c.domain = domain_t'(i % 4);
    cmd_q.push_back('{PORT_CMD, '0, '0, c});
    command_read(i);
  end
  settle();

  // Read back and written back, a ring keeps its position and domain
  configure(20, MODE_RING, 0, 5, 2, 3, 2);
  core(OP_OBJ_POST, 20, 4, 2);
  core(OP_OBJ_TAKE, 20, 1, 2);
  settle();
  command_read(20);
  settle();
  begin
    obj_state_t s;
    s = state_of(20);
    command_write(20, s.mode, s.count, s.limit, s.threshold, int'(s.head), int'(s.domain));
  end
  command_read(20);
  settle();
  expect_domain("written back", 20, 2);
  core(OP_OBJ_TAKE, 20, 3, 2);
  settle();
  expect_state("written back", 20, MODE_RING, 0, 0);

  // The sweep after reset puts every object in domain 0
  apply_reset(2);
  wait_sweep(3 * BuiltObjects + 16);
  for (int i = 0; i < 24; i++) command_read(i);
  core(OP_OBJ_READ, 20, 0, 2);
  settle();
endtask

// A park of a domain at its pool cap is answered RETRY while the pool has
// free entries, and has no effect. Caps of 0 and above the pool size, a cap
// lowered below use, and the kept completer of a combined barrier, which
// takes no entry and no charge.
task automatic test_domain_pool_cap();
  int retries;
  set_pool_cap(1, 3);
  set_pool_cap(2, 0);
  set_pool_cap(3, 100);
  configure(20, MODE_CREDIT, 0, 100, 0, 0, 1);
  configure(21, MODE_FLAG, 0, 0, 0, 0, 1);
  configure(22, MODE_BARRIER, 0, 5, 0, 0, 1);
  configure(23, MODE_CREDIT, 0, 100, 0, 0, 2);
  configure(24, MODE_CREDIT, 0, 100, 0, 0, 3);
  configure(25, MODE_BARRIER, 0, 3, 0, 0, 2);
  for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 20, 1, 1);
  settle();

  core(OP_OBJ_TAKE, 20, 1, 1);
  core(OP_OBJ_WAIT, 21, 0, 1);
  core(OP_OBJ_ARRIVE, 22, 0, 1);
  core(OP_OBJ_TRY_TAKE, 20, 1, 1);
  core(OP_OBJ_TAKE, 23, 1, 2);
  core(OP_OBJ_ARRIVE, 25, 0, 2);
  doorbell(1'b0, 25, 0, 2);
  settle();
  expect_state("arrival refused", 22, MODE_BARRIER, 0, 0);
  expect_state("doorbell counted", 25, MODE_BARRIER, 1, 0);
  if (tally_status[ST_RETRY] != 5) fail($sformatf("%0d RETRY at the caps", tally_status[ST_RETRY]));

  // Domain 3 takes every entry left, and then the pool is full
  for (int i = 0; i < int'(PoolSize) - 3; i++) core(OP_OBJ_TAKE, 24, 1, 3);
  settle();
  if (pool_used() != int'(PoolSize)) fail($sformatf("model holds %0d entries", pool_used()));
  core(OP_OBJ_TAKE, 24, 1, 3);
  settle();
  if (tally_status[ST_RETRY] != 6) fail("domain 3 parked past the pool");
  core(OP_OBJ_POST, 24, PoolSize - 3, 3);
  settle();

  // A cap lowered below use takes nothing back
  set_pool_cap(1, 1);
  core(OP_OBJ_POST, 20, 1, 1);
  settle();
  core(OP_OBJ_WAIT, 21, 0, 1);
  settle();
  core(OP_OBJ_POST, 20, 2, 1);
  settle();
  core(OP_OBJ_WAIT, 21, 0, 1);
  core(OP_OBJ_WAIT, 21, 0, 1);
  settle();
  if (tally_status[ST_RETRY] != 8) fail("cap lowered below use");

  // The completing arrival of a combined barrier is kept at the cap
  set_pool_cap(1, 2);
  combine(3, 1'b1);
  configure(3, MODE_BARRIER, 0, 2, 0, 0, 1);
  core(OP_OBJ_ARRIVE, 3, 0, 1);
  settle();
  core(OP_OBJ_ARRIVE, 3, 0, 1);
  settle();
  if (!m_kept[3].valid) fail("model kept no completer at the cap");
  retries = tally_status[ST_RETRY];
  core(OP_OBJ_TAKE, 20, 1, 1);
  settle();
  if (tally_status[ST_RETRY] != retries + 1) fail("domain 1 parked past its cap");
  link_release(3);
  core(OP_OBJ_SET, 21, 0, 1);
  settle();
  combine(3, 1'b0);
  for (int d = 0; d < int'(NumDomains); d++) set_pool_cap(d, PoolCapReset);
endtask

// DR-23: a flushed list drains behind a held wake channel. Its entries
// count for their domain until each wake leaves the pool, so the same
// domain parks again only up to its cap, and another domain parks up to its
// own cap meanwhile.
task automatic test_domain_pool_drain();
  set_pool_cap(0, 0);
  set_pool_cap(1, 40);
  set_pool_cap(2, 24);
  set_pool_cap(3, 0);
  configure(30, MODE_CREDIT, 0, 100, 0, 0, 1);
  configure(31, MODE_CREDIT, 0, 100, 0, 0, 2);
  configure(32, MODE_CREDIT, 0, 100, 0, 0, 1);
  for (int i = 0; i < 30; i++) core(OP_OBJ_TAKE, 30, 1, 1);
  settle();

  // One flushed wake waits at the port, the other 29 in the pool
  @(negedge clk);
  wake_ready_pct = 0;
  command_write(30, MODE_CREDIT, 0, 100, 0, 0, 1);
  while (cmd_q.size() != 0 || cmd_open.size() != 0) cycles(1);
  for (int i = 0; i < 12; i++) core(OP_OBJ_TAKE, 32, 1, 1);
  for (int i = 0; i < 24; i++) core(OP_OBJ_TAKE, 31, 1, 2);
  while (core_q.size() != 0 || core_valid) cycles(1);
  cycles(10);
  check_pool_use();
  if (tally_status[ST_RETRY] != 1)
    fail($sformatf("%0d RETRY while draining", tally_status[ST_RETRY]));
  if (m_list[32].size() != 11 || m_list[31].size() != 24) fail("model parked other counts");
  @(negedge clk);
  wake_ready_pct = 100;
  settle();

  // Drained, domain 1 parks again up to its cap, and domain 2 is at its own
  for (int i = 0; i < 30; i++) core(OP_OBJ_TAKE, 32, 1, 1);
  core(OP_OBJ_TAKE, 31, 1, 2);
  settle();
  if (tally_status[ST_RETRY] != 3) fail($sformatf("%0d RETRY, expected 3", tally_status[ST_RETRY]));
  core(OP_OBJ_POST, 31, 24, 2);
  core(OP_OBJ_POST, 32, 40, 1);
  settle();
  for (int d = 0; d < int'(NumDomains); d++) set_pool_cap(d, PoolCapReset);
endtask

// Crossings report the domain of the record
task automatic test_domain_thresholds();
  configure(60, MODE_CREDIT, 0, 20, 5, 0, 1);
  core(OP_OBJ_POST, 60, 6, 1);
  core(OP_OBJ_POST, 60, 6, 0);
  settle();
  configure(61, MODE_FLAG, 0, 0, 1, 0, 2);
  core(OP_OBJ_SET, 61, 0, 2);
  core(OP_OBJ_CLEAR, 61, 0, 2);
  doorbell(1'b0, 61, 1, 2);
  doorbell(1'b0, 61, 0, 1);
  settle();
  configure(62, MODE_BARRIER, 0, 3, 2, 0, 3);
  for (int i = 0; i < 3; i++) doorbell(1'b0, 62, 0, 3);
  settle();
  configure(63, MODE_RING, 0, 8, 3, 0, 2);
  core(OP_OBJ_POST, 63, 4, 2);
  settle();

  // Moved, the object crosses in its new domain
  configure(60, MODE_CREDIT, 0, 20, 5, 0, 3);
  doorbell(1'b0, 60, 5, 3);
  settle();
  if (tally_thresh != 6) fail($sformatf("%0d threshold pulses, expected 6", tally_thresh));
endtask

// DR-22: a victim's core operations and commands under a flood of doorbell
// reads and posts from another domain, on its own objects and on the
// victim's
task automatic measure_flood(int samples, output int worst_core, output int worst_cmd);
  fork
    measure_core_latency(34, samples, worst_core);
    measure_cmd_latency(36, samples, worst_cmd);
  join
endtask

task automatic test_domain_flood();
  int idle_core;
  int idle_cmd;
  int busy_core;
  int busy_cmd;
  int both_core;
  int both_cmd;
  configure(34, MODE_CREDIT, 7, 9, 0, 0, 0);
  configure(35, MODE_CREDIT, 0, 9, 0, 0, 0);
  configure(36, MODE_FLAG, 1, 0, 0, 0, 0);
  for (int i = 0; i < 3; i++) configure(30 + i, MODE_CREDIT, 0, 32'hffff_ffff, 0, 0, 1);
  set_flow(100, 100, 0, 0, 0);

  measure_core_latency(34, 20, idle_core);
  measure_cmd_latency(36, 20, idle_cmd);

  for (int i = 0; i < 3000; i++) begin
    int obj;
    obj = (i % 8 >= 6) ? 35 : 30 + i % 3;
    doorbell(i % 2 == 0, obj, 1, 1);
  end
  cycles(10);
  measure_core_latency(34, 40, busy_core);
  measure_cmd_latency(36, 40, busy_cmd);
  measure_flood(40, both_core, both_cmd);
  dbl_q.delete();
  settle();
  expect_state("victim", 35, MODE_CREDIT, 0, 0);

  $display("idle latency: core %0d, command %0d cycles", idle_core, idle_cmd);
  $display("METRIC sobj_core_wait_flood %0d cycles target <= 9 %s", busy_core - idle_core,
           (busy_core - idle_core <= 9) ? "PASS" : "FAIL");
  $display("METRIC sobj_cmd_wait_flood %0d cycles target <= 9 %s", busy_cmd - idle_cmd,
           (busy_cmd - idle_cmd <= 9) ? "PASS" : "FAIL");
  $display("METRIC sobj_core_wait_flood_and_cmd %0d cycles target <= 19 %s", both_core - idle_core,
           (both_core - idle_core <= 19) ? "PASS" : "FAIL");
  $display("METRIC sobj_cmd_wait_flood_and_core %0d cycles target <= 19 %s", both_cmd - idle_cmd,
           (both_cmd - idle_cmd <= 19) ? "PASS" : "FAIL");
endtask

// Random traffic in four domains, with operations of other domains, moves
// and pool caps that sum to the pool
task automatic test_domain_random();
  random_domains = 1'b1;
  foreign_pct    = 15;
  set_pool_cap(0, 24);
  set_pool_cap(1, 16);
  set_pool_cap(2, 16);
  set_pool_cap(3, 8);
  for (int round = 0; round < 4; round++) begin
    random_objects = (round == 0) ? 4 : $urandom_range(24, 6);
    random_rings   = round % 2 == 1;
    configure_random_objects();
    set_flow($urandom_range(100, 20), $urandom_range(100, 10), $urandom_range(60), $urandom_range(60
             ), $urandom_range(50));
    cmd_pct = $urandom_range(8, 1);
    run_random(6000);
    set_flow(100, 100, 0, 0);
    settle();
    flush_random_objects();
  end
  if (tally_dom_err == 0) fail("no domain error in random traffic");
  random_domains = 1'b0;
endtask
