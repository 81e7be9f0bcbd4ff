// ECC tests of the object engine

function automatic ecc_inject_t one_flip(int position);
  return '{1'b1, record_bit_t'(position), 1'b0, '0};
endfunction

function automatic ecc_inject_t two_flips(int first, int second);
  return '{1'b1, record_bit_t'(first), 1'b1, record_bit_t'(second)};
endfunction

task automatic scrub(int obj);
  op_t op;
  check_index(obj);
  op           = '{PORT_CMD, '0, '0, '0};
  op.cmd       = '0;
  op.cmd.scrub = 1'b1;
  op.cmd.obj   = obj_idx_t'(obj);
  cmd_q.push_back(op);
endtask

// Flips land on the record that a command READ writes back, so the next
// operation on the object reads them from the SRAM
task automatic plant(int obj, ecc_inject_t fields);
  @(negedge clk);
  arm_injection(fields);
  command_read(obj);
  settle();
  if (inject_armed) fail("injection still armed after the write");
endtask

function automatic void expect_corrected(string what, int count);
  if (tally_corrected != count) begin
    fail($sformatf("%s: %0d corrected errors reported, expected %0d", what, tally_corrected,
                   count));
  end
endfunction

// Port events, for the timing and bypass checks
longint hs_log   [$];
longint rsp_log  [$];
longint dbl_log  [$];
longint done_log [$];
int     bypassed;
int     scrubs_squashed;

always @(posedge clk) begin
  if (rst_n) begin
    if ((core_valid && core_ready) || (dbl_valid && dbl_ready) || (cmd_valid && cmd_ready)) begin
      hs_log.push_back(cycle);
    end
    if (rsp_valid && rsp_ready) rsp_log.push_back(cycle);
    if (dbl_rsp_valid) dbl_log.push_back(cycle);
    if (cmd_done) done_log.push_back(cycle);
    if (dut.read_valid && dut.read_bypass && dut.accept) bypassed++;
    if (dut.read_valid && !dut.read_hold && !dut.accept && dut.read_op.op == SOP_SCRUB) begin
      scrubs_squashed++;
    end
  end
end

function automatic void clear_logs();
  hs_log.delete();
  rsp_log.delete();
  dbl_log.delete();
  done_log.delete();
endfunction

// Single errors at sample positions of every field, read from the SRAM by
// operations of every kind
localparam int SinglePositions[25] = '{
    0, 1, 17, 31, 32, 45, 63, 64, 65, 80, 95, 96, 101, 102, 107, 108, 109, 110, 112, 113, 114,
    115, 116, 119, 123
};

