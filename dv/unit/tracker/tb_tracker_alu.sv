// Two-stage ALU pipeline and ALU response queue for the tracker testbench

module tb_tracker_alu
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       issue_valid_i,
    input  alu_issue_t issue_i,
    output logic       done_valid_o,
    output trk_idx_t   done_entry_o,
    output logic       wb_valid_o,
    output slot_idx_t  wb_slot_o,
    output logic       rsp_credit_o,
    output logic       arm_credit_o,

    // Monitor resolution of arms
    output logic        resolve_valid_o,
    output mon_handle_t resolve_handle_o,

    // Test controls
    input int unsigned pop_permille_i,
    input logic        pop_stall_i,
    input int unsigned armed_permille_i,

    output int unsigned error_count_o,
    output int unsigned queue_count_o,
    output int unsigned armed_count_o,
    output logic        busy_o
);

  logic        stage1_valid_q;
  alu_issue_t  stage1_q;
  logic        stage2_valid_q;
  trk_idx_t    stage2_entry_q;
  slot_idx_t   stage2_slot_q;
  logic        stage2_wb_q;
  logic        stage2_rsp_q;
  logic        arm_credit_q;
  int unsigned queue_count_q;
  logic        pop_q;

  int unsigned errors = 0;
  int unsigned armed_count = 0;

  // An arm that was given a monitor resolves in stage two and is armed at random
  logic        resolve;

  assign resolve = stage1_valid_q && stage1_q.kind == KIND_ARM && stage1_q.src != SRC_RETRY;

  assign resolve_valid_o  = resolve;
  assign resolve_handle_o = stage1_q.handle;

  assign done_valid_o     = stage2_valid_q;
  assign done_entry_o     = stage2_entry_q;
  assign wb_valid_o       = stage2_valid_q && stage2_wb_q;
  assign wb_slot_o        = stage2_slot_q;
  assign rsp_credit_o     = pop_q;
  assign arm_credit_o     = arm_credit_q;
  assign error_count_o    = errors;
  assign queue_count_o    = queue_count_q;
  assign armed_count_o    = armed_count;
  assign busy_o           = stage1_valid_q || stage2_valid_q || queue_count_q != 0 || pop_q ||
                            arm_credit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_q       <= '0;
      stage2_valid_q <= 1'b0;
      stage2_entry_q <= '0;
      stage2_slot_q  <= '0;
      stage2_wb_q    <= 1'b0;
      stage2_rsp_q   <= 1'b0;
      arm_credit_q   <= 1'b0;
      queue_count_q  <= 0;
      pop_q          <= 1'b0;
    end else begin
      logic pop;
      logic push;
      logic armed;

      armed = resolve && $urandom_range(999) < armed_permille_i;

      stage1_valid_q <= issue_valid_i;
      stage1_q       <= issue_i;
      stage2_valid_q <= stage1_valid_q;
      stage2_entry_q <= stage1_q.entry;
      stage2_slot_q  <= stage1_q.slot;
      stage2_wb_q    <= stage1_q.src == SRC_SLOT;
      stage2_rsp_q   <= !armed;
      arm_credit_q   <= armed;
      if (armed) armed_count++;

      // The response of a finished operation is pushed with its done, except
      // for an arm that was armed, whose place goes back at once
      push = stage2_valid_q && stage2_rsp_q;
      pop  = queue_count_q != 0 && !pop_stall_i && $urandom_range(999) < pop_permille_i;
      if (push && queue_count_q >= AluRspDepth) begin
        $display("ERROR alu model: response pushed into a full queue of %0d", AluRspDepth);
        errors++;
      end
      queue_count_q <= queue_count_q + (push ? 1 : 0) - (pop ? 1 : 0);
      pop_q         <= pop;
    end
  end

endmodule
