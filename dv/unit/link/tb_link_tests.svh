// Tests of the link unit testbench, included in tb_link

// The other three clusters, numbered from this one
function automatic int unsigned cluster_after(int unsigned steps_on);
  return (int'(cluster_id) + steps_on) % NumClusters;
endfunction

// Every drop reason, each logged once with the message
task automatic test_drops();
  int unsigned self_id;
  int unsigned a;
  int unsigned b;
  int unsigned d;
  link_msg_t   message;

  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  d       = cluster_after(3);

  // Entry 0 is rooted here with members a and b, entry 1 is a member of a's
  // barrier, entry 2 stays disabled
  write_entry(0, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a) | cluster_bit(b), 5);
  step();
  write_entry(1, 1'b1, a, cluster_bit(self_id) | cluster_bit(a), 9);
  step();

  message = make_message(link_kind_e'(2'd3), self_id, a, 0, 5, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_FORMAT);
  message = make_message(LINK_ARRIVE, d, a, 0, 5, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_FORMAT);

  message = make_message(LINK_ARRIVE, self_id, a, 2, 0, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_DISABLED);
  message = make_message(LINK_RELEASE, self_id, a, 2, 0, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_DISABLED);

  message = make_message(LINK_ARRIVE, self_id, a, 0, 6, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_EPOCH);
  message = make_message(LINK_RELEASE, self_id, a, 1, 8, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_EPOCH);
  message = make_message(LINK_ABORT, self_id, a, 0, 4, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_EPOCH);

  message = make_message(LINK_ARRIVE, self_id, a, 1, 9, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_NOT_ROOT);

  message = make_message(LINK_ARRIVE, self_id, d, 0, 5, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_SOURCE);
  message = make_message(LINK_ARRIVE, self_id, self_id, 0, 5, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_SOURCE);
  message = make_message(LINK_RELEASE, self_id, b, 1, 9, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_SOURCE);
  message = make_message(LINK_RELEASE, self_id, a, 0, 5, 1'b0);
  send(message);
  steps(3);
  expect_drop(message, DROP_SOURCE);

  message = make_message(LINK_ARRIVE, self_id, a, 0, 5, 1'b0);
  send(message);
  steps(3);
  send(message);
  steps(3);
  expect_drop(message, DROP_COUNTED);

  message = make_message(LINK_ARRIVE, self_id, b, 0, 5, 1'b1);
  send(message);
  steps(3);
  expect_drop(message, DROP_GENERATION);

  // A second RELEASE while the first operation is still owed
  op_ready_percent = 0;
  message = make_message(LINK_RELEASE, self_id, a, 1, 9, 1'b0);
  send(message);
  steps(3);
  message.generation = 1'b1;
  send(message);
  steps(3);
  expect_drop(message, DROP_OWED);
  op_ready_percent = 100;
  steps(3);
  expect_op(LINK_OP_RELEASE, 1, 1'b0);

  // A COMPLETE of another generation at the root is logged on the event port
  complete(0, 1'b1);
  steps(3);
  expect_log(LogEvent, ERR_LINK, DROP_GENERATION, addr_t'(make_message(
             LINK_ARRIVE, self_id, self_id, 0, 5, 1'b1)));

  drain();
  expect_no_logs();
  expect_nothing_sent();
  for (int reason = 1; reason <= 9; reason++) begin
    if (reason != 8 && count_drop[reason] == 0) begin
      fail($sformatf("drop reason %0d never seen", reason));
    end
  end
endtask

// A root collects its members and its own completion for several
// generations. The root's COMPLETE meets the last ARRIVE in one cycle.
task automatic collect(int unsigned entry, cluster_mask_t mask, int unsigned epoch,
                       int unsigned generations);
  int unsigned members [$];
  int unsigned self_id;
  self_id = cluster_id;
  for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
    if (mask[cluster] && cluster != self_id) begin
      members.push_back(cluster);
    end
  end
  watch_entry = entry;
  write_entry(entry, 1'b1, self_id, mask, epoch);
  step();
  for (int unsigned generation = 0; generation < generations; generation++) begin
    bit g;
    int unsigned earlier;
    g = generation[0];
    for (int i = 0; i + 1 < members.size(); i++) begin
      send(make_message(LINK_ARRIVE, self_id, members[i], entry, epoch, g));
      steps(2);
      if (!m_state[entry].arrived[members[i]]) begin
        fail($sformatf("ARRIVE from %0d not counted", members[i]));
      end
    end
    earlier = count_both_in_cycle;
    send(make_message(LINK_ARRIVE, self_id, members[members.size()-1], entry, epoch, g));
    step();
    complete(entry, g);
    steps(6);
    if (count_both_in_cycle != earlier + 1) begin
      fail("the last ARRIVE and the root's COMPLETE did not count in one cycle");
    end
    foreach (members[i]) begin
      expect_sent(make_message(LINK_RELEASE, members[i], self_id, entry, epoch, g));
    end
    expect_op(LINK_OP_RELEASE, entry, g);
    if (m_state[entry].generation == g) begin
      fail("generation did not flip");
    end
  end
  drain();
  expect_nothing_sent();
  expect_no_logs();
endtask

task automatic test_root_collect();
  int unsigned self_id;
  self_id = cluster_id;
  collect(3, cluster_bit(self_id) | cluster_bit(cluster_after(1)) | cluster_bit(cluster_after(2)),
          3, 4);
  collect(4, '1, 12, 4);
endtask

// A fast member's ARRIVE of the next generation is counted while the RELEASE
// of the last one is still owed to a slow member behind a held output
task automatic test_fast_member();
  int unsigned self_id;
  int unsigned fast;
  int unsigned slow;
  link_state_t state;
  self_id = cluster_id;
  // The RELEASE to the lower cluster number leaves first
  fast    = (cluster_after(1) < cluster_after(2)) ? cluster_after(1) : cluster_after(2);
  slow    = (cluster_after(1) < cluster_after(2)) ? cluster_after(2) : cluster_after(1);
  watch_entry = 5;
  write_entry(5, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(fast) | cluster_bit(slow), 7);
  step();
  out_ready_percent = 0;
  complete(5, 1'b0);
  step();
  send(make_message(LINK_ARRIVE, self_id, fast, 5, 7, 1'b0));
  steps(2);
  send(make_message(LINK_ARRIVE, self_id, slow, 5, 7, 1'b0));
  steps(4);
  if (!link_out_valid || link_out.destination != fast || m_state[5].owed != cluster_bit(slow)) begin
    fail("RELEASE to the fast member not held in the output with the slow one still owed");
  end
  send(make_message(LINK_ARRIVE, self_id, fast, 5, 7, 1'b1));
  steps(3);
  state = state_of(5);
  if (state.arrived != cluster_bit(
          fast
      ) || state.owed != cluster_bit(
          slow
      ) || state.generation != 1'b1) begin
    fail($sformatf("fast ARRIVE not counted while RELEASE owed: state %h", state));
  end
  if (count_fast_arrive == 0) begin
    fail("fast arrival not seen by the model");
  end
  steps(10);
  out_ready_percent = 100;
  steps(4);
  expect_sent(make_message(LINK_RELEASE, fast, self_id, 5, 7, 1'b0));
  expect_sent(make_message(LINK_RELEASE, slow, self_id, 5, 7, 1'b0));
  expect_op(LINK_OP_RELEASE, 5, 1'b0);

  // The slow member and the root finish generation 1
  send(make_message(LINK_ARRIVE, self_id, slow, 5, 7, 1'b1));
  step();
  complete(5, 1'b1);
  steps(6);
  expect_sent(make_message(LINK_RELEASE, fast, self_id, 5, 7, 1'b1));
  expect_sent(make_message(LINK_RELEASE, slow, self_id, 5, 7, 1'b1));
  expect_op(LINK_OP_RELEASE, 5, 1'b1);
  drain();
  expect_nothing_sent();
  expect_no_logs();
endtask

// An abort triggered at the root: every member gets an ABORT, and the
// release operation still owed is dropped
task automatic test_abort_root();
  int unsigned self_id;
  int unsigned a;
  int unsigned b;
  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  write_entry(6, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a) | cluster_bit(b), 2);
  step();
  write_entry(7, 1'b1, a, cluster_bit(self_id) | cluster_bit(a), 2);
  step();

  // Entry 7 holds the operation register, so entry 6's release waits
  op_ready_percent = 0;
  send(make_message(LINK_RELEASE, self_id, a, 7, 2, 1'b1));
  steps(4);
  out_ready_percent = 0;
  send(make_message(LINK_ARRIVE, self_id, a, 6, 2, 1'b0));
  step();
  send(make_message(LINK_ARRIVE, self_id, b, 6, 2, 1'b0));
  step();
  complete(6, 1'b0);
  steps(3);
  watch_entry = 6;
  if (!m_state[6].local_owed || m_state[6].owed == '0) begin
    fail("entry 6 did not complete");
  end
  trigger(6);
  steps(3);
  if (m_state[6].local_owed || m_cfg[6].enable || !m_state[6].owed_abort ||
      m_state[6].owed != (cluster_bit(
          a
      ) | cluster_bit(
          b
      ))) begin
    fail($sformatf("trigger at the root: state %h", state_of(6)));
  end
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(6));
  out_ready_percent = 100;
  op_ready_percent  = 100;
  drain();
  expect_op(LINK_OP_RELEASE, 7, 1'b1);
  if (ops_taken.size() != 0) begin
    fail($sformatf("cancelled operation %h was sent", ops_taken[0]));
  end
  // The RELEASE to the lower member had reached the output register
  expect_sent(make_message(LINK_RELEASE, (a < b) ? a : b, self_id, 6, 2, 1'b0));
  expect_sent(make_message(LINK_ABORT, a, self_id, 6, 2, 1'b0));
  expect_sent(make_message(LINK_ABORT, b, self_id, 6, 2, 1'b0));
  expect_nothing_sent();
  expect_no_logs();
endtask

// An abort triggered at a member replaces its owed ARRIVE
task automatic test_abort_member();
  int unsigned self_id;
  int unsigned a;
  int unsigned b;
  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  write_entry(8, 1'b1, a, cluster_bit(self_id) | cluster_bit(a), 11);
  step();
  write_entry(9, 1'b1, b, cluster_bit(self_id) | cluster_bit(b), 11);
  step();
  watch_entry       = 8;

  // Entry 9's ARRIVE holds the output register
  out_ready_percent = 0;
  complete(9, 1'b1);
  steps(3);
  complete(8, 1'b0);
  steps(2);
  if (m_state[8].owed != cluster_bit(a) || m_state[8].owed_abort) begin
    fail("ARRIVE of entry 8 not owed");
  end
  trigger(8);
  steps(2);
  if (m_state[8].owed != cluster_bit(a) || !m_state[8].owed_abort || m_cfg[8].enable) begin
    fail($sformatf("trigger at a member: state %h", state_of(8)));
  end
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(8));
  out_ready_percent = 100;
  drain();
  expect_sent(make_message(LINK_ARRIVE, b, self_id, 9, 11, 1'b1));
  expect_sent(make_message(LINK_ABORT, a, self_id, 8, 11, 1'b0));
  expect_nothing_sent();
  if (ops_taken.size() != 0) begin
    fail("a triggered abort sent a local operation");
  end
  expect_no_logs();
endtask

// A received ABORT at the root and at a member
task automatic test_abort_received();
  int unsigned self_id;
  int unsigned a;
  int unsigned b;
  int unsigned d;
  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  d       = cluster_after(3);

  // At the root every other member but the sender gets the ABORT
  write_entry(10, 1'b1, self_id, '1, 4);
  step();
  watch_entry = 10;
  send(make_message(LINK_ARRIVE, self_id, b, 10, 4, 1'b0));
  steps(2);
  send(make_message(LINK_ABORT, self_id, a, 10, 4, 1'b0));
  steps(3);
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(10));
  drain();
  expect_sent(make_message(LINK_ABORT, b, self_id, 10, 4, 1'b0));
  expect_sent(make_message(LINK_ABORT, d, self_id, 10, 4, 1'b0));
  expect_nothing_sent();
  expect_op(LINK_OP_ABORT, 10, 1'b0);

  // At a member the owed ARRIVE goes, and the ABORT operation follows a
  // RELEASE operation already presented to the engine
  write_entry(11, 1'b1, a, cluster_bit(self_id) | cluster_bit(a) | cluster_bit(b), 13);
  step();
  watch_entry       = 11;
  op_ready_percent  = 0;
  out_ready_percent = 0;
  write_entry(12, 1'b1, b, cluster_bit(self_id) | cluster_bit(b), 13);
  step();
  complete(12, 1'b0);
  steps(2);
  send(make_message(LINK_RELEASE, self_id, a, 11, 13, 1'b0));
  steps(4);
  if (!op_valid || op.barrier != 11) begin
    fail("RELEASE operation not presented");
  end
  complete(11, 1'b1);
  steps(2);
  send(make_message(LINK_ABORT, self_id, b, 11, 13, 1'b0));
  steps(3);
  if (m_state[11].owed != '0 || !m_state[11].local_owed || !m_state[11].local_abort) begin
    fail($sformatf("ABORT at a member: state %h", state_of(11)));
  end
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(11));
  if (count_detached == 0) begin
    fail("presented RELEASE was not detached");
  end
  op_ready_percent  = 100;
  out_ready_percent = 100;
  drain();
  expect_op(LINK_OP_RELEASE, 11, 1'b0);
  expect_op(LINK_OP_ABORT, 11, 1'b0);
  expect_sent(make_message(LINK_ARRIVE, b, self_id, 12, 13, 1'b0));
  expect_nothing_sent();
  expect_no_logs();
endtask

// An ABORT for an entry already disabled with the same epoch is ignored
task automatic test_abort_ignored();
  int unsigned self_id;
  int unsigned a;
  self_id = cluster_id;
  a       = cluster_after(1);
  write_entry(13, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a), 6);
  step();
  watch_entry = 13;
  trigger(13);
  steps(3);
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(13));
  send(make_message(LINK_ABORT, self_id, a, 13, 6, 1'b0));
  steps(3);
  send(make_message(LINK_ABORT, self_id, a, 13, 7, 1'b0));
  steps(3);
  expect_drop(make_message(LINK_ABORT, self_id, a, 13, 7, 1'b0), DROP_EPOCH);
  // An entry never written has epoch 0
  send(make_message(LINK_ABORT, self_id, a, 14, 0, 1'b0));
  steps(3);
  // A trigger and a COMPLETE on a disabled entry do nothing
  trigger(14);
  steps(2);
  complete(13, 1'b0);
  steps(2);
  drain();
  if (count_abort_ignored != 2) begin
    fail($sformatf("%0d ABORTs ignored, expected 2", count_abort_ignored));
  end
  expect_sent(make_message(LINK_ABORT, a, self_id, 13, 6, 1'b0));
  expect_nothing_sent();
  expect_no_logs();
  if (ops_taken.size() != 0) begin
    fail("an ignored ABORT started a local operation");
  end
endtask

// Every member of a mask other than this cluster, lowest first
function automatic void members_of(cluster_mask_t mask, ref int unsigned members[$]);
  members.delete();
  for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
    if (mask[cluster] && cluster != cluster_id) begin
      members.push_back(cluster);
    end
  end
endfunction

// Collect one generation at the root with the link output held, so the
// RELEASE to the lowest member waits in the output register and the others
// stay owed in the table
task automatic collect_held(int unsigned entry, cluster_mask_t mask, int unsigned epoch,
                            ref int unsigned members[$]);
  cluster_mask_t in_table;
  members_of(mask, members);
  watch_entry = entry;
  write_entry(entry, 1'b1, cluster_id, mask, epoch);
  step();
  out_ready_percent = 0;
  foreach (members[i]) begin
    send(make_message(LINK_ARRIVE, cluster_id, members[i], entry, epoch, 1'b0));
    steps(2);
  end
  complete(entry, 1'b0);
  steps(4);
  in_table = mask & ~cluster_bit(cluster_id) & ~cluster_bit(members[0]);
  if (!link_out_valid || link_out.kind != LINK_RELEASE || link_out.destination != members[0] ||
      m_state[entry].owed != in_table || m_state[entry].owed_abort) begin
    fail($sformatf("RELEASEs of entry %0d not held: state %h", entry, state_of(entry)));
  end
endtask

// An ABORT from a member with the current epoch reaches the root while it
// still owes RELEASEs behind a held output. The owed RELEASEs give way to
// ABORTs for every member but the sender, a RELEASE already in the output
// register or sent still counts, and the abort operation follows the
// release operation.
task automatic test_root_abort_owed();
  int unsigned   members [$];
  cluster_mask_t expected;

  // Three members, the sender's RELEASE still in the table
  collect_held(2, '1, 9, members);
  steps(2);
  expect_op(LINK_OP_RELEASE, 2, 1'b0);
  send(make_message(LINK_ABORT, cluster_id, members[2], 2, 9, 1'b0));
  steps(3);
  expected = cluster_bit(members[0]) | cluster_bit(members[1]);
  if (m_cfg[2].enable || m_state[2].owed != expected || !m_state[2].owed_abort ||
      !m_state[2].local_owed || !m_state[2].local_abort || !link_out_valid ||
      link_out.kind != LINK_RELEASE || link_out.destination != members[0]) begin
    fail($sformatf("ABORT at the root with RELEASEs owed: state %h", state_of(2)));
  end
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(2));
  out_ready_percent = 100;
  drain();
  expect_sent(make_message(LINK_RELEASE, members[0], cluster_id, 2, 9, 1'b0));
  expect_sent(make_message(LINK_ABORT, members[0], cluster_id, 2, 9, 1'b0));
  expect_sent(make_message(LINK_ABORT, members[1], cluster_id, 2, 9, 1'b0));
  expect_nothing_sent();
  expect_op(LINK_OP_ABORT, 2, 1'b0);
  if (ops_taken.size() != 0) begin
    fail($sformatf("extra operation %h", ops_taken[0]));
  end

  // Three members, one RELEASE sent and one in the output register before
  // the ABORT from the member already released. The release operation is
  // still presented to the engine, so it is detached and runs first.
  op_ready_percent = 0;
  collect_held(5, '1, 3, members);
  out_ready_percent = 100;
  step();
  out_ready_percent = 0;
  if (sent.size() != 1 || !link_out_valid || link_out.destination != members[1] ||
      m_state[5].owed != cluster_bit(members[2])) begin
    fail($sformatf("first RELEASE of entry 5 did not leave alone: state %h", state_of(5)));
  end
  send(make_message(LINK_ABORT, cluster_id, members[0], 5, 3, 1'b0));
  steps(3);
  expected = cluster_bit(members[1]) | cluster_bit(members[2]);
  if (m_cfg[5].enable || m_state[5].owed != expected || !m_state[5].owed_abort ||
      !m_state[5].local_owed || !m_state[5].local_abort) begin
    fail($sformatf("ABORT at the root after one RELEASE: state %h", state_of(5)));
  end
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(5));
  steps(5);
  out_ready_percent = 100;
  op_ready_percent  = 100;
  drain();
  expect_sent(make_message(LINK_RELEASE, members[0], cluster_id, 5, 3, 1'b0));
  expect_sent(make_message(LINK_RELEASE, members[1], cluster_id, 5, 3, 1'b0));
  expect_sent(make_message(LINK_ABORT, members[1], cluster_id, 5, 3, 1'b0));
  expect_sent(make_message(LINK_ABORT, members[2], cluster_id, 5, 3, 1'b0));
  expect_nothing_sent();
  expect_op(LINK_OP_RELEASE, 5, 1'b0);
  expect_op(LINK_OP_ABORT, 5, 1'b0);

  // Two members, the ABORT from the one still owed in the table, so only
  // the member whose RELEASE is in the output register gets an ABORT
  collect_held(7, cluster_bit(cluster_id) | cluster_bit(cluster_after(1)) |
               cluster_bit(cluster_after(3)), 14, members);
  send(make_message(LINK_ABORT, cluster_id, members[1], 7, 14, 1'b0));
  steps(3);
  if (m_state[7].owed != cluster_bit(members[0]) || !m_state[7].owed_abort) begin
    fail($sformatf("ABORT at the root of two members: state %h", state_of(7)));
  end
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(7));
  out_ready_percent = 100;
  drain();
  expect_sent(make_message(LINK_RELEASE, members[0], cluster_id, 7, 14, 1'b0));
  expect_sent(make_message(LINK_ABORT, members[0], cluster_id, 7, 14, 1'b0));
  expect_nothing_sent();
  expect_op(LINK_OP_RELEASE, 7, 1'b0);
  expect_op(LINK_OP_ABORT, 7, 1'b0);
  if (ops_taken.size() != 0) begin
    fail($sformatf("extra operation %h", ops_taken[0]));
  end
  if (count_abort_received != 3) begin
    fail($sformatf("%0d ABORTs received, expected 3", count_abort_received));
  end
  expect_no_logs();
endtask

// A register write clears the entry, and a message or event in the cycle of
// the write is judged against the written entry
task automatic test_write_clears();
  int unsigned self_id;
  int unsigned a;
  int unsigned b;
  link_msg_t   old_release;
  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  write_entry(15, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a) | cluster_bit(b), 1);
  step();
  watch_entry       = 15;
  out_ready_percent = 0;
  op_ready_percent  = 0;
  complete(15, 1'b0);
  step();
  send(make_message(LINK_ARRIVE, self_id, a, 15, 1, 1'b0));
  steps(2);
  send(make_message(LINK_ARRIVE, self_id, b, 15, 1, 1'b0));
  steps(4);
  // RELEASE to a waits in the output register, to b in the table
  old_release = link_out;
  if (!link_out_valid || m_state[15].owed == '0 || !m_state[15].local_owed) begin
    fail("entry 15 did not complete");
  end

  // A COMPLETE and an ARRIVE of the new epoch in the cycle of the write
  send(make_message(LINK_ARRIVE, self_id, a, 15, 2, 1'b0));
  step();
  write_entry(15, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a) | cluster_bit(b), 2);
  complete(15, 1'b0);
  step();
  if (m_state[15].arrived != (cluster_bit(
          self_id
      ) | cluster_bit(
          a
      )) || m_state[15].owed != '0 || m_state[15].local_owed) begin
    fail($sformatf("write in the cycle of the inputs: state %h", state_of(15)));
  end
  steps(4);
  out_ready_percent = 100;
  op_ready_percent  = 100;
  drain();
  // The message already in the output register leaves with the old epoch,
  // and the operation presented earlier the write still runs
  expect_sent(old_release);
  expect_nothing_sent();
  expect_op(LINK_OP_RELEASE, 15, 1'b0);
  if (ops_taken.size() != 0) begin
    fail("operation owed earlier the write was sent");
  end
  expect_no_logs();
endtask

// LINK_STATE fields, and a read of them through the register port
function automatic link_state_t state_value(bit generation, cluster_mask_t arrived,
                                           cluster_mask_t owed, bit owed_abort, bit local_owed,
                                           bit local_abort, bit local_generation);
  link_state_t state;
  state.generation       = generation;
  state.arrived          = arrived;
  state.owed             = owed;
  state.owed_abort       = owed_abort;
  state.local_owed       = local_owed;
  state.local_abort      = local_abort;
  state.local_generation = local_generation;
  return state;
endfunction

task automatic expect_state(int unsigned entry, link_state_t expected, string what);
  watch_entry = entry;
  step();
  if (reg_state !== expected) begin
    fail($sformatf("%s: LINK_STATE[%0d] %h, expected %h", what, entry, reg_state, expected));
  end
endtask

// An event driven for the next edge takes effect before drain looks
task automatic settle();
  step();
  drain();
endtask

// What LINK_STATE keeps once nothing is owed: the fields of the last operation
// after it was taken, and after an abort everything the abort left, until the
// next register write
task automatic test_state_kept();
  int unsigned   self_id;
  int unsigned   a;
  cluster_mask_t pair;
  cluster_mask_t three;
  link_msg_t     message;
  self_id = cluster_id;
  a       = cluster_after(1);
  pair    = cluster_bit(self_id) | cluster_bit(a);
  three   = pair | cluster_bit(cluster_after(2));

  // Root: two generations, then one member and the root counted before an
  // abort starts here
  write_entry(0, 1'b1, self_id, three, 3);
  step();
  expect_state(0, '0, "root written");
  for (int unsigned generation = 0; generation < 2; generation++) begin
    send(make_message(LINK_ARRIVE, self_id, a, 0, 3, generation[0]));
    send(make_message(LINK_ARRIVE, self_id, cluster_after(2), 0, 3, generation[0]));
    complete(0, generation[0]);
    settle();
    expect_op(LINK_OP_RELEASE, 0, generation[0]);
  end
  sent.delete();
  expect_state(0, state_value(0, '0, '0, 0, 0, 0, 1), "root after its release of generation 1");
  send(make_message(LINK_ARRIVE, self_id, a, 0, 3, 1'b0));
  complete(0, 1'b0);
  settle();
  trigger(0);
  settle();
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(0));
  expect_sent(make_message(LINK_ABORT, a, self_id, 0, 3, 1'b0));
  expect_sent(make_message(LINK_ABORT, cluster_after(2), self_id, 0, 3, 1'b0));
  expect_state(0, state_value(0, pair, '0, 1, 0, 0, 1), "root after an abort started there");

  // Nothing that reaches a disabled entry changes it
  message = make_message(LINK_ARRIVE, self_id, cluster_after(2), 0, 3, 1'b0);
  send(message);
  complete(0, 1'b0);
  send(make_message(LINK_ABORT, self_id, a, 0, 3, 1'b0));
  trigger(0);
  settle();
  expect_drop(message, DROP_DISABLED);
  expect_state(0, state_value(0, pair, '0, 1, 0, 0, 1), "root after traffic on the disabled entry");
  write_entry(0, 1'b0, self_id, three, 3);
  expect_state(0, '0, "root rewritten after the abort");

  // Member: two released generations, then an ABORT received after the
  // next ARRIVE has left
  write_entry(1, 1'b1, a, pair, 5);
  step();
  for (int unsigned generation = 0; generation < 2; generation++) begin
    complete(1, generation[0]);
    settle();
    expect_sent(make_message(LINK_ARRIVE, a, self_id, 1, 5, generation[0]));
    send(make_message(LINK_RELEASE, self_id, a, 1, 5, generation[0]));
    settle();
    expect_op(LINK_OP_RELEASE, 1, generation[0]);
  end
  expect_state(1, state_value(1, '0, '0, 0, 0, 0, 1), "member after the release of generation 1");
  complete(1, 1'b0);
  settle();
  expect_sent(make_message(LINK_ARRIVE, a, self_id, 1, 5, 1'b0));
  send(make_message(LINK_ABORT, self_id, a, 1, 5, 1'b0));
  settle();
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(1));
  expect_op(LINK_OP_ABORT, 1, 1'b0);
  expect_state(1, state_value(0, '0, '0, 0, 0, 1, 1), "member after a received ABORT");

  // Member: an abort starts here while the release of generation 1 is
  // presented to the engine, so that release still runs
  write_entry(2, 1'b1, a, pair, 6);
  step();
  complete(2, 1'b0);
  settle();
  send(make_message(LINK_RELEASE, self_id, a, 2, 6, 1'b0));
  settle();
  expect_op(LINK_OP_RELEASE, 2, 1'b0);
  complete(2, 1'b1);
  settle();
  op_ready_percent = 0;
  send(make_message(LINK_RELEASE, self_id, a, 2, 6, 1'b1));
  steps(4);
  trigger(2);
  steps(2);
  expect_state(2, state_value(1, '0, '0, 1, 1, 0, 1), "member with a detached release");
  op_ready_percent = 100;
  settle();
  expect_op(LINK_OP_RELEASE, 2, 1'b1);
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(2));
  sent.delete();
  expect_state(2, state_value(1, '0, '0, 1, 0, 0, 1), "member after an abort started there");

  // Root of two: an ABORT from the other member leaves nothing to send
  write_entry(3, 1'b1, self_id, pair, 7);
  step();
  send(make_message(LINK_ARRIVE, self_id, a, 3, 7, 1'b0));
  send(make_message(LINK_ABORT, self_id, a, 3, 7, 1'b0));
  settle();
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(3));
  expect_op(LINK_OP_ABORT, 3, 1'b0);
  expect_state(3, state_value(0, cluster_bit(a), '0, 1, 0, 1, 0),
               "root of two after a received ABORT");

  // A write while a release is presented: LOCAL_OWED shows the release until
  // the engine takes it, and then the entry reads 0
  write_entry(4, 1'b1, self_id, pair, 8);
  step();
  send(make_message(LINK_ARRIVE, self_id, a, 4, 8, 1'b0));
  complete(4, 1'b0);
  settle();
  expect_op(LINK_OP_RELEASE, 4, 1'b0);
  op_ready_percent = 0;
  send(make_message(LINK_ARRIVE, self_id, a, 4, 8, 1'b1));
  complete(4, 1'b1);
  steps(6);
  write_entry(4, 1'b0, self_id, pair, 8);
  step();
  expect_state(4, state_value(0, '0, '0, 0, 1, 0, 1), "release presented before a write");
  op_ready_percent = 100;
  settle();
  expect_op(LINK_OP_RELEASE, 4, 1'b1);
  sent.delete();
  expect_state(4, '0, "after the presented release ran");

  // An ABORT operation presented to the engine holds a write off until the
  // engine takes it
  write_entry(5, 1'b1, a, pair, 9);
  step();
  for (int unsigned generation = 0; generation < 2; generation++) begin
    complete(5, generation[0]);
    settle();
    send(make_message(LINK_RELEASE, self_id, a, 5, 9, generation[0]));
    settle();
    expect_op(LINK_OP_RELEASE, 5, generation[0]);
  end
  op_ready_percent = 0;
  send(make_message(LINK_ABORT, self_id, a, 5, 9, 1'b0));
  steps(4);
  expect_state(5, state_value(1, '0, '0, 0, 1, 1, 1), "ABORT operation presented");
  write_entry(5, 1'b0, a, pair, 9);
  steps(4);
  if (!write_pending) begin
    fail("write done while an ABORT operation was presented");
  end
  expect_state(5, state_value(1, '0, '0, 0, 1, 1, 1), "write held off by an ABORT operation");
  op_ready_percent = 100;
  settle();
  expect_op(LINK_OP_ABORT, 5, 1'b0);
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(5));
  sent.delete();
  expect_state(5, '0, "written once the ABORT operation ran");

  expect_nothing_sent();
  expect_no_logs();
  if (ops_taken.size() != 0) begin
    fail($sformatf("extra operation %h", ops_taken[0]));
  end
endtask

// Latency from the local completion to ARRIVE and from the last ARRIVE to
// the first RELEASE, with the output free
task automatic test_budgets();
  int unsigned self_id;
  int unsigned a;
  longint      start;
  longint      arrive_cycles;
  longint      release_cycles;
  longint      operation_cycles;
  self_id = cluster_id;
  a       = cluster_after(1);
  write_entry(1, 1'b1, a, cluster_bit(self_id) | cluster_bit(a), 3);
  step();
  write_entry(2, 1'b1, self_id, cluster_bit(self_id) | cluster_bit(a), 3);
  step();
  steps(2);

  complete(1, 1'b0);
  start = cycle;
  step();
  while (!(link_out_valid && link_out.kind == LINK_ARRIVE && link_out.barrier == 1)) begin
    step();
  end
  arrive_cycles = cycle - start;
  steps(3);

  complete(2, 1'b0);
  steps(3);
  send(make_message(LINK_ARRIVE, self_id, a, 2, 3, 1'b0));
  step();
  start = in_taken_cycle;
  while (!(link_out_valid && link_out.kind == LINK_RELEASE && link_out.barrier == 2)) begin
    step();
  end
  release_cycles = cycle - start;
  steps(3);

  send(make_message(LINK_RELEASE, self_id, a, 1, 3, 1'b0));
  step();
  start = in_taken_cycle;
  while (!(op_valid && op.kind == LINK_OP_RELEASE && op.barrier == 1)) begin
    step();
  end
  operation_cycles = cycle - start;
  drain();

  $display("METRIC link_complete_to_arrive %0d cycles target <= %0d %s", arrive_cycles,
           ArriveBudget, (arrive_cycles <= ArriveBudget) ? "PASS" : "FAIL");
  $display("METRIC link_arrive_to_release %0d cycles target <= %0d %s", release_cycles,
           ReleaseBudget, (release_cycles <= ReleaseBudget) ? "PASS" : "FAIL");
  $display("RELEASE taken to operation valid: %0d cycles", operation_cycles);
endtask

// Register writes with strobes left out, refused values, and the wait for an
// owed abort: ABORTs behind a held link output and an abort operation behind
// a busy engine
task automatic test_write_merge();
  int unsigned   self_id;
  int unsigned   a;
  int unsigned   b;
  int unsigned   waited;
  cluster_mask_t pair;
  cluster_mask_t three;
  link_cfg_t     expected;
  self_id = cluster_id;
  a       = cluster_after(1);
  b       = cluster_after(2);
  pair    = cluster_bit(self_id) | cluster_bit(a);
  three   = pair | cluster_bit(b);

  // Only EPOCH written, then only MASK, then ENABLE and ROOT
  watch_entry = 6;
  write_entry(6, 1'b1, self_id, three, 3);
  step();
  write_request(6, make_cfg(1'b0, a, 4'h0, 11), keep_of(3'b100));
  step();
  expected = make_cfg(1'b1, self_id, three, 3);
  expected.epoch = 4'd11;
  if (m_cfg[6] !== expected || reg_cfg !== expected) begin
    fail($sformatf("EPOCH alone: entry %h, expected %h", reg_cfg, expected));
  end
  write_request(6, make_cfg(1'b0, a, pair, 0), keep_of(3'b010));
  step();
  expected.mask = pair;
  if (m_cfg[6] !== expected) begin
    fail($sformatf("MASK alone: entry %h, expected %h", m_cfg[6], expected));
  end
  write_request(6, make_cfg(1'b0, a, 4'h0, 0), keep_of(3'b001));
  step();
  expected.enable = 1'b0;
  expected.root   = cluster_id_t'(a);
  if (m_cfg[6] !== expected) begin
    fail($sformatf("ENABLE and ROOT alone: entry %h, expected %h", m_cfg[6], expected));
  end

  // Refused: the value left is enabled without this cluster or the root
  waited = count_write_refused;
  write_entry(6, 1'b1, a, cluster_bit(a), 5);
  step();
  write_request(6, make_cfg(1'b1, b, 4'h0, 0), keep_of(3'b001));
  step();
  write_request(6, make_cfg(1'b1, a, cluster_bit(a), 0), keep_of(3'b011));
  step();
  if (count_write_refused != waited + 3 || m_cfg[6] !== expected) begin
    fail($sformatf("refused writes: %0d refused, entry %h", count_write_refused - waited,
                   m_cfg[6]));
  end

  // ENABLE over a mask that lacks the root is refused, while the same
  // write over a full mask is taken
  write_request(6, make_cfg(1'b0, 0, cluster_bit(self_id), 0), keep_of(3'b010));
  step();
  write_request(6, make_cfg(1'b1, a, 4'h0, 0), keep_of(3'b001));
  step();
  if (m_cfg[6].enable) begin
    fail("ENABLE taken over a mask without the root");
  end
  write_request(6, make_cfg(1'b0, 0, three, 0), keep_of(3'b010));
  step();
  write_request(6, make_cfg(1'b1, self_id, 4'h0, 0), keep_of(3'b001));
  step();
  expected = make_cfg(1'b1, self_id, three, 11);
  if (m_cfg[6] !== expected) begin
    fail($sformatf("ENABLE over a full mask: entry %h, expected %h", m_cfg[6], expected));
  end

  // An abort at the root with the link output held: the write waits until
  // the last ABORT has entered the output register
  out_ready_percent = 0;
  trigger(6);
  steps(2);
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(6));
  write_request(6, make_cfg(1'b1, self_id, three, 12), keep_of(3'b100));
  waited = count_write_waits;
  steps(10);
  if (!write_pending || m_state[6].owed == '0 || count_write_waits != waited + 10) begin
    fail($sformatf("write not held off by owed ABORTs: state %h", state_of(6)));
  end
  out_ready_percent = 100;
  drain();
  expect_sent(make_message(LINK_ABORT, a, self_id, 6, 11, 1'b0));
  expect_sent(make_message(LINK_ABORT, b, self_id, 6, 11, 1'b0));
  expected = make_cfg(1'b0, self_id, three, 12);
  if (m_cfg[6] !== expected) begin
    fail($sformatf("write after the ABORTs: entry %h, expected %h", m_cfg[6], expected));
  end

  // A received ABORT at a member with the engine busy: the write waits for
  // the abort operation, and EPOCH alone keeps the entry disabled
  write_entry(7, 1'b1, a, pair, 4);
  step();
  watch_entry      = 7;
  op_ready_percent = 0;
  send(make_message(LINK_ABORT, self_id, a, 7, 4, 1'b0));
  steps(3);
  write_request(7, make_cfg(1'b1, 0, 4'h0, 5), keep_of(3'b100));
  waited = count_write_waits;
  steps(6);
  if (!write_pending || count_write_waits != waited + 6) begin
    fail("write not held off by the abort operation");
  end
  op_ready_percent = 100;
  drain();
  expect_op(LINK_OP_ABORT, 7, 1'b0);
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(7));
  expected = make_cfg(1'b0, a, pair, 5);
  if (m_cfg[7] !== expected) begin
    fail($sformatf("EPOCH after the abort: entry %h, expected %h", m_cfg[7], expected));
  end

  // A trigger in the cycle of a write that keeps ENABLE acts on the written
  // value
  write_entry(8, 1'b1, a, pair, 2);
  step();
  write_request(8, make_cfg(1'b0, 0, 4'h0, 3), keep_of(3'b100));
  trigger(8);
  settle();
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(8));
  expect_sent(make_message(LINK_ABORT, a, self_id, 8, 3, 1'b0));
  if (m_cfg[8] !== make_cfg(1'b0, a, pair, 3)) begin
    fail($sformatf("trigger in the cycle of a write: entry %h", m_cfg[8]));
  end

  // A trigger and a received ABORT in the cycle after the write, while the
  // answer is out, act on the written entry
  watch_entry = 9;
  write_entry(9, 1'b1, self_id, pair, 6);
  step();
  if (!cfg_write_done) begin
    fail("no answer in the cycle after the write");
  end
  trigger(9);
  settle();
  expect_log(LogEvent, ERR_ABORT, DROP_NONE, object_address(9));
  expect_sent(make_message(LINK_ABORT, a, self_id, 9, 6, 1'b0));
  if (m_cfg[9] !== make_cfg(1'b0, self_id, pair, 6)) begin
    fail($sformatf("trigger in the cycle of the answer: entry %h", m_cfg[9]));
  end

  watch_entry = 10;
  write_entry(10, 1'b1, a, pair, 7);
  send(make_message(LINK_ABORT, self_id, a, 10, 7, 1'b0));
  step();
  if (!cfg_write_done) begin
    fail("no answer in the cycle after the write");
  end
  settle();
  expect_log(LogMessage, ERR_ABORT, DROP_NONE, object_address(10));
  expect_op(LINK_OP_ABORT, 10, 1'b0);
  if (m_cfg[10] !== make_cfg(1'b0, a, pair, 7)) begin
    fail($sformatf("ABORT in the cycle of the answer: entry %h", m_cfg[10]));
  end

  if (count_write_merged == 0) begin
    fail("no merged write seen");
  end
  expect_nothing_sent();
  expect_no_logs();
  if (ops_taken.size() != 0) begin
    fail($sformatf("extra operation %h", ops_taken[0]));
  end
endtask

// An entry for random traffic, most often an enabled one
function automatic int unsigned pick_entry();
  int unsigned enabled[$];
  for (int unsigned entry = 0; entry < NumEntries; entry++) begin
    if (m_cfg[entry].enable) begin
      enabled.push_back(entry);
    end
  end
  if (enabled.size() != 0 && chance(85)) begin
    return enabled[rand_below(enabled.size())];
  end
  return rand_below(NumEntries);
endfunction

// Random traffic shaped like the protocol, with wrong epochs, generations and
// sources mixed in, aborts, rewrites and backpressure on both outputs
task automatic random_stimulus();
  int unsigned entry;
  int unsigned root;
  bit          is_root;

  if (!write_pending && chance(5)) begin
    link_cfg_t data;
    entry = rand_below(NumEntries);
    root  = rand_below(NumClusters);
    data = make_cfg(chance(90), root, chance(90) ? random_mask(root) : cluster_mask_t'(rand64()),
                    chance(70) ? (m_cfg[entry].epoch + 1) % 16 : rand_below(16));
    write_request(entry, data, chance(75) ? link_cfg_t'(0) : keep_of(3'(rand64())));
  end

  if (chance(30)) begin
    entry   = pick_entry();
    is_root = model_root(entry);
    if (chance(1)) begin
      trigger(entry);
    end else if (is_root) begin
      complete(entry, chance(85) ? m_state[entry].generation : chance(50));
    end else begin
      complete(entry, chance(80) ? !m_state[entry].generation : chance(50));
    end
  end

  if (!in_pending && chance(45)) begin
    link_msg_t   message;
    int unsigned members [$];
    entry   = rand_below(NumEntries);
    is_root = model_root(entry);
    for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
      if (m_cfg[entry].mask[cluster] && cluster != m_cfg[entry].root) begin
        members.push_back(cluster);
      end
    end
    message.destination = cluster_id;
    message.barrier     = combined_idx_t'(entry);
    message.epoch       = chance(92) ? m_cfg[entry].epoch : epoch_t'(rand64());
    if (is_root) begin
      message.kind = LINK_ARRIVE;
      message.source = (members.size() != 0 && chance(90)) ?
          cluster_id_t'(members[rand_below(members.size())]) : cluster_id_t'(rand64());
      message.generation = chance(85) ? m_state[entry].generation : chance(50);
    end else begin
      message.kind       = chance(85) ? LINK_RELEASE : LINK_ARRIVE;
      message.source     = chance(90) ? m_cfg[entry].root : cluster_id_t'(rand64());
      message.generation = chance(85) ? m_state[entry].generation : chance(50);
    end
    if (chance(1)) begin
      message.kind   = LINK_ABORT;
      message.source = cluster_id_t'(rand64());
    end else if (chance(1)) begin
      message.kind = link_kind_e'(2'd3);
    end else if (chance(1)) begin
      message.destination = cluster_id_t'(rand64());
    end
    in_pending = 1'b1;
    in_message = message;
  end
endtask

// Stall pattern of the link output, drawn once per random test: single low
// cycles in 5 to 30 percent of the cycles outside bursts, and bursts of 5 to 40
// low cycles that start in 0.4 to 1.5 percent of them
task automatic draw_stall_pattern();
  out_ready_percent = 70 + rand_below(26);
  burst_permille    = 4 + rand_below(12);
  $display("stall pattern: %0d percent single low cycles, bursts in %0d per mille",
           100 - out_ready_percent, burst_permille);
endtask

// Every random test must have held the output with a message owed behind it,
// in single cycles and in bursts, or a lost or doubled message would pass
task automatic check_stalls_seen();
  if (count_held_single == 0 || count_held_burst == 0 || count_held_owed == 0) begin
    fail($sformatf(
         "link output held %0d single cycles, %0d in bursts, %0d with more owed",
         count_held_single,
         count_held_burst,
         count_held_owed
         ));
  end
endtask

task automatic random_run(int unsigned cycles, int unsigned resets);
  int unsigned until_reset;
  draw_stall_pattern();
  until_reset = (resets != 0) ? 200 + rand_below(1500) : 0;
  for (int unsigned i = 0; i < cycles; i++) begin
    random_stimulus();
    step();
    if (resets != 0 && --until_reset == 0) begin
      apply_reset(1 + rand_below(4));
      resets--;
      until_reset = 200 + rand_below(1500);
      // An access in the first cycle after reset: the input is not ready yet
      random_stimulus();
      in_pending = 1'b1;
      in_message = make_message(LINK_ARRIVE, cluster_id, cluster_after(1), rand_below(16), 0, 1'b0);
    end
  end
  out_ready_percent = 100;
  op_ready_percent  = 100;
  stall_left        = 0;
  burst_permille    = 0;
  drain();
  check_stalls_seen();
  sent.delete();
  ops_taken.delete();
  logs[0].delete();
  logs[1].delete();
endtask

task automatic test_random();
  op_ready_percent = 20 + rand_below(80);
  random_run(30_000, 0);
  if (count_complete == 0 || count_abort_received == 0 || count_abort_triggered == 0 ||
      count_detached == 0) begin
    fail("random traffic missed completions, aborts or detached operations");
  end
  if (count_write_waits == 0 || count_write_refused == 0 || count_write_merged == 0) begin
    fail("random traffic missed writes that wait, are refused or merge");
  end
endtask

task automatic test_reset_traffic();
  op_ready_percent = 50;
  random_run(20_000, 10);
endtask

task automatic run_test();
  case (test_name)
    "drops":          test_drops();
    "root_collect":   test_root_collect();
    "fast_member":    test_fast_member();
    "abort_root":     test_abort_root();
    "abort_member":   test_abort_member();
    "abort_received": test_abort_received();
    "abort_ignored":  test_abort_ignored();
    "root_abort_owed": test_root_abort_owed();
    "write_clears":   test_write_clears();
    "state_kept":     test_state_kept();
    "write_merge":    test_write_merge();
    "budgets":        test_budgets();
    "random":         test_random();
    "reset_traffic":  test_reset_traffic();
    default: begin
      fail($sformatf("unknown test %s", test_name));
    end
  endcase
endtask
