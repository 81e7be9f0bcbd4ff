// Record SRAM of the object engine with its reset sweep. Every record is
// written with fresh check bits and its unused bits 0, and the sweep writes
// all-zero words, which are codewords. An armed injection flips bits of the
// next record written, and we classify its flips as the decoder would.

`include "asu_assert.svh"

module asu_sobj_ram
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic sweep_o,

    // Read of the granted operation
    input logic     read_i,
    input obj_idx_t read_object_i,

    // Write stage, and the compute stage that it loads from
    input logic         compute_valid_i,
    input logic         write_valid_i,
    input obj_idx_t     write_object_i,
    input record_data_t write_data_i,

    // Injection from the register block, and the one the write stage carries
    input  logic        inject_arm_i,
    input  ecc_inject_t inject_i,
    output logic        write_inject_o,
    output ecc_class_e  write_inject_class_o,
    output domain_t     write_inject_domain_o,

    output logic [RecordWordWidth-1:0] rdata_o
);

  typedef logic [RecordWordWidth-1:0] record_word_t;

  // Bits of the word that an injection flips. Two flips of one bit cancel.
  function automatic record_word_t inject_mask(input ecc_inject_t inject);
    record_word_t mask;
    mask = '0;
    mask[inject.bit_a] = inject.flip_a;
    mask[inject.bit_b] = mask[inject.bit_b] ^ inject.flip_b;
    return mask;
  endfunction

  // Reset sweep, one record every other cycle
  logic     sweep_q;
  logic     sweep_phase_q;
  obj_idx_t sweep_idx_q;
  logic     sweep_write;

  assign sweep_write = sweep_q && !sweep_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_phase_q <= 1'b0;
      sweep_idx_q   <= '0;
    end else if (sweep_q) begin
      sweep_phase_q <= !sweep_phase_q;
      if (sweep_write) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
        if (sweep_idx_q == obj_idx_t'(NumObjects - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_o = sweep_q;

  // Class of the armed injection. Flips of the unused bits count for nothing.
  logic       code_a;
  logic       code_b;
  ecc_class_e arm_class;

  assign code_a = inject_i.flip_a && (32'(inject_i.bit_a) < EccCodeWidth);
  assign code_b = inject_i.flip_b && (32'(inject_i.bit_b) < EccCodeWidth);

  always_comb begin
    if (code_a && code_b && (inject_i.bit_a != inject_i.bit_b)) begin
      arm_class = ECC_UNCORRECTABLE;
    end else if (code_a != code_b) begin
      arm_class = ECC_CORRECTED;
    end else begin
      arm_class = ECC_CLEAN;
    end
  end

  // Injection, taken with the record into the write stage
  logic        inject_q;
  ecc_inject_t inject_fields_q;
  ecc_class_e  inject_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= 1'b0;
    end else begin
      inject_q <= compute_valid_i && inject_arm_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_valid_i) begin
      inject_fields_q <= inject_i;
      inject_class_q  <= arm_class;
    end
  end

  // Encode
  record_word_t write_word;
  record_word_t flips;
  record_word_t wdata;
  ecc_check_t   write_check;

  asu_ecc_enc #(
      .DataWidth(RecordDataWidth)
  ) u_ecc_enc (
      .data_i (write_data_i),
      .check_o(write_check)
  );

  always_comb begin
    write_word                                 = '0;
    write_word[RecordDataWidth-1:0]            = write_data_i;
    write_word[EccCodeWidth-1:RecordDataWidth] = write_check;
  end

  assign flips = inject_q ? inject_mask(inject_fields_q) : '0;
  assign wdata = sweep_write ? '0 : (write_word ^ flips);

  assign write_inject_o = inject_q;
  assign write_inject_class_o = inject_class_q;
  assign write_inject_domain_o = flips[RecordDataWidth-1-:DomainWidth];

  asu_ram_sp #(
      .Depth(NumObjects),
      .Width(RecordWordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sweep_write || write_valid_i || read_i),
      .we_i   (sweep_write || write_valid_i),
      .addr_i (sweep_write ? sweep_idx_q : (write_valid_i ? write_object_i : read_object_i)),
      .wdata_i(wdata),
      .rdata_o(rdata_o)
  );

  // Assertions
  `ASU_ASSERT_KNOWN(InjectKnown_A, {inject_arm_i, inject_q})
  `ASU_ASSERT_NEVER(ReadInWriteSlot_A, read_i && (write_valid_i || sweep_write))
  `ASU_ASSERT_NEVER(ReadInSweep_A, read_i && sweep_q)
  `ASU_ASSERT_NEVER(InjectWithoutWrite_A, inject_q && !write_valid_i)
  `ASU_COVER(InjectUnused_C, inject_q && (inject_class_q == ECC_CLEAN) && (flips != '0))

`ifndef SYNTHESIS
  // Every word written is a codeword with its unused bits 0, unless it
  // carries the injection, and an injection is classified as the decoder
  // classifies the word
  ecc_class_e   written_class;
  ecc_check_t   written_syndrome;
  record_data_t written_data;
  logic         clean_write;

  asu_ecc_dec #(
      .DataWidth(RecordDataWidth)
  ) u_write_check (
      .data_i    (wdata[RecordDataWidth-1:0]),
      .check_i   (wdata[EccCodeWidth-1:RecordDataWidth]),
      .class_o   (written_class),
      .syndrome_o(written_syndrome),
      .data_o    (written_data)
  );

  assign clean_write = (sweep_write || write_valid_i) && !inject_q;

  `ASU_ASSERT_NEVER(WrittenSyndrome_A, clean_write && (written_syndrome != '0))
  `ASU_ASSERT_NEVER(WrittenUnused_A, clean_write && (wdata[RecordWordWidth-1:EccCodeWidth] != '0))
  `ASU_ASSERT(InjectClass_A, inject_q |-> written_class == inject_class_q)
  `ASU_ASSERT_NEVER(
      WrittenData_A,
      write_valid_i && !(inject_q && (inject_class_q == ECC_UNCORRECTABLE)) && (written_data != write_data_i))
`endif

endmodule
