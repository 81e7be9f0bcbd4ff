// Unit testbench of asu_ingress

module tb_ingress;
  import asu_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned MaxReportedErrors = 20;

  // Objects behind the window in each build
`ifdef ASU_REDUCED
  localparam int unsigned BuiltObjects = 64;
`else
  localparam int unsigned BuiltObjects = 256;
`endif

  typedef enum {
    OUT_NONE,
    OUT_TRACKER,
    OUT_SOBJ,
    OUT_RETRY,
    OUT_ERROR
  } outcome_e;

  // One expected decision of the reference model
  typedef struct {
    outcome_e  outcome;
    err_code_e code;
    core_req_t beat;
    core_req_t first;
    bit        joined;
    domain_t   domain;
  } expect_t;

  typedef struct {
    int trk;
    int sobj;
    int retry;
    int err[16];
    int trk_domain[NumDomains];
  } tally_t;

  typedef int count_array_t[NumSources];
  typedef int use_array_t[NumDomains];
  typedef trk_cap_t [NumDomains-1:0] trk_use_t;
  typedef err_code_e code_list_t[$];

  // DUT ports
  logic           clk;
  logic           rst_n;
  logic           core_req_valid;
  logic           core_req_ready;
  core_req_t      core_req;
  csr_cfg_t       cfg;
  logic           trk_valid;
  logic           trk_ready;
  trk_req_t       trk_req;
  logic           release_valid;
  source_t        release_source;
  logic           arm_release_valid;
  source_t        arm_release_source;
  logic           sobj_valid;
  logic           sobj_ready;
  sobj_core_req_t sobj_req;
  logic           init_busy;
  logic           rsp_valid;
  logic           rsp_ready;
  core_rsp_t      rsp;
  logic           err_valid;
  err_event_t     err;
  logic           idle;
  domain_cfg_t    dom_cfg;
  logic           trk_free_valid;
  domain_t        trk_free_domain;
  trk_use_t       trk_use;

  asu_ingress dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_req_valid_i    (core_req_valid),
      .core_req_ready_o    (core_req_ready),
      .core_req_i          (core_req),
      .cfg_i               (cfg),
      .dom_cfg_i           (dom_cfg),
      .trk_valid_o         (trk_valid),
      .trk_ready_i         (trk_ready),
      .trk_req_o           (trk_req),
      .src_release_valid_i (release_valid),
      .src_release_source_i(release_source),
      .arm_release_valid_i (arm_release_valid),
      .arm_release_source_i(arm_release_source),
      .trk_free_valid_i    (trk_free_valid),
      .trk_free_domain_i   (trk_free_domain),
      .trk_use_o           (trk_use),
      .sobj_valid_o        (sobj_valid),
      .sobj_ready_i        (sobj_ready),
      .sobj_req_o          (sobj_req),
      .init_busy_i         (init_busy),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready),
      .rsp_o               (rsp),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .idle_o              (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test state
  string        test_name;
  int unsigned  seed;
  int           error_count;
  longint       cycle;

  // Stimulus knobs
  int unsigned  req_gap_pct;
  int unsigned  trk_ready_pct;
  int unsigned  rsp_ready_pct;
  int unsigned  release_pct;
  int unsigned  arm_release_pct;
  int unsigned  sobj_ready_pct;
  int unsigned  init_busy_pct;
  int unsigned  free_pct;
  bit           trk_auto;
  bit           rsp_auto;
  bit           sobj_auto;
  bit           busy_auto;
  bit           trk_open;
  bit           rsp_open;
  bit           sobj_open;
  bit           busy_level;

  int           quota_values            [] = '{31, 32, 33, 40, 63};
  csr_cfg_t     cfg_next;
  source_t      release_requests        [$                         ];
  source_t      arm_release_requests    [$                         ];
  bit           drain_releases;
  longint       accept_log              [$                         ];
  bit           alloc_release_seen;
  bit           alloc_two_releases_seen;

  core_req_t    stim_q                  [$                         ];
  core_req_t    beat_log                [$                         ];
  source_t      held_entries            [$                         ];
  domain_t      trk_entries             [$                         ];
  domain_t      free_requests           [$                         ];

  // Reference model state
  bit           ref_hold_valid;
  core_req_t    ref_hold;
  err_code_e    ref_hold_code;
  count_array_t count_now;
  count_array_t count_prev;
  csr_cfg_t     cfg_prev;
  use_array_t   use_now;
  use_array_t   use_prev;
  domain_cfg_t  dom_prev;
  domain_t      trk_domain_expected;
  bit           trk_stalled_prev;
  bit           sobj_stalled_prev;
  bit           rsp_stalled_prev;
  bit           init_busy_prev;
  expect_t      rsp_expect;
  bit           rsp_expect_valid;
  tally_t       tally;
  code_list_t   no_codes;

  // Reports

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= MaxReportedErrors) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Reference decode, written from the decode rules

  function automatic bit opcode_defined(logic [4:0] value);
    return value <= 5'h0b || (value >= 5'h10 && value <= 5'h17);
  endfunction

  function automatic bit is_memory_opcode(opcode_e op);
    return op <= OP_ARM;
  endfunction

  function automatic bit is_object_opcode(opcode_e op);
    return op >= OP_OBJ_POST && op <= OP_OBJ_READ;
  endfunction

  function automatic bit in_object_window(addr_t addr, csr_cfg_t c);
    return (addr >> 11) == (c.obj_base >> 11);
  endfunction

  function automatic bit in_memory_window(addr_t addr, csr_cfg_t c);
    return ((addr ^ c.mem_base) & c.mem_mask) == 0;
  endfunction

  // The window holds 256 objects in every build, and the reduced build has
  // only the first 64 of them
  function automatic int unsigned object_index(addr_t addr);
    return int'((addr >> 3) & 40'hff);
  endfunction

  function automatic err_code_e ref_single(core_req_t b, csr_cfg_t c);
    int unsigned align_bytes;
    align_bytes = (b.size == SIZE_64) ? 8 : 4;
    if (!opcode_defined(b.opcode)) return ERR_OPCODE;
    if (in_object_window(b.addr, c)) begin
      if (!is_object_opcode(b.opcode)) return ERR_WINDOW;
      if (b.size != SIZE_64 || b.addr % 8 != 0) return ERR_ALIGN;
      if (object_index(b.addr) >= BuiltObjects) return ERR_OBJ_OFF;
      return ERR_NONE;
    end
    if (!in_memory_window(b.addr, c)) return ERR_ADDR;
    if (!is_memory_opcode(b.opcode)) return ERR_WINDOW;
    if (b.addr % addr_t'(align_bytes) != 0) return ERR_ALIGN;
    if (b.opcode == OP_CAS_NEW) return ERR_CAS_BEAT;
    return ERR_NONE;
  endfunction

  function automatic int unsigned quota_of(csr_cfg_t c);
    return (c.quota > 32) ? 32 : int'(c.quota);
  endfunction

  // A tracker cap of 32 or more is no cap
  function automatic bit at_tracker_cap(domain_cfg_t dc, use_array_t uses, domain_t d);
    return dc.limit[d].tracker < 32 && uses[d] >= int'(dc.limit[d].tracker);
  endfunction

  function automatic expect_t ref_memory(core_req_t b, core_req_t first, bit joined, csr_cfg_t c,
                                         count_array_t counts, domain_cfg_t dc, use_array_t uses);
    expect_t e;
    e.beat = b;
    e.first = first;
    e.joined = joined;
    e.code = ERR_NONE;
    e.domain = dc.src_domain[b.source];
    e.outcome = (counts[b.source] >= quota_of(c) || at_tracker_cap(dc, uses, e.domain)) ?
        OUT_RETRY : OUT_TRACKER;
    return e;
  endfunction

  function automatic expect_t ref_object(core_req_t b, bit busy, domain_cfg_t dc);
    expect_t e;
    e.beat    = b;
    e.first   = b;
    e.joined  = 1'b0;
    e.code    = ERR_NONE;
    e.domain  = dc.src_domain[b.source];
    e.outcome = busy ? OUT_RETRY : OUT_SOBJ;
    return e;
  endfunction

  // Next decision of the model, in channel order
  function automatic expect_t ref_next(csr_cfg_t c, count_array_t counts, bit busy, domain_cfg_t dc,
                                       use_array_t uses);
    expect_t   e;
    core_req_t b;
    err_code_e code;
    e.outcome = OUT_NONE;
    while (beat_log.size() != 0) begin
      b = beat_log[0];
      // A pair is answered once, with the first beat's own check first
      if (ref_hold_valid) begin
        ref_hold_valid = 1'b0;
        if (b.opcode == OP_CAS_NEW && b.size == SIZE_64 && b.addr == ref_hold.addr &&
            b.source == ref_hold.source && b.tag == ref_hold.tag) begin
          void'(beat_log.pop_front());
          if (ref_hold_code != ERR_NONE) begin
            e.outcome = OUT_ERROR;
            e.code    = ref_hold_code;
            e.beat    = ref_hold;
            return e;
          end
          return ref_memory(b, ref_hold, 1'b1, c, counts, dc, uses);
        end
        e.outcome = OUT_ERROR;
        e.code    = (ref_hold_code != ERR_NONE) ? ref_hold_code : ERR_CAS_BEAT;
        e.beat    = ref_hold;
        return e;
      end
      void'(beat_log.pop_front());
      code = ref_single(b, c);
      if (b.opcode == OP_CAS && b.size == SIZE_64) begin
        ref_hold_valid = 1'b1;
        ref_hold       = b;
        ref_hold_code  = code;
        continue;
      end
      if (code != ERR_NONE) begin
        e.outcome = OUT_ERROR;
        e.code    = code;
        e.beat    = b;
        return e;
      end
      if (is_object_opcode(b.opcode)) return ref_object(b, busy, dc);
      return ref_memory(b, b, 1'b0, c, counts, dc, uses);
    end
    return e;
  endfunction

  function automatic alu_op_e ref_alu_op(opcode_e op);
    case (op)
      OP_AMO_SWAP: return ALU_SWAP;
      OP_AMO_ADD: return ALU_ADD;
      OP_AMO_XOR: return ALU_XOR;
      OP_AMO_AND: return ALU_AND;
      OP_AMO_OR: return ALU_OR;
      OP_AMO_MIN: return ALU_MIN;
      OP_AMO_MAX: return ALU_MAX;
      OP_AMO_MINU: return ALU_MINU;
      OP_AMO_MAXU: return ALU_MAXU;
      OP_ARM: return ALU_CMP_READ;
      default: return ALU_CAS;
    endcase
  endfunction

  function automatic void check_tracker(trk_req_t got, expect_t e);
    core_req_t b;
    data_t     want_data;
    data_t     want_compare;
    data_t     data_mask;
    bit        check_compare;
    b             = e.beat;
    data_mask     = (b.size == SIZE_64 || e.joined) ? '1 : 64'h0000_0000_ffff_ffff;
    check_compare = b.opcode inside {OP_CAS, OP_CAS_NEW};
    want_data     = b.data;
    want_compare  = '0;
    if (e.joined) begin
      want_compare = e.first.data;
    end else if (b.opcode == OP_CAS) begin
      want_data    = b.data >> 32;
      want_compare = {{32{b.data[31]}}, b.data[31:0]};
    end else if (b.opcode == OP_ARM) begin
      // The expected value of a 32-bit arm is compared sign-extended
      data_mask = '1;
      if (b.size == SIZE_32) want_data = {{32{b.data[31]}}, b.data[31:0]};
    end
    if (got.kind != ((b.opcode == OP_ARM) ? KIND_ARM : KIND_ATOMIC) || got.op != ref_alu_op(
            b.opcode
        ) || got.size != b.size || got.line != line_t'(b.addr >> 6) ||
            got.word != word_idx_t'(b.addr >> 3) || got.upper != b.addr[2] || got.arg != b.arg ||
            got.source != b.source || got.tag != b.tag || ((got.data ^ want_data) & data_mask) !=
            0 || (check_compare && got.compare != want_compare) || got.domain != e.domain) begin
      fail($sformatf(
           "tracker request %p, expected from beat %p joined %0d first %p domain %0d",
           got,
           b,
           e.joined,
           e.first,
           e.domain
           ));
    end
  endfunction

  function automatic void check_sobj(sobj_core_req_t got, expect_t e);
    core_req_t b;
    b = e.beat;
    if (got.op != b.opcode || 32'(got.obj) != object_index(
            b.addr
        ) || got.amount != b.data[31:0] || got.source != b.source || got.tag != b.tag ||
            got.domain != e.domain) begin
      fail($sformatf("object request %p, expected from beat %p domain %0d", got, b, e.domain));
    end
  endfunction

  function automatic string outcome_name(expect_t e);
    if (e.outcome == OUT_ERROR) return $sformatf("ERROR %s", e.code.name());
    return e.outcome.name();
  endfunction

  // Scoreboard. A response is registered, so it shows the decision of the
  // cycle before. A tracker request shows the decision of its first cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_log.delete();
      ref_hold_valid    = 1'b0;
      trk_stalled_prev  = 1'b0;
      sobj_stalled_prev = 1'b0;
      rsp_stalled_prev  = 1'b0;
      init_busy_prev    = 1'b0;
      for (int s = 0; s < NumSources; s++) begin
        count_now[s]  = 0;
        count_prev[s] = 0;
      end
      for (int d = 0; d < NumDomains; d++) begin
        use_now[d]  = 0;
        use_prev[d] = 0;
      end
      if (cycle != 0 && trk_use != '0) fail("tracker entries counted in reset");
      if (cycle != 0 && (core_req_ready || trk_valid || sobj_valid || rsp_valid || err_valid)) begin
        fail("handshake output asserted in reset");
      end
    end else begin
      bit rsp_new;
      for (int d = 0; d < NumDomains; d++) begin
        if (int'(trk_use[d]) != use_now[d]) begin
          fail($sformatf(
               "domain %0d holds %0d tracker entries, expected %0d", d, trk_use[d], use_now[d]));
        end
      end
      rsp_new = rsp_valid && !rsp_stalled_prev;
      if (rsp_new) begin
        expect_t e;
        e = ref_next(cfg_prev, count_prev, init_busy_prev, dom_prev, use_prev);
        if (e.outcome == OUT_ERROR && rsp.status == ST_ERROR) begin
          tally.err[e.code]++;
          if (!err_valid || err.code != e.code || err.source != e.beat.source ||
              err.tag != e.beat.tag || err.addr != e.beat.addr) begin
            fail($sformatf(
                 "error event %0d %p, expected %s for %p", err_valid, err, e.code.name(), e.beat));
          end
        end else if (e.outcome == OUT_RETRY && rsp.status == ST_RETRY) begin
          tally.retry++;
          if (err_valid) fail("RETRY was logged as an error");
        end else begin
          fail($sformatf("response %p, expected %s for %p", rsp, outcome_name(e), e.beat));
        end
        if (rsp.data != '0 || rsp.source != e.beat.source || rsp.tag != e.beat.tag) begin
          fail($sformatf(
               "response %p, expected source %0d tag %0d data 0", rsp, e.beat.source, e.beat.tag));
        end
      end else if (err_valid) begin
        fail("error event without a new ERROR response");
      end

      if (trk_valid && !trk_stalled_prev) begin
        expect_t e;
        e = ref_next(cfg, count_now, init_busy, dom_cfg, use_now);
        trk_domain_expected = e.domain;
        if (e.outcome != OUT_TRACKER) begin
          fail($sformatf("tracker request %p, expected %s for %p", trk_req, outcome_name(e), e.beat
               ));
        end else begin
          tally.trk++;
          tally.trk_domain[e.domain]++;
          check_tracker(trk_req, e);
        end
      end

      if (sobj_valid && !sobj_stalled_prev) begin
        expect_t e;
        e = ref_next(cfg, count_now, init_busy, dom_cfg, use_now);
        if (e.outcome != OUT_SOBJ) begin
          fail($sformatf("object request %p, expected %s for %p", sobj_req, outcome_name(e), e.beat
               ));
        end else begin
          tally.sobj++;
          check_sobj(sobj_req, e);
        end
      end
      if (trk_valid && sobj_valid) fail("tracker and object requests at once");

      if (trk_valid && trk_ready && release_valid && release_source == trk_req.source) begin
        alloc_release_seen = 1'b1;
        if (arm_release_valid && arm_release_source == trk_req.source) begin
          alloc_two_releases_seen = 1'b1;
        end
      end
      count_prev = count_now;
      if (trk_valid && trk_ready) count_now[trk_req.source]++;
      if (release_valid) count_now[release_source]--;
      if (arm_release_valid) count_now[arm_release_source]--;
      use_prev = use_now;
      if (trk_valid && trk_ready) use_now[trk_domain_expected]++;
      if (trk_free_valid) use_now[trk_free_domain]--;
      cfg_prev          = cfg;
      dom_prev          = dom_cfg;
      init_busy_prev    = init_busy;
      trk_stalled_prev  = trk_valid && !trk_ready;
      sobj_stalled_prev = sobj_valid && !sobj_ready;
      rsp_stalled_prev  = rsp_valid && !rsp_ready;
      if (core_req_valid && core_req_ready) begin
        beat_log.push_back(core_req);
        accept_log.push_back(cycle);
      end
    end
  end

  // Core request driver
  always @(posedge clk) begin
    bit fire;
    fire = rst_n && core_req_valid && core_req_ready;
    if (fire) void'(stim_q.pop_front());
    if (!core_req_valid || fire) begin
      if (stim_q.size() != 0 && $urandom_range(99) >= req_gap_pct) begin
        core_req_valid <= 1'b1;
        core_req       <= stim_q[0];
      end else begin
        core_req_valid <= 1'b0;
        core_req       <= random_payload();
      end
    end
  end

  // Tracker, object engine and response sink models. Releases asked for by a
  // test go first. The arm path releases through its own port, so two
  // releases of one source can land in one cycle. The tracker has NumTrackers
  // entries, each keeping the domain it was given, and an entry retires
  // independently of its source's release. Ready comes from the entries held
  // in the next cycle, one that retires then included.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_entries.delete();
      trk_entries.delete();
      release_valid     <= 1'b0;
      arm_release_valid <= 1'b0;
      trk_free_valid    <= 1'b0;
      trk_ready         <= 1'b0;
      sobj_ready        <= 1'b0;
      rsp_ready         <= 1'b0;
    end else begin
      int index;
      int arm_index;
      int free_index;
      if (trk_valid && trk_ready) begin
        held_entries.push_back(trk_req.source);
        trk_entries.push_back(trk_req.domain);
      end

      free_index = -1;
      if (free_requests.size() != 0) begin
        domain_t domain;
        domain = free_requests.pop_front();
        foreach (trk_entries[i]) if (trk_entries[i] == domain && free_index < 0) free_index = i;
        if (free_index < 0) fail($sformatf("no tracker entry of domain %0d to free", domain));
      end else if (trk_entries.size() != 0 && (drain_releases || $urandom_range(
              99
          ) < free_pct)) begin
        free_index = drain_releases ? 0 : $urandom_range(trk_entries.size() - 1);
      end
      if (free_index >= 0) begin
        trk_free_valid  <= 1'b1;
        trk_free_domain <= trk_entries[free_index];
        trk_entries.delete(free_index);
      end else begin
        trk_free_valid <= 1'b0;
      end

      trk_ready <= (trk_auto ? $urandom_range(
          99
      ) < trk_ready_pct : trk_open) && trk_entries.size() + int'(free_index >= 0) < NumTrackers;
      sobj_ready <= sobj_auto ? $urandom_range(99) < sobj_ready_pct : sobj_open;
      rsp_ready <= rsp_auto ? $urandom_range(99) < rsp_ready_pct : rsp_open;

      arm_index = -1;
      if (arm_release_requests.size() != 0) begin
        source_t source;
        source = arm_release_requests.pop_front();
        foreach (held_entries[i]) if (held_entries[i] == source && arm_index < 0) arm_index = i;
        if (arm_index < 0) fail($sformatf("no tracker entry of source %0d to release", source));
      end else if (held_entries.size() != 0 && !drain_releases && $urandom_range(
              99
          ) < arm_release_pct) begin
        arm_index = $urandom_range(held_entries.size() - 1);
      end
      if (arm_index >= 0) begin
        arm_release_valid  <= 1'b1;
        arm_release_source <= held_entries[arm_index];
        held_entries.delete(arm_index);
      end else begin
        arm_release_valid <= 1'b0;
      end

      index = -1;
      if (release_requests.size() != 0) begin
        source_t source;
        source = release_requests.pop_front();
        foreach (held_entries[i]) if (held_entries[i] == source && index < 0) index = i;
        if (index < 0) fail($sformatf("no tracker entry of source %0d to release", source));
      end else if (held_entries.size() != 0 && (drain_releases || $urandom_range(
              99
          ) < release_pct)) begin
        index = drain_releases ? 0 : $urandom_range(held_entries.size() - 1);
      end
      if (index >= 0) begin
        release_valid  <= 1'b1;
        release_source <= held_entries[index];
        held_entries.delete(index);
      end else begin
        release_valid <= 1'b0;
      end
    end
  end

  // Sweep flag, a level held by the test or toggled at random
  always @(posedge clk) begin
    if (!rst_n) init_busy <= 1'b0;
    else if (busy_auto) begin
      if ($urandom_range(99) < init_busy_pct) init_busy <= !init_busy;
    end else init_busy <= busy_level;
  end

  // Beat construction

  function automatic core_req_t random_payload();
    core_req_t b;
    b.opcode = opcode_e'($urandom_range(31));
    b.size   = size_e'($urandom_range(1));
    b.addr   = addr_t'({$urandom, $urandom});
    b.data   = {$urandom, $urandom};
    b.arg    = arg_t'($urandom);
    b.source = source_t'($urandom);
    b.tag    = tag_t'($urandom);
    return b;
  endfunction

  function automatic core_req_t make_beat(logic [4:0] opcode, size_e size, addr_t addr,
                                          source_t source = 0, tag_t tag = 0);
    core_req_t b;
    b        = random_payload();
    b.opcode = opcode_e'(opcode);
    b.size   = size;
    b.addr   = addr;
    b.source = source;
    b.tag    = tag;
    return b;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'({$urandom, $urandom});
  endfunction

  function automatic addr_t memory_addr(size_e size);
    addr_t a;
    a = (cfg_next.mem_base & cfg_next.mem_mask) | (random_addr() & ~cfg_next.mem_mask);
    a = (size == SIZE_64) ? (a & ~addr_t'(7)) : (a & ~addr_t'(3));
    return a;
  endfunction

  function automatic addr_t object_addr();
    return (cfg_next.obj_base & ~addr_t'(2047)) | (random_addr() & addr_t'(2047) & ~addr_t'(7));
  endfunction

  function automatic opcode_e random_amo();
    return opcode_e'($urandom_range(8));
  endfunction

  // Flow control helpers

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < QuietCycles) begin
      @(posedge clk);
      if (stim_q.size() == 0 && !core_req_valid && !trk_valid && !sobj_valid && !rsp_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic send(core_req_t b);
    stim_q.push_back(b);
  endtask

  // Called away from the clock edge, so the release goes out in the next cycle
  task automatic release_source_once(source_t source);
    release_requests.push_back(source);
    while (release_requests.size() != 0) @(posedge clk);
  endtask

  task automatic release_all();
    drain_releases = 1'b1;
    while (held_entries.size() != 0 || trk_entries.size() != 0 || trk_valid) @(posedge clk);
    @(posedge clk);
    drain_releases = 1'b0;
  endtask

  function automatic code_list_t codes_of(err_code_e code, int n);
    code_list_t list;
    repeat (n) list.push_back(code);
    return list;
  endfunction

  // Beats accepted back to back since the log was cleared
  function automatic bit accepted_back_to_back(int n);
    if (accept_log.size() != n) return 1'b0;
    return accept_log[n-1] - accept_log[0] == longint'(n - 1);
  endfunction

  function automatic tally_t tally_diff(tally_t snap);
    tally_t d;
    d.trk   = tally.trk - snap.trk;
    d.sobj  = tally.sobj - snap.sobj;
    d.retry = tally.retry - snap.retry;
    for (int i = 0; i < 16; i++) d.err[i] = tally.err[i] - snap.err[i];
    for (int i = 0; i < NumDomains; i++) d.trk_domain[i] = tally.trk_domain[i] - snap.trk_domain[i];
    return d;
  endfunction

  // Compare the outcomes since a snapshot with the literal expectation
  task automatic expect_outcomes(string what, tally_t snap, int trk, int retry,
                                 code_list_t codes = {}, int sobj = 0);
    tally_t d;
    int     want[16];
    settle();
    d = tally_diff(snap);
    foreach (want[i]) want[i] = 0;
    foreach (codes[i]) want[codes[i]]++;
    if (d.trk != trk || d.retry != retry || d.sobj != sobj) begin
      fail($sformatf(
           "%s: %0d tracker, %0d object, %0d retry, expected %0d, %0d and %0d",
           what,
           d.trk,
           d.sobj,
           d.retry,
           trk,
           sobj,
           retry
           ));
    end
    for (int i = 0; i < 16; i++) begin
      if (d.err[i] != want[i]) begin
        fail($sformatf("%s: %0d errors of code %0d, expected %0d", what, d.err[i], i, want[i]));
      end
    end
  endtask

  task automatic expect_object(string what, core_req_t b);
    if (object_index(b.addr) >= BuiltObjects) expect_single(what, b, OUT_ERROR, ERR_OBJ_OFF);
    else expect_single(what, b, OUT_SOBJ);
  endtask

  task automatic expect_single(string what, core_req_t b, outcome_e outcome,
                               err_code_e code = ERR_NONE);
    tally_t snap;
    snap = tally;
    send(b);
    case (outcome)
      OUT_TRACKER: expect_outcomes(what, snap, 1, 0);
      OUT_SOBJ:    expect_outcomes(what, snap, 0, 0, no_codes, 1);
      OUT_RETRY:   expect_outcomes(what, snap, 0, 1);
      default:     expect_outcomes(what, snap, 0, 0, {code});
    endcase
  endtask

  // Hold ready low from the next cycle on, away from the edge to avoid a race
  task automatic close_tracker();
    @(negedge clk);
    trk_open = 1'b0;
    trk_auto = 1'b0;
    @(posedge clk);
  endtask

  task automatic close_sobj();
    @(negedge clk);
    sobj_open = 1'b0;
    sobj_auto = 1'b0;
    @(posedge clk);
  endtask

  task automatic close_responses();
    @(negedge clk);
    rsp_open = 1'b0;
    rsp_auto = 1'b0;
    @(posedge clk);
  endtask

  task automatic set_flow(int unsigned gap, int unsigned trk_pct, int unsigned rsp_pct,
                          int unsigned rel_pct);
    req_gap_pct     = gap;
    trk_ready_pct   = trk_pct;
    sobj_ready_pct  = trk_pct;
    rsp_ready_pct   = rsp_pct;
    release_pct     = rel_pct;
    arm_release_pct = rel_pct / 2;
    free_pct        = rel_pct;
  endtask

  // The configuration changes at a clock edge like a register would
  task automatic set_windows(addr_t mem_base, addr_t mem_mask, addr_t obj_base, int quota);
    cfg_next.mem_base = mem_base;
    cfg_next.mem_mask = mem_mask;
    cfg_next.obj_base = obj_base;
    cfg_next.quota    = quota_t'(quota);
    cfg <= cfg_next;
  endtask

  task automatic apply_reset(int length);
    rst_n <= 1'b0;
    cycles(length);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Directed decode rules
  localparam addr_t MemBase = 40'h00_8000_0000;
  localparam addr_t MemMask = 40'hff_c000_0000;
  localparam addr_t ObjBase = 40'h00_4000_0000;
  localparam addr_t Outside = 40'h12_0000_0000;

  task automatic test_decode();
    core_req_t b;
    set_windows(MemBase, MemMask, ObjBase, 8);
    set_flow(0, 100, 100, 100);

    for (int op = 0; op <= 8; op++) begin
      expect_single("AMO 64", make_beat(5'(op), SIZE_64, MemBase + 40'h1238), OUT_TRACKER);
      expect_single("AMO 32 upper", make_beat(5'(op), SIZE_32, MemBase + 40'h123c), OUT_TRACKER);
      expect_single("AMO 32 lower", make_beat(5'(op), SIZE_32, MemBase + 40'h1240), OUT_TRACKER);
    end
    expect_single("CAS 32", make_beat(OP_CAS, SIZE_32, MemBase + 40'h3ffc), OUT_TRACKER);

    // Undefined opcodes win over every other check
    for (int op = 'h0c; op <= 'h1f; op++) begin
      if (op >= 5'h10 && op <= 5'h17) continue;
      expect_single("opcode", make_beat(5'(op), SIZE_64, Outside + 40'h1), OUT_ERROR, ERR_OPCODE);
      expect_single("opcode", make_beat(5'(op), SIZE_64, MemBase), OUT_ERROR, ERR_OPCODE);
    end

    expect_single("outside", make_beat(OP_AMO_ADD, SIZE_64, Outside), OUT_ERROR, ERR_ADDR);
    expect_single("outside object", make_beat(OP_OBJ_POST, SIZE_64, Outside), OUT_ERROR, ERR_ADDR);
    expect_single("outside misaligned", make_beat(OP_AMO_ADD, SIZE_64, Outside + 40'h3), OUT_ERROR,
                  ERR_ADDR);
    expect_single("just above object window", make_beat(OP_OBJ_TAKE, SIZE_64, ObjBase + 40'h800),
                  OUT_ERROR, ERR_ADDR);

    for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) begin
      expect_single("object op in memory window", make_beat(5'(op), SIZE_64, MemBase + 40'h40),
                    OUT_ERROR, ERR_WINDOW);
      expect_object("object op, last index", make_beat(5'(op), SIZE_64, ObjBase + 40'h7f8));
      expect_object("object op, first index", make_beat(5'(op), SIZE_64, ObjBase));
      expect_single("object op 32", make_beat(5'(op), SIZE_32, ObjBase + 40'h10), OUT_ERROR,
                    ERR_ALIGN);
      expect_single("object op misaligned", make_beat(5'(op), SIZE_64, ObjBase + 40'h14), OUT_ERROR,
                    ERR_ALIGN);
    end
    for (int op = int'(OP_AMO_SWAP); op <= int'(OP_ARM); op++) begin
      // A 64-bit first CAS beat waits for its partner, so the single-beat check uses 32 bits
      expect_single("memory op in object window", make_beat(
                    5'(op), (op == int'(OP_CAS)) ? SIZE_32 : SIZE_64, ObjBase + 40'h8), OUT_ERROR,
                    ERR_WINDOW);
    end

    expect_single("64 on 4", make_beat(OP_AMO_OR, SIZE_64, MemBase + 40'h4), OUT_ERROR, ERR_ALIGN);
    expect_single("64 on 1", make_beat(OP_AMO_OR, SIZE_64, MemBase + 40'h1), OUT_ERROR, ERR_ALIGN);
    expect_single("32 on 2", make_beat(OP_AMO_OR, SIZE_32, MemBase + 40'h2), OUT_ERROR, ERR_ALIGN);
    expect_single("32 on 1", make_beat(OP_AMO_OR, SIZE_32, MemBase + 40'h1), OUT_ERROR, ERR_ALIGN);
    expect_single("CAS 32 on 2", make_beat(OP_CAS, SIZE_32, MemBase + 40'h2), OUT_ERROR, ERR_ALIGN);

    expect_single("arm", make_beat(OP_ARM, SIZE_64, MemBase + 40'h8), OUT_TRACKER);
    expect_single("arm 32", make_beat(OP_ARM, SIZE_32, MemBase + 40'hc), OUT_TRACKER);
    expect_single("arm misaligned", make_beat(OP_ARM, SIZE_64, MemBase + 40'hc), OUT_ERROR,
                  ERR_ALIGN);
    expect_single("lone CAS_NEW", make_beat(OP_CAS_NEW, SIZE_64, MemBase + 40'h8), OUT_ERROR,
                  ERR_CAS_BEAT);
    expect_single("lone CAS_NEW misaligned", make_beat(OP_CAS_NEW, SIZE_64, MemBase + 40'hc),
                  OUT_ERROR, ERR_ALIGN);

    // The object window is checked first where the windows overlap
    set_windows(40'h0, 40'h0, ObjBase, 8);
    expect_single("overlap object op", make_beat(OP_OBJ_SET, SIZE_64, ObjBase + 40'h18), OUT_SOBJ);
    expect_single("overlap atomic", make_beat(OP_AMO_ADD, SIZE_64, ObjBase + 40'h18), OUT_ERROR,
                  ERR_WINDOW);
    expect_single("mask 0 hits anywhere", make_beat(OP_AMO_ADD, SIZE_64, Outside), OUT_TRACKER);

    // Mask bit by bit
    set_windows(MemBase, 40'h80_0000_0040, ObjBase, 8);
    expect_single("masked bit differs", make_beat(OP_AMO_ADD, SIZE_64, MemBase + 40'h40), OUT_ERROR,
                  ERR_ADDR);
    expect_single("unmasked bit differs", make_beat(OP_AMO_ADD, SIZE_64, 40'h7f_0000_0080),
                  OUT_TRACKER);
    release_all();
  endtask

  // 64-bit CAS pairs
  task automatic test_cas();
    core_req_t first;
    core_req_t second;
    core_req_t other;
    tally_t    snap;
    addr_t     a;
    set_windows(MemBase, MemMask, ObjBase, 8);
    set_flow(0, 100, 100, 100);
    a = MemBase + 40'h2000;

    snap = tally;
    first = make_beat(OP_CAS, SIZE_64, a, 5'd3, 6'd17);
    second = make_beat(OP_CAS_NEW, SIZE_64, a, 5'd3, 6'd17);
    send(first);
    send(second);
    expect_outcomes("joined pair", snap, 1, 0);

    // Gap between the beats, the first is held meanwhile
    snap = tally;
    send(first);
    settle();
    if (idle) fail("idle with a held CAS beat");
    cycles(5);
    send(second);
    expect_outcomes("pair with gap", snap, 1, 0);
    if (!idle) fail("not idle after the pair");

    snap = tally;
    send(first);
    send(make_beat(OP_AMO_ADD, SIZE_64, a + 40'h8, 5'd3, 6'd18));
    expect_outcomes("pair broken by an atomic", snap, 1, 0, {ERR_CAS_BEAT});

    snap = tally;
    send(first);
    other = second;
    other.tag = 6'd18;
    send(other);
    expect_outcomes("pair with another tag", snap, 0, 0, {ERR_CAS_BEAT, ERR_CAS_BEAT});

    snap = tally;
    send(first);
    other = second;
    other.source = 5'd4;
    send(other);
    expect_outcomes("pair with another source", snap, 0, 0, {ERR_CAS_BEAT, ERR_CAS_BEAT});

    snap = tally;
    send(first);
    other = second;
    other.addr = a + 40'h8;
    send(other);
    expect_outcomes("pair with another address", snap, 0, 0, {ERR_CAS_BEAT, ERR_CAS_BEAT});

    snap = tally;
    send(first);
    other = second;
    other.addr = a + 40'h4;
    send(other);
    expect_outcomes("pair with a misaligned second beat", snap, 0, 0, {ERR_CAS_BEAT, ERR_ALIGN});

    snap = tally;
    send(first);
    other = second;
    other.size = SIZE_32;
    send(other);
    expect_outcomes("pair with a 32-bit second beat", snap, 0, 0, {ERR_CAS_BEAT, ERR_CAS_BEAT});

    snap = tally;
    send(first);
    send(make_beat(5'h1f, SIZE_64, a));
    expect_outcomes("pair broken by a bad opcode", snap, 0, 0, {ERR_CAS_BEAT, ERR_OPCODE});

    snap = tally;
    send(first);
    other = first;
    other.tag = 6'd40;
    send(other);
    other.opcode = OP_CAS_NEW;
    send(other);
    expect_outcomes("first beat twice", snap, 1, 0, {ERR_CAS_BEAT});

    snap = tally;
    other = first;
    other.addr = a + 40'h4;
    send(other);
    send(second);
    expect_outcomes("misaligned first beat", snap, 0, 0, {ERR_ALIGN, ERR_CAS_BEAT});

    snap = tally;
    send(first);
    send(make_beat(OP_CAS, SIZE_32, a + 40'h4, 5'd3, 6'd19));
    expect_outcomes("pair broken by a 32-bit CAS", snap, 1, 0, {ERR_CAS_BEAT});

    // Broken pair with the response path stalled
    snap = tally;
    close_responses();
    send(first);
    send(make_beat(OP_AMO_XOR, SIZE_32, a, 5'd2, 6'd1));
    send(make_beat(OP_AMO_XOR, SIZE_32, a, 5'd2, 6'd2));
    cycles(10);
    rsp_open = 1'b1;
    expect_outcomes("broken pair with response stall", snap, 2, 0, {ERR_CAS_BEAT});
    rsp_auto = 1'b1;

    // Joined pair with the tracker stalled
    snap = tally;
    close_tracker();
    send(first);
    send(second);
    send(make_beat(OP_AMO_ADD, SIZE_64, a));
    cycles(10);
    trk_open = 1'b1;
    expect_outcomes("joined pair with tracker stall", snap, 2, 0);
    trk_auto = 1'b1;

    // Pair at quota, answered once
    release_all();
    set_windows(MemBase, MemMask, ObjBase, 0);
    snap = tally;
    send(first);
    send(second);
    expect_outcomes("pair at quota", snap, 0, 1);
    set_windows(MemBase, MemMask, ObjBase, 8);
    release_all();
  endtask

  // Quota counting
  task automatic test_quota();
    tally_t    snap;
    core_req_t amo;
    set_windows(MemBase, MemMask, ObjBase, 2);
    set_flow(0, 100, 100, 0);
    amo  = make_beat(OP_AMO_ADD, SIZE_64, MemBase + 40'h100, 5'd5, 6'd0);

    snap = tally;
    repeat (3) send(amo);
    expect_outcomes("quota 2, three requests", snap, 2, 1);
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd6));
    expect_outcomes("other source unaffected", snap, 1, 0);
    release_source_once(5'd5);
    snap = tally;
    send(amo);
    send(amo);
    expect_outcomes("after one release", snap, 1, 1);
    release_all();

    // RETRY takes no entry
    set_windows(MemBase, MemMask, ObjBase, 1);
    snap = tally;
    send(amo);
    send(amo);
    expect_outcomes("quota 1", snap, 1, 1);
    release_all();
    snap = tally;
    send(amo);
    expect_outcomes("quota 1 after release", snap, 1, 0);
    release_all();

    // Allocation and release of one source in the same cycle
    set_windows(MemBase, MemMask, ObjBase, 2);
    snap = tally;
    send(amo);
    expect_outcomes("first entry", snap, 1, 0);
    close_tracker();
    snap = tally;
    send(amo);
    while (!trk_valid) @(posedge clk);
    @(negedge clk);
    alloc_release_seen = 1'b0;
    release_requests.push_back(5'd5);
    trk_open = 1'b1;
    @(posedge clk);
    expect_outcomes("second entry", snap, 1, 0);
    if (!alloc_release_seen) fail("allocation and release did not meet in one cycle");
    trk_auto = 1'b1;
    snap = tally;
    send(amo);
    send(amo);
    expect_outcomes("after allocation and release together", snap, 1, 1);
    release_all();

    // A release in the cycle a waiting beat of that source is decided comes too late for it
    set_windows(MemBase, MemMask, ObjBase, 1);
    snap = tally;
    send(amo);
    expect_outcomes("one entry", snap, 1, 0);
    close_responses();
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd1));
    send(amo);
    cycles(6);
    @(negedge clk);
    release_requests.push_back(5'd5);
    rsp_open = 1'b1;
    @(posedge clk);
    rsp_auto = 1'b1;
    expect_outcomes("release while deciding", snap, 0, 1, {ERR_ADDR});
    release_all();

    // Quota 0 and values above 32
    set_windows(MemBase, MemMask, ObjBase, 0);
    snap = tally;
    send(amo);
    send(make_beat(OP_CAS, SIZE_32, MemBase, 5'd5));
    send(make_beat(OP_ARM, SIZE_64, MemBase, 5'd5));
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd5));
    send(make_beat(OP_OBJ_POST, SIZE_64, ObjBase + 40'h8, 5'd5));
    expect_outcomes("quota 0", snap, 0, 3, {ERR_ADDR}, 1);

    foreach (quota_values[i]) begin
      int expected;
      expected = (quota_values[i] > 32) ? 32 : quota_values[i];
      set_windows(MemBase, MemMask, ObjBase, quota_values[i]);
      snap = tally;
      repeat (34) send(amo);
      expect_outcomes($sformatf("quota %0d", quota_values[i]), snap, expected, 34 - expected);
      release_all();
    end
  endtask


  // Backpressure and flow
  task automatic test_backpressure();
    tally_t snap;
    set_windows(MemBase, MemMask, ObjBase, 32);
    set_flow(0, 100, 100, 100);

    // Errors flow while the tracker is full
    close_tracker();
    snap = tally;
    accept_log.delete();
    repeat (20) send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd1));
    expect_outcomes("errors with tracker full", snap, 0, 0, codes_of(ERR_ADDR, 20));
    if (!accepted_back_to_back(20)) fail("errors stalled by the tracker");

    // A tracker request stalls the channel behind it
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd1));
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd1));
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd1));
    cycles(20);
    if (rsp_valid || tally.err[ERR_ADDR] != snap.err[ERR_ADDR]) begin
      fail("a later beat passed a stalled tracker request");
    end
    if (!trk_valid) fail("tracker request dropped during the stall");

    // Rewriting the windows under a stalled request must not drop it
    cfg.mem_base <= Outside;
    cycles(3);
    cfg.mem_base <= MemBase;
    trk_open = 1'b1;
    expect_outcomes("stalled tracker request", snap, 2, 0, {ERR_ADDR});
    trk_auto = 1'b1;
    release_all();

    // Atomics flow while the response path is full
    close_responses();
    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 20; i++) send(make_beat(OP_AMO_MAX, SIZE_64, MemBase, 5'(i)));
    expect_outcomes("atomics with response path full", snap, 20, 0);
    if (!accepted_back_to_back(20)) fail("atomics stalled by the response path");
    release_all();

    // An error beat stalls the channel when the response path is full
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd2));
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd3));
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd3));
    cycles(20);
    if (trk_valid) fail("a beat passed a stalled response");
    rsp_open = 1'b1;
    expect_outcomes("response stall", snap, 1, 0, {ERR_ADDR, ERR_ADDR});
    rsp_auto = 1'b1;
    release_all();

    // One beat per cycle when both destinations take it
    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 64; i++) begin
      if (i % 3 == 0) send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'(i)));
      else send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'(i)));
    end
    expect_outcomes("mixed stream", snap, 42, 0, codes_of(ERR_ADDR, 22));
    if (!accepted_back_to_back(64)) fail("mixed stream not accepted one beat per cycle");
    release_all();

    // Random backpressure on both sides
    set_flow(20, 30, 30, 20);
    for (int i = 0; i < 2000; i++) send(random_beat_for_mix());
    settle();
    release_all();
  endtask

  // Object operations
  task automatic test_objects();
    tally_t    snap;
    core_req_t post;
    set_windows(MemBase, MemMask, ObjBase, 1);
    set_flow(0, 100, 100, 0);

    // Every opcode and the index range of the build
    for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) begin
      for (int i = 0; i < 6; i++) begin
        int unsigned index;
        index = (i < 4) ? 32'(i) * 63 + 3 : $urandom_range(255);
        expect_object($sformatf("object %0d", index), make_beat(
                      5'(op), SIZE_64, ObjBase + addr_t'(8 * index), 5'(i), 6'(op)));
      end
    end
    expect_object("last built object", make_beat(
                  OP_OBJ_TAKE, SIZE_64, ObjBase + addr_t'(8 * (BuiltObjects - 1))));
    if (BuiltObjects < 256) begin
      expect_single("first missing object", make_beat(
                    OP_OBJ_TAKE, SIZE_64, ObjBase + addr_t'(8 * BuiltObjects)), OUT_ERROR,
                    ERR_OBJ_OFF);
    end

    // Object operations take no quota, so a source at quota still reaches the engine
    post = make_beat(OP_OBJ_POST, SIZE_64, ObjBase + 40'h20, 5'd9, 6'd1);
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd9));
    repeat (40) send(post);
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd9));
    expect_outcomes("objects beside a full quota", snap, 1, 1, no_codes, 40);
    release_all();

    // One beat per cycle into a ready engine
    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 32; i++) begin
      send(make_beat(OP_OBJ_READ, SIZE_64, ObjBase + addr_t'(8 * i), 5'(i), 6'(i)));
    end
    expect_outcomes("object stream", snap, 0, 0, no_codes, 32);
    if (!accepted_back_to_back(32)) fail("object stream not accepted one beat per cycle");

    // A stalled object request holds the channel, even across a window rewrite
    close_sobj();
    snap = tally;
    send(post);
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd1));
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd1));
    cycles(20);
    if (rsp_valid || trk_valid) fail("a later beat passed a stalled object request");
    if (!sobj_valid) fail("object request dropped during the stall");
    cfg.obj_base <= Outside;
    cycles(3);
    cfg.obj_base <= ObjBase;
    sobj_open = 1'b1;
    expect_outcomes("stalled object request", snap, 1, 0, {ERR_ADDR}, 1);
    sobj_auto = 1'b1;
    release_all();

    // Errors and atomics flow while the engine is stalled and nothing waits for it
    close_sobj();
    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 12; i++) begin
      if (i % 2 == 0) send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'(i)));
      else send(make_beat(OP_OBJ_POST, SIZE_32, ObjBase, 5'(i)));
    end
    expect_outcomes("no object request with the engine stalled", snap, 6, 0, codes_of(ERR_ALIGN, 6
                    ));
    if (!accepted_back_to_back(12)) fail("beats stalled by an idle object engine");
    sobj_open = 1'b1;
    sobj_auto = 1'b1;
    release_all();

    // During the sweep: RETRY without a log entry, decode errors still logged
    busy_level = 1'b1;
    cycles(2);
    snap = tally;
    for (int op = int'(OP_OBJ_POST); op <= int'(OP_OBJ_READ); op++) begin
      send(make_beat(5'(op), SIZE_64, ObjBase + 40'h8, 5'd2, 6'(op)));
    end
    send(make_beat(OP_AMO_ADD, SIZE_64, MemBase, 5'd3));
    send(make_beat(OP_OBJ_TAKE, SIZE_64, ObjBase + 40'h4, 5'd2));
    send(make_beat(OP_OBJ_TAKE, SIZE_64, MemBase, 5'd2));
    if (BuiltObjects < 256) begin
      send(make_beat(OP_OBJ_TAKE, SIZE_64, ObjBase + 40'h7f8, 5'd2));
      expect_outcomes("sweep", snap, 1, 8, {ERR_ALIGN, ERR_WINDOW, ERR_OBJ_OFF});
    end else begin
      expect_outcomes("sweep", snap, 1, 8, {ERR_ALIGN, ERR_WINDOW});
    end
    busy_level = 1'b0;
    cycles(2);
    release_all();

    // The sweep ends while a RETRY waits for the response register
    busy_level = 1'b1;
    cycles(2);
    close_responses();
    snap = tally;
    send(make_beat(OP_AMO_ADD, SIZE_64, Outside, 5'd1));
    send(post);
    cycles(6);
    if (sobj_valid) fail("object request during the sweep");
    @(negedge clk);
    busy_level = 1'b0;
    cycles(3);
    @(negedge clk);
    rsp_open = 1'b1;
    expect_outcomes("sweep ending under a stalled response", snap, 0, 0, {ERR_ADDR}, 1);
    rsp_auto = 1'b1;
  endtask

  // Monitor arms and the second release port
  task automatic test_arms();
    tally_t    snap;
    core_req_t arm;
    set_windows(MemBase, MemMask, ObjBase, 2);
    set_flow(0, 100, 100, 0);
    arm_release_pct = 0;

    // Fields of 64- and 32-bit arms, negative and positive expected values
    for (int i = 0; i < 16; i++) begin
      arm = make_beat(OP_ARM, size_e'(i % 2), MemBase + addr_t'(i * 12) * 8, 5'(i), 6'(3 * i));
      if (i % 4 < 2) arm.data[31] = 1'b1;
      else arm.data[31] = 1'b0;
      if (arm.size == SIZE_32 && i % 3 == 0) arm.addr[2] = 1'b1;
      expect_single("arm fields", arm, OUT_TRACKER);
    end
    release_all();

    // Arms count against the quota like atomics
    arm  = make_beat(OP_ARM, SIZE_64, MemBase + 40'h40, 5'd7, 6'd1);
    snap = tally;
    send(arm);
    send(make_beat(OP_AMO_SWAP, SIZE_64, MemBase, 5'd7));
    send(arm);
    expect_outcomes("arm at quota", snap, 2, 1);

    // Release by the arm path
    @(negedge clk);
    arm_release_requests.push_back(5'd7);
    while (arm_release_requests.size() != 0) @(posedge clk);
    snap = tally;
    send(arm);
    send(arm);
    expect_outcomes("after an arm release", snap, 1, 1);
    release_all();

    // Both releases and an allocation of one source in the same cycle
    set_windows(MemBase, MemMask, ObjBase, 3);
    snap = tally;
    send(arm);
    send(arm);
    expect_outcomes("two entries", snap, 2, 0);
    close_tracker();
    snap = tally;
    send(arm);
    while (!trk_valid) @(posedge clk);
    @(negedge clk);
    alloc_release_seen      = 1'b0;
    alloc_two_releases_seen = 1'b0;
    release_requests.push_back(5'd7);
    arm_release_requests.push_back(5'd7);
    trk_open = 1'b1;
    @(posedge clk);
    expect_outcomes("third entry", snap, 1, 0);
    if (!alloc_two_releases_seen) fail("allocation and two releases did not meet in one cycle");
    trk_auto = 1'b1;
    snap = tally;
    repeat (3) send(arm);
    expect_outcomes("after two releases and an allocation", snap, 2, 1);
    release_all();

    // Two releases of one source without an allocation
    snap = tally;
    repeat (3) send(arm);
    expect_outcomes("three entries", snap, 3, 0);
    @(negedge clk);
    release_requests.push_back(5'd7);
    arm_release_requests.push_back(5'd7);
    while (release_requests.size() != 0 || arm_release_requests.size() != 0) @(posedge clk);
    snap = tally;
    repeat (3) send(arm);
    expect_outcomes("after two releases", snap, 2, 1);
    release_all();
  endtask

  // Random traffic

  task automatic random_config();
    int unsigned span;
    span = $urandom_range(39, 12);
    cfg_next.mem_mask = ~addr_t'((41'(1) << span) - 1);
    cfg_next.mem_base = random_addr() & cfg_next.mem_mask;
    cfg_next.obj_base = random_addr();
    if ($urandom_range(1) == 1) begin
      // object window inside the memory window
      cfg_next.obj_base = cfg_next.mem_base | (random_addr() & ~cfg_next.mem_mask);
    end
    cfg_next.quota = quota_t'($urandom_range(40));
    if ($urandom_range(3) == 0) cfg_next.quota = quota_t'($urandom_range(63));
    cfg_next.tick_div = 16'($urandom);
    cfg <= cfg_next;
  endtask

  function automatic core_req_t random_beat_for_mix();
    core_req_t   b;
    int unsigned pick;
    source_t     source;
    source   = ($urandom_range(3) == 0) ? source_t'($urandom) : source_t'($urandom_range(3));
    pick     = $urandom_range(99);
    b        = random_payload();
    b.source = source;
    if (pick < 45) begin
      b.opcode = random_amo();
      b.addr   = memory_addr(b.size);
    end else if (pick < 55) begin
      b.opcode = OP_CAS;
      b.size   = SIZE_32;
      b.addr   = memory_addr(SIZE_32);
    end else if (pick < 60) begin
      b.opcode = OP_CAS_NEW;
      b.addr   = memory_addr(b.size);
    end else if (pick < 65) begin
      b.opcode = OP_ARM;
      b.addr   = memory_addr(b.size);
    end else if (pick < 75) begin
      b.opcode = opcode_e'($urandom_range(32'(OP_OBJ_READ), 32'(OP_OBJ_POST)));
      b.addr   = object_addr();
      if ($urandom_range(3) == 0) b.addr[2:0] = 3'($urandom);
      if ($urandom_range(3) == 0) b.size = SIZE_32;
    end else if (pick < 80) begin
      b.opcode = opcode_e'($urandom_range('h0f, 'h0c));
    end else if (pick < 85) begin
      b.opcode = random_amo();
      b.addr   = memory_addr(b.size) | addr_t'($urandom_range(7));
    end else if (pick < 90) begin
      b.opcode = ($urandom_range(1) == 1) ? random_amo() : OP_OBJ_WAIT;
      b.addr   = ($urandom_range(1) == 1) ? object_addr() : memory_addr(SIZE_64);
    end else begin
      b.opcode = random_amo();
    end
    return b;
  endfunction

  task automatic send_random(int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(99) < 12) begin
        // 64-bit CAS pair, sometimes broken
        core_req_t first;
        core_req_t second;
        first         = random_payload();
        first.opcode  = OP_CAS;
        first.size    = SIZE_64;
        first.source  = source_t'($urandom_range(3));
        first.addr    = memory_addr(SIZE_64);
        second        = first;
        second.opcode = OP_CAS_NEW;
        second.data   = {$urandom, $urandom};
        case ($urandom_range(
            9
        ))
          0: second = random_beat_for_mix();
          1: second.tag = second.tag + 1;
          2: second.addr = memory_addr(SIZE_64);
          3: second.addr[2:0] = 3'($urandom_range(7, 1));
          default: ;
        endcase
        send(first);
        send(second);
      end else begin
        send(random_beat_for_mix());
      end
    end
  endtask

  task automatic test_random();
    busy_auto = 1'b1;
    for (int round = 0; round < 6; round++) begin
      random_config();
      set_flow($urandom_range(50), $urandom_range(100, 20), $urandom_range(100, 20), $urandom_range(
               40, 5));
      sobj_ready_pct = $urandom_range(100, 20);
      init_busy_pct  = (round % 2 == 0) ? 0 : $urandom_range(10, 1);
      send_random(1500);
      settle();
    end
    busy_auto = 1'b0;
    release_all();
  endtask

  task automatic test_reset_traffic();
    random_config();
    cfg_next.quota = 8;
    cfg <= cfg_next;
    set_flow(10, 60, 60, 20);
    for (int round = 0; round < 8; round++) begin
      send_random(300);
      cycles($urandom_range(200, 20));
      apply_reset($urandom_range(3, 1));
    end
    settle();
    release_all();
  endtask

  // Software domains

  // Reset values of the domain registers: every source in domain 0 and every
  // cap the whole resource
  function automatic domain_cfg_t reset_domains();
    domain_cfg_t dc;
    dc.src_domain = '0;
    dc.dma_domain = '0;
    for (int d = 0; d < NumDomains; d++) begin
      dc.limit[d].tracker = trk_cap_t'(32);
      dc.limit[d].monitor = mon_cap_t'(NumMonitors);
      dc.limit[d].pool    = pool_cap_t'(64);
    end
    return dc;
  endfunction

  // Register writes land at a clock edge
  task automatic map_sources(int first, int count, int domain);
    domain_cfg_t dc;
    dc = dom_cfg;
    for (int s = first; s < first + count; s++) dc.src_domain[s] = domain_t'(domain);
    dom_cfg <= dc;
    @(posedge clk);
  endtask

  task automatic set_tracker_cap(int domain, int cap);
    domain_cfg_t dc;
    dc = dom_cfg;
    dc.limit[domain].tracker = trk_cap_t'(cap);
    dom_cfg <= dc;
    @(posedge clk);
  endtask

  task automatic free_entries(int domain, int count);
    @(negedge clk);
    repeat (count) free_requests.push_back(domain_t'(domain));
    while (free_requests.size() != 0) @(posedge clk);
    cycles(2);
  endtask

  task automatic expect_use(string what, int domain, int count);
    @(negedge clk);
    if (int'(trk_use[domain]) != count) begin
      fail($sformatf(
           "%s: domain %0d holds %0d tracker entries, expected %0d",
           what,
           domain,
           trk_use[domain],
           count
           ));
    end
  endtask

  task automatic expect_charges(string what, tally_t snap, int domain, int count);
    tally_t d;
    d = tally_diff(snap);
    if (d.trk_domain[domain] != count) begin
      fail($sformatf(
           "%s: %0d requests of domain %0d sent to the tracker, expected %0d",
           what,
           d.trk_domain[domain],
           domain,
           count
           ));
    end
  endtask

  function automatic core_req_t domain_amo(int source, int index);
    return make_beat(OP_AMO_ADD, SIZE_64, MemBase + addr_t'(8 * index), source_t'(source),
                     tag_t'(index));
  endfunction

  // Sends atomics round robin over a group of sources while no entry retires.
  // The tracker fills at NumTrackers entries and the rest wait at the port,
  // with no RETRY, until entries are freed.
  task automatic expect_stall_when_full(string what, int first_source, int sources, int count);
    tally_t snap;
    snap = tally;
    for (int i = 0; i < count; i++) send(domain_amo(first_source + i % sources, i));
    while (tally.trk - snap.trk <= NumTrackers) @(posedge clk);
    cycles(20);
    @(negedge clk);
    if (!trk_valid || trk_ready) fail($sformatf("%s: no request waits at the full tracker", what));
    if (tally.trk - snap.trk != NumTrackers + 1 || tally.retry != snap.retry || rsp_valid) begin
      fail($sformatf(
           "%s: %0d sent to the tracker and %0d RETRY at the full tracker",
           what,
           tally.trk - snap.trk,
           tally.retry - snap.retry
           ));
    end
    if (int'(trk_use[0]) + int'(trk_use[1]) + int'(trk_use[2]) + int'(trk_use[3]) != NumTrackers)
    begin
      fail($sformatf("%s: %p tracker entries held by the domains at the full tracker", what, trk_use
           ));
    end
    release_all();
    expect_outcomes(what, snap, count, 0);
    release_all();
  endtask

  // Caps at their edge, with requests of one domain back to back
  task automatic test_domain_cap();
    tally_t    snap;
    core_req_t first;
    core_req_t second;
    set_windows(MemBase, MemMask, ObjBase, 32);
    set_flow(0, 100, 100, 0);
    map_sources(0, 4, 1);
    map_sources(4, 4, 2);
    map_sources(8, 8, 3);
    set_tracker_cap(1, 3);
    set_tracker_cap(2, 0);

    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 6; i++) send(domain_amo(i % 4, i));
    expect_outcomes("cap 3, six back to back", snap, 3, 3);
    expect_charges("cap 3", snap, 1, 3);
    if (!accepted_back_to_back(6)) fail("requests at the cap stalled the channel");
    expect_use("cap 3", 1, 3);

    // Cap 0 takes nothing, and other domains and objects are not limited
    first  = make_beat(OP_CAS, SIZE_64, MemBase + 40'h200, 5'd6, 6'd9);
    second = make_beat(OP_CAS_NEW, SIZE_64, MemBase + 40'h200, 5'd6, 6'd9);
    snap   = tally;
    accept_log.delete();
    send(domain_amo(4, 1));
    send(make_beat(OP_ARM, SIZE_64, MemBase + 40'h100, 5'd5, 6'd2));
    send(first);
    send(second);
    send(make_beat(OP_OBJ_POST, SIZE_64, ObjBase + 40'h8, 5'd1, 6'd3));
    send(make_beat(OP_OBJ_TAKE, SIZE_64, ObjBase + 40'h10, 5'd4, 6'd4));
    send(domain_amo(20, 5));
    send(domain_amo(2, 6));
    expect_outcomes("cap 0 beside other domains", snap, 1, 4, no_codes, 2);
    expect_charges("cap 0", snap, 0, 1);
    if (!accepted_back_to_back(8)) fail("requests at a cap stalled the channel");
    expect_use("cap 0", 2, 0);
    expect_use("objects at the cap", 1, 3);

    // One entry back gives room for exactly one more
    free_entries(1, 1);
    expect_use("after a free", 1, 2);
    snap = tally;
    send(domain_amo(3, 7));
    send(domain_amo(0, 8));
    expect_outcomes("one free, two back to back", snap, 1, 1);
    release_all();
    for (int d = 0; d < NumDomains; d++) expect_use("after the drain", d, 0);

    // Cap 31 is still a cap, and the per-source quota applies beside it
    set_windows(MemBase, MemMask, ObjBase, 4);
    set_tracker_cap(3, 31);
    snap = tally;
    accept_log.delete();
    for (int i = 0; i < 33; i++) send(domain_amo(8 + i % 8, i));
    expect_outcomes("cap 31, quota 4 over eight sources", snap, 31, 2);
    if (!accepted_back_to_back(33)) fail("requests at cap 31 stalled the channel");
    expect_use("cap 31", 3, 31);
    release_all();

    // Caps of 32 and above are no cap, so a full tracker stalls the channel
    set_windows(MemBase, MemMask, ObjBase, 8);
    set_tracker_cap(3, 32);
    expect_stall_when_full("cap 32", 8, 8, 36);
    set_tracker_cap(3, 33);
    expect_stall_when_full("cap 33", 8, 8, 36);
    set_tracker_cap(3, 63);
    expect_stall_when_full("cap 63", 8, 8, 36);
  endtask

  // A cap lowered below use takes nothing back
  task automatic test_domain_lower();
    tally_t snap;
    set_windows(MemBase, MemMask, ObjBase, 32);
    set_flow(0, 100, 100, 0);
    map_sources(0, 4, 2);
    set_tracker_cap(2, 6);

    snap = tally;
    for (int i = 0; i < 6; i++) send(domain_amo(i % 4, i));
    expect_outcomes("six under cap 6", snap, 6, 0);
    set_tracker_cap(2, 2);
    snap = tally;
    send(domain_amo(1, 6));
    expect_outcomes("cap lowered to 2 with 6 held", snap, 0, 1);
    expect_use("cap lowered", 2, 6);

    free_entries(2, 3);
    snap = tally;
    send(domain_amo(2, 7));
    expect_outcomes("3 held, cap 2", snap, 0, 1);
    free_entries(2, 1);
    snap = tally;
    send(domain_amo(3, 8));
    expect_outcomes("2 held, cap 2", snap, 0, 1);
    free_entries(2, 1);
    snap = tally;
    send(domain_amo(0, 9));
    send(domain_amo(1, 10));
    send(domain_amo(2, 11));
    expect_outcomes("1 held, cap 2", snap, 1, 2);
    expect_use("back at the cap", 2, 2);

    // Raised to no cap, the domain takes entries again
    set_tracker_cap(2, 40);
    snap = tally;
    repeat (3) send(domain_amo(3, 12));
    expect_outcomes("no cap", snap, 3, 0);
    expect_use("no cap", 2, 5);
    release_all();

    // A request that waits for the tracker was checked in its decode cycle, so
    // a cap lowered during the wait does not turn it away
    set_tracker_cap(2, 4);
    close_tracker();
    snap = tally;
    send(domain_amo(0, 13));
    while (!trk_valid) @(posedge clk);
    set_tracker_cap(2, 0);
    cycles(4);
    @(negedge clk);
    trk_open = 1'b1;
    send(domain_amo(1, 14));
    expect_outcomes("cap lowered under a waiting request", snap, 1, 1);
    expect_use("cap lowered under a waiting request", 2, 1);
    trk_auto = 1'b1;
    release_all();
  endtask

  // A remap changes only later requests, and charges return to the domain
  // they were taken from
  task automatic test_domain_remap();
    tally_t snap;
    set_windows(MemBase, MemMask, ObjBase, 32);
    set_flow(0, 100, 100, 0);
    map_sources(4, 1, 1);
    set_tracker_cap(1, 8);
    set_tracker_cap(2, 8);

    snap = tally;
    repeat (3) send(domain_amo(4, 1));
    expect_outcomes("three in domain 1", snap, 3, 0);
    expect_charges("three in domain 1", snap, 1, 3);
    map_sources(4, 1, 2);
    snap = tally;
    repeat (2) send(domain_amo(4, 2));
    expect_outcomes("two after the remap", snap, 2, 0);
    expect_charges("two after the remap", snap, 2, 2);
    expect_use("old domain", 1, 3);
    expect_use("new domain", 2, 2);

    free_entries(1, 3);
    expect_use("old domain freed", 1, 0);
    expect_use("new domain kept", 2, 2);

    // Remapped while the request waits for the tracker
    close_tracker();
    snap = tally;
    send(domain_amo(4, 3));
    while (!trk_valid) @(posedge clk);
    map_sources(4, 1, 3);
    cycles(4);
    @(negedge clk);
    trk_open = 1'b1;
    expect_outcomes("remap under a waiting request", snap, 1, 0);
    expect_charges("remap under a waiting request", snap, 2, 1);
    expect_use("remap under a waiting request", 2, 3);
    expect_use("remap under a waiting request", 3, 0);
    trk_auto = 1'b1;

    // Remapped while an object request waits for the engine
    close_sobj();
    snap = tally;
    send(make_beat(OP_OBJ_POST, SIZE_64, ObjBase + 40'h18, 5'd4, 6'd4));
    while (!sobj_valid) @(posedge clk);
    map_sources(4, 1, 0);
    cycles(4);
    @(negedge clk);
    sobj_open = 1'b1;
    expect_outcomes("remap under a waiting object request", snap, 0, 0, no_codes, 1);
    sobj_auto = 1'b1;

    // Entries of domain 2 freed while source 4 sends for domain 0
    snap = tally;
    fork
      repeat (6) send(domain_amo(4, 5));
      free_entries(2, 3);
    join
    expect_outcomes("frees beside new charges", snap, 6, 0);
    expect_use("domain 2 freed", 2, 0);
    expect_use("domain 0 charged", 0, 6);
    release_all();
    for (int d = 0; d < NumDomains; d++) expect_use("after the drain", d, 0);
  endtask

  // Reset values: a full tracker stalls the channel as it did without domains
  task automatic test_domain_reset_caps();
    set_windows(MemBase, MemMask, ObjBase, 4);
    set_flow(0, 100, 100, 0);
    if (dom_cfg != reset_domains()) fail("domain registers not at their reset values");
    expect_stall_when_full("reset caps, sixteen sources at quota 4", 0, 16, 40);
    for (int d = 0; d < NumDomains; d++) expect_use("after the drain", d, 0);
  endtask

  // Random maps and caps, rewritten while traffic runs
  function automatic trk_cap_t random_cap();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) return trk_cap_t'($urandom_range(6));
    if (pick < 80) return trk_cap_t'($urandom_range(31, 7));
    if (pick < 90) return trk_cap_t'(32);
    return trk_cap_t'($urandom_range(63, 33));
  endfunction

  task automatic random_domains();
    domain_cfg_t dc;
    dc = dom_cfg;
    for (int s = 0; s < NumSources; s++) dc.src_domain[s] = domain_t'($urandom);
    for (int d = 0; d < NumDomains; d++) dc.limit[d].tracker = random_cap();
    dom_cfg <= dc;
    @(posedge clk);
  endtask

  task automatic test_domain_random();
    busy_auto = 1'b1;
    for (int round = 0; round < 6; round++) begin
      random_config();
      random_domains();
      set_flow($urandom_range(40), $urandom_range(100, 30), $urandom_range(100, 30), $urandom_range(
               40, 5));
      sobj_ready_pct = $urandom_range(100, 30);
      init_busy_pct  = (round % 2 == 0) ? 0 : $urandom_range(5, 1);
      for (int step = 0; step < 20; step++) begin
        send_random(60);
        cycles($urandom_range(80, 5));
        case ($urandom_range(
            3
        ))
          0: map_sources($urandom_range(NumSources - 1), 1, $urandom_range(NumDomains - 1));
          1: set_tracker_cap($urandom_range(NumDomains - 1), int'(random_cap()));
          2: random_domains();
          default: ;
        endcase
      end
      settle();
    end
    busy_auto = 1'b0;
    release_all();
  endtask

  task automatic finish_test();
    settle();
    release_all();
    // A first CAS beat still held at the end is the only thing left in the model
    if (ref_hold_valid) begin
      if (idle) fail("model holds a CAS beat, the design is idle");
    end else if (!idle) begin
      fail("design not idle at the end");
    end
    if (beat_log.size() != 0) begin
      expect_t e;
      e = ref_next(cfg, count_now, init_busy, dom_cfg, use_now);
      if (e.outcome != OUT_NONE || beat_log.size() != 0) begin
        fail($sformatf("beats without an outcome, next %s", outcome_name(e)));
      end
    end
    $display("outcomes: %0d tracker, %0d object, %0d retry, %0d error", tally.trk, tally.sobj,
             tally.retry, tally.err.sum());
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    if (NumObjects != BuiltObjects) fail($sformatf("package builds %0d objects", NumObjects));

    error_count        = 0;
    cycle              = 0;
    trk_auto           = 1'b1;
    rsp_auto           = 1'b1;
    sobj_auto          = 1'b1;
    busy_auto          = 1'b0;
    busy_level         = 1'b0;
    init_busy_pct      = 0;
    sobj_open          = 1'b1;
    arm_release_valid  = 1'b0;
    arm_release_source = '0;
    tally.sobj         = 0;
    rst_n              = 1'b0;
    core_req_valid     = 1'b0;
    core_req           = random_payload();
    trk_ready          = 1'b0;
    rsp_ready          = 1'b0;
    trk_open           = 1'b1;
    rsp_open           = 1'b1;
    release_valid      = 1'b0;
    release_source     = '0;
    tally.trk          = 0;
    tally.retry        = 0;
    trk_free_valid     = 1'b0;
    trk_free_domain    = '0;
    dom_cfg            = reset_domains();
    foreach (tally.err[i]) tally.err[i] = 0;
    foreach (tally.trk_domain[i]) tally.trk_domain[i] = 0;
    drain_releases = 1'b0;
    cfg_next.tick_div = 16'd64;
    set_windows(MemBase, MemMask, ObjBase, 4);
    set_flow(0, 100, 100, 50);
    cycles(5);
    cfg_prev = cfg;
    dom_prev = dom_cfg;
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "decode": test_decode();
      "cas": test_cas();
      "quota": test_quota();
      "objects": test_objects();
      "arms": test_arms();
      "backpressure": test_backpressure();
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      "domain_cap": test_domain_cap();
      "domain_lower": test_domain_lower();
      "domain_remap": test_domain_remap();
      "domain_reset_caps": test_domain_reset_caps();
      "domain_random": test_domain_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
