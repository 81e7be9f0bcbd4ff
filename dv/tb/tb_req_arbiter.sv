// Round-robin merge of the requesters onto the one request channel

module tb_req_arbiter
  import asu_pkg::*;
  import tb_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic [NumRequesters-1:0] valid_i,
  input  core_req_t                req_i   [NumRequesters],
  input  logic [NumRequesters-1:0] hold_i,
  output logic [NumRequesters-1:0] ready_o,
  output logic                     valid_o,
  output core_req_t                req_o,
  input  logic                     ready_i,
  output int                       grant_o
);

  int unsigned last_q;
  logic keep_q;

  initial begin
    last_q = 0;
    keep_q = 1'b0;
  end

  // A beat on the channel stays until it is taken, and the first beat of a
  // 64-bit CAS keeps the channel for its second beat.
  always_comb begin
    grant_o = -1;
    if (keep_q) begin
      grant_o = int'(last_q);
    end else begin
      for (int n = 1; n <= NumRequesters; n++) begin
        if (grant_o < 0 && valid_i[(last_q+n)%NumRequesters]) grant_o = (last_q + n) % NumRequesters;
      end
    end
    valid_o = grant_o >= 0 && valid_i[grant_o];
    req_o = (grant_o >= 0) ? req_i[grant_o] : '0;
    for (int i = 0; i < NumRequesters; i++) ready_o[i] = ready_i && grant_o == i;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= 1'b0;
    end else if (valid_o) begin
      last_q <= grant_o;
      keep_q <= !ready_i || hold_i[grant_o];
    end
  end

endmodule
