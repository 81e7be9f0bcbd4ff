// Object model state: operations, waiters and one serialization of an object

  // Ports that reach the object engine, each ordered in itself
  typedef enum int {
    OBJ_PORT_CORE,
    OBJ_PORT_DBL_WRITE,
    OBJ_PORT_DBL_READ,
    OBJ_PORT_APB,
    OBJ_PORT_LINK,
    NumObjPorts
  } obj_port_e;

  // Link table registers, which share the APB port's order with OBJ_CMD
  typedef enum int {
    LINK_REG_NONE,
    LINK_REG_CFG_WRITE,
    LINK_REG_CFG_READ,
    LINK_REG_STATE_READ
  } link_reg_e;

  // A search past this many serializations fails the test instead of dropping any
  parameter int unsigned ObjSearchLimit = 50_000;

  // A doorbell or APB result is checked at once when that leaves at most ObjTrialKeep
  // serializations and the search stays within ObjTrialLimit orders
  parameter int unsigned ObjTrialKeep = 16;
  parameter int unsigned ObjTrialLimit = 256;

  // Generous bound on the reset sweep, tightened when a test sees INIT_BUSY fall
  parameter int unsigned ObjSweepCycles = 4 * NumObjects + 64;

  typedef struct {
    int unsigned id;
    obj_port_e port;
    int unsigned seq;
    int unsigned index;
    logic [4:0] opcode;
    int unsigned key;
    count_t amount;
    bit write;
    bit scrub;
    obj_mode_e mode;
    count_t count;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
    bit sweep_retry;
    int unsigned pool_high;
    bit pool_retry;
    domain_t domain;
    bit answered;
    longint unsigned cycle;
    longint unsigned ready_at;
    status_e seen_status;
    data_t seen_data;
    tb_req_t req;

    // Link table register access or received link message
    link_reg_e link_reg;
    logic [31:0] link_data;
    logic [3:0] link_strb;
    link_msg_t msg;

    // Result seen at a doorbell or APB port whose check waits until a serialization
    // applies the operation
    bit deferred;
    bit seen_fail;
    bit check_data;
    bit check_state;
    bit check_held;
    bit check_ring;
    bit check_domain;
    obj_state_t seen_state;
    int unsigned floor[NumObjPorts];
  } obj_op_t;

  typedef struct {
    int unsigned id;
    logic [4:0] opcode;
    count_t amount;
    logic generation;
  } obj_waiter_t;

  typedef struct {
    int unsigned id;
    data_t data;
  } obj_wake_t;

  typedef struct {
    bit parked;
    bit fail;
    status_e status;
    data_t data;
    err_code_e code;
    bit pass_ecc;
    obj_state_t state;
    bit link_refused;
    logic [31:0] link_value;
    link_drop_e drop;
  } obj_outcome_t;

  typedef enum int {
    OBJ_MATCH,
    OBJ_MISMATCH,
    OBJ_NEED_MORE
  } obj_check_e;

  // One serialization of one object: its record, its waiters, the wakes it still owes and
  // the results of applied operations whose answer has not been seen yet. Objects below
  // NumCombined also carry their link table entry, which only they touch.
  class tb_obj_cand;
    int unsigned index;
    obj_mode_e mode;
    logic generation;
    count_t count;
    count_t limit;
    count_t threshold;
    ring_idx_t head;
    ecc_class_e ecc_stored;
    domain_t ecc_stored_flip;
    bit ecc_armed;
    ecc_class_e ecc_arm_class;
    domain_t ecc_arm_flip;
    int unsigned ecc_fixed;
    bit thresh_pend;
    domain_t domain;
    domain_t thresh_domain;
    int unsigned violations[NumDomains];
    bit domain_flag;
    obj_waiter_t waiters[$];
    obj_wake_t wakes[$];
    obj_wake_t flushed[$];
    int unsigned pos[NumObjPorts];
    obj_outcome_t outcome[int unsigned];

    // Combined barrier: held bit, kept completer and its OK answers, which leave in any
    // order with the wakes
    bit held;
    int unsigned kept;
    obj_wake_t kept_done[$];

    // Link table entry, and the errors it logged that are not yet counted by the model
    link_cfg_t link_cfg;
    link_state_t link;

    // Operation the entry handed to the object engine before a write or an abort detached
    // it from the entry. It runs ahead of anything the entry owes now.
    bit handed;
    bit handed_abort;
    logic handed_generation;
    int unsigned link_logs;
    err_record_t link_last_log;

    function new();
      index = 0;
      mode = MODE_OFF;
      generation = 1'b0;
      count = '0;
      limit = '0;
      threshold = '0;
      head = '0;
      ecc_stored = ECC_CLEAN;
      ecc_stored_flip = '0;
      ecc_armed = 0;
      ecc_arm_class = ECC_CLEAN;
      ecc_arm_flip = '0;
      ecc_fixed = 0;
      thresh_pend = 0;
      domain = '0;
      thresh_domain = '0;
      foreach (violations[d]) violations[d] = 0;
      domain_flag = 0;
      foreach (pos[p]) pos[p] = 0;
      held = 0;
      kept = 0;
      link_cfg = '0;
      link = '0;
      handed = 0;
      handed_abort = 0;
      handed_generation = 1'b0;
      link_logs = 0;
      link_last_log = '{ERR_NONE, '0, '0, '0};
    endfunction

    function tb_obj_cand copy();
      tb_obj_cand c = new();
      c.index = index;
      c.mode = mode;
      c.generation = generation;
      c.count = count;
      c.limit = limit;
      c.threshold = threshold;
      c.head = head;
      c.ecc_stored = ecc_stored;
      c.ecc_stored_flip = ecc_stored_flip;
      c.ecc_armed = ecc_armed;
      c.ecc_arm_class = ecc_arm_class;
      c.ecc_arm_flip = ecc_arm_flip;
      c.ecc_fixed = ecc_fixed;
      c.thresh_pend = thresh_pend;
      c.domain = domain;
      c.thresh_domain = thresh_domain;
      c.violations = violations;
      c.domain_flag = domain_flag;
      c.waiters = waiters;
      c.wakes = wakes;
      c.flushed = flushed;
      c.pos = pos;
      c.outcome = outcome;
      c.held = held;
      c.kept = kept;
      c.kept_done = kept_done;
      c.link_cfg = link_cfg;
      c.link = link;
      c.handed = handed;
      c.handed_abort = handed_abort;
      c.handed_generation = handed_generation;
      c.link_logs = link_logs;
      c.link_last_log = link_last_log;
      return c;
    endfunction

    function obj_state_t state();
      obj_state_t s;
      s.domain = domain;
      s.held = held;
      s.mode = mode;
      s.generation = generation;
      s.waiters = waiters.size() != 0;
      s.count = count;
      s.limit = limit;
      s.threshold = threshold;
      s.head = ring() ? head : '0;
      s.tail = tail();
      return s;
    endfunction

    function bit ring();
      return mode == MODE_RING;
    endfunction

    // Credit and ring objects count, post and take alike
    function bit counting();
      return mode == MODE_CREDIT || mode == MODE_RING;
    endfunction

    // A ring's index moves by at most its size, so one wrap covers it
    function ring_idx_t ring_step(ring_idx_t from, count_t amount);
      longint unsigned next = longint'(from) + longint'(amount);
      if (next >= longint'(limit)) next -= longint'(limit);
      return ring_idx_t'(next);
    endfunction

    function ring_idx_t tail();
      return ring() ? ring_step(head, count) : '0;
    endfunction

    // Slot index of a grant, a FAIL or a post on a ring, 0 in data[47:32]
    function data_t slot_data(ring_idx_t slot, count_t value);
      return ring() ? {slot, 16'h0, value} : data_t'(value);
    endfunction

    // READ data of OP_OBJ_READ and of a doorbell read
    function data_t read_data();
      return {ring() ? head : ring_idx_t'(0), 10'h0, mode[2], held, waiters.size() != 0, mode[1:0],
              generation, count};
    endfunction

    function string signature();
      string s = $sformatf("%0d %0d %0h %0h %0h %0h %0d%0d%0d|", mode, generation, count, limit,
                           threshold, head, ecc_stored, ecc_armed, thresh_pend);
      s = {s, $sformatf("%0d %0d %0d %0d|", ecc_stored_flip, ecc_arm_class, ecc_arm_flip, ecc_fixed)};
      s = {s, $sformatf("%0d %0d %0d|", domain, thresh_domain, domain_flag)};
      foreach (violations[d]) s = {s, $sformatf("%0d,", violations[d])};
      foreach (pos[p]) s = {s, $sformatf("%0d,", pos[p])};
      s = {s, "|"};
      foreach (waiters[i]) s = {s, $sformatf("%0d,", waiters[i].id)};
      s = {s, "|"};
      foreach (wakes[i]) s = {s, $sformatf("%0d:%0h,", wakes[i].id, wakes[i].data)};
      s = {s, "|"};
      foreach (flushed[i]) s = {s, $sformatf("%0d,", flushed[i].id)};
      s = {s, $sformatf("|%0d %0d|", held, kept)};
      foreach (kept_done[i]) s = {s, $sformatf("%0d:%0h,", kept_done[i].id, kept_done[i].data)};
      s = {s, $sformatf("|%0h %0h %0d%0d%0d %0d|", link_cfg, link, handed, handed_abort, handed_generation,
                        link_logs)};
      foreach (outcome[id])
        s = {s, $sformatf("%0d:%0d%0d%0d%0d:%0d:%0h:%0h:%0d%0h:%0d,", id, outcome[id].parked,
                          outcome[id].fail, outcome[id].pass_ecc, outcome[id].status,
                          outcome[id].code, outcome[id].data, outcome[id].state,
                          outcome[id].link_refused, outcome[id].link_value,
                          outcome[id].drop)};
      return s;
    endfunction

    function string text();
      string fault = ecc_stored == ECC_UNCORRECTABLE ? ", uncorrectable record" :
                     ecc_stored == ECC_CORRECTED ? ", single error in the record" :
                     ecc_armed ? ", injection armed" : "";
      string combined = "";
      string position = ring() ? $sformatf(" head %0d", head) : "";
      string owner = domain != '0 ? $sformatf(" in domain %0d", domain) : "";
      if (held || kept != 0) combined = $sformatf(", held %0d, completer %0skept", held, kept != 0 ? "" : "not ");
      if (link_cfg.enable || link != '0 || handed)
        combined = {combined, $sformatf(", entry %0s root %0d mask %04b epoch %0d gen %0d arrived %04b owed %04b%s%s",
                                        link_cfg.enable ? "enabled" : "disabled", link_cfg.root,
                                        link_cfg.mask, link_cfg.epoch, link.generation, link.arrived,
                                        link.owed, link.owed_abort ? " (ABORT)" : "",
                                        !link.local_owed ? "" : link.local_abort ? ", local ABORT owed" :
                                        $sformatf(", local RELEASE %0d owed", link.local_generation),
                                        !handed ? "" : handed_abort ? ", ABORT operation handed over" :
                                        $sformatf(", RELEASE %0d handed over", handed_generation))};
      return $sformatf("mode %s%s gen %0d count %0d limit %0d%s threshold %0d, %0d parked, %0d wakes owed%s%s",
                       mode.name(), owner, generation, count, limit, position, threshold, waiters.size(),
                       wakes.size(), fault, combined);
    endfunction
  endclass

  // Slot hand-out of one ring configuration, from the grants seen at the response port. The
  // engine grants in one sequence, but a wake can leave after a later grant, so a grant that
  // does not start where the sequence stands waits here until the grants before it are seen.
  typedef struct {
    ring_idx_t start;
    count_t amount;
  } ring_grant_t;

  class tb_ring_order;
    count_t size;
    ring_idx_t next;
    longint unsigned slots;
    ring_grant_t ahead[$];

    function new(count_t size, ring_idx_t head);
      this.size = size;
      next = head;
      slots = 0;
    endfunction

    function void advance(count_t amount);
      longint unsigned index = longint'(next) + longint'(amount);
      if (index >= longint'(size)) index -= longint'(size);
      next = ring_idx_t'(index);
      slots += longint'(amount);
    endfunction

    // 1 when the grant continues the sequence, which then takes up every waiting grant that
    // follows on
    function bit take(ring_idx_t start, count_t amount);
      bit found = 1;
      if (start != next) return 0;
      advance(amount);
      while (found) begin
        found = 0;
        foreach (ahead[i])
          if (ahead[i].start == next) begin
            advance(ahead[i].amount);
            ahead.delete(i);
            found = 1;
            break;
          end
      end
      return 1;
    endfunction

    function longint unsigned laps();
      return slots / longint'(size);
    endfunction

    function string text();
      string s = $sformatf("size %0d, next slot %0d after %0d slots", size, next, slots);
      if (ahead.size() != 0) s = {s, ", grants without their predecessors:"};
      foreach (ahead[i]) begin
        if (i == 6) begin
          s = {s, " ..."};
          break;
        end
        s = {s, $sformatf(" %0d+%0d", ahead[i].start, ahead[i].amount)};
      end
      return s;
    endfunction
  endclass
