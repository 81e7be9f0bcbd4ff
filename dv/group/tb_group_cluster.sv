// One cluster of the group: the ASU with its cores, home, DMA master and APB master

module tb_group_cluster
  import asu_pkg::*;
  import tb_group_pkg::*;
#(
  parameter int unsigned Cluster = 0
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      link_out_valid_o,
  input  logic      link_out_ready_i,
  output link_msg_t link_out_o,
  input  logic      link_in_valid_i,
  output logic      link_in_ready_o,
  input  link_msg_t link_in_i,
  output logic      irq_error_o
);

  // Core channels
  logic core_req_valid;
  logic core_req_ready;
  core_req_t core_req;
  logic core_rsp_valid;
  logic core_rsp_ready = 1'b0;
  core_rsp_t core_rsp;

  // Home port
  logic home_req_valid;
  logic home_req_ready;
  home_req_t home_req;
  logic home_rel_valid;
  logic home_rel_ready;
  home_rel_t home_rel;
  logic home_rsp_valid;
  logic home_rsp_ready;
  home_rsp_t home_rsp;
  logic home_notice_valid;
  logic home_notice_ready;
  home_notice_t home_notice;

  // Doorbell port
  logic axi_aw_valid;
  logic axi_aw_ready;
  axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  axi_b_t axi_b;
  logic axi_ar_valid;
  logic axi_ar_ready;
  axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  axi_r_t axi_r;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic [NumDomains-1:0] irq_threshold;

  asu_top u_asu (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .core_req_valid_i   (core_req_valid),
    .core_req_ready_o   (core_req_ready),
    .core_req_i         (core_req),
    .core_rsp_valid_o   (core_rsp_valid),
    .core_rsp_ready_i   (core_rsp_ready),
    .core_rsp_o         (core_rsp),
    .home_req_valid_o   (home_req_valid),
    .home_req_ready_i   (home_req_ready),
    .home_req_o         (home_req),
    .home_rel_valid_o   (home_rel_valid),
    .home_rel_ready_i   (home_rel_ready),
    .home_rel_o         (home_rel),
    .home_rsp_valid_i   (home_rsp_valid),
    .home_rsp_ready_o   (home_rsp_ready),
    .home_rsp_i         (home_rsp),
    .home_notice_valid_i(home_notice_valid),
    .home_notice_ready_o(home_notice_ready),
    .home_notice_i      (home_notice),
    .axi_aw_valid_i     (axi_aw_valid),
    .axi_aw_ready_o     (axi_aw_ready),
    .axi_aw_i           (axi_aw),
    .axi_w_valid_i      (axi_w_valid),
    .axi_w_ready_o      (axi_w_ready),
    .axi_w_i            (axi_w),
    .axi_b_valid_o      (axi_b_valid),
    .axi_b_ready_i      (axi_b_ready),
    .axi_b_o            (axi_b),
    .axi_ar_valid_i     (axi_ar_valid),
    .axi_ar_ready_o     (axi_ar_ready),
    .axi_ar_i           (axi_ar),
    .axi_r_valid_o      (axi_r_valid),
    .axi_r_ready_i      (axi_r_ready),
    .axi_r_o            (axi_r),
    .apb_i              (apb_req),
    .apb_o              (apb_rsp),
    .cluster_id_i       (cluster_id_t'(Cluster)),
    .link_out_valid_o   (link_out_valid_o),
    .link_out_ready_i   (link_out_ready_i),
    .link_out_o         (link_out_o),
    .link_in_valid_i    (link_in_valid_i),
    .link_in_ready_o    (link_in_ready_o),
    .link_in_i          (link_in_i),
    .irq_error_o        (irq_error_o),
    .irq_threshold_o    (irq_threshold)
  );

  // Cores and the directed port, merged round robin
  logic [GroupRequesters-1:0] requester_valid;
  logic [GroupRequesters-1:0] requester_hold;
  logic [GroupRequesters-1:0] requester_ready;
  core_req_t requester_req[GroupRequesters];
  int grant;

  for (genvar i = 0; i < GroupRequesters; i++) begin : g_core
    tb_group_core #(
      .Cluster(Cluster),
      .Index  (i)
    ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_o(requester_valid[i]),
      .req_o      (requester_req[i]),
      .req_hold_o (requester_hold[i]),
      .req_ready_i(requester_ready[i])
    );
  end

  tb_req_arbiter u_arbiter (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(requester_valid),
    .req_i  (requester_req),
    .hold_i (requester_hold),
    .ready_o(requester_ready),
    .valid_o(core_req_valid),
    .req_o  (core_req),
    .ready_i(core_req_ready),
    .grant_o(grant)
  );

  tb_home u_home (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (home_req_valid),
    .req_ready_o   (home_req_ready),
    .req_i         (home_req),
    .rel_valid_i   (home_rel_valid),
    .rel_ready_o   (home_rel_ready),
    .rel_i         (home_rel),
    .rsp_valid_o   (home_rsp_valid),
    .rsp_ready_i   (home_rsp_ready),
    .rsp_o         (home_rsp),
    .notice_valid_o(home_notice_valid),
    .notice_ready_i(home_notice_ready),
    .notice_o      (home_notice)
  );

  tb_apb_master u_apb (
    .clk_i(clk_i),
    .apb_o(apb_req),
    .apb_i(apb_rsp)
  );

  tb_group_dma #(
    .Cluster(Cluster)
  ) u_dma (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .aw_valid_o(axi_aw_valid),
    .aw_ready_i(axi_aw_ready),
    .aw_o      (axi_aw),
    .w_valid_o (axi_w_valid),
    .w_ready_i (axi_w_ready),
    .w_o       (axi_w),
    .b_valid_i (axi_b_valid),
    .b_ready_o (axi_b_ready),
    .b_i       (axi_b),
    .ar_valid_o(axi_ar_valid),
    .ar_ready_i(axi_ar_ready),
    .ar_o      (axi_ar),
    .r_valid_i (axi_r_valid),
    .r_ready_o (axi_r_ready),
    .r_i       (axi_r)
  );

  // Caching-core accesses queued by the tests. A test keeps at most one store open at a
  // time, so the stores the home counts are those of store_open in order.
  home_job_t store_open[$];
  int unsigned stores_counted = 0;

  always @(posedge clk_i) begin
    home_job_t job;
    if (!rst_ni) begin
      store_open.delete();
      stores_counted = 0;
    end else begin
      while (group.home_jobs[Cluster].size() > 0) begin
        job = group.home_jobs[Cluster].pop_front();
        case (job.kind)
          HOME_STORE: begin
            u_home.core_store(job.line, job.word, job.core, job.value);
            store_open.push_back(job);
          end
          HOME_LOAD: u_home.core_load(job.line, job.core);
          default: u_home.core_evict(job.line, job.core);
        endcase
      end
    end
  end

  // Ownership epochs as the home port shows them, for the single-instance model
  word_idx_t acquire_word[NumOwnedLines];

  function automatic void home_events();
    home_job_t job;
    while (stores_counted < u_home.core_stores && store_open.size() > 0) begin
      job = store_open.pop_front();
      stores_counted++;
      group.stores_applied[Cluster]++;
      if (group.single_on) group.single[Cluster].core_write(job.line, job.word, job.value);
    end
    if (group.single_on && home_rsp_valid && home_rsp_ready && home_rsp.kind == HRSP_GRANT)
      group.single[Cluster].epoch_open(home_rsp.line, acquire_word[home_rsp.id[SlotIdxWidth-1:0]],
                                       home_rsp.data);
    if (group.single_on && home_rel_valid && home_rel_ready &&
        (home_rel.kind == HREL_RELEASE || home_rel.has_data))
      group.single[Cluster].epoch_close(home_rel.line, home_rel.word, home_rel.data);
    if (home_req_valid && home_req_ready && home_req.kind == HREQ_ACQUIRE)
      acquire_word[home_req.id[SlotIdxWidth-1:0]] = home_req.word;
  endfunction

  // Requests, answers and the reset rule of the core and home ports
  int unsigned edges_after_reset = 0;
  int unsigned requests = 0;
  int unsigned answers = 0;
  int unsigned rsp_stalled = 0;
  bit rsp_waiting = 0;
  core_rsp_t rsp_held;

  always @(posedge clk_i) begin
    if (!rst_ni) edges_after_reset = 0;
    else if (edges_after_reset < 1_000_000) edges_after_reset++;

    if (group.cycle > 1 && (!rst_ni || edges_after_reset < FirstTransferEdge) &&
        (core_req_ready || core_rsp_valid || home_req_valid || home_rel_valid || home_rsp_ready ||
         home_notice_ready || axi_aw_ready || axi_w_ready || axi_b_valid))
      group.error($sformatf("cluster %0d: a ready or valid is high %s", Cluster,
                            rst_ni ? $sformatf("at edge %0d after rst_ni rose", edges_after_reset) :
                                     "while rst_ni is low"));
    if (rst_ni && edges_after_reset == FirstTransferEdge && !core_req_ready)
      group.error($sformatf("cluster %0d: core_req_ready_o low at the first edge after reset",
                            Cluster));

    if (group.single_on) group.single[Cluster].mon_cycle(group.cycle, core_rsp_ready);
    if (rst_ni) home_events();
    if (rst_ni && core_req_valid && core_req_ready) begin
      requests++;
      group.model.core_accepted(Cluster, core_req, group.cycle);
      if (group.single_on)
        group.single[Cluster].accept_beat(core_req, grant, group.cycle,
                                          core_rsp_valid && core_rsp_ready ?
                                              int'({core_rsp.source, core_rsp.tag}) : -1);
    end
    if (rst_ni && core_rsp_valid && core_rsp_ready) begin
      tb_pkg::tb_req_t req;
      answers++;
      rsp_waiting = 0;
      group.model.core_answer(Cluster, core_rsp, group.cycle);
      if (group.single_on) void'(group.single[Cluster].check_response(core_rsp, req));
      group.last_answer_cycle = group.cycle;
    end else if (rst_ni && core_rsp_valid) begin
      if (rsp_waiting && core_rsp != rsp_held)
        group.error($sformatf("cluster %0d: response changed while it waited for ready", Cluster));
      rsp_waiting = 1;
      rsp_held = core_rsp;
      rsp_stalled++;
    end else begin
      rsp_waiting = 0;
    end

    if (rst_ni && home_notice_valid && home_notice_ready) begin
      group.last_notice[Cluster][home_notice.line] = group.cycle;
      if (group.single_on) group.single[Cluster].mon_notice(home_notice.line);
    end

    core_rsp_ready <= !group.rsp_stall[Cluster] && $urandom_range(99) < group.rsp_ready_pct[Cluster];
  end

endmodule
