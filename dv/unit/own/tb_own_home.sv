// Behavioural directory home with caching cores for the home agent testbench

module tb_own_home
  import asu_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Home port
    input  logic      home_req_valid_i,
    output logic      home_req_ready_o,
    input  home_req_t home_req_i,
    input  logic      home_rel_valid_i,
    output logic      home_rel_ready_o,
    input  home_rel_t home_rel_i,
    output logic      home_rsp_valid_o,
    input  logic      home_rsp_ready_i,
    output home_rsp_t home_rsp_o,

    // What the ASU did with its lines
    input logic      op_valid_i,
    input logic      op_arm_i,
    input slot_idx_t op_slot_i,
    input line_t     op_line_i,
    input word_idx_t op_word_i,
    input logic      wb_valid_i,
    input slot_idx_t wb_slot_i,
    input line_t     wb_line_i,
    input word_idx_t wb_word_i,
    input logic      flush_i,
    input logic      flush_busy_i,

    // Behaviour, rates in parts per thousand
    input int unsigned grant_min_i,
    input int unsigned grant_max_i,
    input int unsigned rsp_delay_max_i,
    input int unsigned recall_rate_i,
    input int unsigned grant_recall_rate_i,
    input int          grant_recall_delay_i,
    input int unsigned cross_rate_i,
    input int unsigned cross_delay_i,
    input int unsigned core_rate_i,
    input int unsigned req_ready_rate_i,
    input int unsigned rel_ready_rate_i,
    input logic        final_check_i,

    output int unsigned error_count_o,
    output int unsigned asu_lines_o,
    output logic        quiet_o,
    output int unsigned grant_count_o,
    output int unsigned recall_count_o,
    output int unsigned recall_data_count_o,
    output int unsigned stale_count_o,
    output int unsigned stale_early_count_o,
    output int unsigned stale_late_count_o,
    output int unsigned stale_acquiring_count_o,
    output int unsigned blocked_first_count_o,
    output int unsigned release_count_o,
    output int unsigned core_count_o,
    output int unsigned read_count_o
);

  localparam longint CoreStore = 1000;

  typedef enum int {
    OWNER_HOME,
    OWNER_ASU,
    OWNER_CORE
  } owner_e;

  typedef struct {
    owner_e      owner;
    int unsigned asu_slot;
    word_idx_t   asu_word;
    bit          granted;
    int unsigned ops;
    bit          blocked;
    int unsigned block_ops;
    bit          recall_out;
    bit          recall_seen;
    bit          release_seen;
    bit          release_before_recall;
    bit          core_next;
    bit          acquire_pending;
    bit          read_pending;
    int unsigned read_id;
    word_idx_t   read_word;
    longint      read_at;
    int unsigned acquire_slot;
    word_idx_t   acquire_word;
    longint      acquire_at;
    longint      core_until;
    word_idx_t   core_word;
  } line_info_t;

  typedef struct {
    home_rsp_t msg;
    longint    not_before;
  } rsp_entry_t;

  line_info_t  lines               [       line_t];
  longint      memory              [       line_t] [WordsPerLine];
  longint      expected            [       line_t] [WordsPerLine];
  rsp_entry_t  rsp_fifo            [            $];
  bit          acquire_open        [NumOwnedLines];

  logic        req_ready_q;
  logic        rel_ready_q;
  logic        rsp_valid_q;
  home_rsp_t   rsp_q;
  int unsigned asu_lines_q;
  logic        quiet_q;

  int unsigned errors = 0;
  int unsigned grants = 0;
  int unsigned recalls = 0;
  int unsigned recall_data = 0;
  int unsigned stales = 0;
  int unsigned stale_early = 0;
  int unsigned stale_late = 0;
  int unsigned stale_acquiring = 0;
  int unsigned blocked_first = 0;
  int unsigned releases = 0;
  int unsigned cores = 0;
  int unsigned reads = 0;

  function automatic void fail(input string message);
    $display("ERROR home cycle %0d: %s", cycle_i, message);
    errors++;
  endfunction

  function automatic int unsigned grant_latency();
    return (grant_max_i > grant_min_i) ? $urandom_range(grant_max_i, grant_min_i) : grant_min_i;
  endfunction

  function automatic bit roll(int unsigned rate);
    return $urandom_range(999) < rate;
  endfunction

  // Every line is known from the first message that names it
  function automatic void touch(line_t line);
    if (!lines.exists(line)) begin
      line_info_t info;
      info.owner                 = OWNER_HOME;
      info.asu_slot              = 0;
      info.asu_word              = '0;
      info.granted               = 1'b0;
      info.ops                   = 0;
      info.blocked               = 1'b0;
      info.block_ops             = 0;
      info.recall_out            = 1'b0;
      info.recall_seen           = 1'b0;
      info.release_seen          = 1'b0;
      info.release_before_recall = 1'b0;
      info.core_next             = 1'b0;
      info.acquire_pending       = 1'b0;
      info.read_pending          = 1'b0;
      info.read_id               = 0;
      info.read_word             = '0;
      info.read_at               = 0;
      info.acquire_slot          = 0;
      info.acquire_word          = '0;
      info.acquire_at            = 0;
      info.core_until            = 0;
      info.core_word             = '0;
      lines[line]                = info;
      for (int unsigned w = 0; w < WordsPerLine; w++) begin
        memory[line][w]   = longint'($urandom_range(1000, 1)) * 1_000_000;
        expected[line][w] = memory[line][w];
      end
    end
  endfunction

  function automatic void send(home_rsp_t msg, longint not_before);
    rsp_entry_t entry;
    entry.msg        = msg;
    entry.not_before = not_before;
    rsp_fifo.push_back(entry);
  endfunction

  function automatic void send_recall(line_t line, longint not_before, bit for_core);
    home_rsp_t msg;
    msg      = '0;
    msg.kind = HRSP_RECALL;
    msg.line = line;
    send(msg, not_before);
    lines[line].recall_out            = 1'b1;
    lines[line].recall_seen           = 1'b0;
    lines[line].release_seen          = 1'b0;
    lines[line].release_before_recall = 1'b0;
    lines[line].core_next             = for_core;
    recalls++;
  endfunction

  // The operations of one grant: at least one, and no more than one once the line is blocked
  function automatic void check_epoch(line_t line, string what);
    line_info_t info;
    info = lines[line];
    if (!info.granted) fail($sformatf("%s of line %h before its grant arrived", what, line));
    if (info.ops == 0)
      fail($sformatf("%s of line %h with no operation since the grant", what, line));
    if (info.blocked) begin
      if (info.ops - info.block_ops > 1) begin
        fail($sformatf(
             "%s of line %h after %0d operations past the block",
             what,
             line,
             info.ops - info.block_ops
             ));
      end
      if (info.block_ops == 0) begin
        if (info.ops != 1)
          fail($sformatf(
               "%s of line %h: grant blocked at once ran %0d operations", what, line, info.ops));
        blocked_first++;
      end
    end
  endfunction

  function automatic void give_back(line_t line, home_rel_t msg, string what);
    if (lines[line].asu_word != msg.word) begin
      fail($sformatf(
           "%s of line %h word %0d, granted word %0d", what, line, msg.word, lines[line].asu_word));
    end else if (msg.data != data_t'(expected[line][msg.word])) begin
      fail($sformatf(
           "%s of line %h word %0d returned %0d, expected %0d",
           what,
           line,
           msg.word,
           msg.data,
           expected[line][msg.word]
           ));
    end
    check_epoch(line, what);
    memory[line][msg.word]   = longint'(msg.data);
    expected[line][msg.word] = longint'(msg.data);
    lines[line].owner        = OWNER_HOME;
    lines[line].granted      = 1'b0;
  endfunction

  function automatic void core_takes(line_t line);
    lines[line].owner      = OWNER_CORE;
    lines[line].core_until = cycle_i + longint'($urandom_range(8, 1));
    lines[line].core_word  = word_idx_t'($urandom_range(WordsPerLine - 1));
    lines[line].core_next  = 1'b0;
    cores++;
  endfunction

  // The ASU loses its lines with its reset and the home is reset with it
  function automatic void reset_home();
    foreach (lines[line]) begin
      if (lines[line].owner == OWNER_ASU) begin
        for (int unsigned w = 0; w < WordsPerLine; w++) expected[line][w] = memory[line][w];
      end
      if (lines[line].owner == OWNER_CORE) begin
        memory[line][lines[line].core_word] += CoreStore;
        expected[line][lines[line].core_word] += CoreStore;
      end
      lines[line].owner                 = OWNER_HOME;
      lines[line].granted               = 1'b0;
      lines[line].blocked               = 1'b0;
      lines[line].recall_out            = 1'b0;
      lines[line].recall_seen           = 1'b0;
      lines[line].release_seen          = 1'b0;
      lines[line].release_before_recall = 1'b0;
      lines[line].core_next             = 1'b0;
      lines[line].acquire_pending       = 1'b0;
      lines[line].read_pending          = 1'b0;
    end
    rsp_fifo.delete();
    for (int unsigned s = 0; s < NumOwnedLines; s++) acquire_open[s] = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_home();
      req_ready_q <= 1'b0;
      rel_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
      asu_lines_q <= 0;
      quiet_q     <= 1'b1;
    end else begin
      line_t       line;
      line_t       owned [$];
      line_t       free  [$];
      int unsigned count;
      logic        quiet;

      // Operations and write-backs may only touch lines the ASU owns
      if (op_valid_i) begin
        line = op_line_i;
        touch(line);
        if (lines[line].owner != OWNER_ASU || !lines[line].granted) begin
          fail($sformatf("operation on line %h, which the ASU does not own", line));
        end else if (lines[line].asu_slot != int'(op_slot_i) ||
                     lines[line].asu_word != op_word_i) begin
          fail($sformatf(
               "operation on line %h word %0d in slot %0d, granted word %0d to slot %0d",
               line,
               op_word_i,
               op_slot_i,
               lines[line].asu_word,
               lines[line].asu_slot
               ));
        end
        if (!op_arm_i) expected[line][op_word_i] += 1;
        lines[line].ops++;
        if (lines[line].blocked && lines[line].ops - lines[line].block_ops > 1) begin
          fail($sformatf("second operation on line %h after a recall or flush", line));
        end
      end
      if (wb_valid_i) begin
        line = wb_line_i;
        if (!lines.exists(
                line
            ) || lines[line].owner != OWNER_ASU || lines[line].asu_slot != int'(wb_slot_i) ||
                lines[line].asu_word != wb_word_i) begin
          fail($sformatf("write-back to line %h word %0d after it was given back", line, wb_word_i
               ));
        end
      end

      // A flush blocks every line owned at that time after its first operation
      if (flush_i) begin
        foreach (lines[l]) begin
          if (lines[l].owner == OWNER_ASU && lines[l].granted && !lines[l].blocked) begin
            lines[l].blocked   = 1'b1;
            lines[l].block_ops = lines[l].ops;
          end
        end
      end

      // Response channel, one ordered stream. A message takes effect in the cycle the ASU sees it.
      if (rsp_valid_q) begin
        if (!home_rsp_ready_i) fail("response channel stalled by the ASU");
        line = rsp_q.line;
        if (rsp_q.kind == HRSP_GRANT) begin
          lines[line].granted                 = 1'b1;
          lines[line].ops                     = 0;
          lines[line].blocked                 = flush_busy_i;
          lines[line].block_ops               = 0;
          acquire_open[slot_idx_t'(rsp_q.id)] = 1'b0;
          if (roll(grant_recall_rate_i) && !lines[line].recall_out) begin
            longint delay;
            delay = (grant_recall_delay_i < 0) ? longint'($urandom_range(3)) :
                longint'(grant_recall_delay_i);
            send_recall(line, cycle_i + delay, 1'b0);
          end
        end else if (rsp_q.kind == HRSP_RECALL) begin
          lines[line].recall_seen = 1'b1;
          if (lines[line].owner == OWNER_ASU && lines[line].granted && !lines[line].blocked) begin
            lines[line].blocked   = 1'b1;
            lines[line].block_ops = lines[line].ops;
          end
          if (lines[line].release_seen) stale_late++;
          if (lines[line].acquire_pending) stale_acquiring++;
        end
      end
      rsp_valid_q <= 1'b0;
      if (rsp_fifo.size() != 0 && cycle_i >= rsp_fifo[0].not_before) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= rsp_fifo.pop_front().msg;
      end

      // Request channel. No request may name a line whose release the home has not accepted.
      if (home_req_valid_i) begin
        touch(home_req_i.line);
        if (lines[home_req_i.line].owner == OWNER_ASU) begin
          fail($sformatf("request for line %h before its release was accepted", home_req_i.line));
        end
      end
      if (home_req_valid_i && req_ready_q) begin
        line = home_req_i.line;
        if (home_req_i.kind == HREQ_READ) begin
          // READ only for a line the ASU neither holds nor acquires, one per line
          if (lines[line].acquire_pending || lines[line].read_pending) begin
            fail($sformatf("READ for line %h with a request outstanding", line));
          end else begin
            lines[line].read_pending = 1'b1;
            lines[line].read_id      = int'(home_req_i.id);
            lines[line].read_word    = home_req_i.word;
            lines[line].read_at      = cycle_i + longint'(grant_latency());
            reads++;
          end
        end else if (home_req_i.id >= home_id_t'(NumOwnedLines)) begin
          fail($sformatf("ACQUIRE with id %0d", home_req_i.id));
        end else if (acquire_open[slot_idx_t'(home_req_i.id)]) begin
          fail($sformatf("second ACQUIRE outstanding for slot %0d", home_req_i.id));
        end else if (lines[line].acquire_pending) begin
          fail($sformatf("second ACQUIRE outstanding for line %h", line));
        end else begin
          acquire_open[slot_idx_t'(home_req_i.id)] = 1'b1;
          lines[line].acquire_pending              = 1'b1;
          lines[line].acquire_slot                 = int'(home_req_i.id);
          lines[line].acquire_word                 = home_req_i.word;
          lines[line].acquire_at                   = cycle_i + longint'(grant_latency());
        end
      end

      // A release on the channel may cross a recall the home sends now
      if (home_rel_valid_i && home_rel_i.kind == HREL_RELEASE && lines.exists(
              home_rel_i.line
          ) && lines[home_rel_i.line].owner == OWNER_ASU && lines[home_rel_i.line].granted &&
              !lines[home_rel_i.line].recall_out && roll(
              cross_rate_i
          )) begin
        send_recall(home_rel_i.line, cycle_i + 1 + longint'(cross_delay_i), 1'b1);
      end

      // Release channel
      if (home_rel_valid_i && rel_ready_q) begin
        home_rel_t msg;
        msg  = home_rel_i;
        line = msg.line;
        touch(line);
        if (msg.kind == HREL_RELEASE) begin
          releases++;
          if (lines[line].owner != OWNER_ASU || !msg.has_data) begin
            fail($sformatf("RELEASE of line %h, which the ASU does not own", line));
          end else begin
            give_back(line, msg, "RELEASE");
            if (lines[line].recall_out) begin
              lines[line].release_seen          = 1'b1;
              lines[line].release_before_recall = !lines[line].recall_seen;
            end
          end
        end else if (msg.has_data) begin
          recall_data++;
          if (!lines[line].recall_out || !lines[line].recall_seen) begin
            fail($sformatf("RECALL_ACK with data for line %h, which was not recalled", line));
          end else if (lines[line].owner != OWNER_ASU || lines[line].release_seen) begin
            fail($sformatf("RECALL_ACK with data for line %h after its release", line));
          end else begin
            give_back(line, msg, "RECALL_ACK");
            lines[line].recall_out = 1'b0;
            if (lines[line].core_next) core_takes(line);
          end
        end else begin
          stales++;
          if (!lines[line].recall_out || !lines[line].recall_seen) begin
            fail($sformatf("RECALL_ACK without data for line %h, which was not recalled", line));
          end else if (!lines[line].release_seen || lines[line].owner == OWNER_ASU) begin
            fail($sformatf("RECALL_ACK without data for line %h, which the ASU still owns", line));
          end else begin
            if (!lines[line].release_before_recall) stale_early++;
            lines[line].recall_out   = 1'b0;
            lines[line].release_seen = 1'b0;
            if (lines[line].core_next) core_takes(line);
          end
        end
      end

      // Core stores
      foreach (lines[l]) begin
        if (lines[l].owner == OWNER_CORE && cycle_i >= lines[l].core_until) begin
          memory[l][lines[l].core_word] += CoreStore;
          expected[l][lines[l].core_word] += CoreStore;
          lines[l].owner = OWNER_HOME;
        end
      end

      // READ_DATA once a core store in progress has landed, without a change of owner
      foreach (lines[l]) begin
        if (lines[l].read_pending && cycle_i >= lines[l].read_at &&
            lines[l].owner == OWNER_HOME) begin
          home_rsp_t msg;
          msg      = '0;
          msg.kind = HRSP_READ_DATA;
          msg.id   = home_id_t'(lines[l].read_id);
          msg.line = l;
          msg.data = data_t'(memory[l][lines[l].read_word]);
          send(msg, cycle_i + 1 + longint'($urandom_range(rsp_delay_max_i)));
          lines[l].read_pending = 1'b0;
        end
      end

      // Grants, only for a line no one else owns and that has no recall open
      foreach (lines[l]) begin
        if (lines[l].acquire_pending && cycle_i >= lines[l].acquire_at &&
            lines[l].owner == OWNER_HOME && !lines[l].recall_out) begin
          home_rsp_t msg;
          msg      = '0;
          msg.kind = HRSP_GRANT;
          msg.id   = home_id_t'(lines[l].acquire_slot);
          msg.line = l;
          msg.data = data_t'(memory[l][lines[l].acquire_word]);
          send(msg, cycle_i + 1 + longint'($urandom_range(rsp_delay_max_i)));
          lines[l].owner           = OWNER_ASU;
          lines[l].asu_slot        = lines[l].acquire_slot;
          lines[l].asu_word        = lines[l].acquire_word;
          lines[l].granted         = 1'b0;
          lines[l].acquire_pending = 1'b0;
          grants++;
        end
      end

      // Random recalls and core accesses
      owned.delete();
      free.delete();
      foreach (lines[l]) begin
        if (lines[l].owner == OWNER_ASU && !lines[l].recall_out) owned.push_back(l);
        if (lines[l].owner == OWNER_HOME && !lines[l].recall_out) free.push_back(l);
      end
      if (owned.size() != 0 && roll(recall_rate_i)) begin
        send_recall(owned[$urandom_range(owned.size()-1)], cycle_i + 1 + longint'($urandom_range(
                    rsp_delay_max_i)), roll(500));
      end
      if (free.size() != 0 && roll(core_rate_i)) begin
        core_takes(free[$urandom_range(free.size()-1)]);
      end

      // Final comparison of memory with the expected values
      if (final_check_i) begin
        foreach (lines[l]) begin
          if (lines[l].owner == OWNER_ASU) fail($sformatf("line %h still owned by the ASU", l));
          if (lines[l].recall_out) fail($sformatf("recall of line %h never answered", l));
          if (lines[l].acquire_pending) fail($sformatf("ACQUIRE of line %h never granted", l));
          if (lines[l].read_pending) fail($sformatf("READ of line %h never answered", l));
          for (int unsigned w = 0; w < WordsPerLine; w++) begin
            if (memory[l][w] != expected[l][w]) begin
              fail($sformatf(
                   "line %h word %0d holds %0d, expected %0d", l, w, memory[l][w], expected[l][w]));
            end
          end
        end
      end

      count = 0;
      quiet = rsp_fifo.size() == 0;
      foreach (lines[l]) begin
        if (lines[l].owner == OWNER_ASU) count++;
        if (lines[l].owner != OWNER_HOME || lines[l].recall_out || lines[l].acquire_pending ||
            lines[l].read_pending) begin
          quiet = 1'b0;
        end
      end
      asu_lines_q <= count;
      quiet_q     <= quiet;
      req_ready_q <= roll(req_ready_rate_i);
      rel_ready_q <= roll(rel_ready_rate_i);
    end
  end

  assign home_req_ready_o        = req_ready_q;
  assign home_rel_ready_o        = rel_ready_q;
  assign home_rsp_valid_o        = rsp_valid_q;
  assign home_rsp_o              = rsp_q;
  assign error_count_o           = errors;
  assign asu_lines_o             = asu_lines_q;
  assign quiet_o                 = quiet_q;
  assign grant_count_o           = grants;
  assign recall_count_o          = recalls;
  assign recall_data_count_o     = recall_data;
  assign stale_count_o           = stales;
  assign stale_early_count_o     = stale_early;
  assign stale_late_count_o      = stale_late;
  assign stale_acquiring_count_o = stale_acquiring;
  assign blocked_first_count_o   = blocked_first;
  assign release_count_o         = releases;
  assign core_count_o            = cores;
  assign read_count_o            = reads;

endmodule
