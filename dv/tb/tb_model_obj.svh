// Objects and waiters of the reference model, included inside asu_ref_model

    // Each object keeps a set of serializations (tb_obj_cand). Operations are queued per
    // object and port, and a serialization applies them only when an answer needs them, in
    // any interleaving that keeps each port's order. An answer keeps the serializations it
    // fits. A doorbell or APB result that would leave many serializations if applied at once
    // is kept on its operation and checked when a serialization applies it (obj_defer).
    obj_op_t obj_ops[int unsigned];
    int unsigned obj_queue[NumObjectsFull][NumObjPorts][$];
    int unsigned obj_first_seq[NumObjectsFull][NumObjPorts];
    int unsigned obj_next_seq[NumObjectsFull][NumObjPorts];
    tb_obj_cand obj_cands[NumObjectsFull][$];
    int unsigned obj_key_op[int unsigned];
    int unsigned obj_unanswered[NumObjectsFull][$];
    int unsigned obj_next_id;
    longint unsigned obj_sweep_end;
    int unsigned obj_park_open;
    longint unsigned obj_supply[NumObjectsFull];
    longint unsigned obj_granted[NumObjectsFull];
    int unsigned obj_floor[NumObjectsFull][NumObjPorts];
    int unsigned obj_search_peak;
    int unsigned obj_kept_peak;
    int unsigned obj_deferred;
    int unsigned obj_deferred_checked;
    int unsigned obj_pruned;
    int unsigned obj_wakes_ok;
    int unsigned obj_wakes_error;
    int unsigned obj_errors_maybe;
    bit obj_seen_mixed;

    // Slot order of every ring, and of its configuration before the last OBJ_CMD WRITE,
    // whose grants may still be on their way
    tb_ring_order ring_order[NumObjectsFull];
    tb_ring_order ring_order_before[NumObjectsFull];

    function void obj_reset();
      tb_obj_cand c;
      obj_settle();
      obj_ops.delete();
      obj_key_op.delete();
      for (int o = 0; o < NumObjectsFull; o++) begin
        for (int p = 0; p < NumObjPorts; p++) begin
          obj_queue[o][p].delete();
          obj_first_seq[o][p] = 0;
          obj_next_seq[o][p] = 0;
          obj_floor[o][p] = 0;
        end
        obj_cands[o].delete();
        obj_unanswered[o].delete();
        c = new();
        c.index = o;
        obj_cands[o].push_back(c);
        obj_supply[o] = 0;
        obj_granted[o] = 0;
        ring_order[o] = null;
        ring_order_before[o] = null;
      end
      obj_next_id = 1;
      obj_sweep_end = '1;
      obj_park_open = 0;
    endfunction

    function addr_t obj_addr(int unsigned index);
      return {obj_base[AddrWidth-1:ObjWindowOffsetWidth], 8'(index), 3'b000};
    endfunction

    function bit obj_parks(logic [4:0] opcode);
      return opcode == OP_OBJ_TAKE || opcode == OP_OBJ_WAIT || opcode == OP_OBJ_ARRIVE;
    endfunction

    function string obj_op_text(obj_op_t op);
      opcode_e opcode = opcode_e'(op.opcode);
      string owner = op.domain != '0 ? $sformatf(" domain %0d", op.domain) : "";
      if (op.port == OBJ_PORT_LINK || op.link_reg != LINK_REG_NONE) return link_op_text(op);
      case (op.port)
        OBJ_PORT_CORE:
          return $sformatf("%s object %0d amount %0d src %0d tag %0d%s", opcode.name(), op.index,
                           op.amount, op.req.source, op.req.tag, owner);
        OBJ_PORT_DBL_WRITE:
          return $sformatf("doorbell write object %0d data %08h%s", op.index, op.amount, owner);
        OBJ_PORT_DBL_READ: return $sformatf("doorbell read object %0d%s", op.index, owner);
        default:
          return op.scrub ? $sformatf("scrub of object %0d", op.index) :
                 op.write ? $sformatf("OBJ_CMD WRITE object %0d %s count %0d limit %0d threshold %0d%s%s",
                                      op.index, op.mode.name(), op.count, op.limit, op.threshold,
                                      op.mode == MODE_RING ? $sformatf(" head %0d", op.head) : "",
                                      owner) :
                            $sformatf("OBJ_CMD READ object %0d", op.index);
      endcase
    endfunction

    function int unsigned obj_push(obj_op_t op);
      op.id = obj_next_id++;
      op.seq = obj_next_seq[op.index][op.port]++;
      op.answered = 0;
      op.floor = obj_floor[op.index];
      obj_queue[op.index][op.port].push_back(op.id);
      obj_ops[op.id] = op;
      return op.id;
    endfunction

    function obj_op_t obj_blank_op(obj_port_e port, int unsigned index, longint unsigned cycle);
      obj_op_t op;
      op.id = 0;
      op.port = port;
      op.seq = 0;
      op.index = index;
      op.opcode = '0;
      op.key = 0;
      op.amount = '0;
      op.write = 0;
      op.scrub = 0;
      op.mode = MODE_OFF;
      op.count = '0;
      op.limit = '0;
      op.threshold = '0;
      op.head = '0;
      op.sweep_retry = 0;
      op.pool_high = 0;
      op.pool_retry = 0;
      op.domain = '0;
      op.answered = 0;
      op.cycle = cycle;
      op.ready_at = ready_cycles;
      op.seen_status = ST_OK;
      op.seen_data = '0;
      op.req.requester = -1;
      op.req.source = '0;
      op.req.tag = '0;
      op.deferred = 0;
      op.seen_fail = 0;
      op.check_data = 0;
      op.check_state = 0;
      op.check_held = 0;
      op.check_ring = 0;
      op.check_domain = 0;
      op.seen_state = '0;
      op.link_reg = LINK_REG_NONE;
      op.link_data = '0;
      op.link_strb = '0;
      op.msg = '0;
      foreach (op.floor[p]) op.floor[p] = 0;
      return op;
    endfunction

    // Core requests

    function void obj_accept_core(tb_req_t req, longint unsigned cycle);
      int unsigned index = int'(req.addr[ObjWindowOffsetWidth-1:3]);
      int unsigned k = key(req.source, req.tag);
      obj_op_t op;

      if (index >= NumObjects) begin
        accept_error(req, ERR_OBJ_OFF, cycle);
        return;
      end
      if (pending.exists(k) || refused.exists(k) || obj_key_op.exists(k))
        fail($sformatf("request reuses source %0d tag %0d while it is outstanding", req.source,
                       req.tag));

      op = obj_blank_op(OBJ_PORT_CORE, index, cycle);
      op.opcode = req.opcode;
      op.key = k;
      op.amount = req.data[31:0];
      op.req = req;
      op.sweep_retry = cycle <= obj_sweep_end;
      op.domain = src_domain[req.source];

      // The core port is decided in order, so only earlier requests can hold the pool when
      // this one is decided, and at most those still open at its acceptance
      if (obj_parks(req.opcode)) begin
        op.pool_high = obj_park_open;
        op.pool_retry = dom_pool_may_refuse(op.domain, op.pool_high);
        obj_park_open++;
        dom_park_open[op.domain]++;
      end
      if (req.opcode == OP_OBJ_POST) obj_supply[index] += longint'(req.data[31:0]);
      obj_key_op[k] = obj_push(op);
      obj_unanswered[index].push_back(obj_key_op[k]);
    endfunction

    function bit obj_owns(int unsigned k);
      return obj_key_op.exists(k) && !refused.exists(k);
    endfunction

    function int obj_response(core_rsp_t rsp, output tb_req_t req_out);
      int unsigned k = key(rsp.source, rsp.tag);
      int unsigned id = obj_key_op[k];
      obj_op_t op = obj_ops[id];
      obj_outcome_t seen;

      obj_key_op.delete(k);
      foreach (obj_unanswered[op.index][i])
        if (obj_unanswered[op.index][i] == id) begin
          obj_unanswered[op.index].delete(i);
          break;
        end
      obj_ops[id].answered = 1;
      obj_ops[id].seen_status = rsp.status;
      obj_ops[id].seen_data = rsp.data;
      if (obj_parks(op.opcode)) begin
        obj_park_open--;
        dom_park_open[op.domain]--;
      end
      req_out = op.req;

      case (rsp.status)
        ST_OK: ok_responses++;
        ST_RETRY: retry_responses++;
        ST_ERROR: error_responses++;
        default: ;
      endcase
      if (rsp.status != ST_OK && rsp.status != ST_FAIL && rsp.data != '0)
        fail($sformatf("%s: %s with data %016h", obj_op_text(op), rsp.status.name(), rsp.data));

      if (!obj_observe(op, 1, rsp.status, rsp.data, seen)) return op.req.requester;

      // An ERROR that some orders give at once and others as a flush may or may not be logged.
      // A domain error is never logged.
      if (rsp.status == ST_ERROR && obj_seen_mixed) begin
        obj_errors_maybe++;
      end else if (rsp.status == ST_ERROR && !seen.parked && seen.code != ERR_DOMAIN) begin
        errors_logged.push_back('{seen.code, op.req.source, op.req.tag, obj_addr(op.index)});
        error_total++;
      end
      if (seen.pass_ecc) begin
        errors_logged.push_back('{ERR_ECC, '0, '0, obj_addr(op.index)});
        error_total++;
      end
      if (seen.parked && rsp.status == ST_OK) obj_wakes_ok++;
      if (seen.parked && rsp.status == ST_ERROR) obj_wakes_error++;

      // Grants never exceed the initial counts plus the posts
      if (rsp.status == ST_OK && (op.opcode == OP_OBJ_TAKE || op.opcode == OP_OBJ_TRY_TAKE)) begin
        obj_granted[op.index] += longint'(op.amount);
        if (obj_granted[op.index] > obj_supply[op.index])
          fail($sformatf("object %0d granted %0d credits, more than its initial counts and posts (%0d)",
                         op.index, obj_granted[op.index], obj_supply[op.index]));
        if (op.amount != 0) ring_granted(op, ring_idx_t'(rsp.data[DataWidth-1:SlotFieldLsb]));
      end
      return op.req.requester;
    endfunction

    // Slot order of rings

    // A write starts a new sequence at its head. The sequence before it stays open for
    // grants that were given before the write and are answered after it.
    function void ring_configured(int unsigned index, obj_mode_e mode, count_t size, ring_idx_t head);
      ring_order_before[index] = ring_order[index];
      ring_order[index] = null;
      if (mode == MODE_RING) ring_order[index] = new(size, head);
    endfunction

    function void ring_granted(obj_op_t op, ring_idx_t start);
      tb_ring_order current = ring_order[op.index];
      tb_ring_order previous = ring_order_before[op.index];
      if (current != null && current.take(start, op.amount)) return;
      if (previous != null && previous.take(start, op.amount)) return;
      if (current == null) current = previous;
      if (current == null) return;
      if (longint'(start) >= longint'(current.size) || op.amount > current.size)
        fail($sformatf("%s: granted from slot %0d of a ring of %0d", obj_op_text(op), start, current.size));
      else current.ahead.push_back('{start, op.amount});
    endfunction

    // Slots handed out by the ring's current configuration
    function longint unsigned ring_slots(int unsigned index);
      return ring_order[index] == null ? 0 : ring_order[index].slots;
    endfunction

    function longint unsigned ring_laps(int unsigned index);
      return ring_order[index] == null ? 0 : ring_order[index].laps();
    endfunction

    // Every grant seen must have joined its ring's sequence
    function void ring_final_check();
      for (int o = 0; o < NumObjectsFull; o++) begin
        if (ring_order[o] != null && ring_order[o].ahead.size() != 0)
          fail($sformatf("ring %0d handed out slots out of order: %s", o, ring_order[o].text()));
        if (ring_order_before[o] != null && ring_order_before[o].ahead.size() != 0)
          fail($sformatf("ring %0d before its last OBJ_CMD WRITE handed out slots out of order: %s", o,
                         ring_order_before[o].text()));
      end
    endfunction

    // Effects of one operation on one serialization

    function void obj_raise(tb_obj_cand c, longint old_count, longint new_count);
      if (c.threshold != 0 && old_count < longint'(c.threshold) && new_count >= longint'(c.threshold)) begin
        c.thresh_pend = 1;
        c.thresh_domain = c.domain;
      end
    endfunction

    // A core operation or doorbell beat of another domain, counted for the domain that made it
    function bit obj_foreign(tb_obj_cand c, domain_t domain);
      if (domain == c.domain) return 0;
      c.violations[domain]++;
      c.domain_flag = 1;
      return 1;
    endfunction

    // The post's own pass grants the head, and each further grant is a continuation pass that
    // reads the record again. A pass follows the first grant whenever two or more waiters were
    // parked, even when the next head does not fit. With ECC_INJECT armed the post writes
    // the flipped record, so that pass meets it first: a single error is corrected and the
    // pass goes on, and an uncorrectable one gives the rest of the list ERROR.
    function void obj_serve_takes(tb_obj_cand c, ref obj_outcome_t oc);
      bit pass_due;
      if (c.waiters.size() == 0 || c.waiters[0].amount > c.count) return;
      pass_due = c.waiters.size() >= 2;
      obj_wake_take(c);
      if (pass_due) obj_pass_ecc(c, oc);
      if (oc.pass_ecc) return;
      while (c.waiters.size() > 0 && c.waiters[0].amount <= c.count) obj_wake_take(c);
    endfunction

    // A woken take of a ring gets its own first slot
    function void obj_wake_take(tb_obj_cand c);
      c.count -= c.waiters[0].amount;
      c.wakes.push_back('{c.waiters[0].id, c.ring() ? {c.head, 48'h0} : '0});
      if (c.ring()) c.head = c.ring_step(c.head, c.waiters[0].amount);
      void'(c.waiters.pop_front());
    endfunction

    // A post that fails past its limit is still followed by a pass when two or more waiters
    // are parked and the amount would have covered the head. The pass changes nothing unless
    // the post wrote an injected record.
    function void obj_failed_post(tb_obj_cand c, count_t amount, ref obj_outcome_t oc);
      if (c.waiters.size() >= 2 && longint'(c.count) + longint'(amount) >= longint'(c.waiters[0].amount))
        obj_pass_ecc(c, oc);
    endfunction

    function void obj_pass_ecc(tb_obj_cand c, ref obj_outcome_t oc);
      if (!c.ecc_armed) return;
      ecc_written(c);
      if (!ecc_read(c)) return;
      obj_parity_hit(c);
      oc.pass_ecc = 1;
    endfunction

    function void obj_release_all(tb_obj_cand c);
      foreach (c.waiters[i])
        c.wakes.push_back('{c.waiters[i].id,
                            c.waiters[i].opcode == OP_OBJ_ARRIVE ? data_t'(c.waiters[i].generation) : '0});
      c.waiters.delete();
    endfunction

    function void obj_flush(tb_obj_cand c);
      foreach (c.waiters[i]) c.flushed.push_back('{c.waiters[i].id, '0});
      c.waiters.delete();
      if (c.kept != 0) c.flushed.push_back('{c.kept, '0});
      c.kept = 0;
    endfunction

    // Uncorrectable record: the object goes off and keeps its stored domain bits, flips
    // included
    function void obj_parity_hit(tb_obj_cand c);
      c.domain ^= c.ecc_stored_flip;
      ecc_clear_stored(c);
      obj_flush(c);
      c.mode = MODE_OFF;
      c.generation = 1'b0;
      c.count = '0;
      c.limit = '0;
      c.threshold = '0;
      c.head = '0;
      c.held = 0;
      link_abort_trigger(c);
    endfunction

    function void obj_arrive(tb_obj_cand c);
      obj_raise(c, longint'(c.count), longint'(c.count) + 1);
      if (longint'(c.count) + 1 >= longint'(c.limit)) begin
        obj_release_all(c);
        c.count = '0;
        c.generation = ~c.generation;
      end else begin
        c.count++;
      end
    endfunction

    function void obj_grant(tb_obj_cand c, count_t amount);
      c.count -= amount;
      if (c.ring()) c.head = c.ring_step(c.head, amount);
    endfunction

    function void obj_set_error(ref obj_outcome_t oc, input err_code_e code);
      oc.status = ST_ERROR;
      oc.code = code;
      oc.data = '0;
    endfunction

    // Returns 1 when the request must park; the caller parks it or refuses it
    function bit obj_core_effect(tb_obj_cand c, obj_op_t op, ref obj_outcome_t oc);
      count_t amount = op.amount;
      if (ecc_read(c)) begin
        obj_parity_hit(c);
        obj_set_error(oc, ERR_ECC);
        return 0;
      end
      if (obj_foreign(c, op.domain)) begin
        obj_set_error(oc, ERR_DOMAIN);
        return 0;
      end
      if (c.mode == MODE_OFF) begin
        obj_set_error(oc, ERR_OBJ_OFF);
        return 0;
      end
      case (op.opcode)
        OP_OBJ_POST: begin
          if (!c.counting()) obj_set_error(oc, ERR_OBJ_MODE);
          else if (longint'(c.count) + longint'(amount) > longint'(c.limit)) begin
            obj_set_error(oc, ERR_OBJ_LIMIT);
            obj_failed_post(c, amount, oc);
          end else begin
            oc.data = c.slot_data(c.tail(), c.count);
            obj_raise(c, longint'(c.count), longint'(c.count) + longint'(amount));
            c.count += amount;
            obj_serve_takes(c, oc);
          end
        end
        OP_OBJ_TRY_TAKE: begin
          if (!c.counting()) obj_set_error(oc, ERR_OBJ_MODE);
          else begin
            oc.data = c.slot_data(c.head, c.count);
            if (c.waiters.size() != 0 || c.count < amount) oc.status = ST_FAIL;
            else obj_grant(c, amount);
          end
        end
        OP_OBJ_TAKE: begin
          if (!c.counting()) obj_set_error(oc, ERR_OBJ_MODE);
          else if (amount == 0 || amount > c.limit) obj_set_error(oc, ERR_OBJ_AMOUNT);
          else if (c.waiters.size() == 0 && c.count >= amount) begin
            oc.data = c.slot_data(c.head, c.count);
            obj_grant(c, amount);
          end else return 1;
        end
        OP_OBJ_SET, OP_OBJ_CLEAR: begin
          if (c.mode != MODE_FLAG) obj_set_error(oc, ERR_OBJ_MODE);
          else begin
            oc.data = data_t'(c.count);
            if (op.opcode == OP_OBJ_SET) begin
              obj_raise(c, longint'(c.count), 1);
              c.count = 1;
              obj_release_all(c);
            end else begin
              c.count = 0;
            end
          end
        end
        OP_OBJ_WAIT: begin
          if (c.mode != MODE_FLAG) obj_set_error(oc, ERR_OBJ_MODE);
          else if (c.count != 0) oc.data = 64'd1;
          else return 1;
        end
        OP_OBJ_ARRIVE: begin
          // A held barrier stays held whatever its link entry
          if (c.mode != MODE_BARRIER) obj_set_error(oc, ERR_OBJ_MODE);
          else if (c.held) obj_set_error(oc, ERR_HELD);
          else if (link_combined(c)) begin
            if (longint'(c.count) + 1 >= longint'(c.limit)) begin
              link_arrival_completes(c);
              c.kept = op.id;
              oc.parked = 1;
            end else return 1;
          end else if (longint'(c.count) + 1 >= longint'(c.limit)) begin
            oc.data = data_t'(c.generation);
            obj_arrive(c);
          end else return 1;
        end
        default: oc.data = c.read_data();
      endcase
      return 0;
    endfunction

    function void obj_dbl_write_effect(tb_obj_cand c, obj_op_t op, ref obj_outcome_t oc);
      if (ecc_read(c)) begin
        obj_parity_hit(c);
        oc.fail = 1;
        return;
      end
      if (obj_foreign(c, op.domain)) begin
        oc.fail = 1;
        oc.code = ERR_DOMAIN;
        return;
      end
      case (c.mode)
        MODE_CREDIT, MODE_RING: begin
          if (longint'(c.count) + longint'(op.amount) > longint'(c.limit)) begin
            oc.fail = 1;
            obj_failed_post(c, op.amount, oc);
          end else begin
            obj_raise(c, longint'(c.count), longint'(c.count) + longint'(op.amount));
            c.count += op.amount;
            obj_serve_takes(c, oc);
          end
        end
        MODE_FLAG: begin
          if (op.amount[0]) begin
            obj_raise(c, longint'(c.count), 1);
            c.count = 1;
            obj_release_all(c);
          end else begin
            c.count = 0;
          end
        end
        MODE_BARRIER: begin
          if (c.held) begin
            if (c.count < c.limit) begin
              obj_raise(c, longint'(c.count), longint'(c.count) + 1);
              c.count++;
            end else begin
              oc.fail = 1;
            end
          end else if (!link_combined(c)) begin
            obj_arrive(c);
          end else if (longint'(c.count) + 1 >= longint'(c.limit)) begin
            link_arrival_completes(c);
          end else begin
            obj_raise(c, longint'(c.count), longint'(c.count) + 1);
            c.count++;
          end
        end
        default: oc.fail = 1;
      endcase
    endfunction

    function void obj_cmd_effect(tb_obj_cand c, obj_op_t op, ref obj_outcome_t oc);
      if (op.scrub) begin
        if (ecc_read(c)) begin
          oc.code = ERR_ECC;
          obj_parity_hit(c);
        end
        return;
      end
      if (op.write) begin
        // An uncorrectable record is replaced without an error, and its pending bit goes
        // because the old domain is not known
        if (ecc_read(c)) begin
          ecc_clear_stored(c);
          c.thresh_pend = 0;
        end
        if (c.waiters.size() != 0 || c.kept != 0) oc.code = ERR_RECONFIG;
        obj_flush(c);

        // A move to another domain clears the pending bit, a write that keeps it does not
        if (op.domain != c.domain) c.thresh_pend = 0;
        c.domain = op.domain;
        c.mode = op.mode;
        c.generation = 1'b0;
        c.count = op.count;
        c.limit = op.limit;
        c.threshold = op.threshold;
        c.head = op.mode == MODE_RING ? op.head : '0;
        c.held = 0;
        link_abort_trigger(c);
      end else if (ecc_read(c)) begin
        oc.code = ERR_ECC;
        obj_parity_hit(c);
      end
      oc.state = c.state();
    endfunction

    // Children of one serialization after the given operation, which is next in its port
    function obj_outcome_t obj_no_outcome();
      obj_outcome_t oc;
      oc.parked = 0;
      oc.fail = 0;
      oc.status = ST_OK;
      oc.data = '0;
      oc.code = ERR_NONE;
      oc.pass_ecc = 0;
      oc.state = '0;
      oc.link_refused = 0;
      oc.link_value = '0;
      oc.drop = DROP_NONE;
      return oc;
    endfunction

    function bit obj_listed(string list[$], string text);
      foreach (list[i]) if (list[i] == text) return 1;
      return 0;
    endfunction

    function void obj_apply(tb_obj_cand c, obj_op_t op, ref tb_obj_cand out[$]);
      obj_outcome_t oc = obj_no_outcome();
      obj_outcome_t refused_oc = oc;
      tb_obj_cand r;
      link_state_t entry_before = c.link;
      bit handed_before = c.handed;
      refused_oc.status = ST_RETRY;

      case (op.port)
        OBJ_PORT_CORE: begin
          // The sweep refuses at ingress, before the engine sees the request
          if (op.sweep_retry) begin
            r = c.copy();
            r.outcome[op.id] = refused_oc;
            out.push_back(r);
          end
          if (obj_core_effect(c, op, oc)) begin
            if (op.pool_retry) begin
              r = c.copy();
              if (r.ecc_armed) ecc_written(r);
              r.outcome[op.id] = refused_oc;
              out.push_back(r);
            end
            c.waiters.push_back('{op.id, op.opcode, op.amount, c.generation});
            if (op.opcode == OP_OBJ_ARRIVE) obj_arrive(c);
            oc.parked = 1;
          end
        end
        OBJ_PORT_DBL_WRITE: obj_dbl_write_effect(c, op, oc);
        OBJ_PORT_LINK: link_receive_effect(c, op.msg, oc);
        OBJ_PORT_DBL_READ: begin
          if (ecc_read(c)) begin
            obj_parity_hit(c);
            oc.fail = 1;
          end else if (obj_foreign(c, op.domain)) begin
            oc.fail = 1;
            oc.code = ERR_DOMAIN;
          end else if (c.mode == MODE_OFF) oc.fail = 1;
          else oc.data = c.read_data();
        end
        default: begin
          if (op.link_reg != LINK_REG_NONE) link_reg_effect(c, op, oc);
          else obj_cmd_effect(c, op, oc);
        end
      endcase

      // Link messages and link registers never reach the object engine
      if (c.ecc_armed && op.port != OBJ_PORT_LINK && op.link_reg == LINK_REG_NONE) ecc_written(c);
      if (op.deferred) begin
        if (!obj_seen_fits(op, oc)) begin
          obj_pruned = op.id;
          return;
        end
        oc = obj_reduced(oc);
      end

      // Nobody waits for the outcome of a received message
      if (op.port != OBJ_PORT_LINK) c.outcome[op.id] = oc;
      out.push_back(c);
      link_detach(c, entry_before, handed_before, out);
    endfunction

    function void obj_children(tb_obj_cand c, int unsigned o, ref tb_obj_cand out[$],
                               ref bit visited[string]);
      tb_obj_cand made[$];
      tb_obj_cand child;
      string sig;
      obj_op_t op;
      bit early;
      for (int p = 0; p < NumObjPorts; p++) begin
        if (c.pos[p] >= obj_next_seq[o][p]) continue;
        op = obj_ops[obj_queue[o][p][c.pos[p]-obj_first_seq[o][p]]];

        // An operation that arrived after a result was seen at another port follows it
        early = 0;
        for (int q = 0; q < NumObjPorts; q++) if (c.pos[q] < op.floor[q]) early = 1;
        if (early) continue;

        child = c.copy();
        child.pos[p]++;
        made.delete();
        obj_apply(child, op, made);
        foreach (made[i]) begin
          sig = made[i].signature();
          if (visited.exists(sig)) continue;
          visited[sig] = 1;
          out.push_back(made[i]);
        end
      end

      // The link's owed local operation may reach the engine between any two operations
      if (c.link.local_owed || c.handed) begin
        child = c.copy();
        link_local_step(child);
        sig = child.signature();
        if (!visited.exists(sig)) begin
          visited[sig] = 1;
          out.push_back(child);
        end
      end
    endfunction

    // Checks of one answer against one serialization

    function bit obj_in_waiters(tb_obj_cand c, int unsigned id);
      foreach (c.waiters[i]) if (c.waiters[i].id == id) return 1;
      return 0;
    endfunction

    function obj_check_e obj_check_core(tb_obj_cand c, obj_op_t op, status_e status, data_t data);
      obj_outcome_t oc;
      if (c.pos[OBJ_PORT_CORE] <= op.seq) return OBJ_NEED_MORE;
      if (!c.outcome.exists(op.id)) return OBJ_MISMATCH;
      oc = c.outcome[op.id];
      if (!oc.parked) return (oc.status == status && oc.data == data) ? OBJ_MATCH : OBJ_MISMATCH;
      if (obj_in_waiters(c, op.id) || c.kept == op.id) return OBJ_NEED_MORE;
      if (status == ST_OK) begin
        foreach (c.kept_done[i])
          if (c.kept_done[i].id == op.id) return c.kept_done[i].data == data ? OBJ_MATCH : OBJ_MISMATCH;
        return (c.wakes.size() > 0 && c.wakes[0].id == op.id && c.wakes[0].data == data) ?
            OBJ_MATCH : OBJ_MISMATCH;
      end
      if (status == ST_ERROR && data == '0)
        foreach (c.flushed[i]) if (c.flushed[i].id == op.id) return OBJ_MATCH;
      return OBJ_MISMATCH;
    endfunction

    // Every earlier request of the core port on the object that is still unanswered must have
    // parked, because an answer given at once would have left ahead of this one. Answers and
    // wakes wait in queues of their own, so a wake may pass such an answer once the response
    // channel has been stalled since that request came.
    function bit obj_earlier_parked(tb_obj_cand c, obj_op_t op);
      int unsigned id;
      bit wake = c.outcome.exists(op.id) && c.outcome[op.id].parked;
      foreach (obj_unanswered[op.index][i]) begin
        id = obj_unanswered[op.index][i];
        if (obj_ops[id].seq >= op.seq) break;
        if (c.outcome.exists(id) && c.outcome[id].parked) continue;
        if (!wake || !obj_stalled_since(obj_ops[id])) return 0;
      end
      return 1;
    endfunction

    function bit obj_stalled_since(obj_op_t op);
      return now - op.cycle > ready_cycles - op.ready_at;
    endfunction

    // What the serialization expected of the answer, for the failure text
    function string obj_expected_text(tb_obj_cand c, obj_op_t op);
      obj_outcome_t oc;
      if (!c.outcome.exists(op.id)) return "nothing";
      oc = c.outcome[op.id];
      if (!oc.parked) return $sformatf("%s data %016h", oc.status.name(), oc.data);
      foreach (c.wakes[i])
        if (c.wakes[i].id == op.id)
          return i == 0 ? $sformatf("wake OK data %016h", c.wakes[i].data) :
                          $sformatf("wake behind %0d earlier wakes of the object", i);
      foreach (c.kept_done[i])
        if (c.kept_done[i].id == op.id) return $sformatf("completer answered OK data %016h", c.kept_done[i].data);
      return "ERROR wake of a flush";
    endfunction

    function void obj_forget(tb_obj_cand c, int unsigned id);
      c.outcome.delete(id);
      foreach (c.waiters[i])
        if (c.waiters[i].id == id) begin
          c.waiters.delete(i);
          break;
        end
      foreach (c.wakes[i])
        if (c.wakes[i].id == id) begin
          c.wakes.delete(i);
          break;
        end
      foreach (c.flushed[i])
        if (c.flushed[i].id == id) begin
          c.flushed.delete(i);
          break;
        end
      foreach (c.kept_done[i])
        if (c.kept_done[i].id == id) begin
          c.kept_done.delete(i);
          break;
        end
      if (c.kept == id) c.kept = 0;
    endfunction

    // Keep the serializations that explain an answer (core) or that have applied the
    // operation (doorbell beat or command). seen is the result in the first one kept.
    // With trial set nothing is reported, and the serializations are kept only when few of
    // them result
    function bit obj_observe(obj_op_t op, bit core, status_e status, data_t data,
                             output obj_outcome_t seen, input bit trial = 0);
      tb_obj_cand frontier[$];
      tb_obj_cand next[$];
      tb_obj_cand found[$];
      tb_obj_cand wrong[$];
      tb_obj_cand node;
      bit visited[string];
      bit kept[string];
      string expected[$];
      string text;
      obj_check_e verdict;
      int unsigned o = op.index;
      int unsigned depth = 1;

      seen = obj_no_outcome();
      obj_pruned = 0;
      obj_seen_mixed = 0;
      for (int p = 0; p < NumObjPorts; p++) depth += 2 * obj_queue[o][p].size();
      depth += 4;
      frontier = obj_cands[o];
      for (int d = 0; d <= int'(depth) && frontier.size() > 0; d++) begin
        next.delete();
        foreach (frontier[i]) begin
          if (core) begin
            verdict = obj_check_core(frontier[i], op, status, data);
            if (verdict == OBJ_MATCH && !obj_earlier_parked(frontier[i], op)) begin
              verdict = OBJ_MISMATCH;
              text = "an earlier request of the object without its answer yet";
              if (expected.size() < 4 && !obj_listed(expected, text)) expected.push_back(text);
            end
          end
          else verdict = frontier[i].pos[op.port] > op.seq ? OBJ_MATCH : OBJ_NEED_MORE;
          if (verdict == OBJ_MATCH) begin
            node = frontier[i].copy();
            if (core) begin
              if (found.size() == 0) seen = node.outcome[op.id];
              else if (node.outcome[op.id].parked != seen.parked || node.outcome[op.id].code != seen.code)
                obj_seen_mixed = 1;
              obj_forget(node, op.id);
            end
            text = node.signature();
            if (!kept.exists(text)) begin
              kept[text] = 1;
              found.push_back(node);
            end
          end else if (verdict == OBJ_NEED_MORE) begin
            int unsigned earlier = next.size();
            obj_children(frontier[i], o, next, visited);
            if (next.size() == earlier && core && frontier[i].pos[OBJ_PORT_CORE] > op.seq &&
                expected.size() < 4 && !obj_listed(expected, "parked with nothing open to wake it"))
              expected.push_back("parked with nothing open to wake it");
          end else begin
            text = obj_expected_text(frontier[i], op);
            if (expected.size() < 4 && !obj_listed(expected, text)) expected.push_back(text);
            if (wrong.size() < ObjSearchLimit) wrong.push_back(frontier[i]);
          end
        end
        frontier = next;
        if (frontier.size() > obj_search_peak) obj_search_peak = frontier.size();
        if (trial && frontier.size() > ObjTrialLimit) return 0;
        if (frontier.size() > ObjSearchLimit) begin
          fail($sformatf("%s: the object model found more than %0d orders to search (object was %s)",
                         obj_op_text(op), ObjSearchLimit, obj_cands[o][0].text()));
          if (!obj_history_shown) obj_history(o);
          return 0;
        end
      end

      if (trial && (found.size() == 0 || found.size() > ObjTrialKeep)) return 0;
      if (found.size() == 0) begin
        text = "";
        foreach (expected[i]) text = {text, i > 0 ? ", " : " ", expected[i]};
        if (text == "") text = " no order of the open operations reaches it";
        if (obj_pruned != 0 && obj_ops.exists(obj_pruned))
          text = {text, $sformatf(" (orders were also ruled out by the result seen for %s)",
                                  obj_op_text(obj_ops[obj_pruned]))};
        if (core)
          fail($sformatf("%s: answered %s data %016h, model allows%s (object was %s)",
                         obj_op_text(op), status.name(), data, text, obj_cands[o][0].text()));
        else
          fail($sformatf("%s: cannot be applied in any order (object was %s)", obj_op_text(op),
                         obj_cands[o][0].text()));

        if (!obj_history_shown) obj_history(o);

        // Carry on from the serializations that applied it, so one fault gives one message
        if (wrong.size() > 0) begin
          foreach (wrong[i]) begin
            wrong[i] = wrong[i].copy();
            obj_forget(wrong[i], op.id);
          end
          obj_cands[o] = wrong;
          obj_collect(o);
        end
        return 0;
      end
      if (found.size() > obj_kept_peak) obj_kept_peak = found.size();
      if (found.size() > ObjSearchLimit) begin
        fail($sformatf("%s: the object model keeps more than %0d serializations (object was %s)",
                       obj_op_text(op), ObjSearchLimit, obj_cands[o][0].text()));
        if (!obj_history_shown) obj_history(o);
        return 0;
      end
      obj_cands[o] = found;
      obj_collect(o);
      return 1;
    endfunction

    // The operations of one object, printed once with the first mismatch
    bit obj_history_shown;

    function void obj_history(int unsigned o);
      int unsigned ids[$];
      obj_op_t op;
      obj_history_shown = 1;
      foreach (obj_ops[id]) if (obj_ops[id].index == o) ids.push_back(id);
      $display("history of object %0d (%0d operations, %0d serializations, last 60 shown):", o,
               ids.size(), obj_cands[o].size());
      foreach (ids[i]) begin
        if (i + 60 < ids.size()) continue;
        op = obj_ops[ids[i]];
        $display("  %0d: cycle %0d %s%s", op.id, op.cycle, obj_op_text(op),
                 op.port != OBJ_PORT_CORE ? "" :
                 op.answered ? $sformatf(" -> %s %0h", op.seen_status.name(), op.seen_data) : " -> open");
      end
    endfunction

    // Drop queued operations that every serialization has applied
    function void obj_collect(int unsigned o);
      int unsigned low;
      link_fold_logs(o);
      for (int p = 0; p < NumObjPorts; p++) begin
        low = obj_next_seq[o][p];
        foreach (obj_cands[o][i]) if (obj_cands[o][i].pos[p] < low) low = obj_cands[o][i].pos[p];
        while (obj_first_seq[o][p] < low) begin
          int unsigned id = obj_queue[o][p].pop_front();
          if (obj_ops[id].deferred) obj_deferred_done(o, id);
          obj_first_seq[o][p]++;
        end
      end
    endfunction

    function void obj_force(int unsigned handle);
      obj_outcome_t unused;
      void'(obj_observe(obj_ops[handle], 0, ST_OK, '0, unused));
    endfunction

    function void obj_release(int unsigned handle);
      int unsigned o = obj_ops[handle].index;
      foreach (obj_cands[o][i]) obj_cands[o][i].outcome.delete(handle);
      obj_ops[handle].answered = 1;
    endfunction

    // Keep the serializations in which the operation's result passes; 0 when none does
    function bit obj_keep(int unsigned handle, int rule, bit failed, data_t data,
                          obj_state_t state = '0, bit check_ring = 0, bit check_domain = 0);
      int unsigned o = obj_ops[handle].index;
      tb_obj_cand kept[$];
      obj_outcome_t oc;
      bit pass;
      foreach (obj_cands[o][i]) begin
        if (!obj_cands[o][i].outcome.exists(handle)) continue;
        oc = obj_cands[o][i].outcome[handle];
        case (rule)
          0: pass = oc.fail == failed;
          1: pass = oc.fail == failed && (failed || oc.data == data);
          2: pass = obj_state_fits(oc.state, state, 1, check_ring, check_domain);
          default: pass = obj_state_fits(oc.state, state, 0, check_ring, check_domain);
        endcase
        if (pass) kept.push_back(obj_cands[o][i]);
      end
      if (kept.size() == 0) return 0;
      obj_cands[o] = kept;
      return 1;
    endfunction

    // Deferred results

    // Forcing a doorbell or APB result can spread open core requests over every place in the
    // order, each with its own answer still to come, and the serializations then multiply.
    // When forcing gives more than a few, the result is kept on the operation instead, and
    // every serialization checks it when it applies the operation. Later arrivals at any port
    // must follow it.
    function bit obj_try_force(int unsigned handle);
      obj_outcome_t unused;
      return obj_observe(obj_ops[handle], 0, ST_OK, '0, unused, 1);
    endfunction

    function void obj_raise_floor(int unsigned handle);
      obj_op_t op = obj_ops[handle];
      if (obj_floor[op.index][op.port] < op.seq + 1) obj_floor[op.index][op.port] = op.seq + 1;
    endfunction

    function bit obj_seen_fits(obj_op_t op, obj_outcome_t oc);
      if (oc.fail != op.seen_fail) return 0;
      if (op.check_data && !oc.fail && oc.data != op.seen_data) return 0;
      if (op.check_state &&
          !obj_state_fits(oc.state, op.seen_state, op.check_held, op.check_ring, op.check_domain))
        return 0;
      return 1;
    endfunction

    // Only what is logged when every serialization has applied the operation
    function obj_outcome_t obj_reduced(obj_outcome_t oc);
      obj_outcome_t r = obj_no_outcome();
      r.code = oc.code;
      r.pass_ecc = oc.pass_ecc;
      return r;
    endfunction

    function void obj_defer(int unsigned handle);
      int unsigned o = obj_ops[handle].index;
      tb_obj_cand kept[$];
      bit seen[string];
      string sig;
      obj_ops[handle].deferred = 1;
      obj_raise_floor(handle);
      foreach (obj_cands[o][i]) begin
        if (obj_cands[o][i].outcome.exists(handle)) begin
          if (!obj_seen_fits(obj_ops[handle], obj_cands[o][i].outcome[handle])) continue;
          obj_cands[o][i].outcome[handle] = obj_reduced(obj_cands[o][i].outcome[handle]);
        end
        sig = obj_cands[o][i].signature();
        if (seen.exists(sig)) continue;
        seen[sig] = 1;
        kept.push_back(obj_cands[o][i]);
      end
      if (kept.size() == 0) begin
        fail($sformatf("%s: its result fits no order of the operations applied so far (object was %s)",
                       obj_op_text(obj_ops[handle]), obj_cands[o][0].text()));
        if (!obj_history_shown) obj_history(o);
        obj_ops[handle].deferred = 0;
        return;
      end
      obj_deferred++;
      obj_cands[o] = kept;
      if (obj_ops[handle].seq < obj_first_seq[o][obj_ops[handle].port]) obj_deferred_done(o, handle);
      obj_collect(o);
    endfunction

    // Every serialization has applied a deferred operation: log what all of them logged
    function void obj_deferred_done(int unsigned o, int unsigned id);
      obj_op_t op = obj_ops[id];
      int unsigned logging = 0;
      err_code_e code = ERR_NONE;
      foreach (obj_cands[o][i]) begin
        if (!obj_cands[o][i].outcome.exists(id)) continue;
        if (op.port == OBJ_PORT_APB && obj_cands[o][i].outcome[id].code != ERR_NONE) begin
          code = obj_cands[o][i].outcome[id].code;
          logging++;
        end
        if (op.port == OBJ_PORT_DBL_WRITE && obj_cands[o][i].outcome[id].pass_ecc) begin
          code = ERR_ECC;
          logging++;
        end
        obj_cands[o][i].outcome.delete(id);
      end
      if (logging != 0 && logging == obj_cands[o].size()) begin
        errors_logged.push_back('{code, '0, '0, obj_addr(o)});
        error_total++;
      end else if (logging != 0) begin
        obj_errors_maybe++;
      end
      obj_ops[id].answered = 1;
      obj_deferred_checked++;
    endfunction

    // Check every deferred result and apply every received message, for a test that holds
    // still or at the end
    function void obj_settle();
      int unsigned last;
      for (int o = 0; o < NumObjectsFull; o++)
        for (int p = OBJ_PORT_DBL_WRITE; p < NumObjPorts; p++) begin
          last = 0;
          foreach (obj_queue[o][p][i])
            if (obj_ops[obj_queue[o][p][i]].deferred || p == OBJ_PORT_LINK) last = obj_queue[o][p][i];
          if (last != 0) obj_force(last);
        end
    endfunction

    // Doorbell beats that reach the engine, write beats in W order and read beats in AR
    // order as two separate streams. Handles from before a reset are ignored.

    function int unsigned dbl_write(int unsigned index, logic [31:0] data, longint unsigned cycle,
                                    domain_t domain = '0);
      obj_op_t op = obj_blank_op(OBJ_PORT_DBL_WRITE, index, cycle);
      op.amount = data;
      op.domain = domain;
      obj_supply[index] += longint'(data);
      return obj_push(op);
    endfunction

    // 0 applied, 1 may have failed or is checked later, 2 failed
    function int dbl_write_result(int unsigned handle);
      if (!obj_ops.exists(handle)) return 0;
      if (obj_ops[handle].deferred || !obj_try_force(handle)) return 1;
      return obj_write_verdict(handle);
    endfunction

    function int obj_write_verdict(int unsigned handle);
      int unsigned o = obj_ops[handle].index;
      int unsigned failing = 0;
      obj_force(handle);
      foreach (obj_cands[o][i])
        if (obj_cands[o][i].outcome.exists(handle) && obj_cands[o][i].outcome[handle].fail) failing++;
      if (failing == 0) return 0;
      return failing == obj_cands[o].size() ? 2 : 1;
    endfunction

    function void dbl_burst_seen(int unsigned handles[$], bit slverr);
      int result[$];
      int unsigned maybe = 0;
      int unsigned must = 0;
      int last_maybe = -1;
      int unsigned settled[$];
      foreach (handles[i]) if (!obj_ops.exists(handles[i])) return;

      // Beats of an OKAY burst each applied, checked now or when a serialization applies them
      if (!slverr) begin
        foreach (handles[i]) begin
          if (obj_ops[handles[i]].deferred || !obj_try_force(handles[i])) begin
            obj_ops[handles[i]].seen_fail = 0;
            obj_defer(handles[i]);
          end else begin
            settled.push_back(handles[i]);
          end
        end
        handles = settled;
      end

      foreach (handles[i]) obj_raise_floor(handles[i]);
      foreach (handles[i]) begin
        result.push_back(obj_write_verdict(handles[i]));
        if (result[i] == 2) must++;
        if (result[i] == 1) begin
          maybe++;
          last_maybe = i;
        end
      end
      if (!slverr) begin
        foreach (handles[i])
          if (result[i] != 0 && !obj_keep(handles[i], 0, 0, '0))
            fail($sformatf("%s: burst answered OKAY, the beat fails in every order (object %s)",
                           obj_op_text(obj_ops[handles[i]]), obj_cands[obj_ops[handles[i]].index][0].text()));
      end else if (must == 0) begin
        if (maybe == 0) fail($sformatf("burst answered SLVERR, every one of its %0d beats applies", handles.size()));
        else if (maybe == 1) void'(obj_keep(handles[last_maybe], 0, 1, '0));
      end
      foreach (handles[i]) obj_log_continuation(handles[i]);
      foreach (handles[i]) obj_release(handles[i]);
    endfunction

    // A continuation pass of a doorbell post that met an uncorrectable record logs it
    function void obj_log_continuation(int unsigned handle);
      int unsigned o = obj_ops[handle].index;
      int unsigned hits = 0;
      foreach (obj_cands[o][i])
        if (obj_cands[o][i].outcome.exists(handle) && obj_cands[o][i].outcome[handle].pass_ecc)
          hits++;
      if (hits != 0 && hits == obj_cands[o].size()) begin
        errors_logged.push_back('{ERR_ECC, '0, '0, obj_addr(o)});
        error_total++;
      end else if (hits != 0) begin
        obj_errors_maybe++;
      end
    endfunction

    function int unsigned dbl_read(int unsigned index, longint unsigned cycle, domain_t domain = '0);
      obj_op_t op = obj_blank_op(OBJ_PORT_DBL_READ, index, cycle);
      op.domain = domain;
      return obj_push(op);
    endfunction

    function void dbl_read_seen(int unsigned handle, bit failed, logic [63:0] data);
      int unsigned o;
      string allowed = "";
      if (!obj_ops.exists(handle)) return;
      o = obj_ops[handle].index;
      if (!obj_try_force(handle)) begin
        obj_ops[handle].seen_fail = failed;
        obj_ops[handle].check_data = 1;
        obj_ops[handle].seen_data = data;
        obj_defer(handle);
        return;
      end
      obj_raise_floor(handle);
      obj_force(handle);
      if (!obj_keep(handle, 1, failed, data)) begin
        foreach (obj_cands[o][i])
          if (obj_cands[o][i].outcome.exists(handle) && i < 4)
            allowed = {allowed, obj_cands[o][i].outcome[handle].fail ? " fail" :
                       $sformatf(" %016h", obj_cands[o][i].outcome[handle].data)};
        fail($sformatf("%s: %s, model allows%s", obj_op_text(obj_ops[handle]),
                       failed ? "failed" : $sformatf("returned %016h", data), allowed));
      end
      obj_release(handle);
    endfunction

    // OBJ_CMD WRITEs that the register block answers with PSLVERR and never passes on
    function bit obj_cmd_refused(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                                 ring_idx_t head = '0);
      if (index >= NumObjects) return 1;
      case (mode)
        MODE_OFF: return 0;
        MODE_CREDIT: return limit == 0 || count > limit;
        MODE_BARRIER: return count >= limit;
        MODE_FLAG: return count > 1;
        MODE_RING:
          return limit == 0 || longint'(limit) > longint'(RingMaxSize) || count > limit ||
              longint'(head) >= longint'(limit);
        default: return 1;
      endcase
    endfunction

    // OBJ_CMD through APB: start before the write of OBJ_CMD, done after it completes

    function int unsigned obj_cmd_start(bit write, int unsigned index, obj_mode_e mode, count_t count,
                                        count_t limit, count_t threshold, longint unsigned cycle,
                                        ring_idx_t head = '0, domain_t domain = '0);
      obj_op_t op = obj_blank_op(OBJ_PORT_APB, index, cycle);
      op.write = write;
      op.domain = domain;
      op.mode = mode;
      op.count = count;
      op.limit = limit;
      op.threshold = threshold;
      op.head = head;
      if (write && (mode == MODE_CREDIT || mode == MODE_RING)) obj_supply[index] += longint'(count);
      if (write) ring_configured(index, mode, limit, head);
      return obj_push(op);
    endfunction

    // The held bit is compared only when the caller read OBJ_MODE.HELD, head and tail only
    // when it read OBJ_RING, and the domain only when it read OBJ_MODE.DOMAIN
    function bit obj_state_fits(obj_state_t model_state, obj_state_t seen, bit check_held,
                                bit check_ring = 0, bit check_domain = 0);
      if (!check_held) seen.held = model_state.held;
      if (!check_domain) seen.domain = model_state.domain;
      if (!check_ring) begin
        seen.head = model_state.head;
        seen.tail = model_state.tail;
      end
      return model_state == seen;
    endfunction

    function string obj_state_text(obj_state_t state, bit with_ring);
      string s = $sformatf("%s/%0d/%0d/%0d/%0d/%0d", state.mode.name() == "" ? $sformatf("%0d", state.mode) :
                           state.mode.name(), state.generation, state.waiters, state.count, state.limit,
                           state.threshold);
      if (with_ring) s = {s, $sformatf("/%0d/%0d", state.head, state.tail)};
      if (state.domain != '0) s = {s, $sformatf(" in domain %0d", state.domain)};
      return s;
    endfunction

    // Checks the state a READ loaded and logs what the command logged
    function void obj_cmd_done(int unsigned handle, bit check_state, obj_state_t state,
                               bit check_held = 0, bit check_ring = 0, bit check_domain = 0);
      int unsigned logging;
      int unsigned o;
      obj_outcome_t oc;
      string allowed = "";
      if (!obj_ops.exists(handle)) return;
      o = obj_ops[handle].index;
      if (check_state && state.mode == MODE_CREDIT && state.count > state.limit)
        fail($sformatf("%s: credit count %0d above its limit %0d", obj_op_text(obj_ops[handle]),
                       state.count, state.limit));
      // A held combined barrier may count up to its limit
      if (check_state && state.mode == MODE_BARRIER && state.count >= state.limit &&
          !(state.count == state.limit && (state.held || !check_held)))
        fail($sformatf("%s: barrier count %0d at or above its limit %0d", obj_op_text(obj_ops[handle]),
                       state.count, state.limit));
      if (check_state && state.mode == MODE_FLAG && state.count > 1)
        fail($sformatf("%s: flag count %0d", obj_op_text(obj_ops[handle]), state.count));
      if (check_state && check_ring && state.mode == MODE_RING &&
          (state.limit == 0 || state.count > state.limit || longint'(state.head) >= longint'(state.limit) ||
           longint'(state.tail) != (longint'(state.head) + longint'(state.count)) % longint'(state.limit)))
        fail($sformatf("%s: ring of %0d slots with count %0d, head %0d and tail %0d",
                       obj_op_text(obj_ops[handle]), state.limit, state.count, state.head, state.tail));
      if (check_state && check_ring && state.mode != MODE_RING && (state.head != '0 || state.tail != '0))
        fail($sformatf("%s: OBJ_RING reads head %0d tail %0d for a %s object", obj_op_text(obj_ops[handle]),
                       state.head, state.tail, state.mode.name()));
      if (!obj_try_force(handle)) begin
        obj_ops[handle].check_state = check_state;
        obj_ops[handle].check_held = check_held;
        obj_ops[handle].check_ring = check_ring;
        obj_ops[handle].check_domain = check_domain;
        obj_ops[handle].seen_state = state;
        obj_defer(handle);
        return;
      end
      obj_raise_floor(handle);
      obj_force(handle);
      if (check_state && !obj_keep(handle, check_held ? 2 : 3, 0, '0, state, check_ring, check_domain)) begin
        foreach (obj_cands[o][i])
          if (obj_cands[o][i].outcome.exists(handle) && i < 4)
            allowed = {allowed, " ", obj_state_text(obj_cands[o][i].outcome[handle].state, check_ring)};
        fail($sformatf("%s: loaded %s (mode/generation/waiters/count/limit/threshold%s), model allows%s",
                       obj_op_text(obj_ops[handle]), obj_state_text(state, check_ring),
                       check_ring ? "/head/tail" : "", allowed));
      end

      // Whether the command found waiters may depend on the order still open
      logging = 0;
      foreach (obj_cands[o][i])
        if (obj_cands[o][i].outcome.exists(handle) && obj_cands[o][i].outcome[handle].code != ERR_NONE) begin
          oc = obj_cands[o][i].outcome[handle];
          logging++;
        end
      if (logging != 0 && logging == obj_cands[o].size()) begin
        errors_logged.push_back('{oc.code, '0, '0, obj_addr(o)});
        error_total++;
      end else if (logging != 0) begin
        obj_errors_maybe++;
      end
      obj_release(handle);
    endfunction

    // Queries for tests that hold the object still

    // 0 clear in every serialization, 1 set in every one, 2 either
    function int obj_thresh_expect(int unsigned index);
      int unsigned set = 0;
      obj_settle();
      foreach (obj_cands[index][i]) if (obj_cands[index][i].thresh_pend) set++;
      if (set == 0) return 0;
      return set == obj_cands[index].size() ? 1 : 2;
    endfunction

    function void obj_thresh_clear(int unsigned index);
      foreach (obj_cands[index][i]) obj_cands[index][i].thresh_pend = 0;
    endfunction

    // ECC_INJECT at its reset fields (ARM alone) flips two check bits
    function void obj_mark_parity(int unsigned index);
      ecc_mark(index, EccInjectArm);
    endfunction

    function void obj_arm_parity(int unsigned index);
      ecc_arm(index, EccInjectArm);
    endfunction

    function int unsigned obj_parked_min(int unsigned index);
      int unsigned n = '1;
      obj_settle();
      foreach (obj_cands[index][i])
        if (obj_cands[index][i].waiters.size() < n) n = obj_cands[index][i].waiters.size();
      return n;
    endfunction

    function void obj_final_check();
      obj_settle();
      foreach (obj_key_op[k]) begin
        fail($sformatf("%s was never answered", obj_op_text(obj_ops[obj_key_op[k]])));
        break;
      end
      ring_final_check();
      if (obj_deferred_checked != obj_deferred)
        fail($sformatf("%0d of %0d deferred doorbell and APB results were never checked",
                       obj_deferred - obj_deferred_checked, obj_deferred));
      $display("object model: at most %0d orders searched and %0d serializations kept, %0d results deferred",
               obj_search_peak, obj_kept_peak, obj_deferred);
    endfunction

`include "tb_model_link.svh"
