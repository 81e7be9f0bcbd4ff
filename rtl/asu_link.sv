// Cluster link of combined barriers. We keep one table entry per combined
// barrier, count member arrivals at the root and track what each entry owes:
// messages to other clusters and a release or abort operation on the local
// object. A received message is registered and then only sets table bits, so
// the link input never waits, and owed messages and operations leave round
// robin through one output register and one operation register. A register
// write is merged over its entry, checked, held off while the entry owes part
// of an abort and answered from a flop. The register block still holds the
// request in the answer cycle, and we ignore it there.

`include "asu_assert.svh"

module asu_link
  import asu_pkg::*;
#(
    parameter int unsigned NumEntries = NumCombined
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cluster_id_t cluster_id_i,
    input csr_cfg_t    cfg_i,

    // Link ports
    output logic      link_out_valid_o,
    input  logic      link_out_ready_i,
    output link_msg_t link_out_o,
    input  logic      link_in_valid_i,
    output logic      link_in_ready_o,
    input  link_msg_t link_in_i,

    // Registers
    input  combined_idx_t reg_index_i,
    output link_cfg_t     reg_cfg_o,
    output link_state_t   reg_state_o,
    input  logic          cfg_write_i,
    input  combined_idx_t cfg_write_index_i,
    input  link_cfg_t     cfg_write_data_i,
    input  link_cfg_t     cfg_write_keep_i,
    output logic          cfg_write_done_o,
    output logic          cfg_write_refused_o,

    // Object engine
    output logic        [NumEntries-1:0] combined_o,
    input  logic                         event_valid_i,
    input  link_event_t                  event_i,
    output logic                         op_valid_o,
    input  logic                         op_ready_i,
    output link_op_t                     op_o,

    // Error log: received messages, local events
    output logic       [1:0] err_valid_o,
    output err_event_t [1:0] err_o,

    output logic idle_o
);

  localparam int unsigned NumLogPorts = 2;
  localparam int unsigned LogMessage = 0;
  localparam int unsigned LogEvent = 1;
  localparam int unsigned ObjOffsetWidth = $clog2(ObjStrideBytes);
  localparam int unsigned MessageWidth = $bits(link_msg_t);
  localparam int unsigned OpWidth = $bits(link_op_t);

  typedef logic [NumEntries-1:0] entry_mask_t;
  typedef logic [MessageWidth-1:0] message_bits_t;
  typedef logic [OpWidth-1:0] op_bits_t;

  // A log is kept compact until the output, where the object address of an
  // ERR_ABORT is formed from the barrier index of the logged message.
  typedef struct packed {
    logic       aborted;
    link_drop_e reason;
    link_msg_t  message;
  } log_t;

  // Link input register
  logic      in_ready_q;
  logic      in_take;
  logic      message_valid_q;
  link_msg_t message_q;
  logic      message_format_ok;

  assign in_take = link_in_valid_i && in_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q      <= 1'b0;
      message_valid_q <= 1'b0;
    end else begin
      in_ready_q      <= 1'b1;
      message_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      message_q <= link_in_i;
    end
  end

  assign link_in_ready_o = in_ready_q;
  assign message_format_ok = (message_q.kind inside {LINK_ARRIVE, LINK_RELEASE, LINK_ABORT}) &&
      (message_q.destination == cluster_id_i);

  // The register block withdraws its write request only in the cycle after our
  // answer, so we ignore it while the answer is out. Otherwise the entry would
  // be written twice, and an abort that lands in that cycle would be cleared.
  logic write_done_q;
  logic write_open;

  assign write_open = cfg_write_i && !write_done_q;

  // Entry decodes
  entry_mask_t write_select;
  entry_mask_t event_hit;
  entry_mask_t message_hit;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      write_select[entry] = write_open && (cfg_write_index_i == combined_idx_t'(entry));
      event_hit[entry] = event_valid_i && (event_i.barrier == combined_idx_t'(entry));
      message_hit[entry] = message_valid_q && message_format_ok &&
          (message_q.barrier == combined_idx_t'(entry));
    end
  end

  // Table
  entry_mask_t                  write_hit;
  link_cfg_t   [NumEntries-1:0] write_cfg;
  entry_mask_t                  op_presented;
  link_cfg_t   [NumEntries-1:0] entry_cfg;
  link_state_t [NumEntries-1:0] entry_state;
  entry_mask_t                  offer_valid;
  link_msg_t   [NumEntries-1:0] offer;
  entry_mask_t                  op_offer_valid;
  link_op_t    [NumEntries-1:0] op_offer;
  entry_mask_t                  local_changed;
  link_drop_e  [NumEntries-1:0] entry_drop;
  entry_mask_t                  message_abort;
  entry_mask_t                  event_abort;
  entry_mask_t                  event_drop;
  link_msg_t   [NumEntries-1:0] event_drop_message;
  entry_mask_t                  event_counted;
  entry_mask_t                  message_counted;
  entry_mask_t                  complete;
  entry_mask_t                  complete_by_message;
  entry_mask_t                  out_grant;
  entry_mask_t                  load;
  entry_mask_t                  accept;

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry
    asu_link_entry #(
        .Index(entry)
    ) u_entry (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .cluster_id_i         (cluster_id_i),
        .write_i              (write_hit[entry]),
        .write_cfg_i          (write_cfg[entry]),
        .load_i               (load[entry]),
        .accept_i             (accept[entry]),
        .event_valid_i        (event_hit[entry]),
        .event_i              (event_i),
        .message_valid_i      (message_hit[entry]),
        .message_i            (message_q),
        .cfg_o                (entry_cfg[entry]),
        .state_o              (entry_state[entry]),
        .offer_valid_o        (offer_valid[entry]),
        .offer_o              (offer[entry]),
        .op_valid_o           (op_offer_valid[entry]),
        .op_o                 (op_offer[entry]),
        .local_changed_o      (local_changed[entry]),
        .drop_o               (entry_drop[entry]),
        .message_abort_o      (message_abort[entry]),
        .event_abort_o        (event_abort[entry]),
        .event_drop_o         (event_drop[entry]),
        .event_drop_message_o (event_drop_message[entry]),
        .event_counted_o      (event_counted[entry]),
        .message_counted_o    (message_counted[entry]),
        .complete_o           (complete[entry]),
        .complete_by_message_o(complete_by_message[entry])
    );

    // An object stays combined until its owed operation has been taken, so an
    // arrival between a received ABORT and the abort operation cannot release
    // the parked list as a local barrier.
    assign combined_o[entry] = entry_cfg[entry].enable || entry_state[entry].local_owed ||
        op_presented[entry];
  end

  // Output register. It reloads in the cycle its message is taken.
  logic          out_load;
  logic          out_any;
  logic          out_take;
  logic          out_valid_q;
  link_msg_t     out_q;
  message_bits_t out_next;

  assign out_load = !out_valid_q || link_out_ready_i;

  asu_rr_pick #(
      .Width(NumEntries)
  ) u_out_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(offer_valid),
      .take_i   (out_load),
      .grant_o  (out_grant),
      .valid_o  (out_any)
  );

  assign out_take = out_load && out_any;
  assign load     = out_grant & {NumEntries{out_load}};

  always_comb begin
    out_next = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      out_next = out_next | (message_bits_t'(offer[entry]) & {MessageWidth{out_grant[entry]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= out_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      out_q <= link_msg_t'(out_next);
    end
  end

  assign link_out_valid_o = out_valid_q;
  assign link_out_o       = out_q;

  // Operation register. An operation stays attached to its entry until the
  // engine takes it. A write, an abort or a new release of the entry in the
  // meantime detaches it, so its acceptance no longer clears what the entry
  // owes by then.
  logic        op_load;
  logic        op_any;
  logic        op_take;
  logic        op_accept;
  logic        op_valid_q;
  logic        op_attached_q;
  logic        op_attached_d;
  link_op_t    op_q;
  op_bits_t    op_next;
  entry_mask_t op_grant;
  entry_mask_t op_entry;

  assign op_load = !op_valid_q;

  asu_rr_pick #(
      .Width(NumEntries)
  ) u_op_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(op_offer_valid),
      .take_i   (op_load),
      .grant_o  (op_grant),
      .valid_o  (op_any)
  );

  assign op_take   = op_load && op_any;
  assign op_accept = op_valid_q && op_ready_i;

  always_comb begin
    op_next = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      op_next         = op_next | (op_bits_t'(op_offer[entry]) & {OpWidth{op_grant[entry]}});
      op_entry[entry] = (op_q.barrier == combined_idx_t'(entry));
    end
  end

  assign accept       = op_entry & {NumEntries{op_accept && op_attached_q}};
  assign op_presented = op_entry & {NumEntries{op_valid_q}};

  always_comb begin
    op_attached_d = op_attached_q;
    if (op_take) begin
      op_attached_d = (op_grant & local_changed) == '0;
    end else if (op_accept || ((op_entry & local_changed) != '0)) begin
      op_attached_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q    <= 1'b0;
      op_attached_q <= 1'b0;
    end else begin
      op_valid_q    <= op_take || (op_valid_q && !op_ready_i);
      op_attached_q <= op_attached_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_take) begin
      op_q <= link_op_t'(op_next);
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  // Register write. The entry's own view, with an operation already handed
  // over, decides whether it still owes part of an abort. Writing then would
  // clear it, and arrivals parked here or in the other clusters would never be
  // answered, so the request waits.
  link_state_t [NumEntries-1:0] entry_view;
  entry_mask_t                  owes_abort;
  entry_mask_t                  write_refused;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      entry_view[entry] = entry_state[entry];
      if (op_presented[entry] && !entry_state[entry].local_owed) begin
        entry_view[entry].local_owed       = 1'b1;
        entry_view[entry].local_abort      = op_q.kind == LINK_OP_ABORT;
        entry_view[entry].local_generation = op_q.generation;
      end

      owes_abort[entry] = (entry_view[entry].owed_abort && (entry_view[entry].owed != '0)) ||
          (entry_view[entry].local_owed && entry_view[entry].local_abort);

      write_cfg[entry] = (cfg_write_data_i & ~cfg_write_keep_i) |
          (entry_cfg[entry] & cfg_write_keep_i);
      write_refused[entry] = write_cfg[entry].enable &&
          !(write_cfg[entry].mask[write_cfg[entry].root] && write_cfg[entry].mask[cluster_id_i]);
    end
  end

  logic write_take;
  logic write_refused_q;

  assign write_hit           = write_select & ~owes_abort & ~write_refused;
  assign write_take          = (write_select & ~owes_abort) != '0;
  assign cfg_write_done_o    = write_done_q;
  assign cfg_write_refused_o = write_refused_q;

  // The answer is registered to keep the merge and the check off the register
  // block's PSLVERR path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q    <= 1'b0;
      write_refused_q <= 1'b0;
    end else begin
      write_done_q    <= write_take;
      write_refused_q <= (write_select & ~owes_abort & write_refused) != '0;
    end
  end

  // Error logs. Port 0 takes what a received message caused and port 1 what
  // a local event caused, so each port has at most one log per cycle.
  logic       [NumLogPorts-1:0] log_valid;
  log_t       [NumLogPorts-1:0] log_next;
  logic       [NumLogPorts-1:0] log_valid_q;
  log_t       [NumLogPorts-1:0] log_q;
  link_drop_e                   message_drop;
  link_msg_t                    event_message;

  always_comb begin
    message_drop = DROP_NONE;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      message_drop = link_drop_e'(message_drop | entry_drop[entry]);
    end
    if (!message_format_ok) begin
      message_drop = DROP_FORMAT;
    end
  end

  always_comb begin
    event_message = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (event_drop[entry]) begin
        event_message = event_drop_message[entry];
      end
    end
    if (event_abort != '0) begin
      event_message.barrier = event_i.barrier;
    end
  end

  assign log_valid[LogMessage] = message_valid_q &&
      ((message_drop != DROP_NONE) || (message_abort != '0));
  assign log_valid[LogEvent] = (event_abort != '0) || (event_drop != '0);

  always_comb begin
    log_next[LogMessage].aborted = (message_abort != '0);
    log_next[LogMessage].reason  = message_drop;
    log_next[LogMessage].message = message_q;
    log_next[LogEvent].aborted   = (event_abort != '0);
    log_next[LogEvent].reason    = DROP_GENERATION;
    log_next[LogEvent].message   = event_message;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= log_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumLogPorts; port++) begin
      if (log_valid[port]) begin
        log_q[port] <= log_next[port];
      end
    end
  end

  // The object base goes through a flop of ours, as the log does, so that
  // err_o comes from flops. Otherwise the base would run from the register
  // block through this unit straight back into its error log.
  logic [AddrWidth-ObjWindowOffsetWidth-1:0] obj_window_q;

  always_ff @(posedge clk_i) begin
    obj_window_q <= cfg_i.obj_base[AddrWidth-1:ObjWindowOffsetWidth];
  end

  always_comb begin
    for (int unsigned port = 0; port < NumLogPorts; port++) begin
      err_o[port].source = '0;
      if (log_q[port].aborted) begin
        err_o[port].code = ERR_ABORT;
        err_o[port].tag = '0;
        err_o[port].addr = {
          obj_window_q, obj_window_idx_t'(log_q[port].message.barrier), ObjOffsetWidth'(0)
        };
      end else begin
        err_o[port].code = ERR_LINK;
        err_o[port].tag  = tag_t'(log_q[port].reason);
        err_o[port].addr = addr_t'(log_q[port].message);
      end
    end
  end

  assign err_valid_o = log_valid_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.mem_base, cfg_i.mem_mask, cfg_i.obj_base[ObjWindowOffsetWidth-1:0],
                        cfg_i.quota, cfg_i.tick_div};

  // Register read port. An operation that a write or an abort has detached
  // from its entry still goes to the object engine, so LOCAL_OWED shows it
  // until it is taken and software can wait for it before rewriting the
  // object.
  assign reg_cfg_o = entry_cfg[reg_index_i];
  assign reg_state_o = entry_view[reg_index_i];

  // Idle
  logic owed_any;
  logic local_owed_any;

  always_comb begin
    owed_any       = 1'b0;
    local_owed_any = 1'b0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      owed_any       = owed_any | (entry_state[entry].owed != '0);
      local_owed_any = local_owed_any | entry_state[entry].local_owed;
    end
  end

  assign idle_o = !owed_any && !local_owed_any && !op_valid_q && !out_valid_q;

  // Handshakes
  `ASU_ASSERT_HANDSHAKE(LinkOutStable_A, link_out_valid_o, link_out_ready_i, link_out_o)
  `ASU_ASSERT_HANDSHAKE(OpStable_A, op_valid_o, op_ready_i, op_o)
  `ASU_ASSERT_KNOWN(LinkInKnown_A, {link_in_valid_i, link_in_ready_o, link_out_ready_i})
  `ASU_ASSERT_KNOWN(LinkOutKnown_A, {link_out_valid_o, op_valid_o, op_ready_i, event_valid_i})
  `ASU_ASSERT_KNOWN(LinkOutPayloadKnown_A, !link_out_valid_o || !$isunknown(link_out_o))
  `ASU_ASSERT_KNOWN(OpPayloadKnown_A, !op_valid_o || !$isunknown(op_o))
  `ASU_ASSERT_KNOWN(ErrKnown_A, err_valid_o)
  `ASU_ASSERT(LinkInReadyHeld_A, link_in_ready_o |=> link_in_ready_o)
  `ASU_ASSERT(LinkOutNotToSelf_A, !link_out_valid_o || (link_out_o.destination != cluster_id_i))

  // Inputs that name an entry. Every index names one at the shipped size.
  `ASU_ASSERT_NEVER(EventOutOfRange_A, event_valid_i && (event_hit == '0))
  `ASU_ASSERT_NEVER(WriteOutOfRange_A, write_open && (write_select == '0))
  `ASU_ASSERT_NEVER(MessageOutOfRange_A,
                    message_valid_q && message_format_ok && (message_hit == '0))

  // Register write: held until taken, answered in the next cycle and ignored
  // meanwhile, never over an owed abort, and an enabled entry keeps the root
  // and this cluster
`ifndef SYNTHESIS
  link_cfg_t                                                   written_cfg;
  logic                                                        written_members;
  entry_mask_t                                                 written_over_abort;
  logic        [$bits(combined_idx_t)+2*$bits(link_cfg_t)-1:0] write_request;

  assign write_request   = {cfg_write_index_i, cfg_write_data_i, cfg_write_keep_i};
  assign written_members = written_cfg.mask[written_cfg.root] && written_cfg.mask[cluster_id_i];

  always_comb begin
    written_cfg = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (write_hit[entry]) begin
        written_cfg = write_cfg[entry];
      end
      written_over_abort[entry] = write_hit[entry] &&
          ((entry_state[entry].owed_abort && (entry_state[entry].owed != '0)) ||
           (entry_state[entry].local_owed ? entry_state[entry].local_abort :
                                            (op_presented[entry] && (op_q.kind == LINK_OP_ABORT))));
    end
  end
`endif

  `ASU_ASSERT_HANDSHAKE(CfgWriteStable_A, write_open, write_take, write_request)
  `ASU_ASSERT_KNOWN(CfgWriteKnown_A, {cfg_write_i, cfg_write_done_o, cfg_write_refused_o})
  `ASU_ASSERT(CfgWriteDoneAlone_A, cfg_write_done_o |-> $past(write_take))
  `ASU_ASSERT(WriteAnswerNext_A, write_take |=> cfg_write_done_o)
  `ASU_ASSERT_NEVER(WriteDuringAnswer_A, cfg_write_done_o && (write_select != '0))
  `ASU_ASSERT(WriteAppliedOnce_A, (write_hit != '0) |=> (write_hit == '0))
  `ASU_ASSERT_NEVER(WriteOverAbort_A, written_over_abort != '0)
  `ASU_ASSERT_NEVER(WriteUnsound_A, (write_hit != '0) && written_cfg.enable && !written_members)
  `ASU_ASSERT(WriteRefused_A, write_take && (write_hit == '0) |=> cfg_write_refused_o)
  `ASU_ASSERT(WriteTaken_A, (write_hit != '0) |=> !cfg_write_refused_o)
  `ASU_ASSERT_NEVER(RefusedAlone_A, cfg_write_refused_o && !cfg_write_done_o)

  // One log per port and cycle
  entry_mask_t message_logged;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      message_logged[entry] = message_abort[entry] || (entry_drop[entry] != DROP_NONE);
    end
  end

  `ASU_ASSERT(MessageLogOnce_A, $onehot0(message_logged))
  `ASU_ASSERT_NEVER(FormatLogOnce_A, !message_format_ok && (message_logged != '0))
  `ASU_ASSERT(EventLogOnce_A, $onehot0(event_abort | event_drop))

  // The operation register is attached only to an entry that still owes it
  `ASU_ASSERT_NEVER(AttachedEmpty_A, op_attached_q && !op_valid_q)
  `ASU_ASSERT(
      AttachedOwed_A,
      !op_attached_q || ((entry_state[op_q.barrier].local_owed) && (entry_state[op_q.barrier].local_abort == (op_q.kind == LINK_OP_ABORT))))

  // An ABORT operation names generation 0
  `ASU_ASSERT_NEVER(OpAbortGeneration_A,
                    op_valid_o && (op_o.kind == LINK_OP_ABORT) && op_o.generation)

  `ASU_COVER(OutHeld_C, link_out_valid_o && !link_out_ready_i && out_any)
  `ASU_COVER(OutBackToBack_C, link_out_valid_o && link_out_ready_i && out_take)
  `ASU_COVER(OpHeld_C, op_valid_o && !op_ready_i && op_any)
  `ASU_COVER(OpDetached_C, op_valid_q && !op_attached_q)
  `ASU_COVER(
      AbortAfterPresentedRelease_C,
      op_valid_q && !op_attached_q && (op_q.kind == LINK_OP_RELEASE) && entry_state[op_q.barrier].local_owed && entry_state[op_q.barrier].local_abort)
  `ASU_COVER(BothLogPorts_C, log_valid == '1)
  `ASU_COVER(DropFormat_C, log_valid[LogMessage] && (message_drop == DROP_FORMAT))
  `ASU_COVER(DropDisabled_C, log_valid[LogMessage] && (message_drop == DROP_DISABLED))
  `ASU_COVER(DropEpoch_C, log_valid[LogMessage] && (message_drop == DROP_EPOCH))
  `ASU_COVER(DropNotRoot_C, log_valid[LogMessage] && (message_drop == DROP_NOT_ROOT))
  `ASU_COVER(DropSource_C, log_valid[LogMessage] && (message_drop == DROP_SOURCE))
  `ASU_COVER(DropCounted_C, log_valid[LogMessage] && (message_drop == DROP_COUNTED))
  `ASU_COVER(DropGeneration_C, log_valid[LogMessage] && (message_drop == DROP_GENERATION))
  `ASU_COVER(DropOwed_C, log_valid[LogMessage] && (message_drop == DROP_OWED))
  `ASU_COVER(AbortReceived_C, log_valid[LogMessage] && (message_abort != '0))
  `ASU_COVER(AbortTriggered_C, event_abort != '0)
  `ASU_COVER(CompleteDropped_C, event_drop != '0)
  `ASU_COVER(WriteMeetsMessage_C, (write_hit & message_hit) != '0)
  `ASU_COVER(WriteMeetsEvent_C, (write_hit & event_hit) != '0)
  `ASU_COVER(WriteWaitsForAbort_C, (write_select & owes_abort) != '0)
  `ASU_COVER(WriteRefused_C, cfg_write_done_o && cfg_write_refused_o)
  `ASU_COVER(AbortInAnswer_C, cfg_write_done_o && ((event_abort | message_abort) != '0))
  `ASU_COVER(WriteMerged_C,
             (write_hit != '0) && (cfg_write_keep_i != '0) && (cfg_write_keep_i != '1))
  `ASU_COVER(EventMeetsMessage_C, (event_hit & message_hit) != '0)

`ifndef SYNTHESIS
  asu_link_check #(
      .NumEntries(NumEntries)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cluster_id_i      (cluster_id_i),
      .link_out_valid_i  (link_out_valid_o),
      .link_out_ready_i  (link_out_ready_i),
      .link_out_i        (link_out_o),
      .in_take_i         (in_take),
      .link_in_i         (link_in_i),
      .event_valid_i     (event_valid_i),
      .event_i           (event_i),
      .op_valid_i        (op_valid_o),
      .op_ready_i        (op_ready_i),
      .op_i              (op_o),
      .write_hit_i       (write_hit),
      .write_cfg_i       (written_cfg),
      .entry_cfg_i       (entry_cfg),
      .entry_state_i     (entry_state),
      .offer_valid_i     (offer_valid),
      .offer_i           (offer),
      .load_i            (load),
      .op_offer_valid_i  (op_offer_valid),
      .op_grant_i        (op_grant),
      .op_take_i         (op_take),
      .accept_i          (accept),
      .local_changed_i   (local_changed),
      .message_hit_i     (message_hit),
      .message_counted_i (message_counted),
      .event_counted_i   (event_counted),
      .complete_i        (complete),
      .complete_message_i(complete_by_message)
  );
`endif

endmodule
