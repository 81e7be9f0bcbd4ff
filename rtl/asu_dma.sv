// AXI4 subordinate that turns DMA doorbell bursts into object engine operations.
// The write and read halves each queue their bursts and walk the beats, and
// a registered slot arbiter gives one of them the next cycle, alternating when
// both can go. The slot doubles as W ready, so it is granted only when the
// engine request queue is sure to have room. Results come back in issue order and
// are steered to the right half by a ticket queue.

`include "asu_assert.svh"

module asu_dma
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input csr_cfg_t    cfg_i,
    input domain_cfg_t dom_cfg_i,
    input logic        init_busy_i,

    // AXI4 subordinate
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

    // Doorbell beats to the object engine
    output logic          dbl_valid_o,
    input  logic          dbl_ready_i,
    output sobj_dbl_req_t dbl_req_o,
    input  logic          dbl_rsp_valid_i,
    input  sobj_dbl_rsp_t dbl_rsp_i,

    // Error log
    output logic       err_valid_o,
    output err_event_t err_o,

    output logic idle_o
);

  localparam int unsigned AwDepth = 2;
  localparam int unsigned ArDepth = 2;
  localparam int unsigned BDepth = 4;
  localparam int unsigned RDepth = 2;
  localparam int unsigned PortDepth = 2;
  localparam int unsigned MaxPending = 4;
  localparam int unsigned TicketWidth = AxiIdWidth + 1;
  localparam int unsigned PendingWidth = $clog2(MaxPending + 1);
  localparam int unsigned PortFillWidth = $clog2(PortDepth + 1);

  typedef logic [TicketWidth-1:0] ticket_t;
  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [PortFillWidth-1:0] port_fill_t;

  typedef struct packed {
    logic    read;
    ticket_t ticket;
  } pending_entry_t;

  // Nothing is accepted until the object sweep is over. The sweep runs only
  // after reset, so enable_q alone gates the slot arbiter below.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= !init_busy_i;
    end
  end

  // Doorbells at the engine, oldest first
  pending_entry_t pending_in;
  pending_entry_t pending_head;
  logic           pending_full;
  logic           pending_empty;
  pending_t       pending_fill;
  pending_t       pending_next;

  // Write half
  logic           write_slot_q;
  logic           write_next_ok;
  logic           write_next_port;
  logic           write_issue;
  obj_idx_t       write_obj;
  domain_t        write_domain;
  count_t         write_data;
  ticket_t        write_ticket;
  logic           write_rsp_valid;
  logic           write_log;
  addr_t          write_log_addr;
  logic           write_idle;

  asu_dma_write #(
      .AwDepth    (AwDepth),
      .BDepth     (BDepth),
      .MaxPending (MaxPending),
      .TicketWidth(TicketWidth)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .obj_base_i    (cfg_i.obj_base),
      .id_domain_i   (dom_cfg_i.dma_domain),
      .accept_i      (enable_q),
      .axi_aw_valid_i(axi_aw_valid_i),
      .axi_aw_ready_o(axi_aw_ready_o),
      .axi_aw_i      (axi_aw_i),
      .axi_w_valid_i (axi_w_valid_i),
      .axi_w_ready_o (axi_w_ready_o),
      .axi_w_i       (axi_w_i),
      .axi_b_valid_o (axi_b_valid_o),
      .axi_b_ready_i (axi_b_ready_i),
      .axi_b_o       (axi_b_o),
      .next_ok_o     (write_next_ok),
      .next_port_o   (write_next_port),
      .slot_i        (write_slot_q),
      .issue_o       (write_issue),
      .issue_obj_o   (write_obj),
      .issue_domain_o(write_domain),
      .issue_data_o  (write_data),
      .issue_ticket_o(write_ticket),
      .rsp_valid_i   (write_rsp_valid),
      .rsp_ticket_i  (pending_head.ticket),
      .rsp_fail_i    (dbl_rsp_i.fail),
      .log_o         (write_log),
      .log_addr_o    (write_log_addr),
      .idle_o        (write_idle)
  );

  // Read half
  logic     read_slot_q;
  logic     read_next_ok;
  logic     read_next_port;
  logic     read_issue;
  obj_idx_t read_obj;
  domain_t  read_domain;
  ticket_t  read_ticket;
  logic     read_rsp_valid;
  logic     read_log;
  addr_t    read_log_addr;
  logic     read_idle;

  asu_dma_read #(
      .ArDepth    (ArDepth),
      .RDepth     (RDepth),
      .TicketWidth(TicketWidth)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .obj_base_i    (cfg_i.obj_base),
      .id_domain_i   (dom_cfg_i.dma_domain),
      .accept_i      (enable_q),
      .axi_ar_valid_i(axi_ar_valid_i),
      .axi_ar_ready_o(axi_ar_ready_o),
      .axi_ar_i      (axi_ar_i),
      .axi_r_valid_o (axi_r_valid_o),
      .axi_r_ready_i (axi_r_ready_i),
      .axi_r_o       (axi_r_o),
      .next_ok_o     (read_next_ok),
      .next_port_o   (read_next_port),
      .slot_i        (read_slot_q),
      .issue_o       (read_issue),
      .issue_obj_o   (read_obj),
      .issue_domain_o(read_domain),
      .issue_ticket_o(read_ticket),
      .rsp_valid_i   (read_rsp_valid),
      .rsp_ticket_i  (pending_head.ticket),
      .rsp_fail_i    (dbl_rsp_i.fail),
      .rsp_data_i    (dbl_rsp_i.data),
      .log_o         (read_log),
      .log_addr_o    (read_log_addr),
      .idle_o        (read_idle)
  );

  // Engine request queue. Its second entry lets a beat be taken while the
  // engine is still accepting the one before, because the engine answers its
  // grant with ready only a cycle later.
  logic          load;
  logic          port_pop;
  logic          port_full;
  logic          port_empty;
  port_fill_t    port_fill;
  port_fill_t    port_fill_next;
  sobj_dbl_req_t port_in;

  assign load = write_issue || read_issue;
  assign port_pop = dbl_valid_o && dbl_ready_i;
  assign port_fill_next = port_fill + port_fill_t'(load) - port_fill_t'(port_pop);

  assign port_in.read = read_issue;
  assign port_in.obj = write_issue ? write_obj : read_obj;
  assign port_in.data = write_issue ? write_data : '0;
  assign port_in.domain = write_issue ? write_domain : read_domain;

  asu_fifo #(
      .Depth  (PortDepth),
      .entry_t(sobj_dbl_req_t)
  ) u_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (load),
      .data_i (port_in),
      .full_o (port_full),
      .pop_i  (port_pop),
      .data_o (dbl_req_o),
      .empty_o(port_empty),
      .fill_o (port_fill)
  );

  assign dbl_valid_o = !port_empty;

  // Ticket queue
  assign pending_in.read = read_issue;
  assign pending_in.ticket = write_issue ? write_ticket : read_ticket;

  asu_fifo #(
      .Depth  (MaxPending),
      .entry_t(pending_entry_t)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (load),
      .data_i (pending_in),
      .full_o (pending_full),
      .pop_i  (dbl_rsp_valid_i),
      .data_o (pending_head),
      .empty_o(pending_empty),
      .fill_o (pending_fill)
  );

  assign write_rsp_valid = dbl_rsp_valid_i && !pending_head.read;
  assign read_rsp_valid = dbl_rsp_valid_i && pending_head.read;
  assign pending_next = pending_fill + pending_t'(load) - pending_t'(dbl_rsp_valid_i);

  // Slot arbiter. A half that may send a beat to the engine gets the next
  // cycle only if the request queue is sure to have room then.
  logic port_free;
  logic write_ok;
  logic read_ok;
  logic write_slot_d;
  logic read_slot_d;
  logic prefer_read_q;

  assign port_free = (port_fill_next != port_fill_t'(PortDepth)) &&
      (pending_next != pending_t'(MaxPending));
  assign write_ok = enable_q && write_next_ok && (!write_next_port || port_free);
  assign read_ok = enable_q && read_next_ok && (!read_next_port || port_free);
  assign write_slot_d = write_ok && (!read_ok || !prefer_read_q);
  assign read_slot_d = read_ok && (!write_ok || prefer_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q  <= 1'b0;
      read_slot_q   <= 1'b0;
      prefer_read_q <= 1'b0;
    end else begin
      write_slot_q <= write_slot_d;
      read_slot_q  <= read_slot_d;
      if (write_slot_d) begin
        prefer_read_q <= 1'b1;
      end else if (read_slot_d) begin
        prefer_read_q <= 1'b0;
      end
    end
  end

  // Error log. Only the half holding the slot can log, so one event per cycle.
  logic  err_valid_q;
  addr_t err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= write_log || read_log;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_log || read_log) begin
      err_addr_q <= write_log ? write_log_addr : read_log_addr;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o.code = ERR_DOORBELL;
  assign err_o.source = '0;
  assign err_o.tag = '0;
  assign err_o.addr = err_addr_q;

  assign idle_o = write_idle && read_idle && port_empty && pending_empty;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.mem_base, cfg_i.mem_mask, cfg_i.quota, cfg_i.tick_div, pending_full,
                        port_full, dom_cfg_i.src_domain, dom_cfg_i.limit};

  // Assertions
  `ASU_ASSERT_HANDSHAKE(DblStable_A, dbl_valid_o, dbl_ready_i, dbl_req_o)
  `ASU_ASSERT_KNOWN(DblValidKnown_A, dbl_valid_o)
  `ASU_ASSERT_KNOWN(DblRspValidKnown_A, dbl_rsp_valid_i)
  `ASU_ASSERT_KNOWN(ErrValidKnown_A, err_valid_o)
  `ASU_ASSERT_KNOWN(ReadiesKnown_A, {axi_aw_ready_o, axi_w_ready_o, axi_ar_ready_o})
  `ASU_ASSERT(DblReqKnown_A, dbl_valid_o |-> !$isunknown(dbl_req_o))
  `ASU_ASSERT_NEVER(TwoIssues_A, write_issue && read_issue)
  `ASU_ASSERT_NEVER(TwoLogs_A, write_log && read_log)
  `ASU_ASSERT(LogFromSlot_A, (write_log || read_log) |-> (write_slot_q || read_slot_q))
  `ASU_ASSERT_NEVER(PortFillMismatch_A, (port_fill == '0) != port_empty)
  `ASU_ASSERT_NEVER(RspWithoutDoorbell_A, dbl_rsp_valid_i && pending_empty)
  `ASU_ASSERT_NEVER(PendingOverflow_A, pending_fill > pending_t'(MaxPending))
  `ASU_ASSERT_NEVER(ReadyInSweep_A,
                    init_busy_i && (axi_aw_ready_o || axi_w_ready_o || axi_ar_ready_o))
  `ASU_ASSERT_NEVER(DblOutOfRange_A, dbl_valid_o && (32'(dbl_req_o.obj) >= NumObjects))
  `ASU_COVER(BothWant_C, write_ok && read_ok)
  `ASU_COVER(EngineStall_C, dbl_valid_o && !dbl_ready_i)
  `ASU_COVER(PendingFull_C, pending_fill == pending_t'(MaxPending))
  `ASU_COVER(WriteLog_C, write_log)
  `ASU_COVER(ReadLog_C, read_log)
  `ASU_COVER(ReadAfterWrite_C, write_issue ##2 read_issue)
  `ASU_COVER(TwoDomainsAtEngine_C, load && !port_empty && (port_in.domain != dbl_req_o.domain))

endmodule
