// Formal harness of asu_fifo against a shift-register reference queue

module fifo_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [7:0] data_i,
    input logic       pop_i
);

  localparam int unsigned Depth = 4;

  typedef logic [7:0] entry_t;
  typedef logic [2:0] count_t;

  logic   full;
  logic   empty;
  entry_t head;
  count_t fill;

  asu_fifo #(
      .Depth  (Depth),
      .entry_t(entry_t)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (head),
      .empty_o(empty),
      .fill_o (fill)
  );

  // Reset in the first cycle, and checks from the first edge after reset
  logic first_q = 1'b1;
  logic live_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Producer and consumer keep the handshake rules
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (!(push_i && full));
    assume (!(pop_i && empty));
  end

  // Reference queue
  entry_t ref_q[Depth];
  count_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Depth; k++) begin
      if (pop_i) begin
        ref_q[k] <= (k + 1 < Depth) ? ref_q[k+1] : ref_q[k];
      end
      if (push_i && (count_t'(k) == count_q - count_t'(pop_i))) begin
        ref_q[k] <= data_i;
      end
    end
  end

  // Order, no loss and no duplication
  always_comb begin
    if (rst_ni && live_q) begin
      assert (empty == (count_q == '0));
      assert (full == (count_q == count_t'(Depth)));
      assert (fill == count_q);
      if (!empty) begin
        assert (head == ref_q[0]);
      end
    end
  end

endmodule
