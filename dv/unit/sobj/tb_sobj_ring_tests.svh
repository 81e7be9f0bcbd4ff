// Ring tests of the asu_sobj unit testbench

// Slot of the wake that a source and tag got, or -1
function automatic int woken_slot(int source, int tag);
  foreach (seen_wake[i]) begin
    if (seen_wake[i].source == source_t'(source) && seen_wake[i].tag == tag_t'(tag)) begin
      return (seen_wake[i].status == ST_OK) ? int'(seen_wake[i].data[63:48]) : -1;
    end
  end
  return -1;
endfunction

function automatic void expect_woken(string what, int source, int tag, int slot);
  int got;
  got = woken_slot(source, tag);
  if (got != slot)
    fail($sformatf(
         "%s: source %0d tag %0d woken at slot %0d, expected %0d", what, source, tag, got, slot));
endfunction

function automatic void expect_head(string what, int obj, int head);
  if (m_obj[obj].head != head) begin
    fail($sformatf(
         "%s: model of ring %0d has head %0d, expected %0d", what, obj, m_obj[obj].head, head));
  end
endfunction

task automatic core_keyed(opcode_e code, int obj, count_t amount, int source, int tag);
  check_index(obj);
  core_q.push_back(core_op(code, obj, amount, source, tag));
endtask

// Post, take and try-take with their slots, and READ
task automatic test_ring_basic();
  configure(20, MODE_RING, 0, 4);
  core(OP_OBJ_POST, 20, 1);
  core(OP_OBJ_TRY_TAKE, 20, 1);
  core(OP_OBJ_POST, 20, 3);
  core(OP_OBJ_TAKE, 20, 2);
  core(OP_OBJ_TRY_TAKE, 20, 2);
  core(OP_OBJ_TRY_TAKE, 20, 0);
  core(OP_OBJ_READ, 20);
  settle();
  expect_state("ring takes", 20, MODE_RING, 1, 0);
  expect_head("ring takes", 20, 3);

  // The last slot wraps head to 0
  core(OP_OBJ_TAKE, 20, 1);
  core(OP_OBJ_READ, 20);
  core(OP_OBJ_POST, 20, 4);
  core(OP_OBJ_TAKE, 20, 4);
  core(OP_OBJ_READ, 20);
  settle();
  expect_state("ring lap", 20, MODE_RING, 0, 0);
  expect_head("ring lap", 20, 0);

  // Takes park and a post lets them go in order with their slots
  core(OP_OBJ_TAKE, 20, 2);
  core(OP_OBJ_TAKE, 20, 1);
  core(OP_OBJ_READ, 20);
  core(OP_OBJ_POST, 20, 3);
  core(OP_OBJ_READ, 20);
  settle();
  expect_state("ring wakes", 20, MODE_RING, 0, 0);
  expect_head("ring wakes", 20, 3);
endtask

// Head wraps at S - 1, and takes of several slots cross the wrap, granted at
// once and woken
task automatic test_ring_wrap();
  configure(21, MODE_RING, 0, 5, 0, 3);
  core(OP_OBJ_POST, 21, 5);
  core(OP_OBJ_TAKE, 21, 1);
  core(OP_OBJ_TAKE, 21, 3);
  core(OP_OBJ_TAKE, 21, 1);
  core(OP_OBJ_READ, 21);
  settle();
  expect_state("wrap grants", 21, MODE_RING, 0, 0);
  expect_head("wrap grants", 21, 3);

  configure(21, MODE_RING, 0, 5, 0, 4);
  core(OP_OBJ_POST, 21, 2);
  core(OP_OBJ_TRY_TAKE, 21, 2);
  core(OP_OBJ_READ, 21);
  settle();
  expect_head("try-take across the wrap", 21, 1);

  seen_wake.delete();
  configure(21, MODE_RING, 0, 5, 0, 4);
  core_keyed(OP_OBJ_TAKE, 21, 3, 5, 1);
  core_keyed(OP_OBJ_TAKE, 21, 2, 5, 2);
  core(OP_OBJ_POST, 21, 2);
  core(OP_OBJ_POST, 21, 3);
  core(OP_OBJ_READ, 21);
  settle();
  expect_woken("woken across the wrap", 5, 1, 4);
  expect_woken("woken after the wrap", 5, 2, 2);
  expect_state("woken across the wrap", 21, MODE_RING, 0, 0);
  expect_head("woken across the wrap", 21, 4);
