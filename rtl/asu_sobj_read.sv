// Registered read stage of the object engine. The granted operation meets its
// record here, from the SRAM or by the bypass from the write stage, and is
// decoded for the compute stage while the SRAM word's syndrome is computed
// beside the decode. A word with a corrected error is not passed on in that
// cycle: we load the corrected data into the hold register and decode the
// operation again from it in the next cycle, one cycle late.

`include "asu_assert.svh"

module asu_sobj_read
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Grant, and the object of the compute stage for the bypass
    input logic     grant_i,
    input sobj_op_t grant_op_i,
    input logic     compute_valid_i,
    input obj_idx_t compute_object_i,

    // SRAM word and the record the write stage writes in this cycle
    input logic        [RecordWordWidth-1:0] ram_rdata_i,
    input obj_record_t                       write_record_i,
    input logic                              write_continuation_i,
    input logic                              write_inject_i,
    input ecc_class_e                        write_inject_class_i,
    input domain_t                           write_inject_domain_i,

    // Head waiter lookups of the SRAM record and of a record from flops
    output waiter_idx_t read_head_o,
    input  count_t      read_amount_i,
    input  waiter_idx_t read_next_i,
    output waiter_idx_t flop_head_o,
    input  count_t      flop_amount_i,
    input  waiter_idx_t flop_next_i,

    input logic answer_owed_i,

    output logic           valid_o,
    output sobj_op_t       op_o,
    output logic           bypass_o,
    output logic           hold_o,
    output logic           accept_o,
    output logic           load_o,
    output logic           advance_o,
    output logic           corrected_o,
    output sobj_decision_t decision_o,
    output obj_record_t    record_o
);

  logic         valid_q;
  sobj_op_t     op_q;
  logic         bypass_q;
  logic         hold_q;
  logic         from_flops_q;
  logic         from_hold_q;
  logic         bypass_d;
  record_data_t hold_data_q;
  logic         first;
  logic         squash;
  logic         accept;
  logic         hold_start;
  logic         sram_corrected;

  // The bypass select is decided at the grant, where both objects are
  // known, because it fans out to the whole record and the head lookup.
  assign bypass_d = grant_i && compute_valid_i && (compute_object_i == grant_op_i.obj);

  // The wide record and head muxes take their selects from flops of their
  // own. from_hold_q is set whenever no bypass is loaded, hold cycles
  // included, so it differs from hold_q and synthesis keeps it apart, and
  // hold_q keeps a small fanout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      bypass_q     <= 1'b0;
      hold_q       <= 1'b0;
      from_flops_q <= 1'b0;
      from_hold_q  <= 1'b1;
    end else begin
      valid_q      <= grant_i || hold_start;
      bypass_q     <= bypass_d;
      hold_q       <= hold_start;
      from_flops_q <= bypass_d || hold_start;
      from_hold_q  <= !bypass_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      op_q <= grant_op_i;
    end
  end

  // SRAM word check
  obj_record_t  sram_record;
  ecc_class_e   sram_class;
  ecc_check_t   sram_syndrome;
  record_data_t corrected_data;

  assign sram_record = obj_record_t'(ram_rdata_i);

  asu_ecc_dec #(
      .DataWidth(RecordDataWidth)
  ) u_ecc_dec (
      .data_i    (ram_rdata_i[RecordDataWidth-1:0]),
      .check_i   (sram_record.check),
      .class_o   (sram_class),
      .syndrome_o(sram_syndrome),
      .data_o    (corrected_data)
  );

  // The enable comes from flops only. A load that no hold follows is
  // harmless, because the register is read only in the hold cycle.
  always_ff @(posedge clk_i) begin
    if (valid_q && !hold_q && !bypass_q) begin
      hold_data_q <= corrected_data;
    end
  end

  // Record select. Both flop sources are muxed first, so the SRAM data
  // passes one mux level as before.
  obj_record_t bypass_record;
  obj_record_t hold_record;
  obj_record_t flop_record;
  obj_record_t record;
  ecc_class_e  bypass_class;
  logic        uncorrectable;

  // A bypassed record carries the injection only as its mask. We classify
  // the mask as the decoder would classify the word, and an uncorrectable
  // one keeps its flipped domain bits as the SRAM word would.
  assign bypass_class = write_inject_i ? write_inject_class_i : ECC_CLEAN;

  always_comb begin
    bypass_record = write_record_i;
    if (bypass_class == ECC_UNCORRECTABLE) begin
      bypass_record.domain = write_record_i.domain ^ write_inject_domain_i;
    end
    hold_record = '0;
    hold_record[RecordDataWidth-1:0] = hold_data_q;
  end

  assign flop_record = from_hold_q ? hold_record : bypass_record;
  assign record = from_flops_q ? flop_record : sram_record;

  assign uncorrectable = hold_q ? 1'b0 :
      (bypass_q ? (bypass_class == ECC_UNCORRECTABLE) : (sram_class == ECC_UNCORRECTABLE));

  // Head waiter
  count_t      head_amount;
  waiter_idx_t head_next;

  assign read_head_o = sram_record.head;
  assign flop_head_o = flop_record.head;
  assign head_amount = from_flops_q ? flop_amount_i : read_amount_i;
  assign head_next = from_flops_q ? flop_next_i : read_next_i;

  // An operation that meets an unfinished post of its object is not
  // accepted, and its port offers it again. So is a core operation granted
  // just before the operation in the compute stage made a completer's
  // answer owed. Both are decided in the first cycle, so the ports never
  // wait for the syndrome.
  assign first = valid_q && !hold_q;
  assign squash = (bypass_q && write_continuation_i && (op_q.src != SOBJ_SRC_CONT)) ||
      ((op_q.src == SOBJ_SRC_CORE) && answer_owed_i);
  assign accept = first && !squash;
  assign sram_corrected = sram_class == ECC_CORRECTED;
  assign hold_start = accept && !bypass_q && sram_corrected;

  // The decode of a word that will be held sees uncorrected data, so its
  // checks skip that cycle
  logic decode_checked;

  assign decode_checked = valid_q && (from_flops_q || !sram_corrected);

  asu_sobj_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (decode_checked),
      .op_i           (op_q),
      .record_i       (record),
      .uncorrectable_i(uncorrectable),
      .head_amount_i  (head_amount),
      .head_next_i    (head_next),
      .decision_o     (decision_o)
  );

  assign valid_o = valid_q;
  assign op_o = op_q;
  assign bypass_o = bypass_q;
  assign hold_o = hold_q;
  assign accept_o = accept;
  assign load_o = accept || hold_q;
  assign advance_o = (accept && !hold_start) || hold_q;
  assign corrected_o = hold_q || (bypass_q && (bypass_class == ECC_CORRECTED));
  assign record_o = record;

  // Assertions
  `ASU_ASSERT_KNOWN(ControlKnown_A, {valid_q, bypass_q, hold_q, from_flops_q, from_hold_q})
  `ASU_ASSERT(FlopSelects_A, (from_flops_q == (bypass_q || hold_q)) && (from_hold_q == !bypass_q))
  `ASU_ASSERT(SyndromeClass_A, first |-> (sram_syndrome == '0) == (sram_class == ECC_CLEAN))

  // A hold follows only an accepted SRAM read with a corrected word, keeps
  // its operation and lasts exactly one cycle. A bypass never holds.
  `ASU_ASSERT(HoldFromSram_A, hold_q |-> $past(first && !squash && !bypass_q && sram_corrected))
  `ASU_ASSERT(HoldOneCycle_A, hold_q |=> !hold_q)
  `ASU_ASSERT(HoldKeepsOperation_A, hold_q |-> valid_q && $stable(op_q))
  `ASU_ASSERT(BypassNeverHolds_A, bypass_q |=> !hold_q)
  `ASU_ASSERT_NEVER(HoldWithBypass_A, hold_q && bypass_q)
  `ASU_ASSERT_NEVER(AcceptInHold_A, hold_q && accept)
  `ASU_ASSERT_NEVER(GrantInHold_A, hold_q && grant_i)
  `ASU_ASSERT_NEVER(HoldUncorrectable_A, hold_q && (decision_o.action == ACT_UNCORRECTABLE))

`ifndef SYNTHESIS
  // Every accepted operation reaches the compute stage once, the held one a
  // cycle late, so the counts differ by the operations in flight
  int unsigned accepted_q;
  int unsigned computed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 0;
      computed_q <= 0;
    end else begin
      accepted_q <= accepted_q + int'(accept);
      computed_q <= computed_q + int'(compute_valid_i);
    end
  end

  `ASU_ASSERT(OperationsKept_A, accepted_q - computed_q == int'(compute_valid_i) + int'(hold_q))
`endif

  `ASU_COVER(Bypass_C, valid_q && bypass_q)
  `ASU_COVER(Squash_C, first && squash)
  `ASU_COVER(Hold_C, hold_q)
  `ASU_COVER(HoldCore_C, hold_q && (op_q.src == SOBJ_SRC_CORE))
  `ASU_COVER(HoldDoorbell_C, hold_q && (op_q.src == SOBJ_SRC_DBL))
  `ASU_COVER(BypassCorrected_C, accept && bypass_q && (bypass_class == ECC_CORRECTED))
  `ASU_COVER(BypassUncorrectable_C, accept && bypass_q && (bypass_class == ECC_UNCORRECTABLE))
  `ASU_COVER(BypassAfterHold_C, valid_q && bypass_q && $past(hold_q, 2))

endmodule
