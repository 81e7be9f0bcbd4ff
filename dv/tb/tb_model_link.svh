// Link table of combined barriers, included inside asu_ref_model with the object model

    // Entry b lives in the serializations of object b, because only that object's
    // operations, the messages for barrier b and the registers of entry b touch it. Received
    // messages are the object's fifth port. The owed local operation is a step that a
    // serialization may take between any two operations, and owed messages leave when the
    // bench sees them enter the link output register. An owed operation may have been handed
    // to the engine at any time before a LINK_CFG write or an abort detaches it, so a detach
    // keeps both outcomes. Errors that the entry logs are counted per serialization until
    // every one of them agrees.
    cluster_id_t link_cluster;
    int unsigned link_received;
    int unsigned link_sent_count;

    // An entry disabled by a received ABORT keeps its object combined until the abort
    // operation is taken, and so does an operation handed over before a detach
    function bit link_combined(tb_obj_cand c);
      return c.index < NumCombined && c.mode == MODE_BARRIER &&
          (c.link_cfg.enable || (c.link.local_owed && c.link.local_abort) || c.handed);
    endfunction

    function string link_msg_text(link_msg_t msg);
      string kind;
      case (msg.kind)
        LINK_ARRIVE: kind = "ARRIVE";
        LINK_RELEASE: kind = "RELEASE";
        LINK_ABORT: kind = "ABORT";
        default: kind = "kind 3";
      endcase
      return $sformatf("%s barrier %0d from %0d to %0d epoch %0d gen %0d", kind, msg.barrier,
                       msg.source, msg.destination, msg.epoch, msg.generation);
    endfunction

    function string link_op_text(obj_op_t op);
      case (op.link_reg)
        LINK_REG_CFG_WRITE:
          return $sformatf("LINK_CFG[%0d] write %08h strobes %04b", op.index, op.link_data, op.link_strb);
        LINK_REG_CFG_READ: return $sformatf("LINK_CFG[%0d] read", op.index);
        LINK_REG_STATE_READ: return $sformatf("LINK_STATE[%0d] read", op.index);
        default: return $sformatf("link_in %s", link_msg_text(op.msg));
      endcase
    endfunction

    function link_msg_t link_message(link_kind_e kind, cluster_id_t destination, tb_obj_cand c,
                                      logic generation);
      link_msg_t msg;
      msg.kind = kind;
      msg.destination = destination;
      msg.source = link_cluster;
      msg.barrier = combined_idx_t'(c.index);
      msg.epoch = c.link_cfg.epoch;
      msg.generation = generation;
      return msg;
    endfunction

    function addr_t link_drop_addr(link_msg_t msg);
      return addr_t'(msg);
    endfunction

    function void link_log(tb_obj_cand c, err_code_e code, link_drop_e reason, addr_t addr);
      c.link_logs++;
      c.link_last_log = '{code, '0, tag_t'(reason), addr};
    endfunction

    // Registers

    function logic [31:0] link_cfg_value(link_cfg_t cfg);
      logic [31:0] value = '0;
      value[0] = cfg.enable;
      value[5:4] = cfg.root;
      value[11:8] = cfg.mask;
      value[19:16] = cfg.epoch;
      return value;
    endfunction

    function link_cfg_t link_cfg_of(logic [31:0] value);
      link_cfg_t cfg;
      cfg.enable = value[0];
      cfg.root = value[5:4];
      cfg.mask = value[11:8];
      cfg.epoch = value[19:16];
      return cfg;
    endfunction

    // LOCAL_OWED also covers a handed operation, whose fields show only while the entry owes
    // none of its own
    function link_state_t link_state_seen(tb_obj_cand c);
      link_state_t state = c.link;
      if (c.handed && !c.link.local_owed) begin
        state.local_owed = 1;
        state.local_abort = c.handed_abort;
        state.local_generation = c.handed_generation;
      end
      return state;
    endfunction

    function logic [31:0] link_state_value(link_state_t state);
      logic [31:0] value = '0;
      value[0] = state.generation;
      value[7:4] = state.arrived;
      value[11:8] = state.owed;
      value[12] = state.owed_abort;
      value[13] = state.local_owed;
      value[14] = state.local_abort;
      value[15] = state.local_generation;
      return value;
    endfunction

    function bit link_cfg_refused(link_cfg_t cfg);
      return cfg.enable && (!cfg.mask[cfg.root] || !cfg.mask[link_cluster]);
    endfunction

    function void link_reg_effect(tb_obj_cand c, obj_op_t op, ref obj_outcome_t oc);
      logic [31:0] value;
      link_cfg_t cfg;
      link_state_t seen;
      case (op.link_reg)
        LINK_REG_CFG_WRITE: begin
          // The block holds the write while the entry owes ABORTs or an abort operation, so a
          // serialization that writes it here is one the block never takes
          seen = link_state_seen(c);
          if ((seen.owed_abort && seen.owed != '0) || (seen.local_owed && seen.local_abort)) oc.fail = 1;
          value = link_cfg_value(c.link_cfg);
          for (int k = 0; k < 4; k++) if (op.link_strb[k]) value[8*k+:8] = op.link_data[8*k+:8];
          cfg = link_cfg_of(value);
          if (link_cfg_refused(cfg)) oc.link_refused = 1;
          else begin
            c.link_cfg = cfg;
            c.link = '0;
          end
        end
        LINK_REG_CFG_READ: oc.link_value = link_cfg_value(c.link_cfg);
        default: begin
          oc.link_value = link_state_value(link_state_seen(c));
          oc.data = link_state_early(c);
        end
      endcase
    endfunction

    // A member's local completion reaches its entry a few cycles after the engine took the
    // arrival or the RELEASE operation behind it, and a read may fall in between. Until its
    // ARRIVE has left, LINK_STATE may then show the generation before it with nothing owed.
    // The value goes in data[31:0] of the read's outcome, with data[32] set when it applies.
    function data_t link_state_early(tb_obj_cand c);
      link_state_t state = link_state_seen(c);
      if (c.link_cfg.root == link_cluster || c.link.owed_abort || c.link.owed != link_bit_of(c.link_cfg.root))
        return '0;
      state.owed = '0;
      state.generation = ~state.generation;
      return {31'h0, 1'b1, link_state_value(state)};
    endfunction

    function cluster_mask_t link_bit_of(cluster_id_t cluster);
      return cluster_mask_t'(1) << cluster;
    endfunction

    // An operation that the entry owed before this one and owes no more may have been
    // handed to the engine already, and then it still runs. Only one can wait there.
    function void link_detach(tb_obj_cand c, link_state_t owed_before, bit handed_before,
                              ref tb_obj_cand out[$]);
      tb_obj_cand r;
      if (!owed_before.local_owed || handed_before) return;
      if (c.link.local_owed && c.link.local_abort == owed_before.local_abort &&
          c.link.local_generation == owed_before.local_generation)
        return;
      r = c.copy();
      r.handed = 1;
      r.handed_abort = owed_before.local_abort;
      r.handed_generation = !owed_before.local_abort && owed_before.local_generation;
      out.push_back(r);
    endfunction

    // Events of the object engine

    // A combined barrier that is not held reaches its local limit
    function void link_arrival_completes(tb_obj_cand c);
      obj_raise(c, longint'(c.count), longint'(c.count) + 1);
      c.count = '0;
      c.held = 1;
      link_complete(c, c.generation);
    endfunction

    function void link_complete(tb_obj_cand c, logic generation);
      if (!c.link_cfg.enable) return;
      if (c.link_cfg.root == link_cluster) begin
        if (generation != c.link.generation) begin
          link_log(c, ERR_LINK, DROP_GENERATION,
                   link_drop_addr(link_message(LINK_ARRIVE, link_cluster, c, generation)));
          return;
        end
        c.link.arrived[link_cluster] = 1'b1;
        link_root_check(c);
      end else begin
        c.link.generation = generation;
        c.link.owed = '0;
        c.link.owed[c.link_cfg.root] = 1'b1;
        c.link.owed_abort = 0;
      end
    endfunction

    // Every member arrived: the generation flips before any RELEASE leaves
    function void link_root_check(tb_obj_cand c);
      if (c.link.arrived != c.link_cfg.mask) return;
      c.link.local_owed = 1;
      c.link.local_abort = 0;
      c.link.local_generation = c.link.generation;
      c.link.generation = ~c.link.generation;
      c.link.arrived = '0;
      c.link.owed = c.link_cfg.mask;
      c.link.owed[link_cluster] = 1'b0;
      c.link.owed_abort = 0;
    endfunction

    // Parity error or OBJ_CMD WRITE of the object, which has flushed it already
    function void link_abort_trigger(tb_obj_cand c);
      if (c.index >= NumCombined || !c.link_cfg.enable) return;
      c.link_cfg.enable = 0;
      c.link.owed = '0;
      if (c.link_cfg.root == link_cluster) begin
        c.link.owed = c.link_cfg.mask;
        c.link.owed[link_cluster] = 1'b0;
      end else begin
        c.link.owed[c.link_cfg.root] = 1'b1;
      end
      c.link.owed_abort = 1;
      c.link.local_owed = 0;
      link_log(c, ERR_ABORT, DROP_NONE, obj_addr(c.index));
    endfunction

    // Received messages, checked in the order of the specification
    function link_drop_e link_check(tb_obj_cand c, link_msg_t msg);
      bit root = c.link_cfg.root == link_cluster;
      case (msg.kind)
        LINK_ABORT: return msg.epoch != c.link_cfg.epoch ? DROP_EPOCH : DROP_NONE;
        LINK_ARRIVE: begin
          if (!c.link_cfg.enable) return DROP_DISABLED;
          if (msg.epoch != c.link_cfg.epoch) return DROP_EPOCH;
          if (!root) return DROP_NOT_ROOT;
          if (!c.link_cfg.mask[msg.source] || msg.source == c.link_cfg.root) return DROP_SOURCE;
          if (c.link.arrived[msg.source]) return DROP_COUNTED;
          if (msg.generation != c.link.generation) return DROP_GENERATION;
          return DROP_NONE;
        end
        LINK_RELEASE: begin
          if (!c.link_cfg.enable) return DROP_DISABLED;
          if (msg.epoch != c.link_cfg.epoch) return DROP_EPOCH;
          if (msg.source != c.link_cfg.root || root) return DROP_SOURCE;
          if (c.link.local_owed) return DROP_OWED;
          return DROP_NONE;
        end
        default: return DROP_FORMAT;
      endcase
    endfunction

    function void link_receive_effect(tb_obj_cand c, link_msg_t msg, ref obj_outcome_t oc);
      link_drop_e drop = link_check(c, msg);
      oc.drop = drop;
      if (drop != DROP_NONE) begin
        link_log(c, ERR_LINK, drop, link_drop_addr(msg));
        return;
      end
      case (msg.kind)
        LINK_ABORT: begin
          // Two members may abort at once, so a repeat for a disabled entry is ignored
          if (!c.link_cfg.enable) return;
          c.link_cfg.enable = 0;
          c.link.owed = '0;
          c.link.owed_abort = 0;
          if (c.link_cfg.root == link_cluster) begin
            c.link.owed = c.link_cfg.mask;
            c.link.owed[link_cluster] = 1'b0;
            c.link.owed[msg.source] = 1'b0;
            c.link.owed_abort = 1;
          end
          c.link.local_owed = 1;
          c.link.local_abort = 1;
          link_log(c, ERR_ABORT, DROP_NONE, obj_addr(c.index));
        end
        LINK_ARRIVE: begin
          c.link.arrived[msg.source] = 1'b1;
          link_root_check(c);
        end
        default: begin
          c.link.local_owed = 1;
          c.link.local_abort = 0;
          c.link.local_generation = msg.generation;
        end
      endcase
    endfunction

    // The owed local operation in the object engine
    function void link_local_step(tb_obj_cand c);
      logic generation;
      bit abort;
      if (c.handed) begin
        generation = c.handed_generation;
        abort = c.handed_abort;
        c.handed = 0;
        c.handed_abort = 0;
        c.handed_generation = 1'b0;
      end else begin
        generation = c.link.local_generation;
        abort = c.link.local_abort;
        c.link.local_owed = 0;
      end
      if (abort) begin
        obj_flush(c);
        c.mode = MODE_OFF;
        c.generation = 1'b0;
        c.count = '0;
        c.limit = '0;
        c.threshold = '0;
        c.held = 0;
        if (c.ecc_stored == ECC_CORRECTED) c.ecc_fixed++;
        ecc_clear_stored(c);
      end else if (ecc_read(c)) begin
        obj_parity_hit(c);
        link_log(c, ERR_ECC, DROP_NONE, obj_addr(c.index));
      end else if (c.mode == MODE_BARRIER && c.held && c.generation == generation) begin
        obj_release_all(c);
        if (c.kept != 0) c.kept_done.push_back('{c.kept, data_t'(generation)});
        c.kept = 0;
        c.generation = ~c.generation;
        if (c.count == c.limit) begin
          c.count = '0;
          link_complete(c, c.generation);
        end else begin
          c.held = 0;
        end
      end else begin
        link_log(c, ERR_LINK, DROP_NO_EFFECT, obj_addr(c.index));
      end
      if (c.ecc_armed) ecc_written(c);
    endfunction

    // Errors that every serialization logged move to the model's count
    function void link_fold_logs(int unsigned o);
      int unsigned low = '1;
      if (o >= NumCombined || obj_cands[o].size() == 0) return;
      foreach (obj_cands[o][i]) if (obj_cands[o][i].link_logs < low) low = obj_cands[o][i].link_logs;
      if (low == 0) return;
      foreach (obj_cands[o][i]) obj_cands[o][i].link_logs -= low;
      repeat (low) errors_logged.push_back(obj_cands[o][0].link_last_log);
      error_total += low;
    endfunction

    // Errors logged in some serializations only
    function int unsigned link_logs_open();
      int unsigned open = 0;
      int unsigned high;
      for (int o = 0; o < NumCombined; o++) begin
        high = 0;
        foreach (obj_cands[o][i]) if (obj_cands[o][i].link_logs > high) high = obj_cands[o][i].link_logs;
        open += high;
      end
      return open;
    endfunction

    // Bench interface

    function void link_receive(link_msg_t msg, longint unsigned cycle);
      obj_op_t op;
      link_received++;

      // The format check needs no entry
      if (msg.kind == 2'd3 || msg.destination != link_cluster) begin
        errors_logged.push_back('{ERR_LINK, '0, tag_t'(DROP_FORMAT), link_drop_addr(msg)});
        error_total++;
        return;
      end
      op = obj_blank_op(OBJ_PORT_LINK, int'(msg.barrier), cycle);
      op.msg = msg;
      void'(obj_push(op));
    endfunction

    // The entry owes this message next: the lowest owed destination, of the owed kind
    function bit link_owes(tb_obj_cand c, link_msg_t msg);
      int lowest = -1;
      for (int k = NumClusters - 1; k >= 0; k--) if (c.link.owed[k]) lowest = k;
      if (lowest < 0 || int'(msg.destination) != lowest || msg.epoch != c.link_cfg.epoch) return 0;
      if (c.link.owed_abort) return msg.kind == LINK_ABORT && msg.generation == 1'b0;
      if (c.link_cfg.root == link_cluster)
        return msg.kind == LINK_RELEASE && msg.generation == ~c.link.generation;
      return msg.kind == LINK_ARRIVE && msg.generation == c.link.generation;
    endfunction

    function bit link_settled(tb_obj_cand c, int unsigned o);
      return c.link.owed == '0 && !c.link.local_owed && !c.handed && c.pos[OBJ_PORT_LINK] >= obj_next_seq[o][OBJ_PORT_LINK];
    endfunction

    // A register read samples the table in its first access cycle, the second cycle after its
    // start, and the message seen at cycle S entered the output register at S - 1. Reads
    // started three or more cycles earlier come first, and the ones of the last four cycles
    // may fall on either side. A LINK_CFG write waits as long as its entry owes part of an
    // abort, so it stays open until the bench sees PREADY, and only then is its place among
    // the messages known.
    parameter int unsigned LinkRegWindow = 3;

    function bit link_reg_open(tb_obj_cand c, int unsigned o, longint unsigned cycle);
      foreach (obj_queue[o][OBJ_PORT_APB][i]) begin
        obj_op_t op = obj_ops[obj_queue[o][OBJ_PORT_APB][i]];
        if (op.seq < c.pos[OBJ_PORT_APB] || op.link_reg == LINK_REG_NONE) continue;
        if (op.link_reg == LINK_REG_CFG_WRITE || op.cycle + LinkRegWindow >= cycle) return 1;
      end
      return 0;
    endfunction

    function void link_reg_before(int unsigned o, longint unsigned cycle);
      int unsigned last = 0;
      foreach (obj_queue[o][OBJ_PORT_APB][i]) begin
        obj_op_t op = obj_ops[obj_queue[o][OBJ_PORT_APB][i]];
        if (op.link_reg == LINK_REG_CFG_WRITE) continue;
        if (op.link_reg != LINK_REG_NONE && op.cycle + LinkRegWindow < cycle) last = op.id;
      end
      if (last != 0) obj_force(last);
    endfunction

    // Serializations that reach a state where the entry owes the message (sent) or owes
    // nothing (settled), after any of the open operations. A serialization that owes the
    // message with a register access of the window still open is also carried on past it.
    function bit link_search(int unsigned o, bit settled, link_msg_t msg, string what,
                             longint unsigned cycle = 0);
      tb_obj_cand frontier[$];
      tb_obj_cand next[$];
      tb_obj_cand found[$];
      tb_obj_cand node;
      bit visited[string];
      bit kept[string];
      string text;
      int unsigned depth = 4;
      for (int p = 0; p < NumObjPorts; p++) depth += 2 * obj_queue[o][p].size();
      frontier = obj_cands[o];
      for (int d = 0; d <= int'(depth) && frontier.size() > 0; d++) begin
        next.delete();
        foreach (frontier[i]) begin
          if (settled ? link_settled(frontier[i], o) : link_owes(frontier[i], msg)) begin
            node = frontier[i].copy();
            if (!settled) node.link.owed[msg.destination] = 1'b0;
            text = node.signature();
            if (!kept.exists(text)) begin
              kept[text] = 1;
              found.push_back(node);
            end
            if (!settled && link_reg_open(frontier[i], o, cycle)) obj_children(frontier[i], o, next, visited);
          end else begin
            obj_children(frontier[i], o, next, visited);
          end
        end
        frontier = next;
        if (frontier.size() > obj_search_peak) obj_search_peak = frontier.size();
        if (frontier.size() > ObjSearchLimit) begin
          fail($sformatf("%s: the model found more than %0d orders to search (object was %s)", what,
                         ObjSearchLimit, obj_cands[o][0].text()));
          return 0;
        end
      end
      if (found.size() == 0) begin
        fail($sformatf("%s: no order of the open operations allows it (object was %s)", what,
                       obj_cands[o][0].text()));
        if (!obj_history_shown) obj_history(o);
        return 0;
      end
      if (found.size() > obj_kept_peak) obj_kept_peak = found.size();
      obj_cands[o] = found;
      obj_collect(o);
      return 1;
    endfunction

    function void link_sent(link_msg_t msg, longint unsigned cycle);
      link_sent_count++;
      if (msg.source != link_cluster || msg.kind == 2'd3 || msg.destination == link_cluster) begin
        fail($sformatf("link_out %s at cycle %0d: bad source, kind or destination (this is cluster %0d)",
                       link_msg_text(msg), cycle, link_cluster));
        return;
      end
      link_reg_before(int'(msg.barrier), cycle);
      void'(link_search(int'(msg.barrier), 0, msg,
                        $sformatf("link_out %s at cycle %0d", link_msg_text(msg), cycle), cycle));
    endfunction

    // After a quiet time with link_out taken: every owed message left and the local
    // operation ran
    function void link_check_settled(int unsigned b, string what);
      link_msg_t unused = '0;
      void'(link_search(b, 1, unused, $sformatf("%s: entry %0d still owes a message or an operation", what, b)));
    endfunction

    // Register accesses: start before the APB transfer, done after it. Messages accepted
    // two or more cycles before the start go first, since link_in and the registers meet in
    // the link table.
    function int unsigned link_reg_start(link_reg_e kind, int unsigned b, logic [31:0] data,
                                         logic [3:0] strb, longint unsigned cycle);
      obj_op_t op = obj_blank_op(OBJ_PORT_APB, b, cycle);
      int unsigned handle;
      op.link_reg = kind;
      op.link_data = data;
      op.link_strb = strb;
      handle = obj_push(op);
      obj_ops[handle].floor[OBJ_PORT_LINK] = obj_first_seq[b][OBJ_PORT_LINK];
      foreach (obj_queue[b][OBJ_PORT_LINK][i])
        if (obj_ops[obj_queue[b][OBJ_PORT_LINK][i]].cycle + 2 <= cycle)
          obj_ops[handle].floor[OBJ_PORT_LINK] = obj_ops[obj_queue[b][OBJ_PORT_LINK][i]].seq + 1;
      return handle;
    endfunction

    // A write's entry changes two cycles before PREADY, at edge completed - 2. A message
    // accepted at that edge meets the written entry, one accepted an edge earlier meets
    // either, and older ones come first. Without completed the write may take any place
    // after its start.
    function void link_reg_done(int unsigned handle, bit slverr, logic [31:0] data,
                                longint unsigned completed = 0);
      int unsigned o;
      obj_op_t op;
      tb_obj_cand kept[$];
      obj_outcome_t oc;
      bit pass;
      string allowed = "";
      if (!obj_ops.exists(handle)) return;
      op = obj_ops[handle];
      o = op.index;
      if (op.link_reg == LINK_REG_CFG_WRITE && completed != 0)
        foreach (obj_queue[o][OBJ_PORT_LINK][i])
          if (obj_ops[obj_queue[o][OBJ_PORT_LINK][i]].cycle + 4 <= completed &&
              obj_ops[obj_queue[o][OBJ_PORT_LINK][i]].seq + 1 > obj_ops[handle].floor[OBJ_PORT_LINK])
            obj_ops[handle].floor[OBJ_PORT_LINK] = obj_ops[obj_queue[o][OBJ_PORT_LINK][i]].seq + 1;
      obj_force(handle);
      foreach (obj_cands[o][i]) begin
        if (!obj_cands[o][i].outcome.exists(handle)) continue;
        oc = obj_cands[o][i].outcome[handle];
        if (op.link_reg == LINK_REG_CFG_WRITE) pass = !oc.fail && oc.link_refused == slverr;
        else pass = !slverr && (oc.link_value == data || (oc.data[32] && oc.data[31:0] == data));
        if (pass) kept.push_back(obj_cands[o][i]);
        else if (i < 4)
          allowed = {allowed, op.link_reg != LINK_REG_CFG_WRITE ? $sformatf(" %08h", oc.link_value) :
                     oc.fail ? " no write while an abort is owed" : oc.link_refused ? " PSLVERR" : " accepted"};
      end
      if (kept.size() == 0) begin
        fail($sformatf("%s: %s, model allows%s (object was %s)", link_op_text(op),
                       op.link_reg == LINK_REG_CFG_WRITE ? (slverr ? "PSLVERR" : "accepted") :
                       $sformatf("read %08h%s", data, slverr ? " with PSLVERR" : ""), allowed,
                       obj_cands[o][0].text()));
        if (!obj_history_shown) obj_history(o);
      end else begin
        obj_cands[o] = kept;
      end
      obj_raise_floor(handle);
      obj_release(handle);
      obj_collect(o);
    endfunction
