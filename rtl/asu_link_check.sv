// Simulation checks of the cluster link: what may be counted and released,
// owed messages and operations leaving once, and the latency budgets

`include "asu_assert.svh"

`ifndef SYNTHESIS
module asu_link_check
  import asu_pkg::*;
#(
    parameter int unsigned NumEntries = NumCombined
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cluster_id_t cluster_id_i,

    // Ports
    input logic        link_out_valid_i,
    input logic        link_out_ready_i,
    input link_msg_t   link_out_i,
    input logic        in_take_i,
    input link_msg_t   link_in_i,
    input logic        event_valid_i,
    input link_event_t event_i,
    input logic        op_valid_i,
    input logic        op_ready_i,
    input link_op_t    op_i,

    // Table and hand-offs
    input logic        [NumEntries-1:0] write_hit_i,
    input link_cfg_t                    write_cfg_i,
    input link_cfg_t   [NumEntries-1:0] entry_cfg_i,
    input link_state_t [NumEntries-1:0] entry_state_i,
    input logic        [NumEntries-1:0] offer_valid_i,
    input link_msg_t   [NumEntries-1:0] offer_i,
    input logic        [NumEntries-1:0] load_i,
    input logic        [NumEntries-1:0] op_offer_valid_i,
    input logic        [NumEntries-1:0] op_grant_i,
    input logic                         op_take_i,
    input logic        [NumEntries-1:0] accept_i,
    input logic        [NumEntries-1:0] local_changed_i,
    input logic        [NumEntries-1:0] message_hit_i,
    input logic        [NumEntries-1:0] message_counted_i,
    input logic        [NumEntries-1:0] event_counted_i,
    input logic        [NumEntries-1:0] complete_i,
    input logic        [NumEntries-1:0] complete_message_i
);

  // Budgets of the combined-barrier specification, counted with the output free
  localparam int unsigned ArriveBudget = 3;
  localparam int unsigned ReleaseBudget = 4;

  typedef logic [7:0] age_t;

  cluster_mask_t self_bit;
  logic          out_load;

  assign self_bit = cluster_mask_t'(1) << cluster_id_i;
  assign out_load = !link_out_valid_i || link_out_ready_i;

  `ASU_ASSERT_NEVER(LinkOutSource_A, link_out_valid_i && (link_out_i.source != cluster_id_i))

  // A message or operation loaded into its register leaves once
  logic [1:0] out_pending_q;
  logic [1:0] op_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pending_q <= '0;
      op_pending_q  <= '0;
    end else begin
      out_pending_q <= out_pending_q + 2'(load_i != '0) - 2'(link_out_valid_i && link_out_ready_i);
      op_pending_q  <= op_pending_q + 2'(op_take_i) - 2'(op_valid_i && op_ready_i);
    end
  end

  `ASU_ASSERT(OutOnce_A, out_pending_q == 2'(link_out_valid_i))
  `ASU_ASSERT(OpOnce_A, op_pending_q == 2'(op_valid_i))

  logic unused_out;
  assign unused_out = ^{link_out_i.destination, link_out_i.epoch};

  // Message as received, one cycle after the link input took it
  logic      message_valid_q;
  link_msg_t message_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_valid_q <= 1'b0;
    end else begin
      message_valid_q <= in_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take_i) begin
      message_q <= link_in_i;
    end
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry
    // Configuration as software wrote it
    link_cfg_t     cfg_q;
    link_cfg_t     cfg;
    logic          root;
    cluster_mask_t root_bit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q <= '0;
      end else if (write_hit_i[entry]) begin
        cfg_q <= write_cfg_i;
      end
    end

    // Invariants on the registered state take the registered configuration
    logic root_q;

    assign root_q   = (cfg_q.root == cluster_id_i);
    assign cfg      = write_hit_i[entry] ? write_cfg_i : cfg_q;
    assign root     = (cfg.root == cluster_id_i);
    assign root_bit = cluster_mask_t'(1) << cfg.root;

    // Inputs of this cycle that a root may count. An ARRIVE counts for the
    // generation being collected when it carries the current epoch and comes
    // from a member other than the root.
    logic          for_entry;
    logic          arrive_current;
    cluster_mask_t arrive_bit;
    logic          event_for_entry;
    logic          complete_event;
    logic          release_current;

    assign for_entry = message_valid_q && (message_q.barrier == combined_idx_t'(entry)) &&
        (message_q.destination == cluster_id_i);
    assign arrive_current = for_entry && (message_q.kind == LINK_ARRIVE) &&
        (message_q.epoch == cfg.epoch) && (message_q.source != cfg.root) &&
        cfg.mask[message_q.source];
    assign arrive_bit = cluster_mask_t'(1) << message_q.source;
    assign event_for_entry = event_valid_i && (event_i.barrier == combined_idx_t'(entry));
    assign complete_event = event_for_entry && (event_i.kind == LINK_EVENT_COMPLETE);
    assign release_current = for_entry && (message_q.kind == LINK_RELEASE) &&
        (message_q.epoch == cfg.epoch) && (message_q.source == cfg.root) && !root;

    // Clusters heard for the generation being collected since the last
    // write or release, and the releases that the last completion allows
    cluster_mask_t heard_q;
    cluster_mask_t heard_write;
    cluster_mask_t heard_event;
    cluster_mask_t heard_all;
    logic          collecting_q;
    logic          collecting_write;
    cluster_mask_t release_allowed_q;
    logic          release_op_allowed_q;
    logic          release_generation_q;

    assign heard_write = write_hit_i[entry] ? '0 : heard_q;
    assign collecting_write = !write_hit_i[entry] && collecting_q;
    assign heard_event = heard_write |
        ((complete_event && (event_i.generation == collecting_write)) ? self_bit : '0);
    assign heard_all = heard_event |
        ((arrive_current && (message_q.generation == collecting_write)) ? arrive_bit : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        heard_q              <= '0;
        collecting_q         <= 1'b0;
        release_allowed_q    <= '0;
        release_op_allowed_q <= 1'b0;
        release_generation_q <= 1'b0;
      end else begin
        heard_q      <= heard_all;
        collecting_q <= collecting_write;
        if (write_hit_i[entry]) begin
          release_allowed_q    <= '0;
          release_op_allowed_q <= 1'b0;
        end
        if (load_i[entry] && (offer_i[entry].kind == LINK_RELEASE)) begin
          release_allowed_q[offer_i[entry].destination] <= 1'b0;
        end
        if (op_take_i && op_grant_i[entry] && root) begin
          release_op_allowed_q <= 1'b0;
        end
        if (complete_i[entry]) begin
          collecting_q         <= !collecting_write;
          release_allowed_q    <= cfg.mask & ~root_bit;
          release_op_allowed_q <= 1'b1;
          release_generation_q <= collecting_write;
          // A fast member's ARRIVE behind the root's own completion counts
          // for the next generation
          if (!complete_message_i[entry] && arrive_current &&
              (message_q.generation != collecting_write)) begin
            heard_q <= arrive_bit;
          end else begin
            heard_q <= '0;
          end
        end
      end
    end

    // The root releases only what every member and its own object have
    // completed since the last write or release
    `ASU_ASSERT_NEVER(ReleaseEarly_A,
                      complete_i[entry] && (complete_message_i[entry] ?
                      (heard_all & cfg.mask) != cfg.mask : (heard_event & cfg.mask) != cfg.mask))
    `ASU_ASSERT_NEVER(ReleaseNotAllowed_A,
                      load_i[entry] &&
                      (offer_i[entry].kind == LINK_RELEASE) &&
                      !(release_allowed_q[offer_i[entry].destination] &&
                        (offer_i[entry].generation == release_generation_q)))
    `ASU_ASSERT_NEVER(ReleaseOpNotAllowed_A,
                      op_take_i && op_grant_i[entry] && root &&
                      (entry_state_i[entry].local_abort == 1'b0) &&
                      !(release_op_allowed_q &&
                        (entry_state_i[entry].local_generation == release_generation_q)))

    // Nothing is counted from a message of another epoch
    `ASU_ASSERT_NEVER(CountedUnheard_A, (entry_state_i[entry].arrived & ~self_bit & ~heard_q) != '0)
    `ASU_ASSERT_NEVER(CountedOtherEpoch_A,
                      message_counted_i[entry] && (message_q.epoch != cfg.epoch))
    `ASU_ASSERT_NEVER(
        OwnCountUnheard_A,
        event_counted_i[entry] && !(complete_event && (event_i.generation == collecting_write)))

    // A member owes a release operation only for a RELEASE of its root with
    // the current epoch
    logic release_heard_q;
    logic release_heard_generation_q;
    logic release_heard_kept;

    assign release_heard_kept = release_heard_q && !write_hit_i[entry] &&
        !(accept_i[entry] && !entry_state_i[entry].local_abort);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_heard_q            <= 1'b0;
        release_heard_generation_q <= 1'b0;
      end else if (!release_heard_kept && release_current) begin
        release_heard_q            <= 1'b1;
        release_heard_generation_q <= message_q.generation;
      end else begin
        release_heard_q <= release_heard_kept;
      end
    end

    `ASU_ASSERT_NEVER(ReleaseUnheard_A,
                      !root_q && entry_state_i[entry].local_owed &&
                      !entry_state_i[entry].local_abort &&
                      !(release_heard_q && (entry_state_i[entry].local_generation ==
                                            release_heard_generation_q)))

    // An entry is disabled only by a write, its own abort trigger or an
    // ABORT of the current epoch
    logic abort_allowed;

    assign abort_allowed = write_hit_i[entry] ||
        (event_for_entry && (event_i.kind == LINK_EVENT_ABORT)) ||
        (for_entry && (message_q.kind == LINK_ABORT) && (message_q.epoch == cfg.epoch));

    `ASU_ASSERT(DisabledByAbort_A,
                entry_cfg_i[entry].enable && !abort_allowed |=> entry_cfg_i[entry].enable)

    // Owed messages leave once: a load takes an owed bit and clears it, and
    // a bit goes only by its load, a write or an abort. The same holds for
    // the owed local operation and its acceptance.
    cluster_mask_t load_bit;
    cluster_mask_t owed_kept_q;
    cluster_mask_t load_cleared_q;
    logic          enable_q;
    logic          kept_q;
    logic          local_kept_q;
    logic          accept_clears_q;
    logic          aborted;

    assign load_bit = load_i[entry] ? (cluster_mask_t'(1) << offer_i[entry].destination) : '0;
    assign aborted  = enable_q && !entry_cfg_i[entry].enable;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_kept_q     <= '0;
        load_cleared_q  <= '0;
        enable_q        <= 1'b0;
        kept_q          <= 1'b0;
        local_kept_q    <= 1'b0;
        accept_clears_q <= 1'b0;
      end else begin
        owed_kept_q <= entry_state_i[entry].owed & ~load_bit;
        load_cleared_q <= (message_hit_i[entry] || event_for_entry) ? '0 : load_bit;
        enable_q <= entry_cfg_i[entry].enable;
        kept_q <= !write_hit_i[entry];
        local_kept_q <= entry_state_i[entry].local_owed && !accept_i[entry] && !write_hit_i[entry];
        accept_clears_q <= accept_i[entry] && !local_changed_i[entry];
      end
    end

    `ASU_ASSERT_NEVER(LoadUnowed_A, load_i[entry] && !offer_valid_i[entry])
    `ASU_ASSERT_NEVER(LoadNotCleared_A, (entry_state_i[entry].owed & load_cleared_q) != '0)
    `ASU_ASSERT_NEVER(OwedLost_A,
                      kept_q && ((owed_kept_q & ~entry_state_i[entry].owed) != '0) && !aborted)
    `ASU_ASSERT_NEVER(AcceptNotCleared_A, accept_clears_q && entry_state_i[entry].local_owed)
    `ASU_ASSERT_NEVER(LocalOwedLost_A, local_kept_q && !entry_state_i[entry].local_owed && !aborted)
    `ASU_ASSERT_NEVER(OpUnowed_A, op_take_i && op_grant_i[entry] && !op_offer_valid_i[entry])

    // The operation register stands for what the entry owes from its load
    // until a write, or until the entry owes something else. Only then does
    // its acceptance clear the entry.
    logic presented;
    logic op_current;
    logic stale_q;

    assign presented = op_valid_i && (op_i.barrier == combined_idx_t'(entry));
    assign op_current = entry_state_i[entry].local_owed &&
        (entry_state_i[entry].local_abort == (op_i.kind == LINK_OP_ABORT)) &&
        (entry_state_i[entry].local_abort ||
         (entry_state_i[entry].local_generation == op_i.generation));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_q <= 1'b0;
      end else if (op_take_i && op_grant_i[entry]) begin
        stale_q <= write_hit_i[entry];
      end else if (presented) begin
        stale_q <= stale_q || write_hit_i[entry] || !op_current;
      end else begin
        stale_q <= 1'b0;
      end
    end

    `ASU_ASSERT_NEVER(AcceptStale_A,
                      presented && op_ready_i && (accept_i[entry] != !(stale_q || !op_current)))

    // Round robin: an entry waiting for the output or the operation register
    // is taken within NumEntries - 1 loads of others
    age_t out_wait_q;
    age_t op_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_wait_q <= '0;
        op_wait_q  <= '0;
      end else begin
        if (!offer_valid_i[entry] || load_i[entry]) begin
          out_wait_q <= '0;
        end else if (out_load) begin
          out_wait_q <= out_wait_q + 1'b1;
        end
        if (!op_offer_valid_i[entry] || (op_take_i && op_grant_i[entry])) begin
          op_wait_q <= '0;
        end else if (op_take_i) begin
          op_wait_q <= op_wait_q + 1'b1;
        end
      end
    end

    `ASU_ASSERT(OutFair_A, out_wait_q < age_t'(NumEntries))
    `ASU_ASSERT(OpFair_A, op_wait_q < age_t'(NumEntries))

    // Budgets. A window is spoilt by any cycle in which the output register
    // cannot load or another entry has a message to offer.
    logic free;
    logic arrive_open_q;
    logic arrive_spoilt_q;
    logic arrive_generation_q;
    age_t arrive_age_q;
    logic arrive_start;
    logic arrive_seen;
    logic release_open_q;
    logic release_spoilt_q;
    age_t release_age_q;
    logic release_seen;

    assign free = out_load && ((offer_valid_i & ~(NumEntries'(1) << entry)) == '0);
    assign arrive_start = complete_event && cfg.enable && !root;
    assign arrive_seen = link_out_valid_i && (link_out_i.kind == LINK_ARRIVE) &&
        (link_out_i.barrier == combined_idx_t'(entry)) &&
        (link_out_i.generation == arrive_generation_q);
    assign release_seen = link_out_valid_i && (link_out_i.kind == LINK_RELEASE) &&
        (link_out_i.barrier == combined_idx_t'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrive_open_q       <= 1'b0;
        arrive_spoilt_q     <= 1'b0;
        arrive_generation_q <= 1'b0;
        arrive_age_q        <= '0;
        release_open_q      <= 1'b0;
        release_spoilt_q    <= 1'b0;
        release_age_q       <= '0;
      end else begin
        if (arrive_start) begin
          arrive_open_q       <= 1'b1;
          arrive_spoilt_q     <= 1'b0;
          arrive_generation_q <= event_i.generation;
          arrive_age_q        <= age_t'(1);
        end else if (arrive_open_q && (arrive_seen || write_hit_i[entry] ||
                                       !entry_cfg_i[entry].enable)) begin
          arrive_open_q <= 1'b0;
        end else if (arrive_open_q) begin
          arrive_spoilt_q <= arrive_spoilt_q || !free;
          arrive_age_q    <= arrive_age_q + 1'b1;
        end
        // The ARRIVE that completes was taken at the link input a cycle
        // before the table counted it
        if (complete_message_i[entry]) begin
          release_open_q   <= 1'b1;
          release_spoilt_q <= 1'b0;
          release_age_q    <= age_t'(2);
        end else if (release_open_q && (release_seen || write_hit_i[entry] ||
                                        !entry_cfg_i[entry].enable)) begin
          release_open_q <= 1'b0;
        end else if (release_open_q) begin
          release_spoilt_q <= release_spoilt_q || !free;
          release_age_q    <= release_age_q + 1'b1;
        end
      end
    end

    `ASU_ASSERT_NEVER(
        ArriveBudget_A,
        arrive_open_q && !arrive_spoilt_q && !arrive_seen && (arrive_age_q >= age_t'(ArriveBudget)))
    `ASU_ASSERT_NEVER(ReleaseBudget_A,
                      release_open_q && !release_spoilt_q && !release_seen &&
                      (release_age_q >= age_t'(ReleaseBudget)))
  end

endmodule
`endif
