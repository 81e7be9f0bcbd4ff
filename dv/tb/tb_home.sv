// Directory home node with two caching cores, seen by the ASU through the home port

module tb_home
  import asu_pkg::*;
  import tb_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  home_req_t    req_i,
  input  logic         rel_valid_i,
  output logic         rel_ready_o,
  input  home_rel_t    rel_i,
  output logic         rsp_valid_o,
  input  logic         rsp_ready_i,
  output home_rsp_t    rsp_o,
  output logic         notice_valid_o,
  input  logic         notice_ready_i,
  output home_notice_t notice_o
);

  typedef enum int {
    ITEM_ACQUIRE,
    ITEM_READ,
    ITEM_LOAD,
    ITEM_STORE,
    ITEM_EVICT
  } item_kind_e;

  // One transaction waiting at the directory. Each line serves its own in order.
  typedef struct {
    item_kind_e kind;
    word_idx_t word;
    home_id_t id;
    int core;
    data_t value;
    longint unsigned due;
  } item_t;

  typedef struct packed {
    logic [NumCachingCores-1:0] shared;
    logic [NumCachingCores-1:0] modified;
    logic asu_owner;
    word_idx_t asu_word;
    logic asu_acquiring;
    logic recall_open;
    logic recall_data;
  } dir_entry_t;

  typedef struct {
    home_rsp_t msg;
    word_idx_t word;
    longint unsigned not_before;
  } out_t;

  data_t mem[word_addr_t];
  data_t cached[NumCachingCores][word_addr_t];
  dir_entry_t dir[line_t];
  data_t grant_value[line_t];
  item_t work[line_t][$];
  out_t rsp_out[$];
  line_t notice_out[$];
  logic [NumOwnedLines-1:0] acquire_id_busy;
  logic [31:0] read_id_busy;
  longint unsigned now;

  // A downgrade for READ writes nothing new, so a home may leave out its notice. The
  // monitor tests set this to keep an arm against a dirty copy armed.
  bit quiet_downgrade = 0;

  // With crossings forced, each message on the release channel is seen for a cycle before it is taken
  bit rel_seen;
  int unsigned rel_hold;

  // Release channel hold, in cycles the current message has waited
  int unsigned rel_age;

  // Edges of the last RECALL transfer and of the first cycle of the last RELEASE, per line
  longint unsigned recall_edge[line_t];
  longint unsigned release_edge[line_t];
  longint unsigned handback_edge[line_t];

  // Statistics for the tests
  int unsigned acquires;
  int unsigned grants;
  int unsigned releases;
  int unsigned recalls;
  int unsigned recall_acks_data;
  int unsigned recall_acks_stale;
  int unsigned notices;
  int unsigned core_stores;
  longint unsigned acquire_cycle[NumOwnedLines];
  int unsigned grant_latency_min;
  int unsigned grant_latency_max;
  data_t returned[line_t];
  line_t last_released_line;
  word_idx_t last_released_word;
  bit last_release_valid;

  initial begin
    req_ready_o = 1'b0;
    rel_ready_o = 1'b0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    notice_valid_o = 1'b0;
    notice_o = '0;
    now = 0;
    clear();
  end

  function automatic void clear();
    mem.delete();
    foreach (cached[c]) cached[c].delete();
    dir.delete();
    grant_value.delete();
    work.delete();
    rsp_out.delete();
    notice_out.delete();
    acquire_id_busy = '0;
    read_id_busy = '0;
    rel_seen = 0;
    rel_hold = 0;
    rel_age = 0;
    recall_edge.delete();
    release_edge.delete();
    handback_edge.delete();
    returned.delete();
    acquires = 0;
    grants = 0;
    releases = 0;
    recalls = 0;
    recall_acks_data = 0;
    recall_acks_stale = 0;
    notices = 0;
    core_stores = 0;
    last_release_valid = 0;
    grant_latency_min = '1;
    grant_latency_max = 0;
  endfunction

  function automatic data_t mem_word(word_addr_t address);
    if (!mem.exists(address)) mem[address] = initial_word(env.seed, address);
    return mem[address];
  endfunction

  function automatic dir_entry_t dir_get(line_t line);
    return dir.exists(line) ? dir[line] : '0;
  endfunction

  // At most one of the ASU and the caching cores may write, and nobody holds a copy beside it
  function automatic void check_line(line_t line, dir_entry_t d);
    int unsigned writers = $countones(d.modified) + int'(d.asu_owner);
    if (writers > 1) env.error($sformatf("home: line %09h has %0d writers", line, writers));
    if (writers == 1 && (d.shared & ~d.modified) != '0)
      env.error($sformatf("home: line %09h is shared beside its writer", line));
    if ((d.shared & d.modified) != '0)
      env.error($sformatf("home: line %09h shared and modified in one core", line));
  endfunction

  function automatic void write_back(line_t line, int core, bit raise_notice = 1);
    for (int w = 0; w < WordsPerLine; w++) begin
      word_addr_t wa = word_addr(line, word_idx_t'(w));
      if (cached[core].exists(wa)) mem[wa] = cached[core][wa];
    end
    if (raise_notice) notice(line);
  endfunction

  function automatic void drop_copy(line_t line, int core);
    for (int w = 0; w < WordsPerLine; w++) cached[core].delete(word_addr(line, word_idx_t'(w)));
  endfunction

  function automatic void fill(line_t line, int core);
    for (int w = 0; w < WordsPerLine; w++) begin
      word_addr_t wa = word_addr(line, word_idx_t'(w));
      cached[core][wa] = mem_word(wa);
    end
  endfunction

  function automatic void notice(line_t line);
    notice_out.push_back(line);
    notices++;
  endfunction

  function automatic void send(home_rsp_type_e kind, home_id_t id, line_t line, data_t data,
                               word_idx_t word, int unsigned delay);
    out_t o;
    o.msg.kind = kind;
    o.msg.id = id;
    o.msg.line = line;
    o.msg.data = data;
    o.word = word;
    o.not_before = now + 1 + delay;
    rsp_out.push_back(o);
  endfunction

  // Ask the ASU for the line. The item waits until the data is back.
  function automatic void recall(line_t line, ref dir_entry_t d, input int unsigned delay);
    if (d.recall_open) return;
    d.recall_open = 1;
    d.recall_data = 0;
    recalls++;
    send(HRSP_RECALL, '0, line, '0, '0, delay);
  endfunction

  function automatic bit process(line_t line, item_t it);
    dir_entry_t d = dir_get(line);
    int other = 1 - it.core;

    case (it.kind)
      ITEM_ACQUIRE: begin
        if (env.home_freeze || d.recall_open) return 0;
        for (int c = 0; c < NumCachingCores; c++) begin
          if (d.modified[c]) write_back(line, c);
          if (d.modified[c] || d.shared[c]) drop_copy(line, c);
        end
        d.modified = '0;
        d.shared = '0;
        d.asu_owner = 1;
        d.asu_word = it.word;
        d.asu_acquiring = 0;
        grant_value[line] = mem_word(word_addr(line, it.word));
        send(HRSP_GRANT, it.id, line, grant_value[line], it.word, 0);
        acquire_id_busy[it.id[SlotIdxWidth-1:0]] = 1'b0;
        notice(line);
      end

      ITEM_READ: begin
        if (env.home_freeze) return 0;
        for (int c = 0; c < NumCachingCores; c++) begin
          if (d.modified[c]) begin
            write_back(line, c, !quiet_downgrade);
            d.modified[c] = 0;
            d.shared[c] = 1;
            env.hit("home_read_downgrade");
          end
        end
        send(HRSP_READ_DATA, it.id, line, mem_word(word_addr(line, it.word)), it.word, 0);
        read_id_busy[it.id] = 1'b0;
      end

      ITEM_STORE, ITEM_LOAD: begin
        if (d.asu_owner) begin
          recall(line, d, 0);
          dir[line] = d;
          return 0;
        end
        if (d.modified[other]) begin
          write_back(line, other);
          d.modified[other] = 0;
          if (it.kind == ITEM_LOAD) d.shared[other] = 1;
          else drop_copy(line, other);
        end
        if (it.kind == ITEM_STORE) begin
          if (d.shared[other]) drop_copy(line, other);
          d.shared[other] = 0;
          if (!d.modified[it.core]) begin
            if (!d.shared[it.core]) fill(line, it.core);
            d.shared[it.core] = 0;
            d.modified[it.core] = 1;
            notice(line);
          end
          cached[it.core][word_addr(line, it.word)] = it.value;
          env.model.core_write(line, it.word, it.value);
          core_stores++;
          env.hit("home_core_store");
        end else if (!d.modified[it.core] && !d.shared[it.core]) begin
          fill(line, it.core);
          d.shared[it.core] = 1;
        end
      end

      ITEM_EVICT: begin
        if (d.modified[it.core]) write_back(line, it.core);
        if (d.modified[it.core] || d.shared[it.core]) drop_copy(line, it.core);
        d.modified[it.core] = 0;
        d.shared[it.core] = 0;
      end

      default: ;
    endcase

    dir[line] = d;
    check_line(line, d);
    return 1;
  endfunction

  function automatic void add_work(line_t line, item_t it, bit front);
    if (front) work[line].push_front(it);
    else work[line].push_back(it);
  endfunction

  function automatic item_t core_item(item_kind_e kind, int core, word_idx_t word, int unsigned delay);
    item_t it;
    it.kind = kind;
    it.core = core;
    it.word = word;
    it.id = '0;
    it.value = {$urandom, $urandom};
    it.due = now + delay;
    return it;
  endfunction

  // Requests from the ASU
  function automatic void take_request(home_req_t r);
    dir_entry_t d = dir_get(r.line);
    item_t it;
    int unsigned latency;

    if (d.asu_owner || (r.kind == HREQ_ACQUIRE && d.asu_acquiring))
      env.error($sformatf("home: %s of line %09h, which the ASU already holds or is acquiring",
                          r.kind.name(), r.line));
    if (handback_edge.exists(r.line) && now - handback_edge[r.line] <= 2)
      env.hit($sformatf("home_request_%0d_after_handback", now - handback_edge[r.line]));
    latency = env.home_fixed ? env.home_latency :
        $urandom_range(env.home_latency_max, env.home_latency_min);
    it.kind = (r.kind == HREQ_ACQUIRE) ? ITEM_ACQUIRE : ITEM_READ;
    it.word = r.word;
    it.id = r.id;
    it.core = 0;
    it.value = '0;
    it.due = now + ((latency > 0) ? latency - 1 : 0);

    if (r.kind == HREQ_ACQUIRE) begin
      if (r.id >= NumOwnedLines) env.error($sformatf("home: ACQUIRE id %0d out of range", r.id));
      else if (acquire_id_busy[r.id[SlotIdxWidth-1:0]])
        env.error($sformatf("home: ACQUIRE id %0d reused before its GRANT", r.id));
      else acquire_id_busy[r.id[SlotIdxWidth-1:0]] = 1'b1;
      acquire_cycle[r.id[SlotIdxWidth-1:0]] = now;
      d.asu_acquiring = 1;
      dir[r.line] = d;
      acquires++;
      if (d.recall_open) env.hit("home_acquire_during_recall");
      if (last_release_valid && last_released_line == r.line && last_released_word != r.word)
        env.hit("home_word_switch");
    end else begin
      if (read_id_busy[r.id]) env.error($sformatf("home: READ id %0d reused before its data", r.id));
      read_id_busy[r.id] = 1'b1;
      env.hit("home_read");
    end
    add_work(r.line, it, 0);
  endfunction

  // Release channel
  function automatic void take_release(home_rel_t r);
    dir_entry_t d = dir_get(r.line);
    word_addr_t wa = word_addr(r.line, r.word);

    if (r.kind == HREL_RELEASE) begin
      releases++;
      env.hit("home_release");
      if (!r.has_data) env.error($sformatf("home: RELEASE of line %09h without data", r.line));
      if (!d.asu_owner) begin
        env.error($sformatf("home: RELEASE of line %09h, which the ASU does not hold", r.line));
        return;
      end
      if (r.word != d.asu_word)
        env.error($sformatf("home: RELEASE of line %09h word %0d, granted word %0d", r.line,
                            r.word, d.asu_word));
      mem[wa] = r.data;
      returned[r.line] = r.data;
      handback_edge[r.line] = now;
      env.model.epoch_close(r.line, r.word, r.data);
      progress_check(r.line, r.data);
      d.asu_owner = 0;
      if (d.recall_open) begin
        d.recall_data = 1;
        env.hit("home_release_crossed_recall");
        if (recall_edge.exists(r.line) && recall_edge[r.line] == now)
          env.hit("home_release_taken_as_recall_sent");
      end
      last_released_line = r.line;
      last_released_word = r.word;
      last_release_valid = 1;
    end else begin
      if (!d.recall_open) begin
        env.error($sformatf("home: RECALL_ACK for line %09h, which is not being recalled", r.line));
        return;
      end
      if (r.has_data) begin
        recall_acks_data++;
        env.hit("home_recall_ack_data");
        if (!d.asu_owner || d.recall_data) begin
          env.error($sformatf("home: RECALL_ACK with data for line %09h after its RELEASE", r.line));
        end else begin
          if (r.word != d.asu_word)
            env.error($sformatf("home: RECALL_ACK of line %09h word %0d, granted word %0d",
                                r.line, r.word, d.asu_word));
          mem[wa] = r.data;
          returned[r.line] = r.data;
          handback_edge[r.line] = now;
          env.model.epoch_close(r.line, r.word, r.data);
          progress_check(r.line, r.data);
          d.asu_owner = 0;
        end
      end else begin
        recall_acks_stale++;
        env.hit("home_recall_ack_stale");
        if (d.asu_owner)
          env.error($sformatf("home: RECALL_ACK without data for line %09h, which the ASU holds",
                              r.line));
      end
      d.recall_open = 0;
      d.recall_data = 0;
    end
    dir[r.line] = d;
    check_line(r.line, d);
  endfunction

  // With operands that always change the word, an epoch that returns its grant value did nothing
  function automatic void progress_check(line_t line, data_t data);
    if (env.grant_progress_check && grant_value.exists(line) && grant_value[line] == data)
      env.error($sformatf("home: line %09h returned unchanged, no operation completed on its GRANT",
                          line));
  endfunction

  // Random caching core traffic on the lines of the test
  function automatic void core_traffic();
    line_t line;
    item_t it;
    int unsigned draw;
    if (env.cache_stop || env.cache_rate_permille == 0 || env.cache_lines.size() == 0) return;
    if ($urandom_range(999) >= env.cache_rate_permille) return;
    line = env.cache_lines[$urandom_range(env.cache_lines.size() - 1)];
    if (work.exists(line) && work[line].size() >= 3) return;
    draw = $urandom_range(99);
    it = core_item(draw < 60 ? ITEM_STORE : draw < 85 ? ITEM_LOAD : ITEM_EVICT,
                   int'($urandom_range(NumCachingCores - 1)), word_idx_t'($urandom),
                   1 + $urandom_range(6));
    add_work(line, it, 0);
  endfunction

  // Stores forced by the tests, placed ahead of the line's queue
  function automatic void forced_recalls();
    for (int i = 0; i < env.recall_requests.size(); i++) begin
      if (env.recall_due[i] > now) continue;
      add_work(env.recall_requests[i], core_item(ITEM_STORE, 0, '0, 0), 1);
      env.recall_requests.delete(i);
      env.recall_due.delete(i);
      i--;
    end
  endfunction

  function automatic void serve_lines();
    line_t lines[$];
    foreach (work[line]) lines.push_back(line);
    foreach (lines[i]) begin
      while (work[lines[i]].size() > 0 && work[lines[i]][0].due <= now) begin
        if (!process(lines[i], work[lines[i]][0])) break;
        void'(work[lines[i]].pop_front());
      end
      if (work[lines[i]].size() == 0) work.delete(lines[i]);
    end
  endfunction

  // A recall in one of the cycles after a GRANT, ahead of everything else on the line
  function automatic void grant_hook(line_t line);
    item_t it;
    if (env.dr2_offset < 0 || env.dr2_remaining == 0) return;
    env.dr2_remaining--;
    it = core_item(ITEM_STORE, 1, '0, 0);
    it.due = now + env.dr2_offset;
    add_work(line, it, 1);
    env.hit($sformatf("home_recall_after_grant_%0d", env.dr2_offset));
  endfunction

  // A recall decided just before a RELEASE of the same line is taken
  function automatic void crossing_hook(home_rel_t r);
    dir_entry_t d = dir_get(r.line);
    item_t it;
    int unsigned delay = $urandom_range(3);
    if (r.kind != HREL_RELEASE || !d.asu_owner || d.recall_open) return;
    if ($urandom_range(99) >= env.dr3_pct) return;
    recall(r.line, d, delay);
    dir[r.line] = d;
    it = core_item(ITEM_STORE, int'($urandom_range(1)), word_idx_t'($urandom), 0);
    add_work(r.line, it, 1);
    rel_hold = $urandom_range(3);
    env.hit("home_crossing_forced");
    env.hit($sformatf("home_crossing_recall_delay_%0d_hold_%0d", delay, rel_hold));
  endfunction

  // A recall and its core store, decided when a chosen line's RELEASE first shows on the release channel
  function automatic void release_recall_hook(home_rel_t r);
    dir_entry_t d = dir_get(r.line);
    if (env.release_recall_delay < 0 || r.kind != HREL_RELEASE || r.line != env.release_recall_line)
      return;
    if (!d.asu_owner || d.recall_open) return;
    recall(r.line, d, env.release_recall_delay);
    dir[r.line] = d;
    add_work(r.line, core_item(ITEM_STORE, 1, '0, 0), 1);
    env.release_recall_delay = -1;
    env.hit("home_recall_on_release");
  endfunction

  // Distance from the first cycle of a RELEASE to a RECALL of its line, in edges
  function automatic void recall_distance(line_t line);
    longint signed distance;
    if (!recall_edge.exists(line) || !release_edge.exists(line)) return;
    distance = longint'(recall_edge[line]) - longint'(release_edge[line]);
    if (distance >= -3 && distance <= 8) env.hit($sformatf("home_recall_at_release_%0d", distance));
  endfunction

  // Request order on the home port. No ACQUIRE or READ may be presented for a line while a
  // RELEASE or a RECALL_ACK with data of that line is on the release channel.
  always @(posedge clk_i) begin
    if (rst_ni && req_valid_i && rel_valid_i && req_i.line == rel_i.line &&
        (rel_i.kind == HREL_RELEASE || rel_i.has_data))
      env.error($sformatf("home: %s of line %09h presented while its %s%s waits on the release channel",
                          req_i.kind.name(), req_i.line, rel_i.kind.name(),
                          rel_i.kind == HREL_RELEASE ? "" : " with data"));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    out_t o;
    int unsigned latency;
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rel_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      notice_valid_o <= 1'b0;
      clear();
    end else begin
      now++;

      // Transfers of the last cycle
      if (rsp_valid_o && rsp_ready_i) begin
        o = rsp_out.pop_front();
        case (o.msg.kind)
          HRSP_GRANT: begin
            grants++;
            latency = int'(now - acquire_cycle[o.msg.id[SlotIdxWidth-1:0]]);
            if (latency < grant_latency_min) grant_latency_min = latency;
            if (latency > grant_latency_max) grant_latency_max = latency;
            env.model.epoch_open(o.msg.line, o.word, o.msg.data);
            grant_hook(o.msg.line);
          end
          HRSP_RECALL: begin
            env.hit("home_recall_sent");
            recall_edge[o.msg.line] = now;
            recall_distance(o.msg.line);
            if (env.model.line_order.exists(o.msg.line)) env.hit("recall_with_line_busy");
          end
          default: ;
        endcase
      end
      if (notice_valid_o && notice_ready_i) void'(notice_out.pop_front());

      if (rel_valid_i && rel_age == 0) begin
        if (rel_i.kind == HREL_RELEASE) begin
          release_edge[rel_i.line] = now;
          recall_distance(rel_i.line);
        end
        release_recall_hook(rel_i);
      end
      if (rel_valid_i && rel_ready_o) rel_age = 0;
      else if (rel_valid_i) begin
        rel_age++;
        if (env.rel_hold_cycles > 0) env.hit("home_release_held");
      end

      if (rel_seen && rel_hold > 0) rel_hold--;
      if (rel_valid_i && !rel_ready_o && !rel_seen && env.dr3_pct > 0) begin
        rel_seen = 1;
        crossing_hook(rel_i);
      end
      if (req_valid_i && req_ready_o) take_request(req_i);
      if (rel_valid_i && rel_ready_o) begin
        take_release(rel_i);
        rel_seen = 0;
      end

      // Directory work
      forced_recalls();
      core_traffic();
      serve_lines();

      // Outputs of the next cycle
      rsp_valid_o <= rsp_out.size() > 0 && rsp_out[0].not_before <= now + 1;
      if (rsp_out.size() > 0) rsp_o <= rsp_out[0].msg;
      notice_valid_o <= notice_out.size() > 0;
      if (notice_out.size() > 0) notice_o <= '{line: notice_out[0]};
      req_ready_o <= !env.req_stall &&
          (env.home_fixed || ($urandom_range(99) < env.home_req_ready_pct));
      if (env.dr3_pct > 0) begin
        rel_ready_o <= rel_seen && rel_hold == 0 && !(rel_valid_i && rel_ready_o);
      end else if (env.rel_hold_cycles > 0) begin
        rel_ready_o <= rel_age >= env.rel_hold_cycles;
      end else begin
        rel_ready_o <= env.home_fixed || ($urandom_range(99) < env.home_rel_ready_pct);
      end
    end
  end

  // Bench access
  function automatic int unsigned lines_held_by_asu();
    int unsigned n = 0;
    foreach (dir[line]) if (dir[line].asu_owner) n++;
    return n;
  endfunction

  function automatic bit line_held_by_asu(line_t line);
    return dir.exists(line) && dir[line].asu_owner;
  endfunction

  // Caching-core accesses queued by the tests behind the line's other work
  function automatic void core_store(line_t line, word_idx_t word, int core, data_t value,
                                     int unsigned delay = 0);
    item_t it = core_item(ITEM_STORE, core, word, delay);
    it.value = value;
    add_work(line, it, 0);
  endfunction

  function automatic void core_load(line_t line, int core, int unsigned delay = 0);
    add_work(line, core_item(ITEM_LOAD, core, '0, delay), 0);
  endfunction

  function automatic void core_evict(line_t line, int core, int unsigned delay = 0);
    add_work(line, core_item(ITEM_EVICT, core, '0, delay), 0);
  endfunction

  function automatic bit line_modified_by(line_t line, int core);
    return dir.exists(line) && dir[line].modified[core];
  endfunction

  function automatic bit line_idle(line_t line);
    return !work.exists(line);
  endfunction

  function automatic bit quiet();
    return work.size() == 0 && rsp_out.size() == 0 && notice_out.size() == 0 &&
        env.recall_requests.size() == 0;
  endfunction

  // Write every core copy back and compare the memory with the model
  function automatic void drain_and_compare();
    int unsigned mismatches = 0;
    foreach (dir[line]) begin
      for (int c = 0; c < NumCachingCores; c++) begin
        if (dir[line].modified[c]) write_back(line, c);
        drop_copy(line, c);
      end
      dir[line].modified = '0;
      dir[line].shared = '0;
    end
    notice_out.delete();
    foreach (mem[wa]) begin
      if (mem[wa] != env.model.image_word(wa)) begin
        mismatches++;
        if (mismatches <= 5)
          env.error($sformatf("memory word %010h is %016h, model has %016h", {wa, 3'b000},
                              mem[wa], env.model.image_word(wa)));
      end
    end
    foreach (env.model.image[wa])
      if (!mem.exists(wa)) env.error($sformatf("memory word %010h was never written", {wa, 3'b000}));
    if (mismatches > 0) env.error($sformatf("%0d memory words differ from the model", mismatches));
  endfunction

endmodule
