// Unit testbench of the record code encoder and decoder

`include "asu_assert.svh"

module tb_ecc;
  import asu_pkg::*;

  localparam int unsigned MaxErrors = 10;
  localparam int unsigned SingleRecords = 300;
  localparam int unsigned PairSamples = 5000;
  localparam int unsigned RandomWords = 20_000;
  localparam int unsigned IllegalTriples = 20;
  localparam int unsigned TripleTries = 100_000;
  localparam string MatrixFile = "dv/tests/cases/ecc_matrix.txt";

  typedef logic [RecordWordWidth-1:0] word_t;

  typedef enum int unsigned {
    KIND_DATA_DATA,
    KIND_DATA_CHECK,
    KIND_CHECK_CHECK
  } pair_kind_e;

  // Clock for the assertions. Every encode and decode takes one cycle.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Designs under test
  record_data_t enc_data;
  ecc_check_t   enc_check;
  record_data_t dec_data_in;
  ecc_check_t   dec_check_in;
  ecc_class_e   dec_class;
  ecc_check_t   dec_syndrome;
  record_data_t dec_data_out;

  asu_ecc_enc #(
      .DataWidth(RecordDataWidth)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  asu_ecc_dec #(
      .DataWidth(RecordDataWidth)
  ) u_dec (
      .data_i    (dec_data_in),
      .check_i   (dec_check_in),
      .class_o   (dec_class),
      .syndrome_o(dec_syndrome),
      .data_o    (dec_data_out)
  );

  // Random numbers
  logic [63:0] prng_state;

  function automatic logic [63:0] rand64();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 7);
    prng_state = prng_state ^ (prng_state << 17);
    return prng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  // Word at the decoder, with its original data and codeword flips
  logic         sample_valid;
  record_data_t sample_data;
  int unsigned  sample_flips;

  logic         data_kept;
  logic         clean;

  assign data_kept = (dec_data_out == sample_data);
  assign clean     = (dec_class == ECC_CLEAN) && (dec_syndrome == '0);

  `ASU_ASSERT(CodewordClean_A, sample_valid && sample_flips == 0 |-> clean && data_kept, clk, rst_n)
  `ASU_ASSERT(SingleCorrected_A,
              sample_valid && sample_flips == 1 |-> dec_class == ECC_CORRECTED && data_kept, clk,
              rst_n)
  `ASU_ASSERT(DoubleUncorrectable_A,
              sample_valid && sample_flips == 2 |-> dec_class == ECC_UNCORRECTABLE, clk, rst_n)

  // Test state
  string       test_name;
  int unsigned seed;
  int unsigned errors;
  ecc_check_t  column        [EccCodeWidth];
  int unsigned count_encoded;
  int unsigned count_decoded;
  int unsigned count_class   [           3];
  int unsigned count_kind    [           3];
  int unsigned count_illegal;
  int unsigned count_aliased;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: %s", message);
    if (errors >= MaxErrors) begin
      finish_test();
    end
  endtask

  task automatic finish_test();
    $display("encoded %0d, decoded %0d (clean %0d, corrected %0d, uncorrectable %0d)",
             count_encoded, count_decoded, count_class[ECC_CLEAN], count_class[ECC_CORRECTED],
             count_class[ECC_UNCORRECTABLE]);
    $display("pairs data-data %0d, data-check %0d, check-check %0d", count_kind[KIND_DATA_DATA],
             count_kind[KIND_DATA_CHECK], count_kind[KIND_CHECK_CHECK]);
    $display("triples unnamed %0d, aliased %0d", count_illegal, count_aliased);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // Check matrix, one column per codeword position
  task automatic load_matrix();
    int                 file;
    string              line;
    int                 position;
    logic        [31:0] value;
    logic               seen     [EccCodeWidth];
    int unsigned        count;
    int                 fields;
    int                 length;

    foreach (seen[p]) seen[p] = 1'b0;
    file = $fopen(MatrixFile, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", MatrixFile));
      finish_test();
    end
    forever begin
      length = $fgets(line, file);
      if (length == 0) begin
        break;
      end
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      fields = $sscanf(line, "%d %b", position, value);
      if (fields != 2 || position < 0 || position >= int'(EccCodeWidth) ||
          value >= 32'(1 << EccCheckWidth) || seen[position]) begin
        fail($sformatf("%s: cannot use line '%s'", MatrixFile, line));
        continue;
      end
      column[position] = ecc_check_t'(value);
      seen[position]   = 1'b1;
    end
    $fclose(file);
    foreach (seen[p]) begin
      if (!seen[p]) begin
        fail($sformatf("%s has no column for position %0d", MatrixFile, p));
      end
    end
    if (errors != 0) begin
      finish_test();
    end

    // The table must be a SECDED matrix before the designs are judged by it
    for (int unsigned p = 0; p < EccCodeWidth; p++) begin
      count = $countones(column[p]);
      if (p >= RecordDataWidth && column[p] != ecc_check_t'(1 << (p - RecordDataWidth))) begin
        fail($sformatf("check position %0d has column %b", p, column[p]));
      end
      if (p < RecordDataWidth && (count % 2 == 0 || count < 3)) begin
        fail($sformatf("data position %0d has column %b", p, column[p]));
      end
      for (int unsigned q = 0; q < p; q++) begin
        if (column[p] == column[q]) begin
          fail($sformatf("positions %0d and %0d share column %b", q, p, column[p]));
        end
      end
    end
  endtask

  // Reference code
  function automatic ecc_check_t model_check(input record_data_t data);
    ecc_check_t check = '0;
    for (int unsigned i = 0; i < RecordDataWidth; i++) begin
      if (data[i]) begin
        check ^= column[i];
      end
    end
    return check;
  endfunction

  function automatic ecc_check_t model_syndrome(input word_t flips);
    ecc_check_t syndrome = '0;
    for (int unsigned p = 0; p < EccCodeWidth; p++) begin
      if (flips[p]) begin
        syndrome ^= column[p];
      end
    end
    return syndrome;
  endfunction

  // Position named by a syndrome, or -1
  function automatic int named_position(input ecc_check_t syndrome);
    for (int unsigned p = 0; p < EccCodeWidth; p++) begin
      if (column[p] == syndrome) begin
        return int'(p);
      end
    end
    return -1;
  endfunction

  function automatic int unsigned codeword_flips(input word_t flips);
    return $countones(flips[EccCodeWidth-1:0]);
  endfunction

  function automatic record_data_t random_record();
    record_data_t data;
    int unsigned  shape;

    shape = rand_below(8);
    case (shape)
      0: data = '0;
      1: data = '1;
      2: begin
        data = '0;
        data[rand_below(RecordDataWidth)] = 1'b1;
        data[rand_below(RecordDataWidth)] = 1'b1;
      end
      3: data = ~record_data_t'(1) << rand_below(RecordDataWidth);
      default: data = record_data_t'({rand64(), rand64()});
    endcase
    return data;
  endfunction

  // Word of a record as the SRAM holds it, the check bits from the RTL encoder
  task automatic encode(input record_data_t data, output word_t word);
    enc_data = data;
    @(posedge clk);
    count_encoded++;
    if (enc_check !== model_check(data)) begin
      fail($sformatf("record %h encodes to %b, expected %b", data, enc_check, model_check(data)));
    end
    word = {RecordUnusedWidth'(0), enc_check, data};
    @(negedge clk);
  endtask

  // Decode of a word with flips applied. The unused bits never reach the codec.
  task automatic decode(input word_t word, input word_t flips, input ecc_class_e want_class,
                        input record_data_t want_data);
    word_t      stored;
    ecc_check_t want_syndrome;

    stored        = word ^ flips;
    want_syndrome = model_syndrome(flips);
    dec_data_in   = stored[RecordDataWidth-1:0];
    dec_check_in  = stored[EccCodeWidth-1:RecordDataWidth];
    sample_valid  = 1'b1;
    sample_data   = word[RecordDataWidth-1:0];
    sample_flips  = codeword_flips(flips);
    @(posedge clk);
    count_decoded++;
    count_class[want_class]++;
    if (dec_class !== want_class || dec_data_out !== want_data || dec_syndrome !== want_syndrome)
    begin
      $display("word %h flips %h", word, flips);
      $display("  expected class %s syndrome %b data %h", want_class.name(), want_syndrome,
               want_data);
      fail($sformatf("class %s syndrome %b data %h", dec_class.name(), dec_syndrome, dec_data_out));
    end
    @(negedge clk);
  endtask

  // Outcome of up to two flips, as the code promises
  task automatic decode_promised(input word_t word, input word_t flips);
    record_data_t data;
    int unsigned  count;

    data  = word[RecordDataWidth-1:0];
    count = codeword_flips(flips);
    if (count == 0) begin
      decode(word, flips, ECC_CLEAN, data);
    end else if (count == 1) begin
      decode(word, flips, ECC_CORRECTED, data);
    end else begin
      decode(word, flips, ECC_UNCORRECTABLE, data ^ flips[RecordDataWidth-1:0]);
    end
  endtask

  function automatic pair_kind_e kind_of(input int unsigned a, input int unsigned b);
    if (a < RecordDataWidth && b < RecordDataWidth) begin
      return KIND_DATA_DATA;
    end
    if (a < RecordDataWidth || b < RecordDataWidth) begin
      return KIND_DATA_CHECK;
    end
    return KIND_CHECK_CHECK;
  endfunction

  function automatic int unsigned random_position(input logic data_side);
    return data_side ? rand_below(RecordDataWidth) : RecordDataWidth + rand_below(EccCheckWidth);
  endfunction

  // Tests
  task automatic test_singles();
    word_t word;
    for (int unsigned record = 0; record < SingleRecords; record++) begin
      encode(random_record(), word);
      decode_promised(word, '0);
      for (int unsigned p = 0; p < RecordWordWidth; p++) begin
        decode_promised(word, word_t'(1) << p);
      end
    end
  endtask

  task automatic test_pairs();
    word_t       word;
    word_t       flips;
    int unsigned a;
    int unsigned b;

    // Every pair of word bits once, unused bits included
    for (int unsigned first = 0; first < RecordWordWidth; first++) begin
      for (int unsigned second = first + 1; second < RecordWordWidth; second++) begin
        encode(random_record(), word);
        flips = (word_t'(1) << first) | (word_t'(1) << second);
        if (second < EccCodeWidth) begin
          count_kind[kind_of(first, second)]++;
        end
        decode_promised(word, flips);
      end
    end

    // Random pairs of each kind
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned index = 0; index < PairSamples; index++) begin
        encode(random_record(), word);
        do begin
          a = random_position(kind != KIND_CHECK_CHECK);
          b = random_position(kind == KIND_DATA_DATA);
        end while (a == b);
        count_kind[kind]++;
        decode_promised(word, (word_t'(1) << a) | (word_t'(1) << b));
      end
    end
    for (int unsigned kind = 0; kind < 3; kind++) begin
      if (count_kind[kind] < PairSamples) begin
        fail($sformatf("only %0d pairs of kind %0d", count_kind[kind], kind));
      end
    end
  endtask

  task automatic test_random();
    word_t        word;
    word_t        flips;
    int unsigned  flip_count;
    int           named;
    record_data_t want_data;

    for (int unsigned index = 0; index < RandomWords; index++) begin
      encode(random_record(), word);
      flips      = '0;
      flip_count = rand_below(4);
      for (int unsigned flip = 0; flip < flip_count; flip++) begin
        flips[rand_below(RecordWordWidth)] = 1'b1;
      end
      if (codeword_flips(flips) < 3) begin
        decode_promised(word, flips);
      end else begin
        // Three flips may alias a single one, which the code cannot tell apart
        named     = named_position(model_syndrome(flips));
        want_data = word[RecordDataWidth-1:0] ^ flips[RecordDataWidth-1:0];
        if (named < 0) begin
          decode(word, flips, ECC_UNCORRECTABLE, want_data);
        end else begin
          count_aliased++;
          if (named < int'(RecordDataWidth)) begin
            want_data[named] = ~want_data[named];
          end
          decode(word, flips, ECC_CORRECTED, want_data);
        end
      end
    end

    // Odd syndromes that name no position
    for (int unsigned tries = 0; tries < TripleTries; tries++) begin
      if (count_illegal == IllegalTriples) begin
        break;
      end
      flips = '0;
      for (int unsigned flip = 0; flip < 3; flip++) begin
        flips[rand_below(EccCodeWidth)] = 1'b1;
      end
      named = named_position(model_syndrome(flips));
      if (codeword_flips(flips) == 3 && named < 0) begin
        count_illegal++;
        encode(random_record(), word);
        decode(word, flips, ECC_UNCORRECTABLE,
               word[RecordDataWidth-1:0] ^ flips[RecordDataWidth-1:0]);
      end
    end
    if (count_illegal < IllegalTriples) begin
      fail($sformatf("found %0d of %0d unnamed triples", count_illegal, IllegalTriples));
    end
  endtask

  // Main
  initial begin
    word_t word;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "ecc_singles";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    prng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    $display("test %s seed %0d", test_name, seed);

    sample_valid  = 1'b0;
    errors        = 0;
    count_encoded = 0;
    count_decoded = 0;
    count_illegal = 0;
    count_aliased = 0;
    foreach (count_class[i]) count_class[i] = 0;
    foreach (count_kind[i]) count_kind[i] = 0;
    load_matrix();

    // All-zero word
    encode('0, word);
    if (word != '0) begin
      fail("the all-zero record does not encode to the all-zero word");
    end
    decode('0, '0, ECC_CLEAN, '0);

    case (test_name)
      "ecc_singles": test_singles();
      "ecc_pairs":   test_pairs();
      "ecc_random":  test_random();
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule
