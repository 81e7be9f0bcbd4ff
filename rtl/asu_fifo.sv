// Synchronous FIFO in flops

`include "asu_assert.svh"

module asu_fifo #(
    parameter int unsigned Depth = 2,
    parameter type entry_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   push_i,
    input  entry_t data_i,
    output logic   full_o,

    input  logic   pop_i,
    output entry_t data_o,
    output logic   empty_o,

    output logic [$clog2(Depth + 1)-1:0] fill_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [FillWidth-1:0] fill_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  entry_t storage_q[Depth];
  ptr_t write_ptr_q;
  ptr_t read_ptr_q;
  fill_t fill_q;
  fill_t fill_d;
  logic full_q;
  logic empty_q;

  // Occupancy
  always_comb begin
    fill_d = fill_q;
    if (push_i && !pop_i) begin
      fill_d = fill_q + 1'b1;
    end else if (pop_i && !push_i) begin
      fill_d = fill_q - 1'b1;
    end
  end

  // The full flag is held high in reset and drops at the first clock edge
  // after it, so a producer that waits for !full_o pushes nothing in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      full_q      <= 1'b1;
      empty_q     <= 1'b1;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      fill_q  <= fill_d;
      full_q  <= (fill_d == fill_t'(Depth));
      empty_q <= (fill_d == '0);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = storage_q[read_ptr_q];
  assign full_o  = full_q;
  assign empty_o = empty_q;
  assign fill_o  = fill_q;

  // Assertions
  `ASU_ASSERT_KNOWN(ControlKnown_A, {push_i, pop_i})
  `ASU_ASSERT_NEVER(PushFull_A, push_i && full_o)
  `ASU_ASSERT_NEVER(PopEmpty_A, pop_i && empty_o)

endmodule
