// Atomics and synchronization unit at one cluster's home node. Far atomics and monitor arms
// pass through asu_ingress, asu_tracker and asu_own into the shared asu_alu, and armed
// monitors wait in asu_mon. Object operations from the cores, the doorbell port, the
// registers and the cluster link run in asu_sobj, and every answer leaves through asu_resp.
// asu_link combines barriers with the other clusters' units.

`include "asu_assert.svh"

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

    // Cluster link of combined barriers
    input  cluster_id_t cluster_id_i,
    output logic        link_out_valid_o,
    input  logic        link_out_ready_i,
    output link_msg_t   link_out_o,
    input  logic        link_in_valid_i,
    output logic        link_in_ready_o,
    input  link_msg_t   link_in_i,

    // Interrupts
    output logic                  irq_error_o,
    output logic [NumDomains-1:0] irq_threshold_o
);

  localparam int unsigned NumErrSources = 5;
  localparam int unsigned ErrIngress = 0;
  localparam int unsigned ErrSobj = 1;
  localparam int unsigned ErrDma = 2;
  localparam int unsigned ErrLinkMessage = 3;
  localparam int unsigned ErrLinkLocal = 4;

  // Id width of the home port
  localparam int unsigned HomePortIdWidth = 5;

  // Build checks. Verilator only warns about an elaboration $fatal under
  // -Wno-fatal, so we stop the simulation at time zero as well.
  if (ProofSizes) begin : g_proof_sizes
    $fatal(1, "asu_top is built with a proof-only size of asu_pkg (ASU_FORMAL_*)");
`ifndef SYNTHESIS
    initial $fatal(1, "asu_top is built with a proof-only size of asu_pkg (ASU_FORMAL_*)");
`endif
  end

  if (HomeIdWidth != HomePortIdWidth) begin : g_home_id_width
    $fatal(1, "HomeIdWidth %0d is not the home port id width", HomeIdWidth);
`ifndef SYNTHESIS
    initial $fatal(1, "HomeIdWidth %0d is not the home port id width", HomeIdWidth);
`endif
  end

  if (NumCombined > NumObjects) begin : g_combined_objects
    $fatal(1, "NumCombined %0d is more than NumObjects %0d", NumCombined, NumObjects);
`ifndef SYNTHESIS
    initial $fatal(1, "NumCombined %0d is more than NumObjects %0d", NumCombined, NumObjects);
