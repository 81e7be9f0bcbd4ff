// Shared two-stage ALU of the far-atomic path. Stage one reads the operands and works out the
// low half, and stage two finishes the high half and drives write-back, done, response and
// notice from its registers. A monitor arm is a compare-read, and stage two resolves its
// monitor with the compare result.

`include "asu_assert.svh"

module asu_alu
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           issue_valid_i,
    input alu_issue_t                     issue_i,
    input data_t      [NumOwnedLines-1:0] slot_data_i,

    output logic      wb_valid_o,
    output slot_idx_t wb_slot_o,
    output data_t     wb_data_o,

    output logic     done_valid_o,
    output trk_idx_t done_entry_o,

    output logic      rsp_valid_o,
    output core_rsp_t rsp_o,

    // Monitor arms
    output logic        mon_resolve_valid_o,
    output mon_handle_t mon_resolve_handle_o,
    output logic        mon_resolve_equal_o,
    input  logic        mon_resolve_hit_i,
    output logic        arm_release_valid_o,
    output source_t     arm_release_source_o,
    output logic        arm_credit_o,

    output logic  notice_valid_o,
    output line_t notice_line_o,

    output logic idle_o
);

  localparam int unsigned HalfWidth = DataWidth / 2;

  typedef logic [HalfWidth-1:0] half_t;

  typedef struct packed {
    trk_idx_t entry;
    slot_idx_t slot;
    trk_kind_e kind;
    alu_src_e src;
    mon_handle_t handle;
    alu_op_e op;
    size_e size;
    logic upper;
    line_t line;
    source_t source;
    tag_t tag;
    data_t old_word;
    data_t operand;
    half_t compare_high;
    half_t sum_low;
    logic carry;
    logic less_low;
    logic match_low;
  } stage1_t;

  // Half of the word that a 32-bit operation works on
  function automatic half_t pick_half(data_t word, size_e size, logic upper);
    return (size == SIZE_32 && upper) ? word[DataWidth-1:HalfWidth] : word[HalfWidth-1:0];
  endfunction

  function automatic data_t extend(half_t value, logic sign);
    return {{HalfWidth{sign & value[HalfWidth-1]}}, value};
  endfunction

  logic      stage1_valid_q;
  stage1_t   stage1_q;
  stage1_t   stage1_d;

  logic      out_valid_q;
  logic      wb_valid_q;
  logic      rsp_valid_q;
  logic      armed_q;
  logic      notice_valid_q;
  slot_idx_t wb_slot_q;
  data_t     wb_data_q;
  trk_idx_t  done_entry_q;
  core_rsp_t rsp_q;
  line_t     notice_line_q;

  // Operand select
  logic      forward;
  data_t     slot_word;
  data_t     old_word;
  half_t     old_low;
  logic      sign_extend;
  data_t     operand_narrow;
  data_t     compare_narrow;
  data_t     operand;
  data_t     compare;

  // A slot issued two cycles earlier is still in the write-back register, so
  // we forward it. An arm that read its word through the home brings it in
  // data, and a refused arm has no value at all.
  assign forward = wb_valid_q && (wb_slot_q == issue_i.slot);
  assign slot_word = forward ? wb_data_q : slot_data_i[issue_i.slot];
  assign old_word = (issue_i.src == SRC_SLOT) ? slot_word : issue_i.data;
  assign old_low = pick_half(old_word, issue_i.size, issue_i.upper);

  // MINU and MAXU zero-extend a 32-bit operand. Every other operation
  // sign-extends, which is what the signed compare needs and leaves the low
  // half of the other results unchanged.
  assign sign_extend = !(issue_i.op inside {ALU_MINU, ALU_MAXU});

  assign operand_narrow = extend(issue_i.data[HalfWidth-1:0], sign_extend);
  assign compare_narrow = extend(issue_i.compare[HalfWidth-1:0], sign_extend);
  assign operand = (issue_i.size == SIZE_32) ? operand_narrow : issue_i.data;
  assign compare = (issue_i.size == SIZE_32) ? compare_narrow : issue_i.compare;

  // Low half of the add, compare and CAS match
  always_comb begin
    stage1_d.entry                     = issue_i.entry;
    stage1_d.slot                      = issue_i.slot;
    stage1_d.kind                      = issue_i.kind;
    stage1_d.src                       = issue_i.src;
    stage1_d.handle                    = issue_i.handle;
    stage1_d.op                        = issue_i.op;
    stage1_d.size                      = issue_i.size;
    stage1_d.upper                     = issue_i.upper;
    stage1_d.line                      = issue_i.line;
    stage1_d.source                    = issue_i.source;
    stage1_d.tag                       = issue_i.tag;
    stage1_d.old_word                  = old_word;
    stage1_d.operand                   = operand;
    stage1_d.compare_high              = compare[DataWidth-1:HalfWidth];
    {stage1_d.carry, stage1_d.sum_low} = {1'b0, old_low} + {1'b0, operand[HalfWidth-1:0]};
    stage1_d.less_low                  = old_low < operand[HalfWidth-1:0];
    stage1_d.match_low                 = old_low == compare[HalfWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= issue_valid_i;
    end
  end

  // Data registers load every cycle, because an enable costs a mux per bit
  // and the valid flags qualify them.
  always_ff @(posedge clk_i) begin
    stage1_q <= stage1_d;
  end

  // High half
  half_t old_half;
  logic  old_sign_extend;
  data_t old_narrow;
  data_t old_value;
  half_t old_high;
  half_t operand_high;
  half_t sum_high;
  logic  signed_compare;
  logic  less_high_signed;
  logic  less_high_unsigned;
  logic  less;
  logic  match;

  assign old_half = pick_half(stage1_q.old_word, stage1_q.size, stage1_q.upper);
  assign old_sign_extend = !(stage1_q.op inside {ALU_MINU, ALU_MAXU});
  assign old_narrow = extend(old_half, old_sign_extend);
  assign old_value = (stage1_q.size == SIZE_32) ? old_narrow : stage1_q.old_word;

  assign old_high = old_value[DataWidth-1:HalfWidth];
  assign operand_high = stage1_q.operand[DataWidth-1:HalfWidth];
  assign sum_high = old_high + operand_high + HalfWidth'(stage1_q.carry);
  assign signed_compare = stage1_q.op inside {ALU_MIN, ALU_MAX};
  assign less_high_signed = $signed(old_high) < $signed(operand_high);
  assign less_high_unsigned = old_high < operand_high;
  assign less = (old_high == operand_high) ? stage1_q.less_low :
      (signed_compare ? less_high_signed : less_high_unsigned);
  assign match = stage1_q.match_low && (old_high == stage1_q.compare_high);

  // Result select
  data_t result;

  always_comb begin
    case (stage1_q.op)
      ALU_SWAP:          result = stage1_q.operand;
      ALU_ADD:           result = {sum_high, stage1_q.sum_low};
      ALU_XOR:           result = old_value ^ stage1_q.operand;
      ALU_AND:           result = old_value & stage1_q.operand;
      ALU_OR:            result = old_value | stage1_q.operand;
      ALU_MIN, ALU_MINU: result = less ? old_value : stage1_q.operand;
      ALU_MAX, ALU_MAXU: result = less ? stage1_q.operand : old_value;
      ALU_CAS:           result = match ? stage1_q.operand : old_value;
      ALU_CMP_READ:      result = old_value;
      default:           result = old_value;
    endcase
  end

  // A 32-bit result goes back into the half picked by upper
  data_t new_word;
  data_t rsp_data;

  always_comb begin
    new_word = result;
    if (stage1_q.size == SIZE_32) begin
      new_word = stage1_q.old_word;
      if (stage1_q.upper) begin
        new_word[DataWidth-1:HalfWidth] = result[HalfWidth-1:0];
      end else begin
        new_word[HalfWidth-1:0] = result[HalfWidth-1:0];
      end
    end
  end

  assign rsp_data = (stage1_q.size == SIZE_32) ? extend(old_half, 1'b1) : stage1_q.old_word;

  // Monitor resolution. An arm whose value equals the expected one and whose
  // monitor saw no notice is armed and leaves no response here.
  logic arm_resolve;
  logic retry;
  logic armed;

  assign arm_resolve = stage1_valid_q && (stage1_q.kind == KIND_ARM) && (stage1_q.src != SRC_RETRY);
  assign retry = stage1_q.src == SRC_RETRY;
  assign armed = arm_resolve && match && !mon_resolve_hit_i;

  // Every operation on a slot writes it back, a compare-read with the word
  // unchanged, because the home agent counts an operation in flight until its
  // write-back. Only a compare-read raises no notice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      wb_valid_q     <= 1'b0;
      rsp_valid_q    <= 1'b0;
      armed_q        <= 1'b0;
      notice_valid_q <= 1'b0;
    end else begin
      out_valid_q    <= stage1_valid_q;
      wb_valid_q     <= stage1_valid_q && (stage1_q.src == SRC_SLOT);
      rsp_valid_q    <= stage1_valid_q && !armed;
      armed_q        <= armed;
      notice_valid_q <= stage1_valid_q && (stage1_q.op != ALU_CMP_READ);
    end
  end

  always_ff @(posedge clk_i) begin
    wb_slot_q     <= stage1_q.slot;
    wb_data_q     <= new_word;
    done_entry_q  <= stage1_q.entry;
    rsp_q.data    <= retry ? '0 : rsp_data;
    rsp_q.status  <= retry ? ST_RETRY : ST_OK;
    rsp_q.source  <= stage1_q.source;
    rsp_q.tag     <= stage1_q.tag;
    notice_line_q <= stage1_q.line;
  end

  // Outputs
  assign wb_valid_o           = wb_valid_q;
  assign wb_slot_o            = wb_slot_q;
  assign wb_data_o            = wb_data_q;
  assign done_valid_o         = out_valid_q;
  assign done_entry_o         = done_entry_q;
  assign rsp_valid_o          = rsp_valid_q;
  assign rsp_o                = rsp_q;
  assign notice_valid_o       = notice_valid_q;
  assign notice_line_o        = notice_line_q;
  assign idle_o               = !stage1_valid_q && !out_valid_q;

  assign mon_resolve_valid_o  = arm_resolve;
  assign mon_resolve_handle_o = stage1_q.handle;
  assign mon_resolve_equal_o  = match;

  // The reserved response place goes back to the tracker, and the source's
  // quota charge ends, when an arm is armed
  assign arm_release_valid_o  = armed_q;
  assign arm_release_source_o = rsp_q.source;
  assign arm_credit_o         = armed_q;

  // Fields that the ALU does not use
  logic unused_issue;

  assign unused_issue = ^issue_i.word;

  // Assertions
  logic op_legal;
  logic slot_pair;

`ifndef SYNTHESIS
  logic stage2_arm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_arm_q <= 1'b0;
    end else begin
      stage2_arm_q <= stage1_valid_q && (stage1_q.kind == KIND_ARM);
    end
  end
