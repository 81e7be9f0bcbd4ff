// Bench state, request generation and the transaction-level reference model

package tb_pkg;
  import asu_pkg::*;

  // Bench geometry
  parameter int unsigned NumCores = 8;
  parameter int unsigned DirectedPort = NumCores;
  parameter int unsigned NumRequesters = NumCores + 1;
  parameter int unsigned NumCachingCores = 2;
  parameter int unsigned FirstTransferEdge = 4;
  parameter int unsigned MaxErrorPrints = 30;

  // Object record word as the specification lays it out: 116 data bits with the domain in
  // bits 115 and 114, check bits 123 to 116, and 4 unused bits above the codeword
  parameter int unsigned EccWordBits = 128;
  parameter int unsigned EccCodeBits = 124;
  parameter int unsigned EccDataBits = 116;
  parameter int unsigned EccDomainLow = 114;

  // ECC_INJECT: ARM alone flips check bits 0 and 1
  parameter logic [31:0] EccInjectArm = 32'h1;

  function automatic logic [31:0] ecc_inject_value(bit use_a, int unsigned bit_a, bit use_b = 0,
                                                   int unsigned bit_b = 0);
    return {9'h0, 7'(bit_b), 1'b0, 7'(bit_a), 5'h0, use_b, use_a, 1'b1};
  endfunction

  // Word bits an ECC_INJECT value flips
  function automatic logic [EccWordBits-1:0] ecc_inject_mask(logic [31:0] value);
    logic [EccWordBits-1:0] mask = '0;
    if (!value[1] && !value[2]) begin
      mask[EccDataBits] = 1'b1;
      mask[EccDataBits+1] = 1'b1;
    end else begin
      if (value[1]) mask[value[14:8]] = ~mask[value[14:8]];
      if (value[2]) mask[value[22:16]] = ~mask[value[22:16]];
    end
    return mask;
  endfunction

  // Outcome at the next read: the unused bits count for nothing
  function automatic ecc_class_e ecc_inject_class(logic [31:0] value);
    logic [EccWordBits-1:0] mask = ecc_inject_mask(value);
    int unsigned flips = 0;
    for (int b = 0; b < EccCodeBits; b++) flips += mask[b];
    if (flips == 0) return ECC_CLEAN;
    return flips == 1 ? ECC_CORRECTED : ECC_UNCORRECTABLE;
  endfunction

  function automatic domain_t ecc_inject_domain_flip(logic [31:0] value);
    logic [EccWordBits-1:0] mask = ecc_inject_mask(value);
    return domain_t'(mask[EccDomainLow+:2]);
  endfunction

  typedef logic [LineAddrWidth+WordIdxWidth-1:0] word_addr_t;

  function automatic word_addr_t word_addr(line_t line, word_idx_t word);
    return {line, word};
  endfunction

  function automatic line_t addr_line(addr_t addr);
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic word_idx_t addr_word(addr_t addr);
    return addr[LineOffsetWidth-1:3];
  endfunction

  function automatic addr_t make_addr(line_t line, word_idx_t word, logic upper);
    return {line, word, upper, 2'b00};
  endfunction

  // Operations the random generator draws from
  typedef enum int {
    GEN_SWAP,
    GEN_ADD,
    GEN_XOR,
    GEN_AND,
    GEN_OR,
    GEN_MIN,
    GEN_MAX,
    GEN_MINU,
    GEN_MAXU,
    GEN_CAS,
    NumGenOps
  } gen_op_e;

  // One request as a requester sends it. A 64-bit CAS keeps both values.
  typedef struct {
    int unsigned serial;
    int requester;
    logic [4:0] opcode;
    size_e size;
    addr_t addr;
    data_t data;
    data_t data_new;
    arg_t arg;
    source_t source;
    tag_t tag;
  } tb_req_t;

  // One beat on the request channel. hold_next keeps the channel for the next beat.
  typedef struct {
    core_req_t beat;
    bit hold_next;
    bit generated;
  } tb_beat_t;

  // A response as handed back to its requester
  typedef struct {
    core_rsp_t rsp;
    tb_req_t req;
    longint unsigned cycle;
  } tb_answer_t;

  typedef enum int {
    RETRY_NEVER,
    RETRY_MAYBE,
    RETRY_ALWAYS
  } retry_rule_e;

  // Expected outcome of one accepted request
  typedef struct {
    tb_req_t req;
    bit error;
    err_code_e code;
    retry_rule_e retry;
    bit cap_retry;
    domain_t domain;
    bit must_retry;
    bit counted_low;
    bit counted_high;
    bit on_line;
    int unsigned window_low;
    longint unsigned accept_cycle;
  } pending_t;

  typedef struct {
    err_code_e code;
    source_t source;
    tag_t tag;
    addr_t addr;
  } err_record_t;

  // One ownership epoch of the ASU on a line, as the home saw it
  typedef struct {
    word_idx_t word;
    data_t grant;
    bit closed;
    data_t returned;
  } epoch_t;

  // A possible position in the epoch list of a line and the value reached there
  typedef struct {
    int epoch;
    data_t value;
    int unsigned operations;
  } candidate_t;

  // Initial memory contents, shared by the home and the model. Half of the words start
  // next to a sign or half-word boundary so that MIN, MAX and 32-bit results vary.
  function automatic data_t initial_word(data_t seed, word_addr_t address);
    data_t x;
    x = seed ^ (64'(address) * 64'h9e37_79b9_7f4a_7c15);
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    case (address[1:0])
      2'd0: return x;
      2'd1: return {32'(x[31] ? 32'hffff_ffff : 32'h0), x[31:0]};
      2'd2: return {x[63:32], 32'h0000_0000};
      default: return {32'h0000_0001, x[31:0]};
    endcase
  endfunction

  function automatic data_t sign_extend32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // RISC-V AMO and Zacas semantics on one 8-byte word
  function automatic void amo_apply(input tb_req_t req, input data_t word, output data_t response,
                                    output data_t new_word);
    logic [31:0] old32;
    logic [31:0] operand32;
    logic [31:0] result32;
    data_t result64;
    if (req.size == SIZE_64) begin
      case (req.opcode)
        OP_AMO_SWAP: result64 = req.data;
        OP_AMO_ADD: result64 = word + req.data;
        OP_AMO_XOR: result64 = word ^ req.data;
        OP_AMO_AND: result64 = word & req.data;
        OP_AMO_OR: result64 = word | req.data;
        OP_AMO_MIN: result64 = ($signed(word) < $signed(req.data)) ? word : req.data;
        OP_AMO_MAX: result64 = ($signed(word) > $signed(req.data)) ? word : req.data;
        OP_AMO_MINU: result64 = (word < req.data) ? word : req.data;
        OP_AMO_MAXU: result64 = (word > req.data) ? word : req.data;
        OP_CAS: result64 = (word == req.data) ? req.data_new : word;
        default: result64 = word;
      endcase
      response = word;
      new_word = result64;
    end else begin
      old32 = req.addr[2] ? word[63:32] : word[31:0];
      operand32 = req.data[31:0];
      case (req.opcode)
        OP_AMO_SWAP: result32 = operand32;
        OP_AMO_ADD: result32 = old32 + operand32;
        OP_AMO_XOR: result32 = old32 ^ operand32;
        OP_AMO_AND: result32 = old32 & operand32;
        OP_AMO_OR: result32 = old32 | operand32;
        OP_AMO_MIN: result32 = ($signed(old32) < $signed(operand32)) ? old32 : operand32;
        OP_AMO_MAX: result32 = ($signed(old32) > $signed(operand32)) ? old32 : operand32;
        OP_AMO_MINU: result32 = (old32 < operand32) ? old32 : operand32;
        OP_AMO_MAXU: result32 = (old32 > operand32) ? old32 : operand32;
        OP_CAS: result32 = (old32 == req.data[31:0]) ? req.data[63:32] : old32;
        default: result32 = old32;
      endcase
      response = sign_extend32(old32);
      new_word = req.addr[2] ? {result32, word[31:0]} : {word[63:32], result32};
    end
  endfunction

  function automatic string op_name(logic [4:0] opcode);
    case (opcode)
      OP_AMO_SWAP: return "SWAP";
      OP_AMO_ADD: return "ADD";
      OP_AMO_XOR: return "XOR";
      OP_AMO_AND: return "AND";
      OP_AMO_OR: return "OR";
      OP_AMO_MIN: return "MIN";
      OP_AMO_MAX: return "MAX";
      OP_AMO_MINU: return "MINU";
      OP_AMO_MAXU: return "MAXU";
      OP_CAS: return "CAS";
      OP_CAS_NEW: return "CAS_NEW";
      OP_ARM: return "ARM";
      default: return $sformatf("op%02h", opcode);
    endcase
  endfunction

  function automatic string req_text(tb_req_t req);
    return $sformatf("%s%0d addr %010h data %016h%s src %0d tag %0d", op_name(req.opcode),
                     req.size == SIZE_64 ? 64 : 32, req.addr, req.data,
                     (req.opcode == OP_CAS && req.size == SIZE_64) ?
                         $sformatf(" new %016h", req.data_new) : "", req.source, req.tag);
  endfunction

  function automatic bit is_memory_opcode(logic [4:0] opcode);
    return opcode <= 5'(OP_ARM);
  endfunction

  function automatic bit is_object_opcode(logic [4:0] opcode);
    return opcode >= 5'(OP_OBJ_POST) && opcode <= 5'(OP_OBJ_READ);
  endfunction

  `include "tb_obj_types.svh"

  // Reference model
  //
  // Memory words are checked per line against the ownership epochs that the home
  // records. A line keeps a set of candidates (epoch, value) because an operation
  // that leaves the value unchanged may belong to either side of an epoch boundary.
  class asu_ref_model;
    // Configuration mirror
    addr_t mem_base;
    addr_t mem_mask;
    addr_t obj_base;
    int unsigned quota;
    bit monitors_built = 1;

    // Requests. A broken CAS pair may leave two refused beats with one source and tag,
    // so refused requests wait in their own queue per key.
    pending_t pending[int unsigned];
    pending_t refused[int unsigned][$];
    int unsigned line_order[line_t][$];
    int unsigned quota_low[NumSources];
    int unsigned quota_high[NumSources];
    bit cas_held;
    core_req_t cas_first;
    int cas_requester;
    int unsigned serial;

    // The quota decision of the last request may still be open, because the request is
    // decoded at some cycle between its transfer and the next transfer on the channel
    bit window_open;
    int unsigned window_key;

    // Memory
    data_t seed;
    epoch_t epochs[line_t][$];
    candidate_t candidates[line_t][$];
    data_t image[word_addr_t];

    // Error log
    err_record_t errors_logged[$];
    int unsigned error_total;

    // Statistics
    int unsigned ok_responses;
    int unsigned retry_responses;
    int unsigned error_responses;

    // Failures, collected by the bench
    int unsigned failures;
    string failure_text[$];

    `include "tb_model_obj.svh"
    `include "tb_model_mon.svh"
    `include "tb_model_domain.svh"
    `include "tb_model_ecc.svh"

    function new();
      reset();
    endfunction

    function void reset();
      mem_base = '0;
      mem_mask = '0;
      obj_base = {8'hff, 32'hffff_f800};
      quota = QuotaReset;
      pending.delete();
      refused.delete();
      line_order.delete();
      foreach (quota_low[s]) begin
        quota_low[s] = 0;
        quota_high[s] = 0;
      end
      cas_held = 0;
      window_open = 0;
      epochs.delete();
      candidates.delete();
      image.delete();
      errors_logged.delete();
      error_total = 0;
      obj_reset();
      mon_reset();
      dom_reset();
      ecc_reset();
    endfunction

    function void fail(string text);
      failures++;
      failure_text.push_back(text);
    endfunction

    function int unsigned key(source_t source, tag_t tag);
      return {source, tag};
    endfunction

    function int unsigned quota_limit();
      return (quota > NumTrackers) ? NumTrackers : quota;
    endfunction

    // Decode checks in the order of the specification, without pairing
    function err_code_e decode(logic [4:0] opcode, size_e size, addr_t addr);
      bit object_hit;
      bit memory_hit;
      if (!is_memory_opcode(opcode) && !is_object_opcode(opcode)) return ERR_OPCODE;
      object_hit = addr[AddrWidth-1:ObjWindowOffsetWidth] == obj_base[AddrWidth-1:ObjWindowOffsetWidth];
      memory_hit = !object_hit && (((addr ^ mem_base) & mem_mask) == '0);
      if (!object_hit && !memory_hit) return ERR_ADDR;
      if ((object_hit && is_memory_opcode(opcode)) || (memory_hit && is_object_opcode(opcode)))
        return ERR_WINDOW;
      if (is_object_opcode(opcode)) begin
        if (size != SIZE_64 || addr[2:0] != 3'b000) return ERR_ALIGN;
      end else if (size == SIZE_64 ? (addr[2:0] != 3'b000) : (addr[1:0] != 2'b00)) begin
        return ERR_ALIGN;
      end
      return ERR_NONE;
    endfunction

    function bit address_is_memory(addr_t addr);
      return decode(OP_AMO_ADD, SIZE_64, {addr[AddrWidth-1:3], 3'b000}) == ERR_NONE;
    endfunction

    // One call per accepted request beat
    function void accept_beat(core_req_t b, int requester, longint unsigned cycle,
                              int same_edge_key);
      tb_req_t req;
      err_code_e code;

      close_window(same_edge_key);
      if (cas_held) begin
        cas_held = 0;
        if (b.opcode == OP_CAS_NEW && b.addr == cas_first.addr && b.size == cas_first.size &&
            b.source == cas_first.source && b.tag == cas_first.tag) begin
          req = beat_request(cas_first, cas_requester);
          req.data_new = b.data;
          accept_request(req, cycle, same_edge_key);
          return;
        end
        code = decode(cas_first.opcode, cas_first.size, cas_first.addr);
        accept_error(beat_request(cas_first, cas_requester), code == ERR_NONE ? ERR_CAS_BEAT : code,
                     cycle);
      end

      if (b.opcode == OP_CAS && b.size == SIZE_64) begin
        cas_held = 1;
        cas_first = b;
        cas_requester = requester;
        return;
      end

      if (b.opcode == OP_CAS_NEW) begin
        accept_error(beat_request(b, requester), ERR_CAS_BEAT, cycle);
        return;
      end

      accept_request(beat_request(b, requester), cycle, same_edge_key);
    endfunction

    function tb_req_t beat_request(core_req_t b, int requester);
      tb_req_t req;
      req.serial = serial++;
      req.requester = requester;
      req.opcode = b.opcode;
      req.size = b.size;
      req.addr = b.addr;
      req.data = b.data;
      req.data_new = '0;
      req.arg = b.arg;
      req.source = b.source;
      req.tag = b.tag;
      return req;
    endfunction

    function void close_window(int same_edge_key);
      int unsigned low;
      if (!window_open) return;
      window_open = 0;
      if (!pending.exists(window_key)) return;
      low = quota_low[pending[window_key].req.source];
      if (freed_at_edge(same_edge_key, pending[window_key].req.source, 1)) low--;
      if (low < pending[window_key].window_low) pending[window_key].window_low = low;
      if (pending[window_key].retry == RETRY_MAYBE && pending[window_key].window_low >= quota_limit())
        pending[window_key].retry = RETRY_ALWAYS;
    endfunction

    // A response transferred at the accepting edge no longer counts for the request
    function bit freed_at_edge(int same_edge_key, source_t source, bit low);
      if (same_edge_key < 0 || !pending.exists(same_edge_key)) return 0;
      if (pending[same_edge_key].req.source != source) return 0;
      return low ? pending[same_edge_key].counted_low : pending[same_edge_key].counted_high;
    endfunction

    function void add_pending(pending_t entry);
      int unsigned k = key(entry.req.source, entry.req.tag);
      if (pending.exists(k) || (!entry.error && refused.exists(k)))
        fail($sformatf("request reuses source %0d tag %0d while it is outstanding",
                       entry.req.source, entry.req.tag));
      if (entry.error) refused[k].push_back(entry);
      else pending[k] = entry;
    endfunction

    function int unsigned outstanding();
      int unsigned n = pending.size() + obj_key_op.size();
      foreach (refused[k]) n += refused[k].size();
      return n;
    endfunction

    function void accept_error(tb_req_t req, err_code_e code, longint unsigned cycle);
      pending_t entry;
      entry.req = req;
      entry.error = 1;
      entry.code = code;
      entry.retry = RETRY_NEVER;
      entry.cap_retry = 0;
      entry.domain = src_domain[req.source];
      entry.must_retry = 0;
      entry.counted_low = 0;
      entry.counted_high = 0;
      entry.on_line = 0;
      entry.accept_cycle = cycle;
      add_pending(entry);
      errors_logged.push_back('{code, req.source, req.tag, req.addr});
      error_total++;
    endfunction

    function void accept_request(tb_req_t req, longint unsigned cycle, int same_edge_key);
      pending_t entry;
      err_code_e code = decode(req.opcode, req.size, req.addr);
      int unsigned low;
      int unsigned high;
      line_t line = addr_line(req.addr);

      if (code == ERR_NONE && is_object_opcode(req.opcode)) begin
        obj_accept_core(req, cycle);
        return;
      end
      if (code != ERR_NONE) begin
        accept_error(req, code, cycle);
        return;
      end

      // The count at the accepting edge. A request that waits in ingress behind a full
      // tracker is decoded later, so a refusal is only certain when the count stays at the
      // quota until the next transfer on the channel.
      low = quota_low[req.source];
      high = quota_high[req.source];
      if (freed_at_edge(same_edge_key, req.source, 1)) low--;
      if (freed_at_edge(same_edge_key, req.source, 0)) high--;

      entry.req = req;
      entry.error = 0;
      entry.code = ERR_NONE;
      entry.must_retry = 0;
      entry.accept_cycle = cycle;
      if (quota_limit() == 0 || low >= quota_limit()) entry.retry = RETRY_ALWAYS;
      else if (high < quota_limit()) entry.retry = RETRY_NEVER;
      else entry.retry = RETRY_MAYBE;

      // Only the end of the window decides that the request was refused
      if (entry.retry == RETRY_ALWAYS && quota_limit() != 0) entry.retry = RETRY_MAYBE;
      entry.window_low = low;

      // A domain at its tracker cap gets RETRY too, so such a request never surely counts
      entry.domain = src_domain[req.source];
      entry.cap_retry = dom_trk_may_refuse(entry.domain);
      dom_trk_open[entry.domain]++;

      entry.counted_low = entry.retry == RETRY_NEVER && !entry.cap_retry;
      entry.counted_high = entry.retry != RETRY_ALWAYS;
      entry.on_line = entry.retry != RETRY_ALWAYS;
      if (req.opcode == OP_ARM) mon_accept(entry);
      if (entry.counted_low) quota_low[req.source]++;
      if (entry.counted_high) quota_high[req.source]++;
      if (entry.on_line) line_order[line].push_back(key(req.source, req.tag));
      add_pending(entry);
      if (entry.retry == RETRY_MAYBE) begin
        window_open = 1;
        window_key = key(req.source, req.tag);
      end
    endfunction

    // One call per response, returning its requester or -1 for a response nobody expects
    function int check_response(core_rsp_t rsp, output tb_req_t req_out);
      int unsigned k = key(rsp.source, rsp.tag);
      pending_t entry;
      line_t line;

      if (obj_owns(k)) return obj_response(rsp, req_out);
      if (refused.exists(k) && (rsp.status == ST_ERROR || !pending.exists(k))) begin
        entry = refused[k].pop_front();
        if (refused[k].size() == 0) refused.delete(k);
      end else if (pending.exists(k)) begin
        entry = pending[k];
        pending.delete(k);
      end else begin
        fail($sformatf("response for source %0d tag %0d, which has no request outstanding",
                       rsp.source, rsp.tag));
        return -1;
      end
      req_out = entry.req;
      line = addr_line(entry.req.addr);

      if (entry.error) begin
        error_responses++;
        if (rsp.status != ST_ERROR || rsp.data != '0)
          fail($sformatf("%s: expected ERROR (%s) data 0, seen %s data %016h",
                         req_text(entry.req), entry.code.name(), rsp.status.name(), rsp.data));
        return entry.req.requester;
      end

      if (entry.counted_low) quota_low[entry.req.source]--;
      if (entry.counted_high) quota_high[entry.req.source]--;
      dom_trk_open[entry.domain]--;
      if (window_open && k != window_key && pending.exists(window_key) &&
          pending[window_key].req.source == entry.req.source &&
          quota_low[entry.req.source] < pending[window_key].window_low)
        pending[window_key].window_low = quota_low[entry.req.source];
      if (window_open && k == window_key) window_open = 0;
      if (entry.on_line && rsp.status == ST_OK) check_line_order(line, k, entry.req);
      if (entry.on_line) remove_from_line(line, k);
      if (entry.req.opcode == OP_ARM) begin
        mon_answer(entry, rsp);
        return entry.req.requester;
      end

      case (rsp.status)
        ST_RETRY: begin
          retry_responses++;
          if (entry.retry == RETRY_NEVER && !entry.cap_retry)
            fail($sformatf("%s: RETRY while the source held fewer than QUOTA=%0d requests%s",
                           req_text(entry.req), quota,
                           dom_trk_capped(entry.domain) ?
                               $sformatf(" and domain %0d fewer than its tracker cap %0d", entry.domain,
                                         dom_limit[entry.domain].tracker) : ""));
          if (rsp.data != '0) fail($sformatf("%s: RETRY with data %016h", req_text(entry.req), rsp.data));
        end
        ST_OK: begin
          ok_responses++;
          if (entry.retry == RETRY_MAYBE && entry.window_low >= quota_limit()) entry.retry = RETRY_ALWAYS;
          if (entry.retry == RETRY_ALWAYS || entry.must_retry)
            fail($sformatf("%s: OK where RETRY was due (source at QUOTA=%0d)",
                           req_text(entry.req), quota));
          check_value(line, entry.req, rsp.data);
          mon_atomic_done(line, entry.req, rsp.data);
        end
        default:
          fail($sformatf("%s: unexpected status %s data %016h", req_text(entry.req),
                         rsp.status.name(), rsp.data));
      endcase
      return entry.req.requester;
    endfunction

    function void remove_from_line(line_t line, int unsigned k);
      if (!line_order.exists(line)) return;
      foreach (line_order[line][i]) begin
        if (line_order[line][i] == k) begin
          line_order[line].delete(i);
          break;
        end
      end
      if (line_order[line].size() == 0) line_order.delete(line);
    endfunction

    // Every request of the line accepted earlier must already be answered, except
    // one that may still be refused with RETRY
    function void check_line_order(line_t line, int unsigned k, tb_req_t req);
      if (!line_order.exists(line)) return;
      foreach (line_order[line][i]) begin
        int unsigned earlier = line_order[line][i];
        if (earlier == k) break;
        if (pending[earlier].retry != RETRY_NEVER || pending[earlier].cap_retry)
          pending[earlier].must_retry = 1;
        else
          fail($sformatf("%s answered before %s, which arrived earlier on line %09h",
                         req_text(req), req_text(pending[earlier].req), line));
      end
    endfunction

    // Candidates reachable without an operation: across closed epochs whose
    // released value is the value reached
    function void closure(line_t line, ref candidate_t list[$]);
      candidate_t start;
      candidate_t c;
      int n = epochs.exists(line) ? epochs[line].size() : 0;
      list.delete();
      if (candidates.exists(line)) list = candidates[line];
      else begin
        start.epoch = -1;
        start.value = '0;
        start.operations = 0;
        list.push_back(start);
      end
      for (int i = 0; i < list.size(); i++) begin
        int next = list[i].epoch + 1;
        if (next >= n) continue;
        if (list[i].epoch >= 0) begin
          if (!epochs[line][list[i].epoch].closed) continue;
          if (epochs[line][list[i].epoch].returned != list[i].value) continue;
        end
        c.epoch = next;
        c.value = epochs[line][next].grant;
        c.operations = 0;
        add_candidate(list, c);
      end
    endfunction

    function void add_candidate(ref candidate_t list[$], input candidate_t c);
      foreach (list[i]) if (list[i].epoch == c.epoch && list[i].value == c.value) return;
      list.push_back(c);
    endfunction

    function void check_value(line_t line, tb_req_t req, data_t response);
      candidate_t from[$];
      candidate_t to[$];
      candidate_t c;
      data_t expected;
      data_t next_value;
      string seen;

      closure(line, from);
      foreach (from[i]) begin
        if (from[i].epoch < 0) continue;
        if (epochs[line][from[i].epoch].word != addr_word(req.addr)) continue;
        amo_apply(req, from[i].value, expected, next_value);
        if (expected != response) continue;
        c.epoch = from[i].epoch;
        c.value = next_value;
        c.operations = from[i].operations + 1;
        add_candidate(to, c);
      end

      if (to.size() == 0) begin
        seen = "";
        foreach (from[i]) begin
          if (from[i].epoch < 0) continue;
          if (epochs[line][from[i].epoch].word != addr_word(req.addr)) continue;
          amo_apply(req, from[i].value, expected, next_value);
          seen = {seen, $sformatf(" %016h (epoch %0d)", expected, from[i].epoch)};
        end
        if (seen == "") begin
          foreach (from[i]) begin
            if (from[i].epoch < 0 || !epochs[line][from[i].epoch].closed) continue;
            seen = {seen, $sformatf(" epoch %0d returned %016h after reaching %016h;",
                                    from[i].epoch, epochs[line][from[i].epoch].returned,
                                    from[i].value)};
          end
          if (seen == "") seen = " no epoch of this word is open";
          fail($sformatf("%s: returned %016h, line history does not follow:%s", req_text(req),
                         response, seen));
        end else begin
          fail($sformatf("%s: returned %016h, model allows%s", req_text(req), response, seen));
        end
        return;
      end
      candidates[line] = to;
      foreach (to[i]) mon_value(line, addr_word(req.addr), to[i].value, int'(req.serial));
    endfunction

    // Home events
    function void epoch_open(line_t line, word_idx_t word, data_t grant);
      epoch_t e;
      if (epochs.exists(line) && epochs[line].size() > 0 && !epochs[line][$].closed)
        fail($sformatf("GRANT of line %09h while the previous epoch is still open", line));
      e.word = word;
      e.grant = grant;
      e.closed = 0;
      e.returned = '0;
      epochs[line].push_back(e);
      mon_value(line, word, grant);
    endfunction

    function void epoch_close(line_t line, word_idx_t word, data_t data);
      if (!epochs.exists(line) || epochs[line].size() == 0 || epochs[line][$].closed) begin
        fail($sformatf("data returned for line %09h, which the ASU does not hold", line));
        return;
      end
      if (epochs[line][$].word != word)
        fail($sformatf("line %09h returned with word %0d, granted with word %0d", line, word,
                       epochs[line][$].word));
      epochs[line][$].closed = 1;
      epochs[line][$].returned = data;
      image[word_addr(line, epochs[line][$].word)] = data;
      mon_value(line, word, data);
    endfunction

    function void core_write(line_t line, word_idx_t word, data_t data);
      image[word_addr(line, word)] = data;
      mon_value(line, word, data);
      mon_write(line);
    endfunction

    function data_t image_word(word_addr_t address);
      return image.exists(address) ? image[address] : initial_word(seed, address);
    endfunction

    // After the final flush every epoch must be closed and every line's history
    // explained by its operations
    function void final_check(bit expect_all_answered);
      candidate_t list[$];
      if (expect_all_answered && outstanding() != 0) begin
        foreach (pending[k]) begin
          fail($sformatf("%s was never answered", req_text(pending[k].req)));
          break;
        end
        fail($sformatf("%0d requests were never answered", outstanding()));
      end
      if (cas_held) fail("a 64-bit CAS first beat was left waiting for its second beat");
      if (expect_all_answered) obj_final_check();
      foreach (epochs[line]) begin
        int last = epochs[line].size() - 1;
        bit found = 0;
        if (!epochs[line][last].closed) begin
          fail($sformatf("line %09h is still held by the ASU after the flush", line));
          continue;
        end
        closure(line, list);
        foreach (list[i])
          if (list[i].epoch == last && list[i].value == epochs[line][last].returned) found = 1;
        if (!found)
          fail($sformatf("line %09h: released value %016h does not follow from the operations",
                         line, epochs[line][last].returned));
      end
    endfunction
  endclass

  // Shared bench state: knobs, requester queues, statistics and the model
  class tb_env;
    longint unsigned cycle;
    int unsigned errors;

    // Request generation
    bit generate_requests;
    int unsigned core_mask;
    int unsigned ops_per_core;
    int unsigned issued[NumRequesters];
    int unsigned outstanding[NumRequesters];
    int unsigned max_outstanding;
    int unsigned request_rate_pct;
    int unsigned op_weight[NumGenOps];
    int unsigned size64_pct;
    bit spread_sources;
    bit unit_operand;
    addr_t address_pool[$];
    bit fresh_lines;
    line_t fresh_next;
    bit resend_on_retry;
    int unsigned retry_delay_max;
    data_t last_seen[word_addr_t];
    logic [63:0] tag_busy[NumSources];

    // Requester queues
    tb_beat_t beat_queue[NumRequesters][$];
    tb_answer_t response_queue[NumRequesters][$];
    bit hold_in_reset[NumRequesters];

    // Response channel
    int unsigned rsp_ready_pct;
    bit rsp_stall;

    // Statistics
    int unsigned ok_count;
    int unsigned retry_count;
    int unsigned error_count;
    longint unsigned ok_cycles[$];
    longint unsigned last_response_cycle;
    tb_answer_t response_log[$];

    // Home knobs
    bit home_fixed;
    int unsigned home_latency;
    int unsigned home_latency_min;
    int unsigned home_latency_max;
    int unsigned home_req_ready_pct;
    int unsigned home_rel_ready_pct;
    int unsigned cache_rate_permille;
    line_t cache_lines[$];
    bit cache_stop;
    int dr2_offset;
    int unsigned dr2_remaining;
    bit grant_progress_check;
    int unsigned dr3_pct;
    bit home_freeze;
    int unsigned rel_hold_cycles;
    bit req_stall;
    line_t release_recall_line;
    int release_recall_delay;
    line_t recall_requests[$];
    longint unsigned recall_due[$];

    // Cover points
    int unsigned cover_hits[string];

    asu_ref_model model;
    data_t seed;

    function new();
      model = new();
      clear_knobs();
      cycle = 0;
      errors = 0;
      last_response_cycle = 0;
    endfunction

    function void clear_knobs();
      generate_requests = 0;
      core_mask = (1 << NumCores) - 1;
      ops_per_core = 0;
      foreach (issued[i]) begin
        issued[i] = 0;
        outstanding[i] = 0;
      end
      max_outstanding = 4;
      request_rate_pct = 50;
      foreach (op_weight[i]) op_weight[i] = 10;
      size64_pct = 50;
      spread_sources = 1;
      unit_operand = 0;
      address_pool.delete();
      fresh_lines = 0;
      fresh_next = '0;
      resend_on_retry = 1;
      retry_delay_max = 16;
      rsp_ready_pct = 100;
      rsp_stall = 0;
      home_fixed = 0;
      home_latency = 24;
      home_latency_min = 2;
      home_latency_max = 30;
      home_req_ready_pct = 100;
      home_rel_ready_pct = 100;
      cache_rate_permille = 0;
      cache_lines.delete();
      cache_stop = 0;
      dr2_offset = -1;
      dr2_remaining = 0;
      grant_progress_check = 0;
      dr3_pct = 0;
      home_freeze = 0;
      rel_hold_cycles = 0;
      req_stall = 0;
      release_recall_line = '0;
      release_recall_delay = -1;
      foreach (hold_in_reset[i]) hold_in_reset[i] = 0;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MaxErrorPrints) $display("ERROR @%0d: %s", cycle, text);
      else if (errors == MaxErrorPrints + 1) $display("ERROR: further errors not printed");
    endfunction

    function void hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    function int unsigned covered(string name);
      return cover_hits.exists(name) ? cover_hits[name] : 0;
    endfunction

    // Move the model's failures into the bench's error count
    function void collect_model_failures();
      while (model.failure_text.size() > 0) error(model.failure_text.pop_front());
    endfunction

    // Bench-wide state lost by a reset of the ASU and the home
    function void reset_traffic();
      foreach (beat_queue[i]) beat_queue[i].delete();
      foreach (response_queue[i]) response_queue[i].delete();
      foreach (outstanding[i]) outstanding[i] = 0;
      foreach (issued[i]) issued[i] = 0;
      foreach (tag_busy[s]) tag_busy[s] = '0;
      last_seen.delete();
      recall_requests.delete();
      recall_due.delete();
      model.reset();
      model.seed = seed;
    endfunction

    // Random request of the current mix
    function bit pick_tag(int requester, output source_t source, output tag_t tag);
      int unsigned choices = spread_sources ? NumSources / NumCores : 1;
      int unsigned first = $urandom_range(choices - 1);
      int unsigned start;
      int unsigned t;
      source_t s;
      for (int i = 0; i < int'(choices); i++) begin
        s = source_t'(requester + NumCores * ((first + i) % choices));
        if (&tag_busy[s]) continue;
        start = $urandom_range(63);
        for (int n = 0; n < 64; n++) begin
          t = (start + n) % 64;
          if (!tag_busy[s][t]) begin
            tag_busy[s][t] = 1'b1;
            source = s;
            tag = tag_t'(t);
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function data_t random_operand();
      case ($urandom_range(9))
        0: return '0;
        1: return '1;
        2: return 64'h8000_0000_0000_0000;
        3: return 64'h7fff_ffff_ffff_ffff;
        4: return {$urandom, 32'h8000_0000};
        5: return {$urandom, 32'h7fff_ffff};
        6: return 64'($urandom_range(16));
        7: return -64'($urandom_range(16));
        default: return {$urandom, $urandom};
      endcase
    endfunction

    function gen_op_e pick_op();
      int unsigned total = 0;
      int unsigned draw;
      foreach (op_weight[i]) total += op_weight[i];
      draw = $urandom_range(total - 1);
      foreach (op_weight[i]) begin
        if (draw < op_weight[i]) return gen_op_e'(i);
        draw -= op_weight[i];
      end
      return GEN_ADD;
    endfunction

    function bit random_request(int requester, output tb_req_t req);
      gen_op_e op = pick_op();
      line_t line;
      word_idx_t word;
      logic upper;
      addr_t base;
      word_addr_t wa;

      if (!pick_tag(requester, req.source, req.tag)) return 0;
      req.requester = requester;
      req.serial = 0;
      req.size = ($urandom_range(99) < size64_pct) ? SIZE_64 : SIZE_32;
      req.arg = arg_t'($urandom);
      if (fresh_lines) begin
        line = fresh_next;
        fresh_next++;
        word = word_idx_t'($urandom);
      end else begin
        base = address_pool[$urandom_range(address_pool.size() - 1)];
        line = addr_line(base);
        word = addr_word(base);
      end
      upper = (req.size == SIZE_32) ? 1'($urandom) : 1'b0;
      req.addr = make_addr(line, word, upper);
      req.opcode = (op == GEN_CAS) ? 5'(OP_CAS) : 5'(op);
      req.data = unit_operand ? 64'd1 : random_operand();
      req.data_new = random_operand();
      wa = word_addr(line, word);
      if (op == GEN_CAS && last_seen.exists(wa) && $urandom_range(99) < 70) begin
        if (req.size == SIZE_64) req.data = last_seen[wa];
        else req.data[31:0] = upper ? last_seen[wa][63:32] : last_seen[wa][31:0];
      end
      return 1;
    endfunction

    // Beats of one request
    function void push_request(int requester, tb_req_t req, bit generated = 0);
      tb_beat_t b;
      b.beat.opcode = opcode_e'(req.opcode);
      b.beat.size = req.size;
      b.beat.addr = req.addr;
      b.beat.data = req.data;
      b.beat.arg = req.arg;
      b.beat.source = req.source;
      b.beat.tag = req.tag;
      b.generated = generated;
      b.hold_next = req.opcode == OP_CAS && req.size == SIZE_64;
      beat_queue[requester].push_back(b);
      if (b.hold_next) begin
        b.beat.opcode = OP_CAS_NEW;
        b.beat.data = req.data_new;
        b.hold_next = 0;
        beat_queue[requester].push_back(b);
      end
    endfunction

    // A raw beat for the decode and pairing tests
    function void push_beat(int requester, core_req_t beat, bit hold_next = 0);
      tb_beat_t b;
      b.beat = beat;
      b.hold_next = hold_next;
      b.generated = 0;
      beat_queue[requester].push_back(b);
    endfunction

    function bit requesters_idle();
      foreach (beat_queue[i]) if (beat_queue[i].size() != 0) return 0;
      foreach (outstanding[i]) if (outstanding[i] != 0) return 0;
      return 1;
    endfunction
  endclass

  tb_env env = new();

  `include "tb_model_dma.svh"

endpackage
