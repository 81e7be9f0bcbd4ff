// Formal harness of asu_ingress with a free core, tracker, object engine and response channel

module ingress_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core requests
    input logic    core_valid_i,
    input opcode_e opcode_i,
    input size_e   size_i,
    input addr_t   addr_i,
    input data_t   data_i,
    input arg_t    arg_i,
    input source_t source_i,

    // The request to follow is picked by a free choice when it is accepted
    input logic watch_i,

    // Tracker, object engine and response channel
    input logic    trk_ready_i,
    input logic    release_valid_i,
    input source_t release_source_i,
    input logic    arm_release_valid_i,
    input source_t arm_release_source_i,
    input logic    sobj_ready_i,
    input logic    init_busy_i,
    input logic    rsp_ready_i,

    // Domains of the two sources, rewritten at will, and retiring entries
    input domain_t map_a_i,
    input domain_t map_b_i,
    input logic    free_valid_i,
    input domain_t free_domain_i
);

  localparam int unsigned WordOffsetWidth = $clog2(WordBytes);

  // The memory window holds every address and the object window is the top
  // 2 KiB, as after reset
  localparam addr_t ObjBase = addr_t'(-ObjWindowBytes);

  typedef trk_cap_t [NumDomains-1:0] use_vec_t;

  // Design under test
  logic           core_ready;
  core_req_t      core_req;
  csr_cfg_t       cfg;
  logic           trk_valid;
  trk_req_t       trk_req;
  logic           sobj_valid;
  sobj_core_req_t sobj_req;
  logic           rsp_valid;
  core_rsp_t      rsp;
  logic           err_valid;
  err_event_t     err;
  logic           idle;
  domain_cfg_t    dom_cfg;
  logic           free_valid;
  use_vec_t       trk_use;

  asu_ingress dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_req_valid_i    (core_valid_i),
      .core_req_ready_o    (core_ready),
      .core_req_i          (core_req),
      .cfg_i               (cfg),
      .dom_cfg_i           (dom_cfg),
      .trk_valid_o         (trk_valid),
      .trk_ready_i         (trk_ready_i),
      .trk_req_o           (trk_req),
      .src_release_valid_i (release_valid_i),
      .src_release_source_i(release_source_i),
      .arm_release_valid_i (arm_release_valid_i),
      .arm_release_source_i(arm_release_source_i),
      .trk_free_valid_i    (free_valid),
      .trk_free_domain_i   (free_domain_i),
      .trk_use_o           (trk_use),
      .sobj_valid_o        (sobj_valid),
      .sobj_ready_i        (sobj_ready_i),
      .sobj_req_o          (sobj_req),
      .init_busy_i         (init_busy_i),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_o               (rsp),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .idle_o              (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The quota and two sources are free constants. Sources are alike, so two
  // of them stand for every pair.
  quota_t  quota_q;
  quota_t  quota_limit;
  source_t source_a_q;
  source_t source_b_q;

  always_ff @(posedge clk_i) begin
    quota_q    <= quota_q;
    source_a_q <= source_a_q;
    source_b_q <= source_b_q;
  end

  assign quota_limit = (32'(quota_q) > NumTrackers) ? quota_t'(NumTrackers) : quota_q;

  // Tracker caps are free constants, from 0 to 63. Without DOMAIN every
  // source stays in domain 0 with the reset caps, and no entry retires.
  trk_cap_t [NumDomains-1:0] cap_q;
  logic     [NumDomains-1:0] capped;

  always_ff @(posedge clk_i) begin
    cap_q <= cap_q;
  end

  always_comb begin
    dom_cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_cfg.limit[d].pool    = pool_cap_t'(NumWaiters);
      dom_cfg.limit[d].monitor = mon_cap_t'(NumMonitors);
      dom_cfg.limit[d].tracker = trk_cap_t'(NumTrackers);
      capped[d]                = cap_q[d] < trk_cap_t'(NumTrackers);
    end
`ifdef DOMAIN
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_cfg.limit[d].tracker = cap_q[d];
    end
    dom_cfg.src_domain[source_a_q] = map_a_i;
    dom_cfg.src_domain[source_b_q] = map_b_i;
`endif
  end

`ifdef DOMAIN
  assign free_valid = free_valid_i;
`else
  assign free_valid = 1'b0;
`endif

  always_comb begin
    cfg          = '0;
    cfg.mem_base = '0;
    cfg.mem_mask = '0;
    cfg.obj_base = ObjBase;
    cfg.quota    = quota_q;
    cfg.tick_div = 16'd64;
  end

  // Requests. The n-th request carries n as its tag, and the second beat of a
  // 64-bit CAS carries the tag of its first.
  tag_t      request_count_q;
  logic      core_fire;
  logic      core_wait_q;
  core_req_t core_req_q;
  logic      pair_open_q;
  logic      pair_first;

  assign core_fire  = core_valid_i && core_ready;
  assign pair_first = opcode_i == OP_CAS && size_i == SIZE_64;

  always_comb begin
    core_req        = '0;
    core_req.opcode = opcode_i;
    core_req.size   = size_i;
    core_req.addr   = addr_i;
    core_req.data   = data_i;
    core_req.arg    = arg_i;
    core_req.source = source_i;
    core_req.tag    = request_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_count_q <= '0;
      core_wait_q     <= 1'b0;
      pair_open_q     <= 1'b0;
    end else begin
      core_wait_q <= core_valid_i && !core_ready;
      if (core_fire) begin
        pair_open_q <= pair_first;
        if (!pair_first) begin
          request_count_q <= request_count_q + 1'b1;
        end
      end
    end
  end

  addr_t   pair_addr_q;
  source_t pair_source_q;

  always_ff @(posedge clk_i) begin
    core_req_q <= core_req;
    if (core_fire && pair_first) begin
      pair_addr_q   <= addr_i;
      pair_source_q <= source_i;
    end
  end

  // A well-formed memory request, decoded from the interface rules
  logic mem_request;
  logic aligned;

  assign aligned = (size_i == SIZE_64) ? addr_i[WordOffsetWidth-1:0] == '0 :
      addr_i[WordOffsetWidth-2:0] == '0;
  assign mem_request = opcode_i inside {OP_AMO_SWAP, OP_AMO_ADD, OP_AMO_XOR, OP_AMO_AND,
      OP_AMO_OR, OP_AMO_MIN, OP_AMO_MAX, OP_AMO_MINU, OP_AMO_MAXU, OP_CAS, OP_CAS_NEW, OP_ARM} &&
      addr_i[AddrWidth-1:ObjWindowOffsetWidth] != ObjBase[AddrWidth-1:ObjWindowOffsetWidth] &&
      aligned;

  // Memory requests counted per source, from the tracker allocation to the
  // release of the response or the arm
  quota_t  [1:0] held_q;
  quota_t  [1:0] held_d;
  source_t [1:0] source_of;
  logic          trk_fire;
  logic          sobj_fire;
  logic          rsp_pending_q;
  logic          rsp_new;

  assign trk_fire  = trk_valid && trk_ready_i;
  assign sobj_fire = sobj_valid && sobj_ready_i;
  assign rsp_new   = rsp_valid && !rsp_pending_q;
  assign source_of = {source_b_q, source_a_q};

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      held_d[k] = held_q[k] + quota_t'(trk_fire && trk_req.source == source_of[k]) -
          quota_t'(release_valid_i && release_source_i == source_of[k]) -
          quota_t'(arm_release_valid_i && arm_release_source_i == source_of[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      rsp_pending_q <= 1'b0;
    end else begin
      held_q        <= held_d;
      rsp_pending_q <= rsp_valid && !rsp_ready_i;
    end
  end

  // Tracker entries held per domain, from the allocation to the retirement,
  // and the request that waits at the tracker port
  use_vec_t       dom_held_q;
  use_vec_t       dom_held_d;
  int unsigned    dom_held_total;
  logic           trk_wait_q;
  trk_req_t       trk_req_q;
  logic           sobj_wait_q;
  sobj_core_req_t sobj_req_q;
  logic           fire_last_q;
  domain_t        fire_domain_q;

  always_comb begin
    dom_held_total = 0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_held_d[d] = dom_held_q[d] + trk_cap_t'(trk_fire && trk_req.domain == domain_t'(d)) -
          trk_cap_t'(free_valid && free_domain_i == domain_t'(d));
      dom_held_total += int'(dom_held_q[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dom_held_q  <= '0;
      trk_wait_q  <= 1'b0;
      sobj_wait_q <= 1'b0;
      fire_last_q <= 1'b0;
    end else begin
      dom_held_q  <= dom_held_d;
      trk_wait_q  <= trk_valid && !trk_ready_i;
      sobj_wait_q <= sobj_valid && !sobj_ready_i;
      fire_last_q <= trk_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    trk_req_q     <= trk_req;
    sobj_req_q    <= sobj_req;
    fire_domain_q <= trk_req.domain;
  end

  // Followed request: its source's count in the cycle before a response
  // appears, which is the count its decode saw, and each way it can leave
  logic    watch_valid_q;
  tag_t    watch_tag_q;
  source_t watch_source_q;
  logic    watch_mem_q;
  logic    watch_pair_q;
  quota_t  watch_held_past_q;
  logic    watch_to_tracker_q;
  logic    watch_to_sobj_q;
  logic    watch_answered_q;
  quota_t  watch_held;
  logic    watch_pick;
  logic    watch_trk;
  logic    watch_sobj;
  logic    watch_rsp;

  assign watch_held = (watch_source_q == source_a_q) ? held_q[0] : held_q[1];
  assign watch_pick = core_fire && watch_i && !watch_valid_q && !pair_first;
  assign watch_trk  = watch_valid_q && trk_fire && trk_req.tag == watch_tag_q;
  assign watch_sobj = watch_valid_q && sobj_fire && sobj_req.tag == watch_tag_q;
  assign watch_rsp  = watch_valid_q && rsp_new && rsp.tag == watch_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q      <= 1'b0;
      watch_to_tracker_q <= 1'b0;
      watch_to_sobj_q    <= 1'b0;
      watch_answered_q   <= 1'b0;
    end else begin
      if (watch_pick) begin
        watch_valid_q <= 1'b1;
      end
      watch_to_tracker_q <= watch_to_tracker_q || watch_trk;
      watch_to_sobj_q    <= watch_to_sobj_q || watch_sobj;
      watch_answered_q   <= watch_answered_q || watch_rsp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_pick) begin
      watch_tag_q    <= request_count_q;
      watch_source_q <= source_i;
      watch_mem_q    <= mem_request;
      watch_pair_q   <= opcode_i == OP_CAS_NEW;
    end
    watch_held_past_q <= watch_held;
  end

  // Environment rules
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // A request holds until taken, and the beat after a 64-bit CAS first
    // beat is its partner
    assume (request_count_q != '1);
    if (core_wait_q) begin
      assume (core_valid_i && core_req == core_req_q);
    end
    if (pair_open_q && core_valid_i) begin
      assume (opcode_i == OP_CAS_NEW && size_i == SIZE_64);
      assume (addr_i == pair_addr_q && source_i == pair_source_q);
    end
    if (!pair_open_q) begin
      assume (opcode_i != OP_CAS_NEW);
    end

    // Two sources and two address regions, the object window and the bottom
    // of memory. The data does not matter.
    assume (source_a_q != source_b_q);
    assume (source_i == source_a_q || source_i == source_b_q);
    assume (addr_i[AddrWidth-1:ObjWindowOffsetWidth+1] == '0 ||
            addr_i[AddrWidth-1:ObjWindowOffsetWidth+1] == '1);
    assume (addr_i[ObjWindowOffsetWidth-1:LineOffsetWidth] == '0);
    assume (data_i[DataWidth-1:2] == '0 && arg_i == '0);

    // Releases come only for counted requests
    if (release_valid_i) begin
      assume (release_source_i == source_a_q || release_source_i == source_b_q);
    end
    if (arm_release_valid_i) begin
      assume (arm_release_source_i == source_a_q || arm_release_source_i == source_b_q);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      assume (32'(release_valid_i && release_source_i == source_of[k]) +
              32'(arm_release_valid_i && arm_release_source_i == source_of[k]) <= 32'(held_q[k]));
    end

    // The tracker has NumTrackers entries, and only a held entry retires
    if (dom_held_total >= NumTrackers) begin
      assume (!trk_ready_i);
    end
    if (free_valid) begin
      assume (dom_held_q[free_domain_i] != '0);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
`ifdef COUNT
      // No source holds more than its quota, and none is given a tracker
      // entry at quota. The count of the unit follows ours, and a request
      // that waits for the tracker passed its check.
      for (int unsigned k = 0; k < 2; k++) begin
        assert (held_q[k] <= quota_limit);
        if (trk_fire && trk_req.source == source_of[k]) begin
          assert (held_q[k] < quota_limit);
        end
        assert (dut.count_q[source_of[k]] == held_q[k]);
      end
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (source_t'(s) != source_a_q && source_t'(s) != source_b_q) begin
          assert (dut.count_q[s] == '0);
        end
      end
      if (dut.beat_valid_q) begin
        assert (dut.beat_q.source == source_a_q || dut.beat_q.source == source_b_q);
      end
      if (dut.trk_stall_q) begin
        assert (!dut.sobj_stall_q && (dut.single_mem || dut.pair_good));
        assert (dut.count_q[trk_req.source] < quota_limit);
      end
`elsif DOMAIN
      // The count of each domain follows ours and never passes a cap below
      // NumTrackers, and no entry is given at the cap. The domain is the
      // source's in the first decode cycle and holds while the request waits.
      for (int unsigned d = 0; d < NumDomains; d++) begin
        assert (dut.use_q[d] == dom_held_q[d]);
        assert (trk_use[d] == dom_held_q[d]);
        if (capped[d]) begin
          assert (dom_held_q[d] <= cap_q[d]);
          if (trk_fire && trk_req.domain == domain_t'(d)) begin
            assert (dom_held_q[d] < cap_q[d]);
          end
        end
      end
      assert (dom_held_total <= NumTrackers);
      if (free_valid) begin
        assert (dut.use_q[free_domain_i] != '0);
      end
      if (trk_valid && !trk_wait_q) begin
        assert (trk_req.domain == dom_cfg.src_domain[trk_req.source]);
      end
      if (sobj_valid && !sobj_wait_q) begin
        assert (sobj_req.domain == dom_cfg.src_domain[sobj_req.source]);
      end
      if (trk_wait_q) begin
        assert (trk_valid && trk_req == trk_req_q);
      end
      if (sobj_wait_q) begin
        assert (sobj_valid && sobj_req == sobj_req_q);
      end
      if (dut.beat_valid_q) begin
        assert (dut.beat_q.source == source_a_q || dut.beat_q.source == source_b_q);
      end
      assert (dut.trk_stall_q == trk_wait_q && dut.sobj_stall_q == sobj_wait_q);
      if (dut.sobj_stall_q) begin
        assert (!dut.trk_stall_q && dut.single_obj);
      end
      if (dut.trk_stall_q) begin
        assert (!dut.sobj_stall_q && (dut.single_mem || dut.pair_good));
        if (capped[trk_req.domain]) begin
          assert (dom_held_q[trk_req.domain] < cap_q[trk_req.domain]);
        end
      end
`else
      // The followed request leaves once. A memory request goes to the tracker
      // under its quota and is answered RETRY at quota, with nothing else and
      // no error logged.
      if (watch_trk || watch_sobj || watch_rsp) begin
        assert (!watch_to_tracker_q && !watch_to_sobj_q && !watch_answered_q);
        assert (32'(watch_trk) + 32'(watch_sobj) + 32'(watch_rsp) == 1);
      end
      if (watch_trk) begin
        assert (watch_mem_q && trk_req.source == watch_source_q);
        assert (watch_held < quota_limit);
      end
      if (watch_rsp && rsp.status == ST_RETRY) begin
        assert (rsp.source == watch_source_q && rsp.data == '0 && !err_valid);
        if (watch_mem_q) begin
          assert (watch_held_past_q >= quota_limit);
        end
      end
      if (watch_valid_q && watch_mem_q) begin
        assert (!watch_sobj);
        assert (!(watch_rsp && rsp.status != ST_RETRY));
      end
`endif
    end
  end

  // Reachable within the bounded depth
  always_comb begin
    if (rst_ni) begin
`ifdef DOMAIN
      // Two requests of one domain on consecutive cycles that fill its cap of
      // 2, RETRY at the cap below QUOTA, a remap under a request that waits
      // for the tracker, and a charge and a retirement of one domain in one
      // cycle
      cover (trk_fire && fire_last_q && fire_domain_q == trk_req.domain &&
             cap_q[trk_req.domain] == 2 && dom_held_q[trk_req.domain] == 1);
      cover (watch_rsp && rsp.status == ST_RETRY && watch_mem_q && watch_held_past_q < quota_limit);
      cover (trk_wait_q && trk_req.domain != dom_cfg.src_domain[trk_req.source]);
      cover (trk_fire && free_valid && free_domain_i == trk_req.domain);
`else
      cover (watch_rsp && rsp.status == ST_RETRY && watch_mem_q && quota_limit == 2);
      cover (trk_fire && held_q[0] == quota_limit - 1'b1 && quota_limit == 2);
      cover (watch_rsp && rsp.status == ST_RETRY && watch_pair_q && watch_mem_q);
      cover (trk_fire && release_valid_i && arm_release_valid_i &&
             release_source_i == trk_req.source && arm_release_source_i == trk_req.source);
      cover (held_q[0] == quota_limit && held_q[1] == quota_limit && quota_limit == 2);
`endif
    end
  end

endmodule
