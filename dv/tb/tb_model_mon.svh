    // Monitor arms, included in asu_ref_model

    // An arm from its acceptance to its answer. settled is the cycle from which the arm has
    // surely read its value (-1 while that is not known), and wake_due is the response-ready
    // count by which a write seen after settled must have answered it (0 while none is due).
    // collided is set by a write to another line with the same filter hash, which may wake
    // the arm when it sits in an overflow slot.
    typedef struct {
      tb_req_t req;
      line_t line;
      word_idx_t word;
      filter_idx_t hash;
      longint unsigned accepted;
      longint settled;
      longint eligible;
      longint unsigned wake_due;
      longint unsigned wake_cycle;
      bit written;
      bit collided;
      bit reported;
      int unsigned others_max;
      bit shared_source;
      domain_t domain;
      int unsigned domain_max;
      int unsigned mon_cap;
      bit kept;
    } arm_t;

    arm_t arms[int unsigned];
    data_t arm_seen[int unsigned][$];
    string arm_cause[int unsigned];

    // Notices accepted this many cycles before an arm may still be in flight to the monitor
    // unit when the arm allocates, so they count as writes in the arm's window.
    localparam int unsigned NoticeSlack = 16;

    longint unsigned now;
    longint unsigned ready_cycles;
    longint unsigned last_notice[line_t];
    longint unsigned hash_writes[filter_idx_t][line_t];
    int unsigned tick_div;
    longint unsigned tick_div_changed;

    // Bounds, set by the tests. mon_settle_cycles is how long an arm may take to read its
    // value once nothing of its line arrived ahead of it is left (0: only later requests on the
    // line settle it). mon_wake_bound counts response-ready cycles from a write to the wake.
    // mon_timeout_slack, when not 0, fails an arm still unanswered that long after arg + 1 ticks.
    int unsigned mon_settle_cycles = 0;
    int unsigned mon_wake_bound = 256;
    int unsigned mon_timeout_slack = 0;

    // Statistics
    int unsigned arm_accepted;
    int unsigned arm_immediate;
    int unsigned arm_hit_equal;
    int unsigned arm_wakes;
    int unsigned arm_spurious;
    int unsigned arm_collision_wakes;
    int unsigned arm_collision_hits;
    int unsigned arm_ambiguous;
    int unsigned arm_timeouts;
    int unsigned arm_retries;
    int unsigned arm_due;

    function void mon_reset();
      arms.delete();
      arm_seen.delete();
      arm_cause.delete();
      last_notice.delete();
      hash_writes.delete();
      tick_div = TickDivReset;
      tick_div_changed = now;
    endfunction

    function void set_tick_div(int unsigned value);
      if (value == tick_div) return;
      tick_div = value;
      tick_div_changed = now;
    endfunction

    // The overflow filter index: the line folded into 10-bit pieces with XOR
    function filter_idx_t filter_hash(line_t line);
      filter_idx_t hash = '0;
      for (int base = 0; base < LineAddrWidth; base += FilterIdxWidth)
        for (int k = 0; k < FilterIdxWidth && base + k < LineAddrWidth; k++) hash[k] ^= line[base + k];
      return hash;
    endfunction

    // Another line of the same hash was written in the window, or an atomic on one is in flight
    function bit hash_neighbour_busy(line_t line, filter_idx_t hash, longint unsigned since);
      if (hash_writes.exists(hash))
        foreach (hash_writes[hash][other])
          if (other != line && hash_writes[hash][other] + longint'(NoticeSlack) >= since) return 1;
      foreach (line_order[other])
        if (other != line && filter_hash(other) == hash) return 1;
      return 0;
    endfunction

    function void hash_write(line_t line);
      filter_idx_t hash = filter_hash(line);
      hash_writes[hash][line] = now;
      foreach (arms[k]) if (arms[k].hash == hash && arms[k].line != line) arms[k].collided = 1;
    endfunction

    function data_t arm_location(tb_req_t req, data_t word);
      if (req.size == SIZE_64) return word;
      return sign_extend32(req.addr[2] ? word[63:32] : word[31:0]);
    endfunction

    function data_t arm_expected(tb_req_t req);
      return (req.size == SIZE_64) ? req.data : sign_extend32(req.data[31:0]);
    endfunction

    function void note_seen(int unsigned k, data_t value);
      foreach (arm_seen[k][i]) if (arm_seen[k][i] == value) return;
      arm_seen[k].push_back(value);
    endfunction

    // Called from accept_request once the quota rule of the arm is known. An arm holds a
    // quota place only until it is armed, which the bench cannot see, so it never counts as
    // surely holding one, and it leaves the line order once its value is read.
    function void mon_accept(inout pending_t entry);
      arm_t arm;
      candidate_t list[$];
      int unsigned k = key(entry.req.source, entry.req.tag);
      int unsigned others = arms.size();
      int unsigned open[NumDomains];

      entry.counted_low = 0;
      entry.on_line = 0;
      arm.req = entry.req;
      arm.line = addr_line(entry.req.addr);
      arm.word = addr_word(entry.req.addr);
      arm.hash = filter_hash(arm.line);
      arm.accepted = now;
      arm.settled = -1;
      arm.eligible = -1;
      arm.wake_due = 0;
      arm.wake_cycle = 0;
      arm.reported = 0;
      arm.written = line_order.exists(arm.line) ||
          (last_notice.exists(arm.line) && now - last_notice[arm.line] <= longint'(NoticeSlack));
      arm.collided = hash_neighbour_busy(arm.line, arm.hash, now);
      arm.others_max = others;
      arm.shared_source = 0;
      arm.domain = entry.domain;
      foreach (open[d]) open[d] = 0;
      foreach (arms[o]) open[arms[o].domain]++;
      arm.domain_max = open[arm.domain];
      arm.mon_cap = dom_mon_cap(arm.domain);
      arm.kept = dom_mon_kept(arm.domain, open);
      foreach (arms[o]) begin
        if (arms[o].domain == arm.domain && open[arm.domain] > arms[o].domain_max)
          arms[o].domain_max = open[arm.domain];
        if (arms[o].req.source == entry.req.source) begin
          arm.shared_source = 1;
          arms[o].shared_source = 1;
        end
        if (others > arms[o].others_max) arms[o].others_max = others;
      end
      arms[k] = arm;
      arm_accepted++;

      // Every value the word may hold now
      arm_seen[k] = {};
      closure(arm.line, list);
      foreach (list[i])
        if (list[i].epoch >= 0 && epochs[arm.line][list[i].epoch].word == arm.word)
          note_seen(k, list[i].value);
      note_seen(k, image_word(word_addr(arm.line, arm.word)));
    endfunction

    // A value the word takes, from the home or from an ASU epoch. A value that an atomic
    // leaves is only seen by arms that arrived after that atomic.
    function void mon_value(line_t line, word_idx_t word, data_t value, int after_serial = -1);
      foreach (arms[k])
        if (arms[k].line == line && arms[k].word == word && int'(arms[k].req.serial) > after_serial)
          note_seen(k, value);
    endfunction

    function void mon_write(line_t line);
      hash_write(line);
      foreach (arms[k]) if (arms[k].line == line) arms[k].written = 1;
    endfunction

    function void due_wake(int unsigned k, string cause);
      if (arms[k].wake_due != 0) return;
      arm_due++;
      arms[k].wake_due = ready_cycles + longint'(mon_wake_bound);
      arms[k].wake_cycle = now;
      arm_cause[k] = cause;
    endfunction

    // NOTICE transferred at the home port
    function void mon_notice(line_t line);
      last_notice[line] = now;
      hash_write(line);
      foreach (arms[k]) begin
        if (arms[k].line != line) continue;
        arms[k].written = 1;
        if (arms[k].settled >= 0 && arms[k].settled < longint'(now))
          due_wake(k, $sformatf("home NOTICE at cycle %0d", now));
      end
    endfunction

    function bit atomic_changes(tb_req_t req, data_t old_value);
      data_t word;
      data_t response;
      data_t next;
      if (req.size == SIZE_64) word = old_value;
      else word = req.addr[2] ? {old_value[31:0], 32'h0} : {32'h0, old_value[31:0]};
      amo_apply(req, word, response, next);
      return next != word;
    endfunction

    // A request of the line that arrived after an arm is answered, so the arm has read its
    // value. An atomic that changed the word wrote the line after that read.
    function void mon_later_answer(line_t line, tb_req_t req, data_t data, bit is_atomic);
      foreach (arms[k]) begin
        if (arms[k].line != line || arms[k].req.serial >= req.serial) continue;
        if (arms[k].settled < 0) arms[k].settled = now;
        if (is_atomic) arms[k].written = 1;
        if (is_atomic && atomic_changes(req, data))
          due_wake(k, $sformatf("%s answered at cycle %0d", req_text(req), now));
      end
    endfunction

    // Every write-back of an atomic is a notice for its line inside the block
    function void mon_atomic_done(line_t line, tb_req_t req, data_t data);
      hash_write(line);
      if (arms.size() != 0) mon_later_answer(line, req, data, 1);
    endfunction

    // Earlier atomics of the line must have answered, as for any request of the line
    function void arm_line_order(tb_req_t req);
      line_t line = addr_line(req.addr);
      if (!line_order.exists(line)) return;
      foreach (line_order[line][i]) begin
        int unsigned earlier = line_order[line][i];
        if (pending[earlier].req.serial > req.serial) continue;
        if (pending[earlier].retry != RETRY_NEVER || pending[earlier].cap_retry)
          pending[earlier].must_retry = 1;
        else
          fail($sformatf("%s answered before %s, which arrived earlier on line %09h",
                         req_text(req), req_text(pending[earlier].req), line));
      end
    endfunction

    function string arm_text(int unsigned k);
      string values = "";
      foreach (arm_seen[k][i])
        values = {values, $sformatf(" %016h", arm_location(arms[k].req, arm_seen[k][i]))};
      return $sformatf("%s timeout %0d accepted at cycle %0d (word values seen:%s)",
                       req_text(arms[k].req), arms[k].req.arg, arms[k].accepted, values);
    endfunction

    // Called from check_response for every answer of an accepted arm
    function void mon_answer(pending_t entry, core_rsp_t rsp);
      int unsigned k = key(entry.req.source, entry.req.tag);
      data_t expected = arm_expected(entry.req);
      bit could_arm = 0;
      bit immediate = 0;
      bit own_write;
      bit neighbour_write;
      bit wake;
      longint unsigned elapsed;
      int unsigned ticks;

      if (!arms.exists(k)) begin
        fail($sformatf("%s: answer for an arm the model does not hold", req_text(entry.req)));
        return;
      end
      // A write to the arm's own line, or to another line of its hash, explains a wake or a
      // hit. Atomics of either still in flight may have written back already.
      own_write = arms[k].written || arms[k].wake_due != 0 || line_order.exists(arms[k].line);
      neighbour_write = arms[k].collided ||
          hash_neighbour_busy(arms[k].line, arms[k].hash, arms[k].accepted);
      foreach (arm_seen[k][i]) begin
        data_t value = arm_location(entry.req, arm_seen[k][i]);
        if (value == expected) could_arm = 1;
        if (value == rsp.data && (value != expected || arms[k].written || neighbour_write))
          immediate = 1;
      end
      if (entry.retry == RETRY_MAYBE && entry.window_low >= quota_limit()) entry.retry = RETRY_ALWAYS;
      if (rsp.status != ST_RETRY && entry.retry == RETRY_ALWAYS)
        fail($sformatf("%s: %s where RETRY was due (source at QUOTA=%0d)", req_text(entry.req),
                       rsp.status.name(), quota));

      case (rsp.status)
        ST_OK: begin
          ok_responses++;
          wake = rsp.data == '0 && could_arm;
          if (!immediate && !wake)
            fail($sformatf("%s: OK data %016h is neither a value of the word nor a wake",
                           arm_text(k), rsp.data));
          else if (immediate && !wake) begin
            arm_immediate++;
            if (rsp.data == expected) arm_hit_equal++;
            if (rsp.data == expected && !arms[k].written) arm_collision_hits++;
          end else if (wake && !immediate) begin
            arm_wakes++;
            if (arms[k].wake_due == 0) arm_spurious++;
            if (!own_write && neighbour_write) arm_collision_wakes++;
            if (!own_write && !neighbour_write)
              fail($sformatf("%s: woken with no write to its line or to another line of hash %03h",
                             arm_text(k), arms[k].hash));
          end else begin
            arm_ambiguous++;
          end
          arm_line_order(entry.req);
        end
        ST_TIMEOUT: begin
          arm_timeouts++;
          if (rsp.data != '0)
            fail($sformatf("%s: TIMEOUT with data %016h", arm_text(k), rsp.data));
          if (entry.req.arg == 0) fail($sformatf("%s: TIMEOUT of an arm without timeout", arm_text(k)));
          if (!could_arm)
            fail($sformatf("%s: TIMEOUT although the word never held the expected value",
                           arm_text(k)));
          if (tick_div_changed + 4 < arms[k].accepted && entry.req.arg > 1) begin
            elapsed = now - arms[k].accepted;
            if (tick_div == 0) fail($sformatf("%s: TIMEOUT while TICK_DIV is 0", arm_text(k)));
            else begin
              ticks = int'(elapsed / longint'(tick_div)) + 1;
              if (ticks < int'(entry.req.arg) - 1)
                fail($sformatf("%s: TIMEOUT after %0d cycles, at most %0d ticks of %0d cycles",
                               arm_text(k), elapsed, ticks, tick_div));
            end
          end
          arm_line_order(entry.req);
        end
        ST_RETRY: begin
          arm_retries++;
          if (rsp.data != '0) fail($sformatf("%s: RETRY with data %016h", arm_text(k), rsp.data));
          // The overflow slot of the source is busy only with another arm of the source, and
          // the arm reaches it when every exact monitor is busy or its domain is at its cap.
          // Caps that the manager keeps leave a domain below its cap an exact monitor.
          if (entry.retry == RETRY_NEVER && !entry.cap_retry &&
              !(arms[k].shared_source &&
                ((arms[k].others_max >= NumMonitors + 1 && !arms[k].kept) ||
                 arms[k].domain_max >= arms[k].mon_cap)))
            fail($sformatf("%s: RETRY with at most %0d other arms outstanding, %0d of domain %0d (cap %0d)%s",
                           arm_text(k), arms[k].others_max, arms[k].domain_max, arms[k].domain,
                           arms[k].mon_cap, arms[k].shared_source ? "" : ", none from its source"));
        end
        default:
          fail($sformatf("%s: unexpected status %s data %016h", arm_text(k), rsp.status.name(),
                         rsp.data));
      endcase

      if (rsp.status != ST_RETRY) mon_later_answer(arms[k].line, entry.req, rsp.data, 0);
      arms.delete(k);
      arm_seen.delete(k);
      arm_cause.delete(k);
    endfunction

    // Nothing arrived ahead of the arm on its line is left, apart from settled arms
    function bit arm_front(int unsigned k);
      line_t line = arms[k].line;
      if (line_order.exists(line))
        foreach (line_order[line][i])
          if (pending[line_order[line][i]].req.serial < arms[k].req.serial) return 0;
      foreach (arms[o])
        if (arms[o].line == line && arms[o].req.serial < arms[k].req.serial && arms[o].settled < 0)
          return 0;
      return 1;
    endfunction

    // Once per cycle, before the transfers of the edge
    function void mon_cycle(longint unsigned cycle, bit rsp_ready);
      now = cycle;
      if (rsp_ready) ready_cycles++;
      if (arms.size() == 0) return;
      foreach (arms[k]) begin
        if (arms[k].settled < 0 && mon_settle_cycles != 0) begin
          if (arms[k].eligible < 0 && arm_front(k)) arms[k].eligible = now;
          if (arms[k].eligible >= 0 && now - arms[k].eligible >= longint'(mon_settle_cycles))
            arms[k].settled = now;
        end
        if (arms[k].reported) continue;
        if (arms[k].wake_due != 0 && ready_cycles > arms[k].wake_due) begin
          arms[k].reported = 1;
          fail($sformatf("lost wake: %s not answered %0d cycles after %s", arm_text(k),
                         now - arms[k].wake_cycle, arm_cause[k]));
        end else if (mon_timeout_slack != 0 && arms[k].req.arg != 0 && tick_div != 0 &&
                     tick_div_changed + 4 < arms[k].accepted &&
                     now - arms[k].accepted >
                         (longint'(arms[k].req.arg) + 1) * longint'(tick_div) +
                             longint'(mon_timeout_slack)) begin
          arms[k].reported = 1;
          fail($sformatf("%s not timed out %0d cycles after acceptance with TICK_DIV %0d",
                         arm_text(k), now - arms[k].accepted, tick_div));
        end
      end
    endfunction

    function int unsigned arms_outstanding();
      return arms.size();
    endfunction

    function bit arm_pending(source_t source, tag_t tag);
      return arms.exists(key(source, tag));
    endfunction

    function bit arm_settled(source_t source, tag_t tag);
      int unsigned k = key(source, tag);
      return arms.exists(k) && arms[k].settled >= 0;
    endfunction

    function string arm_summary();
      return $sformatf("arms: %0d accepted, %0d answered at once (%0d equal after a write, %0d by another line of the hash), %0d woken (%0d before any write was due, %0d by another line of the hash), %0d either, %0d timed out, %0d RETRY; %0d had a wake due",
                       arm_accepted, arm_immediate, arm_hit_equal, arm_collision_hits, arm_wakes,
                       arm_spurious, arm_collision_wakes, arm_ambiguous, arm_timeouts, arm_retries,
                       arm_due);
    endfunction
