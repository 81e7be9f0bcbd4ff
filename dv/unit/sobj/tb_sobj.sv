// Unit testbench of asu_sobj

module tb_sobj;
  import asu_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned MaxReportedErrors = 20;
  localparam int unsigned PoolSize = 64;
  localparam int unsigned ParkerLimit = 56;
  localparam int KeySpace = 1 << (SourceWidth + TagWidth);
  localparam addr_t ObjBase = 40'h5a_1234_5800;

  // Record word as the specification lays it out: data bits 115:0 with the
  // domain in 115:114, check bits 123:116 and unused bits 127:124
  localparam int unsigned CodeBits = 124;
  localparam int unsigned DomainLsb = 114;
  localparam ecc_inject_t ResetInject = '{1'b1, 7'd116, 1'b1, 7'd117};

`ifdef ASU_REDUCED
  localparam int unsigned BuiltObjects = 64;
`else
  localparam int unsigned BuiltObjects = 256;
`endif

  typedef enum int {
    PORT_CORE,
    PORT_DBL,
    PORT_CMD
  } port_e;

  // One operation as a test asks for it
  typedef struct {
    port_e          port;
    sobj_core_req_t core;
    sobj_dbl_req_t  dbl;
    obj_cmd_t       cmd;
  } op_t;

  // Reference model of one object and one parked waiter
  typedef struct {
    obj_mode_e mode;
    bit        generation;
    count_t    count;
    count_t    limit;
    count_t    threshold;
    bit        uncorrectable;
    bit        held;
    int        head;
    domain_t   domain;
    bit        single;
    domain_t   stored_domain;
  } model_obj_t;

  // Link table entries enabled
  typedef logic [NumCombined-1:0] combined_t;

  // Pool entries held by each domain
  typedef pool_cap_t [NumDomains-1:0] pool_use_t;

  // Kept completer of a combined barrier
  typedef struct {
    bit      valid;
    source_t source;
    tag_t    tag;
  } kept_t;

  typedef struct {
    source_t source;
    tag_t    tag;
    opcode_e op;
    count_t  amount;
    bit      generation;
    domain_t domain;
  } waiter_t;

  // A race between ports allows a second value of the data
  typedef struct {
    status_e status;
    data_t   data;
    data_t   data_alt;
    int      obj;
    longint  since;
  } expect_rsp_t;

  typedef struct {
    source_t source;
    tag_t    tag;
    status_e status;
    data_t   data;
    longint  since;
    domain_t domain;
  } expect_wake_t;

  typedef struct {
    bit     fail;
    data_t  data;
    int     obj;
    longint since;
  } expect_dbl_t;

  // A scrub's state is not checked, because the register block ignores it
  typedef struct {
    obj_state_t state;
    bit         moved;
    int         obj;
    longint     since;
    bit         scrub;
  } expect_cmd_t;

  typedef struct {
    err_code_e code;
    source_t   source;
    tag_t      tag;
    addr_t     addr;
    longint    since;
  } expect_err_t;

  // DUT ports
  logic           clk;
  logic           rst_n;
  csr_cfg_t       cfg;
  logic           core_valid;
  logic           core_ready;
  sobj_core_req_t core_req;
  logic           dbl_valid;
  logic           dbl_ready;
  sobj_dbl_req_t  dbl_req;
  logic           dbl_rsp_valid;
  sobj_dbl_rsp_t  dbl_rsp;
  logic           cmd_valid;
  logic           cmd_ready;
  obj_cmd_t       cmd;
  logic           cmd_done;
  obj_state_t     cmd_state;
  combined_t      combined;
  logic           link_valid;
  logic           link_ready;
  link_op_t       link_op;
  logic           link_event_valid;
  link_event_t    link_event;
  logic           rsp_valid;
  logic           rsp_ready;
  core_rsp_t      rsp;
  logic           wake_valid;
  logic           wake_ready;
  core_rsp_t      wake;
  logic           inject_arm;
  ecc_inject_t    inject;
  logic           inject_done;
  logic           corrected_valid;
  obj_idx_t       corrected_obj;
  logic           thresh_valid;
  obj_idx_t       thresh_obj;
  domain_t        thresh_domain;
  logic           cmd_moved;
  logic           init_busy;
  logic           err_valid;
  err_event_t     err;
  logic           idle;
  domain_cfg_t    dom_cfg;
  logic           dom_err_valid;
  domain_t        dom_err_domain;
  pool_use_t      pool_use;

  asu_sobj dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .core_valid_i        (core_valid),
      .core_ready_o        (core_ready),
      .core_req_i          (core_req),
      .dbl_valid_i         (dbl_valid),
      .dbl_ready_o         (dbl_ready),
      .dbl_req_i           (dbl_req),
      .dbl_rsp_valid_o     (dbl_rsp_valid),
      .dbl_rsp_o           (dbl_rsp),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .cmd_done_o          (cmd_done),
      .cmd_state_o         (cmd_state),
      .combined_i          (combined),
      .link_valid_i        (link_valid),
      .link_ready_o        (link_ready),
      .link_op_i           (link_op),
      .link_event_valid_o  (link_event_valid),
      .link_event_o        (link_event),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready),
      .rsp_o               (rsp),
      .wake_valid_o        (wake_valid),
      .wake_ready_i        (wake_ready),
      .wake_o              (wake),
      .inject_arm_i        (inject_arm),
      .inject_i            (inject),
      .inject_done_o       (inject_done),
      .corrected_valid_o   (corrected_valid),
      .corrected_obj_o     (corrected_obj),
      .thresh_valid_o      (thresh_valid),
      .thresh_obj_o        (thresh_obj),
      .thresh_domain_o     (thresh_domain),
      .cmd_moved_o         (cmd_moved),
      .init_busy_o         (init_busy),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .idle_o              (idle),
      .dom_cfg_i           (dom_cfg),
      .pool_use_o          (pool_use),
      .dom_err_valid_o     (dom_err_valid),
      .dom_err_domain_o    (dom_err_domain)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  string        test_name;
  int unsigned  seed;
  int           error_count;
  longint       cycle;

  // Stimulus knobs
  int unsigned  rsp_ready_pct;
  int unsigned  wake_ready_pct;
  int unsigned  core_gap_pct;
  int unsigned  dbl_gap_pct;
  int unsigned  cmd_gap_pct;
  bit           random_core;
  bit           random_dbl;
  bit           random_cmd;
  bit           random_rings;
  bit           random_scrubs;
  int unsigned  random_objects;
  int unsigned  cmd_pct;

  // Directed stimulus
  op_t          core_q            [           $];
  op_t          dbl_q             [           $];
  op_t          cmd_q             [           $];
  link_op_t     link_q            [           $];

  // Reference model
  model_obj_t   m_obj             [BuiltObjects];
  waiter_t      m_list            [BuiltObjects] [$];
  logic         inject_armed;
  ecc_inject_t  inject_fields;
  int           race_obj;
  count_t       race_delta;
  bit           race_dbl_done;
  bit           inject_due;
  int           pass_error_obj;
  int           pass_error_flips;
  kept_t        m_kept            [ NumCombined];

  // Expected outputs
  expect_rsp_t  exp_rsp           [int];
  expect_wake_t exp_wake          [BuiltObjects] [$];
  expect_wake_t exp_flush         [BuiltObjects] [$];
  int           wake_owner        [int];
  expect_dbl_t  exp_dbl           [           $];
  expect_cmd_t  exp_cmd           [           $];
  domain_t      exp_thresh        [BuiltObjects] [$];
  domain_t      exp_dom_err       [           $];
  expect_err_t  exp_err           [           $];
  link_event_t  exp_event         [           $];
  int           exp_inject_done;
  int           exp_corrected     [BuiltObjects];

  // Claims. An object takes operations from one port at a time until the
  // engine has surely done them, because the order between ports is free.
  int           claim_port        [BuiltObjects];
  int           claim_count       [BuiltObjects];
  int           core_open         [BuiltObjects] [$];
  int           dbl_open          [           $];
  int           cmd_open          [           $];
  int           parkers;
  int           domain_parkers    [  NumDomains];
  bit           random_domains;
  int           foreign_pct;
  domain_t      parker_key        [int];
  bit           key_used          [int];

  // Results
  int           tally_rsp;
  int           tally_wake;
  int           tally_dbl;
  int           tally_cmd;
  int           tally_thresh;
  int           tally_err;
  int           tally_event;
  int           tally_dom_err;
  int           tally_corrected;
  int           races_reversed;
  int           tally_status      [           8];
  core_rsp_t    seen_wake         [           $];
  obj_state_t   last_cmd_state;
  longint       seen_wake_cycle   [           $];
  longint       present_cycle     [int];
  int           worst_rsp_latency;

  // Reports

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= MaxReportedErrors) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Encodings

  function automatic int key_of(source_t source, tag_t tag);
    return (int'(source) << TagWidth) | int'(tag);
  endfunction

  function automatic addr_t obj_addr(int obj);
    return {ObjBase[AddrWidth-1:ObjWindowOffsetWidth], obj_window_idx_t'(obj), 3'b000};
  endfunction

  // Rings

  function automatic bit is_ring(int obj);
    return m_obj[obj].mode == MODE_RING;
  endfunction

  function automatic int ring_tail(int obj);
    return (m_obj[obj].head + int'(m_obj[obj].count)) % int'(m_obj[obj].limit);
  endfunction

  // Count in data[31:0] and a slot index in data[63:48]
  function automatic data_t slot_data(int slot, count_t count);
    data_t d;
    d        = data_t'(count);
    d[63:48] = 16'(slot);
    return d;
  endfunction

  // Takes n slots from the head of a ring and returns the first
  function automatic int ring_take(int obj, count_t n);
    int first;
    first           = m_obj[obj].head;
    m_obj[obj].head = int'((longint'(first) + longint'(n)) % longint'(m_obj[obj].limit));
    return first;
  endfunction

  function automatic data_t read_data(int obj);
    data_t d;
    d        = '0;
    d[31:0]  = m_obj[obj].count;
    d[32]    = m_obj[obj].generation;
    d[34:33] = m_obj[obj].mode[1:0];
    d[35]    = m_list[obj].size() != 0;
    d[36]    = m_obj[obj].held;
    d[37]    = m_obj[obj].mode[2];
    if (is_ring(obj)) d[63:48] = 16'(m_obj[obj].head);
    return d;
  endfunction

  function automatic obj_state_t state_of(int obj);
    obj_state_t s;
    s.domain     = m_obj[obj].domain;
    s.held       = m_obj[obj].held;
    s.mode       = m_obj[obj].mode;
    s.generation = m_obj[obj].generation;
    s.waiters    = m_list[obj].size() != 0;
    s.count      = m_obj[obj].count;
    s.limit      = m_obj[obj].limit;
    s.threshold  = m_obj[obj].threshold;
    s.head       = is_ring(obj) ? ring_idx_t'(m_obj[obj].head) : '0;
    s.tail       = is_ring(obj) ? ring_idx_t'(ring_tail(obj)) : '0;
    return s;
  endfunction

  // An entry is free again once its wake is offered at the wake port, where
  // it waits in the output register and no longer in the pool. This gives
  // the domain of that entry, or -1.
  function automatic int offered_domain();
    int key;
    int obj;
    if (!wake_valid) return -1;
    key = key_of(wake.source, wake.tag);
    if (!wake_owner.exists(key)) return -1;
    obj = wake_owner[key];
    foreach (exp_flush[obj][i]) begin
      if (exp_flush[obj][i].source == wake.source && exp_flush[obj][i].tag == wake.tag)
        return int'(exp_flush[obj][i].domain);
    end
    foreach (exp_wake[obj][i]) begin
      if (exp_wake[obj][i].source == wake.source && exp_wake[obj][i].tag == wake.tag)
        return int'(exp_wake[obj][i].domain);
    end
    return -1;
  endfunction

  function automatic int pool_used();
    int used;
    used = 0;
    for (int i = 0; i < BuiltObjects; i++) begin
      used += m_list[i].size() + exp_wake[i].size() + exp_flush[i].size();
    end
    return used - int'(offered_domain() >= 0);
  endfunction

  // Entries a domain holds: parked, and released or flushed with the wake
  // still to come
  function automatic int pool_used_by(domain_t domain);
    int used;
    used = 0;
    for (int i = 0; i < BuiltObjects; i++) begin
      foreach (m_list[i][j]) used += int'(m_list[i][j].domain == domain);
      foreach (exp_wake[i][j]) used += int'(exp_wake[i][j].domain == domain);
      foreach (exp_flush[i][j]) used += int'(exp_flush[i][j].domain == domain);
    end
    return used - int'(offered_domain() == int'(domain));
  endfunction

  // A cap above the pool size acts as the size
  function automatic int pool_cap(domain_t domain);
    int cap;
    cap = int'(dom_cfg.limit[domain].pool);
    return (cap > int'(PoolSize)) ? int'(PoolSize) : cap;
  endfunction

  // A park needs a free entry and room under the domain's cap
  function automatic bit pool_refuses(domain_t domain);
    return pool_used() >= int'(PoolSize) || pool_used_by(domain) >= pool_cap(domain);
  endfunction

  // Model outputs

  function automatic void expect_rsp(source_t source, tag_t tag, status_e status, data_t data,
                                     int obj);
    int key;
    key = key_of(source, tag);
    if (exp_rsp.exists(key))
      fail($sformatf("two open responses for source %0d tag %0d", source, tag));
    exp_rsp[key] = '{status, data, data, obj, cycle};
  endfunction

  // OK wakes of one object leave in list order, the ERROR wakes of a flush
  // in any order
  function automatic void expect_wake(int obj, waiter_t w, status_e status, data_t data);
    if (status == ST_ERROR)
      exp_flush[obj].push_back('{w.source, w.tag, status, data, cycle, w.domain});
    else exp_wake[obj].push_back('{w.source, w.tag, status, data, cycle, w.domain});
    wake_owner[key_of(w.source, w.tag)] = obj;
  endfunction

  function automatic void expect_error(err_code_e code, source_t source, tag_t tag, int obj);
    exp_err.push_back('{code, source, tag, obj_addr(obj), cycle});
  endfunction

  // A domain error is counted for the domain that made the operation
  function automatic void expect_domain_error(domain_t domain);
    exp_dom_err.push_back(domain);
  endfunction

  // A count that crosses the threshold upward sets the object's pending bit
  function automatic void count_up(int obj, count_t old_count, logic [32:0] new_count);
    count_t threshold;
    threshold = m_obj[obj].threshold;
    if (threshold != 0 && old_count < threshold && new_count >= 33'(threshold)) begin
      exp_thresh[obj].push_back(m_obj[obj].domain);
    end
  endfunction

  function automatic void wake_all(int obj, status_e status);
    while (m_list[obj].size() != 0) begin
      waiter_t w;
      data_t   data;
      w    = m_list[obj].pop_front();
      data = (status == ST_OK && w.op == OP_OBJ_ARRIVE) ? data_t'(w.generation) : '0;
      expect_wake(obj, w, status, data);
    end
  endfunction

  // Takes at the head of the list go while the count covers them. The post
  // grants the head in its own pass, and a pass that meets a bad record
  // grants no more.
  function automatic void pop_takes(int obj);
    while (m_list[obj].size() != 0 && m_list[obj][0].amount <= m_obj[obj].count) begin
      waiter_t w;
      w = m_list[obj].pop_front();
      m_obj[obj].count -= w.amount;
      expect_wake(obj, w, ST_OK, is_ring(obj) ? slot_data(ring_take(obj, w.amount), '0) : '0);
      if (pass_error_obj == obj && pass_error_flips == 2) break;
    end
  endfunction

  // A post to a credit object or a ring is followed by a pass when two or
  // more waiters are parked and the count plus the amount covers the head,
  // even when the post fails past the limit. With an injection due on the
  // post's write, that pass meets the flipped record.
  function automatic void post_pass(int obj, logic [32:0] sum);
    if (inject_due && code_flips(inject_fields) != 0 && m_list[obj].size() >= 2 &&
        sum >= 33'(m_list[obj][0].amount)) begin
      pass_error_obj   = obj;
      pass_error_flips = code_flips(inject_fields);
    end
  endfunction

  // A pass corrects a single error and goes on. On an uncorrectable record
  // it logs the error with source and tag 0 and flushes the waiters it has
  // not granted.
  function automatic void run_error_pass(int obj);
    if (pass_error_obj != obj) return;
    pass_error_obj = -1;
    meet_single(obj);
    if (m_obj[obj].uncorrectable) begin
      expect_error(ERR_ECC, '0, '0, obj);
      turn_off(obj);
    end
  endfunction

  function automatic model_obj_t off_object(domain_t domain);
    model_obj_t o;
    o        = '{MODE_OFF, 1'b0, '0, '0, '0, 1'b0, 1'b0, 0, '0, 1'b0, '0};
    o.domain = domain;
    return o;
  endfunction

  // The record is written off and keeps its domain bits as stored
  function automatic void turn_off(int obj);
    m_obj[obj] = off_object(m_obj[obj].stored_domain);
    wake_all(obj, ST_ERROR);
    answer_kept(obj, ST_ERROR, '0);
    abort_trigger(obj);
  endfunction

  // Combined barriers. A record that is held stays combined after its entry
  // is disabled, until a release, an abort, a rewrite or an uncorrectable error.
  function automatic bit combined_barrier(int obj);
    if (m_obj[obj].mode != MODE_BARRIER) return 1'b0;
    return m_obj[obj].held || (obj < int'(NumCombined) && combined[obj]);
  endfunction

  function automatic void expect_event(link_event_e kind, int obj, bit generation);
    exp_event.push_back('{kind, combined_idx_t'(obj), generation});
  endfunction

  // The kept completer is answered once, through the response queue
  function automatic void answer_kept(int obj, status_e status, data_t data);
    if (obj >= int'(NumCombined) || !m_kept[obj].valid) return;
    expect_rsp(m_kept[obj].source, m_kept[obj].tag, status, data, obj);
    m_kept[obj].valid = 1'b0;
  endfunction

  function automatic bit kept_at(int obj);
    return obj < int'(NumCombined) && m_kept[obj].valid;
  endfunction

  // An uncorrectable error or a rewrite of an object that can be combined reports
  // the abort trigger, which the link ignores while the entry is disabled
  function automatic void abort_trigger(int obj);
    if (obj < int'(NumCombined)) expect_event(LINK_EVENT_ABORT, obj, 1'b0);
  endfunction

  // An arrival on a combined barrier counts up to the limit, where the list
  // is held and the local completion reported. While held, only doorbells
  // count, for the next generation, up to the limit.
  function automatic bit combined_arrive(int obj, bit from_core, source_t source, tag_t tag,
                                         output bit refused);
    model_obj_t        o;
    logic       [32:0] sum;
    o       = m_obj[obj];
    sum     = 33'(o.count) + 33'd1;
    refused = 1'b0;
    if (o.held) begin
      if (from_core || sum > 33'(o.limit)) begin
        refused = 1'b1;
      end else begin
        count_up(obj, o.count, sum);
        m_obj[obj].count = sum[31:0];
      end
      return 1'b1;
    end
    if (sum >= 33'(o.limit)) begin
      count_up(obj, o.count, sum);
      m_obj[obj].count = 0;
      m_obj[obj].held  = 1'b1;
      expect_event(LINK_EVENT_COMPLETE, obj, o.generation);
      if (from_core) m_kept[obj] = '{1'b1, source, tag};
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Link operations, applied when the engine accepts them
  function automatic void model_link(link_op_t op);
    int         obj;
    model_obj_t o;
    obj = int'(op.barrier);
    meet_single(obj);
    o = m_obj[obj];
    if (o.uncorrectable) begin
      expect_error(ERR_ECC, '0, '0, obj);
      turn_off(obj);
    end else if (op.kind == LINK_OP_RELEASE) begin
      if (o.mode == MODE_BARRIER && o.held && o.generation == op.generation) begin
        wake_all(obj, ST_OK);
        answer_kept(obj, ST_OK, data_t'(o.generation));
        m_obj[obj].generation = !o.generation;
        if (o.count == o.limit) begin
          m_obj[obj].count = 0;
          expect_event(LINK_EVENT_COMPLETE, obj, !o.generation);
        end else begin
          m_obj[obj].held = 1'b0;
        end
      end else begin
        exp_err.push_back('{ERR_LINK, '0, tag_t'(DROP_NO_EFFECT), obj_addr(obj), cycle});
      end
    end else begin
      wake_all(obj, ST_ERROR);
      answer_kept(obj, ST_ERROR, '0);
      m_obj[obj] = off_object(m_obj[obj].domain);
    end
    land_injection(obj);
  endfunction

  function automatic void park(int obj, sobj_core_req_t req);
    m_list[obj].push_back('{req.source, req.tag, req.op, req.amount, m_obj[obj].generation,
                          req.domain});
  endfunction

  // Every operation writes its record back, so an armed injection lands on
  // the object of the next operation of any kind
  function automatic void model_core(sobj_core_req_t req);
    int key;
    apply_core(req);
    land_injection(int'(req.obj));
    run_error_pass(int'(req.obj));

    // In a race with a doorbell post the engine may take either one first.
    // Only a READ or a POST without waiters meets it, whose order shows in
    // the data alone.
    key = key_of(req.source, req.tag);
    if (race_obj == int'(req.obj) && exp_rsp.exists(key)) begin
      exp_rsp[key].data_alt = race_dbl_done ? exp_rsp[key].data - data_t'(race_delta) :
          exp_rsp[key].data + data_t'(race_delta);
    end
  endfunction

  function automatic void model_dbl(sobj_dbl_req_t req);
    apply_dbl(req);
    land_injection(int'(req.obj));
    run_error_pass(int'(req.obj));
    if (race_obj == int'(req.obj)) race_dbl_done = 1'b1;
  endfunction

  function automatic void model_cmd(obj_cmd_t c);
    apply_cmd(c);
    land_injection(int'(c.obj));
  endfunction

  // Core operation, applied when the engine accepts it
  function automatic void apply_core(sobj_core_req_t req);
    int                obj;
    model_obj_t        o;
    logic       [32:0] sum;
    bit                queued;
    bit                pool_full;
    obj = int'(req.obj);
    meet_single(obj);
    o         = m_obj[obj];
    queued    = m_list[obj].size() != 0;
    pool_full = pool_refuses(req.domain);

    if (o.uncorrectable) begin
      expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
      expect_error(ERR_ECC, req.source, req.tag, obj);
      turn_off(obj);
      return;
    end
    if (req.domain != o.domain) begin
      expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
      expect_domain_error(req.domain);
      return;
    end
    if (o.mode == MODE_OFF) begin
      expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
      expect_error(ERR_OBJ_OFF, req.source, req.tag, obj);
      return;
    end
    if (req.op == OP_OBJ_READ) begin
      expect_rsp(req.source, req.tag, ST_OK, read_data(obj), obj);
      return;
    end

    case (o.mode)
      MODE_RING: apply_ring_core(req, queued, pool_full);
      MODE_CREDIT: begin
        case (req.op)
          OP_OBJ_POST: begin
            sum = 33'(o.count) + 33'(req.amount);
            post_pass(obj, sum);
            if (sum > 33'(o.limit)) begin
              expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
              expect_error(ERR_OBJ_LIMIT, req.source, req.tag, obj);
            end else begin
              expect_rsp(req.source, req.tag, ST_OK, data_t'(o.count), obj);
              count_up(obj, o.count, sum);
              m_obj[obj].count = sum[31:0];
              pop_takes(obj);
            end
          end
          OP_OBJ_TRY_TAKE: begin
            if (queued || o.count < req.amount) begin
              expect_rsp(req.source, req.tag, ST_FAIL, data_t'(o.count), obj);
            end else begin
              expect_rsp(req.source, req.tag, ST_OK, data_t'(o.count), obj);
              m_obj[obj].count = o.count - req.amount;
            end
          end
          OP_OBJ_TAKE: begin
            if (req.amount == 0 || req.amount > o.limit) begin
              expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
              expect_error(ERR_OBJ_AMOUNT, req.source, req.tag, obj);
            end else if (!queued && o.count >= req.amount) begin
              expect_rsp(req.source, req.tag, ST_OK, data_t'(o.count), obj);
              m_obj[obj].count = o.count - req.amount;
            end else if (pool_full) begin
              expect_rsp(req.source, req.tag, ST_RETRY, '0, obj);
            end else begin
              park(obj, req);
            end
          end
          default: begin
            expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
            expect_error(ERR_OBJ_MODE, req.source, req.tag, obj);
          end
        endcase
      end
      MODE_FLAG: begin
        case (req.op)
          OP_OBJ_SET: begin
            expect_rsp(req.source, req.tag, ST_OK, data_t'(o.count), obj);
            count_up(obj, o.count, 33'd1);
            m_obj[obj].count = 1;
            wake_all(obj, ST_OK);
          end
          OP_OBJ_CLEAR: begin
            expect_rsp(req.source, req.tag, ST_OK, data_t'(o.count), obj);
            m_obj[obj].count = 0;
          end
          OP_OBJ_WAIT: begin
            if (o.count != 0) expect_rsp(req.source, req.tag, ST_OK, 64'd1, obj);
            else if (pool_full) expect_rsp(req.source, req.tag, ST_RETRY, '0, obj);
            else park(obj, req);
          end
          default: begin
            expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
            expect_error(ERR_OBJ_MODE, req.source, req.tag, obj);
          end
        endcase
      end
      default: begin
        bit refused;
        if (req.op == OP_OBJ_ARRIVE && combined_barrier(
                obj
            ) && combined_arrive(
                obj, 1'b1, req.source, req.tag, refused
            )) begin
          if (refused) begin
            expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
            expect_error(ERR_HELD, req.source, req.tag, obj);
          end
        end else if (req.op == OP_OBJ_ARRIVE) begin
          sum = 33'(o.count) + 33'd1;
          if (sum >= 33'(o.limit)) begin
            expect_rsp(req.source, req.tag, ST_OK, data_t'(o.generation), obj);
            count_up(obj, o.count, sum);
            wake_all(obj, ST_OK);
            m_obj[obj].count      = 0;
            m_obj[obj].generation = !o.generation;
          end else if (pool_full) begin
            expect_rsp(req.source, req.tag, ST_RETRY, '0, obj);
          end else begin
            count_up(obj, o.count, sum);
            m_obj[obj].count = sum[31:0];
            park(obj, req);
          end
        end else begin
          expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
          expect_error(ERR_OBJ_MODE, req.source, req.tag, obj);
        end
      end
    endcase
  endfunction

  // Core operation on a ring, a credit object whose grants carry the first
  // slot. A post answers with the tail before it, a take with the head.
  function automatic void apply_ring_core(sobj_core_req_t req, bit queued, bit pool_full);
    int                obj;
    model_obj_t        o;
    logic       [32:0] sum;
    obj = int'(req.obj);
    o   = m_obj[obj];
    case (req.op)
      OP_OBJ_POST: begin
        sum = 33'(o.count) + 33'(req.amount);
        post_pass(obj, sum);
        if (sum > 33'(o.limit)) begin
          expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
          expect_error(ERR_OBJ_LIMIT, req.source, req.tag, obj);
        end else begin
          expect_rsp(req.source, req.tag, ST_OK, slot_data(ring_tail(obj), o.count), obj);
          count_up(obj, o.count, sum);
          m_obj[obj].count = sum[31:0];
          pop_takes(obj);
        end
      end
      OP_OBJ_TRY_TAKE: begin
        if (queued || o.count < req.amount) begin
          expect_rsp(req.source, req.tag, ST_FAIL, slot_data(o.head, o.count), obj);
        end else begin
          expect_rsp(req.source, req.tag, ST_OK, slot_data(ring_take(obj, req.amount), o.count),
                     obj);
          m_obj[obj].count = o.count - req.amount;
        end
      end
      OP_OBJ_TAKE: begin
        if (req.amount == 0 || req.amount > o.limit) begin
          expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
          expect_error(ERR_OBJ_AMOUNT, req.source, req.tag, obj);
        end else if (!queued && o.count >= req.amount) begin
          expect_rsp(req.source, req.tag, ST_OK, slot_data(ring_take(obj, req.amount), o.count),
                     obj);
          m_obj[obj].count = o.count - req.amount;
        end else if (pool_full) begin
          expect_rsp(req.source, req.tag, ST_RETRY, '0, obj);
        end else begin
          park(obj, req);
        end
      end
      default: begin
        expect_rsp(req.source, req.tag, ST_ERROR, '0, obj);
        expect_error(ERR_OBJ_MODE, req.source, req.tag, obj);
      end
    endcase
  endfunction

  // Doorbell beat, applied when the engine accepts it
  function automatic void apply_dbl(sobj_dbl_req_t req);
    int                obj;
    model_obj_t        o;
    logic       [32:0] sum;
    bit                failed;
    obj = int'(req.obj);
    meet_single(obj);
    o = m_obj[obj];

    // A beat that meets an uncorrectable record fails, logged once
    if (o.uncorrectable) begin
      exp_dbl.push_back('{1'b1, '0, obj, cycle});
      expect_error(ERR_ECC, '0, '0, obj);
      turn_off(obj);
      return;
    end

    // A beat of another domain fails, read or write, and is not logged
    if (req.domain != o.domain) begin
      exp_dbl.push_back('{1'b1, '0, obj, cycle});
      expect_domain_error(req.domain);
      return;
    end

    failed = 1'b0;
    if (o.mode == MODE_OFF) begin
      failed = 1'b1;
    end else if (req.read) begin
      exp_dbl.push_back('{1'b0, read_data(obj), obj, cycle});
      return;
    end else begin
      case (o.mode)
        MODE_CREDIT, MODE_RING: begin
          sum = 33'(o.count) + 33'(req.data);
          post_pass(obj, sum);
          if (sum > 33'(o.limit)) begin
            failed = 1'b1;
          end else begin
            count_up(obj, o.count, sum);
            m_obj[obj].count = sum[31:0];
            pop_takes(obj);
          end
        end
        MODE_FLAG: begin
          if (req.data[0]) begin
            count_up(obj, o.count, 33'd1);
            m_obj[obj].count = 1;
            wake_all(obj, ST_OK);
          end else begin
            m_obj[obj].count = 0;
          end
        end
        default: begin
          bit combined_done;
          sum           = 33'(o.count) + 33'd1;
          combined_done = combined_barrier(obj) && combined_arrive(obj, 1'b0, '0, '0, failed);
          if (!combined_done && sum >= 33'(o.limit)) begin
            count_up(obj, o.count, sum);
            wake_all(obj, ST_OK);
            m_obj[obj].count      = 0;
            m_obj[obj].generation = !o.generation;
          end else if (!combined_done) begin
            count_up(obj, o.count, sum);
            m_obj[obj].count = sum[31:0];
          end
        end
      endcase
    end
    exp_dbl.push_back('{failed, '0, obj, cycle});
    if (failed) expect_error(ERR_DOORBELL, '0, '0, obj);
  endfunction

  // OBJ_CMD, applied when the engine accepts it
  // A write that meets an uncorrectable record replaces it without an ECC
  // error and counts as a move, because the old domain is not known. A scrub
  // only corrects, or takes the uncorrectable path.
  function automatic void apply_cmd(obj_cmd_t c);
    int obj;
    obj = int'(c.obj);
    meet_single(obj);
    if (c.scrub) begin
      if (m_obj[obj].uncorrectable) begin
        expect_error(ERR_ECC, '0, '0, obj);
        turn_off(obj);
      end
      exp_cmd.push_back('{state_of(obj), 1'b0, obj, cycle, 1'b1});
    end else if (c.write) begin
      bit moved;
      moved = m_obj[obj].uncorrectable || c.domain != m_obj[obj].domain;
      if (m_list[obj].size() != 0 || kept_at(obj)) expect_error(ERR_RECONFIG, '0, '0, obj);
      wake_all(obj, ST_ERROR);
      answer_kept(obj, ST_ERROR, '0);
      abort_trigger(obj);
      m_obj[obj]           = off_object(c.domain);
      m_obj[obj].mode      = c.mode;
      m_obj[obj].count     = c.count;
      m_obj[obj].limit     = c.limit;
      m_obj[obj].threshold = c.threshold;
      if (c.mode == MODE_RING) m_obj[obj].head = int'(c.head);
      exp_cmd.push_back('{state_of(obj), moved, obj, cycle, 1'b0});
    end else if (m_obj[obj].uncorrectable) begin
      // The off state, in the domain the record keeps
      expect_error(ERR_ECC, '0, '0, obj);
      turn_off(obj);
      exp_cmd.push_back('{state_of(obj), 1'b0, obj, cycle, 1'b0});
    end else begin
      exp_cmd.push_back('{state_of(obj), 1'b0, obj, cycle, 1'b0});
    end
  endfunction

  function automatic void model_reset();
    foreach (m_obj[i]) begin
      m_obj[i] = off_object('0);
      exp_corrected[i] = 0;
      m_list[i].delete();
      exp_wake[i].delete();
      exp_flush[i].delete();
      exp_thresh[i].delete();
      claim_port[i]  = -1;
      claim_count[i] = 0;
      core_open[i].delete();
    end
    exp_rsp.delete();
    wake_owner.delete();
    exp_dbl.delete();
    exp_cmd.delete();
    exp_err.delete();
    exp_event.delete();
    exp_dom_err.delete();
    foreach (domain_parkers[i]) domain_parkers[i] = 0;
    foreach (m_kept[i]) m_kept[i] = '{1'b0, '0, '0};
    dbl_open.delete();
    cmd_open.delete();
    parker_key.delete();
    key_used.delete();
    present_cycle.delete();
    parkers         = 0;
    race_obj        = -1;
    race_dbl_done   = 1'b0;
    inject_armed     = 1'b0;
    inject_fields    = ResetInject;
    inject_due       = 1'b0;
    pass_error_obj   = -1;
    pass_error_flips = 0;
    exp_inject_done  = 0;
  endfunction

  // Claims

  function automatic bit can_present(port_e port, int obj);
    if (race_obj == obj) return 1'b1;
    return claim_count[obj] == 0 || claim_port[obj] == int'(port);
  endfunction

  function automatic void claim(port_e port, int obj);
    claim_port[obj] = int'(port);
    claim_count[obj]++;
  endfunction

  function automatic void release_claims(int obj, int count);
    claim_count[obj] -= count;
    if (claim_count[obj] < 0) fail($sformatf("claim count of object %0d below zero", obj));
  endfunction

  function automatic bit may_park(opcode_e op);
    return op inside {OP_OBJ_TAKE, OP_OBJ_WAIT, OP_OBJ_ARRIVE};
  endfunction

  // Output checks, on the values of the ending cycle

  function automatic void check_core_rsp(core_rsp_t r);
    int          key;
    expect_rsp_t e;
    key = key_of(r.source, r.tag);
    if (!exp_rsp.exists(key)) begin
      fail($sformatf("unexpected response %p", r));
      return;
    end
    e = exp_rsp[key];
    exp_rsp.delete(key);
    tally_rsp++;
    tally_status[r.status]++;
    if (present_cycle.exists(key)) begin
      if (int'(cycle - present_cycle[key]) > worst_rsp_latency) begin
        worst_rsp_latency = int'(cycle - present_cycle[key]);
      end
      present_cycle.delete(key);
    end
    if (r.data != e.data && r.data == e.data_alt) races_reversed++;
    if (r.status != e.status || (r.data != e.data && r.data != e.data_alt)) begin
      fail($sformatf(
           "object %0d source %0d tag %0d: response %s data 0x%0h, expected %s data 0x%0h",
           e.obj,
           r.source,
           r.tag,
           r.status.name(),
           r.data,
           e.status.name(),
           e.data
           ));
    end

    // Every earlier core operation on the object is done, parked or not
    while (core_open[e.obj].size() != 0) begin
      int open_key;
      open_key = core_open[e.obj].pop_front();
      release_claims(e.obj, 1);
      if (open_key == key) break;
    end
    if (parker_key.exists(key)) begin
      domain_parkers[parker_key[key]]--;
      parker_key.delete(key);
      parkers--;
    end
    key_used.delete(key);
  endfunction

  function automatic void check_wake(core_rsp_t w);
    int           key;
    int           obj;
    expect_wake_t e;
    key = key_of(w.source, w.tag);
    if (!wake_owner.exists(key)) begin
      fail($sformatf("unexpected wake %p", w));
      return;
    end
    obj = wake_owner[key];
    foreach (exp_flush[obj][i]) begin
      if (exp_flush[obj][i].source == w.source && exp_flush[obj][i].tag == w.tag) begin
        e = exp_flush[obj][i];
        exp_flush[obj].delete(i);
        wake_owner.delete(key);
        check_wake_data(obj, w, e);
        return;
      end
    end
    if (exp_wake[obj].size() == 0 || exp_wake[obj][0].source != w.source ||
        exp_wake[obj][0].tag != w.tag) begin
      if (exp_wake[obj].size() == 0) begin
        fail($sformatf(
             "wake %s of source %0d tag %0d on object %0d, none due",
             w.status.name(),
             w.source,
             w.tag,
             obj
             ));
      end else begin
        fail($sformatf(
             "wake %s of source %0d tag %0d on object %0d out of list order, head is source %0d tag %0d %s, %0d due",
             w.status.name(),
             w.source,
             w.tag,
             obj,
             exp_wake[obj][0].source,
             exp_wake[obj][0].tag,
             exp_wake[obj][0].status.name(),
             exp_wake[obj].size()
             ));
      end
      foreach (exp_wake[obj][i]) begin
        if (exp_wake[obj][i].source == w.source && exp_wake[obj][i].tag == w.tag) begin
          exp_wake[obj].delete(i);
          break;
        end
      end
      wake_owner.delete(key);
      return;
    end
    e = exp_wake[obj].pop_front();
    wake_owner.delete(key);
    check_wake_data(obj, w, e);
  endfunction

  function automatic void check_wake_data(int obj, core_rsp_t w, expect_wake_t e);
    int key;
    key = key_of(w.source, w.tag);
    tally_wake++;
    tally_status[w.status]++;
    seen_wake.push_back(w);
    seen_wake_cycle.push_back(cycle);
    if (w.status != e.status || w.data != e.data) begin
      fail($sformatf(
           "object %0d wake of source %0d tag %0d: %s data 0x%0h, expected %s data 0x%0h",
           obj,
           w.source,
           w.tag,
           w.status.name(),
           w.data,
           e.status.name(),
           e.data
           ));
    end
    if (parker_key.exists(key)) begin
      domain_parkers[parker_key[key]]--;
      parker_key.delete(key);
      parkers--;
    end
    key_used.delete(key);
  endfunction

  function automatic void check_dbl_rsp(sobj_dbl_rsp_t r);
    expect_dbl_t e;
    if (exp_dbl.size() == 0) begin
      fail("doorbell response without a beat");
      return;
    end
    e = exp_dbl.pop_front();
    tally_dbl++;
    if (r.fail != e.fail || (!e.fail && r.data != e.data)) begin
      fail($sformatf(
           "object %0d doorbell response fail %0d data 0x%0h, expected fail %0d data 0x%0h",
           e.obj,
           r.fail,
           r.data,
           e.fail,
           e.data
           ));
    end
    if (dbl_open.size() == 0) fail("doorbell response without an open beat");
    else release_claims(dbl_open.pop_front(), 1);
  endfunction

  function automatic void check_cmd_done(obj_state_t s, logic moved);
    expect_cmd_t e;
    if (exp_cmd.size() == 0) begin
      fail("command done without a command");
      return;
    end
    e = exp_cmd.pop_front();
    tally_cmd++;
    last_cmd_state = s;
    if (!e.scrub && s != e.state) begin
      fail($sformatf("object %0d command state %p, expected %p", e.obj, s, e.state));
    end
    if (moved != e.moved) begin
      fail($sformatf("object %0d command moved %0d, expected %0d", e.obj, moved, e.moved));
    end
    if (cmd_open.size() == 0) fail("command done without an open command");
    else release_claims(cmd_open.pop_front(), 1);
  endfunction

  function automatic void check_error(err_event_t ev);
    foreach (exp_err[i]) begin
      if (ev.code == exp_err[i].code && ev.source == exp_err[i].source &&
          ev.tag == exp_err[i].tag && ev.addr == exp_err[i].addr) begin
        exp_err.delete(i);
        tally_err++;
        return;
      end
    end
    fail($sformatf(
         "unexpected error event %s source %0d tag %0d addr 0x%0h",
         ev.code.name(),
         ev.source,
         ev.tag,
         ev.addr
         ));
  endfunction

  function automatic void check_event(link_event_t ev);
    tally_event++;
    if (exp_event.size() == 0) begin
      fail($sformatf(
           "link event %s of barrier %0d generation %0d, none due",
           ev.kind.name(),
           ev.barrier,
           ev.generation
           ));
    end else if (ev != exp_event[0]) begin
      fail($sformatf(
           "link event %s of barrier %0d generation %0d, expected %s of %0d generation %0d",
           ev.kind.name(),
           ev.barrier,
           ev.generation,
           exp_event[0].kind.name(),
           exp_event[0].barrier,
           exp_event[0].generation
           ));
      void'(exp_event.pop_front());
    end else begin
      void'(exp_event.pop_front());
    end
  endfunction

  function automatic void check_thresh(obj_idx_t obj, domain_t domain);
    domain_t expected;
    tally_thresh++;
    if (exp_thresh[obj].size() == 0) begin
      fail($sformatf("threshold pulse for object %0d", obj));
      return;
    end
    expected = exp_thresh[obj].pop_front();
    if (domain != expected) begin
      fail($sformatf(
           "threshold pulse for object %0d in domain %0d, expected %0d", obj, domain, expected));
    end
  endfunction

  // Domain errors leave in engine order, one per operation
  function automatic void check_domain_error(domain_t domain);
    tally_dom_err++;
    if (exp_dom_err.size() == 0) begin
      fail($sformatf("domain error of domain %0d, none due", domain));
    end else if (domain != exp_dom_err[0]) begin
      fail($sformatf("domain error of domain %0d, expected %0d", domain, exp_dom_err[0]));
      void'(exp_dom_err.pop_front());
    end else begin
      void'(exp_dom_err.pop_front());
    end
  endfunction

  // Sinks
  always @(posedge clk) begin
    rsp_ready  <= $urandom_range(99) < rsp_ready_pct;
    wake_ready <= $urandom_range(99) < wake_ready_pct;
  end

  // Random operations. Objects 0 to random_objects - 1 take part.

  // A source and tag that no open operation and no queued one uses. The
  // search walks on from a random key, and Verilator does not unroll it.
  function automatic int free_key(output source_t source, output tag_t tag);
    int key;
    int tried;
    key   = $urandom_range(KeySpace - 1);
    tried = 0;
    while (key_used.exists(
        key
    ) || directed_key(
        key
    )) begin
      key = (key + 1) % KeySpace;
      tried++;
      if (tried == KeySpace) return 0;
    end
    source = source_t'(key >> TagWidth);
    tag    = tag_t'(key);
    return 1;
  endfunction

  // The object's own domain, or with random domains now and then another
  function automatic domain_t random_domain(int obj);
    if (random_domains && $urandom_range(99) < foreign_pct) return domain_t'($urandom);
    return m_obj[obj].domain;
  endfunction

  function automatic count_t small_amount(int obj);
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) return count_t'($urandom_range(3, 1));
    if (pick < 80) return 0;
    if (pick < 90) return m_obj[obj].limit + count_t'($urandom_range(1));
    return count_t'($urandom);
  endfunction

  function automatic opcode_e random_core_op(int obj);
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) return opcode_e'($urandom_range(32'(OP_OBJ_READ), 32'(OP_OBJ_POST)));
    if (pick < 16) return OP_OBJ_READ;
    case (m_obj[obj].mode)
      MODE_CREDIT, MODE_RING: begin
        if (pick < 55) return OP_OBJ_POST;
        if (pick < 85) return OP_OBJ_TAKE;
        return OP_OBJ_TRY_TAKE;
      end
      MODE_FLAG: begin
        if (pick < 40) return OP_OBJ_WAIT;
        if (pick < 75) return OP_OBJ_SET;
        return OP_OBJ_CLEAR;
      end
      MODE_BARRIER: return OP_OBJ_ARRIVE;
      default: return opcode_e'($urandom_range(32'(OP_OBJ_READ), 32'(OP_OBJ_POST)));
    endcase
  endfunction

  function automatic bit random_core_request(output sobj_core_req_t req);
    int obj;
    source_t source;
    tag_t tag;
    if (free_key(source, tag) == 0) return 0;

    // A read fences an object whose parked operations another port waits on
    obj = -1;
    if ($urandom_range(9) == 0) begin
      for (int i = 0; i < int'(random_objects); i++) begin
        if (claim_port[i] == int'(PORT_CORE) && claim_count[i] != 0) obj = i;
      end
    end
    if (obj >= 0) begin
      req = '{OP_OBJ_READ, obj_idx_t'(obj), '0, source, tag, m_obj[obj].domain};
      return 1;
    end

    repeat (8) begin
      obj = $urandom_range(random_objects - 1);
      if (!can_present(PORT_CORE, obj)) continue;
      req.op     = random_core_op(obj);
      req.domain = random_domain(obj);
      if (may_park(req.op) && parkers >= int'(ParkerLimit)) continue;
      if (may_park(req.op) && domain_parkers[req.domain] >= pool_cap(req.domain)) continue;
      req.obj    = obj_idx_t'(obj);
      req.amount = small_amount(obj);
      req.source = source;
      req.tag    = tag;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit random_dbl_request(output sobj_dbl_req_t req);
    int obj;
    repeat (8) begin
      obj = $urandom_range(random_objects - 1);
      if (!can_present(PORT_DBL, obj)) continue;
      req.read   = $urandom_range(9) == 0;
      req.obj    = obj_idx_t'(obj);
      req.data   = small_amount(obj);
      req.domain = random_domain(obj);
      if (m_obj[obj].mode == MODE_FLAG && $urandom_range(1) == 0) req.data[0] = 1'b0;
      return 1;
    end
    return 0;
  endfunction

  // A configuration the register block would let through
  function automatic obj_cmd_t random_config(int obj, int mode = -1);
    obj_cmd_t c;
    c.scrub = 1'b0;
    c.write = 1'b1;
    c.obj   = obj_idx_t'(obj);
    c.mode  = (mode < 0) ? obj_mode_e'($urandom_range(3)) : obj_mode_e'(mode);
    if (mode < 0 && random_rings && $urandom_range(2) == 0) c.mode = MODE_RING;
    c.threshold = ($urandom_range(2) == 0) ? '0 : count_t'($urandom_range(6, 1));
    c.head      = '0;
    c.domain    = random_domains ? domain_t'($urandom) : '0;
    case (c.mode)
      MODE_CREDIT: begin
        c.limit = count_t'($urandom_range(12, 1));
        c.count = count_t'($urandom_range(c.limit));
      end
      MODE_FLAG: begin
        c.limit = count_t'($urandom);
        c.count = count_t'($urandom_range(1));
      end
      MODE_BARRIER: begin
        c.limit = count_t'($urandom_range(6, 1));
        c.count = count_t'($urandom_range(c.limit - 1));
      end
      MODE_RING: begin
        c.limit = count_t'($urandom_range(7, 1));
        c.count = count_t'($urandom_range(c.limit));
        c.head  = ring_idx_t'($urandom_range(c.limit - 1));
      end
      default: begin
        c.limit = count_t'($urandom);
        c.count = count_t'($urandom);
      end
    endcase
    return c;
  endfunction

  function automatic bit random_cmd_request(output obj_cmd_t c);
    int obj;
    repeat (8) begin
      obj = $urandom_range(random_objects - 1);
      if (!can_present(PORT_CMD, obj)) continue;
      if (random_scrubs && $urandom_range(3) == 0) begin
        c       = '0;
        c.scrub = 1'b1;
        c.obj   = obj_idx_t'(obj);
      end else if ($urandom_range(1) == 0) begin
        c     = '0;
        c.obj = obj_idx_t'(obj);
      end else if (random_domains && $urandom_range(7) == 0) begin
        // A move to another domain that keeps the configuration
        c           = '0;
        c.write     = 1'b1;
        c.obj       = obj_idx_t'(obj);
        c.mode      = m_obj[obj].mode;
        c.count     = m_obj[obj].count;
        c.limit     = m_obj[obj].limit;
        c.threshold = m_obj[obj].threshold;
        c.domain    = domain_t'($urandom);
        if (c.mode == MODE_BARRIER && c.count >= c.limit) c.count = '0;
        if (c.mode == MODE_RING) c.head = ring_idx_t'(m_obj[obj].head);
      end else begin
        if ($urandom_range(3) != 0 && m_obj[obj].mode != MODE_OFF) begin
          c = random_config(obj, int'(m_obj[obj].mode));
        end else begin
          c = random_config(obj);
        end
      end
      return 1;
    end
    return 0;
  endfunction

  // One block takes the handshakes into the model, checks the outputs and
  // drives the next requests, in that order, so a response in the cycle of
  // its request still finds its expectation.
  core_rsp_t rsp_last;
  core_rsp_t wake_last;
  bit        rsp_stalled;
  bit        wake_stalled;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_stalled  = 1'b0;
      wake_stalled = 1'b0;
      core_valid <= 1'b0;
      dbl_valid  <= 1'b0;
      cmd_valid  <= 1'b0;
      link_valid <= 1'b0;
      if (cycle > 2 && (core_ready || dbl_ready || cmd_ready || link_ready || rsp_valid ||
                        wake_valid || dbl_rsp_valid || cmd_done || thresh_valid || err_valid ||
                        inject_done || link_event_valid || dom_err_valid || cmd_moved ||
                        corrected_valid))
          begin
        fail("ready or valid output high in reset");
      end
    end else begin
      bit             core_next_valid;
      bit             dbl_next_valid;
      bit             cmd_next_valid;
      sobj_core_req_t core_next;
      sobj_dbl_req_t  dbl_next;
      obj_cmd_t       cmd_next;

      // Handshakes
      if (core_valid && core_ready) model_core(core_req);
      if (dbl_valid && dbl_ready) model_dbl(dbl_req);
      if (cmd_valid && cmd_ready) model_cmd(cmd);
      if (link_valid && link_ready) model_link(link_op);

      // Outputs
      if (init_busy && (core_ready || dbl_ready || cmd_ready)) fail("ready high during the sweep");
      if (rsp_stalled && (!rsp_valid || rsp != rsp_last)) fail("response dropped or changed");
      if (wake_stalled && (!wake_valid || wake != wake_last)) fail("wake dropped or changed");
      if (idle && (rsp_valid || wake_valid)) fail("idle with a response or wake queued");
      if (rsp_valid && $isunknown(rsp)) fail("unknown response");
      if (wake_valid && $isunknown(wake)) fail("unknown wake");
      if (rsp_valid && rsp_ready) check_core_rsp(rsp);
      if (wake_valid && wake_ready) check_wake(wake);
      if (dbl_rsp_valid) check_dbl_rsp(dbl_rsp);
      if (cmd_done) check_cmd_done(cmd_state, cmd_moved);
      if (cmd_moved && !cmd_done) fail("command moved without done");
      if (err_valid) check_error(err);
      if (dom_err_valid) check_domain_error(dom_err_domain);
      if (thresh_valid) check_thresh(thresh_obj, thresh_domain);
      if (link_event_valid) check_event(link_event);
      if (corrected_valid) check_corrected(int'(corrected_obj));
      if (inject_done) begin
        if (exp_inject_done == 0) fail("injection done without an injection due");
        else exp_inject_done--;
        inject_armed = 1'b0;
      end
      rsp_stalled     = rsp_valid && !rsp_ready;
      wake_stalled    = wake_valid && !wake_ready;
      rsp_last        = rsp;
      wake_last       = wake;

      // Next core request
      core_next_valid = core_valid && !core_ready;
      core_next       = core_req;
      if (!core_next_valid && $urandom_range(99) >= core_gap_pct) begin
        if (core_q.size() != 0) begin
          if (can_present(PORT_CORE, int'(core_q[0].core.obj))) begin
            core_next       = core_q.pop_front().core;
            core_next_valid = 1'b1;
          end
        end else if (random_core) begin
          core_next_valid = random_core_request(core_next);
        end
        if (core_next_valid) present_core(core_next);
      end
      core_valid <= core_next_valid;
      core_req   <= core_next;

      // Next doorbell beat
      dbl_next_valid = dbl_valid && !dbl_ready;
      dbl_next       = dbl_req;
      if (!dbl_next_valid && $urandom_range(99) >= dbl_gap_pct) begin
        if (dbl_q.size() != 0) begin
          if (can_present(PORT_DBL, int'(dbl_q[0].dbl.obj))) begin
            dbl_next       = dbl_q.pop_front().dbl;
            dbl_next_valid = 1'b1;
          end
        end else if (random_dbl) begin
          dbl_next_valid = random_dbl_request(dbl_next);
        end
        if (dbl_next_valid) begin
          claim(PORT_DBL, int'(dbl_next.obj));
          dbl_open.push_back(int'(dbl_next.obj));
        end
      end
      dbl_valid <= dbl_next_valid;
      dbl_req   <= dbl_next;

      // Next command, one at a time as the register block sends them
      cmd_next_valid = cmd_valid && !cmd_ready;
      cmd_next       = cmd;
      if (!cmd_next_valid && cmd_open.size() == 0 && $urandom_range(99) >= cmd_gap_pct) begin
        if (cmd_q.size() != 0) begin
          if (can_present(PORT_CMD, int'(cmd_q[0].cmd.obj))) begin
            cmd_next       = cmd_q.pop_front().cmd;
            cmd_next_valid = 1'b1;
          end
        end else if (random_cmd && $urandom_range(99) < cmd_pct) begin
          cmd_next_valid = random_cmd_request(cmd_next);
        end
        if (cmd_next_valid) begin
          claim(PORT_CMD, int'(cmd_next.obj));
          cmd_open.push_back(int'(cmd_next.obj));
        end
      end
      cmd_valid <= cmd_next_valid;
      cmd       <= cmd_next;

      // Next link operation, one at a time as the link sends them
      if (!(link_valid && !link_ready)) begin
        if (link_q.size() != 0) begin
          link_valid <= 1'b1;
          link_op    <= link_q.pop_front();
        end else begin
          link_valid <= 1'b0;
        end
      end
    end
  end

  function automatic void present_core(sobj_core_req_t req);
    int key;
    key = key_of(req.source, req.tag);
    claim(PORT_CORE, int'(req.obj));
    core_open[req.obj].push_back(key);
    key_used[key]      = 1'b1;
    present_cycle[key] = cycle;
    if (may_park(req.op)) begin
      parker_key[key] = req.domain;
      parkers++;
      domain_parkers[req.domain]++;
    end
  endfunction

  // Record errors. The injection flips bits of the record that the next
  // accepted operation writes back, and the next operation on that object
  // meets them, from the SRAM or by the bypass with the same outcome.
  assign inject_arm = inject_armed;
  assign inject     = inject_fields;

  // Codeword bits flipped. Two flips of one bit cancel, and the unused bits
  // are not checked.
  function automatic int code_flips(ecc_inject_t f);
    int flips;
    if (f.flip_a && f.flip_b && f.bit_a == f.bit_b) return 0;
    flips = 0;
    if (f.flip_a && int'(f.bit_a) < int'(CodeBits)) flips++;
    if (f.flip_b && int'(f.bit_b) < int'(CodeBits)) flips++;
    return flips;
  endfunction

  function automatic domain_t domain_flips(ecc_inject_t f);
    domain_t flips;
    flips = '0;
    for (int b = 0; b < 2; b++) begin
      if (f.flip_a && int'(f.bit_a) == int'(DomainLsb) + b) flips[b] ^= 1'b1;
      if (f.flip_b && int'(f.bit_b) == int'(DomainLsb) + b) flips[b] ^= 1'b1;
    end
    return flips;
  endfunction

  function automatic void land_injection(int obj);
    int flips;
    if (!inject_due) return;
    inject_due = 1'b0;
    exp_inject_done++;
    flips = code_flips(inject_fields);
    m_obj[obj].stored_domain = m_obj[obj].domain;
    if (flips == 1) begin
      m_obj[obj].single = 1'b1;
    end else if (flips == 2) begin
      m_obj[obj].uncorrectable = 1'b1;
      m_obj[obj].stored_domain = m_obj[obj].domain ^ domain_flips(inject_fields);
    end
  endfunction

  // A single error is corrected and counted by the operation that meets it
  function automatic void meet_single(int obj);
    if (!m_obj[obj].single) return;
    m_obj[obj].single = 1'b0;
    exp_corrected[obj]++;
  endfunction

  function automatic void check_corrected(int obj);
    tally_corrected++;
    if (obj >= BuiltObjects || exp_corrected[obj] == 0) begin
      fail($sformatf("corrected error reported on object %0d, none due", obj));
    end else begin
      exp_corrected[obj]--;
    end
  endfunction

  // Test helpers

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit outputs_pending();
    if (exp_rsp.size() != 0 || exp_dbl.size() != 0 || exp_cmd.size() != 0) return 1'b1;
    if (exp_inject_done != 0) return 1'b1;
    foreach (exp_corrected[i]) if (exp_corrected[i] != 0) return 1'b1;
    foreach (exp_wake[i]) begin
      if (exp_wake[i].size() != 0 || exp_flush[i].size() != 0 || exp_thresh[i].size() != 0)
        return 1'b1;
    end
    if (exp_err.size() != 0 || exp_event.size() != 0 || link_q.size() != 0 || link_valid)
      return 1'b1;
    if (exp_dom_err.size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Wait until every expected output is out and the engine is idle. Parked
  // operations are surely done then, so every claim ends. One process does
  // the waiting, so the tests that call settle often stay small.
  bit   settle_request;
  int   settle_limit;
  event settled;

  task automatic settle(int limit = 20000);
    settle_limit   = limit;
    settle_request = 1'b1;
    @(settled);
  endtask

  initial begin
    settle_request = 1'b0;
    forever begin
      int quiet;
      int waited;
      wait (settle_request);
      quiet  = 0;
      waited = 0;
      while (quiet < 8 && waited <= settle_limit) begin
        @(posedge clk);
        waited++;
        if (core_q.size() == 0 && dbl_q.size() == 0 && cmd_q.size() == 0 && !core_valid &&
            !dbl_valid && !cmd_valid && cmd_open.size() == 0 && !outputs_pending() && idle) begin
          quiet++;
        end else begin
          quiet = 0;
        end
      end
      if (quiet < 8) begin
        report_pending();
        fail("outputs missing after the traffic stopped");
      end else begin
        check_pool_use();
      end
      foreach (claim_count[i]) begin
        claim_count[i] = 0;
        core_open[i].delete();
      end
      settle_request = 1'b0;
      ->settled;
    end
  end

  // With every wake out, each domain holds exactly its parked entries
  function automatic void check_pool_use();
    for (int d = 0; d < int'(NumDomains); d++) begin
      if (int'(pool_use[d]) != pool_used_by(domain_t'(d))) begin
        fail($sformatf(
             "domain %0d uses %0d pool entries, the model holds %0d",
             d,
             pool_use[d],
             pool_used_by(
                 domain_t'(d)
             )
             ));
      end
    end
  endfunction

  function automatic void report_pending();
    foreach (exp_rsp[key]) begin
      $display("  missing response of source %0d tag %0d on object %0d (%s since cycle %0d)",
               key >> TagWidth, key & 63, exp_rsp[key].obj, exp_rsp[key].status.name(),
               exp_rsp[key].since);
    end
    foreach (exp_wake[i]) begin
      foreach (exp_wake[i][j]) begin
        $display("  missing wake of source %0d tag %0d on object %0d (%s since cycle %0d)",
                 exp_wake[i][j].source, exp_wake[i][j].tag, i, exp_wake[i][j].status.name(),
                 exp_wake[i][j].since);
      end
      foreach (exp_flush[i][j]) begin
        $display("  missing flush of source %0d tag %0d on object %0d (since cycle %0d)",
                 exp_flush[i][j].source, exp_flush[i][j].tag, i, exp_flush[i][j].since);
      end
      if (exp_thresh[i].size() != 0) $display("  missing threshold pulse of object %0d", i);
    end
    foreach (exp_dbl[i]) $display("  missing doorbell response for object %0d", exp_dbl[i].obj);
    foreach (exp_cmd[i]) $display("  missing command done for object %0d", exp_cmd[i].obj);
    foreach (exp_err[i]) begin
      $display("  missing error %s source %0d tag %0d addr 0x%0h", exp_err[i].code.name(),
               exp_err[i].source, exp_err[i].tag, exp_err[i].addr);
    end
    if (exp_inject_done != 0) $display("  missing injection done");
    foreach (exp_corrected[i]) begin
      if (exp_corrected[i] != 0) $display("  missing corrected report of object %0d", i);
    end
    foreach (exp_dom_err[i]) $display("  missing domain error of domain %0d", exp_dom_err[i]);
    foreach (exp_event[i]) begin
      $display("  missing link event %s of barrier %0d generation %0d", exp_event[i].kind.name(),
               exp_event[i].barrier, exp_event[i].generation);
    end
    foreach (link_q[i]) $display("  link operation %p not taken", link_q[i]);
    if (!idle) $display("  engine not idle");
  endfunction

  function automatic op_t core_op(opcode_e code, int obj, count_t amount = 0, int source = -1,
                                  int tag = -1, int domain = 0);
    op_t     op;
    source_t s;
    tag_t    t;
    if (source < 0 || tag < 0) begin
      void'(free_key(s, t));
    end else begin
      s = source_t'(source);
      t = tag_t'(tag);
    end
    op      = '{PORT_CORE, '0, '0, '0};
    op.core = '{code, obj_idx_t'(obj), amount, s, t, domain_t'(domain)};
    return op;
  endfunction

  // Keys queued but not yet presented are not in key_used yet
  function automatic bit directed_key(int key);
    foreach (core_q[i]) if (key_of(core_q[i].core.source, core_q[i].core.tag) == key) return 1'b1;
    return 1'b0;
  endfunction

  // Directed tests name objects that both builds have
  function automatic void check_index(int obj);
    if (obj >= BuiltObjects) fail($sformatf("test uses object %0d of %0d", obj, BuiltObjects));
  endfunction

  task automatic core(opcode_e code, int obj, count_t amount = 0, int domain = 0);
    check_index(obj);
    core_q.push_back(core_op(code, obj, amount, -1, -1, domain));
  endtask

  task automatic doorbell(bit read, int obj, count_t data = 0, int domain = 0);
    op_t op;
    check_index(obj);
    op     = '{PORT_DBL, '0, '0, '0};
    op.dbl = '{read, obj_idx_t'(obj), data, domain_t'(domain)};
    dbl_q.push_back(op);
  endtask

  task automatic command_write(int obj, obj_mode_e mode, count_t count, count_t limit,
                               count_t threshold = 0, int head = 0, int domain = 0);
    op_t op;
    check_index(obj);
    op = '{PORT_CMD, '0, '0, '0};
    op.cmd = '{
        1'b0,
        1'b1,
        obj_idx_t'(obj),
        domain_t'(domain),
        mode,
        count,
        limit,
        threshold,
        ring_idx_t'(head)
    };
    cmd_q.push_back(op);
  endtask

  // Link operations. A release names the generation the model holds now
  // unless the test gives one.
  task automatic link_release(int obj, int generation = -1);
    check_index(obj);
    link_q.push_back('{LINK_OP_RELEASE, combined_idx_t'(obj),
                     (generation < 0) ? m_obj[obj].generation : generation[0]});
  endtask

  task automatic link_abort(int obj);
    check_index(obj);
    link_q.push_back('{LINK_OP_ABORT, combined_idx_t'(obj), 1'b0});
  endtask

  task automatic combine(int obj, bit enable);
    @(negedge clk);
    combined[obj] = enable;
  endtask

  task automatic command_read(int obj);
    op_t op;
    check_index(obj);
    op         = '{PORT_CMD, '0, '0, '0};
    op.cmd     = '0;
    op.cmd.obj = obj_idx_t'(obj);
    cmd_q.push_back(op);
  endtask

  task automatic configure(int obj, obj_mode_e mode, count_t count, count_t limit,
                           count_t threshold = 0, int head = 0, int domain = 0);
    command_write(obj, mode, count, limit, threshold, head, domain);
    settle();
  endtask

  // Pool cap of one domain, as DOMAIN_LIMIT.POOL holds it
  task automatic set_pool_cap(int domain, int cap);
    @(negedge clk);
    dom_cfg.limit[domain].pool = pool_cap_t'(cap);
  endtask

  function automatic void expect_state(string what, int obj, obj_mode_e mode, count_t count,
                                       int waiters = -1);
    if (m_obj[obj].mode != mode || m_obj[obj].count != count ||
        (waiters >= 0 && m_list[obj].size() != waiters)) begin
      fail($sformatf(
           "%s: model of object %0d has mode %s count %0d and %0d waiters",
           what,
           obj,
           m_obj[obj].mode.name(),
           m_obj[obj].count,
           m_list[obj].size()
           ));
    end
  endfunction

  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    model_reset();
    core_q.delete();
    dbl_q.delete();
    cmd_q.delete();
    link_q.delete();
    rst_n = 1'b1;
  endtask

  // Sweep after reset: every ready stays low, and it ends in about two
  // cycles per object
  task automatic wait_sweep(int limit);
    int length;
    length = 0;
    @(posedge clk);
    while (init_busy) begin
      @(posedge clk);
      length++;
      if (length > limit) begin
        fail($sformatf("sweep longer than %0d cycles", limit));
        break;
      end
    end
    $display("sweep took %0d cycles", length);
  endtask

  task automatic set_flow(int unsigned rsp_pct, int unsigned wake_pct, int unsigned core_gap,
                          int unsigned dbl_gap, int unsigned cmd_gap = 0);
    rsp_ready_pct  = rsp_pct;
    wake_ready_pct = wake_pct;
    core_gap_pct   = core_gap;
    dbl_gap_pct    = dbl_gap;
    cmd_gap_pct    = cmd_gap;
  endtask

  `include "tb_sobj_tests.svh"
  `include "tb_sobj_ring_tests.svh"
  `include "tb_sobj_domain_tests.svh"
  `include "tb_sobj_ecc_tests.svh"

  bit test_started;
  bit test_known;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    if (NumObjects != BuiltObjects) fail($sformatf("package builds %0d objects", NumObjects));

    error_count       = 0;
    cycle             = 0;
    random_core       = 1'b0;
    random_dbl        = 1'b0;
    random_cmd        = 1'b0;
    random_rings      = 1'b0;
    random_scrubs     = 1'b0;
    random_objects    = 16;
    cmd_pct           = 5;
    worst_rsp_latency = 0;
    tally_rsp         = 0;
    tally_wake        = 0;
    tally_dbl         = 0;
    tally_cmd         = 0;
    tally_thresh      = 0;
    tally_err         = 0;
    tally_event       = 0;
    tally_dom_err     = 0;
    tally_corrected   = 0;
    random_domains    = 1'b0;
    foreign_pct       = 0;
    races_reversed    = 0;
    foreach (tally_status[i]) tally_status[i] = 0;
    set_flow(100, 100, 0, 0);
    cfg          = '0;
    cfg.obj_base = ObjBase;
    cfg.mem_mask = '1;
    cfg.quota    = quota_t'(4);
    cfg.tick_div = 16'd64;
    core_req     = '0;
    dbl_req      = '0;
    cmd          = '0;
    combined     = '0;
    link_valid   = 1'b0;
    link_op      = '0;
    dom_cfg      = '0;
    for (int d = 0; d < int'(NumDomains); d++) begin
      dom_cfg.limit[d] = '{
          trk_cap_t'(TrkCapReset),
          mon_cap_t'(MonCapReset),
          pool_cap_t'(PoolCapReset)
      };
    end
    model_reset();
    rst_n = 1'b0;
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_sweep(3 * BuiltObjects + 16);

    test_started = 1'b1;
    @(posedge clk);
    if (!test_known) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

  // Every test runs in a process of its own. Verilator inlines the test tasks
  // into the process that calls them, and one process holding all of them
  // takes many minutes to compile.
  `define SOBJ_TEST(name) \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_known = 1'b1; \
      test_``name(); \
      finish_test(); \
    end \
  end

  `SOBJ_TEST(credit)
  `SOBJ_TEST(flag)
  `SOBJ_TEST(barrier)
  `SOBJ_TEST(errors)
  `SOBJ_TEST(doorbell)
  `SOBJ_TEST(commands)
  `SOBJ_TEST(pool_full)
  `SOBJ_TEST(single_pop)
  `SOBJ_TEST(take_amount)
  `SOBJ_TEST(reset_sweep)
  `SOBJ_TEST(doorbell_starvation)
  `SOBJ_TEST(post_continuation)
  `SOBJ_TEST(fifo_no_pass)
  `SOBJ_TEST(reconfigure_parked)
  `SOBJ_TEST(flush_order)
  `SOBJ_TEST(backpressure)
  `SOBJ_TEST(parity_parked)
  `SOBJ_TEST(thresholds)
  `SOBJ_TEST(wake_latency)
  `SOBJ_TEST(random)
  `SOBJ_TEST(reset_traffic)
  `SOBJ_TEST(port_race)
  `SOBJ_TEST(flush_behind_walk)
  `SOBJ_TEST(squash)
  `SOBJ_TEST(cont_hold)
  `SOBJ_TEST(parity_pass_streak)
  `SOBJ_TEST(parity_pass_segments)
  `SOBJ_TEST(combined_held)
  `SOBJ_TEST(combined_doorbell_frames)
  `SOBJ_TEST(combined_pool_full)
  `SOBJ_TEST(combined_release_no_effect)
  `SOBJ_TEST(combined_abort)
  `SOBJ_TEST(combined_reconfigure)
  `SOBJ_TEST(combined_walk_flush)
  `SOBJ_TEST(combined_answer_owed)
  `SOBJ_TEST(combined_answer_drain)
  `SOBJ_TEST(combined_wake_latency)
  `SOBJ_TEST(combined_random)
  `SOBJ_TEST(ring_basic)
  `SOBJ_TEST(ring_wrap)
  `SOBJ_TEST(ring_wake_order)
  `SOBJ_TEST(ring_fresh_take)
  `SOBJ_TEST(ring_errors)
  `SOBJ_TEST(ring_commands)
  `SOBJ_TEST(ring_doorbell)
  `SOBJ_TEST(ring_sizes)
  `SOBJ_TEST(ring_parity)
  `SOBJ_TEST(ring_mode_change)
  `SOBJ_TEST(ring_bypass)
  `SOBJ_TEST(ring_random)
  `SOBJ_TEST(domain_errors)
  `SOBJ_TEST(domain_precedence)
  `SOBJ_TEST(domain_move)
  `SOBJ_TEST(domain_commands)
  `SOBJ_TEST(domain_pool_cap)
  `SOBJ_TEST(domain_pool_drain)
  `SOBJ_TEST(domain_thresholds)
  `SOBJ_TEST(domain_flood)
  `SOBJ_TEST(domain_random)
  `SOBJ_TEST(ecc_sram_single)
  `SOBJ_TEST(ecc_sram_double)
  `SOBJ_TEST(ecc_bypass)
  `SOBJ_TEST(ecc_hold_timing)
  `SOBJ_TEST(ecc_scrub)
  `SOBJ_TEST(ecc_scrub_squash)
  `SOBJ_TEST(ecc_commands)
  `SOBJ_TEST(ecc_unused)
  `SOBJ_TEST(ecc_last_place)
  `SOBJ_TEST(ecc_random)

  `undef SOBJ_TEST

  task automatic finish_test();
    settle();
    $display(
        "outputs: %0d responses, %0d wakes, %0d doorbell, %0d commands, %0d thresholds, %0d errors, %0d link events",
        tally_rsp, tally_wake, tally_dbl, tally_cmd, tally_thresh, tally_err, tally_event);
    $display("statuses: %0d OK, %0d FAIL, %0d RETRY, %0d ERROR", tally_status[ST_OK],
             tally_status[ST_FAIL], tally_status[ST_RETRY], tally_status[ST_ERROR]);
    $display("domain errors: %0d, corrected errors: %0d", tally_dom_err, tally_corrected);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "test failed");
    end
  endtask

endmodule
