// Synthesized asu_top from X: every control output known through and after reset

`timescale 1ns / 1ps

module tb_gls_reset;
  import asu_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic core_req_ready;
  logic core_rsp_valid;
  core_rsp_t core_rsp;
  logic home_req_valid;
  home_req_t home_req;
  logic home_rel_valid;
  home_rel_t home_rel;
  logic home_rsp_ready;
  logic home_notice_ready;
  logic axi_aw_ready;
  logic axi_w_ready;
  logic axi_b_valid;
  axi_b_t axi_b;
  logic axi_ar_ready;
  logic axi_r_valid;
  axi_r_t axi_r;
  apb_rsp_t apb_rsp;
  logic link_out_valid;
  link_msg_t link_out;
  logic link_in_ready;
  logic irq_error;
  logic [NumDomains-1:0] irq_threshold;

  // Idle inputs, every sink ready
  asu_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_req_valid_i   (1'b0),
      .core_req_ready_o   (core_req_ready),
      .core_req_i         ('0),
      .core_rsp_valid_o   (core_rsp_valid),
      .core_rsp_ready_i   (1'b1),
      .core_rsp_o         (core_rsp),
      .home_req_valid_o   (home_req_valid),
      .home_req_ready_i   (1'b1),
      .home_req_o         (home_req),
      .home_rel_valid_o   (home_rel_valid),
      .home_rel_ready_i   (1'b1),
      .home_rel_o         (home_rel),
      .home_rsp_valid_i   (1'b0),
      .home_rsp_ready_o   (home_rsp_ready),
      .home_rsp_i         ('0),
      .home_notice_valid_i(1'b0),
      .home_notice_ready_o(home_notice_ready),
      .home_notice_i      ('0),
      .axi_aw_valid_i     (1'b0),
      .axi_aw_ready_o     (axi_aw_ready),
      .axi_aw_i           ('0),
      .axi_w_valid_i      (1'b0),
      .axi_w_ready_o      (axi_w_ready),
      .axi_w_i            ('0),
      .axi_b_valid_o      (axi_b_valid),
      .axi_b_ready_i      (1'b1),
      .axi_b_o            (axi_b),
      .axi_ar_valid_i     (1'b0),
      .axi_ar_ready_o     (axi_ar_ready),
      .axi_ar_i           ('0),
      .axi_r_valid_o      (axi_r_valid),
      .axi_r_ready_i      (1'b1),
      .axi_r_o            (axi_r),
      .apb_i              ('0),
      .apb_o              (apb_rsp),
      .cluster_id_i       (cluster_id_t'(1)),
      .link_out_valid_o   (link_out_valid),
      .link_out_ready_i   (1'b1),
      .link_out_o         (link_out),
      .link_in_valid_i    (1'b0),
      .link_in_ready_o    (link_in_ready),
      .link_in_i          ('0),
      .irq_error_o        (irq_error),
      .irq_threshold_o    (irq_threshold)
  );

  always #5 clk = ~clk;

  localparam int unsigned NumOutputs = 20;

  string output_name[NumOutputs] = '{
      "core_req_ready_o",
      "core_rsp_valid_o",
      "home_req_valid_o",
      "home_rel_valid_o",
      "home_rsp_ready_o",
      "home_notice_ready_o",
      "axi_aw_ready_o",
      "axi_w_ready_o",
      "axi_b_valid_o",
      "axi_b_o.resp",
      "axi_ar_ready_o",
      "axi_r_valid_o",
      "axi_r_o.resp",
      "axi_r_o.last",
      "apb_o.pready",
      "apb_o.pslverr",
      "irq_error_o",
      "irq_threshold_o",
      "link_out_valid_o",
      "link_in_ready_o"
  };
  int unsigned unknown_count[NumOutputs];
  string first_unknown[NumOutputs];
  string phase;
  int unsigned cycle;

  task automatic check(input int unsigned index, input logic [NumDomains-1:0] value);
    if (^value === 1'bx) begin
      if (unknown_count[index] == 0) first_unknown[index] = $sformatf("%s cycle %0d", phase, cycle);
      unknown_count[index]++;
    end
  endtask

  task automatic check_outputs();
    check(0, core_req_ready);
    check(1, core_rsp_valid);
    check(2, home_req_valid);
    check(3, home_rel_valid);
    check(4, home_rsp_ready);
    check(5, home_notice_ready);
    check(6, axi_aw_ready);
    check(7, axi_w_ready);
    check(8, axi_b_valid);
    check(9, axi_b.resp);
    check(10, axi_ar_ready);
    check(11, axi_r_valid);
    check(12, axi_r.resp);
    check(13, axi_r.last);
    check(14, apb_rsp.pready);
    check(15, apb_rsp.pslverr);
    check(16, irq_error);
    check(17, irq_threshold);
    check(18, link_out_valid);
    check(19, link_in_ready);
  endtask

  // Outputs are sampled at the falling edge, between the clock edges that move them
  initial begin
    int unsigned failed;

    #2 rst_n = 1'b0;
    phase = "in reset,";
    for (cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;

    phase = "after reset,";
    for (cycle = 1; cycle <= IdleCycles; cycle++) begin
      @(negedge clk);
      check_outputs();
    end

    failed = 0;
    for (int i = 0; i < NumOutputs; i++) begin
      if (unknown_count[i] != 0) begin
        $display("unknown: %s in %0d of %0d samples, first %s", output_name[i], unknown_count[i],
                 ResetCycles + IdleCycles, first_unknown[i]);
        failed++;
      end
    end
    if (failed == 0)
      $display(
          "PASS: all %0d control outputs known in reset and for %0d idle cycles after it",
          NumOutputs,
          IdleCycles
      );
    else $display("FAIL: %0d of %0d control outputs unknown", failed, NumOutputs);
    $finish;
  end

endmodule
