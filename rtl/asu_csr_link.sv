// Link registers of the APB block: CLUSTER_ID, LINK_CFG and LINK_STATE. The
// entry is addressed through a flop, so a LINK_CFG or LINK_STATE access holds
// PREADY low for at least one cycle, and a read takes the entry as it stands
// in its first access cycle. A LINK_CFG write goes to asu_link from flops as
// the written fields and a mask of the fields whose bytes are not strobed.
// asu_link merges, checks and waits out an owed abort, and answers from a
// flop a cycle after it takes the write. The request falls in the cycle after
// the answer, and asu_link ignores it while its answer is out.

`include "asu_assert.svh"

module asu_csr_link
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration port, decided by asu_csr
    input  apb_req_t                    apb_i,
    input  logic                        decide_i,
    output logic                        hit_o,
    output logic                        read_only_o,
    output logic     [ApbDataWidth-1:0] read_data_o,
    output logic                        read_start_o,
    output logic                        read_cycle_o,
    output logic                        write_start_o,
    output logic                        write_pending_o,
    output logic                        write_cycle_o,
    output logic                        write_refused_o,

    // Cluster link
    input  cluster_id_t   cluster_id_i,
    output combined_idx_t link_reg_index_o,
    input  link_cfg_t     link_reg_cfg_i,
    input  link_state_t   link_reg_state_i,
    output logic          link_cfg_write_o,
    output combined_idx_t link_cfg_write_index_o,
    output link_cfg_t     link_cfg_write_data_o,
    output link_cfg_t     link_cfg_write_keep_o,
    input  logic          link_cfg_write_done_i,
    input  logic          link_cfg_write_refused_i
);

  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned WordOffsetWidth = $clog2(StrobeWidth);

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;

  typedef struct packed {
    logic [11:0]   unused_31_20;
    epoch_t        epoch;
    logic [3:0]    unused_15_12;
    cluster_mask_t mask;
    logic [1:0]    unused_7_6;
    cluster_id_t   root;
    logic [2:0]    unused_3_1;
    logic          enable;
  } link_cfg_reg_t;

  typedef struct packed {
    logic [15:0]   unused_31_16;
    logic          local_generation;
    logic          local_abort;
    logic          local_owed;
    logic          owed_abort;
    cluster_mask_t owed;
    cluster_mask_t arrived;
    logic [2:0]    unused_3_1;
    logic          generation;
  } link_state_reg_t;

  // Entry index bits of the LINK_CFG and LINK_STATE arrays
  localparam reg_addr_t LinkIndexMask = ApbAddrWidth'((NumCombined - 1) << WordOffsetWidth);

  reg_addr_t       link_base;
  combined_idx_t   addr_index;
  logic            sel_cluster_id;
  logic            sel_link_cfg;
  logic            sel_link_state;
  link_cfg_reg_t   entry_word;
  link_state_reg_t state_word;
  link_cfg_reg_t   write_word;
  logic            read_q;
  logic            write_q;
  combined_idx_t   index_q;
  link_cfg_t       write_data_q;
  link_cfg_t       write_keep_q;

  // Address decode
  assign link_base      = apb_i.paddr & ~LinkIndexMask;
  assign addr_index     = apb_i.paddr[WordOffsetWidth+:CombinedIdxWidth];
  assign sel_cluster_id = apb_i.paddr == RegClusterId;
  assign sel_link_cfg   = link_base == RegLinkCfg0;
  assign sel_link_state = link_base == RegLinkState0;

  assign hit_o          = sel_cluster_id | sel_link_cfg | sel_link_state;
  assign read_only_o    = sel_cluster_id | sel_link_state;

  // The entry is read and written through the flopped index. paddr holds the
  // same value in the access phase, but the flop keeps the APB input delay off
  // the link table.
  always_ff @(posedge clk_i) begin
    if (decide_i) begin
      index_q <= addr_index;
    end
  end

  assign link_reg_index_o = index_q;

  // Read data
  always_comb begin
    entry_word                  = '0;
    entry_word.enable           = link_reg_cfg_i.enable;
    entry_word.root             = link_reg_cfg_i.root;
    entry_word.mask             = link_reg_cfg_i.mask;
    entry_word.epoch            = link_reg_cfg_i.epoch;

    state_word                  = '0;
    state_word.generation       = link_reg_state_i.generation;
    state_word.arrived          = link_reg_state_i.arrived;
    state_word.owed             = link_reg_state_i.owed;
    state_word.owed_abort       = link_reg_state_i.owed_abort;
    state_word.local_owed       = link_reg_state_i.local_owed;
    state_word.local_abort      = link_reg_state_i.local_abort;
    state_word.local_generation = link_reg_state_i.local_generation;
  end

  always_comb begin
    read_data_o = '0;
    if (sel_cluster_id) begin
      read_data_o[ClusterIdWidth-1:0] = cluster_id_i;
    end else if (sel_link_cfg) begin
      read_data_o = entry_word;
    end else if (sel_link_state) begin
      read_data_o = state_word;
    end
  end

  // Write request, captured in the setup phase
  assign write_start_o = decide_i & apb_i.pwrite & sel_link_cfg;
  assign write_word    = link_cfg_reg_t'(apb_i.pwdata);

  always_ff @(posedge clk_i) begin
    if (write_start_o) begin
      write_data_q <= '{
          enable: write_word.enable,
          root: write_word.root,
          mask: write_word.mask,
          epoch: write_word.epoch
      };
      write_keep_q <= '{
          enable: !apb_i.pstrb[0],
          root: {ClusterIdWidth{!apb_i.pstrb[0]}},
          mask: {NumClusters{!apb_i.pstrb[1]}},
          epoch: {EpochWidth{!apb_i.pstrb[2]}}
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else if (write_start_o) begin
      write_q <= 1'b1;
    end else if (link_cfg_write_done_i) begin
      write_q <= 1'b0;
    end
  end

  // Read, one cycle after the transfer is decided
  assign read_start_o = decide_i & ~apb_i.pwrite & (sel_link_cfg | sel_link_state);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_start_o;
    end
  end

  assign read_cycle_o           = read_q;

  assign write_pending_o        = write_q;
  assign write_cycle_o          = link_cfg_write_done_i;
  assign write_refused_o        = link_cfg_write_refused_i;

  // The request stays up in the answer cycle, and asu_link ignores it there.
  // Masking it here with the answer would run a path from one asu_link flop
  // to another through this block, which missed its port budgets in layout.
  assign link_cfg_write_o       = write_q;
  assign link_cfg_write_index_o = index_q;
  assign link_cfg_write_data_o  = write_data_q;
  assign link_cfg_write_keep_o  = write_keep_q;

  // PPROT, PSTRB[3] and the reserved bits of LINK_CFG are ignored
  logic unused_bits;
  assign unused_bits = ^{
      apb_i.pprot,
      apb_i.pstrb[3],
      write_word.unused_31_20,
      write_word.unused_15_12,
      write_word.unused_7_6,
      write_word.unused_3_1
  };

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  logic apb_access;
  assign apb_access = apb_i.psel & apb_i.penable;

  logic [$bits(combined_idx_t)+2*$bits(link_cfg_t)-1:0] write_payload;
  assign write_payload = {link_cfg_write_index_o, link_cfg_write_data_o, link_cfg_write_keep_o};

  `ASU_ASSERT(ClusterIdStable_A, $stable(cluster_id_i))
  `ASU_ASSERT_KNOWN(WriteCycleKnown_A, write_q)
  `ASU_ASSERT_KNOWN(LinkWriteDoneKnown_A, link_cfg_write_done_i)
  `ASU_ASSERT(LinkWritePayloadKnown_A, link_cfg_write_o |-> !$isunknown(write_payload))
  `ASU_ASSERT(RefusedKnown_A, link_cfg_write_done_i |-> !$isunknown(link_cfg_write_refused_i))
  `ASU_ASSERT_HANDSHAKE(LinkWriteHeld_A, write_q, link_cfg_write_done_i, write_payload)
  `ASU_ASSERT_NEVER(LinkWriteDoneAlone_A, link_cfg_write_done_i && !write_q)
  `ASU_ASSERT(LinkWriteAnswered_A, link_cfg_write_done_i |-> $past(link_cfg_write_o))
  `ASU_ASSERT(LinkWriteWithdrawn_A, link_cfg_write_done_i |=> !link_cfg_write_o)
  `ASU_ASSERT(WriteCycleInAccess_A, write_q |-> apb_access && apb_i.pwrite && sel_link_cfg)
  `ASU_ASSERT(WriteIndex_A, write_q |-> index_q == addr_index)
  `ASU_ASSERT(ReadIndex_A, read_q |-> index_q == addr_index)
  `ASU_ASSERT(ReadCycleInAccess_A, read_q |-> apb_access && !apb_i.pwrite && !sel_cluster_id)
  `ASU_ASSERT(ReadPulse_A, read_q |=> !read_q)
  `ASU_ASSERT_NEVER(ReadAndWrite_A, read_q && write_q)

  `ASU_COVER(LinkWriteRefused_C, link_cfg_write_done_i && link_cfg_write_refused_i)
  `ASU_COVER(LinkWritePartial_C, link_cfg_write_done_i && apb_i.pstrb != '1 && apb_i.pstrb != '0)
  `ASU_COVER(LinkWriteOverAbort_C, write_q && !apb_i.pstrb[0] && $fell(link_reg_cfg_i.enable))
  `ASU_COVER(LinkWriteWaitsForAbort_C, link_cfg_write_o && $past(link_cfg_write_o)
             && !link_cfg_write_done_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
