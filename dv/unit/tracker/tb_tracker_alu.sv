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

    // Test controls
    input int unsigned pop_permille_i,
    input logic        pop_stall_i,

    output int unsigned error_count_o,
    output int unsigned queue_count_o,
    output logic        busy_o
);

  logic        stage1_valid_q;
  trk_idx_t    stage1_entry_q;
  slot_idx_t   stage1_slot_q;
  logic        stage2_valid_q;
  trk_idx_t    stage2_entry_q;
  slot_idx_t   stage2_slot_q;
  int unsigned queue_count_q;
  logic        pop_q;

  int unsigned errors = 0;

  assign done_valid_o  = stage2_valid_q;
  assign done_entry_o  = stage2_entry_q;
  assign wb_valid_o    = stage2_valid_q;
  assign wb_slot_o     = stage2_slot_q;
  assign rsp_credit_o  = pop_q;
  assign error_count_o = errors;
  assign queue_count_o = queue_count_q;
  assign busy_o        = stage1_valid_q || stage2_valid_q || queue_count_q != 0 || pop_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage1_entry_q <= '0;
      stage1_slot_q  <= '0;
      stage2_entry_q <= '0;
      stage2_slot_q  <= '0;
      queue_count_q  <= 0;
      pop_q          <= 1'b0;
    end else begin
      logic pop;

      stage1_valid_q <= issue_valid_i;
      stage1_entry_q <= issue_i.entry;
      stage1_slot_q  <= issue_i.slot;
      stage2_valid_q <= stage1_valid_q;
      stage2_entry_q <= stage1_entry_q;
      stage2_slot_q  <= stage1_slot_q;

      // The response of a finished operation is pushed with its done
      pop = queue_count_q != 0 && !pop_stall_i && $urandom_range(999) < pop_permille_i;
      if (stage2_valid_q && queue_count_q >= AluRspDepth) begin
        $display("ERROR alu model: response pushed into a full queue of %0d", AluRspDepth);
        errors++;
      end
      queue_count_q <= queue_count_q + (stage2_valid_q ? 1 : 0) - (pop ? 1 : 0);
      pop_q         <= pop;
    end
  end

endmodule
