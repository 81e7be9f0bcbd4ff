// Core model: random atomics, directed beats and RETRY resends on the request channel

module tb_core
  import asu_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned Index = 0
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      req_valid_o,
  output core_req_t req_o,
  output logic      req_hold_o,
  input  logic      req_ready_i
);

  typedef struct {
    tb_req_t req;
    longint unsigned due;
  } resend_t;

  tb_beat_t current[$];
  resend_t resends[$];
  tb_req_t sent[int unsigned];
  longint unsigned now;

  initial begin
    req_valid_o = 1'b0;
    req_hold_o = 1'b0;
    req_o = '0;
    now = 0;
  end

  function automatic int unsigned sent_key(source_t source, tag_t tag);
    return {source, tag};
  endfunction

  // Remember what a generated request expects next, so a CAS can hit
  function automatic void note_value(tb_req_t req, data_t old_value);
    word_addr_t wa = word_addr(addr_line(req.addr), addr_word(req.addr));
    data_t word;
    data_t response;
    data_t next;
    word = env.last_seen.exists(wa) ? env.last_seen[wa] : '0;
    if (req.size == SIZE_64) word = old_value;
    else if (req.addr[2]) word[63:32] = old_value[31:0];
    else word[31:0] = old_value[31:0];
    amo_apply(req, word, response, next);
    env.last_seen[wa] = next;
  endfunction

  function automatic void take_answers();
    tb_answer_t answer;
    int unsigned k;
    while (env.response_queue[Index].size() > 0) begin
      answer = env.response_queue[Index].pop_front();
      k = sent_key(answer.rsp.source, answer.rsp.tag);
      if (!sent.exists(k)) continue;
      if (answer.rsp.status == ST_RETRY && env.resend_on_retry) begin
        resends.push_back('{req: sent[k], due: now + 1 + $urandom_range(env.retry_delay_max)});
        sent.delete(k);
        continue;
      end
      if (answer.rsp.status == ST_OK) note_value(sent[k], answer.rsp.data);
      env.tag_busy[answer.rsp.source][answer.rsp.tag] = 1'b0;
      if (env.outstanding[Index] > 0) env.outstanding[Index]--;
      sent.delete(k);
    end
  endfunction

  // Next request: a due resend, then queued beats, then a random one
  function automatic void load_next();
    tb_req_t req;
    if (resends.size() > 0 && resends[0].due <= now) begin
      req = resends.pop_front().req;
      sent[sent_key(req.source, req.tag)] = req;
      env.push_request(Index, req, 1);
    end else if (env.beat_queue[Index].size() == 0 && env.generate_requests && Index < NumCores &&
                 env.core_mask[Index] && env.issued[Index] < env.ops_per_core &&
                 env.outstanding[Index] < env.max_outstanding &&
                 $urandom_range(99) < env.request_rate_pct) begin
      if (env.random_request(Index, req)) begin
        env.issued[Index]++;
        env.outstanding[Index]++;
        sent[sent_key(req.source, req.tag)] = req;
        env.push_request(Index, req, 1);
      end
    end
    if (env.beat_queue[Index].size() == 0) return;
    current.push_back(env.beat_queue[Index].pop_front());
    while (current[$].hold_next && env.beat_queue[Index].size() > 0)
      current.push_back(env.beat_queue[Index].pop_front());
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni && !env.hold_in_reset[Index]) begin
      req_valid_o <= 1'b0;
      req_hold_o <= 1'b0;
      current.delete();
      resends.delete();
      sent.delete();
    end else begin
      now++;
      if (req_valid_o && req_ready_i) void'(current.pop_front());
      take_answers();
      if (current.size() == 0) load_next();

      req_valid_o <= current.size() > 0;
      if (current.size() > 0) begin
        req_o <= current[0].beat;
        req_hold_o <= current[0].hold_next;
      end else begin
        req_hold_o <= 1'b0;
      end
    end
  end

endmodule
