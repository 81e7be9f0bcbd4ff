// Formal harness of the record code encoder and decoder at the full width

module ecc_formal
  import asu_pkg::*;
(
    input record_data_t data_i,
    input logic [6:0] first_i,
    input logic [6:0] second_i
);

  typedef logic [EccCodeWidth-1:0] codeword_t;

  localparam logic [6:0] CodeBits = 7'(EccCodeWidth);
  localparam logic [6:0] DataBits = 7'(RecordDataWidth);

  ecc_check_t   check;
  codeword_t    codeword;
  codeword_t    flips;
  codeword_t    stored;
  ecc_class_e   result;
  ecc_check_t   syndrome;
  record_data_t corrected;

  asu_ecc_enc #(
      .DataWidth(RecordDataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  assign codeword = {check, data_i};

  // Flipped codeword bits
`ifdef SINGLE
  assign flips = codeword_t'(1) << first_i;
`elsif DOUBLE
  assign flips = (codeword_t'(1) << first_i) | (codeword_t'(1) << second_i);
`else
  assign flips = '0;
`endif

  assign stored = codeword ^ flips;

  asu_ecc_dec #(
      .DataWidth(RecordDataWidth)
  ) u_dec (
      .data_i    (stored[RecordDataWidth-1:0]),
      .check_i   (stored[EccCodeWidth-1:RecordDataWidth]),
      .class_o   (result),
      .syndrome_o(syndrome),
      .data_o    (corrected)
  );

  // Positions. A pair is taken once, with the lower position first.
  always_comb begin
    assume (first_i < CodeBits);
`ifdef DOUBLE
    assume (first_i < second_i);
    assume (second_i < CodeBits);
`endif
`ifdef DATA_DATA
    assume (second_i < DataBits);
`elsif DATA_CHECK
    assume (first_i < DataBits);
    assume (second_i >= DataBits);
`elsif CHECK_CHECK
    assume (first_i >= DataBits);
`endif
  end

  always_comb begin
`ifdef SINGLE
    assert (result == ECC_CORRECTED);
    assert (corrected == data_i);
`elsif DOUBLE
    assert (result == ECC_UNCORRECTABLE);
`else
    assert (result == ECC_CLEAN);
    assert (syndrome == '0);
    assert (corrected == data_i);
    if (data_i == '0) begin
      assert (check == '0);
    end
`endif
  end

endmodule
