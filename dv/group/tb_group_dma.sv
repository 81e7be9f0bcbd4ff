// DMA doorbell master of one cluster: single-beat writes from sixteen channels

module tb_group_dma
  import asu_pkg::*;
  import tb_group_pkg::*;
#(
  parameter int unsigned Cluster = 0
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  output logic    aw_valid_o,
  input  logic    aw_ready_i,
  output axi_ax_t aw_o,
  output logic    w_valid_o,
  input  logic    w_ready_i,
  output axi_w_t  w_o,
  input  logic    b_valid_i,
  output logic    b_ready_o,
  input  axi_b_t  b_i,
  output logic    ar_valid_o,
  input  logic    ar_ready_i,
  output axi_ax_t ar_o,
  input  logic    r_valid_i,
  output logic    r_ready_o,
  input  axi_r_t  r_i
);

  group_request aw_queue[$];
  group_request w_queue[$];
  group_request b_expect[$];
  bit b_waiting;
  axi_b_t b_held;

  int unsigned rings;
  int unsigned slverr_count;
  longint unsigned last_progress;

  initial begin
    aw_valid_o = 1'b0;
    w_valid_o = 1'b0;
    ar_valid_o = 1'b0;
    ar_o = '0;
    b_ready_o = 1'b0;
    r_ready_o = 1'b1;
    aw_o = '0;
    w_o = '0;
    b_waiting = 0;
    rings = 0;
    slverr_count = 0;
    last_progress = 0;
  end

  function automatic addr_t object_addr(int unsigned index);
    return ObjBaseReset + addr_t'(8 * index);
  endfunction

  function automatic void take_new();
    group_request r;
    while (group.dma_queue[Cluster].size() > 0) begin
      r = group.dma_queue[Cluster].pop_front();
      aw_queue.push_back(r);
      w_queue.push_back(r);
      b_expect.push_back(r);
    end
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && b_expect.size() == 0;
  endfunction

  // A ring goes to the port once its AW and its W are both transferred. Beats apply in
  // AW order, which is also W order for single-beat bursts.
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned applied;
  group_request sent[$];

  function automatic void note_applied();
    while (applied < aw_count && applied < w_count) begin
      group.model.dbl_accepted(sent[0], group.cycle);
      if (group.single_on)
        sent[0].single_handle = group.single[Cluster].dbl_write(sent[0].object, sent[0].amount,
                                                                group.cycle);
      void'(sent.pop_front());
      applied++;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    group_request r;
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      w_valid_o <= 1'b0;
      b_ready_o <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_expect.delete();
      sent.delete();
      aw_count = 0;
      w_count = 0;
      applied = 0;
      b_waiting = 0;
    end else begin
      take_new();
      if (idle()) last_progress = group.cycle;

      if (aw_valid_o && aw_ready_i) begin
        sent.push_back(aw_queue[0]);
        void'(aw_queue.pop_front());
        aw_count++;
        last_progress = group.cycle;
      end
      if (w_valid_o && w_ready_i) begin
        void'(w_queue.pop_front());
        w_count++;
        last_progress = group.cycle;
      end
      note_applied();

      if (b_valid_i && b_ready_o) begin
        b_waiting = 0;
        last_progress = group.cycle;
        if (b_expect.size() == 0) begin
          group.error($sformatf("cluster %0d: B with ID %0d and no write outstanding", Cluster, b_i.id));
        end else begin
          r = b_expect.pop_front();
          if (b_i.id != axi_id_t'(r.channel))
            group.error($sformatf("cluster %0d: B with ID %0d, oldest write has ID %0d", Cluster,
                                  b_i.id, r.channel));
          if (b_i.resp == AXI_RESP_SLVERR) slverr_count++;
          rings++;
          group.model.dbl_answer(r, axi_resp_e'(b_i.resp), group.cycle);
          if (group.single_on)
            group.single[Cluster].dbl_burst_seen('{r.single_handle}, b_i.resp == AXI_RESP_SLVERR);
        end
      end else if (b_valid_i) begin
        if (b_waiting && b_i != b_held)
          group.error($sformatf("cluster %0d: B changed while BVALID waited", Cluster));
        b_waiting = 1;
        b_held = b_i;
      end

      if (!aw_valid_o || aw_ready_i) begin
        aw_valid_o <= aw_queue.size() > 0 && $urandom_range(99) < group.dma_valid_pct;
        if (aw_queue.size() > 0) begin
          axi_ax_t ax;
          ax = '0;
          ax.id = axi_id_t'(aw_queue[0].channel);
          ax.addr = object_addr(aw_queue[0].object);
          ax.len = 8'd0;
          ax.size = 3'd3;
          ax.burst = AXI_BURST_INCR;
          ax.cache = 4'($urandom);
          aw_o <= ax;
        end
      end
      if (!w_valid_o || w_ready_i) begin
        w_valid_o <= w_queue.size() > 0 && $urandom_range(99) < group.dma_valid_pct;
        if (w_queue.size() > 0)
          w_o <= '{data: {32'($urandom), w_queue[0].amount}, strb: '1, last: 1'b1};
      end
      b_ready_o <= $urandom_range(99) < group.dma_b_ready_pct;
    end
  end

  // Reads are not used by the group tests
  always @(posedge clk_i)
    if (rst_ni && r_valid_i) group.error($sformatf("cluster %0d: R beat with no read issued", Cluster));

endmodule
