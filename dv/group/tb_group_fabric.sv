// Cluster link fabric: delivers each message once to its destination, late and out of order

module tb_group_fabric
  import asu_pkg::*;
  import tb_group_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [NumClusters-1:0] out_valid_i,
  output logic [NumClusters-1:0] out_ready_o,
  input  link_msg_t              out_i       [NumClusters],
  output logic [NumClusters-1:0] in_valid_o,
  input  logic [NumClusters-1:0] in_ready_i,
  output link_msg_t              in_o        [NumClusters]
);

  int unsigned edges_after_reset;
  int unsigned stall_left[NumClusters];
  bit out_waiting[NumClusters];
  link_msg_t out_held[NumClusters];
  int unsigned presented[NumClusters];
  bit reset_seen;

  // Statistics
  int unsigned taken;
  int unsigned delivered;
  int unsigned stalled_cycles;
  int unsigned reordered;
  int unsigned max_in_flight;

  initial begin
    out_ready_o = '0;
    in_valid_o = '0;
    foreach (in_o[c]) in_o[c] = '0;
    edges_after_reset = 0;
    reset_seen = 0;
    foreach (stall_left[c]) begin
      stall_left[c] = 0;
      out_waiting[c] = 0;
      presented[c] = 0;
    end
    taken = 0;
    delivered = 0;
    stalled_cycles = 0;
    reordered = 0;
    max_in_flight = 0;
  end

  function automatic int find(int unsigned serial);
    foreach (group.pool[i]) if (group.pool[i].serial == serial) return i;
    return -1;
  endfunction

  // Port rules of both link directions around reset
  function automatic void check_reset_rule();
    if (group.cycle <= 1) return;
    for (int c = 0; c < NumClusters; c++) begin
      if (!rst_ni || edges_after_reset < FirstTransferEdge) begin
        if (out_valid_i[c] || in_ready_i[c])
          group.error($sformatf("cluster %0d: link_out_valid_o %0b link_in_ready_o %0b %s", c,
                                out_valid_i[c], in_ready_i[c],
                                rst_ni ? $sformatf("at edge %0d after rst_ni rose", edges_after_reset) :
                                         "while rst_ni is low"));
      end else if (!in_ready_i[c]) begin
        group.error($sformatf("cluster %0d: link_in_ready_o low %0d edges after reset", c,
                              edges_after_reset));
      end
    end
  endfunction

  function automatic void take(int c, longint unsigned now);
    fabric_entry_t e;
    link_msg_t m = out_i[c];
    if (m.destination == cluster_id_t'(c))
      group.error($sformatf("cluster %0d sent %s to itself", c, msg_text(m)));
    group.model.link_sent(c, m, now);
    if (group.single_on) group.single[c].link_sent(m, now);
    group.sent_log.push_back(m);
    e.serial = ++group.fabric_serial;
    e.msg = m;
    e.sent_cycle = now;
    e.due = now + $urandom_range(group.delay_max, group.delay_min);
    e.held = group.hold_matches(m);
    e.before_reset = 0;
    group.pool.push_back(e);
    taken++;
    group.last_link_cycle = now;
    if (group.pool.size() > max_in_flight) max_in_flight = group.pool.size();
  endfunction

  function automatic void deliver(int c, longint unsigned now);
    int i = find(presented[c]);
    fabric_entry_t e;
    if (i < 0) begin
      group.error($sformatf("fabric: presented message %0d is gone", presented[c]));
      return;
    end
    e = group.pool[i];
    group.pool.delete(i);
    foreach (group.pool[j])
      if (group.pool[j].msg.destination == e.msg.destination && group.pool[j].serial < e.serial) begin
        reordered++;
        break;
      end
    if (e.before_reset) begin
      if (group.delivered_before_reset[c] == 0) begin
        group.first_old_delivered[c] = e.msg;
        group.first_old_cycle[c] = now;
      end
      group.delivered_before_reset[c]++;
    end
    group.model.link_delivered(c, e.msg, now);
    if (group.single_on) group.single[c].link_receive(e.msg, now);
    group.delivered_log.push_back(e.msg);
    delivered++;
    group.last_link_cycle = now;
  endfunction

  // The next message for a destination: any that is due, in random order
  function automatic int pick(int c, longint unsigned now);
    int choices[$];
    foreach (group.pool[i])
      if (int'(group.pool[i].msg.destination) == c && !group.pool[i].held && group.pool[i].due <= now)
        choices.push_back(i);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  always @(negedge rst_ni) begin
    foreach (group.pool[i]) group.pool[i].before_reset = 1;
    reset_seen = 1;
  end

  always @(posedge clk_i) begin
    int i;
    if (!rst_ni) edges_after_reset = 0;
    else if (edges_after_reset < 1_000_000) edges_after_reset++;
    check_reset_rule();

    for (int c = 0; c < NumClusters; c++) begin
      // Output side: valid held and payload stable until the fabric takes it
      if (out_waiting[c] && rst_ni && (!out_valid_i[c] || out_i[c] != out_held[c]))
        group.error($sformatf("cluster %0d: link_out changed from %s before it was taken", c,
                              msg_text(out_held[c])));
      out_waiting[c] = 0;
      if (rst_ni && out_valid_i[c]) begin
        if (out_ready_o[c]) take(c, group.cycle);
        else begin
          out_waiting[c] = 1;
          out_held[c] = out_i[c];
        end
      end
      if (!out_ready_o[c]) stalled_cycles++;

      // Input side: a message stays offered until it is taken
      if (in_valid_o[c] && in_ready_i[c] && rst_ni) begin
        deliver(c, group.cycle);
        in_valid_o[c] <= 1'b0;
      end
      if (!in_valid_o[c] || (in_ready_i[c] && rst_ni)) begin
        i = pick(c, group.cycle + 1);
        if (i >= 0) begin
          presented[c] = group.pool[i].serial;
          in_o[c] <= group.pool[i].msg;
          in_valid_o[c] <= 1'b1;
        end
      end

      // Ready low for stretches
      if (stall_left[c] > 0) begin
        stall_left[c]--;
        out_ready_o[c] <= 1'b0;
      end else if (group.stall_permille > 0 && $urandom_range(999) < group.stall_permille) begin
        stall_left[c] = $urandom_range(group.stall_max, group.stall_min) - 1;
        out_ready_o[c] <= 1'b0;
      end else begin
        out_ready_o[c] <= 1'b1;
      end
    end
  end

endmodule
