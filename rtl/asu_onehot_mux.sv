// One-hot select of a row as an AND-OR tree

module asu_onehot_mux #(
    parameter int unsigned Rows  = 32,
    parameter int unsigned Width = 1
) (
    input  logic [ Rows-1:0]            select_i,
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            row_o
);

  // One reduction per output bit, so each bit is a balanced OR tree
  for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : g_bit
    logic [Rows-1:0] column;

    always_comb begin
      for (int unsigned row = 0; row < Rows; row++) begin
        column[row] = select_i[row] & rows_i[row][bit_index];
      end
    end

    assign row_o[bit_index] = |column;
  end

endmodule
