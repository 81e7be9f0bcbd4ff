# M42 clears the fail flag in the default item of the compute stage's action
# case, which only the unused action code 4'hf reaches

# The read stage's decision goes straight into the compute stage here, the
# way the engine registers it together with the operation and the record, so
# the proof covers every action the decision can hold. The decision and the
# read stage's own nets are left unmatched, so each compared net of the
# compute stage is proved from the read stage inputs.
[gold]
write_file decode_exec.sv <<EOT
module asu_sobj_decode_exec
  import asu_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  sobj_op_t       op_i,
    input  obj_record_t    record_i,
    input  logic           parity_error_i,
    input  count_t         head_amount_i,
    input  waiter_idx_t    head_next_i,
    input  logic           combined_i,
    input  logic           kept_i,
    input  logic           free_valid_i,
    input  waiter_idx_t    free_idx_i,
    input  logic           parked_any_i,
    output obj_record_t    record_o,
    output logic           rsp_valid_o,
    output status_e        rsp_status_o,
    output data_t          rsp_data_o,
    output logic           doorbell_fail_o,
    output data_t          doorbell_data_o,
    output obj_state_t     state_o,
    output wait_req_t      wait_o,
    output logic           continuation_o,
    output logic           err_valid_o,
    output err_code_e      err_code_o,
    output logic           threshold_o,
    output logic           keep_o,
    output logic           answer_o,
    output logic           answer_error_o,
    output logic           complete_o,
    output count_t         posted_o,
    output count_t         granted_o
);
  sobj_decision_t decision;

  asu_sobj_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_i),
      .op_i          (op_i),
      .record_i      (record_i),
      .parity_error_i(parity_error_i),
      .head_amount_i (head_amount_i),
      .head_next_i   (head_next_i),
      .decision_o    (decision)
  );

  asu_sobj_exec u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_i),
      .op_i           (op_i),
      .decision_i     (decision),
      .record_i       (record_i),
      .combined_i     (combined_i),
      .kept_i         (kept_i),
      .free_valid_i   (free_valid_i),
      .free_idx_i     (free_idx_i),
      .parked_any_i   (parked_any_i),
      .record_o       (record_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_status_o   (rsp_status_o),
      .rsp_data_o     (rsp_data_o),
      .doorbell_fail_o(doorbell_fail_o),
      .doorbell_data_o(doorbell_data_o),
      .state_o        (state_o),
      .wait_o         (wait_o),
      .continuation_o (continuation_o),
      .err_valid_o    (err_valid_o),
      .err_code_o     (err_code_o),
      .threshold_o    (threshold_o),
      .keep_o         (keep_o),
      .answer_o       (answer_o),
      .answer_error_o (answer_error_o),
      .complete_o     (complete_o),
      .posted_o       (posted_o),
      .granted_o      (granted_o)
  );
endmodule
EOT
read_slang -DSYNTHESIS -I ../rtl --top asu_sobj_decode_exec ../rtl/asu_pkg.sv ../rtl/asu_sobj_decode.sv gold.sv decode_exec.sv
prep -top asu_sobj_decode_exec
flatten

[gate]
read_slang -DSYNTHESIS -I ../rtl --top asu_sobj_decode_exec ../rtl/asu_pkg.sv ../rtl/asu_sobj_decode.sv gate.sv decode_exec.sv
prep -top asu_sobj_decode_exec
flatten

[match asu_sobj_decode_exec]
gold-nomatch decision*
gold-nomatch u_decode.*
gold-nomatch u_exec.decision_i*

[strategy sat]
use sat
depth 1
