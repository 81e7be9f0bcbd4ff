// Atomics and synchronization unit at one cluster's home node.
// Far atomics enter through asu_ingress, chain per line in asu_tracker, take
// line ownership through asu_own and execute in the shared asu_alu. Every
// answer leaves through asu_resp. asu_csr holds the configuration and the
// error log. The reset is synchronized here and drives every unit.

module asu_top
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core request and response
    input  logic      core_req_valid_i,
    output logic      core_req_ready_o,
    input  core_req_t core_req_i,
    output logic      core_rsp_valid_o,
    input  logic      core_rsp_ready_i,
    output core_rsp_t core_rsp_o,

    // Home port
    output logic         home_req_valid_o,
    input  logic         home_req_ready_i,
    output home_req_t    home_req_o,
    output logic         home_rel_valid_o,
    input  logic         home_rel_ready_i,
    output home_rel_t    home_rel_o,
    input  logic         home_rsp_valid_i,
    output logic         home_rsp_ready_o,
    input  home_rsp_t    home_rsp_i,
    input  logic         home_notice_valid_i,
    output logic         home_notice_ready_o,
    input  home_notice_t home_notice_i,

    // AXI4 doorbell subordinate
    input  logic    axi_aw_valid_i,
    output logic    axi_aw_ready_o,
    input  axi_ax_t axi_aw_i,
    input  logic    axi_w_valid_i,
    output logic    axi_w_ready_o,
    input  axi_w_t  axi_w_i,
    output logic    axi_b_valid_o,
    input  logic    axi_b_ready_i,
    output axi_b_t  axi_b_o,
    input  logic    axi_ar_valid_i,
    output logic    axi_ar_ready_o,
    input  axi_ax_t axi_ar_i,
    output logic    axi_r_valid_o,
    input  logic    axi_r_ready_i,
    output axi_r_t  axi_r_o,

    // APB4 configuration
    input  apb_req_t apb_i,
    output apb_rsp_t apb_o,

    // Interrupts
    output logic irq_error_o,
    output logic irq_threshold_o
);

  localparam int unsigned NumErrSources = 1;

  // Reset
  logic rst_n;

  asu_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Configuration and status
  csr_cfg_t                       cfg;
  logic                           flush_req;
  logic                           flush_busy;
  logic                           block_idle;
  logic       [NumErrSources-1:0] err_valid;
  err_event_t [NumErrSources-1:0] err_event;

  // Ingress to tracker
  logic                           trk_alloc_valid;
  logic                           trk_alloc_ready;
  trk_req_t                       trk_alloc_req;
  logic                           src_release_valid;
  source_t                        src_release_source;

  // Ingress responses
  logic                           ing_rsp_valid;
  logic                           ing_rsp_ready;
  core_rsp_t                      ing_rsp;

  // Tracker and home agent
  logic                           lookup_valid;
  line_t                          lookup_line;
  word_idx_t                      lookup_word;
  trk_idx_t                       lookup_entry;
  logic                           lookup_ack;
  slot_idx_t                      lookup_slot;
  logic       [NumOwnedLines-1:0] slot_ready;
  word_idx_t  [NumOwnedLines-1:0] slot_word;
  data_t      [NumOwnedLines-1:0] slot_data;
  logic       [NumOwnedLines-1:0] slot_clear;
  logic       [NumOwnedLines-1:0] slot_held;

  // Issue and write-back
  logic                           issue_valid;
  alu_issue_t                     issue;
  logic                           wb_valid;
  slot_idx_t                      wb_slot;
  data_t                          wb_data;
  logic                           done_valid;
  trk_idx_t                       done_entry;

  // ALU responses and internal notices
  logic                           alu_rsp_valid;
  core_rsp_t                      alu_rsp;
  logic                           alu_rsp_pop;
  logic                           int_notice_valid;
  line_t                          int_notice_line;

  // Idle reports
  logic                           ingress_idle;
  logic                           tracker_idle;
  logic                           own_idle;
  logic                           alu_idle;
  logic                           resp_idle;

  assign block_idle = ingress_idle & tracker_idle & own_idle & alu_idle & resp_idle;

  asu_ingress u_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .core_req_valid_i    (core_req_valid_i),
      .core_req_ready_o    (core_req_ready_o),
      .core_req_i          (core_req_i),
      .cfg_i               (cfg),
      .trk_valid_o         (trk_alloc_valid),
      .trk_ready_i         (trk_alloc_ready),
      .trk_req_o           (trk_alloc_req),
      .src_release_valid_i (src_release_valid),
      .src_release_source_i(src_release_source),
      .rsp_valid_o         (ing_rsp_valid),
      .rsp_ready_i         (ing_rsp_ready),
      .rsp_o               (ing_rsp),
      .err_valid_o         (err_valid[0]),
      .err_o               (err_event[0]),
      .idle_o              (ingress_idle)
  );

  asu_tracker u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .alloc_valid_i (trk_alloc_valid),
      .alloc_ready_o (trk_alloc_ready),
      .alloc_req_i   (trk_alloc_req),
      .lookup_valid_o(lookup_valid),
      .lookup_line_o (lookup_line),
      .lookup_word_o (lookup_word),
      .lookup_entry_o(lookup_entry),
      .lookup_ack_i  (lookup_ack),
      .lookup_slot_i (lookup_slot),
      .slot_ready_i  (slot_ready),
      .slot_word_i   (slot_word),
      .slot_clear_i  (slot_clear),
      .slot_held_o   (slot_held),
      .issue_valid_o (issue_valid),
      .issue_o       (issue),
      .done_valid_i  (done_valid),
      .done_entry_i  (done_entry),
      .rsp_credit_i  (alu_rsp_pop),
      .idle_o        (tracker_idle)
  );

  asu_own u_own (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lookup_valid_i  (lookup_valid),
      .lookup_line_i   (lookup_line),
      .lookup_word_i   (lookup_word),
      .lookup_entry_i  (lookup_entry),
      .lookup_ack_o    (lookup_ack),
      .lookup_slot_o   (lookup_slot),
      .slot_ready_o    (slot_ready),
      .slot_word_o     (slot_word),
      .slot_data_o     (slot_data),
      .slot_clear_o    (slot_clear),
      .slot_held_i     (slot_held),
      .issue_valid_i   (issue_valid),
      .issue_slot_i    (issue.slot),
      .wb_valid_i      (wb_valid),
      .wb_slot_i       (wb_slot),
      .wb_data_i       (wb_data),
      .home_req_valid_o(home_req_valid_o),
      .home_req_ready_i(home_req_ready_i),
      .home_req_o      (home_req_o),
      .home_rel_valid_o(home_rel_valid_o),
      .home_rel_ready_i(home_rel_ready_i),
      .home_rel_o      (home_rel_o),
      .home_rsp_valid_i(home_rsp_valid_i),
      .home_rsp_ready_o(home_rsp_ready_o),
      .home_rsp_i      (home_rsp_i),
      .flush_i         (flush_req),
      .flush_busy_o    (flush_busy),
      .idle_o          (own_idle)
  );

  asu_alu u_alu (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .issue_valid_i (issue_valid),
      .issue_i       (issue),
      .slot_data_i   (slot_data),
      .wb_valid_o    (wb_valid),
      .wb_slot_o     (wb_slot),
      .wb_data_o     (wb_data),
      .done_valid_o  (done_valid),
      .done_entry_o  (done_entry),
      .rsp_valid_o   (alu_rsp_valid),
      .rsp_o         (alu_rsp),
      .notice_valid_o(int_notice_valid),
      .notice_line_o (int_notice_line),
      .idle_o        (alu_idle)
  );

  asu_resp u_resp (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ing_valid_i      (ing_rsp_valid),
      .ing_ready_o      (ing_rsp_ready),
      .ing_rsp_i        (ing_rsp),
      .alu_valid_i      (alu_rsp_valid),
      .alu_rsp_i        (alu_rsp),
      .alu_pop_o        (alu_rsp_pop),
      .alu_sent_o       (src_release_valid),
      .alu_sent_source_o(src_release_source),
      .sobj_valid_i     (1'b0),
      .sobj_ready_o     (),
      .sobj_rsp_i       ('0),
      .wake_valid_i     (1'b0),
      .wake_ready_o     (),
      .wake_rsp_i       ('0),
      .mon_valid_i      (1'b0),
      .mon_ready_o      (),
      .mon_rsp_i        ('0),
      .core_rsp_valid_o (core_rsp_valid_o),
      .core_rsp_ready_i (core_rsp_ready_i),
      .core_rsp_o       (core_rsp_o),
      .idle_o           (resp_idle)
  );

  asu_csr #(
      .NumErrSources(NumErrSources)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_i          (apb_i),
      .apb_o          (apb_o),
      .cfg_o          (cfg),
      .flush_o        (flush_req),
      .flush_busy_i   (flush_busy),
      .idle_i         (block_idle),
      .err_valid_i    (err_valid),
      .err_i          (err_event),
      .irq_error_o    (irq_error_o),
      .irq_threshold_o(irq_threshold_o)
  );

  // Notices are accepted every cycle out of reset. No monitor can be armed
  // until the monitor unit is in place, so a notice has nothing to wake.
  logic notice_accept_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      notice_accept_q <= 1'b0;
    end else begin
      notice_accept_q <= 1'b1;
    end
  end

  assign home_notice_ready_o = notice_accept_q;

  // The doorbell port accepts no transfer until the object engine is in place
  assign axi_aw_ready_o      = 1'b0;
  assign axi_w_ready_o       = 1'b0;
  assign axi_b_valid_o       = 1'b0;
  assign axi_b_o             = '0;
  assign axi_ar_ready_o      = 1'b0;
  assign axi_r_valid_o       = 1'b0;
  assign axi_r_o             = '0;

endmodule
