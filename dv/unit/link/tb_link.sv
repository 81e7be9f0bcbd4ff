// Unit testbench of asu_link

module tb_link;
  import asu_pkg::*;

  localparam int unsigned NumEntries = NumCombined;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned NumLogPorts = 2;
  localparam int unsigned LogMessage = 0;
  localparam int unsigned LogEvent = 1;
  localparam addr_t ObjBase = 40'h5a_1234_5800;

  // Latency budgets of the specification, in cycles with the output free.
  // The ARRIVE budget of 4 counts from the engine's operation, which is one
  // cycle ahead of the completion event this bench drives.
  localparam int unsigned ArriveBudget = 3;
  localparam int unsigned ReleaseBudget = 4;

  // Bursts of a held link output in the random tests, in cycles
  localparam int unsigned StallBurstMin = 5;
  localparam int unsigned StallBurstMax = 40;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  cluster_id_t                     cluster_id;
  csr_cfg_t                        csr_cfg;
  logic                            link_out_valid;
  logic                            link_out_ready;
  link_msg_t                       link_out;
  logic                            link_in_valid;
  logic                            link_in_ready;
  link_msg_t                       link_in;
  combined_idx_t                   reg_index;
  link_cfg_t                       reg_cfg;
  link_state_t                     reg_state;
  logic                            cfg_write;
  combined_idx_t                   cfg_write_index;
  link_cfg_t                       cfg_write_data;
  link_cfg_t                       cfg_write_keep;
  logic                            cfg_write_done;
  logic                            cfg_write_refused;
  logic          [ NumEntries-1:0] combined;
  logic                            event_valid;
  link_event_t                     event_in;
  logic                            op_valid;
  logic                            op_ready;
  link_op_t                        op;
  logic          [NumLogPorts-1:0] err_valid;
  err_event_t    [NumLogPorts-1:0] err;
  logic                            idle;

  asu_link #(
      .NumEntries(NumEntries)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cluster_id_i       (cluster_id),
      .cfg_i              (csr_cfg),
      .link_out_valid_o   (link_out_valid),
      .link_out_ready_i   (link_out_ready),
      .link_out_o         (link_out),
      .link_in_valid_i    (link_in_valid),
      .link_in_ready_o    (link_in_ready),
      .link_in_i          (link_in),
      .reg_index_i        (reg_index),
      .reg_cfg_o          (reg_cfg),
      .reg_state_o        (reg_state),
      .cfg_write_i        (cfg_write),
      .cfg_write_index_i  (cfg_write_index),
      .cfg_write_data_i   (cfg_write_data),
      .cfg_write_keep_i   (cfg_write_keep),
      .cfg_write_done_o   (cfg_write_done),
      .cfg_write_refused_o(cfg_write_refused),
      .combined_o         (combined),
      .event_valid_i      (event_valid),
      .event_i            (event_in),
      .op_valid_o         (op_valid),
      .op_ready_i         (op_ready),
      .op_o               (op),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .idle_o             (idle)
  );

  // Random numbers, xorshift64
  logic [63:0] prng_state;

  function automatic logic [63:0] rand64();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 7);
    prng_state = prng_state ^ (prng_state << 17);
    return prng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Reference model of the link table, written from the specification. One
  // call of model_step is one clock edge: the register write comes first,
  // then the output and operation registers take what is owed, then the
  // local event and the message taken at the link input in the cycle before.
  typedef struct {
    bit                   generation;
    bit                   released;
    bit [NumClusters-1:0] arrived;
    bit [NumClusters-1:0] owed;
    bit                   owed_abort;
    bit                   local_owed;
    bit                   local_abort;
    bit                   local_generation;
  } model_state_t;

  link_cfg_t    m_cfg                  [ NumEntries];
  model_state_t m_state                [ NumEntries];
  bit           m_changed              [ NumEntries];
  bit           m_in_ready;
  bit           m_message_valid;
  link_msg_t    m_message;
  bit           m_out_valid;
  link_msg_t    m_out;
  int           m_out_last;
  bit           m_op_valid;
  bit           m_op_attached;
  link_op_t     m_op;
  int           m_op_last;
  bit           m_log_valid            [NumLogPorts];
  err_event_t   m_log                  [NumLogPorts];
  bit           m_log_next_valid       [NumLogPorts];
  err_event_t   m_log_next             [NumLogPorts];
  bit           m_write_done;
  bit           m_write_refused;
  link_cfg_t    m_write_cfg;
  bit           m_answer_done;
  bit           m_answer_refused;

  // Scenario counts, from the model
  int unsigned  count_drop             [         16];
  int unsigned  count_complete;
  int unsigned  count_both_in_cycle;
  int unsigned  count_abort_received;
  int unsigned  count_abort_triggered;
  int unsigned  count_abort_ignored;
  int unsigned  count_complete_dropped;
  int unsigned  count_detached;
  int unsigned  count_fast_arrive;
  int unsigned  count_sent;
  int unsigned  count_ops;
  int unsigned  count_write_waits;
  int unsigned  count_write_refused;
  int unsigned  count_write_merged;
  int unsigned  count_held_single;
  int unsigned  count_held_burst;
  int unsigned  count_held_owed;

  function automatic cluster_mask_t cluster_bit(int unsigned cluster);
    return cluster_mask_t'(1) << cluster;
  endfunction

  function automatic int lowest_cluster(bit [NumClusters-1:0] mask);
    for (int cluster = 0; cluster < NumClusters; cluster++) begin
      if (mask[cluster]) begin
        return cluster;
      end
    end
    return -1;
  endfunction

  function automatic link_msg_t make_message(link_kind_e kind, int unsigned destination,
                                             int unsigned source, int unsigned barrier,
                                             int unsigned epoch, bit generation);
    link_msg_t message;
    message.kind        = kind;
    message.destination = cluster_id_t'(destination);
    message.source      = cluster_id_t'(source);
    message.barrier     = combined_idx_t'(barrier);
    message.epoch       = epoch_t'(epoch);
    message.generation  = generation;
    return message;
  endfunction

  function automatic bit model_root(int unsigned entry);
    return m_cfg[entry].root == cluster_id;
  endfunction

  function automatic addr_t object_address(int unsigned barrier);
    return ObjBase + addr_t'(barrier * ObjStrideBytes);
  endfunction

  task automatic model_log(int unsigned port, err_event_t item);
    if (m_log_next_valid[port]) begin
      fail($sformatf("model: two logs on port %0d in one cycle", port));
    end
    m_log_next_valid[port] = 1'b1;
    m_log_next[port]       = item;
  endtask

  task automatic model_drop(link_drop_e reason, link_msg_t message, int unsigned port);
    err_event_t item;
    item.code   = ERR_LINK;
    item.source = '0;
    item.tag    = tag_t'(reason);
    item.addr   = addr_t'(message);
    count_drop[reason]++;
    model_log(port, item);
  endtask

  task automatic model_abort_log(int unsigned barrier, int unsigned port);
    err_event_t item;
    item.code   = ERR_ABORT;
    item.source = '0;
    item.tag    = '0;
    item.addr   = object_address(barrier);
    model_log(port, item);
  endtask

  // A root counts one cluster in, and releases once every member is in
  task automatic model_count(int unsigned entry, int unsigned cluster);
    m_state[entry].arrived |= cluster_bit(cluster);
    if (m_state[entry].arrived == m_cfg[entry].mask) begin
      m_state[entry].released         = m_state[entry].generation;
      m_state[entry].generation       = !m_state[entry].generation;
      m_state[entry].arrived          = '0;
      m_state[entry].owed             = m_cfg[entry].mask & ~cluster_bit(cluster_id);
      m_state[entry].owed_abort       = 1'b0;
      m_state[entry].local_owed       = 1'b1;
      m_state[entry].local_abort      = 1'b0;
      m_state[entry].local_generation = m_state[entry].released;
      m_changed[entry]                = 1'b1;
      count_complete++;
    end
  endtask

  function automatic link_msg_t model_owed_message(int unsigned entry);
    link_kind_e kind;
    bit         generation;
    if (m_state[entry].owed_abort) begin
      kind       = LINK_ABORT;
      generation = 1'b0;
    end else if (model_root(entry)) begin
      kind       = LINK_RELEASE;
      generation = m_state[entry].released;
    end else begin
      kind       = LINK_ARRIVE;
      generation = m_state[entry].generation;
    end
    return make_message(
        kind, lowest_cluster(m_state[entry].owed), cluster_id, entry, m_cfg[entry].epoch, generation
    );
  endfunction

  // Round robin: the first entry with a request after the one taken last
  function automatic int round_robin(int last, bit request[NumEntries]);
    for (int step = 1; step <= NumEntries; step++) begin
      int entry;
      entry = (last + step) % NumEntries;
      if (request[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int entry = 0; entry < NumEntries; entry++) begin
      m_cfg[entry]   = '0;
      m_state[entry] = '{default: 0};
    end
    m_in_ready       = 1'b0;
    m_message_valid  = 1'b0;
    m_out_valid      = 1'b0;
    m_out_last       = NumEntries - 1;
    m_op_valid       = 1'b0;
    m_op_attached    = 1'b0;
    m_op_last        = NumEntries - 1;
    m_answer_done    = 1'b0;
    m_answer_refused = 1'b0;
    for (int port = 0; port < NumLogPorts; port++) begin
      m_log_valid[port] = 1'b0;
    end
  endtask

  task automatic model_event();
    int unsigned entry;
    bit          root;
    entry = event_in.barrier;
    if (!m_cfg[entry].enable) begin
      return;
    end
    root = model_root(entry);
    if (event_in.kind == LINK_EVENT_ABORT) begin
      m_cfg[entry].enable = 1'b0;
      m_state[entry].owed = root ? (m_cfg[entry].mask & ~cluster_bit(m_cfg[entry].root)) :
          cluster_bit(m_cfg[entry].root);
      m_state[entry].owed_abort = 1'b1;
      m_state[entry].local_owed = 1'b0;
      m_changed[entry] = 1'b1;
      count_abort_triggered++;
      model_abort_log(entry, LogEvent);
    end else if (!root) begin
      m_state[entry].generation = event_in.generation;
      m_state[entry].owed       = cluster_bit(m_cfg[entry].root);
      m_state[entry].owed_abort = 1'b0;
    end else if (event_in.generation != m_state[entry].generation) begin
      count_complete_dropped++;
      model_drop(DROP_GENERATION, make_message(
                 LINK_ARRIVE, cluster_id, cluster_id, entry, m_cfg[entry].epoch, event_in.generation
                 ), LogEvent);
    end else begin
      model_count(entry, cluster_id);
    end
  endtask

  task automatic model_message(bit event_counted);
    link_msg_t   message;
    int unsigned entry;
    bit          root;
    message = m_message;
    entry   = message.barrier;
    root    = model_root(entry);
    if (message.kind == link_kind_e'(2'd3) || message.destination != cluster_id) begin
      model_drop(DROP_FORMAT, message, LogMessage);
    end else if (message.kind == LINK_ABORT) begin
      if (message.epoch != m_cfg[entry].epoch) begin
        model_drop(DROP_EPOCH, message, LogMessage);
      end else if (!m_cfg[entry].enable) begin
        count_abort_ignored++;
      end else begin
        m_cfg[entry].enable = 1'b0;
        if (root) begin
          m_state[entry].owed =
              m_cfg[entry].mask & ~cluster_bit(m_cfg[entry].root) & ~cluster_bit(message.source);
          m_state[entry].owed_abort = 1'b1;
        end else begin
          m_state[entry].owed       = '0;
          m_state[entry].owed_abort = 1'b0;
        end
        m_state[entry].local_owed  = 1'b1;
        m_state[entry].local_abort = 1'b1;
        m_changed[entry]           = 1'b1;
        count_abort_received++;
        model_abort_log(entry, LogMessage);
      end
    end else if (!m_cfg[entry].enable) begin
      model_drop(DROP_DISABLED, message, LogMessage);
    end else if (message.epoch != m_cfg[entry].epoch) begin
      model_drop(DROP_EPOCH, message, LogMessage);
    end else if (message.kind == LINK_ARRIVE) begin
      if (!root) begin
        model_drop(DROP_NOT_ROOT, message, LogMessage);
      end else if (!m_cfg[entry].mask[message.source] || message.source == m_cfg[entry].root) begin
        model_drop(DROP_SOURCE, message, LogMessage);
      end else if (m_state[entry].arrived[message.source]) begin
        model_drop(DROP_COUNTED, message, LogMessage);
      end else if (message.generation != m_state[entry].generation) begin
        model_drop(DROP_GENERATION, message, LogMessage);
      end else begin
        int unsigned earlier;
        earlier = count_complete;
        if (m_state[entry].owed != '0) begin
          count_fast_arrive++;
        end
        model_count(entry, message.source);
        if (event_counted && count_complete != earlier) begin
          count_both_in_cycle++;
        end
      end
    end else begin
      if (message.source != m_cfg[entry].root || root) begin
        model_drop(DROP_SOURCE, message, LogMessage);
      end else if (m_state[entry].local_owed) begin
        model_drop(DROP_OWED, message, LogMessage);
      end else begin
        m_state[entry].local_owed       = 1'b1;
        m_state[entry].local_abort      = 1'b0;
        m_state[entry].local_generation = message.generation;
        m_changed[entry]                = 1'b1;
      end
    end
  endtask

  // One clock edge of the model, from the inputs driven for it
  task automatic model_step();
    bit request[NumEntries];
    int entry;
    bit event_counted;

    for (int port = 0; port < NumLogPorts; port++) begin
      m_log_next_valid[port] = 1'b0;
    end
    for (int i = 0; i < NumEntries; i++) begin
      m_changed[i] = 1'b0;
    end

    // Register write, decided before the edge
    if (cfg_write && m_write_done && !m_write_refused) begin
      m_cfg[cfg_write_index] = m_write_cfg;
      m_state[cfg_write_index] = '{default: 0};
      m_changed[cfg_write_index] = 1'b1;
    end

    // Output register
    if (!m_out_valid || link_out_ready) begin
      for (int i = 0; i < NumEntries; i++) begin
        request[i] = (m_state[i].owed != '0);
      end
      entry = round_robin(m_out_last, request);
      m_out_valid = (entry >= 0);
      if (entry >= 0) begin
        m_out                                  = model_owed_message(entry);
        m_state[entry].owed[m_out.destination] = 1'b0;
        m_out_last                             = entry;
      end
    end

    // Operation register
    if (m_op_valid && op_ready) begin
      if (m_op_attached) begin
        m_state[m_op.barrier].local_owed = 1'b0;
      end
      m_op_valid    = 1'b0;
      m_op_attached = 1'b0;
    end else if (!m_op_valid) begin
      for (int i = 0; i < NumEntries; i++) begin
        request[i] = m_state[i].local_owed;
      end
      entry = round_robin(m_op_last, request);
      if (entry >= 0) begin
        m_op.kind       = m_state[entry].local_abort ? LINK_OP_ABORT : LINK_OP_RELEASE;
        m_op.barrier    = combined_idx_t'(entry);
        m_op.generation = !m_state[entry].local_abort && m_state[entry].local_generation;
        m_op_valid      = 1'b1;
        m_op_attached   = 1'b1;
        m_op_last       = entry;
      end
    end

    // Local event, then the received message
    event_counted = 1'b0;
    if (event_valid) begin
      int unsigned earlier;
      earlier = m_state[event_in.barrier].arrived;
      model_event();
      event_counted = (m_state[event_in.barrier].arrived != earlier);
    end
    if (m_message_valid) begin
      model_message(event_counted && m_message.barrier == event_in.barrier);
    end

    // An operation presented for an entry whose local operation changed
    // since no longer stands for what the entry owes
    if (m_op_valid && m_op_attached && m_changed[m_op.barrier]) begin
      m_op_attached = 1'b0;
      count_detached++;
    end

    // Answer to the register write, registered
    m_answer_done    = m_write_done;
    m_answer_refused = m_write_done && m_write_refused;

    // Link input register
    m_message_valid  = m_in_ready && link_in_valid;
    m_message        = link_in;
    m_in_ready       = 1'b1;

    for (int port = 0; port < NumLogPorts; port++) begin
      m_log_valid[port] = m_log_next_valid[port];
      m_log[port]       = m_log_next[port];
    end
  endtask

  // LINK_STATE as the register port shows it, with an operation presented
  // for the entry standing in for a local operation it no longer owes
  function automatic link_state_t model_view(int unsigned entry);
    link_state_t view;
    view.generation       = m_state[entry].generation;
    view.arrived          = m_state[entry].arrived;
    view.owed             = m_state[entry].owed;
    view.owed_abort       = m_state[entry].owed_abort;
    view.local_owed       = m_state[entry].local_owed;
    view.local_abort      = m_state[entry].local_abort;
    view.local_generation = m_state[entry].local_generation;
    if (m_presented(entry) && !m_state[entry].local_owed) begin
      view.local_owed       = 1'b1;
      view.local_abort      = m_op.kind == LINK_OP_ABORT;
      view.local_generation = m_op.generation;
    end
    return view;
  endfunction

  // A register write waits while its entry owes ABORT messages or an abort
  // operation, and is refused when the value it leaves is enabled without
  // the root or this cluster in the mask. Fields under the keep mask come
  // from the entry as it stands. The request is ignored while the answer is
  // out.
  task automatic model_write_decision();
    link_state_t view;
    int unsigned entry;
    m_write_done    = 1'b0;
    m_write_refused = 1'b0;
    if (!cfg_write || m_answer_done) begin
      return;
    end
    entry = cfg_write_index;
    view = model_view(entry);
    m_write_done = !((view.owed_abort && view.owed != '0) || (view.local_owed && view.local_abort));
    m_write_cfg.enable = cfg_write_keep.enable ? m_cfg[entry].enable : cfg_write_data.enable;
    m_write_cfg.root = (cfg_write_data.root & ~cfg_write_keep.root) |
        (m_cfg[entry].root & cfg_write_keep.root);
    m_write_cfg.mask = (cfg_write_data.mask & ~cfg_write_keep.mask) |
        (m_cfg[entry].mask & cfg_write_keep.mask);
    m_write_cfg.epoch = (cfg_write_data.epoch & ~cfg_write_keep.epoch) |
        (m_cfg[entry].epoch & cfg_write_keep.epoch);
    m_write_refused = m_write_cfg.enable &&
        !(m_write_cfg.mask[m_write_cfg.root] && m_write_cfg.mask[cluster_id]);
  endtask

  function automatic bit model_idle();
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (m_state[entry].owed != '0 || m_state[entry].local_owed) begin
        return 1'b0;
      end
    end
    return !m_out_valid && !m_op_valid;
  endfunction

  // Test state
  string       test_name;
  int unsigned seed;
  longint      cycle;
  int unsigned errors;
  int unsigned out_ready_percent;
  int unsigned op_ready_percent;
  int unsigned stall_left;
  int unsigned burst_permille;
  bit          stall_burst;
  link_msg_t   sent              [          $];
  link_op_t    ops_taken         [          $];
  err_event_t  logs              [NumLogPorts] [$];
  int          watch_entry;
  bit          in_pending;
  link_msg_t   in_message;
  longint      in_taken_cycle;

  // Register write, held until taken and pending until answered
  bit          write_pending;
  bit          write_taken;
  int unsigned write_index;
  link_cfg_t   write_data;
  link_cfg_t   write_keep;

  // One-shot inputs of the next step
  bit          next_event;
  link_event_t next_event_data;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      finish_test();
    end
  endtask

  task automatic finish_test();
    $display("completions %0d, both in one cycle %0d, fast arrivals %0d, aborts received %0d",
             count_complete, count_both_in_cycle, count_fast_arrive, count_abort_received);
    $display("aborts triggered %0d, aborts ignored %0d, COMPLETE dropped %0d, detached %0d",
             count_abort_triggered, count_abort_ignored, count_complete_dropped, count_detached);
    $display("drops: disabled %0d epoch %0d not root %0d source %0d counted %0d", count_drop[1],
             count_drop[2], count_drop[3], count_drop[4], count_drop[5]);
    $display("drops: generation %0d owed %0d format %0d", count_drop[6], count_drop[7],
             count_drop[9]);
    $display("messages sent %0d, operations taken %0d", count_sent, count_ops);
    $display("write cycles waiting %0d, writes refused %0d, writes merged %0d", count_write_waits,
             count_write_refused, count_write_merged);
    $display("link output held: %0d single cycles, %0d in bursts, %0d with more owed",
             count_held_single, count_held_burst, count_held_owed);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // Registered outputs against the model, after the last edge
  task automatic check_outputs();
    if (link_in_ready !== m_in_ready) begin
      fail($sformatf("link_in_ready %b, expected %b", link_in_ready, m_in_ready));
    end
    if (link_out_valid !== m_out_valid) begin
      fail($sformatf("link_out_valid %b, expected %b", link_out_valid, m_out_valid));
    end else if (link_out_valid && link_out !== m_out) begin
      fail($sformatf("link_out %h, expected %h", link_out, m_out));
    end
    if (op_valid !== m_op_valid) begin
      fail($sformatf("op_valid %b, expected %b", op_valid, m_op_valid));
    end else if (op_valid && op !== m_op) begin
      fail($sformatf("op %h, expected %h", op, m_op));
    end
    for (int port = 0; port < NumLogPorts; port++) begin
      if (err_valid[port] !== m_log_valid[port]) begin
        fail($sformatf("err_valid[%0d] %b, expected %b", port, err_valid[port], m_log_valid[port]));
      end else if (err_valid[port] && err[port] !== m_log[port]) begin
        fail($sformatf(
             "err[%0d] code %h tag %h addr %h, expected code %h tag %h addr %h",
             port,
             err[port].code,
             err[port].tag,
             err[port].addr,
             m_log[port].code,
             m_log[port].tag,
             m_log[port].addr
             ));
      end
    end
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (combined[entry] !== (m_cfg[entry].enable || m_state[entry].local_owed || m_presented(
              entry
          ))) begin
        fail($sformatf(
             "combined[%0d] %b, expected %b",
             entry,
             combined[entry],
             m_cfg[entry].enable || m_state[entry].local_owed || m_presented(
                 entry
             )
             ));
      end
    end
    if (idle !== model_idle()) begin
      fail($sformatf("idle %b, expected %b", idle, model_idle()));
    end
  endtask

  // An operation in the operation register, attached to its entry or not
  function automatic bit m_presented(int unsigned entry);
    return m_op_valid && (m_op.barrier == combined_idx_t'(entry));
  endfunction

  // The read port shows the entry as it stands before the edge
  task automatic check_read_port();
    link_state_t expected;
    int unsigned entry;
    entry    = reg_index;
    expected = model_view(entry);
    if (reg_cfg !== m_cfg[entry]) begin
      fail($sformatf("LINK_CFG[%0d] %h, expected %h", entry, reg_cfg, m_cfg[entry]));
    end
    if (reg_state !== expected) begin
      fail($sformatf("LINK_STATE[%0d] %h, expected %h", entry, reg_state, expected));
    end
  endtask

  // The write port answers done, and refused with it, in the cycle after the
  // model writes or refuses
  task automatic check_write_port();
    model_write_decision();
    if (cfg_write_done !== m_answer_done) begin
      fail($sformatf("write done %b, expected %b", cfg_write_done, m_answer_done));
    end else if (cfg_write_refused !== m_answer_refused) begin
      fail($sformatf("write refused %b, expected %b", cfg_write_refused, m_answer_refused));
    end
    if (cfg_write && !m_write_done) begin
      count_write_waits++;
    end
    if (m_write_done && m_write_refused) begin
      count_write_refused++;
    end
    if (m_write_done && !m_write_refused && cfg_write_keep != '0) begin
      count_write_merged++;
    end
  endtask

  task automatic check_reset_outputs();
    if (link_out_valid !== 1'b0 || link_in_ready !== 1'b0 || op_valid !== 1'b0 ||
        err_valid !== '0) begin
      fail($sformatf(
           "port active in reset: out %b in ready %b op %b err %b",
           link_out_valid,
           link_in_ready,
           op_valid,
           err_valid
           ));
    end
  endtask

  // Backpressure of the fabric and the object engine. Outside a burst the
  // link output is low in single random cycles, at 100 - out_ready_percent.
  task automatic drive_readies();
    stall_burst = 1'b1;
    if (stall_left != 0) begin
      stall_left--;
      link_out_ready = 1'b0;
    end else if (burst_permille != 0 && rand_below(1000) < burst_permille) begin
      stall_left     = StallBurstMin - 1 + rand_below(StallBurstMax - StallBurstMin + 1);
      link_out_ready = 1'b0;
    end else begin
      stall_burst    = 1'b0;
      link_out_ready = chance(out_ready_percent);
    end
    op_ready = chance(op_ready_percent);
  endtask

  // A message held in the output, counted apart in single cycles and bursts,
  // and while the table owes another one behind it
  task automatic count_held();
    bit owed;
    if (!link_out_valid || link_out_ready) begin
      return;
    end
    if (stall_burst) begin
      count_held_burst++;
    end else begin
      count_held_single++;
    end
    owed = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      owed = owed || (m_state[entry].owed != '0);
    end
    if (owed) begin
      count_held_owed++;
    end
  endtask

  // One clock cycle. We are at a falling edge: the registered outputs are
  // checked, the inputs for the next rising edge are driven, the model takes
  // the same edge, and the one-shot inputs are cleared after it.
  task automatic cycle_body();
    check_outputs();
    drive_readies();
    link_in_valid   = in_pending;
    link_in         = in_message;
    cfg_write       = write_pending;
    cfg_write_index = combined_idx_t'(write_index);
    cfg_write_data  = write_data;
    cfg_write_keep  = write_keep;
    // Without a request the write inputs carry noise. It comes from $urandom
    // to leave the test's own random sequence as it was.
    if (!cfg_write) begin
      cfg_write_index = combined_idx_t'($urandom);
      cfg_write_data  = link_cfg_t'($urandom);
      cfg_write_keep  = link_cfg_t'($urandom);
    end
    event_valid     = next_event;
    event_in        = next_event_data;
    reg_index       = combined_idx_t'((watch_entry >= 0) ? watch_entry : rand_below(NumEntries));
    #1;
    check_read_port();
    check_write_port();

    // Hand-offs seen at this edge
    count_held();
    if (link_out_valid && link_out_ready) begin
      sent.push_back(link_out);
      count_sent++;
    end
    if (op_valid && op_ready) begin
      ops_taken.push_back(op);
      count_ops++;
    end
    for (int port = 0; port < NumLogPorts; port++) begin
      if (err_valid[port]) begin
        logs[port].push_back(err[port]);
      end
    end
    if (in_pending && link_in_ready) begin
      in_pending     = 1'b0;
      in_taken_cycle = cycle;
    end

    model_step();
    if (write_taken) begin
      write_pending = 1'b0;
      write_taken   = 1'b0;
    end else if (m_write_done) begin
      write_taken = 1'b1;
    end
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      finish_test();
    end
    next_event = 1'b0;
  endtask

  // Every task call is inlined by the simulator's compiler, and the tests call
  // step() from hundreds of places. The cycle itself runs in one process of its
  // own, so its model and checks are compiled once and a call only hands over.
  bit cycle_request = 1'b0;

  initial forever begin
    wait (cycle_request);
    cycle_body();
    cycle_request = 1'b0;
  end

  task automatic step();
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  task automatic steps(int unsigned count);
    repeat (count) step();
  endtask

  // Stimulus helpers. A message waits at the link input until it is taken.
  task automatic send(link_msg_t message);
    while (in_pending) begin
      step();
    end
    in_pending = 1'b1;
    in_message = message;
  endtask

  // A register write is driven from the next step on until the link takes
  // it, and through the cycle of the answer, as the register block does. A
  // write still pending is waited for first.
  task automatic write_request(int unsigned entry, link_cfg_t data, link_cfg_t keep);
    while (write_pending) begin
      step();
    end
    write_pending = 1'b1;
    write_index   = entry;
    write_data    = data;
    write_keep    = keep;
  endtask

  function automatic link_cfg_t make_cfg(bit enable, int unsigned root, cluster_mask_t mask,
                                         int unsigned epoch);
    link_cfg_t cfg;
    cfg.enable = enable;
    cfg.root   = cluster_id_t'(root);
    cfg.mask   = mask;
    cfg.epoch  = epoch_t'(epoch);
    return cfg;
  endfunction

  // Fields kept from the entry for the LINK_CFG bytes whose strobe is clear:
  // ENABLE and ROOT in byte 0, MASK in byte 1 and EPOCH in byte 2
  function automatic link_cfg_t keep_of(bit [2:0] strobe);
    link_cfg_t keep;
    keep.enable = !strobe[0];
    keep.root   = {ClusterIdWidth{!strobe[0]}};
    keep.mask   = {NumClusters{!strobe[1]}};
    keep.epoch  = {EpochWidth{!strobe[2]}};
    return keep;
  endfunction

  task automatic write_entry(int unsigned entry, bit enable, int unsigned root, cluster_mask_t mask,
                             int unsigned epoch);
    write_request(entry, make_cfg(enable, root, mask, epoch), '0);
  endtask

  task automatic complete(int unsigned entry, bit generation);
    next_event                 = 1'b1;
    next_event_data.kind       = LINK_EVENT_COMPLETE;
    next_event_data.barrier    = combined_idx_t'(entry);
    next_event_data.generation = generation;
  endtask

  task automatic trigger(int unsigned entry);
    next_event                 = 1'b1;
    next_event_data.kind       = LINK_EVENT_ABORT;
    next_event_data.barrier    = combined_idx_t'(entry);
    next_event_data.generation = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (in_pending || write_pending || !model_idle() || m_message_valid) begin
      step();
      if (++waited > 5000) begin
        fail("link did not drain");
        return;
      end
    end
    step();
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n         = 1'b0;
    in_pending    = 1'b0;
    link_in_valid = 1'b0;
    cfg_write     = 1'b0;
    event_valid   = 1'b0;
    write_pending = 1'b0;
    write_taken   = 1'b0;
    next_event    = 1'b0;
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check_reset_outputs();
    end
    rst_n = 1'b1;
  endtask

  // Expectations on what the link sent and logged
  task automatic expect_sent(link_msg_t message);
    for (int i = 0; i < sent.size(); i++) begin
      if (sent[i] == message) begin
        sent.delete(i);
        return;
      end
    end
    fail($sformatf("message %h was not sent", message));
  endtask

  task automatic expect_nothing_sent();
    if (sent.size() != 0) begin
      fail($sformatf("unexpected message %h sent", sent[0]));
    end
  endtask

  task automatic expect_op(link_op_e kind, int unsigned entry, bit generation);
    if (ops_taken.size() == 0) begin
      fail($sformatf("no operation on barrier %0d", entry));
    end else if (ops_taken[0].kind != kind || ops_taken[0].barrier != entry ||
                 ops_taken[0].generation != generation) begin
      fail($sformatf(
           "operation %h, expected kind %0d barrier %0d generation %0d",
           ops_taken[0],
           kind,
           entry,
           generation
           ));
      void'(ops_taken.pop_front());
    end else begin
      void'(ops_taken.pop_front());
    end
  endtask

  task automatic expect_log(int unsigned port, err_code_e code, link_drop_e reason, addr_t addr);
    err_event_t item;
    if (logs[port].size() == 0) begin
      fail($sformatf("no log on port %0d, expected code %h tag %0d", port, code, reason));
      return;
    end
    item = logs[port].pop_front();
    if (item.code != code || item.tag != tag_t'(reason) || item.addr != addr ||
        item.source != '0) begin
      fail($sformatf(
           "log on port %0d code %h tag %0d addr %h, expected code %h tag %0d addr %h",
           port,
           item.code,
           item.tag,
           item.addr,
           code,
           reason,
           addr
           ));
    end
  endtask

  task automatic expect_drop(link_msg_t message, link_drop_e reason);
    expect_log(LogMessage, ERR_LINK, reason, addr_t'(message));
  endtask

  task automatic expect_no_logs();
    for (int port = 0; port < NumLogPorts; port++) begin
      if (logs[port].size() != 0) begin
        fail($sformatf(
             "unexpected log on port %0d: code %h tag %0d",
             port,
             logs[port][0].code,
             logs[port][0].tag
             ));
      end
    end
  endtask

  function automatic link_state_t state_of(int unsigned entry);
    link_state_t state;
    state.generation       = m_state[entry].generation;
    state.arrived          = m_state[entry].arrived;
    state.owed             = m_state[entry].owed;
    state.owed_abort       = m_state[entry].owed_abort;
    state.local_owed       = m_state[entry].local_owed;
    state.local_abort      = m_state[entry].local_abort;
    state.local_generation = m_state[entry].local_generation;
    return state;
  endfunction

  // A random member mask with the root and this cluster in it
  function automatic cluster_mask_t random_mask(int unsigned root);
    return cluster_mask_t'(rand64()) | cluster_bit(root) | cluster_bit(cluster_id);
  endfunction

  // Every member other than this cluster and the root
  function automatic int unsigned other_cluster(int unsigned first, int unsigned second);
    for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
      if (cluster != first && cluster != second) begin
        return cluster;
      end
    end
    return 0;
  endfunction

  `include "tb_link_tests.svh"

  // Main
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "root_collect";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    prng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    $display("test %s seed %0d", test_name, seed);

    cycle             = 0;
    errors            = 0;
    stall_left        = 0;
    burst_permille    = 0;
    stall_burst       = 1'b0;
    out_ready_percent = 100;
    op_ready_percent  = 100;
    in_pending        = 1'b0;
    in_message        = '0;
    watch_entry       = -1;
    write_pending     = 1'b0;
    write_taken       = 1'b0;
    write_index       = 0;
    write_data        = '0;
    write_keep        = '0;
    next_event        = 1'b0;
    next_event_data   = '0;
    link_in_valid     = 1'b0;
    link_in           = '0;
    link_out_ready    = 1'b0;
    op_ready          = 1'b0;
    cfg_write         = 1'b0;
    cfg_write_index   = '0;
    cfg_write_data    = '0;
    cfg_write_keep    = '0;
    event_valid       = 1'b0;
    event_in          = '0;
    reg_index         = '0;
    cluster_id        = cluster_id_t'(seed);
    csr_cfg           = '0;
    csr_cfg.obj_base  = ObjBase;
    for (int i = 0; i < 16; i++) begin
      count_drop[i] = 0;
    end
    count_sent             = 0;
    count_ops              = 0;
    count_complete         = 0;
    count_both_in_cycle    = 0;
    count_abort_received   = 0;
    count_abort_triggered  = 0;
    count_abort_ignored    = 0;
    count_complete_dropped = 0;
    count_detached         = 0;
    count_fast_arrive      = 0;
    count_write_waits      = 0;
    count_write_refused    = 0;
    count_write_merged     = 0;
    count_held_single      = 0;
    count_held_burst       = 0;
    count_held_owed        = 0;

    apply_reset(4);
    run_test();
    finish_test();
  end

endmodule
