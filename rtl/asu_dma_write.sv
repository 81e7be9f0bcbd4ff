// Write half of the doorbell port.
// W beats are taken only in the cycles the arbiter gives us, and each beat is
// classified as it arrives: applied (sent to the object engine), ignored,
// failed here, or dropped as part of a refused burst. A small in-order table
// holds one entry per burst from its first beat until its B leaves, counting
// the doorbells still at the engine and collecting the SLVERR of any beat.

`include "asu_assert.svh"

module asu_dma_write
  import asu_pkg::*;
#(
    parameter int unsigned AwDepth = 2,
    parameter int unsigned BDepth = 4,
    parameter int unsigned MaxPending = 4,
    parameter int unsigned TicketWidth = AxiIdWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t                   obj_base_i,
    input domain_t [NumAxiIds-1:0] id_domain_i,
    input logic                    accept_i,

    // AXI write channels
    input  logic    axi_aw_valid_i,
    output logic    axi_aw_ready_o,
    input  axi_ax_t axi_aw_i,
    input  logic    axi_w_valid_i,
    output logic    axi_w_ready_o,
    input  axi_w_t  axi_w_i,
    output logic    axi_b_valid_o,
    input  logic    axi_b_ready_i,
    output axi_b_t  axi_b_o,

    // Slot arbitration
    output logic next_ok_o,
    output logic next_port_o,
    input  logic slot_i,

    // Object engine
    output logic                       issue_o,
    output obj_idx_t                   issue_obj_o,
    output domain_t                    issue_domain_o,
    output count_t                     issue_data_o,
    output logic     [TicketWidth-1:0] issue_ticket_o,
    input  logic                       rsp_valid_i,
    input  logic     [TicketWidth-1:0] rsp_ticket_i,
    input  logic                       rsp_fail_i,

    // Error log
    output logic  log_o,
    output addr_t log_addr_o,

    output logic idle_o
);

  localparam int unsigned EntryWidth = (BDepth > 1) ? $clog2(BDepth) : 1;
  localparam int unsigned FillWidth = $clog2(BDepth + 1);
  localparam int unsigned PendingWidth = $clog2(MaxPending + 1);
  localparam int unsigned LowLanes = 4;
  localparam int unsigned AmountWidth = $bits(count_t);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [PendingWidth-1:0] pending_t;

  function automatic entry_t next_entry(entry_t entry);
    return (entry == entry_t'(BDepth - 1)) ? '0 : entry + 1'b1;
  endfunction

  // Burst sequencer
  logic      step;
  logic      beat_valid;
  logic      beat_next_valid;
  logic      beat_first;
  logic      beat_last;
  axi_id_t   beat_id;
  domain_t   beat_domain;
  axi_resp_e burst_resp;
  logic      beat_fail;
  obj_idx_t  beat_obj;
  addr_t     beat_addr;
  logic      queue_idle;

  asu_dma_burst #(
      .Depth(AwDepth)
  ) u_burst (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .obj_base_i       (obj_base_i),
      .id_domain_i      (id_domain_i),
      .accept_i         (accept_i),
      .ax_valid_i       (axi_aw_valid_i),
      .ax_ready_o       (axi_aw_ready_o),
      .ax_i             (axi_aw_i),
      .step_i           (step),
      .beat_valid_o     (beat_valid),
      .beat_next_valid_o(beat_next_valid),
      .beat_first_o     (beat_first),
      .beat_last_o      (beat_last),
      .beat_id_o        (beat_id),
      .beat_domain_o    (beat_domain),
      .burst_resp_o     (burst_resp),
      .beat_fail_o      (beat_fail),
      .beat_obj_o       (beat_obj),
      .log_addr_o       (beat_addr),
      .idle_o           (queue_idle)
  );

  // Beat classes
  logic [LowLanes-1:0] strobe;
  logic                refused;
  logic                apply;
  logic                bad;

  assign axi_w_ready_o = slot_i;
  assign step = slot_i && axi_w_valid_i;

  assign strobe = axi_w_i.strb[LowLanes-1:0];
  assign refused = burst_resp != AXI_RESP_OKAY;
  assign apply = step && !refused && !beat_fail && (&strobe);
  assign bad = step && !refused && (beat_fail || ((|strobe) && !(&strobe)));

  assign issue_o = apply;
  assign issue_obj_o = beat_obj;
  assign issue_domain_o = beat_domain;
  assign issue_data_o = axi_w_i.data[AmountWidth-1:0];

  assign log_o = (step && refused && beat_first) || bad;
  assign log_addr_o = beat_addr;

  // Burst table
  axi_id_t   [BDepth-1:0] id_q;
  axi_resp_e [BDepth-1:0] resp_q;
  axi_resp_e [BDepth-1:0] resp_d;
  pending_t  [BDepth-1:0] pending_q;
  pending_t  [BDepth-1:0] pending_d;
  logic      [BDepth-1:0] done_q;
  logic      [BDepth-1:0] done_d;
  entry_t                 head_q;
  entry_t                 tail_q;
  entry_t                 current_q;
  entry_t                 beat_entry;
  entry_t                 rsp_entry;
  fill_t                  fill_q;
  fill_t                  fill_d;
  logic                   push;
  logic                   pop;

  assign push = step && beat_first;
  assign beat_entry = beat_first ? tail_q : current_q;
  assign rsp_entry = entry_t'(rsp_ticket_i);
  assign issue_ticket_o = TicketWidth'(beat_entry);

  always_comb begin
    resp_d    = resp_q;
    pending_d = pending_q;
    done_d    = done_q;

    // Beat taken this cycle
    if (push) begin
      resp_d[beat_entry]    = refused ? burst_resp : AXI_RESP_OKAY;
      pending_d[beat_entry] = '0;
      done_d[beat_entry]    = 1'b0;
    end
    if (step) begin
      pending_d[beat_entry] = pending_d[beat_entry] + pending_t'(apply);
      done_d[beat_entry]    = beat_last;
    end
    if (bad) begin
      resp_d[beat_entry] = AXI_RESP_SLVERR;
    end

    // Result from the engine
    if (rsp_valid_i) begin
      pending_d[rsp_entry] = pending_d[rsp_entry] - 1'b1;
      if (rsp_fail_i) begin
        resp_d[rsp_entry] = AXI_RESP_SLVERR;
      end
    end
  end

  always_comb begin
    fill_d = fill_q;
    if (push && !pop) begin
      fill_d = fill_q + 1'b1;
    end else if (pop && !push) begin
      fill_d = fill_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q    <= '0;
      pending_q <= '0;
      done_q    <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      current_q <= '0;
      fill_q    <= '0;
    end else begin
      resp_q    <= resp_d;
      pending_q <= pending_d;
      done_q    <= done_d;
      fill_q    <= fill_d;
      if (push) begin
        tail_q    <= next_entry(tail_q);
        current_q <= tail_q;
      end
      if (pop) begin
        head_q <= next_entry(head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      id_q[beat_entry] <= beat_id;
    end
  end

  // Write response once every beat has been answered
  assign axi_b_valid_o = (fill_q != '0) && done_q[head_q] && (pending_q[head_q] == '0);
  assign axi_b_o.id = id_q[head_q];
  assign axi_b_o.resp = resp_q[head_q];
  assign pop = axi_b_valid_o && axi_b_ready_i;

  // Next slot. The first beat of a burst needs a free table entry.
  logic next_first;

  assign next_first = beat_first && !step;
  assign next_ok_o = beat_next_valid && (!next_first || (fill_d != fill_t'(BDepth)));
  assign next_port_o = !refused;

  assign idle_o = queue_idle && (fill_q == '0);

  logic unused_w;
  assign unused_w = ^{axi_w_i.data[AxiDataWidth-1:AmountWidth],
                      axi_w_i.strb[AxiStrbWidth-1:LowLanes], axi_w_i.last, beat_valid,
                      rsp_ticket_i};

  // Assertions
  `ASU_ASSERT_HANDSHAKE(WStable_A, axi_w_valid_i, axi_w_ready_o, axi_w_i)
  `ASU_ASSERT_HANDSHAKE(BStable_A, axi_b_valid_o, axi_b_ready_i, axi_b_o)
  `ASU_ASSERT_KNOWN(WValidKnown_A, axi_w_valid_i)
  `ASU_ASSERT_KNOWN(BReadyKnown_A, axi_b_ready_i)
  `ASU_ASSERT_KNOWN(BValidKnown_A, axi_b_valid_o)
  `ASU_ASSERT_NEVER(SlotWithoutBurst_A, slot_i && !beat_valid)
  `ASU_ASSERT_NEVER(TableOverflow_A, push && (fill_q == fill_t'(BDepth)))
  `ASU_ASSERT_NEVER(RspWithoutDoorbell_A, rsp_valid_i && (pending_q[rsp_entry] == '0))
  `ASU_ASSERT_NEVER(PendingOverflow_A, apply && (pending_q[beat_entry] == pending_t'(MaxPending)))
  `ASU_ASSERT(WLastMatches_A, step |-> (axi_w_i.last == beat_last))
  `ASU_COVER(Applied_C, apply)
  `ASU_COVER(Ignored_C, step && !refused && !beat_fail && (strobe == '0))
  `ASU_COVER(PartialStrobe_C, step && !refused && !beat_fail && (|strobe) && !(&strobe))
  `ASU_COVER(Dropped_C, step && refused && !beat_first)
  `ASU_COVER(EngineFail_C, rsp_valid_i && rsp_fail_i)
  `ASU_COVER(TableFull_C, fill_q == fill_t'(BDepth))
  `ASU_COVER(BStalled_C, axi_b_valid_o && !axi_b_ready_i)
  `ASU_COVER(BWaitsForEngine_C, (fill_q != '0) && done_q[head_q] && (pending_q[head_q] != '0))

`ifndef SYNTHESIS
  // B comes once per burst, in AW order, after the last W beat of its burst
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowIdxWidth = $clog2(ShadowDepth);

  typedef logic [ShadowIdxWidth-1:0] shadow_idx_t;
  typedef logic [$bits(axi_aw_i.len)-1:0] len_t;

  axi_id_t     [ ShadowDepth-1:0] shadow_id_q;
  len_t        [ ShadowDepth-1:0] shadow_len_q;
  shadow_idx_t                    shadow_tail_q;
  shadow_idx_t                    shadow_w_q;
  shadow_idx_t                    shadow_b_q;
  logic        [ShadowIdxWidth:0] shadow_open_q;
  logic        [ShadowIdxWidth:0] shadow_w_open_q;
  len_t                           shadow_beat_q;
  logic                           aw_fire;
  logic                           w_end;
  logic                           b_fire;

  assign aw_fire = axi_aw_valid_i && axi_aw_ready_o;
  assign w_end   = step && (shadow_beat_q == shadow_len_q[shadow_w_q]);
  assign b_fire  = axi_b_valid_o && axi_b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_id_q     <= '0;
      shadow_len_q    <= '0;
      shadow_tail_q   <= '0;
      shadow_w_q      <= '0;
      shadow_b_q      <= '0;
      shadow_open_q   <= '0;
      shadow_w_open_q <= '0;
      shadow_beat_q   <= '0;
    end else begin
      if (aw_fire) begin
        shadow_id_q[shadow_tail_q]  <= axi_aw_i.id;
        shadow_len_q[shadow_tail_q] <= axi_aw_i.len;
        shadow_tail_q               <= shadow_tail_q + 1'b1;
      end
      if (step) begin
        shadow_beat_q <= w_end ? '0 : shadow_beat_q + 1'b1;
      end
      if (w_end) begin
        shadow_w_q <= shadow_w_q + 1'b1;
      end
      if (b_fire) begin
        shadow_b_q <= shadow_b_q + 1'b1;
      end
      shadow_open_q <= shadow_open_q + (ShadowIdxWidth + 1)'(aw_fire) -
          (ShadowIdxWidth + 1)'(b_fire);
      shadow_w_open_q <= shadow_w_open_q + (ShadowIdxWidth + 1)'(aw_fire) -
          (ShadowIdxWidth + 1)'(w_end);
    end
  end

  `ASU_ASSERT_NEVER(ShadowOverflow_A,
                    aw_fire && (shadow_open_q == (ShadowIdxWidth + 1)'(ShadowDepth)))
  `ASU_ASSERT_NEVER(WWithoutAw_A, step && (shadow_w_open_q == '0))
  `ASU_ASSERT_NEVER(BWithoutAw_A, b_fire && (shadow_open_q == '0))
  `ASU_ASSERT_NEVER(BBeforeLastW_A, b_fire && (shadow_open_q == shadow_w_open_q))
  `ASU_ASSERT(BIdInOrder_A, b_fire |-> (axi_b_o.id == shadow_id_q[shadow_b_q]))
`endif

endmodule