`endif
  end

  // Reset synchronizer
  logic rst_n;

  asu_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Configuration and status
  csr_cfg_t                           cfg;
  logic                               flush_req;
  logic                               flush_busy;
  logic                               block_idle;
  logic           [NumErrSources-1:0] err_valid;
  err_event_t     [NumErrSources-1:0] err_event;
  logic                               tick;
  logic                               init_busy;

  // Software domains
  domain_cfg_t                        dom_cfg;
  trk_cap_t       [   NumDomains-1:0] trk_use;
  pool_cap_t      [   NumDomains-1:0] pool_use;
  mon_cap_t       [   NumDomains-1:0] mon_use;
  logic                               trk_free_valid;
  domain_t                            trk_free_domain;
  logic                               dom_err_valid;
  domain_t                            dom_err_domain;

  // Ingress to tracker
  logic                               trk_alloc_valid;
  logic                               trk_alloc_ready;
  trk_req_t                           trk_alloc_req;
  logic                               src_release_valid;
  source_t                            src_release_source;

  // Ingress to the object engine
  logic                               sobj_core_valid;
  logic                               sobj_core_ready;
  sobj_core_req_t                     sobj_core_req;

  // Doorbells
  logic                               dbl_valid;
  logic                               dbl_ready;
  sobj_dbl_req_t                      dbl_req;
  logic                               dbl_rsp_valid;
  sobj_dbl_rsp_t                      dbl_rsp;

  // Object commands and status
  logic                               obj_cmd_valid;
  logic                               obj_cmd_ready;
  obj_cmd_t                           obj_cmd;
  logic                               obj_cmd_done;
  logic                               obj_cmd_moved;
  obj_state_t                         obj_cmd_state;
  logic                               inject_arm;
  ecc_inject_t                        inject;
  logic                               inject_done;
  logic                               corrected_valid;
  obj_idx_t                           corrected_obj;
  logic                               thresh_valid;
  obj_idx_t                           thresh_obj;
  domain_t                            thresh_domain;

  // Object responses and wakes
  logic                               sobj_rsp_valid;
  logic                               sobj_rsp_ready;
  core_rsp_t                          sobj_rsp;
  logic                               wake_valid;
  logic                               wake_ready;
  core_rsp_t                          wake_rsp;

  // Combined barriers
  logic           [  NumCombined-1:0] combined;
  logic                               link_op_valid;
  logic                               link_op_ready;
  link_op_t                           link_op;
  logic                               link_event_valid;
  link_event_t                        link_event;
  combined_idx_t                      link_reg_index;
  link_cfg_t                          link_reg_cfg;
  link_state_t                        link_reg_state;
  logic                               link_cfg_write;
  combined_idx_t                      link_cfg_write_index;
  link_cfg_t                          link_cfg_write_data;
  link_cfg_t                          link_cfg_write_keep;
  logic                               link_cfg_write_done;
  logic                               link_cfg_write_refused;

  // Ingress responses
  logic                               ing_rsp_valid;
  logic                               ing_rsp_ready;
  core_rsp_t                          ing_rsp;

  // Tracker and home agent
  logic                               lookup_valid;
  line_t                              lookup_line;
  word_idx_t                          lookup_word;
  trk_idx_t                           lookup_entry;
  logic                               lookup_ack;
  slot_idx_t                          lookup_slot;
  logic           [NumOwnedLines-1:0] slot_ready;
  word_idx_t      [NumOwnedLines-1:0] slot_word;
  data_t          [NumOwnedLines-1:0] slot_data;
  logic           [NumOwnedLines-1:0] slot_clear;
  logic           [NumOwnedLines-1:0] slot_held;
  logic                               lookup_arm;
  logic                               lookup_read;

  // Issue and write-back
  logic                               issue_valid;
  logic                               slot_issue_valid;
  alu_issue_t                         issue;
  logic                               wb_valid;
  slot_idx_t                          wb_slot;
  data_t                              wb_data;
  logic                               done_valid;
  trk_idx_t                           done_entry;

  // ALU responses and internal notices
  logic                               alu_rsp_valid;
  core_rsp_t                          alu_rsp;
  logic                               alu_rsp_pop;
  logic                               int_notice_valid;
  line_t                              int_notice_line;

  // Arm path and monitors
  logic                               mon_alloc_valid;
  mon_alloc_t                         mon_alloc;
  logic                               mon_alloc_ok;
  mon_handle_t                        mon_alloc_handle;
  logic                               mon_resolve_valid;
  mon_handle_t                        mon_resolve_handle;
  logic                               mon_resolve_equal;
  logic                               mon_resolve_hit;
  logic                               arm_release_valid;
  source_t                            arm_release_source;
  logic                               arm_credit;
  logic                               mon_rsp_valid;
  logic                               mon_rsp_ready;
  core_rsp_t                          mon_rsp;

  // Idle reports
  logic                               ingress_idle;
  logic                               tracker_idle;
  logic                               own_idle;
  logic                               alu_idle;
  logic                               resp_idle;
  logic                               sobj_idle;
  logic                               dma_idle;
  logic                               mon_idle;
  logic                               link_idle;

  assign block_idle = ingress_idle & tracker_idle & own_idle & alu_idle & resp_idle & sobj_idle &
      dma_idle & mon_idle & link_idle;

  asu_ingress u_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .core_req_valid_i    (core_req_valid_i),
      .core_req_ready_o    (core_req_ready_o),
      .core_req_i          (core_req_i),
      .cfg_i               (cfg),
      .dom_cfg_i           (dom_cfg),
      .trk_valid_o         (trk_alloc_valid),
      .trk_ready_i         (trk_alloc_ready),
      .trk_req_o           (trk_alloc_req),
      .src_release_valid_i (src_release_valid),
      .src_release_source_i(src_release_source),
      .trk_free_valid_i    (trk_free_valid),
      .trk_free_domain_i   (trk_free_domain),
      .trk_use_o           (trk_use),
      .arm_release_valid_i (arm_release_valid),
      .arm_release_source_i(arm_release_source),
      .sobj_valid_o        (sobj_core_valid),
      .sobj_ready_i        (sobj_core_ready),
      .sobj_req_o          (sobj_core_req),
      .init_busy_i         (init_busy),
      .rsp_valid_o         (ing_rsp_valid),
      .rsp_ready_i         (ing_rsp_ready),
      .rsp_o               (ing_rsp),
      .err_valid_o         (err_valid[ErrIngress]),
      .err_o               (err_event[ErrIngress]),
      .idle_o              (ingress_idle)
  );

  asu_tracker u_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .alloc_valid_i     (trk_alloc_valid),
      .alloc_ready_o     (trk_alloc_ready),
      .alloc_req_i       (trk_alloc_req),
      .lookup_valid_o    (lookup_valid),
      .lookup_line_o     (lookup_line),
      .lookup_word_o     (lookup_word),
      .lookup_entry_o    (lookup_entry),
      .lookup_arm_o      (lookup_arm),
      .lookup_ack_i      (lookup_ack),
      .lookup_slot_i     (lookup_slot),
      .lookup_read_i     (lookup_read),
      .home_rsp_valid_i  (home_rsp_valid_i),
      .home_rsp_i        (home_rsp_i),
      .mon_alloc_valid_o (mon_alloc_valid),
      .mon_alloc_o       (mon_alloc),
      .mon_alloc_ok_i    (mon_alloc_ok),
      .mon_alloc_handle_i(mon_alloc_handle),
      .slot_ready_i      (slot_ready),
      .slot_word_i       (slot_word),
      .slot_clear_i      (slot_clear),
      .slot_held_o       (slot_held),
      .issue_valid_o     (issue_valid),
      .slot_issue_valid_o(slot_issue_valid),
      .issue_o           (issue),
      .done_valid_i      (done_valid),
      .done_entry_i      (done_entry),
      .rsp_credit_i      (alu_rsp_pop),
      .arm_credit_i      (arm_credit),
      .free_valid_o      (trk_free_valid),
      .free_domain_o     (trk_free_domain),
      .idle_o            (tracker_idle)
  );

  asu_own u_own (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lookup_valid_i  (lookup_valid),
      .lookup_line_i   (lookup_line),
      .lookup_word_i   (lookup_word),
      .lookup_entry_i  (lookup_entry),
      .lookup_arm_i    (lookup_arm),
      .lookup_ack_o    (lookup_ack),
      .lookup_slot_o   (lookup_slot),
      .lookup_read_o   (lookup_read),
      .slot_ready_o    (slot_ready),
      .slot_word_o     (slot_word),
      .slot_data_o     (slot_data),
      .slot_clear_o    (slot_clear),
      .slot_held_i     (slot_held),
      .issue_valid_i   (slot_issue_valid),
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
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .issue_valid_i       (issue_valid),
      .issue_i             (issue),
      .slot_data_i         (slot_data),
      .wb_valid_o          (wb_valid),
      .wb_slot_o           (wb_slot),
      .wb_data_o           (wb_data),
      .done_valid_o        (done_valid),
      .done_entry_o        (done_entry),
      .rsp_valid_o         (alu_rsp_valid),
      .rsp_o               (alu_rsp),
      .mon_resolve_valid_o (mon_resolve_valid),
      .mon_resolve_handle_o(mon_resolve_handle),
      .mon_resolve_equal_o (mon_resolve_equal),
      .mon_resolve_hit_i   (mon_resolve_hit),
      .arm_release_valid_o (arm_release_valid),
      .arm_release_source_o(arm_release_source),
      .arm_credit_o        (arm_credit),
      .notice_valid_o      (int_notice_valid),
      .notice_line_o       (int_notice_line),
      .idle_o              (alu_idle)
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
      .sobj_valid_i     (sobj_rsp_valid),
      .sobj_ready_o     (sobj_rsp_ready),
      .sobj_rsp_i       (sobj_rsp),
      .wake_valid_i     (wake_valid),
      .wake_ready_o     (wake_ready),
      .wake_rsp_i       (wake_rsp),
      .mon_valid_i      (mon_rsp_valid),
      .mon_ready_o      (mon_rsp_ready),
      .mon_rsp_i        (mon_rsp),
      .core_rsp_valid_o (core_rsp_valid_o),
      .core_rsp_ready_i (core_rsp_ready_i),
      .core_rsp_o       (core_rsp_o),
      .idle_o           (resp_idle)
  );

  asu_csr #(
      .NumErrSources(NumErrSources)
  ) u_csr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .apb_i                   (apb_i),
      .apb_o                   (apb_o),
      .cfg_o                   (cfg),
      .flush_o                 (flush_req),
      .flush_busy_i            (flush_busy),
      .idle_i                  (block_idle),
      .err_valid_i             (err_valid),
      .err_i                   (err_event),
      .obj_cmd_valid_o         (obj_cmd_valid),
      .obj_cmd_ready_i         (obj_cmd_ready),
      .obj_cmd_o               (obj_cmd),
      .obj_cmd_done_i          (obj_cmd_done),
      .obj_cmd_moved_i         (obj_cmd_moved),
      .obj_cmd_state_i         (obj_cmd_state),
      .init_busy_i             (init_busy),
      .thresh_valid_i          (thresh_valid),
      .thresh_obj_i            (thresh_obj),
      .thresh_domain_i         (thresh_domain),
      .inject_arm_o            (inject_arm),
      .inject_o                (inject),
      .inject_done_i           (inject_done),
      .corrected_valid_i       (corrected_valid),
      .corrected_obj_i         (corrected_obj),
      .cluster_id_i            (cluster_id_i),
      .link_reg_index_o        (link_reg_index),
      .link_reg_cfg_i          (link_reg_cfg),
      .link_reg_state_i        (link_reg_state),
      .link_cfg_write_o        (link_cfg_write),
      .link_cfg_write_index_o  (link_cfg_write_index),
      .link_cfg_write_data_o   (link_cfg_write_data),
      .link_cfg_write_keep_o   (link_cfg_write_keep),
      .link_cfg_write_done_i   (link_cfg_write_done),
      .link_cfg_write_refused_i(link_cfg_write_refused),
      .tick_o                  (tick),
      .dom_cfg_o               (dom_cfg),
      .trk_use_i               (trk_use),
      .pool_use_i              (pool_use),
      .mon_use_i               (mon_use),
      .dom_err_valid_i         (dom_err_valid),
      .dom_err_domain_i        (dom_err_domain),
      .irq_error_o             (irq_error_o),
      .irq_threshold_o         (irq_threshold_o)
  );

  asu_sobj u_sobj (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .dom_cfg_i         (dom_cfg),
      .core_valid_i      (sobj_core_valid),
      .core_ready_o      (sobj_core_ready),
      .core_req_i        (sobj_core_req),
      .dbl_valid_i       (dbl_valid),
      .dbl_ready_o       (dbl_ready),
      .dbl_req_i         (dbl_req),
      .dbl_rsp_valid_o   (dbl_rsp_valid),
      .dbl_rsp_o         (dbl_rsp),
      .cmd_valid_i       (obj_cmd_valid),
      .cmd_ready_o       (obj_cmd_ready),
      .cmd_i             (obj_cmd),
      .cmd_done_o        (obj_cmd_done),
      .cmd_moved_o       (obj_cmd_moved),
      .cmd_state_o       (obj_cmd_state),
      .combined_i        (combined),
      .link_valid_i      (link_op_valid),
      .link_ready_o      (link_op_ready),
      .link_op_i         (link_op),
      .link_event_valid_o(link_event_valid),
      .link_event_o      (link_event),
      .rsp_valid_o       (sobj_rsp_valid),
      .rsp_ready_i       (sobj_rsp_ready),
      .rsp_o             (sobj_rsp),
      .wake_valid_o      (wake_valid),
      .wake_ready_i      (wake_ready),
      .wake_o            (wake_rsp),
      .inject_arm_i      (inject_arm),
      .inject_i          (inject),
      .inject_done_o     (inject_done),
      .corrected_valid_o (corrected_valid),
      .corrected_obj_o   (corrected_obj),
      .thresh_valid_o    (thresh_valid),
      .thresh_obj_o      (thresh_obj),
      .thresh_domain_o   (thresh_domain),
      .pool_use_o        (pool_use),
      .dom_err_valid_o   (dom_err_valid),
      .dom_err_domain_o  (dom_err_domain),
      .init_busy_o       (init_busy),
      .err_valid_o       (err_valid[ErrSobj]),
      .err_o             (err_event[ErrSobj]),
      .idle_o            (sobj_idle)
  );

  asu_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .dom_cfg_i      (dom_cfg),
      .init_busy_i    (init_busy),
      .axi_aw_valid_i (axi_aw_valid_i),
      .axi_aw_ready_o (axi_aw_ready_o),
      .axi_aw_i       (axi_aw_i),
      .axi_w_valid_i  (axi_w_valid_i),
      .axi_w_ready_o  (axi_w_ready_o),
      .axi_w_i        (axi_w_i),
      .axi_b_valid_o  (axi_b_valid_o),
      .axi_b_ready_i  (axi_b_ready_i),
      .axi_b_o        (axi_b_o),
      .axi_ar_valid_i (axi_ar_valid_i),
      .axi_ar_ready_o (axi_ar_ready_o),
      .axi_ar_i       (axi_ar_i),
      .axi_r_valid_o  (axi_r_valid_o),
      .axi_r_ready_i  (axi_r_ready_i),
      .axi_r_o        (axi_r_o),
      .dbl_valid_o    (dbl_valid),
      .dbl_ready_i    (dbl_ready),
      .dbl_req_o      (dbl_req),
      .dbl_rsp_valid_i(dbl_rsp_valid),
      .dbl_rsp_i      (dbl_rsp),
      .err_valid_o    (err_valid[ErrDma]),
      .err_o          (err_event[ErrDma]),
      .idle_o         (dma_idle)
  );

  asu_link u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cluster_id_i       (cluster_id_i),
      .cfg_i              (cfg),
      .link_out_valid_o   (link_out_valid_o),
      .link_out_ready_i   (link_out_ready_i),
      .link_out_o         (link_out_o),
      .link_in_valid_i    (link_in_valid_i),
      .link_in_ready_o    (link_in_ready_o),
      .link_in_i          (link_in_i),
      .reg_index_i        (link_reg_index),
      .reg_cfg_o          (link_reg_cfg),
      .reg_state_o        (link_reg_state),
      .cfg_write_i        (link_cfg_write),
      .cfg_write_index_i  (link_cfg_write_index),
      .cfg_write_data_i   (link_cfg_write_data),
      .cfg_write_keep_i   (link_cfg_write_keep),
      .cfg_write_done_o   (link_cfg_write_done),
      .cfg_write_refused_o(link_cfg_write_refused),
      .combined_o         (combined),
      .event_valid_i      (link_event_valid),
      .event_i            (link_event),
      .op_valid_o         (link_op_valid),
      .op_ready_i         (link_op_ready),
      .op_o               (link_op),
      .err_valid_o        (err_valid[ErrLinkLocal:ErrLinkMessage]),
      .err_o              (err_event[ErrLinkLocal:ErrLinkMessage]),
      .idle_o             (link_idle)
  );

  asu_mon u_mon (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tick_i             (tick),
      .dom_cfg_i          (dom_cfg),
      .alloc_valid_i      (mon_alloc_valid),
      .alloc_i            (mon_alloc),
      .alloc_ok_o         (mon_alloc_ok),
      .alloc_handle_o     (mon_alloc_handle),
      .resolve_valid_i    (mon_resolve_valid),
      .resolve_handle_i   (mon_resolve_handle),
      .resolve_equal_i    (mon_resolve_equal),
      .resolve_hit_o      (mon_resolve_hit),
      .home_notice_valid_i(home_notice_valid_i),
      .home_notice_ready_o(home_notice_ready_o),
      .home_notice_i      (home_notice_i),
      .int_notice_valid_i (int_notice_valid),
      .int_notice_line_i  (int_notice_line),
      .rsp_valid_o        (mon_rsp_valid),
      .rsp_ready_i        (mon_rsp_ready),
      .rsp_o              (mon_rsp),
      .mon_use_o          (mon_use),
      .idle_o             (mon_idle)
  );

`ifndef SYNTHESIS
  // Port reset rule. Every ready and valid output is low while rst_ni is low and
  // up to the third edge after it rises, and the readies of the core request and
  // home ports are high from the fourth. A reset that is low from time zero only
  // acts at the first edge, so we check from the second.
  logic port_active;
  logic first_edge_seen;
  logic ports_open_q;

  assign port_active = core_req_ready_o || core_rsp_valid_o || home_req_valid_o ||
      home_rel_valid_o || home_rsp_ready_o || home_notice_ready_o || axi_aw_ready_o ||
      axi_w_ready_o || axi_b_valid_o || axi_ar_ready_o || axi_r_valid_o || apb_o.pready ||
      link_out_valid_o || link_in_ready_o;

  initial begin
    first_edge_seen = 1'b0;
    @(posedge clk_i);
    first_edge_seen <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  `ASU_ASSERT_NEVER(PortQuietInReset_A, !ports_open_q && port_active, clk_i, first_edge_seen)
  `ASU_ASSERT(ReadyAfterReset_A, $rose(ports_open_q) |-> core_req_ready_o, clk_i, first_edge_seen)
  `ASU_ASSERT(HomeReadyHigh_A, home_rsp_ready_o && home_notice_ready_o && link_in_ready_o, clk_i,
              first_edge_seen && ports_open_q)

  // Tracker entries by domain. Ingress charges an entry on the tracker's
  // handshake and takes it back when the tracker retires it, on the same edges
  // that set and clear the tracker's valid bits, so the counts agree in every
  // cycle.
  trk_cap_t [NumDomains-1:0] trk_held;

  always_comb begin
    trk_held = '0;
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      if (u_tracker.valid_q[i]) begin
        trk_held[u_tracker.req_q[i].domain] += trk_cap_t'(1);
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain_checks
    `ASU_ASSERT(TrackerUse_A, trk_use[d] == trk_held[d], clk_i, first_edge_seen && rst_n)
  end

  // Use of the shared resources, summed over the domains
  int unsigned trk_use_total;
  int unsigned pool_use_total;
  int unsigned mon_use_total;

  always_comb begin
    trk_use_total  = 0;
    pool_use_total = 0;
    mon_use_total  = 0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      trk_use_total += int'(trk_use[d]);
      pool_use_total += int'(pool_use[d]);
      mon_use_total += int'(mon_use[d]);
    end
  end

  `ASU_ASSERT(TrackerUseTotal_A, trk_use_total <= NumTrackers, clk_i, first_edge_seen && rst_n)
  `ASU_ASSERT(PoolUseTotal_A, pool_use_total <= NumWaiters, clk_i, first_edge_seen && rst_n)
  `ASU_ASSERT(MonitorUseTotal_A, mon_use_total <= NumMonitors, clk_i, first_edge_seen && rst_n)

  // Domain errors go to their own counts and never into the error log
  for (genvar e = 0; e < NumErrSources; e++) begin : g_err_checks
    `ASU_ASSERT_NEVER(DomainErrorLogged_A, err_valid[e] && (err_event[e].code == ERR_DOMAIN), clk_i,
                      first_edge_seen && rst_n)
  end
  `ASU_COVER(TrackerTwoDomains_C, (trk_use[0] != '0) && (trk_use[1] != '0), clk_i,
             first_edge_seen && rst_n)
`endif

endmodule
