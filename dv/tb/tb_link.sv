// Cluster link model: scripted messages into link_in, link_out taken with optional backpressure

module tb_link
  import asu_pkg::*;
  import tb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      out_valid_i,
  output logic      out_ready_o,
  input  link_msg_t out_i,
  output logic      in_valid_o,
  input  logic      in_ready_i,
  output link_msg_t in_o
);

  typedef struct {
    link_msg_t msg;
    int unsigned delay;
  } pending_t;

  typedef struct {
    link_msg_t msg;
    longint unsigned cycle;
  } record_t;

  // Messages waiting for link_in, each presented delay cycles after the one before it
  pending_t in_queue[$];

  // Accepted link_in messages and new link_out messages, with the edge that saw them
  record_t in_taken[$];
  record_t out_seen[$];
  longint unsigned out_taken[$];

  // Knobs: ready percentage, ready held low, and while out_budget is not negative, the
  // number of transfers still allowed
  int unsigned out_ready_pct;
  bit out_stall;
  int out_budget;
  bit keep_in_reset;

  longint unsigned now;
  int unsigned wait_left;
  bit out_holding;
  link_msg_t out_last;

  initial begin
    out_ready_o = 1'b0;
    in_valid_o = 1'b0;
    in_o = '0;
    out_ready_pct = 100;
    out_stall = 0;
    out_budget = -1;
    keep_in_reset = 0;
    now = 0;
    wait_left = 0;
    out_holding = 0;
  end

  function automatic void send(link_msg_t msg, int unsigned delay = 0);
    if (in_queue.size() == 0) wait_left = delay;
    in_queue.push_back('{msg, delay});
  endfunction

  function automatic bit in_idle();
    return in_queue.size() == 0 && !in_valid_o;
  endfunction

  function automatic bit ready_next();
    if (out_stall || out_budget == 0) return 1'b0;
    return $urandom_range(99) < out_ready_pct;
  endfunction

  // Reset is sampled at the clock like the other bench models, since no transfer can happen
  // while it is low
  always @(posedge clk_i) begin
    now++;
    if (!rst_ni) begin
      out_holding = 0;
      if (!keep_in_reset) begin
        in_queue.delete();
        wait_left = 0;
      end
    end

    // Link input
    if (in_valid_o && in_ready_i) begin
      in_taken.push_back('{in_o, now});
      void'(in_queue.pop_front());
      if (in_queue.size() > 0) wait_left = in_queue[0].delay;
    end
    if (in_queue.size() > 0 && !in_valid_o && wait_left > 0) wait_left--;
    if (in_queue.size() > 0 && (in_valid_o || wait_left == 0)) begin
      in_valid_o <= 1'b1;
      in_o <= in_queue[0].msg;
    end else begin
      in_valid_o <= 1'b0;
    end

    // Link output: valid held and the message stable until the transfer
    if (rst_ni) begin
      if (out_holding && !out_valid_i)
        env.error($sformatf("link_out_valid_o dropped before %s was taken",
                            env.model.link_msg_text(out_last)));
      else if (out_holding && out_i != out_last)
        env.error($sformatf("link_out_o changed from %s to %s before the transfer",
                            env.model.link_msg_text(out_last), env.model.link_msg_text(out_i)));
      if (out_valid_i && !out_holding) out_seen.push_back('{out_i, now});
      if (out_valid_i && out_ready_o) begin
        out_taken.push_back(now);
        if (out_budget > 0) out_budget--;
      end
      out_holding = out_valid_i && !out_ready_o;
      out_last = out_i;
    end
    out_ready_o <= rst_ni && ready_next();
  end

endmodule