task automatic single_case(int obj, int kind, ecc_inject_t fields);
  case (kind)
    0: begin
      configure(obj, MODE_CREDIT, 2, 10);
      core(OP_OBJ_TAKE, obj, 3);
      core(OP_OBJ_TAKE, obj, 3);
      settle();
      plant(obj, fields);
      core(OP_OBJ_POST, obj, 4);
      settle();
      expect_state("post frees two", obj, MODE_CREDIT, 0, 0);
    end
    1: begin
      configure(obj, MODE_CREDIT, 5, 9);
      plant(obj, fields);
      core(OP_OBJ_TAKE, obj, 2);
      core(OP_OBJ_TRY_TAKE, obj, 1);
      settle();
      expect_state("take", obj, MODE_CREDIT, 2, 0);
    end
    2: begin
      configure(obj, MODE_FLAG, 0, 0);
      core(OP_OBJ_WAIT, obj);
      settle();
      plant(obj, fields);
      doorbell(1'b0, obj, 1);
      settle();
      expect_state("set", obj, MODE_FLAG, 1, 0);
    end
    3: begin
      configure(obj, MODE_BARRIER, 1, 3);
      core(OP_OBJ_ARRIVE, obj);
      settle();
      plant(obj, fields);
      doorbell(1'b0, obj);
      settle();
      expect_state("release", obj, MODE_BARRIER, 0, 0);
    end
    4: begin
      configure(obj, MODE_RING, 2, 4, 0, 3);
      plant(obj, fields);
      core(OP_OBJ_TAKE, obj, 2);
      settle();
      core(OP_OBJ_READ, obj);
      doorbell(1'b1, obj);
      settle();
      expect_state("ring take", obj, MODE_RING, 0, 0);
    end
    default: begin
      configure(obj, MODE_CREDIT, 3, 7, 0, 0, 2);
      plant(obj, fields);
      command_read(obj);
      settle();
      plant(obj, fields);
      command_write(obj, MODE_CREDIT, 1, 7, 0, 0, 2);
      settle();
    end
  endcase
endtask

task automatic test_ecc_sram_single();
  int expected;
  expected = 0;
  foreach (SinglePositions[i]) begin
    single_case(40 + i % 20, i % 6, one_flip(SinglePositions[i]));
    expected += (i % 6 == 5) ? 2 : 1;
    expect_corrected($sformatf("bit %0d", SinglePositions[i]), expected);
  end

  // A flip of a code bit beside a flip of an unused bit is a single error
  single_case(60, 1, two_flips(126, 70));
  single_case(61, 0, two_flips(9, 125));
  expect_corrected("with an unused bit", expected + 2);
  if (tally_err != 0) fail($sformatf("%0d errors logged for single errors", tally_err));
  if (tally_status[ST_ERROR] != 0) fail("ERROR status after a single error");
endtask

// Double errors of every pair kind, read from the SRAM with waiters parked
localparam int DoublePairs[8][2] = '{
    '{0, 1},
    '{64, 116},
    '{116, 123},
    '{114, 40},
    '{115, 114},
    '{101, 108},
    '{95, 120},
    '{113, 3}
};

task automatic test_ecc_sram_double();
  foreach (DoublePairs[i]) begin
    int obj;
    int first;
    int second;
    obj    = 20 + i;
    first  = DoublePairs[i][0];
    second = DoublePairs[i][1];
    configure(obj, MODE_CREDIT, 0, 8, 0, 0, 1);
    core(OP_OBJ_TAKE, obj, 2, 1);
    core(OP_OBJ_TAKE, obj, 1, 1);
    settle();
    plant(obj, two_flips(first, second));
    case (i % 4)
      0: core(OP_OBJ_POST, obj, 1, 1);
      1: doorbell(1'b0, obj, 1, 1);
      2: doorbell(1'b1, obj, 0, 1);
      default: command_read(obj);
    endcase
    settle();
    expect_state($sformatf("bits %0d and %0d", first, second), obj, MODE_OFF, 0, 0);

    // The record went off in the domain bits as stored
    command_read(obj);
    core(OP_OBJ_READ, obj, 0, 1);
    settle();
  end
  if (tally_wake != 16) fail($sformatf("%0d of 16 waiters flushed", tally_wake));
  if (last_cmd_state.domain != 2'd1) fail("record off in the wrong domain");
  expect_corrected("double errors", 0);

  // Two flips of one bit cancel
  configure(30, MODE_CREDIT, 4, 8);
  plant(30, two_flips(50, 50));
  plant(30, two_flips(118, 118));
  core(OP_OBJ_TAKE, 30, 1);
  settle();
  expect_state("cancelled flips", 30, MODE_CREDIT, 3, 0);
  expect_corrected("cancelled flips", 0);
endtask

// Injections read by the bypass. DR-26: a post writes object 7 with a single
// flip while a take on object 7 takes its record by the bypass, and the take
// must see the post's count.
task automatic bypass_pair(int obj, ecc_inject_t fields, opcode_e second, count_t amount);
  int bypassed_first;
  bypassed_first = bypassed;
  @(negedge clk);
  arm_injection(fields);
  core(OP_OBJ_POST, obj, 1);
  core(second, obj, amount);
  settle();
  if (bypassed != bypassed_first + 1) begin
    fail($sformatf("object %0d: the second operation missed the bypass", obj));
  end
endtask

task automatic test_ecc_bypass();
  int positions[7] = '{0, 64, 100, 108, 114, 116, 123};
  longint post_rsp;
  longint take_rsp;

  set_flow(100, 100, 0, 0, 0);
  bypassed = 0;
  configure(7, MODE_CREDIT, 3, 10);
  clear_logs();
  bypass_pair(7, one_flip(64), OP_OBJ_TAKE, 1);
  expect_state("DR-26", 7, MODE_CREDIT, 3, 0);
  expect_corrected("DR-26", 1);
  if (hs_log.size() != 2 || rsp_log.size() != 2) begin
    fail("DR-26 sequence did not run as two operations");
  end else begin
    post_rsp = rsp_log[0] - hs_log[0];
    take_rsp = rsp_log[1] - hs_log[1];
    if (hs_log[1] - hs_log[0] != 2 || take_rsp != post_rsp) begin
      fail($sformatf("bypassed correction took time: handshakes %0d apart, responses %0d and %0d",
                     hs_log[1] - hs_log[0], post_rsp, take_rsp));
    end
  end

  // The take wrote a clean word
  core(OP_OBJ_READ, 7);
  settle();
  expect_corrected("read after DR-26", 1);

  // Single errors at sample positions
  foreach (positions[i]) begin
    configure(8, MODE_CREDIT, 2, 10);
    bypass_pair(8, one_flip(positions[i]), (i % 2 == 0) ? OP_OBJ_TAKE : OP_OBJ_READ, 2);
    expect_corrected($sformatf("bypass bit %0d", positions[i]), 2 + i);
  end

  // A single error beside an unused bit, and unused bits alone
  configure(9, MODE_CREDIT, 2, 10);
  bypass_pair(9, two_flips(5, 124), OP_OBJ_TRY_TAKE, 1);
  expect_corrected("bypass with an unused bit", 1 + 7 + 1);
  bypass_pair(9, two_flips(125, 127), OP_OBJ_TAKE, 2);
  expect_corrected("bypass of unused bits", 1 + 7 + 1);

  // Double errors. A domain bit among them stays flipped as stored, on the
  // bypass as on the SRAM path (DR-30).
  configure(10, MODE_CREDIT, 0, 8, 0, 0, 1);
  core(OP_OBJ_TAKE, 10, 3, 1);
  core(OP_OBJ_TAKE, 10, 3, 1);
  settle();
  @(negedge clk);
  arm_injection(two_flips(114, 3));
  core(OP_OBJ_POST, 10, 1, 1);
  core(OP_OBJ_TAKE, 10, 1, 1);
  settle();
  command_read(10);
  core(OP_OBJ_READ, 10, 0, 1);
  settle();
  if (last_cmd_state.domain != 2'd0) fail("bypassed double error lost the flipped domain bit");

  configure(11, MODE_CREDIT, 0, 8, 0, 0, 1);
  core(OP_OBJ_TAKE, 11, 3, 1);
  core(OP_OBJ_TAKE, 11, 3, 1);
  settle();
  plant(11, two_flips(114, 3));
  core(OP_OBJ_TAKE, 11, 1, 1);
  settle();
  command_read(11);
  settle();
  if (last_cmd_state.domain != 2'd0) fail("double error from the SRAM lost the flipped domain bit");

  configure(12, MODE_FLAG, 0, 0);
  core(OP_OBJ_WAIT, 12);
  settle();
  @(negedge clk);
  arm_injection(two_flips(116, 117));
  core(OP_OBJ_CLEAR, 12);
  core(OP_OBJ_SET, 12);
  settle();
  expect_state("bypassed check pair", 12, MODE_OFF, 0, 0);
  expect_corrected("bypassed doubles", 1 + 7 + 1);
  if (bypassed < 12) fail($sformatf("only %0d operations took the bypass", bypassed));
endtask

// A corrected operation completes one cycle late and the later slots shift
// by one. The beats go to four objects back to back.
task automatic beat_round(output longint gaps[$], output longint answers[$]);
  clear_logs();
  @(negedge clk);
  for (int i = 0; i < 4; i++) doorbell(1'b1, 90 + i);
  settle();
  gaps.delete();
  answers.delete();
  if (hs_log.size() != 4 || dbl_log.size() != 4) begin
    fail($sformatf("%0d handshakes and %0d answers of 4 beats", hs_log.size(), dbl_log.size()));
    return;
  end
  for (int i = 0; i < 4; i++) begin
    if (i > 0) gaps.push_back(hs_log[i] - hs_log[i-1]);
    answers.push_back(dbl_log[i] - hs_log[i]);
  end
endtask

task automatic test_ecc_hold_timing();
  longint clean_gaps[$];
  longint clean_answers[$];
  longint gaps[$];
  longint answers[$];
  longint clean_rsp;
  longint clean_done;
  longint clean_scrub;

  set_flow(100, 100, 0, 0, 0);
  for (int i = 0; i < 4; i++) configure(90 + i, MODE_CREDIT, i, 10);
  beat_round(clean_gaps, clean_answers);
  plant(91, one_flip(77));
  beat_round(gaps, answers);
  $display("beat gaps %p answers %p, clean %p %p", gaps, answers, clean_gaps, clean_answers);
  if (clean_gaps != '{2, 2, 2}) fail($sformatf("clean beats %p cycles apart", clean_gaps));
  if (gaps != '{2, 3, 2}) fail($sformatf("beats %p cycles apart around a hold", gaps));
  for (int i = 0; i < 4; i++) begin
    if (answers[i] != clean_answers[i] + longint'(i == 1)) begin
      fail($sformatf("beat %0d answered after %0d cycles, clean %0d", i, answers[i],
                     clean_answers[i]));
    end
  end

  // Core response
  clear_logs();
  core(OP_OBJ_READ, 92);
  settle();
  clean_rsp = rsp_log[0] - hs_log[0];
  plant(92, one_flip(120));
  clear_logs();
  core(OP_OBJ_READ, 92);
  settle();
  if (rsp_log[0] - hs_log[0] != clean_rsp + 1) begin
    fail($sformatf("corrected READ answered after %0d cycles, clean %0d", rsp_log[0] - hs_log[0],
                   clean_rsp));
  end

  // Command and scrub
  clear_logs();
  command_read(93);
  scrub(93);
  settle();
  clean_done  = done_log[0] - hs_log[0];
  clean_scrub = done_log[1] - hs_log[1];
  plant(93, one_flip(2));
  clear_logs();
  command_read(93);
  settle();
  if (done_log[0] - hs_log[0] != clean_done + 1) begin
    fail($sformatf("corrected command done after %0d cycles, clean %0d", done_log[0] - hs_log[0],
                   clean_done));
  end
  plant(93, one_flip(111));
  clear_logs();
  scrub(93);
  settle();
  if (done_log[0] - hs_log[0] != clean_scrub + 1) begin
    fail($sformatf("corrected scrub done after %0d cycles, clean %0d", done_log[0] - hs_log[0],
                   clean_scrub));
  end
  $display("handshake to answer: core READ %0d, OBJ_CMD %0d, scrub %0d cycles, one more corrected",
           clean_rsp, clean_done, clean_scrub);
  expect_corrected("hold timing", 4);
endtask

// A held core READ fills one place of a stalled response queue. The next
// core operation is granted into the last place once the READ has left the
// compute stage, and a third waits until a response leaves.
task automatic test_ecc_last_place();
  int accepted;

  set_flow(100, 100, 0, 0, 0);
  configure(40, MODE_CREDIT, 3, 9);
  configure(41, MODE_CREDIT, 3, 9);
  plant(40, one_flip(9));

  @(negedge clk);
  rsp_ready_pct = 0;
  cycles(2);
  clear_logs();
  core(OP_OBJ_READ, 40);
  while (!rsp_valid) @(negedge clk);
  cycles(4);

  // Last place
  core(OP_OBJ_READ, 41);
  for (int wait_cycles = 0; wait_cycles < 20 && hs_log.size() < 2; wait_cycles++) begin
    @(negedge clk);
  end
  if (hs_log.size() != 2) fail("core READ not granted into the last place of the response queue");

  // Full queue
  core(OP_OBJ_TRY_TAKE, 41, 1);
  cycles(20);
  accepted = hs_log.size();
  if (accepted != 2) fail($sformatf("%0d core operations granted into a queue of 2", accepted));
  if (rsp_log.size() != 0) fail("response taken while the core port is stalled");

  @(negedge clk);
  rsp_ready_pct = 100;
  settle();
  if (rsp_log.size() != 3) fail($sformatf("%0d responses of 3", rsp_log.size()));
  expect_state("last place", 41, MODE_CREDIT, 2, 0);
  expect_corrected("last place", 1);
endtask

// Scrubs of clean, corrected, uncorrectable, off and foreign objects
task automatic test_ecc_scrub();
  configure(32, MODE_CREDIT, 2, 6, 0, 0, 3);
  scrub(32);
  scrub(33);
  settle();
  expect_corrected("clean and off scrubs", 0);

  plant(32, one_flip(33));
  scrub(32);
  settle();
  expect_corrected("corrected scrub", 1);
  scrub(32);
  core(OP_OBJ_READ, 32, 0, 3);
  settle();
  expect_corrected("scrubbed word", 1);

  // Another domain's object and an off object keep everything
  configure(34, MODE_FLAG, 0, 0, 0, 0, 2);
  core(OP_OBJ_WAIT, 34, 0, 2);
  settle();
  scrub(34);
  scrub(35);
  settle();
  doorbell(1'b0, 34, 1, 2);
  settle();
  if (tally_err != 0) fail($sformatf("%0d errors logged by scrubs", tally_err));

  // Uncorrectable, with waiters parked
  configure(36, MODE_CREDIT, 0, 6, 0, 0, 2);
  core(OP_OBJ_TAKE, 36, 1, 2);
  core(OP_OBJ_TAKE, 36, 2, 2);
  settle();
  plant(36, two_flips(70, 90));
  scrub(36);
  settle();
  expect_state("uncorrectable scrub", 36, MODE_OFF, 0, 0);
  if (tally_wake != 3) fail($sformatf("%0d of 3 wakes, two by the scrub", tally_wake));
  scrub(36);
  settle();

  // A kept completer is answered and the barrier aborted
  configure(3, MODE_BARRIER, 0, 2);
  combine(3, 1'b1);
  core(OP_OBJ_ARRIVE, 3);
  core(OP_OBJ_ARRIVE, 3);
  settle();
  if (!m_kept[3].valid) fail("model kept no completer");
  plant(3, two_flips(100, 12));
  scrub(3);
  settle();
  expect_state("scrubbed barrier", 3, MODE_OFF, 0, 0);

  // A scrub carries an armed injection like any operation
  configure(37, MODE_CREDIT, 1, 2);
  @(negedge clk);
  arm_injection(one_flip(99));
  scrub(37);
  settle();
  core(OP_OBJ_TAKE, 37, 1);
  settle();
  expect_corrected("injection carried by a scrub", 2);
  if (tally_err != 2) fail($sformatf("%0d errors logged, expected 2", tally_err));
endtask

// A scrub offered while its object owes a continuation pass is squashed and
// offered again
task automatic test_ecc_scrub_squash();
  set_flow(100, 100, 0, 0, 0);
  scrubs_squashed = 0;
  for (int delay = 0; delay < 6; delay++) begin
    configure(0, MODE_CREDIT, 0, 100);
    configure(1, MODE_CREDIT, 0, 100);
    for (int i = 0; i < 3; i++) core(OP_OBJ_TAKE, 0, 1);
    settle();
    race_obj = 0;
    @(negedge clk);
    for (int i = 0; i < 3; i++) doorbell(1'b0, 1, 0);
    doorbell(1'b0, 0, 3);
    cycles(delay);
    scrub(0);
    settle();
    race_obj = -1;
    expect_state("after the post", 0, MODE_CREDIT, 0, 0);
  end
  if (scrubs_squashed == 0) fail("no scrub was squashed");
  $display("%0d scrubs squashed", scrubs_squashed);
endtask

// OBJ_CMD on flipped records
task automatic test_ecc_commands();
  // An uncorrectable record replaced, with and without waiters
  configure(44, MODE_CREDIT, 0, 5, 0, 0, 1);
  core(OP_OBJ_TAKE, 44, 2, 1);
  settle();
  plant(44, two_flips(6, 7));
  command_write(44, MODE_CREDIT, 3, 5, 0, 0, 1);
  settle();
  configure(45, MODE_FLAG, 0, 0, 0, 0, 2);
  plant(45, two_flips(114, 115));
  command_write(45, MODE_FLAG, 1, 0, 0, 0, 2);
  settle();
  core(OP_OBJ_TRY_TAKE, 44, 1, 1);
  core(OP_OBJ_WAIT, 45, 0, 2);
  settle();

  // An uncorrectable READ loads the off state
  configure(46, MODE_BARRIER, 1, 4);
  plant(46, two_flips(119, 50));
  command_read(46);
  settle();
  if (last_cmd_state.mode != MODE_OFF) fail("command READ of a bad record not off");

  // A corrected domain decides the move
  configure(47, MODE_CREDIT, 1, 4, 0, 0, 1);
  plant(47, one_flip(114));
  command_write(47, MODE_CREDIT, 1, 4, 0, 0, 0);
  settle();
  configure(48, MODE_CREDIT, 1, 4, 0, 0, 1);
  plant(48, one_flip(114));
  command_write(48, MODE_CREDIT, 2, 4, 0, 0, 1);
  settle();
  expect_corrected("corrected writes", 2);
endtask

// Flips of the unused bits are no error
task automatic test_ecc_unused();
  configure(50, MODE_CREDIT, 3, 9);
  for (int bit_index = 124; bit_index < 128; bit_index++) begin
    plant(50, one_flip(bit_index));
    core(OP_OBJ_POST, 50, 1);
    settle();
  end
  plant(50, two_flips(125, 126));
  doorbell(1'b1, 50);
  scrub(50);
  settle();
  @(negedge clk);
  arm_injection(two_flips(127, 124));
  core(OP_OBJ_TAKE, 50, 2);
  core(OP_OBJ_TAKE, 50, 2);
  settle();
  expect_state("unused bits", 50, MODE_CREDIT, 3, 0);
  expect_corrected("unused bits", 0);
  if (tally_err != 0) fail($sformatf("%0d errors logged for unused bits", tally_err));
endtask

// Random traffic with scrubs and injections armed in the cycle of a
// handshake, so that the model and the engine agree on the record they land on
task automatic random_injections(int length, int percent);
  repeat (length) begin
    @(negedge clk);
    if (!inject_armed && !inject_due && $urandom_range(99) < percent &&
        ((core_valid && core_ready) || (dbl_valid && dbl_ready) || (cmd_valid && cmd_ready))) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 70) arm_injection(one_flip($urandom_range(123)));
      else if (pick < 80) arm_injection(two_flips($urandom_range(127), $urandom_range(127, 124)));
      else if (pick < 85) arm_injection(one_flip($urandom_range(127, 124)));
      else arm_injection(two_flips($urandom_range(123), $urandom_range(123)));
    end
  end
endtask

task automatic test_ecc_random();
  random_scrubs = 1'b1;
  for (int round = 0; round < 4; round++) begin
    random_objects = (round == 0) ? 4 : $urandom_range(24, 6);
    random_rings   = round >= 2;
    configure_random_objects();
    set_flow($urandom_range(100, 20), $urandom_range(100, 10), $urandom_range(60), $urandom_range(60
             ), $urandom_range(50));
    cmd_pct = $urandom_range(12, 4);
    fork
      run_random(6000);
      random_injections(6000, 10);
    join
    set_flow(100, 100, 0, 0);
    settle();
    flush_random_objects();
  end
  $display("%0d corrected errors", tally_corrected);
  if (tally_corrected < 20) fail($sformatf("only %0d corrected errors", tally_corrected));
endtask
