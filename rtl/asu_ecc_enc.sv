// Check bits of the object record code

module asu_ecc_enc
  import asu_ecc_pkg::*;
#(
    parameter int unsigned DataWidth = asu_pkg::RecordDataWidth
) (
    input  logic                [DataWidth-1:0] data_i,
    output asu_pkg::ecc_check_t                 check_o
);

  if (DataWidth > EccTableWidth) begin : g_width_check
    $error("asu_ecc_enc: %0d data bits, the check matrix has %0d", DataWidth, EccTableWidth);
  end

  // One XOR tree per check bit
  for (genvar j = 0; j < asu_pkg::EccCheckWidth; j++) begin : g_check
    logic [DataWidth-1:0] covered;

    always_comb begin
      for (int unsigned i = 0; i < DataWidth; i++) begin
        covered[i] = data_i[i] & EccColumn[i][j];
      end
    end

    assign check_o[j] = ^covered;
  end

endmodule