endtask

// One post frees several parked takes, which get contiguous slots in list
// order, one wake every two cycles
task automatic ring_wake_burst(int obj, int head, output int first, output int spacing);
  longint start;
  count_t amounts[4] = '{1, 2, 1, 3};
  int     slot;
  configure(obj, MODE_RING, 0, 8, 0, head);
  seen_wake.delete();
  seen_wake_cycle.delete();
  foreach (amounts[i]) core_keyed(OP_OBJ_TAKE, obj, amounts[i], 6, 10 + i);
  settle();
  core(OP_OBJ_POST, obj, 7);
  @(posedge clk);
  while (!(core_valid && core_ready)) @(posedge clk);
  start = cycle;
  settle();
  slot = head;
  foreach (amounts[i]) begin
    expect_woken("burst", 6, 10 + i, slot);
    slot = (slot + int'(amounts[i])) % 8;
  end
  expect_head("burst", obj, slot);
  first   = (seen_wake_cycle.size() != 0) ? int'(seen_wake_cycle[0] - start) : -1;
  spacing = 0;
  for (int i = 1; i < seen_wake_cycle.size(); i++) begin
    if (int'(seen_wake_cycle[i] - seen_wake_cycle[i-1]) > spacing) begin
      spacing = int'(seen_wake_cycle[i] - seen_wake_cycle[i-1]);
    end
  end
  if (seen_wake.size() != 4) fail($sformatf("burst woke %0d of 4 takes", seen_wake.size()));
endtask

task automatic test_ring_wake_order();
  int first;
  int spacing;
  int worst;
  set_flow(100, 100, 0, 0);
  ring_wake_burst(22, 0, first, spacing);
  $display("ring post freeing four takes: first wake after %0d cycles, then every %0d", first,
           spacing);
  worst = spacing;
  ring_wake_burst(22, 6, first, spacing);
  $display("the same across the wrap: first wake after %0d cycles, then every %0d", first, spacing);
  if (spacing > worst) worst = spacing;
  $display("METRIC sobj_ring_wake_spacing %0d cycles target <= 2 %s", worst,
           (worst <= 2) ? "PASS" : "FAIL");
endtask

// A fresh take parks behind a parked multi-slot take, whatever the count
task automatic test_ring_fresh_take();
  seen_wake.delete();
  configure(23, MODE_RING, 0, 4);
  core_keyed(OP_OBJ_TAKE, 23, 3, 7, 1);
  core(OP_OBJ_POST, 23, 2);
  core_keyed(OP_OBJ_TAKE, 23, 1, 7, 2);
  core(OP_OBJ_TRY_TAKE, 23, 1);
  core(OP_OBJ_READ, 23);
  settle();
  if (seen_wake.size() != 0) fail("a take was woken before the second post");
  expect_state("takes behind", 23, MODE_RING, 2, 2);
  core(OP_OBJ_POST, 23, 2);
  core(OP_OBJ_READ, 23);
  settle();
  expect_woken("first take", 7, 1, 0);
  expect_woken("fresh take", 7, 2, 3);
  expect_state("both woken", 23, MODE_RING, 0, 0);
  expect_head("both woken", 23, 0);

  // A second post of 1 wakes the first alone
  seen_wake.delete();
  configure(23, MODE_RING, 0, 4);
  core_keyed(OP_OBJ_TAKE, 23, 3, 7, 3);
  core(OP_OBJ_POST, 23, 2);
  core_keyed(OP_OBJ_TAKE, 23, 1, 7, 4);
  core(OP_OBJ_POST, 23, 1);
  settle();
  expect_woken("first take alone", 7, 3, 0);
  if (woken_slot(7, 4) != -1) fail("fresh take woken without its slot posted");
  expect_state("one woken", 23, MODE_RING, 0, 1);
  core(OP_OBJ_POST, 23, 1);
  settle();
  expect_woken("fresh take later", 7, 4, 3);
endtask

// Refused operations change nothing
task automatic test_ring_errors();
  configure(24, MODE_RING, 2, 3, 0, 1);
  core(OP_OBJ_POST, 24, 2);
  core(OP_OBJ_POST, 24, 32'hffff_ffff);
  core(OP_OBJ_TAKE, 24, 0);
  core(OP_OBJ_TAKE, 24, 4);
  core(OP_OBJ_TAKE, 24, 32'h1_0003);
  core(OP_OBJ_TRY_TAKE, 24, 4);
  core(OP_OBJ_TRY_TAKE, 24, 32'h1_0001);
  core(OP_OBJ_TRY_TAKE, 24, 0);
  for (int op = int'(OP_OBJ_SET); op <= int'(OP_OBJ_ARRIVE); op++) core(opcode_e'(op), 24, 1);
  core(OP_OBJ_READ, 24);
  settle();
  doorbell(1'b0, 24, 2);
  doorbell(1'b0, 24, 32'h1_0001);
  doorbell(1'b1, 24);
  settle();
  expect_state("ring errors", 24, MODE_RING, 2, 0);
  expect_head("ring errors", 24, 1);

  // A post past the size with takes parked frees none
  core(OP_OBJ_TAKE, 24, 3);
  core(OP_OBJ_TAKE, 24, 1);
  core(OP_OBJ_POST, 24, 2);
  core(OP_OBJ_POST, 24, 1);
  settle();
  expect_state("ring post past size", 24, MODE_RING, 0, 1);
  expect_head("ring post past size", 24, 1);
endtask

// OBJ_CMD WRITE and READ with head and tail, and a read and write-back in
// the middle of a lap keeps the slot order
task automatic test_ring_commands();
  configure(25, MODE_RING, 3, 5, 0, 4);
  command_read(25);
  settle();
  if (last_cmd_state.head != ring_idx_t'(4) || last_cmd_state.tail != ring_idx_t'(2) ||
      last_cmd_state.limit != 5) begin
    fail($sformatf("ring read back as %p", last_cmd_state));
  end

  configure(25, MODE_RING, 0, 4, 0);
  core(OP_OBJ_POST, 25, 4);
  for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 25, 1);
  settle();
  command_read(25);
  settle();
  command_write(25, last_cmd_state.mode, last_cmd_state.count, last_cmd_state.limit, 3,
                int'(last_cmd_state.head));
  settle();
  expect_head("written back", 25, 3);
  core(OP_OBJ_TAKE, 25, 1);
  core(OP_OBJ_POST, 25, 4);
  core(OP_OBJ_TAKE, 25, 4);
  core(OP_OBJ_READ, 25);
  command_read(25);
  settle();
  expect_head("after write-back", 25, 0);

  // Other modes ignore the head field, report no head or tail and keep a
  // full limit
  command_write(25, MODE_CREDIT, 2, 32'h0003_0007, 0, 2);
  command_read(25);
  settle();
  core(OP_OBJ_READ, 25);
  core(OP_OBJ_TAKE, 25, 2);
  settle();
  configure(25, MODE_RING, 1, 1, 1, 0);
  command_read(25);
  configure(25, MODE_RING, 65535, 65535, 0, 65534);
  command_read(25);
  settle();
endtask

// Doorbell posts and reads on a ring
task automatic test_ring_doorbell();
  configure(26, MODE_RING, 0, 6, 2, 5);
  doorbell(1'b0, 26, 3);
  doorbell(1'b1, 26);
  settle();
  core(OP_OBJ_TAKE, 26, 2);
  core(OP_OBJ_TAKE, 26, 3);
  core(OP_OBJ_TAKE, 26, 1);
  settle();
  doorbell(1'b1, 26);
  doorbell(1'b0, 26, 4);
  doorbell(1'b0, 26, 6);
  doorbell(1'b1, 26);
  settle();
  expect_state("doorbell ring", 26, MODE_RING, 1, 0);
  expect_head("doorbell ring", 26, 5);
endtask

// The smallest and the largest ring
task automatic test_ring_sizes();
  configure(27, MODE_RING, 0, 1);
  for (int i = 0; i < 3; i++) begin
    core(OP_OBJ_POST, 27, 1);
    core(OP_OBJ_TAKE, 27, 1);
  end
  core(OP_OBJ_TAKE, 27, 1);
  core(OP_OBJ_TAKE, 27, 1);
  core(OP_OBJ_POST, 27, 2);
  core(OP_OBJ_TAKE, 27, 2);
  core(OP_OBJ_POST, 27, 1);
  core(OP_OBJ_POST, 27, 1);
  core(OP_OBJ_READ, 27);
  settle();
  expect_state("ring of one", 27, MODE_RING, 0, 0);
  expect_head("ring of one", 27, 0);

  seen_wake.delete();
  configure(28, MODE_RING, 0, 65535, 0, 65533);
  core(OP_OBJ_POST, 28, 65535);
  core(OP_OBJ_TAKE, 28, 1);
  core(OP_OBJ_TAKE, 28, 3);
  core(OP_OBJ_READ, 28);
  core(OP_OBJ_TAKE, 28, 65531);
  core_keyed(OP_OBJ_TAKE, 28, 65535, 8, 1);
  core(OP_OBJ_TAKE, 28, 65536);
  core(OP_OBJ_POST, 28, 65535);
  core(OP_OBJ_POST, 28, 1);
  core(OP_OBJ_READ, 28);
  settle();
  command_read(28);
  settle();
  expect_woken("whole ring", 8, 1, 65533);
  expect_state("largest ring", 28, MODE_RING, 1, 0);
  expect_head("largest ring", 28, 65533);
endtask

// A parity error on a ring with takes parked flushes them
task automatic test_ring_parity();
  configure(29, MODE_RING, 0, 4, 0, 2);
  core(OP_OBJ_TAKE, 29, 2);
  core(OP_OBJ_TAKE, 29, 3);
  settle();
  inject_parity();
  core(OP_OBJ_POST, 29, 1);
  settle();
  core(OP_OBJ_READ, 29);
  settle();
  command_read(29);
  settle();
  if (tally_wake != 2) fail($sformatf("%0d of 2 takes flushed by the parity error", tally_wake));

  // A pass that meets it, and a doorbell that does
  configure(29, MODE_RING, 0, 4, 0, 3);
  core(OP_OBJ_TAKE, 29, 1);
  core(OP_OBJ_TAKE, 29, 1);
  core(OP_OBJ_TAKE, 29, 1);
  settle();
  inject_parity();
  core(OP_OBJ_POST, 29, 3);
  settle();
  configure(29, MODE_RING, 0, 4, 0, 1);
  inject_parity();
  doorbell(1'b0, 29, 1);
  settle();
  doorbell(1'b1, 29);
  settle();
  if (m_obj[29].mode != MODE_OFF) fail("model of ring 29 not off after the parity errors");
endtask

// Rewriting a ring as credit and back flushes the parked takes each time
task automatic test_ring_mode_change();
  configure(30, MODE_RING, 0, 4, 0, 1);
  core(OP_OBJ_TAKE, 30, 2);
  core(OP_OBJ_TAKE, 30, 1);
  settle();
  command_write(30, MODE_CREDIT, 0, 4);
  settle();
  core(OP_OBJ_TAKE, 30, 3);
  core(OP_OBJ_POST, 30, 1);
  core(OP_OBJ_READ, 30);
  settle();
  command_write(30, MODE_RING, 1, 4, 0, 2);
  settle();
  core(OP_OBJ_TAKE, 30, 2);
  core(OP_OBJ_TAKE, 30, 1);
  core(OP_OBJ_POST, 30, 2);
  core(OP_OBJ_READ, 30);
  settle();
  expect_state("ring again", 30, MODE_RING, 0, 0);
  expect_head("ring again", 30, 1);
  if (tally_wake != 5) fail($sformatf("%0d of 5 takes answered", tally_wake));
endtask

// Back-to-back operations on one ring take the record from the pipeline
task automatic test_ring_bypass();
  int bypassed;
  set_flow(100, 100, 0, 0);
  configure(31, MODE_RING, 0, 7, 0, 5);
  bypassed = 0;
  fork
    begin
      repeat (6) begin
        core(OP_OBJ_POST, 31, 3);
        core(OP_OBJ_TAKE, 31, 2);
        core(OP_OBJ_TRY_TAKE, 31, 1);
        core(OP_OBJ_READ, 31);
        core(OP_OBJ_TAKE, 31, 2);
        core(OP_OBJ_TAKE, 31, 1);
        core(OP_OBJ_POST, 31, 3);
      end
      settle();
      repeat (8) begin
        doorbell(1'b0, 31, 2);
        doorbell(1'b1, 31);
        doorbell(1'b0, 31, 1);
      end
      settle();
    end
    begin
      repeat (3000) begin
        @(posedge clk);
        if (dut.read_valid && dut.read_bypass) bypassed++;
      end
    end
  join_any
  disable fork;
  if (bypassed < 40) fail($sformatf("only %0d operations took the bypass", bypassed));
endtask

task automatic test_ring_random();
  random_rings = 1'b1;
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
