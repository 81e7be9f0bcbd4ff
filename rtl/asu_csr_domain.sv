// Software domain registers of the APB block: the source and AXI ID maps, the
// caps of each domain with its use beside them, and the violation counts. We
// also tag every threshold pending bit with the domain reported at its
// crossing and tell asu_csr which domains have a pending bit, for their
// interrupt lines. The registers are read through an indexed mux of their own,
// which asu_csr takes as one input of its read mux.

`include "asu_assert.svh"

module asu_csr_domain
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access, decided by asu_csr
    input  logic [  ApbAddrWidth-1:0] addr_i,
    input  logic [  ApbDataWidth-1:0] wdata_i,
    input  logic [ApbDataWidth/8-1:0] strb_i,
    input  logic                      write_i,
    output logic                      hit_o,
    output logic                      read_only_o,
    output logic [  ApbDataWidth-1:0] read_data_o,

    // Maps, caps and use
    output domain_cfg_t                  dom_cfg_o,
    input  trk_cap_t    [NumDomains-1:0] trk_use_i,
    input  pool_cap_t   [NumDomains-1:0] pool_use_i,
    input  mon_cap_t    [NumDomains-1:0] mon_use_i,

    // Domain errors
    input logic    dom_err_valid_i,
    input domain_t dom_err_domain_i,

    // Threshold pending bits as they will be after this cycle, and the
    // domains with a pending bit then and now
    input  logic    [NumObjects-1:0] thresh_set_i,
    input  domain_t                  thresh_domain_i,
    input  logic    [NumObjects-1:0] thresh_pend_i,
    output logic    [NumDomains-1:0] domain_pend_next_o,
    output logic    [NumDomains-1:0] domain_pend_o
);

  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned WordOffsetWidth = $clog2(StrobeWidth);

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] word_t;

  // The tags are kept as bit planes, bit b of every object's domain in plane b
  typedef logic [DomainWidth-1:0][NumObjects-1:0] tag_planes_t;

  // DOMAIN_LIMIT and DOMAIN_USE
  typedef struct packed {
    logic [9:0] unused_31_22;
    trk_cap_t   tracker;
    logic [1:0] unused_15_14;
    mon_cap_t   monitor;
    logic       unused_7;
    pool_cap_t  pool;
  } caps_reg_t;

  localparam domain_caps_t CapsReset = '{
      tracker: trk_cap_t'(TrkCapReset),
      monitor: mon_cap_t'(MonCapReset),
      pool: pool_cap_t'(PoolCapReset)
  };

  // Domain index bits of the arrays of per-domain registers
  localparam reg_addr_t DomainIndexMask = ApbAddrWidth'((NumDomains - 1) << WordOffsetWidth);

  function automatic caps_reg_t caps_word(domain_caps_t caps);
    caps_reg_t word;
    word         = '0;
    word.tracker = caps.tracker;
    word.monitor = caps.monitor;
    word.pool    = caps.pool;
    return word;
  endfunction

  reg_addr_t                           array_base;
  domain_t                             index;
  logic         [NumSrcDomainRegs-1:0] sel_src;
  logic                                sel_dma;
  logic                                sel_limit;
  logic                                sel_use;
  logic                                sel_violation;
  word_t                               write_mask;
  domain_caps_t [      NumDomains-1:0] use_caps;
  caps_reg_t                           limit_word;
  caps_reg_t                           limit_merged;

  word_t        [NumSrcDomainRegs-1:0] src_map_q;
  word_t                               dma_map_q;
  domain_caps_t [      NumDomains-1:0] limit_q;
  violation_t   [      NumDomains-1:0] violation_d;
  violation_t   [      NumDomains-1:0] violation_q;
  logic         [      NumDomains-1:0] violation_clear;
  logic         [      NumDomains-1:0] violation_hit;

  tag_planes_t                         tag_d;
  tag_planes_t                         tag_q;
  logic         [      NumDomains-1:0] pend_d;
  logic         [      NumDomains-1:0] pend_q;

  // Address decode
  assign array_base = addr_i & ~DomainIndexMask;
  assign index      = addr_i[WordOffsetWidth+:DomainWidth];

  always_comb begin
    for (int unsigned k = 0; k < NumSrcDomainRegs; k++) begin
      sel_src[k] = addr_i == RegSrcDomain0 + ApbAddrWidth'(StrobeWidth * k);
    end
  end

  assign sel_dma       = addr_i == RegDmaDomain;
  assign sel_limit     = array_base == RegDomainLimit0;
  assign sel_use       = array_base == RegDomainUse0;
  assign sel_violation = array_base == RegDomainViolation0;

  assign hit_o         = |sel_src | sel_dma | sel_limit | sel_use | sel_violation;
  assign read_only_o   = sel_use;

  // Read data, every select exclusive of the others
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      use_caps[d] = '{tracker: trk_use_i[d], monitor: mon_use_i[d], pool: pool_use_i[d]};
    end
  end

  always_comb begin
    read_data_o = '0;
    for (int unsigned k = 0; k < NumSrcDomainRegs; k++) begin
      read_data_o |= src_map_q[k] & {ApbDataWidth{sel_src[k]}};
    end
    read_data_o |= dma_map_q & {ApbDataWidth{sel_dma}};
    read_data_o |= caps_word(limit_q[index]) & {ApbDataWidth{sel_limit}};
    read_data_o |= caps_word(use_caps[index]) & {ApbDataWidth{sel_use}};
    read_data_o |= ApbDataWidth'(violation_q[index]) & {ApbDataWidth{sel_violation}};
  end

  // Maps and caps, the bytes without a strobe keep their value
  always_comb begin
    for (int unsigned b = 0; b < StrobeWidth; b++) begin
      write_mask[8*b+:8] = {8{strb_i[b]}};
    end
  end

  assign limit_word   = caps_word(limit_q[index]);
  assign limit_merged = (limit_word & ~write_mask) | (wdata_i & write_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_map_q <= '0;
      dma_map_q <= '0;
      limit_q   <= {NumDomains{CapsReset}};
    end else if (write_i) begin
      for (int unsigned k = 0; k < NumSrcDomainRegs; k++) begin
        if (sel_src[k]) begin
          src_map_q[k] <= (src_map_q[k] & ~write_mask) | (wdata_i & write_mask);
        end
      end
      if (sel_dma) begin
        dma_map_q <= (dma_map_q & ~write_mask) | (wdata_i & write_mask);
      end
      if (sel_limit) begin
        limit_q[index] <= '{
            tracker: limit_merged.tracker,
            monitor: limit_merged.monitor,
            pool: limit_merged.pool
        };
      end
    end
  end

  assign dom_cfg_o.src_domain = src_map_q;
  assign dom_cfg_o.dma_domain = dma_map_q;
  assign dom_cfg_o.limit      = limit_q;

  // Violation counts, saturating. As for ERR_COUNT, a write with any byte
  // enabled clears the count and an error in the same cycle counts after it.
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      violation_clear[d] = write_i && sel_violation && index == domain_t'(d) && |strb_i;
      violation_hit[d]   = dom_err_valid_i && dom_err_domain_i == domain_t'(d);
      violation_d[d]     = violation_clear[d] ? '0 : violation_q[d];
      if (violation_hit[d] && violation_d[d] != '1) begin
        violation_d[d] = violation_d[d] + violation_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      violation_q <= '0;
    end else begin
      violation_q <= violation_d;
    end
  end

  // Threshold tags. A tag is only read beside its pending bit, which is never
  // set without the tag, so the tags need no reset.
  always_comb begin
    for (int unsigned b = 0; b < DomainWidth; b++) begin
      tag_d[b] = (tag_q[b] & ~thresh_set_i) | (thresh_set_i & {NumObjects{thresh_domain_i[b]}});
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= tag_d;
  end

  // Domains with a pending bit
  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      logic [NumObjects-1:0] in_domain;
      in_domain = thresh_pend_i;
      for (int unsigned b = 0; b < DomainWidth; b++) begin
        in_domain &= d[b] ? tag_d[b] : ~tag_d[b];
      end
      pend_d[d] = |in_domain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  assign domain_pend_next_o = pend_d;
  assign domain_pend_o      = pend_q;

  // The reserved bits of DOMAIN_LIMIT are ignored
  logic unused_bits;
  assign unused_bits = ^{
      limit_merged.unused_31_22, limit_merged.unused_15_14, limit_merged.unused_7
  };

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  tag_planes_t                  tag_prev_q;
  logic        [NumObjects-1:0] set_prev_q;
  logic        [NumObjects-1:0] tag_stray;

  always_ff @(posedge clk_i) begin
    tag_prev_q <= tag_q;
    set_prev_q <= thresh_set_i;
  end

  always_comb begin
    tag_stray = '0;
    for (int unsigned b = 0; b < DomainWidth; b++) begin
      tag_stray |= (tag_q[b] ^ tag_prev_q[b]) & ~set_prev_q;
    end
  end

  `ASU_ASSERT_NEVER(TagOnlyAtCrossing_A, |tag_stray)
  `ASU_ASSERT_NEVER(AccessOutsideMap_A, write_i && !hit_o)
  `ASU_ASSERT_NEVER(UseWritten_A, write_i && sel_use)
  `ASU_ASSERT_KNOWN(DomainErrorKnown_A, dom_err_valid_i)
  `ASU_ASSERT(DomainErrorDomainKnown_A, dom_err_valid_i |-> !$isunknown(dom_err_domain_i))
  `ASU_ASSERT(ThresholdDomainKnown_A, |thresh_set_i |-> !$isunknown(thresh_domain_i))

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain_checks
    `ASU_ASSERT_NEVER(ViolationWrap_A, !violation_clear[d] && violation_d[d] < violation_q[d])
    `ASU_ASSERT(ViolationSaturates_A,
                violation_q[d] == '1 && !violation_clear[d] |=> violation_q[d] == '1)

    `ASU_COVER(ViolationSaturated_C, violation_q[d] == '1 && violation_hit[d])
    `ASU_COVER(ViolationClearAndError_C, violation_clear[d] && violation_hit[d])
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
