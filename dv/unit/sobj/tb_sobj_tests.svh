// Tests of the asu_sobj unit testbench

// Every operation in each mode. The model gives every expected response,
// wake, log entry and threshold pulse, and a few states are checked here to
// keep the model honest.

task automatic test_credit();
  configure(1, MODE_CREDIT, 0, 8);
  core(OP_OBJ_POST, 1, 3);
  core(OP_OBJ_TRY_TAKE, 1, 2);
  core(OP_OBJ_TRY_TAKE, 1, 2);
  core(OP_OBJ_TAKE, 1, 1);
  core(OP_OBJ_TRY_TAKE, 1, 0);
  core(OP_OBJ_POST, 1, 0);
  core(OP_OBJ_READ, 1);
  settle();
  expect_state("credit ops", 1, MODE_CREDIT, 0, 0);

  // Takes park in order and a post lets the head go while it fits
  core(OP_OBJ_TAKE, 1, 3);
  core(OP_OBJ_TAKE, 1, 1);
  core(OP_OBJ_TRY_TAKE, 1, 0);
  core(OP_OBJ_READ, 1);
  core(OP_OBJ_POST, 1, 2);
  core(OP_OBJ_POST, 1, 5);
  core(OP_OBJ_READ, 1);
  settle();
  expect_state("credit wakes", 1, MODE_CREDIT, 3, 0);

  // Limit and amount errors leave the object as it was
  core(OP_OBJ_POST, 1, 6);
  core(OP_OBJ_POST, 1, 32'hffff_fffe);
  core(OP_OBJ_TAKE, 1, 0);
  core(OP_OBJ_TAKE, 1, 9);
  core(OP_OBJ_TAKE, 1, 32'hffff_ffff);
  core(OP_OBJ_TRY_TAKE, 1, 9);
  core(OP_OBJ_POST, 1, 5);
  core(OP_OBJ_TAKE, 1, 8);
  core(OP_OBJ_READ, 1);
  for (int op = int'(OP_OBJ_SET); op <= int'(OP_OBJ_ARRIVE); op++) core(opcode_e'(op), 1, 1);
  settle();
  expect_state("credit errors", 1, MODE_CREDIT, 0, 0);

  // Full 32-bit range
  configure(2, MODE_CREDIT, 32'hffff_fff0, 32'hffff_ffff);
  core(OP_OBJ_POST, 2, 32'hf);
  core(OP_OBJ_POST, 2, 1);
  core(OP_OBJ_TRY_TAKE, 2, 32'hffff_ffff);
  core(OP_OBJ_READ, 2);
  settle();
  expect_state("credit range", 2, MODE_CREDIT, 0, 0);
endtask

task automatic test_flag();
  configure(3, MODE_FLAG, 0, 0);
  for (int i = 0; i < 3; i++) core(OP_OBJ_WAIT, 3);
  core(OP_OBJ_READ, 3);
  core(OP_OBJ_CLEAR, 3);
  core(OP_OBJ_SET, 3);
  core(OP_OBJ_SET, 3);
  core(OP_OBJ_WAIT, 3);
  core(OP_OBJ_READ, 3);
  core(OP_OBJ_CLEAR, 3);
  core(OP_OBJ_CLEAR, 3);
  core(OP_OBJ_WAIT, 3);
  for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_TRY_TAKE); op++) core(opcode_e'(op), 3, 1);
  core(OP_OBJ_ARRIVE, 3);
  settle();
  expect_state("flag ops", 3, MODE_FLAG, 0, 1);

  // Doorbell set and clear, bit 0 of the data decides
  doorbell(1'b0, 3, 32'h2);
  doorbell(1'b0, 3, 32'h3);
  doorbell(1'b0, 3, 32'h1);
  doorbell(1'b0, 3, 32'h0);
  doorbell(1'b1, 3);
  settle();
  expect_state("flag doorbells", 3, MODE_FLAG, 0, 0);
endtask

task automatic test_barrier();
  configure(4, MODE_BARRIER, 0, 3);
  core(OP_OBJ_ARRIVE, 4);
  core(OP_OBJ_ARRIVE, 4);
  core(OP_OBJ_READ, 4);
  core(OP_OBJ_ARRIVE, 4);
  core(OP_OBJ_READ, 4);
  for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_WAIT); op++) core(opcode_e'(op), 4, 1);
  settle();
  expect_state("barrier release", 4, MODE_BARRIER, 0, 0);
  if (m_obj[4].generation != 1'b1) fail("model generation after one release");

  // Doorbell arrivals never park
  doorbell(1'b0, 4, 32'h5);
  settle();
  core(OP_OBJ_ARRIVE, 4);
  settle();
  doorbell(1'b0, 4);
  doorbell(1'b0, 4);
  doorbell(1'b1, 4);
  settle();
  expect_state("barrier doorbells", 4, MODE_BARRIER, 1, 0);

  // A fast core reaches the next generation while the last one is still
  // being woken, and parks in the new one
  configure(5, MODE_BARRIER, 0, 4);
  @(negedge clk);
  wake_ready_pct = 0;
  for (int i = 0; i < 4; i++) core(OP_OBJ_ARRIVE, 5);
  for (int i = 0; i < 3; i++) core(OP_OBJ_ARRIVE, 5);
  core(OP_OBJ_READ, 5);
  cycles(40);
  wake_ready_pct = 100;
  settle();
  expect_state("fast core", 5, MODE_BARRIER, 3, 3);
  core(OP_OBJ_ARRIVE, 5);
  settle();
  expect_state("second release", 5, MODE_BARRIER, 0, 0);

  // Limit 1 releases every arrival
  configure(6, MODE_BARRIER, 0, 1);
  for (int i = 0; i < 5; i++) core(OP_OBJ_ARRIVE, 6);
  settle();
  doorbell(1'b0, 6);
  doorbell(1'b1, 6);
  settle();
endtask

// Off objects, modes and failing doorbell beats
task automatic test_errors();
  for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) core(opcode_e'(op), 7, 1);
  settle();
  doorbell(1'b0, 7, 1);
  doorbell(1'b1, 7);
  settle();
  command_read(7);
  settle();

  for (int mode = int'(MODE_CREDIT); mode <= int'(MODE_BARRIER); mode++) begin
    configure(8, obj_mode_e'(mode), 0, 2);
    for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) begin
      core(opcode_e'(op), 8, (op == int'(OP_OBJ_POST)) ? 3 : 1);
    end
    settle();
    doorbell(1'b0, 8, 3);
    doorbell(1'b1, 8);
    settle();
    configure(8, MODE_OFF, 5, 6, 7);
    core(OP_OBJ_READ, 8);
    doorbell(1'b1, 8);
    settle();
  end

  // Post past the limit, from either port, fails without a change
  configure(9, MODE_CREDIT, 4, 4);
  core(OP_OBJ_POST, 9, 1);
  settle();
  doorbell(1'b0, 9, 1);
  doorbell(1'b0, 9, 32'hffff_ffff);
  doorbell(1'b0, 9, 0);
  settle();
  expect_state("post past limit", 9, MODE_CREDIT, 4, 0);
endtask

// Doorbell beats at full rate over several objects
task automatic test_doorbell();
  configure(10, MODE_CREDIT, 0, 20);
  configure(11, MODE_FLAG, 0, 0);
  configure(12, MODE_BARRIER, 0, 3);
  for (int i = 0; i < 4; i++) core(OP_OBJ_TAKE, 10, 2);
  for (int i = 0; i < 2; i++) core(OP_OBJ_WAIT, 11);
  core(OP_OBJ_ARRIVE, 12);
  settle();
  set_flow(100, 100, 0, 0);
  for (int i = 0; i < 40; i++) begin
    int obj;
    obj = 10 + i % 4;
    case (obj)
      10: doorbell(i % 8 == 0, 10, 1);
      11: doorbell(1'b0, 11, 32'(i % 3 == 0));
      12: doorbell(i % 5 == 0, 12);
      default: doorbell(1'b0, 13, 1);
    endcase
  end
  settle();
  set_flow(40, 40, 30, 30);
  for (int i = 0; i < 100; i++)
    doorbell($urandom_range(3) == 0, $urandom_range(13, 10), $urandom_range(2));
  settle();
  set_flow(100, 100, 0, 0);
endtask

// OBJ_CMD READ and WRITE
task automatic test_commands();
  for (int i = 0; i < BuiltObjects; i += 7) command_read(i);
  command_read(BuiltObjects - 1);
  settle();
  for (int i = 0; i < 16; i++) begin
    obj_cmd_t c;
    c = random_config(i);
    cmd_q.push_back('{PORT_CMD, '0, '0, c});
    command_read(i);
  end
  settle();
  configure(14, MODE_CREDIT, 1, 4);
  core(OP_OBJ_TAKE, 14, 2);
  core(OP_OBJ_TAKE, 14, 1);
  settle();
  command_read(14);
  settle();
  core(OP_OBJ_POST, 14, 3);
  settle();
  command_read(14);
  settle();

  // Commands under core traffic on other objects
  random_objects = 12;
  random_core    = 1'b1;
  set_flow(70, 70, 20, 0, 0);
  for (int i = 0; i < 40; i++) begin
    command_read(12 + i % 4);
    if (i % 5 == 0) cmd_q.push_back('{PORT_CMD, '0, '0, random_config(12 + i % 4)});
  end
  while (cmd_q.size() != 0) cycles(1);
  random_core = 1'b0;
  settle();
  set_flow(100, 100, 0, 0);
endtask

// 64 parked, the 65th gets RETRY
task automatic test_pool_full();
  configure(20, MODE_CREDIT, 0, 100);
  configure(21, MODE_FLAG, 0, 0);
  configure(22, MODE_BARRIER, 0, 5);
  for (int i = 0; i < int'(PoolSize); i++) core(OP_OBJ_TAKE, 20, 1);
  settle();
  if (m_list[20].size() != int'(PoolSize)) fail("model did not park 64 takes");
  core(OP_OBJ_TAKE, 20, 1);
  core(OP_OBJ_WAIT, 21);
  core(OP_OBJ_ARRIVE, 22);
  core(OP_OBJ_READ, 22);
  core(OP_OBJ_TRY_TAKE, 20, 1);
  settle();
  expect_state("arrival refused", 22, MODE_BARRIER, 0, 0);
  if (tally_status[ST_RETRY] != 3)
    fail($sformatf("%0d RETRY with the pool full", tally_status[ST_RETRY]));

  // One credit frees one entry, and the next waiter parks again
  core(OP_OBJ_POST, 20, 1);
  settle();
  core(OP_OBJ_WAIT, 21);
  core(OP_OBJ_TAKE, 20, 1);
  settle();
  if (tally_status[ST_RETRY] != 4) fail("second waiter after one wake");

  // A flush of the whole list empties the pool
  command_write(20, MODE_CREDIT, 0, 1);
  settle();
  for (int i = 0; i < 10; i++) core(OP_OBJ_ARRIVE, 22);
  settle();
endtask

// DR-4: one credit wakes one take
task automatic test_single_pop();
  configure(23, MODE_CREDIT, 0, 4);
  core(OP_OBJ_TAKE, 23, 1);
  core(OP_OBJ_TAKE, 23, 1);
  settle();
  core(OP_OBJ_POST, 23, 1);
  settle();
  expect_state("single pop", 23, MODE_CREDIT, 0, 1);
  if (tally_wake != 1) fail($sformatf("%0d wakes for one credit", tally_wake));
  core(OP_OBJ_READ, 23);
  core(OP_OBJ_TRY_TAKE, 23, 0);
  settle();
  doorbell(1'b0, 23, 1);
  settle();
  expect_state("second pop", 23, MODE_CREDIT, 0, 0);
  if (tally_wake != 2) fail($sformatf("%0d wakes for two credits", tally_wake));
  core(OP_OBJ_POST, 23, 2);
  core(OP_OBJ_READ, 23);
  settle();
endtask

// DR-8: takes that could never be served
task automatic test_take_amount();
  configure(24, MODE_CREDIT, 0, 5);
  core(OP_OBJ_TAKE, 24, 0);
  core(OP_OBJ_TAKE, 24, 6);
  core(OP_OBJ_TAKE, 24, 32'h8000_0000);
  core(OP_OBJ_TAKE, 24, 5);
  core(OP_OBJ_READ, 24);
  core(OP_OBJ_POST, 24, 5);
  settle();
  expect_state("take amounts", 24, MODE_CREDIT, 0, 0);
endtask

// R-13: the sweep after reset clears records that survive it
task automatic test_reset_sweep();
  // Records came up random, so every object must read off now
  for (int i = 0; i < BuiltObjects; i++) command_read(i);
  settle();

  configure(25, MODE_CREDIT, 0, 4);
  configure(26, MODE_FLAG, 1, 0);
  core(OP_OBJ_TAKE, 25, 2);
  core(OP_OBJ_TAKE, 25, 1);
  settle();

  // Requests from the first cycle after reset wait for the sweep
  apply_reset(2);
  core(OP_OBJ_READ, 25);
  doorbell(1'b0, 26, 1);
  command_read(27);
  wait_sweep(3 * BuiltObjects + 16);
  settle();

  // The old object is off, a new waiter elsewhere stays parked
  configure(27, MODE_CREDIT, 0, 4);
  core(OP_OBJ_TAKE, 27, 1);
  settle();
  doorbell(1'b0, 25, 2);
  core(OP_OBJ_POST, 26, 1);
  settle();
  expect_state("after the sweep", 27, MODE_CREDIT, 0, 1);
  for (int i = 0; i < BuiltObjects; i++) command_read(i);
  settle();
  if (tally_wake != 0) fail("wake after reset");
endtask

// R-14: doorbells at full rate cannot hold off a waiting core operation or command
task automatic measure_core_latency(int obj, int samples, output int worst);
  worst_rsp_latency = 0;
  for (int i = 0; i < samples; i++) begin
    core(OP_OBJ_READ, obj);
    while (core_q.size() != 0 || core_valid || exp_rsp.size() != 0) cycles(1);
    cycles($urandom_range(3));
  end
  worst = worst_rsp_latency;
endtask

task automatic measure_cmd_latency(int obj, int samples, output int worst);
  longint start;
  worst = 0;
  for (int i = 0; i < samples; i++) begin
    command_read(obj);
    while (!cmd_valid) cycles(1);
    start = cycle;
    while (cmd_open.size() != 0) cycles(1);
    if (int'(cycle - start) > worst) worst = int'(cycle - start);
    cycles($urandom_range(3));
  end
endtask

task automatic flood_doorbells(int beats);
  for (int i = 0; i < beats; i++) doorbell(1'b0, 30 + i % 4, 1);
endtask

task automatic test_doorbell_starvation();
  int idle_core;
  int idle_cmd;
  int busy_core;
  int busy_cmd;
  int busy_both;
  for (int i = 0; i < 4; i++) configure(30 + i, MODE_CREDIT, 3, 3);
  configure(34, MODE_CREDIT, 7, 9);
  configure(35, MODE_FLAG, 1, 0);
  set_flow(100, 100, 0, 0, 0);

  measure_core_latency(34, 20, idle_core);
  measure_cmd_latency(35, 20, idle_cmd);

  // Doorbells alone against one core operation at a time
  flood_doorbells(2000);
  cycles(10);
  measure_core_latency(34, 40, busy_core);
  dbl_q.delete();
  settle();

  // Against one command at a time
  flood_doorbells(2000);
  cycles(10);
  measure_cmd_latency(35, 40, busy_cmd);
  dbl_q.delete();
  settle();

  // Core operations and commands both wait
  flood_doorbells(4000);
  cycles(10);
  fork
    measure_core_latency(34, 40, busy_both);
    measure_cmd_latency(35, 40, busy_cmd);
  join
  dbl_q.delete();
  settle();

  // Each operation takes two cycles of the RAM port. A lone waiter lets at
  // most four doorbells pass, and with both waiting the other side's
  // operation and four more doorbells can come first.
  $display("idle latency: core %0d, command %0d cycles", idle_core, idle_cmd);
  $display("METRIC sobj_core_wait_doorbells %0d cycles target <= 10 %s", busy_core - idle_core,
           (busy_core - idle_core <= 10) ? "PASS" : "FAIL");
  $display("METRIC sobj_core_wait_doorbells_and_cmd %0d cycles target <= 20 %s",
           busy_both - idle_core, (busy_both - idle_core <= 20) ? "PASS" : "FAIL");
  $display("METRIC sobj_cmd_wait_doorbells_and_core %0d cycles target <= 20 %s",
           busy_cmd - idle_cmd, (busy_cmd - idle_cmd <= 20) ? "PASS" : "FAIL");
endtask

// R-15: a post and its continuation passes are one operation
task automatic two_parked_takes(int obj);
  configure(obj, MODE_CREDIT, 0, 2);
  core(OP_OBJ_TAKE, obj, 1);
  core(OP_OBJ_TAKE, obj, 1);
  settle();
endtask

task automatic test_post_continuation();
  set_flow(100, 100, 0, 0);

  two_parked_takes(40);
  doorbell(1'b0, 40, 2);
  doorbell(1'b0, 40, 2);
  settle();
  expect_state("doorbell posts", 40, MODE_CREDIT, 2, 0);

  two_parked_takes(41);
  core(OP_OBJ_POST, 41, 2);
  core(OP_OBJ_POST, 41, 2);
  settle();
  expect_state("core posts", 41, MODE_CREDIT, 2, 0);

  two_parked_takes(42);
  core(OP_OBJ_POST, 42, 2);
  core(OP_OBJ_TRY_TAKE, 42, 1);
  core(OP_OBJ_READ, 42);
  settle();
  expect_state("post and try-take", 42, MODE_CREDIT, 0, 0);

  two_parked_takes(43);
  doorbell(1'b0, 43, 2);
  doorbell(1'b1, 43);
  doorbell(1'b0, 43, 1);
  settle();
  expect_state("post and doorbell read", 43, MODE_CREDIT, 1, 0);

  // Longer chains, with the wake path stalled so the walker backs up
  configure(44, MODE_CREDIT, 0, 8);
  for (int i = 0; i < 8; i++) core(OP_OBJ_TAKE, 44, 1);
  settle();
  @(negedge clk);
  wake_ready_pct = 20;
  for (int i = 0; i < 4; i++) core(OP_OBJ_POST, 44, 2);
  for (int i = 0; i < 4; i++) core(OP_OBJ_POST, 44, 2);
  core(OP_OBJ_READ, 44);
  settle();
  expect_state("chained posts", 44, MODE_CREDIT, 8, 0);
  wake_ready_pct = 100;
endtask

// R-16: a new take never passes a parked one
task automatic test_fifo_no_pass();
  configure(45, MODE_CREDIT, 2, 8);
  core(OP_OBJ_TAKE, 45, 4);
  for (int i = 0; i < 3; i++) begin
    core(OP_OBJ_TAKE, 45, 1);
    core(OP_OBJ_TRY_TAKE, 45, 1);
  end
  core(OP_OBJ_POST, 45, 1);
  core(OP_OBJ_TRY_TAKE, 45, 1);
  core(OP_OBJ_POST, 45, 1);
  core(OP_OBJ_READ, 45);
  core(OP_OBJ_POST, 45, 3);
  core(OP_OBJ_READ, 45);
  settle();
  expect_state("fifo", 45, MODE_CREDIT, 0, 0);
  if (tally_status[ST_FAIL] != 4)
    fail($sformatf("%0d try-takes failed, expected 4", tally_status[ST_FAIL]));
endtask

// Reconfiguration answers every parked waiter with ERROR
task automatic test_reconfigure_parked();
  configure(50, MODE_CREDIT, 0, 6);
  configure(51, MODE_FLAG, 0, 0);
  configure(52, MODE_BARRIER, 0, 4);
  for (int i = 0; i < 5; i++) core(OP_OBJ_TAKE, 50, 1 + i % 2);
  for (int i = 0; i < 3; i++) core(OP_OBJ_WAIT, 51);
  for (int i = 0; i < 2; i++) core(OP_OBJ_ARRIVE, 52);
  settle();
  @(negedge clk);
  wake_ready_pct = 0;
  command_write(50, MODE_CREDIT, 1, 3, 2);
  command_write(51, MODE_BARRIER, 0, 2);
  command_write(52, MODE_FLAG, 0, 0);
  command_read(50);
  cycles(60);
  wake_ready_pct = 30;
  settle();
  wake_ready_pct = 100;
  if (tally_wake != 10) fail($sformatf("%0d of 10 waiters answered", tally_wake));

  // The new configurations work, and a second write finds no waiter
  core(OP_OBJ_TAKE, 50, 2);
  core(OP_OBJ_ARRIVE, 51);
  core(OP_OBJ_WAIT, 52);
  core(OP_OBJ_READ, 50);
  settle();
  command_write(50, MODE_OFF, 0, 0);
  command_write(51, MODE_OFF, 0, 0);
  command_write(52, MODE_OFF, 0, 0);
  settle();
  command_write(52, MODE_FLAG, 0, 0);
  settle();
endtask

// Uncorrectable errors, injected at the register's reset value on the next
// record written
task automatic inject_parity();
  @(negedge clk);
  arm_injection(ResetInject);
endtask

function automatic void arm_injection(ecc_inject_t fields);
  inject_fields = fields;
  inject_armed  = 1'b1;
  inject_due    = 1'b1;
endfunction

task automatic test_parity_parked();
  // Core operation meets the bad record, with waiters parked
  configure(53, MODE_CREDIT, 0, 8);
  core(OP_OBJ_TAKE, 53, 2);
  core(OP_OBJ_TAKE, 53, 3);
  settle();
  inject_parity();
  core(OP_OBJ_POST, 53, 1);
  settle();
  if (inject_armed) fail("injection still armed after the write");
  core(OP_OBJ_READ, 53);
  settle();
  command_read(53);
  core(OP_OBJ_READ, 53);
  settle();
  if (tally_wake != 2) fail($sformatf("%0d of 2 waiters flushed by the parity error", tally_wake));

  // Doorbell beat meets it
  configure(54, MODE_FLAG, 0, 0);
  core(OP_OBJ_WAIT, 54);
  settle();
  inject_parity();
  command_write(54, MODE_FLAG, 0, 0);
  settle();
  doorbell(1'b0, 54, 1);
  settle();
  doorbell(1'b1, 54);
  settle();

  // A command READ meets it
  configure(55, MODE_BARRIER, 0, 3);
  core(OP_OBJ_ARRIVE, 55);
  settle();
  inject_parity();
  command_write(55, MODE_BARRIER, 1, 3);
  settle();
  command_read(55);
  settle();

  // A WRITE replaces a bad record without an error
  configure(56, MODE_CREDIT, 0, 4);
  inject_parity();
  core(OP_OBJ_POST, 56, 1);
  settle();
  command_write(56, MODE_CREDIT, 2, 4);
  settle();
  core(OP_OBJ_TRY_TAKE, 56, 2);
  settle();
  expect_state("rewritten record", 56, MODE_CREDIT, 0, 0);

  // Reads and refused operations write their record back too
  configure(57, MODE_FLAG, 1, 0);
  inject_parity();
  core(OP_OBJ_READ, 57);
  settle();
  core(OP_OBJ_READ, 57);
  settle();
  configure(57, MODE_FLAG, 1, 0);
  inject_parity();
  core(OP_OBJ_POST, 57, 1);
  settle();
  doorbell(1'b1, 57);
  settle();
  configure(57, MODE_CREDIT, 1, 3);
  inject_parity();
  doorbell(1'b1, 57);
  settle();
  command_read(57);
  settle();
  if (m_obj[57].mode != MODE_OFF) fail("model of object 57 not off after three parity errors");
endtask

// Threshold crossings from posts, sets and arrivals of either port
task automatic test_thresholds();
  configure(60, MODE_CREDIT, 0, 20, 5);
  core(OP_OBJ_POST, 60, 3);
  core(OP_OBJ_POST, 60, 2);
  core(OP_OBJ_POST, 60, 1);
  core(OP_OBJ_TRY_TAKE, 60, 4);
  core(OP_OBJ_POST, 60, 4);
  core(OP_OBJ_TRY_TAKE, 60, 6);
  settle();
  doorbell(1'b0, 60, 5);
  doorbell(1'b0, 60, 0);
  settle();
  if (tally_thresh != 3) fail($sformatf("%0d credit threshold pulses, expected 3", tally_thresh));

  // The increase counts before the takes it frees
  configure(61, MODE_CREDIT, 0, 8, 3);
  core(OP_OBJ_TAKE, 61, 2);
  settle();
  core(OP_OBJ_POST, 61, 4);
  settle();
  if (tally_thresh != 4) fail("threshold of a post that frees a take");

  // Flag and barrier, and a threshold of 0
  configure(62, MODE_FLAG, 0, 0, 1);
  core(OP_OBJ_SET, 62);
  core(OP_OBJ_SET, 62);
  core(OP_OBJ_CLEAR, 62);
  settle();
  doorbell(1'b0, 62, 1);
  settle();
  configure(63, MODE_BARRIER, 0, 3, 2);
  doorbell(1'b0, 63);
  doorbell(1'b0, 63);
  doorbell(1'b0, 63);
  settle();
  core(OP_OBJ_ARRIVE, 63);
  core(OP_OBJ_ARRIVE, 63);
  core(OP_OBJ_ARRIVE, 63);
  settle();
  configure(50, MODE_CREDIT, 0, 9, 0);
  core(OP_OBJ_POST, 50, 9);
  settle();
  if (tally_thresh != 8) fail($sformatf("%0d threshold pulses, expected 8", tally_thresh));
endtask

// Accepted post to the first waiter's wake with the unit otherwise idle
task automatic wake_after(bit from_doorbell, int obj, output int latency);
  longint start;
  configure(obj, MODE_CREDIT, 0, 4);
  core(OP_OBJ_TAKE, obj, 1);
  settle();
  if (from_doorbell) doorbell(1'b0, obj, 1);
  else core(OP_OBJ_POST, obj, 1);
  @(posedge clk);
  while (!(from_doorbell ? dbl_valid && dbl_ready : core_valid && core_ready)) @(posedge clk);
  start = cycle;
  while (!wake_valid) @(posedge clk);
  latency = int'(cycle - start);
  settle();
endtask

task automatic test_wake_latency();
  int core_latency;
  int dbl_latency;
  int first;
  int last;
  longint start;
  set_flow(100, 100, 0, 0);
  wake_after(1'b0, 46, core_latency);
  wake_after(1'b1, 47, dbl_latency);

  // Seven cores released by one arrival
  configure(48, MODE_BARRIER, 0, 8);
  for (int i = 0; i < 7; i++) core(OP_OBJ_ARRIVE, 48);
  settle();
  doorbell(1'b0, 48);
  @(posedge clk);
  while (!(dbl_valid && dbl_ready)) @(posedge clk);
  start = cycle;
  while (!wake_valid) @(posedge clk);
  first = int'(cycle - start);
  while (exp_wake[48].size() != 0) @(posedge clk);
  last = int'(cycle - start);
  settle();

  // The block budgets 10 cycles from the core port, of which ingress takes
  // two and the response arbiter two
  $display("METRIC sobj_wake_latency_core %0d cycles target <= 6 %s", core_latency,
           (core_latency <= 6) ? "PASS" : "FAIL");
  $display("METRIC sobj_wake_latency_doorbell %0d cycles target <= 6 %s", dbl_latency,
           (dbl_latency <= 6) ? "PASS" : "FAIL");
  $display("barrier release: first wake after %0d cycles, seventh after %0d", first, last);
endtask

// Random traffic on every port under backpressure
task automatic configure_random_objects();
  for (int i = 0; i < int'(random_objects); i++) begin
    cmd_q.push_back('{PORT_CMD, '0, '0, random_config(i)});
  end
  settle();
endtask

task automatic flush_random_objects();
  for (int i = 0; i < int'(random_objects); i++) begin
    cmd_q.push_back('{PORT_CMD, '0, '0, random_config(i)});
  end
  settle();
endtask

task automatic run_random(int length);
  random_core = 1'b1;
  random_dbl  = 1'b1;
  random_cmd  = 1'b1;
  cycles(length);
  random_core = 1'b0;
  random_dbl  = 1'b0;
  random_cmd  = 1'b0;
endtask

task automatic test_random();
  for (int round = 0; round < 4; round++) begin
    random_objects = (round == 0) ? 4 : $urandom_range(24, 6);
    configure_random_objects();
    set_flow($urandom_range(100, 20), $urandom_range(100, 10), $urandom_range(60), $urandom_range(60
             ), $urandom_range(50));
    cmd_pct = $urandom_range(8, 1);
    run_random(6000);
    set_flow(100, 100, 0, 0);
    settle();
    flush_random_objects();
  end
endtask

task automatic test_reset_traffic();
  int parked;
  int parked_total;
  parked_total = 0;
  for (int round = 0; round < 5; round++) begin
    random_objects = $urandom_range(16, 4);
    configure_random_objects();
    set_flow($urandom_range(100, 30), $urandom_range(100, 30), $urandom_range(40), $urandom_range(40
             ), 10);
    fork
      run_random(4000);
      begin
        cycles($urandom_range(3500, 500));
        parked = 0;
        foreach (m_list[i]) parked += m_list[i].size();
        $display("reset with %0d waiters parked", parked);
        parked_total += parked;
        apply_reset($urandom_range(3, 1));
      end
    join
    wait_sweep(3 * BuiltObjects + 16);
    set_flow(100, 100, 0, 0);
    settle();
  end
  if (parked_total == 0) fail("no reset found a waiter parked");
endtask

// A flush answers every waiter of a list that does not follow pool order.
// With entries handed out lowest first, the third take reuses the entry of
// the take on the other object, ahead of the first two in the pool.
task automatic park_out_of_pool_order(int obj, int other);
  configure(other, MODE_CREDIT, 0, 4);
  configure(obj, MODE_CREDIT, 0, 4);
  core(OP_OBJ_TAKE, other, 1);
  settle();
  core(OP_OBJ_TAKE, obj, 1);
  core(OP_OBJ_TAKE, obj, 2);
  settle();
  core(OP_OBJ_POST, other, 1);
  settle();
  core(OP_OBJ_TAKE, obj, 3);
  core(OP_OBJ_TAKE, obj, 4);
  settle();
endtask

task automatic test_flush_order();
  park_out_of_pool_order(56, 57);
  command_write(56, MODE_FLAG, 0, 0);
  settle();

  park_out_of_pool_order(58, 59);
  inject_parity();
  core(OP_OBJ_POST, 58, 0);
  settle();
  core(OP_OBJ_READ, 58);
  settle();
  if (tally_wake != 10) fail($sformatf("%0d of 10 waiters answered", tally_wake));
endtask

// Closed response and wake paths back up into the ports, and nothing is lost
task automatic test_backpressure();
  random_objects = 12;
  configure_random_objects();
  for (int round = 0; round < 6; round++) begin
    set_flow((round % 2 == 0) ? 0 : 100, (round % 3 == 0) ? 0 : 100, 0, 0, 20);
    cmd_pct = 4;
    run_random(600);
    set_flow(100, 100, 0, 0);
    settle();
  end
  flush_random_objects();
endtask

// A core operation and a doorbell post on one object in the same cycle, or a
// few cycles apart. Either may go first, and the count ends the same.
task automatic test_port_race();
  for (int i = 0; i < 48; i++) begin
    count_t start;
    count_t post;
    int     skew;
    start = count_t'($urandom_range(100));
    post  = count_t'($urandom_range(9, 1));
    skew  = $urandom_range(3);
    configure(5, MODE_CREDIT, start, 1000, (i % 3 == 0) ? start + 1 : 0);
    race_obj      = 5;
    race_delta    = post;
    race_dbl_done = 1'b0;
    @(negedge clk);
    if (i % 2 == 0) core(OP_OBJ_POST, 5, count_t'($urandom_range(9)));
    else core(OP_OBJ_READ, 5);
    if (skew == 0) doorbell(1'b0, 5, post);
    if (i % 4 == 1) doorbell(1'b1, 30);
    cycles(skew);
    if (skew != 0) doorbell(1'b0, 5, post);
    settle();
    race_obj = -1;
    core(OP_OBJ_READ, 5);
    settle();
  end
  $display("races where the doorbell went first: %0d of 48", races_reversed);
endtask

// A parity flush on one object while the released segment of another is
// still being walked
task automatic test_flush_behind_walk();
  for (int delay = 0; delay < 12; delay++) begin
    configure(60, MODE_BARRIER, 0, 8);
    configure(61, MODE_CREDIT, 0, 4);
    for (int i = 0; i < 7; i++) core(OP_OBJ_ARRIVE, 60);
    core(OP_OBJ_TAKE, 61, 2);
    core(OP_OBJ_TAKE, 61, 3);
    settle();
    inject_parity();
    core(OP_OBJ_POST, 61, 0);
    settle();

    @(negedge clk);
    wake_ready_pct = (delay % 2 == 0) ? 100 : 30;
    doorbell(1'b0, 60);
    cycles(delay / 2);
    core(OP_OBJ_READ, 61);
    settle();
    wake_ready_pct = 100;
    expect_state("barrier walked", 60, MODE_BARRIER, 0, 0);
    expect_state("flushed", 61, MODE_OFF, 0, 0);
  end
  if (tally_wake != 12 * 9) fail($sformatf("%0d of %0d waiters answered", tally_wake, 12 * 9));
endtask

// A core READ or command READ that waits while four doorbells are served,
// the last a post that frees three takes on the object of the READ. The
// READ may have to wait for the continuation passes and must see them all.
task automatic squash_once(bit command, int delay);
  configure(0, MODE_CREDIT, 0, 100);
  configure(1, MODE_CREDIT, 0, 100);
  for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 0, 1);
  settle();
  race_obj      = 0;
  race_delta    = 0;
  race_dbl_done = 1'b0;
  @(negedge clk);
  for (int i = 0; i < 3; i++) doorbell(1'b0, 1, 0);
  doorbell(1'b0, 0, 3);
  cycles(delay);
  if (command) command_read(0);
  else core(OP_OBJ_READ, 0);
  settle();
  race_obj = -1;
  expect_state("after the post", 0, MODE_CREDIT, 0, 0);
endtask

task automatic test_squash();
  set_flow(100, 100, 0, 0, 0);
  for (int delay = 0; delay < 6; delay++) begin
    squash_once(1'b0, delay);
    squash_once(1'b1, delay);
  end
  if (tally_wake != 36) fail($sformatf("%0d of 36 takes woken", tally_wake));
endtask

// A second operation on an object whose continuation pass waits in the
// queue. The doorbell post on the held object chains until the core post on
// the other object gets its R-14 turn, and that grant pushes the held
// object's pass into the queue. The other object then chains ahead of it,
// and the operation on the held object must wait for the pass.
typedef enum int {
  HOLD_TRY_TAKE,
  HOLD_TAKE,
  HOLD_READ,
  HOLD_POST,
  HOLD_COMMAND,
  HOLD_KINDS
} hold_kind_e;

localparam int HeldObject = 38;
localparam int OtherObject = 39;

task automatic cont_hold_once(hold_kind_e kind, int skew, int waiters);
  count_t left;
  configure(HeldObject, MODE_CREDIT, 0, 100);
  configure(OtherObject, MODE_CREDIT, 0, 100);
  for (int i = 0; i < waiters; i++) begin
    core(OP_OBJ_TAKE, HeldObject, 1);
    core(OP_OBJ_TAKE, OtherObject, 1);
  end
  settle();

  // Both posts leave credit once every take is served
  @(negedge clk);
  doorbell(1'b0, HeldObject, count_t'(waiters + 2));
  cycles(skew);
  core(OP_OBJ_POST, OtherObject, count_t'(waiters + 1));
  case (kind)
    HOLD_TRY_TAKE: core(OP_OBJ_TRY_TAKE, HeldObject, 1);
    HOLD_TAKE:     core(OP_OBJ_TAKE, HeldObject, 2);
    HOLD_READ:     core(OP_OBJ_READ, HeldObject);
    HOLD_POST:     core(OP_OBJ_POST, HeldObject, 3);
    default:       command_read(HeldObject);
  endcase
  settle();

  case (kind)
    HOLD_TRY_TAKE: left = 1;
    HOLD_TAKE:     left = 0;
    HOLD_POST:     left = 5;
    default:       left = 2;
  endcase
  expect_state("held object", HeldObject, MODE_CREDIT, left, 0);
  expect_state("other object", OtherObject, MODE_CREDIT, 1, 0);
endtask

task automatic test_cont_hold();
  int rounds;
  rounds = 0;

  // Later rounds of a failing test only repeat its first failure
  for (int kind = 0; kind < int'(HOLD_KINDS) && error_count == 0; kind++) begin
    for (int skew = 0; skew < 6 && error_count == 0; skew++) begin
      for (int waiters = 6; waiters <= 12 && error_count == 0; waiters += 6) begin
        cont_hold_once(hold_kind_e'(kind), skew, waiters);
        rounds++;
      end
    end
  end

  // Random response and wake backpressure
  for (int i = 0; i < 20 && error_count == 0; i++) begin
    set_flow($urandom_range(100, 50), $urandom_range(100, 40), 0, 0, 0);
    cont_hold_once(hold_kind_e'($urandom_range(int'(HOLD_KINDS) - 1)), $urandom_range(5),
                   $urandom_range(12, 6));
    rounds++;
  end
  set_flow(100, 100, 0, 0, 0);
  if (tally_status[ST_ERROR] != 0) fail("ERROR status in a hold round");
  $display("%0d hold rounds", rounds);
endtask

// A post that owes a further pass comes as the fourth doorbell in a row while
// a core READ waits, so the next slot goes to the READ and the pass must wait
// in the queue. With PARITY_INJECT armed for the post's write, the pass meets
// the bad record, logs it with source and tag 0 and answers the waiters it
// has not granted with ERROR. Without it the pass finds nothing to do.
task automatic parity_pass_once(int obj, count_t count, count_t post, count_t amounts[$],
                                bit inject, count_t count_after, int waiters_after);
  count_t rest;
  configure(obj, MODE_CREDIT, count, 10);
  foreach (amounts[i]) core(OP_OBJ_TAKE, obj, amounts[i]);
  settle();
  expect_state("parked", obj, MODE_CREDIT, count, amounts.size());

  @(negedge clk);
  core(OP_OBJ_READ, 70);
  for (int i = 0; i < 3; i++) doorbell(1'b1, 71 + i);
  doorbell(1'b0, obj, post);

  // Arm while the post is in the read stage, after the beats ahead of it
  // have written their records
  if (inject) begin
    do
    @(negedge clk);
    while (!(dbl_valid && dbl_ready && !dbl_req.read && int'(dbl_req.obj) == obj));
    arm_injection(ResetInject);
  end
  settle();
  if (inject_armed) fail("injection still armed after the write");
  if (inject) begin
    expect_state("after the pass", obj, MODE_OFF, 0, 0);
  end else begin
    expect_state("after the pass", obj, MODE_CREDIT, count_after, waiters_after);
    rest = 0;
    foreach (m_list[obj][i]) rest += m_list[obj][i].amount;
    core(OP_OBJ_POST, obj, rest - count_after);
  end
  core(OP_OBJ_READ, obj);
  settle();
endtask

task automatic test_parity_pass_streak();
  count_t amounts[$];
  set_flow(100, 100, 0, 0, 0);
  configure(70, MODE_CREDIT, 5, 10);
  for (int i = 0; i < 3; i++) configure(71 + i, MODE_CREDIT, i, 10);

  // Post fails past the limit but covers the head
  amounts = '{4, 4};
  parity_pass_once(74, 3, 8, amounts, 1'b0, 3, 2);
  parity_pass_once(75, 3, 8, amounts, 1'b1, 0, 0);

  // Post grants the head and leaves no credit
  amounts = '{4, 4, 1};
  parity_pass_once(76, 0, 4, amounts, 1'b0, 0, 2);
  parity_pass_once(77, 0, 4, amounts, 1'b1, 0, 0);

  if (tally_wake != 10) fail($sformatf("%0d of 10 waiters answered", tally_wake));
endtask

// The same pass when the chain misses its slot for want of segment room. The
// wake port is closed, four posts each release one take, and a failing core
// post follows them while the segment queue has one place left. The pass
// waits in the queue until that place is free again.
task automatic test_parity_pass_segments();
  set_flow(100, 100, 0, 0, 0);
  for (int i = 0; i < 4; i++) begin
    configure(80 + i, MODE_CREDIT, 0, 10);
    core(OP_OBJ_TAKE, 80 + i, 1);
  end
  configure(84, MODE_CREDIT, 3, 10);
  core(OP_OBJ_TAKE, 84, 4);
  core(OP_OBJ_TAKE, 84, 4);
  settle();

  @(negedge clk);
  wake_ready_pct = 0;
  for (int i = 0; i < 4; i++) core(OP_OBJ_POST, 80 + i, 1);
  core(OP_OBJ_POST, 84, 8);
  do @(negedge clk); while (!(core_valid && core_ready && int'(core_req.obj) == 84));
  arm_injection(ResetInject);
  cycles(40);
  @(negedge clk);
  wake_ready_pct = 100;
  settle();
  if (inject_armed) fail("injection still armed after the write");
  expect_state("after the pass", 84, MODE_OFF, 0, 0);
  if (tally_wake != 6) fail($sformatf("%0d of 6 waiters answered", tally_wake));
endtask

// Combined barriers. The local count of a combined barrier holds its list at
// the limit and reports the completion. The completing core arrival is kept
// without a pool entry, and the link's RELEASE or ABORT answers it.

// Held counting, reads of the held bit, and the arrivals a held barrier
// refuses: any core arrival, and a doorbell past the limit
task automatic test_combined_held();
  combine(2, 1'b1);
  configure(2, MODE_BARRIER, 0, 3, 2);
  core(OP_OBJ_ARRIVE, 2);
  core(OP_OBJ_ARRIVE, 2);
  settle();
  core(OP_OBJ_ARRIVE, 2);
  settle();
  expect_state("held", 2, MODE_BARRIER, 0, 2);
  if (!m_obj[2].held || !m_kept[2].valid) fail("model did not hold the barrier");
  core(OP_OBJ_READ, 2);
  doorbell(1'b1, 2);
  command_read(2);
  core(OP_OBJ_ARRIVE, 2);
  core(OP_OBJ_SET, 2);
  settle();

  // Doorbells count for the next generation up to the limit
  for (int i = 0; i < 4; i++) doorbell(1'b0, 2);
  doorbell(1'b1, 2);
  core(OP_OBJ_ARRIVE, 2);
  settle();
  expect_state("held at the limit", 2, MODE_BARRIER, 3, 2);

  // The release wakes the list and the completer, and completes the next
  // generation at once
  link_release(2);
  settle();
  expect_state("released", 2, MODE_BARRIER, 0, 0);
  if (!m_obj[2].held || m_obj[2].generation != 1'b1) fail("model did not hold the next generation");
  link_release(2);
  settle();
  if (m_obj[2].held) fail("model still held after the second release");

  // A local completion by a doorbell keeps no completer
  core(OP_OBJ_ARRIVE, 2);
  settle();
  doorbell(1'b0, 2);
  doorbell(1'b0, 2);
  settle();
  core(OP_OBJ_READ, 2);
  link_release(2);
  settle();
  expect_state("doorbell completion", 2, MODE_BARRIER, 0, 0);

  // Limit 1 completes every arrival, and a second core arrival is refused
  configure(3, MODE_BARRIER, 0, 1);
  combine(3, 1'b1);
  core(OP_OBJ_ARRIVE, 3);
  core(OP_OBJ_ARRIVE, 3);
  doorbell(1'b0, 3);
  doorbell(1'b0, 3);
  settle();
  link_release(3);
  settle();
  link_release(3);
  settle();
  expect_state("limit 1", 3, MODE_BARRIER, 0, 0);
  if (m_obj[3].held) fail("model of object 3 still held");

  // An object outside the link table or with its entry disabled is a local
  // barrier
  combine(3, 1'b0);
  core(OP_OBJ_ARRIVE, 3);
  settle();
  expect_state("local", 3, MODE_BARRIER, 0, 0);
endtask

// DR-13: a member whose participants are doorbells alone rings for the next
// frame before the release, up to the limit, and never loses an arrival
task automatic test_combined_doorbell_frames();
  int frames;
  configure(4, MODE_BARRIER, 0, 2);
  combine(4, 1'b1);
  frames = 0;
  for (int frame = 0; frame < 40; frame++) begin
    int early;
    if (!m_obj[4].held) begin
      doorbell(1'b0, 4);
      doorbell(1'b0, 4);
      settle();
    end
    early = $urandom_range(2);
    for (int i = 0; i < early; i++) doorbell(1'b0, 4);
    if (frame % 7 == 3) doorbell(1'b0, 4);
    settle();
    link_release(4);
    settle();
    frames++;
  end
  $display("%0d frames, %0d link events", frames, tally_event);
  if (tally_event < 40) fail("fewer completions than frames");

  // Doorbells at full rate, each held generation released as soon as the
  // model sees it held
  set_flow(100, 100, 0, 0);
  for (int i = 0; i < 41; i++) doorbell(1'b0, 4);
  while (dbl_q.size() != 0 || dbl_valid || m_obj[4].held) begin
    @(negedge clk);
    if (m_obj[4].held && link_q.size() == 0 && !link_valid) link_release(4);
  end
  settle();
  expect_state("after the streak", 4, MODE_BARRIER, 1, 0);
endtask

// DR-16: the completing core arrival needs no pool entry. Seven arrivals
// and 57 takes fill the pool, the eighth arrival completes, and the release
// answers all eight.
task automatic test_combined_pool_full();
  configure(5, MODE_BARRIER, 0, 8);
  configure(6, MODE_CREDIT, 0, 100);
  configure(7, MODE_BARRIER, 0, 3);
  combine(5, 1'b1);
  combine(7, 1'b1);
  for (int i = 0; i < 7; i++) core(OP_OBJ_ARRIVE, 5);
  for (int i = 0; i < int'(PoolSize) - 7; i++) core(OP_OBJ_TAKE, 6, 1);
  settle();
  if (pool_used() != int'(PoolSize)) fail($sformatf("model holds %0d of 64 entries", pool_used()));
  core(OP_OBJ_ARRIVE, 5);
  core(OP_OBJ_ARRIVE, 7);
  core(OP_OBJ_TAKE, 6, 1);
  settle();
  if (!m_kept[5].valid) fail("model kept no completer with the pool full");
  if (tally_status[ST_RETRY] != 2) fail($sformatf("%0d RETRY, expected 2", tally_status[ST_RETRY]));
  link_release(5);
  settle();
  core(OP_OBJ_POST, 6, 57);
  settle();
  if (tally_wake != 64) fail($sformatf("%0d of 64 waiters woken", tally_wake));
endtask

// A RELEASE that finds no held barrier of its generation has no effect and
// is logged
task automatic test_combined_release_no_effect();
  configure(8, MODE_BARRIER, 0, 2);
  configure(9, MODE_CREDIT, 1, 4);
  combine(8, 1'b1);
  combine(9, 1'b1);
  link_release(8, 0);
  link_release(8, 1);
  link_release(9, 0);
  link_release(10, 0);
  settle();
  core(OP_OBJ_ARRIVE, 8);
  core(OP_OBJ_ARRIVE, 8);
  settle();
  link_release(8, 1);
  core(OP_OBJ_READ, 8);
  settle();
  link_release(8, 0);
  link_release(8, 0);
  settle();
  expect_state("one release", 8, MODE_BARRIER, 0, 0);

  // A held barrier whose entry was disabled still takes its release
  core(OP_OBJ_ARRIVE, 8);
  core(OP_OBJ_ARRIVE, 8);
  settle();
  combine(8, 1'b0);
  core(OP_OBJ_ARRIVE, 8);
  doorbell(1'b0, 8);
  settle();
  link_release(8);
  settle();
  for (int i = 0; i < 3; i++) core(OP_OBJ_ARRIVE, 8);
  settle();
  expect_state("local again", 8, MODE_BARRIER, 0, 0);

  // A release that meets a post with continuation passes owed waits for
  // them, like any port operation
  configure(9, MODE_CREDIT, 0, 8);
  for (int skew = 0; skew < 4; skew++) begin
    for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 9, 1);
    settle();
    doorbell(1'b0, 9, 3);
    do @(negedge clk); while (!(dbl_valid && dbl_ready));
    cycles(skew);
    link_release(9, 0);
    settle();
    expect_state("passes before the release", 9, MODE_CREDIT, 0, 0);
  end
endtask

// An ABORT writes the object off, answers the list in order with ERROR and
// the completer with ERROR, and logs nothing
task automatic test_combined_abort();
  configure(10, MODE_BARRIER, 0, 5);
  combine(10, 1'b1);
  for (int i = 0; i < 5; i++) core(OP_OBJ_ARRIVE, 10);
  settle();
  link_abort(10);
  settle();
  expect_state("aborted", 10, MODE_OFF, 0, 0);
  if (tally_status[ST_ERROR] != 5)
    fail($sformatf("%0d of 5 answered ERROR", tally_status[ST_ERROR]));

  // Aborts of a barrier that is not held, of an off object and of a credit
  // object with takes parked
  configure(10, MODE_BARRIER, 1, 5);
  configure(11, MODE_CREDIT, 0, 5);
  core(OP_OBJ_ARRIVE, 10);
  core(OP_OBJ_TAKE, 11, 2);
  core(OP_OBJ_TAKE, 11, 1);
  settle();
  link_abort(10);
  link_abort(12);
  link_abort(11);
  settle();
  core(OP_OBJ_READ, 10);
  core(OP_OBJ_READ, 11);
  settle();

  // With the wake and response paths closed, an abort waits for room in the
  // response queue, and two rewrites leave two answers owed
  configure(10, MODE_BARRIER, 0, 4);
  for (int obj = 12; obj < 14; obj++) begin
    configure(obj, MODE_BARRIER, 0, 1);
    combine(obj, 1'b1);
    core(OP_OBJ_ARRIVE, obj);
  end
  for (int i = 0; i < 4; i++) core(OP_OBJ_ARRIVE, 10);
  settle();
  @(negedge clk);
  rsp_ready_pct  = 0;
  wake_ready_pct = 0;
  core(OP_OBJ_READ, 11);
  core(OP_OBJ_READ, 11);
  while (core_q.size() != 0 || core_valid) @(negedge clk);
  link_abort(10);
  command_write(12, MODE_OFF, 0, 0);
  command_write(13, MODE_FLAG, 0, 0);
  core(OP_OBJ_READ, 11);
  cycles(40);
  rsp_ready_pct  = 100;
  wake_ready_pct = 100;
  settle();
  expect_state("aborted again", 10, MODE_OFF, 0, 0);
endtask

// OBJ_CMD WRITE and parity errors on a combined object answer its completer
// ERROR, count it as a parked waiter, and report the abort trigger
task automatic test_combined_reconfigure();
  configure(12, MODE_BARRIER, 0, 3);
  combine(12, 1'b1);
  for (int i = 0; i < 3; i++) core(OP_OBJ_ARRIVE, 12);
  settle();
  command_write(12, MODE_BARRIER, 0, 2);
  settle();

  // Only the completer is waiting
  core(OP_OBJ_ARRIVE, 12);
  core(OP_OBJ_ARRIVE, 12);
  settle();
  link_release(12);
  settle();
  core(OP_OBJ_ARRIVE, 12);
  settle();
  command_write(12, MODE_BARRIER, 0, 1);
  settle();

  // Parity error met by a core operation, a doorbell, a command read and a
  // link operation, each with a completer kept
  for (int kind = 0; kind < 4; kind++) begin
    configure(13, MODE_BARRIER, 0, 2);
    combine(13, 1'b1);
    core(OP_OBJ_ARRIVE, 13);
    core(OP_OBJ_ARRIVE, 13);
    settle();
    inject_parity();
    doorbell(1'b1, 13);
    settle();
    case (kind)
      0: core(OP_OBJ_READ, 13);
      1: doorbell(1'b0, 13);
      2: command_read(13);
      default: link_release(13);
    endcase
    settle();
    expect_state("parity", 13, MODE_OFF, 0, 0);
  end

  // A rewrite of an object that can be combined reports the trigger even
  // with its entry disabled
  combine(13, 1'b0);
  configure(13, MODE_CREDIT, 0, 2);
  configure(20, MODE_CREDIT, 0, 2);
endtask

// DR-17: a release detaches the list and the walk is held up by the wake
// path, then OBJ_CMD rewrites the object or a parity error flushes it by
// compare. Every arrival is woken once, OK.
task automatic test_combined_walk_flush();
  for (int delay = 0; delay < 8; delay++) begin
    configure(14, MODE_BARRIER, 0, 9);
    combine(14, 1'b1);
    for (int i = 0; i < 8; i++) core(OP_OBJ_ARRIVE, 14);
    settle();
    core(OP_OBJ_ARRIVE, 14);
    settle();
    @(negedge clk);
    wake_ready_pct = 0;
    link_release(14);
    while (link_q.size() != 0 || link_valid) @(negedge clk);
    cycles(delay);
    wake_ready_pct = (delay % 4 < 2) ? 0 : 30;
    if (delay % 2 == 0) begin
      command_write(14, MODE_BARRIER, 0, 4);
    end else begin
      inject_parity();
      doorbell(1'b1, 14);
      while (inject_armed) @(negedge clk);
      core(OP_OBJ_READ, 14);
    end
    cycles(30);
    wake_ready_pct = 100;
    settle();
  end
  if (tally_wake != 8 * 8) fail($sformatf("%0d of %0d arrivals woken", tally_wake, 8 * 8));
  if (tally_status[ST_ERROR] != 4) begin
    fail($sformatf(
         "%0d ERROR answers, expected the 4 reads that met the parity error", tally_status[ST_ERROR]
         ));
  end
endtask

// A completer's answer owed while the response queue is full, and a core
// arrival that would complete again right behind the release
task automatic test_combined_answer_owed();
  configure(15, MODE_BARRIER, 0, 1);
  configure(9, MODE_CREDIT, 3, 9);
  combine(15, 1'b1);
  for (int round = 0; round < 12; round++) begin
    core(OP_OBJ_ARRIVE, 15);
    settle();

    // The answer waits behind a core operation that took the last place
    if (round % 4 == 1) begin
      @(negedge clk);
      rsp_ready_pct = 0;
      core(OP_OBJ_READ, 9);
      while (core_q.size() != 0 || core_valid) @(negedge clk);
      link_release(15);
      core(OP_OBJ_READ, 9);
      cycles(20);
      rsp_ready_pct = 100;
      settle();
      core(OP_OBJ_ARRIVE, 15);
      settle();
    end
    @(negedge clk);
    if (round % 3 == 0) rsp_ready_pct = 0;
    if (round % 2 == 0) begin
      core(OP_OBJ_READ, 9);
      core(OP_OBJ_READ, 9);
    end
    link_release(15);
    core(OP_OBJ_ARRIVE, 15);
    core(OP_OBJ_READ, 9);
    cycles(round);
    rsp_ready_pct = (round % 3 == 0) ? 0 : $urandom_range(100, 20);
    cycles(20);
    rsp_ready_pct = 100;
    settle();
    link_release(15);
    settle();
  end
  if (m_kept[15].valid) fail("model kept a completer after the last release");
endtask

// Two answers owed behind a stalled response queue, with doorbell reads in
// every other slot while the queue drains. The skew moves the doorbells
// against the cycle the core port starts taking responses again.
task automatic test_combined_answer_drain();
  configure(15, MODE_BARRIER, 0, 1);
  configure(14, MODE_BARRIER, 0, 1);
  configure(9, MODE_CREDIT, 3, 9);
  configure(8, MODE_CREDIT, 5, 9);
  combine(15, 1'b1);
  combine(14, 1'b1);
  for (int skew = 0; skew < 4; skew++) begin
    longint last;
    int     left;
    core(OP_OBJ_ARRIVE, 15);
    core(OP_OBJ_ARRIVE, 14);
    settle();

    // A read holds one place, the first answer takes the other
    @(negedge clk);
    rsp_ready_pct = 0;
    core(OP_OBJ_READ, 9);
    while (core_q.size() != 0 || core_valid) @(negedge clk);
    link_release(15);
    link_release(14);
    while (link_q.size() != 0 || link_valid) @(negedge clk);
    cycles(8);

    // The read, the first answer and the second answer leave back to back
    repeat (24) doorbell(1'b1, 8);
    cycles(6 + skew);
    @(negedge clk);
    rsp_ready_pct = 100;
    left = 3;
    last = cycle;
    for (int wait_cycles = 0; wait_cycles < 20 && left != 0; wait_cycles++) begin
      @(negedge clk);
      if (rsp_valid && rsp_ready) begin
        if (cycle != last + 1) begin
          fail($sformatf("response %0d of 3 left %0d cycles after the one ahead, skew %0d",
                         4 - left, cycle - last, skew));
        end
        last = cycle;
        left--;
      end
    end
    if (left != 0) fail($sformatf("%0d of 3 responses missing, skew %0d", left, skew));
    settle();
  end
endtask

// From the accepted RELEASE to the first wake, as for a local barrier
// released by a doorbell
task automatic test_combined_wake_latency();
  int     latency;
  int     local_latency;
  longint start;
  set_flow(100, 100, 0, 0);
  configure(1, MODE_BARRIER, 0, 8);
  for (int i = 0; i < 7; i++) core(OP_OBJ_ARRIVE, 1);
  settle();
  doorbell(1'b0, 1);
  while (!(dbl_valid && dbl_ready)) @(posedge clk);
  start = cycle;
  while (!wake_valid) @(posedge clk);
  local_latency = int'(cycle - start);
  settle();

  combine(1, 1'b1);
  for (int i = 0; i < 8; i++) core(OP_OBJ_ARRIVE, 1);
  settle();
  link_release(1);
  @(posedge clk);
  while (!(link_valid && link_ready)) @(posedge clk);
  start = cycle;
  while (!wake_valid) @(posedge clk);
  latency = int'(cycle - start);
  settle();
  $display("local release: first wake after %0d cycles", local_latency);
  $display("METRIC sobj_wake_latency_release %0d cycles target <= 6 %s", latency,
           (latency <= 6) ? "PASS" : "FAIL");
  if (latency > local_latency) fail("release slower than a local barrier");
endtask

// Random traffic on the objects that can be combined, with entries enabled
// and disabled at random and link operations between the port operations
function automatic void random_link_op();
  int obj;
  int pick;
  int held [$];
  if (link_q.size() > 1) return;
  for (int i = 0; i < int'(NumCombined); i++) begin
    bit pending;
    pending = link_valid && int'(link_op.barrier) == i;
    foreach (link_q[k]) pending |= int'(link_q[k].barrier) == i;
    if (m_obj[i].held && !pending) held.push_back(i);
  end
  pick = $urandom_range(99);
  obj = (pick < 75 && held.size() != 0) ? held[$urandom_range(held.size()-1)] :
      $urandom_range(NumCombined - 1);
  if (pick < 75 && m_obj[obj].held) begin
    link_q.push_back('{LINK_OP_RELEASE, combined_idx_t'(obj), m_obj[obj].generation});
  end else if (pick < 93) begin
    link_q.push_back('{LINK_OP_RELEASE, combined_idx_t'(obj), 1'($urandom)});
  end else if (pick < 95) begin
    link_q.push_back('{LINK_OP_ABORT, combined_idx_t'(obj), 1'b0});
  end
endfunction

task automatic test_combined_random();
  int length;
  for (int round = 0; round < 4; round++) begin
    random_objects = NumCombined;
    @(negedge clk);
    combined = NumCombined'($urandom);
    configure_random_objects();
    set_flow($urandom_range(100, 20), $urandom_range(100, 10), $urandom_range(60), $urandom_range(60
             ), $urandom_range(50));
    cmd_pct = $urandom_range(6, 1);
    length  = 6000;
    fork
      run_random(length);
      repeat (length / 10) begin
        cycles($urandom_range(16, 4));
        random_link_op();
      end
      repeat (8) begin
        cycles($urandom_range(length / 8));
        @(negedge clk);
        combined[$urandom_range(NumCombined-1)] ^= 1'b1;
      end
    join
    set_flow(100, 100, 0, 0);
    settle();

    // Release what is still held, so every kept completer is answered
    for (int obj = 0; obj < int'(NumCombined); obj++) begin
      while (m_obj[obj].held) begin
        link_release(obj);
        settle();
      end
    end
    flush_random_objects();
  end
  $display("%0d link events", tally_event);
endtask
