// Index of the set bit of a one-hot vector

module asu_onehot_index #(
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] onehot_i,
    output logic [IndexWidth-1:0] index_o
);

  // Index bit k is the OR of every input whose position has bit k set. An
  // input with several bits set gives the OR of their positions, and an
  // input of zero gives index 0.
  for (genvar k = 0; k < IndexWidth; k++) begin : g_index_bit
    logic [Width-1:0] with_bit;

    always_comb begin
      for (int unsigned i = 0; i < Width; i++) begin
        with_bit[i] = onehot_i[i] & i[k];
      end
    end

    assign index_o[k] = |with_bit;
  end

endmodule
