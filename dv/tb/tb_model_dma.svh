// Doorbell side of the reference model: burst decode, expected B and R, logged errors

  typedef enum int {
    BEAT_APPLY,
    BEAT_IGNORE,
    BEAT_FAIL
  } dma_beat_e;

  typedef enum int {
    FAIL_NEVER,
    FAIL_MAYBE,
    FAIL_ALWAYS
  } dma_fail_e;

  // What the doorbell side knows about one object. Tests declare an object known when
  // only the doorbell port works on it, and the shadow then follows every beat exactly.
  typedef struct {
    obj_mode_e mode;
    logic generation;
    count_t count;
    count_t limit;
    ring_idx_t head;
    domain_t domain;
  } dma_object_t;

  class dma_burst;
    int unsigned serial;
    int channel;
    bit write;
    axi_ax_t ax;
    domain_t domain;
    bit domain_taken;
    logic [AxiDataWidth-1:0] data[$];
    logic [AxiStrbWidth-1:0] strb[$];

    // Decode
    axi_resp_e refused;
    addr_t beat_addr[$];
    dma_beat_e kind[$];
    dma_fail_e fail[$];
    bit read_known[$];
    logic [AxiDataWidth-1:0] read_data[$];
    int unsigned handle[$];

    // Progress and results
    bit aw_done;
    longint unsigned aw_cycle;
    bit beat_sent[$];
    longint unsigned beat_cycle[$];
    int unsigned beats_sent;
    int unsigned beats_returned;
    bit done;
    bit lost;
    longint unsigned done_cycle;
    axi_resp_e resp;
    logic [AxiDataWidth-1:0] rdata[$];
    axi_resp_e rresp[$];

    function int unsigned beats();
      return int'(ax.len) + 1;
    endfunction

    function string text();
      return $sformatf("%s burst %0d (channel %0d id %0d addr %010h len %0d size %0d %s)",
                       write ? "write" : "read", serial, channel, ax.id, ax.addr, ax.len, ax.size,
                       axi_burst_e'(ax.burst) == AXI_BURST_INCR ? "INCR" :
                       axi_burst_e'(ax.burst) == AXI_BURST_FIXED ? "FIXED" : "WRAP");
    endfunction
  endclass

  class dma_ref_model;
    addr_t obj_base;
    int unsigned serial;
    dma_burst bursts[int unsigned];
    dma_object_t shadow[int unsigned];
    int unsigned open_reads[int unsigned][$];
    int unsigned writes_in_flight[int unsigned];

    // Errors the port must log, in beat order: always, and those that depend on objects
    int unsigned logged_always;
    int unsigned logged_maybe;
    err_record_t logged[$];

    // Statistics
    int unsigned bursts_failed;
    int unsigned bursts_refused;
    int unsigned reads_known;

    function new();
      reset();
    endfunction

    // A reset of the block loses every burst in flight
    function void reset();
      obj_base = {8'hff, 32'hffff_f800};
      foreach (bursts[k]) if (!bursts[k].done) bursts[k].lost = 1;
      bursts.delete();
      shadow.delete();
      open_reads.delete();
      writes_in_flight.delete();
      logged_always = 0;
      logged_maybe = 0;
      logged.delete();
    endfunction

    function void know(int unsigned index, obj_mode_e mode, count_t count, count_t limit,
                       ring_idx_t head = '0, domain_t domain = '0);
      shadow[index] = '{mode: mode, generation: 1'b0, count: count, limit: limit,
                        head: mode == MODE_RING ? head : '0, domain: domain};
    endfunction

    // A burst takes the domain of its ID when its AW or AR is accepted. A write beat is seen
    // at AW or later, and the bench remaps no ID between the two.
    function void take_domain(dma_burst b);
      if (b.domain_taken) return;
      b.domain = env.model.dma_domain[b.ax.id];
      b.domain_taken = 1;
    endfunction

    function void forget(int unsigned index);
      if (shadow.exists(index)) shadow.delete(index);
    endfunction

    function bit known(int unsigned index);
      return shadow.exists(index);
    endfunction

    function bit in_window(addr_t addr);
      return addr[AddrWidth-1:ObjWindowOffsetWidth] == obj_base[AddrWidth-1:ObjWindowOffsetWidth];
    endfunction

    function int unsigned index_of(addr_t addr);
      return int'(addr[ObjWindowOffsetWidth-1:3]);
    endfunction

    function logic [AxiDataWidth-1:0] read_format(dma_object_t state);
      return {state.head, 10'h0, state.mode[2], 2'b00, state.mode[1:0], state.generation, state.count};
    endfunction

    function void log_error(addr_t addr, bit certain);
      logged.push_back('{ERR_DOORBELL, source_t'(0), tag_t'(0), addr});
      if (certain) logged_always++;
      else logged_maybe++;
    endfunction

    // Beat addresses and the fate of each beat that the port itself decides
    function dma_burst new_burst(int channel, bit write, axi_ax_t ax,
                                 logic [AxiDataWidth-1:0] data[$], logic [AxiStrbWidth-1:0] strb[$]);
      dma_burst b = new();
      int unsigned bytes = 1 << ax.size;
      bit bad_type = axi_burst_e'(ax.burst) != AXI_BURST_INCR && axi_burst_e'(ax.burst) != AXI_BURST_FIXED;
      bit bad_size = ax.size != 3'd2 && ax.size != 3'd3;

      b.serial = ++serial;
      b.channel = channel;
      b.write = write;
      b.ax = ax;
      b.data = data;
      b.strb = strb;
      b.refused = AXI_RESP_OKAY;
      if (bad_type || bad_size) b.refused = AXI_RESP_SLVERR;
      if (!in_window(ax.addr)) b.refused = AXI_RESP_DECERR;

      for (int unsigned i = 0; i < b.beats(); i++) begin
        addr_t addr = ax.addr;
        if (axi_burst_e'(ax.burst) == AXI_BURST_INCR && i > 0)
          addr = (ax.addr & ~addr_t'(bytes - 1)) + addr_t'(i * bytes);
        b.beat_addr.push_back(addr);
        b.beat_sent.push_back(0);
        b.beat_cycle.push_back(0);
        b.fail.push_back(FAIL_NEVER);
        b.read_known.push_back(0);
        b.read_data.push_back('0);
        b.handle.push_back(0);
        // An INCR burst may run past the end of a window whose base has bit 11 clear
        if (b.refused != AXI_RESP_OKAY) b.kind.push_back(BEAT_IGNORE);
        else if (!in_window(addr)) b.kind.push_back(BEAT_FAIL);
        else if (!write) b.kind.push_back(index_of(addr) < NumObjects ? BEAT_APPLY : BEAT_FAIL);
        else if (index_of(addr) >= NumObjects || (strb[i][3:0] != 4'h0 && strb[i][3:0] != 4'hf))
          b.kind.push_back(BEAT_FAIL);
        else if (strb[i][3:0] == 4'h0) b.kind.push_back(BEAT_IGNORE);
        else b.kind.push_back(BEAT_APPLY);
      end

      if (b.refused != AXI_RESP_OKAY) begin
        log_error(ax.addr, 1);
        bursts_refused++;
      end
      bursts[b.serial] = b;
      return b;
    endfunction

    // A write beat reaches the port once its AW and its W are both transferred. Beats of one
    // port apply in this order, so the shadow of a known object follows them.
    function void write_beat(dma_burst b, int unsigned i, longint unsigned cycle);
      int unsigned index = index_of(b.beat_addr[i]);
      logic [31:0] amount = b.data[i][31:0];
      take_domain(b);
      b.beat_cycle[i] = cycle;
      case (b.kind[i])
        BEAT_FAIL: begin
          log_error(b.beat_addr[i], 1);
          b.fail[i] = FAIL_ALWAYS;
          return;
        end
        BEAT_IGNORE: return;
        default: ;
      endcase

      b.handle[i] = env.model.dbl_write(index, amount, cycle, b.domain);
      writes_in_flight[index] = writes_in_flight.exists(index) ? writes_in_flight[index] + 1 : 1;
      if (open_reads.exists(index))
        foreach (open_reads[index][k])
          if (bursts.exists(open_reads[index][k]))
            foreach (bursts[open_reads[index][k]].beat_addr[j])
              if (index_of(bursts[open_reads[index][k]].beat_addr[j]) == index)
                bursts[open_reads[index][k]].read_known[j] = 0;

      if (!shadow.exists(index)) begin
        b.fail[i] = FAIL_MAYBE;
        log_error(b.beat_addr[i], 0);
        return;
      end

      // A beat of another domain fails without a log
      if (shadow[index].domain != b.domain) begin
        b.fail[i] = FAIL_ALWAYS;
        return;
      end
      case (shadow[index].mode)
        MODE_CREDIT, MODE_RING: begin
          if (33'(shadow[index].count) + 33'(amount) > 33'(shadow[index].limit))
            b.fail[i] = FAIL_ALWAYS;
          else shadow[index].count += amount;
        end
        MODE_FLAG: shadow[index].count = 32'(amount[0]);
        MODE_BARRIER: begin
          if (shadow[index].count + 1 >= shadow[index].limit) begin
            shadow[index].count = '0;
            shadow[index].generation = ~shadow[index].generation;
          end else begin
            shadow[index].count++;
          end
        end
        default: b.fail[i] = FAIL_ALWAYS;
      endcase
      if (b.fail[i] == FAIL_ALWAYS) log_error(b.beat_addr[i], 1);
    endfunction

    // Read beats take the state at AR. A write beat to the same object before the data
    // comes back makes the order free, and the value is then not checked.
    function void read_accepted(dma_burst b, longint unsigned cycle);
      b.aw_cycle = cycle;
      b.aw_done = 1;
      take_domain(b);
      if (b.refused != AXI_RESP_OKAY) return;
      foreach (b.beat_addr[i]) begin
        int unsigned index = index_of(b.beat_addr[i]);
        if (b.kind[i] != BEAT_APPLY) begin
          log_error(b.beat_addr[i], 1);
          continue;
        end
        b.handle[i] = env.model.dbl_read(index, cycle, b.domain);
        if (shadow.exists(index) && shadow[index].domain != b.domain) begin
          b.read_known[i] = 1;
          b.read_data[i] = '0;
          b.fail[i] = FAIL_ALWAYS;
        end else if (shadow.exists(index) && !(writes_in_flight.exists(index) && writes_in_flight[index] > 0)) begin
          b.read_known[i] = 1;
          b.read_data[i] = read_format(shadow[index]);
          if (shadow[index].mode == MODE_OFF) begin
            b.fail[i] = FAIL_ALWAYS;
            log_error(b.beat_addr[i], 1);
          end
        end else begin
          b.fail[i] = FAIL_MAYBE;
          log_error(b.beat_addr[i], 0);
        end
        open_reads[index].push_back(b.serial);
      end
    endfunction

    function void close_reads(dma_burst b);
      foreach (b.beat_addr[i]) begin
        int unsigned index = index_of(b.beat_addr[i]);
        if (!open_reads.exists(index)) continue;
        foreach (open_reads[index][k])
          if (open_reads[index][k] == b.serial) begin
            open_reads[index].delete(k);
            break;
          end
      end
    endfunction

    // The object model settles each beat that reached the engine. Where the test also knows
    // the object, both must agree.
    function void settle_write(dma_burst b, int unsigned i, output string problem);
      int verdict = env.model.dbl_write_result(b.handle[i]);
      dma_fail_e model_fail = verdict == 2 ? FAIL_ALWAYS : verdict == 1 ? FAIL_MAYBE : FAIL_NEVER;
      problem = "";
      if (!known(index_of(b.beat_addr[i])) || b.fail[i] == FAIL_MAYBE) b.fail[i] = model_fail;
      else if (model_fail != FAIL_MAYBE && model_fail != b.fail[i])
        problem = $sformatf("beat %0d of the %s: the object model says %s, the test %s", i, b.text(),
                            model_fail.name(), b.fail[i].name());
    endfunction

    function void check_b(dma_burst b, axi_b_t rsp, longint unsigned cycle, output string problem);
      bit certain = 0;
      bit possible = 0;
      bit port_failed = 0;
      int unsigned handles[$];
      string disagree = "";
      problem = "";
      b.done = 1;
      b.done_cycle = cycle;
      b.resp = rsp.resp;
      foreach (b.kind[i]) begin
        if (b.kind[i] == BEAT_APPLY && b.handle[i] != 0) begin
          int unsigned index = index_of(b.beat_addr[i]);
          string text;
          if (writes_in_flight.exists(index) && writes_in_flight[index] > 0) writes_in_flight[index]--;
          settle_write(b, i, text);
          if (text != "" && disagree == "") disagree = text;
          handles.push_back(b.handle[i]);
        end
        if (b.fail[i] == FAIL_ALWAYS) certain = 1;
        if (b.fail[i] == FAIL_MAYBE) possible = 1;
        if (b.kind[i] == BEAT_FAIL) port_failed = 1;
      end

      // A beat that the port fails itself explains SLVERR, so it says nothing about the others
      if (handles.size() > 0) begin
        if (rsp.resp == AXI_RESP_SLVERR && port_failed) foreach (handles[i]) env.model.obj_release(handles[i]);
        else env.model.dbl_burst_seen(handles, rsp.resp == AXI_RESP_SLVERR);
      end
      if (rsp.resp == AXI_RESP_SLVERR) bursts_failed++;

      if (rsp.id != b.ax.id)
        problem = $sformatf("B with ID %0d where the %s, oldest in AW order, has ID %0d", rsp.id,
                            b.text(), b.ax.id);
      else if (b.beats_sent != b.beats() || !b.aw_done)
        problem = $sformatf("B for the %s before its AW and all of its %0d W beats (%0d seen)",
                            b.text(), b.beats(), b.beats_sent);
      else if (b.refused != AXI_RESP_OKAY) begin
        if (rsp.resp != b.refused)
          problem = $sformatf("B %s for the refused %s, expected %s", rsp.resp.name(), b.text(),
                              b.refused.name());
      end else if (certain && rsp.resp != AXI_RESP_SLVERR)
        problem = $sformatf("B %s for the %s, which has a failing beat", rsp.resp.name(), b.text());
      else if (!certain && !possible && rsp.resp != AXI_RESP_OKAY)
        problem = $sformatf("B %s for the %s, every beat applies", rsp.resp.name(), b.text());
      else if (rsp.resp != AXI_RESP_OKAY && rsp.resp != AXI_RESP_SLVERR)
        problem = $sformatf("B %s for the %s", rsp.resp.name(), b.text());
      else if (disagree != "")
        problem = disagree;
    endfunction

    function void check_r(dma_burst b, axi_r_t rsp, longint unsigned cycle, output string problem);
      int unsigned i = b.beats_returned;
      bit last = i == b.beats() - 1;
      axi_resp_e expected;
      problem = "";
      b.rdata.push_back(rsp.data);
      b.rresp.push_back(rsp.resp);
      b.beats_returned++;
      if (last) begin
        b.done = 1;
        b.done_cycle = cycle;
        close_reads(b);
      end
      if (b.handle[i] != 0) env.model.dbl_read_seen(b.handle[i], rsp.resp == AXI_RESP_SLVERR, rsp.data);

      if (rsp.id != b.ax.id) begin
        problem = $sformatf("R beat %0d with ID %0d where the %s, oldest in AR order, has ID %0d", i,
                            rsp.id, b.text(), b.ax.id);
        return;
      end
      if (rsp.last != last) begin
        problem = $sformatf("R beat %0d of the %s has RLAST %0b", i, b.text(), rsp.last);
        return;
      end
      if (b.refused != AXI_RESP_OKAY) begin
        if (rsp.resp != b.refused || rsp.data != '0)
          problem = $sformatf("R beat %0d of the refused %s: %s data %016h, expected %s data 0", i,
                              b.text(), rsp.resp.name(), rsp.data, b.refused.name());
        return;
      end
      if (b.kind[i] == BEAT_FAIL || b.fail[i] == FAIL_ALWAYS) expected = AXI_RESP_SLVERR;
      else expected = AXI_RESP_OKAY;
      if (b.fail[i] == FAIL_MAYBE) begin
        if (rsp.resp == AXI_RESP_SLVERR && rsp.data != '0)
          problem = $sformatf("R beat %0d of the %s: SLVERR with data %016h", i, b.text(), rsp.data);
        else if (rsp.resp != AXI_RESP_SLVERR && rsp.resp != AXI_RESP_OKAY)
          problem = $sformatf("R beat %0d of the %s: %s", i, b.text(), rsp.resp.name());
        return;
      end
      if (rsp.resp != expected) begin
        problem = $sformatf("R beat %0d of the %s (object %0d): %s, expected %s", i, b.text(),
                            index_of(b.beat_addr[i]), rsp.resp.name(), expected.name());
        return;
      end
      if (expected == AXI_RESP_SLVERR) begin
        if (rsp.data != '0)
          problem = $sformatf("R beat %0d of the %s: SLVERR with data %016h", i, b.text(), rsp.data);
        return;
      end
      if (b.read_known[i]) reads_known++;
      if (b.read_known[i] && rsp.data != b.read_data[i])
        problem = $sformatf("R beat %0d of the %s (object %0d): data %016h, expected %016h", i,
                            b.text(), index_of(b.beat_addr[i]), rsp.data, b.read_data[i]);
    endfunction
  endclass

  dma_ref_model dma = new();
