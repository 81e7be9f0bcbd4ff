// One entry of the cluster link table. It keeps the configuration of one
// combined barrier and its state, and applies the updates of a cycle in a
// fixed order: the register write, the hand-offs to the output and operation
// registers, the local event and then the received message, each judged
// against the state that the previous ones left.

`include "asu_assert.svh"

module asu_link_entry
  import asu_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cluster_id_t cluster_id_i,

    // Register write
    input logic      write_i,
    input link_cfg_t write_cfg_i,

    // Hand-offs at this edge: the lowest owed message enters the output
    // register, and the operation presented for this entry is accepted
    input logic load_i,
    input logic accept_i,

    // Local event and received message, the message already checked for format
    input logic        event_valid_i,
    input link_event_t event_i,
    input logic        message_valid_i,
    input link_msg_t   message_i,

    output link_cfg_t   cfg_o,
    output link_state_t state_o,

    // Offers from the state after a write in this cycle
    output logic      offer_valid_o,
    output link_msg_t offer_o,
    output logic      op_valid_o,
    output link_op_t  op_o,
    output logic      local_changed_o,

    // Outcome of the event and the message
    output link_drop_e drop_o,
    output logic       message_abort_o,
    output logic       event_abort_o,
    output logic       event_drop_o,
    output link_msg_t  event_drop_message_o,

    // Collection steps, for the checks
    output logic event_counted_o,
    output logic message_counted_o,
    output logic complete_o,
    output logic complete_by_message_o
);

  link_cfg_t     cfg_q;
  link_cfg_t     cfg_d;
  link_state_t   state_q;
  link_state_t   state_d;

  logic          root_q;
  cluster_mask_t self_bit;
  cluster_mask_t root_bit;
  cluster_mask_t source_bit;
  cluster_mask_t lowest_owed;
  cluster_id_t   destination;

  logic          root;
  logic          changed;
  link_drop_e    drop;
  logic          message_abort;
  logic          event_abort;
  logic          event_drop;
  logic          event_counted;
  logic          message_counted;
  logic          complete_event;
  logic          complete_message;

  // Count a cluster in at the root, and release when the mask is complete:
  // the generation flips and every other member is owed a RELEASE.
  function automatic link_state_t count_in(link_state_t state, cluster_mask_t mask,
                                           cluster_mask_t arrival, cluster_mask_t root_only);
    link_state_t next;
    next         = state;
    next.arrived = state.arrived | arrival;
    if (next.arrived == mask) begin
      next.generation       = ~state.generation;
      next.arrived          = '0;
      next.owed             = mask & ~root_only;
      next.owed_abort       = 1'b0;
      next.local_owed       = 1'b1;
      next.local_abort      = 1'b0;
      next.local_generation = state.generation;
    end
    return next;
  endfunction

  assign self_bit    = cluster_mask_t'(1) << cluster_id_i;
  assign source_bit  = cluster_mask_t'(1) << message_i.source;
  assign lowest_owed = state_q.owed & (~state_q.owed + 1'b1);

  // Next state, one step after the other
  always_comb begin
    link_cfg_t   cfg;
    link_state_t state;

    // Register write
    cfg      = write_i ? write_cfg_i : cfg_q;
    state    = write_i ? '0 : state_q;
    changed  = write_i;

    root     = (cfg.root == cluster_id_i);
    root_bit = cluster_mask_t'(1) << cfg.root;

    // Hand-offs
    if (load_i) begin
      state.owed = state.owed & ~lowest_owed;
    end
    if (accept_i) begin
      state.local_owed = 1'b0;
    end

    // Local event
    event_abort    = 1'b0;
    event_drop     = 1'b0;
    event_counted  = 1'b0;
    complete_event = 1'b0;
    if (event_valid_i && cfg.enable) begin
      if (event_i.kind == LINK_EVENT_ABORT) begin
        // The trigger has flushed the object already, so an owed local
        // operation is dropped rather than sent.
        cfg.enable       = 1'b0;
        state.owed       = root ? (cfg.mask & ~root_bit) : root_bit;
        state.owed_abort = 1'b1;
        state.local_owed = 1'b0;
        changed          = 1'b1;
        event_abort      = 1'b1;
      end else if (!root) begin
        state.generation = event_i.generation;
        state.owed       = root_bit;
        state.owed_abort = 1'b0;
      end else if (event_i.generation != state.generation) begin
        event_drop = 1'b1;
      end else begin
        event_counted  = 1'b1;
        complete_event = ((state.arrived | self_bit) == cfg.mask);
        state          = count_in(state, cfg.mask, self_bit, root_bit);
        changed        = changed | complete_event;
      end
    end

    // Received message
    drop             = DROP_NONE;
    message_abort    = 1'b0;
    message_counted  = 1'b0;
    complete_message = 1'b0;
    if (message_valid_i) begin
      if (message_i.kind == LINK_ABORT) begin
        // An ABORT for a disabled entry of the same epoch is a second abort
        // of the same barrier, and is ignored without a log.
        if (message_i.epoch != cfg.epoch) begin
          drop = DROP_EPOCH;
        end else if (cfg.enable) begin
          cfg.enable        = 1'b0;
          state.owed        = root ? (cfg.mask & ~root_bit & ~source_bit) : '0;
          state.owed_abort  = root;
          state.local_owed  = 1'b1;
          state.local_abort = 1'b1;
          changed           = 1'b1;
          message_abort     = 1'b1;
        end
      end else if (!cfg.enable) begin
        drop = DROP_DISABLED;
      end else if (message_i.epoch != cfg.epoch) begin
        drop = DROP_EPOCH;
      end else if (message_i.kind == LINK_ARRIVE) begin
        if (!root) begin
          drop = DROP_NOT_ROOT;
        end else if ((cfg.mask & source_bit) == '0 || message_i.source == cfg.root) begin
          drop = DROP_SOURCE;
        end else if ((state.arrived & source_bit) != '0) begin
          drop = DROP_COUNTED;
        end else if (message_i.generation != state.generation) begin
          drop = DROP_GENERATION;
        end else begin
          message_counted  = 1'b1;
          complete_message = ((state.arrived | source_bit) == cfg.mask);
          state            = count_in(state, cfg.mask, source_bit, root_bit);
          changed          = changed | complete_message;
        end
      end else begin
        if (root || message_i.source != cfg.root) begin
          drop = DROP_SOURCE;
        end else if (state.local_owed) begin
          drop = DROP_OWED;
        end else begin
          state.local_owed       = 1'b1;
          state.local_abort      = 1'b0;
          state.local_generation = message_i.generation;
          changed                = 1'b1;
        end
      end
    end

    cfg_d   = cfg;
    state_d = state;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= '0;
      state_q <= '0;
    end else begin
      cfg_q   <= cfg_d;
      state_q <= state_d;
    end
  end

  assign cfg_o   = cfg_q;
  assign state_o = state_q;

  // Owed message, lowest destination first
  assign root_q  = (cfg_q.root == cluster_id_i);

  always_comb begin
    destination = '0;
    for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
      if (lowest_owed[cluster]) begin
        destination = cluster_id_t'(cluster);
      end
    end
  end

  always_comb begin
    offer_o.kind        = state_q.owed_abort ? LINK_ABORT : (root_q ? LINK_RELEASE : LINK_ARRIVE);
    offer_o.destination = destination;
    offer_o.source      = cluster_id_i;
    offer_o.barrier     = combined_idx_t'(Index);
    offer_o.epoch       = cfg_q.epoch;
    // A root collects the generation after the one it releases
    offer_o.generation  = !state_q.owed_abort && (state_q.generation ^ root_q);
  end

  assign offer_valid_o = !write_i && (state_q.owed != '0);

  // Owed local operation
  always_comb begin
    op_o.kind       = state_q.local_abort ? LINK_OP_ABORT : LINK_OP_RELEASE;
    op_o.barrier    = combined_idx_t'(Index);
    op_o.generation = !state_q.local_abort && state_q.local_generation;
  end

  assign op_valid_o            = !write_i && state_q.local_owed;
  assign local_changed_o       = changed;

  // Outcome
  assign drop_o                = drop;
  assign message_abort_o       = message_abort;
  assign event_abort_o         = event_abort;
  assign event_drop_o          = event_drop;
  assign event_counted_o       = event_counted;
  assign message_counted_o     = message_counted;
  assign complete_o            = complete_event | complete_message;
  assign complete_by_message_o = complete_message;

  // A COMPLETE of the wrong generation at the root is logged as the ARRIVE
  // this cluster would have sent itself
  always_comb begin
    event_drop_message_o.kind        = LINK_ARRIVE;
    event_drop_message_o.destination = cluster_id_i;
    event_drop_message_o.source      = cluster_id_i;
    event_drop_message_o.barrier     = combined_idx_t'(Index);
    event_drop_message_o.epoch       = write_i ? write_cfg_i.epoch : cfg_q.epoch;
    event_drop_message_o.generation  = event_i.generation;
  end

  // Table invariants
  `ASU_ASSERT_NEVER(ArrivedOutsideMask_A, (state_q.arrived & ~cfg_q.mask) != '0)
  `ASU_ASSERT_NEVER(ArrivedAtMember_A, (state_q.arrived != '0) && !root_q)
  `ASU_ASSERT_NEVER(ArrivedComplete_A, cfg_q.enable && (state_q.arrived == cfg_q.mask))
  `ASU_ASSERT_NEVER(OwedToSelf_A, (state_q.owed & self_bit) != '0)
  `ASU_ASSERT_NEVER(MemberOwesOther_A,
                    !root_q && ((state_q.owed & ~(cluster_mask_t'(1) << cfg_q.root)) != '0))
  `ASU_ASSERT_NEVER(OwedAbortEnabled_A, state_q.owed_abort && cfg_q.enable)
  `ASU_ASSERT_NEVER(OwedReleaseDisabled_A,
                    (state_q.owed != '0) && !state_q.owed_abort && !cfg_q.enable)
  `ASU_ASSERT_NEVER(LocalAbortEnabled_A, state_q.local_owed && state_q.local_abort && cfg_q.enable)
  `ASU_ASSERT_NEVER(EnabledWithoutMembers_A,
                    cfg_q.enable && !(cfg_q.mask[cfg_q.root] && cfg_q.mask[cluster_id_i]))
  `ASU_ASSERT_NEVER(
      MessageFormat_A,
      message_valid_i && (message_i.barrier != combined_idx_t'(Index) || message_i.destination != cluster_id_i || message_i.kind == link_kind_e'(2'd3)))
  `ASU_ASSERT_NEVER(EventElsewhere_A, event_valid_i && (event_i.barrier != combined_idx_t'(Index)))
  `ASU_ASSERT_NEVER(LoadAfterWrite_A, write_i && load_i)
  `ASU_ASSERT_NEVER(LoadNothing_A, load_i && (state_q.owed == '0))
  `ASU_ASSERT_NEVER(AcceptNothing_A, accept_i && !state_q.local_owed)

  // One entry completes at most once per cycle
  `ASU_ASSERT_NEVER(CompleteTwice_A, complete_event && complete_message)

  `ASU_COVER(BothCountInOneCycle_C, event_counted && complete_message)
  `ASU_COVER(CompleteByEvent_C, complete_event)
  `ASU_COVER(TriggerReplacesArrive_C,
             event_abort && !root && (state_q.owed != '0) && !state_q.owed_abort)
  `ASU_COVER(TriggerCancelsOperation_C, event_abort && state_q.local_owed && !accept_i)
  `ASU_COVER(AbortReplacesRelease_C,
             message_abort && state_q.local_owed && !state_q.local_abort && !accept_i)
  `ASU_COVER(AbortReplacesOwed_C, message_abort && root && (state_q.owed != '0) && !load_i)
  `ASU_COVER(
      AbortIgnored_C,
      message_valid_i && (message_i.kind == LINK_ABORT) && (message_i.epoch == cfg_q.epoch) && !cfg_q.enable && !write_i)
  `ASU_COVER(FastArriveCounted_C, message_counted && (state_q.owed != '0) && !state_q.owed_abort)

endmodule
