// Formal harness of asu_dma with a free AXI manager and an abstract object engine

package dma_formal_pkg;
  typedef struct packed {
    logic [3:0] id;
    logic [1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       in_window;
    logic       high;
    logic [2:0] index;
    logic       half;
  } narrow_ax_t;
endpackage

module dma_formal
  import asu_pkg::*;
  import dma_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_busy_i,

    // Manager with narrow fields, widened below. Bursts have up to four beats
    // and carry no data, to keep the state space small.
    input logic             aw_valid_i,
    input narrow_ax_t       aw_i,
    input logic             w_valid_i,
    input logic       [3:0] w_strb_i,
    input logic             w_last_i,
    input logic             b_ready_i,
    input logic             ar_valid_i,
    input narrow_ax_t       ar_i,
    input logic             r_ready_i,

    // Domain map of the AXI IDs, free in every cycle
    input domain_t [NumAxiIds-1:0] dma_domain_i,

    // Object engine
    input logic dbl_ready_i,
    input logic dbl_rsp_valid_i,
    input logic dbl_rsp_fail_i
);

  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned MaxOpenBursts = 6;
  localparam int unsigned MaxPending = 4;

  typedef logic [2:0] ptr_t;
  typedef logic [AxiIdWidth-1:0] seq_t;
  typedef logic [4:0] beat_count_t;
  typedef logic [3:0] pending_t;

  // W beats taken, write doorbells taken by the engine and results returned
  beat_count_t w_count_q;
  beat_count_t dbl_count_q;
  beat_count_t rsp_count_q;

  // Two window bases, one in each half of a 4 KiB page, and an address
  // outside both
  localparam addr_t UpperBase = 40'hff_ffff_f800;
  localparam addr_t LowerBase = 40'h12_3456_7000;
  localparam addr_t Outside = 40'h00_0000_1000;

  logic        lower_q;
  csr_cfg_t    cfg;
  domain_cfg_t dom_cfg;

  // An unreset register that keeps its value is a free constant
  always_ff @(posedge clk_i) begin
    lower_q <= lower_q;
  end

  always_comb begin
    cfg                = '0;
    cfg.obj_base       = lower_q ? LowerBase : UpperBase;
    dom_cfg            = '0;
    dom_cfg.dma_domain = dma_domain_i;
  end

  function automatic axi_ax_t widen(narrow_ax_t narrow);
    axi_ax_t wide;
    logic [ObjWindowOffsetWidth-1:0] offset;
    offset = {narrow.high ? 5'h1f : 5'h00, narrow.index, narrow.half, 2'b00};
    wide = '0;
    wide.id = axi_id_t'(narrow.id);
    wide.len = 8'(narrow.len);
    wide.size = narrow.size;
    wide.burst = axi_burst_e'(narrow.burst);
    wide.addr = narrow.in_window ? cfg.obj_base : Outside;
    wide.addr[ObjWindowOffsetWidth-1:0] = offset;
    return wide;
  endfunction

  axi_ax_t       axi_aw;
  axi_w_t        axi_w;
  axi_ax_t       axi_ar;
  sobj_dbl_rsp_t dbl_rsp;

  always_comb begin
    axi_aw     = widen(aw_i);
    axi_ar     = widen(ar_i);
    axi_w      = '0;
    axi_w.strb = AxiStrbWidth'(w_strb_i);
    axi_w.last = w_last_i;
`ifdef DOORBELL
    axi_w.data = AxiDataWidth'(w_count_q);
`endif
    dbl_rsp      = '0;
    dbl_rsp.fail = dbl_rsp_fail_i;
  end

  // Design under test
  logic          axi_aw_ready;
  logic          axi_w_ready;
  logic          axi_b_valid;
  axi_b_t        axi_b;
  logic          axi_ar_ready;
  logic          axi_r_valid;
  axi_r_t        axi_r;
  logic          dbl_valid;
  sobj_dbl_req_t dbl_req;
  logic          err_valid;
  err_event_t    err;
  logic          idle;

  asu_dma dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .dom_cfg_i      (dom_cfg),
      .init_busy_i    (init_busy_i),
      .axi_aw_valid_i (aw_valid_i),
      .axi_aw_ready_o (axi_aw_ready),
      .axi_aw_i       (axi_aw),
      .axi_w_valid_i  (w_valid_i),
      .axi_w_ready_o  (axi_w_ready),
      .axi_w_i        (axi_w),
      .axi_b_valid_o  (axi_b_valid),
      .axi_b_ready_i  (b_ready_i),
      .axi_b_o        (axi_b),
      .axi_ar_valid_i (ar_valid_i),
      .axi_ar_ready_o (axi_ar_ready),
      .axi_ar_i       (axi_ar),
      .axi_r_valid_o  (axi_r_valid),
      .axi_r_ready_i  (r_ready_i),
      .axi_r_o        (axi_r),
      .dbl_valid_o    (dbl_valid),
      .dbl_ready_i    (dbl_ready_i),
      .dbl_req_o      (dbl_req),
      .dbl_rsp_valid_i(dbl_rsp_valid_i),
      .dbl_rsp_i      (dbl_rsp),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .idle_o         (idle)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic dbl_fire;

  assign aw_fire  = aw_valid_i && axi_aw_ready;
  assign w_fire   = w_valid_i && axi_w_ready;
  assign b_fire   = axi_b_valid && b_ready_i;
  assign ar_fire  = ar_valid_i && axi_ar_ready;
  assign r_fire   = axi_r_valid && r_ready_i;
  assign dbl_fire = dbl_valid && dbl_ready_i;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Previous cycle of every handshake
  logic          aw_hold_q;
  logic          w_hold_q;
  logic          ar_hold_q;
  logic          b_hold_q;
  logic          r_hold_q;
  logic          dbl_hold_q;
  logic          dbl_fire_q;
  axi_ax_t       aw_prev_q;
  axi_w_t        w_prev_q;
  axi_ax_t       ar_prev_q;
  axi_b_t        b_prev_q;
  axi_r_t        r_prev_q;
  sobj_dbl_req_t dbl_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q  <= 1'b0;
      w_hold_q   <= 1'b0;
      ar_hold_q  <= 1'b0;
      b_hold_q   <= 1'b0;
      r_hold_q   <= 1'b0;
      dbl_hold_q <= 1'b0;
      dbl_fire_q <= 1'b0;
    end else begin
      aw_hold_q  <= aw_valid_i && !axi_aw_ready;
      w_hold_q   <= w_valid_i && !axi_w_ready;
      ar_hold_q  <= ar_valid_i && !axi_ar_ready;
      b_hold_q   <= axi_b_valid && !b_ready_i;
      r_hold_q   <= axi_r_valid && !r_ready_i;
      dbl_hold_q <= dbl_valid && !dbl_ready_i;
      dbl_fire_q <= dbl_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_prev_q  <= axi_aw;
    w_prev_q   <= axi_w;
    ar_prev_q  <= axi_ar;
    b_prev_q   <= axi_b;
    r_prev_q   <= axi_r;
    dbl_prev_q <= dbl_req;
  end

  // Doorbells at the engine
  pending_t pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + pending_t'(dbl_fire) - pending_t'(dbl_rsp_valid_i);
    end
  end

  // Write bursts in AW order. The manager numbers its bursts through the ID,
  // which the port carries as plain data, so ID equality checks the order.
  logic    [1:0] aw_len_q   [ShadowDepth];
  domain_t       aw_domain_q[ShadowDepth];
  seq_t          aw_tail_q;
  seq_t          w_ptr_q;
  seq_t          b_ptr_q;
  logic    [1:0] w_beat_q;
  seq_t          b_open;
  seq_t          w_open;

  assign b_open = aw_tail_q - b_ptr_q;
  assign w_open = aw_tail_q - w_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_tail_q <= '0;
      w_ptr_q   <= '0;
      b_ptr_q   <= '0;
      w_beat_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_fire) begin
        if (w_beat_q == aw_len_q[ptr_t'(w_ptr_q)]) begin
          w_ptr_q  <= w_ptr_q + 1'b1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      if (b_fire) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_len_q[ptr_t'(aw_tail_q)]    <= aw_i.len;
      aw_domain_q[ptr_t'(aw_tail_q)] <= dma_domain_i[aw_i.id];
    end
  end

  // Read bursts in AR order, numbered the same way
  logic [1:0] ar_len_q  [ShadowDepth];
  seq_t       ar_tail_q;
  seq_t       r_ptr_q;
  logic [1:0] r_beat_q;
  seq_t       r_open;

  assign r_open = ar_tail_q - r_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_tail_q <= '0;
      r_ptr_q   <= '0;
      r_beat_q  <= '0;
    end else begin
      if (ar_fire) begin
        ar_tail_q <= ar_tail_q + 1'b1;
      end
      if (r_fire) begin
        if (axi_r.last) begin
          r_ptr_q  <= r_ptr_q + 1'b1;
          r_beat_q <= '0;
        end else begin
          r_beat_q <= r_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      ar_len_q[ptr_t'(ar_tail_q)] <= ar_i.len;
    end
  end

  // Manager and engine rules
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (aw_hold_q) begin
      assume (aw_valid_i && (axi_aw == aw_prev_q));
    end
    if (w_hold_q) begin
      assume (w_valid_i && (axi_w == w_prev_q));
    end
    if (ar_hold_q) begin
      assume (ar_valid_i && (axi_ar == ar_prev_q));
    end
    if (dbl_rsp_valid_i) begin
      assume (pending_q != '0);
    end
    assume (aw_i.id == aw_tail_q);
    assume (ar_i.id == ar_tail_q);
`ifdef WRITE_ONLY
    assume (!ar_valid_i);
`endif
`ifdef READ_ONLY
    assume (!aw_valid_i && !w_valid_i);
`endif
  end

`ifdef DOORBELL
  // Every W beat of these bursts applies, so each gives exactly one doorbell
  beat_count_t       burst_end_q[ShadowDepth];

  // Doorbells walk the bursts in W order, which gives the burst of each
  seq_t              dbl_ptr_q;
  logic        [1:0] dbl_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbl_ptr_q  <= '0;
      dbl_beat_q <= '0;
    end else if (dbl_fire) begin
      if (dbl_beat_q == aw_len_q[ptr_t'(dbl_ptr_q)]) begin
        dbl_ptr_q  <= dbl_ptr_q + 1'b1;
        dbl_beat_q <= '0;
      end else begin
        dbl_beat_q <= dbl_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q   <= '0;
      dbl_count_q <= '0;
      rsp_count_q <= '0;
    end else begin
      w_count_q   <= w_count_q + beat_count_t'(w_fire);
      dbl_count_q <= dbl_count_q + beat_count_t'(dbl_fire);
      rsp_count_q <= rsp_count_q + beat_count_t'(dbl_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire && (w_beat_q == aw_len_q[ptr_t'(w_ptr_q)])) begin
      burst_end_q[ptr_t'(w_ptr_q)] <= w_count_q + 1'b1;
    end
  end

  always_comb begin
    assume (!ar_valid_i);
    assume (aw_i.in_window && (aw_i.size == 3'd3) && !aw_i.burst[1] && !aw_i.high);
    assume (w_strb_i == 4'hf);
    if (rst_ni) begin
      if (dbl_fire) begin
        assert (!dbl_req.read);
        assert (dbl_req.data == asu_pkg::count_t'(dbl_count_q));
        assert (dbl_count_q != w_count_q);
        assert (dbl_req.domain == aw_domain_q[ptr_t'(dbl_ptr_q)]);
      end
      if (axi_b_valid) begin
        assert ((w_count_q - rsp_count_q) <= (w_count_q - burst_end_q[ptr_t'(b_ptr_q)]));
      end
    end
  end
`else
  assign w_count_q   = '0;
  assign dbl_count_q = '0;
  assign rsp_count_q = '0;
`endif

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Outputs hold until their handshake
      if (b_hold_q) begin
        assert (axi_b_valid && (axi_b == b_prev_q));
      end
      if (r_hold_q) begin
        assert (axi_r_valid && (axi_r == r_prev_q));
      end
      if (dbl_hold_q) begin
        assert (dbl_valid && (dbl_req == dbl_prev_q));
      end

      // Bounded queues: bursts open at once and doorbells at the engine
      assert (b_open <= seq_t'(MaxOpenBursts));
      assert (r_open <= seq_t'(MaxOpenBursts));
      assert (pending_q <= pending_t'(MaxPending));

      // W beats only for a burst whose AW was taken, AWLEN + 1 of them
      if (w_fire) begin
        assert (w_open != '0);
      end

      // B in AW order, once per burst and only after its last W beat
      if (axi_b_valid) begin
        assert (b_open != '0);
        assert (b_ptr_q != w_ptr_q);
        assert (axi_b.id == b_ptr_q);
      end

      // R in AR order, ARLEN + 1 beats with RLAST on the last
      if (axi_r_valid) begin
        assert (r_open != '0);
        assert (axi_r.id == r_ptr_q);
        assert (axi_r.last == (r_beat_q == ar_len_q[ptr_t'(r_ptr_q)]));
      end
    end
  end

  // Reachable within the bounded depth
  always_comb begin
    if (rst_ni) begin
      cover (b_fire && (b_ptr_q == seq_t'(1)));
      cover (r_fire && axi_r.last && (r_ptr_q == seq_t'(1)));
      cover (b_open == seq_t'(MaxOpenBursts));
      cover (pending_q == pending_t'(MaxPending));
      cover (b_fire && (axi_b.resp == AXI_RESP_SLVERR));
      cover (r_fire && (axi_r.resp == AXI_RESP_DECERR));
      cover (b_fire && (b_open > seq_t'(1)) &&
             (aw_domain_q[ptr_t'(b_ptr_q)] != aw_domain_q[ptr_t'(b_ptr_q + 1'b1)]));
      cover (dbl_fire && dbl_fire_q && (dbl_req.domain != dbl_prev_q.domain));
    end
  end

endmodule
