    // Software domains of the reference model, included inside asu_ref_model

    // Maps and caps as written through APB
    domain_t src_domain[NumSources];
    domain_t dma_domain[NumAxiIds];
    domain_caps_t dom_limit[NumDomains];

    // Upper bounds of what each domain holds: memory requests and parks from their acceptance
    // to their answer. The block returns a charge earlier, when the entry is free, so these
    // never fall below the use.
    int unsigned dom_trk_open[NumDomains];
    int unsigned dom_park_open[NumDomains];

    // A cap written while requests are open makes their outcome depend on when they were
    // decided, so those requests may get RETRY from either cap
    int unsigned dom_cap_writes;

    function domain_caps_t dom_reset_caps();
      domain_caps_t caps;
      caps.pool = pool_cap_t'(PoolCapReset);
      caps.monitor = mon_cap_t'(MonCapReset);
      caps.tracker = trk_cap_t'(TrkCapReset);
      return caps;
    endfunction

    function void dom_reset();
      foreach (src_domain[s]) src_domain[s] = '0;
      foreach (dma_domain[i]) dma_domain[i] = '0;
      foreach (dom_limit[d]) dom_limit[d] = dom_reset_caps();
      foreach (dom_trk_open[d]) begin
        dom_trk_open[d] = 0;
        dom_park_open[d] = 0;
      end
      dom_cap_writes = 0;
    endfunction

    // Caps as they act
    function int unsigned dom_pool_cap(domain_t d);
      return int'(dom_limit[d].pool) > int'(NumWaiters) ? NumWaiters : int'(dom_limit[d].pool);
    endfunction

    function int unsigned dom_mon_cap(domain_t d);
      return int'(dom_limit[d].monitor) > int'(NumMonitors) ? NumMonitors : int'(dom_limit[d].monitor);
    endfunction

    function bit dom_trk_capped(domain_t d);
      return int'(dom_limit[d].tracker) < int'(NumTrackers);
    endfunction

    // The manager keeps each domain its cap when the caps of all domains sum to at most the
    // resource and no other domain holds more than its own cap
    function bit dom_pool_kept(domain_t d);
      int unsigned sum = 0;
      for (int e = 0; e < NumDomains; e++) begin
        sum += dom_pool_cap(domain_t'(e));
        if (e != int'(d) && dom_park_open[e] > dom_pool_cap(domain_t'(e))) return 0;
      end
      return sum <= NumWaiters;
    endfunction

    function bit dom_mon_kept(domain_t d, int unsigned open[NumDomains]);
      int unsigned sum = 0;
      for (int e = 0; e < NumDomains; e++) begin
        sum += dom_mon_cap(domain_t'(e));
        if (e != int'(d) && open[e] > dom_mon_cap(domain_t'(e))) return 0;
      end
      return sum <= NumMonitors;
    endfunction

    // A park may be refused when its domain may be at its pool cap, or when the whole pool may
    // be full and the caps do not keep the domain an entry
    function bit dom_pool_may_refuse(domain_t d, int unsigned pool_high);
      if (dom_park_open[d] >= dom_pool_cap(d)) return 1;
      return pool_high >= NumWaiters && !dom_pool_kept(d);
    endfunction

    // A memory request may be refused when its domain may be at a tracker cap below the size
    function bit dom_trk_may_refuse(domain_t d);
      return dom_trk_capped(d) && dom_trk_open[d] >= int'(dom_limit[d].tracker);
    endfunction

    // Register writes, mirrored by the test that makes them
    function void dom_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, logic [3:0] strb);
      int unsigned d;
      if (addr == RegSrcDomain0 || addr == RegSrcDomain0 + 12'h4) begin
        int unsigned first = addr == RegSrcDomain0 ? 0 : 16;
        for (int s = 0; s < 16; s++)
          if (strb[(2 * s) / 8]) src_domain[first + s] = domain_t'(data[2*s+:2]);
      end else if (addr == RegDmaDomain) begin
        for (int i = 0; i < int'(NumAxiIds); i++)
          if (strb[(2 * i) / 8]) dma_domain[i] = domain_t'(data[2*i+:2]);
      end else if (addr >= RegDomainLimit0 && addr < RegDomainLimit0 + 12'(4 * NumDomains)) begin
        d = int'(addr - RegDomainLimit0) / 4;
        if (strb[0]) dom_limit[d].pool = data[6:0];
        if (strb[1]) dom_limit[d].monitor = data[13:8];
        if (strb[2]) dom_limit[d].tracker = data[21:16];
        dom_caps_changed();
      end else if (addr >= RegDomainViolation0 && addr < RegDomainViolation0 + 12'(4 * NumDomains)) begin
        if (strb != '0) dom_violation_clear(domain_t'(int'(addr - RegDomainViolation0) / 4));
      end else if (addr == RegIrqStatus && strb[0] && data[2]) begin
        dom_flag_clear();
      end
    endfunction

    // Open requests may have been decided under the old caps or the new ones
    function void dom_caps_changed();
      dom_cap_writes++;
      foreach (pending[k]) begin
        domain_t d = pending[k].domain;
        if (!pending[k].error && dom_trk_may_refuse(d)) pending[k].cap_retry = 1;
      end
      foreach (obj_key_op[k]) begin
        int unsigned id = obj_key_op[k];
        if (obj_parks(obj_ops[id].opcode) && dom_pool_may_refuse(obj_ops[id].domain, obj_ops[id].pool_high))
          obj_ops[id].pool_retry = 1;
      end
      foreach (arms[k]) begin
        if (dom_mon_cap(arms[k].domain) < arms[k].mon_cap) arms[k].mon_cap = dom_mon_cap(arms[k].domain);
        arms[k].kept = 0;
      end
    endfunction

    // Apply every operation still queued, in every order the object model keeps
    function void dom_settle();
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++)
        for (int p = 0; p < NumObjPorts; p++)
          if (obj_queue[o][p].size() != 0) obj_force(obj_queue[o][p][$]);
    endfunction

    // DOMAIN_USE bounds at a point where the test holds its traffic still. Pool entries are
    // parked waiters, and wakes or flushes not yet answered may still hold theirs.
    function void dom_use_bounds(domain_t d, output domain_caps_t low, output domain_caps_t high);
      int unsigned pool_low = 0;
      int unsigned pool_high = 0;
      int unsigned monitors = 0;
      dom_settle();
      for (int o = 0; o < NumObjectsFull; o++) begin
        int unsigned least = '1;
        int unsigned most = 0;
        foreach (obj_cands[o][i]) begin
          tb_obj_cand c = obj_cands[o][i];
          int unsigned parked = 0;
          int unsigned draining = 0;
          foreach (c.waiters[w]) if (obj_ops[c.waiters[w].id].domain == d) parked++;
          foreach (c.wakes[w]) if (obj_ops[c.wakes[w].id].domain == d) draining++;
          foreach (c.flushed[w]) if (obj_ops[c.flushed[w].id].domain == d) draining++;
          if (parked < least) least = parked;
          if (parked + draining > most) most = parked + draining;
        end
        if (obj_cands[o].size() != 0) begin
          pool_low += least;
          pool_high += most;
        end
      end
      foreach (arms[k]) if (arms[k].domain == d) monitors++;
      low = '0;
      low.pool = pool_cap_t'(pool_low);
      high.pool = pool_cap_t'(pool_high > 127 ? 127 : pool_high);
      high.monitor = mon_cap_t'(monitors > 63 ? 63 : monitors);
      high.tracker = trk_cap_t'(dom_trk_open[d] > 63 ? 63 : dom_trk_open[d]);
    endfunction

    // DOMAIN_VIOLATION bounds, summed over the objects from the fewest and the most domain
    // errors of their serializations
    function void dom_violation_bounds(domain_t d, output int unsigned low, output int unsigned high);
      low = 0;
      high = 0;
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++) begin
        int unsigned least = '1;
        int unsigned most = 0;
        foreach (obj_cands[o][i]) begin
          if (obj_cands[o][i].violations[d] < least) least = obj_cands[o][i].violations[d];
          if (obj_cands[o][i].violations[d] > most) most = obj_cands[o][i].violations[d];
        end
        if (obj_cands[o].size() != 0) begin
          low += least;
          high += most;
        end
      end
      if (low > 16'hffff) low = 16'hffff;
      if (high > 16'hffff) high = 16'hffff;
    endfunction

    function void dom_violation_clear(domain_t d);
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++)
        foreach (obj_cands[o][i]) obj_cands[o][i].violations[d] = 0;
    endfunction

    // IRQ_STATUS.DOMAIN: 0 clear, 1 set, 2 either
    function int dom_flag_expect();
      bit some = 0;
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++) begin
        int unsigned set = 0;
        foreach (obj_cands[o][i]) if (obj_cands[o][i].domain_flag) set++;
        if (set != 0 && set == obj_cands[o].size()) return 1;
        if (set != 0) some = 1;
      end
      return some ? 2 : 0;
    endfunction

    function void dom_flag_clear();
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++)
        foreach (obj_cands[o][i]) obj_cands[o][i].domain_flag = 0;
    endfunction

    // IRQ_STATUS.THRESHOLD of domain d: 0 clear, 1 set, 2 either
    function int dom_thresh_expect(domain_t d);
      bit some = 0;
      obj_settle();
      for (int o = 0; o < NumObjects; o++) begin
        int unsigned set = 0;
        foreach (obj_cands[o][i])
          if (obj_cands[o][i].thresh_pend && obj_cands[o][i].thresh_domain == d) set++;
        if (set != 0 && set == obj_cands[o].size()) return 1;
        if (set != 0) some = 1;
      end
      return some ? 2 : 0;
    endfunction
