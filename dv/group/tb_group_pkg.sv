// Group bench state and the reference model of barriers combined across clusters

package tb_group_pkg;
  import asu_pkg::*;

  parameter int unsigned GroupCores = tb_pkg::NumCores;
  parameter int unsigned GroupRequesters = tb_pkg::NumRequesters;
  parameter int unsigned DirectedPort = tb_pkg::DirectedPort;
  parameter int unsigned FirstTransferEdge = tb_pkg::FirstTransferEdge;
  parameter int unsigned NumChannels = 16;
  parameter int unsigned MaxErrorPrints = 40;
  parameter addr_t ObjBaseReset = {8'hff, 32'hffff_f800};

  // Doorbells that ring ahead of a release wait this long after the release is seen.
  // The RELEASE operation reaches the object engine well within the member wake budget
  // (10 cycles on an idle response port), so such a ring never races it.
  parameter int unsigned ReleaseSettleCycles = 64;

  typedef enum int {
    REQ_ARRIVE,
    REQ_TAKE,
    REQ_POST,
    REQ_MEMORY,
    REQ_OTHER
  } req_kind_e;

  function automatic int unsigned round_key(int cluster, int unsigned round);
    return cluster * 32'h0100_0000 + round;
  endfunction

  function automatic int unsigned core_key(int cluster, source_t source, tag_t tag);
    return (cluster << (SourceWidth + TagWidth)) | {source, tag};
  endfunction

  function automatic bit first_cas_beat(core_req_t beat);
    return beat.opcode == OP_CAS && beat.size == SIZE_64;
  endfunction

  function automatic data_t sign_extend(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // The location an access of this size sees in its 8-byte word, 32-bit halves sign-extended
  function automatic data_t location(size_e size, logic upper, data_t word);
    if (size == SIZE_64) return word;
    return sign_extend(upper ? word[63:32] : word[31:0]);
  endfunction

  // An atomic on one word: the response and the word it leaves. A 32-bit CAS compares
  // data[31:0] and writes data[63:32], a 64-bit one compares data and writes data_new.
  function automatic void amo_result(opcode_e opcode, size_e size, logic upper, data_t word,
                                     data_t data, data_t data_new, output data_t response,
                                     output data_t next);
    logic [63:0] old_value = size == SIZE_64 ? word : 64'(upper ? word[63:32] : word[31:0]);
    logic [63:0] operand = size == SIZE_64 ? data : 64'(data[31:0]);
    logic [63:0] result;
    logic signed [63:0] old_signed = size == SIZE_64 ? old_value : sign_extend(old_value[31:0]);
    logic signed [63:0] operand_signed = size == SIZE_64 ? operand : sign_extend(operand[31:0]);
    case (opcode)
      OP_AMO_SWAP: result = operand;
      OP_AMO_ADD: result = old_value + operand;
      OP_AMO_XOR: result = old_value ^ operand;
      OP_AMO_AND: result = old_value & operand;
      OP_AMO_OR: result = old_value | operand;
      OP_AMO_MIN: result = old_signed < operand_signed ? old_value : operand;
      OP_AMO_MAX: result = old_signed > operand_signed ? old_value : operand;
      OP_AMO_MINU: result = old_value < operand ? old_value : operand;
      OP_AMO_MAXU: result = old_value > operand ? old_value : operand;
      OP_CAS: begin
        if (size == SIZE_64) result = old_value == data ? data_new : old_value;
        else result = old_value[31:0] == data[31:0] ? 64'(data[63:32]) : old_value;
      end
      default: result = old_value;
    endcase
    response = location(size, upper, word);
    if (size == SIZE_64) next = result;
    else next = upper ? {result[31:0], word[31:0]} : {word[63:32], result[31:0]};
  endfunction

  function automatic string msg_text(link_msg_t m);
    string kind;
    case (m.kind)
      LINK_ARRIVE: kind = "ARRIVE";
      LINK_RELEASE: kind = "RELEASE";
      LINK_ABORT: kind = "ABORT";
      default: kind = "KIND3";
    endcase
    return $sformatf("%s(b%0d g%0d e%0d %0d->%0d)", kind, m.barrier, m.generation, m.epoch,
                     m.source, m.destination);
  endfunction

  typedef class group_barrier;

  // One request of a core or one doorbell beat, with what the test allows for it
  class group_request;
    int unsigned id;
    int cluster;
    req_kind_e kind;
    bit doorbell;
    int requester;
    int channel;
    int unsigned object;
    source_t source;
    tag_t tag;
    count_t amount;
    opcode_e opcode;
    size_e size;
    addr_t addr;
    int unsigned beats;
    int unsigned beats_accepted;
    group_barrier barrier;
    int unsigned round;
    bit has_round;

    // Expectations
    bit allow_retry;
    bit allow_error;
    bit expect_error;
    bit check_data;
    data_t data_expected;

    // Progress
    bit queued;
    int unsigned single_handle;
    bit accepted;
    longint unsigned accept_cycle;
    bit answered;
    bit lost;
    status_e status;
    data_t data;
    longint unsigned answer_cycle;

    function string text();
      if (kind == REQ_MEMORY)
        return $sformatf("core %s%0d addr %010h cluster %0d src %0d tag %0d", opcode.name(),
                         size == SIZE_64 ? 64 : 32, addr, cluster, source, tag);
      return $sformatf("%s %s object %0d cluster %0d %s round %0d", doorbell ? "doorbell" : "core",
                       kind.name(), object, cluster,
                       doorbell ? $sformatf("channel %0d", channel) :
                           $sformatf("src %0d tag %0d", source, tag), round);
    endfunction
  endclass

  // One configuration of a barrier: combined across clusters, or local to one cluster
  // (mask of that cluster alone). Rounds count releases from the configuration on, and
  // round r runs with generation r mod 2 in every member.
  class group_barrier;
    string name;
    int unsigned object;
    bit combined;
    int unsigned root;
    cluster_mask_t mask;
    epoch_t epoch;
    int unsigned limit[NumClusters];
    bit aborting;
    bit flushing;
    bit closed;
    longint unsigned config_cycle;

    // Per round_key
    int unsigned accepted[int unsigned];
    int unsigned oks[int unsigned];
    longint unsigned release_known[int unsigned];
    int unsigned fill_round[NumClusters];
    int unsigned settled[NumClusters];
    group_request arrivals[$];

    // Link messages of this configuration
    int unsigned arrive_sent[NumClusters];
    int unsigned release_sent[NumClusters];
    int unsigned release_delivered[NumClusters];
    int unsigned abort_sent[NumClusters * NumClusters];
    int unsigned error_answers;

    function new(string name, int unsigned object, bit combined, int unsigned root,
                 cluster_mask_t mask, epoch_t epoch, int unsigned limit[NumClusters],
                 longint unsigned cycle);
      this.name = name;
      this.object = object;
      this.combined = combined;
      this.root = root;
      this.mask = mask;
      this.epoch = epoch;
      this.limit = limit;
      this.config_cycle = cycle;
      aborting = 0;
      flushing = 0;
      closed = 0;
      error_answers = 0;
      foreach (fill_round[c]) begin
        fill_round[c] = 0;
        settled[c] = 0;
        arrive_sent[c] = 0;
        release_sent[c] = 0;
        release_delivered[c] = 0;
      end
      foreach (abort_sent[i]) abort_sent[i] = 0;
    endfunction

    function bit member(int c);
      return mask[c];
    endfunction

    function int unsigned count(int c, int unsigned r);
      int unsigned k = round_key(c, r);
      return accepted.exists(k) ? accepted[k] : 0;
    endfunction

    function void add(int c, int unsigned r, int delta);
      int unsigned k = round_key(c, r);
      if (!accepted.exists(k)) accepted[k] = 0;
      accepted[k] = accepted[k] + delta;
      while (count(c, fill_round[c]) >= limit[c]) fill_round[c]++;
      if (delta < 0 && r < fill_round[c]) fill_round[c] = r;
    endfunction

    function bit complete(int c, int unsigned r);
      return count(c, r) >= limit[c];
    endfunction

    function bit all_complete(int unsigned r);
      for (int c = 0; c < NumClusters; c++) if (mask[c] && !complete(c, r)) return 0;
      return 1;
    endfunction

    function void note_release(int c, int unsigned r, longint unsigned cycle);
      int unsigned k = round_key(c, r);
      if (!release_known.exists(k) || release_known[k] > cycle) release_known[k] = cycle;
    endfunction

    function bit released(int c, int unsigned r);
      return release_known.exists(round_key(c, r));
    endfunction

    // Rounds of a cluster whose release is seen and has had time to act
    function int unsigned settled_rounds(int c, longint unsigned now);
      while (release_known.exists(round_key(c, settled[c])) &&
             release_known[round_key(c, settled[c])] + ReleaseSettleCycles <= now)
        settled[c]++;
      return settled[c];
    endfunction

    // Rounds seen released in every member
    function int unsigned rounds_done();
      int unsigned r = 0;
      forever begin
        for (int c = 0; c < NumClusters; c++) if (mask[c] && !released(c, r)) return r;
        r++;
      end
    endfunction
  endclass

  // A counter that the cores of one cluster share: AMOADD, or a CAS that adds one. A 32-bit
  // counter keeps its value in the low 32 bits of these fields.
  class shared_counter;
    string name;
    addr_t addr;
    size_e size;
    bit cas;
    data_t mask;
    data_t initial_value;
    data_t final_value;

    // Old values of the adds with their amounts, or of the CASes that wrote
    data_t olds[$];
    data_t amounts[$];
    data_t failed_olds[$];

    // Values that arms on the counter's word were answered with at once
    data_t armed_values[$];

    function new(string name, addr_t addr, size_e size, bit cas);
      this.name = name;
      this.addr = addr;
      this.size = size;
      this.cas = cas;
      mask = size == SIZE_64 ? '1 : 64'hffff_ffff;
    endfunction
  endclass

  // Credit object: the grant invariant
  typedef struct {
    count_t start;
    longint unsigned posted_accepted;
    longint unsigned posted;
    longint unsigned granted;
  } credit_t;

  class group_model;
    longint unsigned cycle;
    int unsigned serial;
    int unsigned failures;
    string failure_text[$];

    group_request open_core[int unsigned];
    group_request requests[$];
    group_barrier combined_now[NumCombined];
    group_barrier by_epoch[int unsigned];
    group_barrier local_now[int unsigned];
    group_barrier barriers[$];
    int unsigned stale_allowed[int unsigned];
    credit_t credits[int unsigned];
    int unsigned cover_hits[string];

    int unsigned pending;

    // Every link message as the fabric took it
    int unsigned messages_sent;
    int unsigned messages_stale;

    function new();
      cycle = 0;
      serial = 0;
      pending = 0;
      failures = 0;
      messages_sent = 0;
      messages_stale = 0;
    endfunction

    function void fail(string text);
      failures++;
      failure_text.push_back(text);
    endfunction

    function void hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    function int unsigned covered(string name);
      return cover_hits.exists(name) ? cover_hits[name] : 0;
    endfunction

    // Configuration, as the test writes it through APB

    function group_barrier configure_combined(int unsigned b, int unsigned root, cluster_mask_t mask,
                                              epoch_t epoch, int unsigned limit[NumClusters]);
      group_barrier bar = new($sformatf("combined b%0d e%0d", b, epoch), b, 1, root, mask, epoch,
                              limit, cycle);
      int unsigned members = 0;
      for (int c = 0; c < NumClusters; c++) members += mask[c];
      hit($sformatf("mask_of_%0d_clusters", members));
      hit($sformatf("root_%0d", root));
      if (combined_now[b] != null) combined_now[b].closed = 1;
      combined_now[b] = bar;
      by_epoch[b * 16 + epoch] = bar;
      barriers.push_back(bar);
      return bar;
    endfunction

    // A LINK_CFG write lets the message already in the output register leave with its epoch
    function void link_cfg_written(int c, int unsigned b);
      stale_allowed[c * NumCombined + b] = 1;
    endfunction

    function void disable_combined(int unsigned b);
      if (combined_now[b] != null) combined_now[b].closed = 1;
      combined_now[b] = null;
    endfunction

    function group_barrier configure_local(int c, int unsigned object, int unsigned limit);
      int unsigned limits[NumClusters];
      group_barrier bar;
      foreach (limits[i]) limits[i] = 0;
      limits[c] = limit;
      bar = new($sformatf("local c%0d o%0d", c, object), object, 0, c, cluster_mask_t'(1 << c), '0,
                limits, cycle);
      if (local_now.exists(c * 256 + object)) local_now[c * 256 + object].closed = 1;
      local_now[c * 256 + object] = bar;
      barriers.push_back(bar);
      return bar;
    endfunction

    function void configure_credit(int c, int unsigned object, count_t count);
      credits[c * 256 + object] = '{start: count, posted_accepted: 0, posted: 0, granted: 0};
    endfunction

    function void abort_expected(group_barrier bar);
      bar.aborting = 1;
    endfunction

    // Requests

    function group_request new_request(int c, req_kind_e kind, bit doorbell, int unsigned object);
      group_request r = new();
      r.id = ++serial;
      r.cluster = c;
      r.kind = kind;
      r.doorbell = doorbell;
      r.object = object;
      r.requester = -1;
      r.channel = -1;
      r.amount = 1;
      r.beats = 1;
      r.beats_accepted = 0;
      r.barrier = null;
      r.has_round = 0;
      r.round = 0;
      r.allow_retry = 0;
      r.allow_error = 0;
      r.expect_error = 0;
      r.check_data = 0;
      r.queued = 0;
      r.accepted = 0;
      r.answered = 0;
      r.lost = 0;
      requests.push_back(r);
      return r;
    endfunction

    // The test hands the request to a core or a doorbell channel
    function void send(group_request r);
      r.queued = 1;
      pending++;
    endfunction

    function void settle(group_request r);
      if (r.queued && !r.answered && !r.lost && pending > 0) pending--;
    endfunction

    function void open(group_request r);
      int unsigned k = core_key(r.cluster, r.source, r.tag);
      if (open_core.exists(k))
        fail($sformatf("test reuses source %0d tag %0d of cluster %0d while it is open", r.source,
                       r.tag, r.cluster));
      open_core[k] = r;
    endfunction

    function group_request arrival(int c, int requester, source_t source, tag_t tag,
                                   group_barrier bar, int unsigned round);
      group_request r = new_request(c, REQ_ARRIVE, 0, bar.object);
      r.requester = requester;
      r.source = source;
      r.tag = tag;
      r.barrier = bar;
      r.round = round;
      r.has_round = 1;
      open(r);
      return r;
    endfunction

    function group_request ring(int c, int channel, group_barrier bar);
      group_request r = new_request(c, REQ_ARRIVE, 1, bar.object);
      r.channel = channel;
      r.barrier = bar;
      return r;
    endfunction

    function group_request take(int c, int requester, source_t source, tag_t tag,
                                int unsigned object, count_t amount);
      group_request r = new_request(c, REQ_TAKE, 0, object);
      r.requester = requester;
      r.source = source;
      r.tag = tag;
      r.amount = amount;
      open(r);
      return r;
    endfunction

    function group_request post_ring(int c, int channel, int unsigned object, count_t amount);
      group_request r = new_request(c, REQ_POST, 1, object);
      r.channel = channel;
      r.amount = amount;
      return r;
    endfunction

    // A memory atomic or monitor arm, whose answer the test checks itself. A 64-bit CAS
    // has two beats with one source and tag.
    function group_request memory(int c, int requester, source_t source, tag_t tag,
                                  opcode_e opcode, size_e size, addr_t addr);
      group_request r = new_request(c, REQ_MEMORY, 0, 0);
      r.requester = requester;
      r.source = source;
      r.tag = tag;
      r.opcode = opcode;
      r.size = size;
      r.addr = addr;
      r.beats = (opcode == OP_CAS && size == SIZE_64) ? 2 : 1;
      open(r);
      return r;
    endfunction

    // A directed core request whose answer the test states
    function group_request directed(int c, int requester, source_t source, tag_t tag,
                                    int unsigned object, status_e status, bit check_data,
                                    data_t data);
      group_request r = new_request(c, REQ_OTHER, 0, object);
      r.requester = requester;
      r.source = source;
      r.tag = tag;
      r.status = status;
      r.check_data = check_data;
      r.data_expected = data;
      open(r);
      return r;
    endfunction

    // Acceptance at the ports

    function void core_accepted(int c, core_req_t beat, longint unsigned now);
      int unsigned k = core_key(c, beat.source, beat.tag);
      group_request r;
      if (!open_core.exists(k)) begin
        fail($sformatf("cluster %0d accepted a request with source %0d tag %0d that no test sent", c,
                       beat.source, beat.tag));
        return;
      end
      r = open_core[k];
      if (r.accepted && beat.opcode == OP_CAS_NEW && r.beats_accepted < r.beats) begin
        r.beats_accepted++;
        return;
      end
      if (r.accepted) begin
        fail($sformatf("%s accepted twice", r.text()));
        return;
      end
      r.accepted = 1;
      r.beats_accepted = 1;
      r.accept_cycle = now;
      if (r.kind == REQ_ARRIVE) arrival_accepted(r, now);
    endfunction

    function void arrival_accepted(group_request r, longint unsigned now);
      group_barrier bar = r.barrier;
      int c = r.cluster;
      if (!r.has_round) begin
        r.round = bar.fill_round[c];
        r.has_round = 1;
      end
      if (bar.count(c, r.round) >= bar.limit[c])
        fail($sformatf("%s: test error, round already has %0d arrivals of %0d", r.text(),
                       bar.count(c, r.round), bar.limit[c]));
      bar.add(c, r.round, 1);
      bar.arrivals.push_back(r);

      // A fast participant back at the barrier while another member still waits
      if (bar.combined && r.round > 0)
        for (int m = 0; m < NumClusters; m++)
          if (m != c && bar.member(m) && !bar.released(m, r.round - 1)) begin
            hit(r.doorbell ? "ring_before_other_release" : "arrival_before_other_release");
            break;
          end
      if (r.doorbell && bar.combined && r.round > 0 && !bar.released(c, r.round - 1))
        hit("ring_while_held");
    endfunction

    function void dbl_accepted(group_request r, longint unsigned now);
      r.accepted = 1;
      r.accept_cycle = now;
      if (r.kind == REQ_ARRIVE && !r.expect_error) arrival_accepted(r, now);
      if (r.kind == REQ_POST && credits.exists(r.cluster * 256 + r.object))
        credits[r.cluster * 256 + r.object].posted_accepted += r.amount;
    endfunction

    // Answers

    function void refuse_arrival(group_request r);
      if (r.kind != REQ_ARRIVE || !r.has_round) return;
      r.barrier.add(r.cluster, r.round, -1);
    endfunction

    function void core_answer(int c, core_rsp_t rsp, longint unsigned now);
      int unsigned k = core_key(c, rsp.source, rsp.tag);
      group_request r;
      if (!open_core.exists(k)) begin
        fail($sformatf("cluster %0d answered %s for source %0d tag %0d, which has no request open", c,
                       rsp.status.name(), rsp.source, rsp.tag));
        return;
      end
      r = open_core[k];
      open_core.delete(k);
      if (!r.accepted) fail($sformatf("%s answered before it was accepted", r.text()));
      settle(r);
      r.answered = 1;
      r.status = rsp.status;
      r.data = rsp.data;
      r.answer_cycle = now;
      if ((rsp.status == ST_RETRY || rsp.status == ST_ERROR) && rsp.data != '0)
        fail($sformatf("%s: %s with data %016h", r.text(), rsp.status.name(), rsp.data));
      case (r.kind)
        REQ_ARRIVE: arrival_answer(r, rsp.status == ST_OK, rsp.status, now);
        REQ_TAKE: take_answer(r);
        REQ_MEMORY: begin
          if (r.beats_accepted != r.beats)
            fail($sformatf("%s answered after %0d of its %0d beats", r.text(), r.beats_accepted,
                           r.beats));
        end
        default: begin
          if (rsp.status != r.status)
            fail($sformatf("%s: %s, expected %s", r.text(), rsp.status.name(), r.status.name()));
          else if (r.check_data && rsp.data != r.data_expected)
            fail($sformatf("%s: data %016h, expected %016h", r.text(), rsp.data, r.data_expected));
        end
      endcase
    endfunction

    function void dbl_answer(group_request r, axi_resp_e resp, longint unsigned now);
      settle(r);
      r.answered = 1;
      r.answer_cycle = now;
      r.status = resp == AXI_RESP_OKAY ? ST_OK : ST_ERROR;
      if (resp != AXI_RESP_OKAY && resp != AXI_RESP_SLVERR)
        fail($sformatf("%s: B %s", r.text(), resp.name()));
      if (r.kind == REQ_POST) begin
        if (resp != AXI_RESP_OKAY) fail($sformatf("%s: B %s, expected OKAY", r.text(), resp.name()));
        else if (credits.exists(r.cluster * 256 + r.object))
          credits[r.cluster * 256 + r.object].posted += r.amount;
        return;
      end
      if (r.expect_error) begin
        if (resp != AXI_RESP_SLVERR)
          fail($sformatf("%s: B %s, expected SLVERR", r.text(), resp.name()));
        return;
      end
      arrival_answer(r, resp == AXI_RESP_OKAY, r.status, now);
    endfunction

    function void arrival_answer(group_request r, bit ok, status_e status, longint unsigned now);
      group_barrier bar = r.barrier;
      int c = r.cluster;
      int unsigned k = round_key(c, r.round);

      if (!ok) begin
        if (status == ST_RETRY && r.allow_retry) begin
          refuse_arrival(r);
          hit("arrival_retry");
          return;
        end
        if (bar.aborting || bar.flushing) begin
          bar.error_answers++;
          hit(r.doorbell ? "ring_error_after_abort" : "arrival_error_after_abort");
          return;
        end
        if (r.allow_error) begin
          refuse_arrival(r);
          return;
        end
        fail($sformatf("%s: %s at cycle %0d, expected %s", r.text(),
                       r.doorbell ? "SLVERR" : status.name(), now, r.doorbell ? "OKAY" : "OK"));
        refuse_arrival(r);
        return;
      end
      if (r.doorbell) return;

      // Generation and release rule
      if (r.data != 64'(r.round % 2))
        fail($sformatf("%s: OK with data %016h, expected generation %0d", r.text(), r.data,
                       r.round % 2));
      for (int m = 0; m < NumClusters; m++)
        if (bar.member(m) && !bar.complete(m, r.round))
          fail($sformatf("%s: OK at cycle %0d while cluster %0d had %0d of %0d arrivals of the round",
                         r.text(), now, m, bar.count(m, r.round), bar.limit[m]));
      if (!bar.oks.exists(k)) bar.oks[k] = 0;
      bar.oks[k]++;
      if (bar.oks[k] > bar.limit[c])
        fail($sformatf("%s: %0d OK answers in one round, limit %0d", r.text(), bar.oks[k],
                       bar.limit[c]));
      bar.note_release(c, r.round, now);
    endfunction

    function void take_answer(group_request r);
      int unsigned k = r.cluster * 256 + r.object;
      case (r.status)
        ST_OK: begin
          if (!credits.exists(k)) begin
            fail($sformatf("%s: OK on an object the test did not configure as credit", r.text()));
            return;
          end
          credits[k].granted += r.amount;
          if (credits[k].granted > credits[k].start + credits[k].posted_accepted)
            fail($sformatf("%s: %0d credits granted, only %0d initial and %0d posted", r.text(),
                           credits[k].granted, credits[k].start, credits[k].posted_accepted));
        end
        ST_RETRY: if (!r.allow_retry) fail($sformatf("%s: RETRY, expected OK", r.text()));
        default: fail($sformatf("%s: %s, expected OK", r.text(), r.status.name()));
      endcase
    endfunction

    // Link messages

    function void link_sent(int source, link_msg_t m, longint unsigned now);
      group_barrier bar;
      int unsigned b = m.barrier;
      int unsigned key = b * 16 + m.epoch;
      int unsigned stale_key = source * NumCombined + b;
      int unsigned round;

      messages_sent++;
      if (m.kind != LINK_ARRIVE && m.kind != LINK_RELEASE && m.kind != LINK_ABORT) begin
        fail($sformatf("cluster %0d sent reserved kind %0d: %s", source, m.kind, msg_text(m)));
        return;
      end
      if (m.source != cluster_id_t'(source))
        fail($sformatf("cluster %0d sent %s with another source", source, msg_text(m)));
      if (m.destination == cluster_id_t'(source))
        fail($sformatf("cluster %0d sent %s to itself", source, msg_text(m)));

      bar = by_epoch.exists(key) ? by_epoch[key] : null;
      if (bar == null || bar.closed) begin
        if (stale_allowed.exists(stale_key) && stale_allowed[stale_key] > 0) begin
          stale_allowed[stale_key]--;
          messages_stale++;
          hit("message_after_cfg_write");
        end else begin
          fail($sformatf("cluster %0d sent %s, which no enabled entry of that epoch explains", source,
                         msg_text(m)));
        end
        return;
      end
      if (stale_allowed.exists(stale_key)) stale_allowed[stale_key] = 0;

      case (m.kind)
        LINK_ARRIVE: begin
          if (source == int'(bar.root) || !bar.member(source) || m.destination != bar.root) begin
            fail($sformatf("%s does not go from a member to the root %0d of %s", msg_text(m),
                           bar.root, bar.name));
            return;
          end
          round = bar.arrive_sent[source]++;
          if (m.generation != round % 2)
            fail($sformatf("%s of round %0d carries generation %0d", msg_text(m), round,
                           m.generation));
          if (!bar.complete(source, round) && !bar.aborting)
            fail($sformatf("%s sent with %0d of %0d local arrivals of round %0d", msg_text(m),
                           bar.count(source, round), bar.limit[source], round));
          for (int other = 0; other < NumClusters; other++)
            if (other != source && bar.member(other) && other != int'(bar.root) &&
                bar.release_sent[other] < round)
              hit("arrive_next_while_release_owed");
        end
        LINK_RELEASE: begin
          if (source != int'(bar.root) || !bar.member(m.destination) ||
              m.destination == bar.root) begin
            fail($sformatf("%s does not go from the root %0d to a member of %s", msg_text(m),
                           bar.root, bar.name));
            return;
          end
          round = bar.release_sent[m.destination]++;
          if (m.generation != round % 2)
            fail($sformatf("%s of round %0d carries generation %0d", msg_text(m), round,
                           m.generation));
          if (!bar.all_complete(round))
            fail($sformatf("%s of round %0d sent before every member completed the round",
                           msg_text(m), round));
          bar.note_release(source, round, now);
        end
        default: begin
          if (!bar.aborting) begin
            fail($sformatf("cluster %0d sent %s, and the test made no abort", source, msg_text(m)));
            return;
          end
          if (m.generation != 1'b0) fail($sformatf("%s has generation 1", msg_text(m)));
          if (source == int'(bar.root) ? (!bar.member(m.destination) || m.destination == bar.root) :
                                         m.destination != bar.root)
            fail($sformatf("%s goes neither from the root to a member nor to the root", msg_text(m)));
          bar.abort_sent[source * NumClusters + m.destination]++;
        end
      endcase
    endfunction

    function void link_delivered(int destination, link_msg_t m, longint unsigned now);
      int unsigned key = m.barrier * 16 + m.epoch;
      group_barrier bar;
      int unsigned round;
      if (m.kind != LINK_RELEASE || !by_epoch.exists(key)) return;
      bar = by_epoch[key];
      if (bar.closed || bar.aborting) return;
      round = bar.release_delivered[destination]++;
      bar.note_release(destination, round, now);
    endfunction

    // Reset of the group: every request in flight is lost without an answer
    function void group_reset();
      foreach (requests[i]) if (!requests[i].answered) requests[i].lost = 1;
      pending = 0;
      open_core.delete();
      requests.delete();
      foreach (combined_now[b]) if (combined_now[b] != null) combined_now[b].closed = 1;
      foreach (combined_now[b]) combined_now[b] = null;
      foreach (local_now[k]) local_now[k].closed = 1;
      local_now.delete();
      foreach (barriers[i]) barriers[i].closed = 1;
      stale_allowed.delete();
      credits.delete();
    endfunction

    function int unsigned outstanding();
      return pending;
    endfunction

    function void forget_answered();
      group_request keep[$];
      foreach (requests[i]) if (!requests[i].answered && !requests[i].lost) keep.push_back(requests[i]);
      requests = keep;
    endfunction

    // Every request answered, and every OK of a round after the last arrival of that round
    // in every member
    function void final_check();
      foreach (requests[i])
        if (requests[i].queued && !requests[i].answered && !requests[i].lost) begin
          fail($sformatf("%s was never answered", requests[i].text()));
        end
      foreach (barriers[i]) check_rounds(barriers[i]);
      foreach (credits[k])
        if (credits[k].granted > credits[k].start + credits[k].posted)
          fail($sformatf("credit object %0d of cluster %0d granted %0d, initial %0d and posted %0d",
                         k % 256, k / 256, credits[k].granted, credits[k].start,
                         credits[k].posted));
    endfunction

    function void check_rounds(group_barrier bar);
      longint unsigned last_arrival[int unsigned];
      int unsigned counted[int unsigned];
      group_request r;
      foreach (bar.arrivals[i]) begin
        r = bar.arrivals[i];
        if (!r.answered || r.status != ST_OK) continue;
        if (!counted.exists(r.round)) begin
          counted[r.round] = 0;
          last_arrival[r.round] = 0;
        end
        counted[r.round]++;
        if (r.accept_cycle > last_arrival[r.round]) last_arrival[r.round] = r.accept_cycle;
      end
      foreach (bar.arrivals[i]) begin
        r = bar.arrivals[i];
        if (r.doorbell || !r.answered || r.status != ST_OK) continue;
        if (r.answer_cycle <= last_arrival[r.round])
          fail($sformatf("%s: OK at cycle %0d, before the last arrival of its round at cycle %0d",
                         r.text(), r.answer_cycle, last_arrival[r.round]));
      end
    endfunction

    function int unsigned generations();
      int unsigned n = 0;
      foreach (barriers[i]) n += barriers[i].rounds_done();
      return n;
    endfunction
  endclass

  // Messages held by the link fabric
  typedef struct {
    int unsigned serial;
    link_msg_t msg;
    longint unsigned sent_cycle;
    longint unsigned due;
    bit held;
    bit before_reset;
  } fabric_entry_t;

  // A rule that holds matching messages until the test lets them go
  typedef struct {
    int kind;
    int barrier;
    int source;
    int destination;
    int remaining;
  } fabric_hold_t;

  // Caching-core accesses that a test queues for the home of one cluster
  typedef enum int {
    HOME_STORE,
    HOME_LOAD,
    HOME_EVICT
  } home_job_e;

  typedef struct {
    home_job_e kind;
    line_t line;
    word_idx_t word;
    int core;
    data_t value;
  } home_job_t;

  // Shared bench state: knobs, requester and doorbell queues, the fabric and the model
  class group_env;
    longint unsigned cycle;
    int unsigned errors;
    group_model model;

    // Core requests, per cluster and requester
    core_req_t beat_queue[NumClusters * GroupRequesters][$];
    bit hold_in_reset[NumClusters * GroupRequesters];
    int unsigned req_valid_pct;

    // Responses
    int unsigned rsp_ready_pct[NumClusters];
    bit rsp_stall[NumClusters];
    longint unsigned last_answer_cycle;

    // Home accesses, per cluster, and what the home ports showed of them
    home_job_t home_jobs[NumClusters][$];
    int unsigned stores_applied[NumClusters];
    longint unsigned last_notice[NumClusters][line_t];

    // Doorbells, per cluster
    group_request dma_queue[NumClusters][$];
    int unsigned dma_valid_pct;
    int unsigned dma_b_ready_pct;

    // Fabric
    fabric_entry_t pool[$];
    fabric_hold_t holds[$];
    int unsigned delay_min;
    int unsigned delay_max;
    int unsigned stall_permille;
    int unsigned stall_min;
    int unsigned stall_max;
    int unsigned fabric_serial;
    int unsigned delivered_before_reset[NumClusters];
    link_msg_t first_old_delivered[NumClusters];
    longint unsigned first_old_cycle[NumClusters];
    longint unsigned last_link_cycle;
    link_msg_t sent_log[$];
    link_msg_t delivered_log[$];

    // The single-instance model of the top bench, one per cluster
    tb_pkg::asu_ref_model single[NumClusters];
    bit single_on;

    function new();
      model = new();
      cycle = 0;
      errors = 0;
      last_answer_cycle = 0;
      last_link_cycle = 0;
      fabric_serial = 0;
      foreach (delivered_before_reset[c]) delivered_before_reset[c] = 0;
      foreach (stores_applied[c]) stores_applied[c] = 0;
      single_on = 1;
      foreach (single[c]) begin
        single[c] = new();
        single[c].link_cluster = cluster_id_t'(c);
      end
      clear_knobs();
    endfunction

    function void clear_knobs();
      req_valid_pct = 100;
      foreach (rsp_ready_pct[c]) begin
        rsp_ready_pct[c] = 100;
        rsp_stall[c] = 0;
      end
      foreach (hold_in_reset[i]) hold_in_reset[i] = 0;
      dma_valid_pct = 100;
      dma_b_ready_pct = 100;
      delay_min = 1;
      delay_max = 40;
      stall_permille = 0;
      stall_min = 1;
      stall_max = 1;
      holds.delete();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MaxErrorPrints) $display("ERROR @%0d: %s", cycle, text);
      else if (errors == MaxErrorPrints + 1) $display("ERROR: further errors not printed");
    endfunction

    function void collect_model_failures();
      while (model.failure_text.size() > 0) error(model.failure_text.pop_front());
      foreach (single[c])
        while (single[c].failure_text.size() > 0)
          error($sformatf("cluster %0d single-instance model: %s", c, single[c].failure_text.pop_front()));
    endfunction

    // A reset of the group loses everything the single-instance models hold
    function void single_reset(data_t seed, longint unsigned sweep_end);
      foreach (single[c]) begin
        single[c].reset();
        single[c].seed = seed;
        single[c].link_cluster = cluster_id_t'(c);
        single[c].obj_sweep_end = sweep_end;
      end
    endfunction

    function void push_beat(int c, int requester, core_req_t beat);
      beat_queue[c * GroupRequesters + requester].push_back(beat);
    endfunction

    function bit requesters_idle();
      foreach (beat_queue[i]) if (beat_queue[i].size() != 0) return 0;
      foreach (dma_queue[c]) if (dma_queue[c].size() != 0) return 0;
      return 1;
    endfunction

    function void home_job(int c, home_job_e kind, line_t line, word_idx_t word, int core,
                           data_t value);
      home_jobs[c].push_back('{kind: kind, line: line, word: word, core: core, value: value});
    endfunction

    // Fabric holds
    function void hold(int kind, int barrier, int source, int destination, int count = 1);
      holds.push_back('{kind: kind, barrier: barrier, source: source, destination: destination,
                        remaining: count});
    endfunction

    function bit hold_matches(link_msg_t m);
      foreach (holds[i]) begin
        if (holds[i].remaining == 0) continue;
        if (holds[i].kind >= 0 && int'(m.kind) != holds[i].kind) continue;
        if (holds[i].barrier >= 0 && int'(m.barrier) != holds[i].barrier) continue;
        if (holds[i].source >= 0 && int'(m.source) != holds[i].source) continue;
        if (holds[i].destination >= 0 && int'(m.destination) != holds[i].destination) continue;
        holds[i].remaining--;
        return 1;
      end
      return 0;
    endfunction

    // Hold every message in the fabric and every later one
    function void hold_all();
      foreach (pool[i]) pool[i].held = 1;
      hold(-1, -1, -1, -1, 1_000_000);
    endfunction

    function int unsigned held_count();
      int unsigned n = 0;
      foreach (pool[i]) if (pool[i].held) n++;
      return n;
    endfunction

    function void let_go(longint unsigned delay = 0);
      foreach (pool[i])
        if (pool[i].held) begin
          pool[i].held = 0;
          pool[i].due = cycle + delay;
        end
      holds.delete();
    endfunction
  endclass

  group_env group = new();

endpackage
