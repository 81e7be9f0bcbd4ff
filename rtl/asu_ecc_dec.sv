// Check of a stored record word. We encode the stored data again, and the
// syndrome is the XOR of those check bits with the stored ones. A syndrome
// equal to the column of a data bit flips that bit back, one of weight 1 names
// a check bit and leaves the data as it is, and any other nonzero syndrome is
// uncorrectable.

module asu_ecc_dec
  import asu_ecc_pkg::*;
#(
    parameter int unsigned DataWidth = asu_pkg::RecordDataWidth
) (
    input  logic                [DataWidth-1:0] data_i,
    input  asu_pkg::ecc_check_t                 check_i,
    output asu_pkg::ecc_class_e                 class_o,
    output asu_pkg::ecc_check_t                 syndrome_o,
    output logic                [DataWidth-1:0] data_o
);

  asu_pkg::ecc_check_t                 recomputed;
  logic                [DataWidth-1:0] flip;
  asu_pkg::ecc_check_t                 check_flip;
  logic                                zero;
  logic                                names_bit;

  asu_ecc_enc #(
      .DataWidth(DataWidth)
  ) u_encode (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome_o = check_i ^ recomputed;

  // Column compares
  always_comb begin
    for (int unsigned i = 0; i < DataWidth; i++) begin
      flip[i] = (syndrome_o == EccColumn[i]);
    end
    for (int unsigned j = 0; j < asu_pkg::EccCheckWidth; j++) begin
      check_flip[j] = (syndrome_o == asu_pkg::ecc_check_t'(1 << j));
    end
  end

  assign data_o = data_i ^ flip;

  // Class
  assign zero = (syndrome_o == '0);
  assign names_bit = (|flip) || (|check_flip);

  always_comb begin
    if (zero) begin
      class_o = asu_pkg::ECC_CLEAN;
    end else if (names_bit) begin
      class_o = asu_pkg::ECC_CORRECTED;
    end else begin
      class_o = asu_pkg::ECC_UNCORRECTABLE;
    end
  end

endmodule