`endif

  assign slot_pair = (issue_i.src == SRC_SLOT) && (stage1_q.src == SRC_SLOT);
  assign op_legal = issue_i.op inside {ALU_SWAP, ALU_ADD, ALU_XOR, ALU_AND, ALU_OR, ALU_MIN,
      ALU_MAX, ALU_MINU, ALU_MAXU, ALU_CAS, ALU_CMP_READ};

  `ASU_ASSERT_KNOWN(IssueValidKnown_A, issue_valid_i)
  `ASU_ASSERT_KNOWN(IssueKnown_A, issue_valid_i ? issue_i : '0)
  `ASU_ASSERT_NEVER(IssueIllegalOp_A, issue_valid_i && !op_legal)
  `ASU_ASSERT_NEVER(SameSlotBackToBack_A,
                    issue_valid_i && stage1_valid_q && slot_pair && (issue_i.slot == stage1_q.slot))
  `ASU_ASSERT_KNOWN(OperandKnown_A, issue_valid_i ? old_word : '0)
  `ASU_COVER(ForwardUsed_C, issue_valid_i && forward)
  `ASU_COVER(BackToBack_C, issue_valid_i && stage1_valid_q)

  // Only arms read from the home or pass a RETRY, and an arm leaves its word
  // unchanged and raises no notice
  `ASU_ASSERT_NEVER(NonSlotAtomic_A,
                    issue_valid_i && (issue_i.src != SRC_SLOT) && (issue_i.kind != KIND_ARM))
  `ASU_ASSERT_NEVER(ArmOpIsCompareRead_A,
                    issue_valid_i && (issue_i.kind == KIND_ARM) && (issue_i.op != ALU_CMP_READ))
  `ASU_ASSERT_NEVER(IllegalSource_A,
                    issue_valid_i && !(issue_i.src inside {SRC_SLOT, SRC_READ, SRC_RETRY}))
  `ASU_ASSERT_NEVER(
      ArmWritesWord_A,
      stage1_valid_q && (stage1_q.kind == KIND_ARM) && (new_word != stage1_q.old_word))
  `ASU_ASSERT_NEVER(ArmNotice_A, notice_valid_o && stage2_arm_q)
  `ASU_ASSERT_KNOWN(ResolveValidKnown_A, mon_resolve_valid_o)
  `ASU_ASSERT_KNOWN(ResolveHitKnown_A, mon_resolve_valid_o ? mon_resolve_hit_i : 1'b0)
  `ASU_ASSERT_KNOWN(ArmReleaseKnown_A, arm_release_valid_o)
  `ASU_COVER(ArmArmed_C, armed)
  `ASU_COVER(ArmHit_C, arm_resolve && match && mon_resolve_hit_i)
  `ASU_COVER(ArmDiffers_C, arm_resolve && !match)
  `ASU_COVER(ArmFromRead_C, arm_resolve && stage1_q.src == SRC_READ)
  `ASU_COVER(ArmRetry_C, stage1_valid_q && retry)

endmodule
