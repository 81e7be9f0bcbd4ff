// Formal harness of asu_link with a free fabric, free register writes and a free
// object engine, at two table entries unless NumEntries says otherwise

module link_formal
  import asu_pkg::*;
#(
    parameter int unsigned NumEntries = 2
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          link_out_ready_i,
    input logic          link_in_valid_i,
    input link_msg_t     link_in_i,
    input combined_idx_t reg_index_i,
    input logic          cfg_write_i,
    input combined_idx_t cfg_write_index_i,
    input link_cfg_t     cfg_write_data_i,
    input logic          event_valid_i,
    input link_event_t   event_i,
    input logic          op_ready_i
);

  localparam addr_t ObjBase = 40'h12_3456_7800;

  typedef logic [NumEntries-1:0] entry_mask_t;
  typedef logic [4:0] wait_t;

  // This cluster's id, an unreset register that keeps its value
  cluster_id_t cluster_id_q;

  always_ff @(posedge clk_i) begin
    cluster_id_q <= cluster_id_q;
  end

  csr_cfg_t cfg;

  always_comb begin
    cfg          = '0;
    cfg.obj_base = ObjBase;
  end

  // Design under test
  logic                         link_out_valid;
  link_msg_t                    link_out;
  logic                         link_in_ready;
  link_cfg_t                    reg_cfg;
  link_state_t                  reg_state;
  logic        [NumEntries-1:0] combined;
  logic                         op_valid;
  link_op_t                     op;
  logic        [           1:0] err_valid;
  err_event_t  [           1:0] err;
  logic                         idle;
  logic                         cfg_write_done;
  logic                         cfg_write_refused;

  asu_link #(
      .NumEntries(NumEntries)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cluster_id_i       (cluster_id_q),
      .cfg_i              (cfg),
      .link_out_valid_o   (link_out_valid),
      .link_out_ready_i   (link_out_ready_i),
      .link_out_o         (link_out),
      .link_in_valid_i    (link_in_valid_i),
      .link_in_ready_o    (link_in_ready),
      .link_in_i          (link_in_i),
      .reg_index_i        (reg_index_i),
      .reg_cfg_o          (reg_cfg),
      .reg_state_o        (reg_state),
      .cfg_write_i        (cfg_write_i),
      .cfg_write_index_i  (cfg_write_index_i),
      .cfg_write_data_i   (cfg_write_data_i),
      .cfg_write_keep_i   ('0),
      .cfg_write_done_o   (cfg_write_done),
      .cfg_write_refused_o(cfg_write_refused),
      .combined_o         (combined),
      .event_valid_i      (event_valid_i),
      .event_i            (event_i),
      .op_valid_o         (op_valid),
      .op_ready_i         (op_ready_i),
      .op_o               (op),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .idle_o             (idle)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // A register write request is held with its index and data until the link
  // takes it, which the answer shows in the next cycle, and through the cycle
  // of the answer. In the cycle after the answer it is free, so a new request
  // may follow at once. Every write is a full one (no field kept from the
  // entry).
  logic          write_held_q;
  logic          answered_q;
  combined_idx_t write_index_q;
  link_cfg_t     write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q <= 1'b0;
      answered_q   <= 1'b0;
    end else begin
      write_held_q <= cfg_write_i;
      answered_q   <= cfg_write_done;
    end
  end

  always_ff @(posedge clk_i) begin
    write_index_q <= cfg_write_index_i;
    write_data_q  <= cfg_write_data_i;
  end

  // Indices name one of the two entries
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (!cfg_write_i || (32'(cfg_write_index_i) < NumEntries));
    assume (!write_held_q || answered_q ||
            (cfg_write_i && (cfg_write_index_i == write_index_q) &&
             (cfg_write_data_i == write_data_q)));
    assume (!event_valid_i || (32'(event_i.barrier) < NumEntries));
    assume (!link_in_valid_i || (32'(link_in_i.barrier) < NumEntries));
  end

  cluster_mask_t self_bit;
  logic          out_load;
  logic          out_sent;
  logic          op_sent;

  assign self_bit = cluster_mask_t'(1) << cluster_id_q;
  assign out_load = !link_out_valid || link_out_ready_i;
  assign out_sent = link_out_valid && link_out_ready_i;
  assign op_sent  = op_valid && op_ready_i;

  // Message as received, processed one cycle after the link input took it
  logic      message_valid_q;
  link_msg_t message_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_valid_q <= 1'b0;
    end else begin
      message_valid_q <= link_in_valid_i && link_in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    message_q <= link_in_i;
  end

  // The link input is ready in every cycle after it first rose
  logic ready_rose_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_rose_q <= 1'b0;
    end else if (link_in_ready) begin
      ready_rose_q <= 1'b1;
    end
  end

`ifdef CHECK_READY
  always_comb begin
    if (!rst_ni) begin
      assert (!link_in_ready && !link_out_valid && !op_valid && (err_valid == '0));
    end else begin
      assert (!ready_rose_q || link_in_ready);
    end
  end
`endif

  // A loaded message and a loaded operation each leave once, and the
  // output and the operation hold until they are taken
  logic      [1:0] out_pending_q;
  logic      [1:0] op_pending_q;
  logic            out_held_q;
  logic            op_held_q;
  link_msg_t       out_previous_q;
  link_op_t        op_previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pending_q <= '0;
      op_pending_q  <= '0;
      out_held_q    <= 1'b0;
      op_held_q     <= 1'b0;
    end else begin
      out_pending_q <= out_pending_q + 2'(dut.out_take) - 2'(out_sent);
      op_pending_q  <= op_pending_q + 2'(dut.op_take) - 2'(op_sent);
      out_held_q    <= link_out_valid && !link_out_ready_i;
      op_held_q     <= op_valid && !op_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_previous_q <= link_out;
    op_previous_q  <= op;
  end

  // Where each round-robin search starts: one above the entry last taken,
  // or NumEntries (the same as 0) after the top entry
  entry_mask_t out_above;
  entry_mask_t op_above;
  int unsigned out_start;
  int unsigned op_start;

  assign out_above = dut.u_out_select.above_q;
  assign op_above  = dut.u_op_select.above_q;

  always_comb begin
    out_start = 0;
    op_start  = 0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (!out_above[entry]) begin
        out_start = entry + 1;
      end
      if (!op_above[entry]) begin
        op_start = entry + 1;
      end
    end
  end

`ifdef CHECK_ONCE
  always_comb begin
    if (rst_ni) begin
      assert (out_pending_q == 2'(link_out_valid));
      assert (op_pending_q == 2'(op_valid));
      assert (!out_held_q || (link_out_valid && (link_out == out_previous_q)));
      assert (!op_held_q || (op_valid && (op == op_previous_q)));

      // Each pointer is all ones from its start upwards
      assert (((out_above << 1) & ~out_above) == '0);
      assert (((op_above << 1) & ~op_above) == '0);
    end
  end
`endif

  // A write taken in this cycle, and whether its value breaks the member rule
  logic write_taken;
  logic write_unsound;
  logic write_applied;
  logic taken_q;
  logic unsound_q;

  assign write_taken = dut.write_take;
  assign write_unsound = cfg_write_data_i.enable &&
      !(cfg_write_data_i.mask[cfg_write_data_i.root] && cfg_write_data_i.mask[cluster_id_q]);
  assign write_applied = write_taken && !write_unsound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= 1'b0;
      unsound_q <= 1'b0;
    end else begin
      taken_q   <= write_taken;
      unsound_q <= write_unsound;
    end
  end

`ifdef CHECK_EPOCH
  // CfgWriteDoneAlone_A, WriteAnswerNext_A, WriteRefused_A, WriteTaken_A,
  // WriteAppliedOnce_A and WriteDuringAnswer_A. The answer comes exactly one
  // cycle after the write is taken and is refused exactly when the value
  // would enable the entry without the root or this cluster. A taken write
  // sets one entry unless it is refused, and the request, still held in the
  // cycle of the answer, is neither taken nor written again there.
  always_comb begin
    if (rst_ni) begin
      assert (!write_taken || cfg_write_i);
      assert (!taken_q || !write_taken);
      assert (cfg_write_done == taken_q);
      assert (cfg_write_refused == (taken_q && unsound_q));
      assert ((dut.write_hit != '0) == write_applied);
      assert ((dut.write_hit & (dut.write_hit - 1'b1)) == '0);
      assert (!taken_q || (dut.write_hit == '0));
    end
  end
`endif

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry
    // Configuration as software wrote it
    link_cfg_t     cfg_q;
    link_cfg_t     entry_cfg;
    logic          write;
    logic          root;
    logic          root_q;
    cluster_mask_t root_bit;
    link_state_t   state;

    assign write = write_applied && (cfg_write_index_i == combined_idx_t'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q <= '0;
      end else if (write) begin
        cfg_q <= cfg_write_data_i;
      end
    end

    assign entry_cfg = write ? cfg_write_data_i : cfg_q;
    assign root      = (entry_cfg.root == cluster_id_q);
    assign root_q    = (cfg_q.root == cluster_id_q);
    assign root_bit  = cluster_mask_t'(1) << entry_cfg.root;
    assign state     = dut.entry_state[entry];

    // Configuration as the table holds it, with its own enable
    link_cfg_t     table_cfg;
    logic          table_root;
    cluster_mask_t table_root_bit;

    assign table_cfg      = dut.entry_cfg[entry];
    assign table_root     = (table_cfg.root == cluster_id_q);
    assign table_root_bit = cluster_mask_t'(1) << table_cfg.root;

    // Inputs of this cycle that the entry may count
    logic          for_entry;
    logic          event_for_entry;
    logic          complete_event;
    logic          arrive_current;
    logic          release_current;
    cluster_mask_t arrive_bit;

    assign for_entry = message_valid_q && (message_q.barrier == combined_idx_t'(entry)) &&
        (message_q.destination == cluster_id_q);
    assign event_for_entry = event_valid_i && (event_i.barrier == combined_idx_t'(entry));
    assign complete_event = event_for_entry && (event_i.kind == LINK_EVENT_COMPLETE);
    assign arrive_current = for_entry && (message_q.kind == LINK_ARRIVE) &&
        (message_q.epoch == entry_cfg.epoch) && (message_q.source != entry_cfg.root) &&
        entry_cfg.mask[message_q.source];
    assign release_current = for_entry && (message_q.kind == LINK_RELEASE) &&
        (message_q.epoch == entry_cfg.epoch) && (message_q.source == entry_cfg.root) && !root;
    assign arrive_bit = cluster_mask_t'(1) << message_q.source;

    // Clusters heard for the generation being collected since the last
    // write or release, and the releases that the last completion allows
    cluster_mask_t heard_q;
    cluster_mask_t heard_write;
    cluster_mask_t heard_event;
    cluster_mask_t heard_all;
    logic          collecting_q;
    logic          collecting_write;
    logic          complete;
    logic          complete_by_message;
    cluster_mask_t release_allowed_q;
    logic          release_op_allowed_q;
    logic          release_generation_q;
    logic          load;
    link_msg_t     offer;
    logic          op_load;

    assign complete = dut.complete[entry];
    assign complete_by_message = dut.complete_by_message[entry];
    assign load = dut.load[entry];
    assign offer = dut.offer[entry];
    assign op_load = dut.op_take && dut.op_grant[entry];

    assign heard_write = write ? '0 : heard_q;
    assign collecting_write = !write && collecting_q;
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
        if (write) begin
          release_allowed_q    <= '0;
          release_op_allowed_q <= 1'b0;
        end
        if (load && (offer.kind == LINK_RELEASE)) begin
          release_allowed_q[offer.destination] <= 1'b0;
        end
        if (op_load && root) begin
          release_op_allowed_q <= 1'b0;
        end
        if (complete) begin
          collecting_q         <= !collecting_write;
          release_allowed_q    <= entry_cfg.mask & ~root_bit;
          release_op_allowed_q <= 1'b1;
          release_generation_q <= collecting_write;
          if (!complete_by_message && arrive_current &&
              (message_q.generation != collecting_write)) begin
            heard_q <= arrive_bit;
          end else begin
            heard_q <= '0;
          end
        end
      end
    end

    // A member's RELEASE of the current epoch, heard since the last write
    // or since the release operation that it started was taken
    logic release_heard_q;
    logic release_heard_generation_q;
    logic release_heard_kept;

    assign release_heard_kept = release_heard_q && !write &&
        !(dut.accept[entry] && !state.local_abort);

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

    // What may disable the entry
    logic abort_allowed;
    logic abort_allowed_q;
    logic enable_q;

    assign abort_allowed = write || (event_for_entry && (event_i.kind == LINK_EVENT_ABORT)) ||
        (for_entry && (message_q.kind == LINK_ABORT) && (message_q.epoch == entry_cfg.epoch));

    // The operation register stands for what the entry owes from its load
    // until a write, or until the entry owes something else
    logic presented;
    logic op_current;
    logic stale_q;

    assign presented = op_valid && (op.barrier == combined_idx_t'(entry));
    assign op_current = state.local_owed && (state.local_abort == (op.kind == LINK_OP_ABORT)) &&
        (state.local_abort || (state.local_generation == op.generation));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_q <= 1'b0;
      end else if (op_load) begin
        stale_q <= write;
      end else if (presented) begin
        stale_q <= stale_q || write || !op_current;
      end else begin
        stale_q <= 1'b0;
      end
    end

    // Owed bits and the owed operation across one edge
    cluster_mask_t load_bit;
    cluster_mask_t owed_kept_q;
    cluster_mask_t load_cleared_q;
    logic          kept_q;
    logic          local_kept_q;
    logic          accept_clears_q;
    logic          aborted;
    wait_t         out_wait_q;
    wait_t         op_wait_q;

    assign load_bit = load ? (cluster_mask_t'(1) << offer.destination) : '0;
    assign aborted  = enable_q && !dut.entry_cfg[entry].enable;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_allowed_q <= 1'b0;
        enable_q        <= 1'b0;
        owed_kept_q     <= '0;
        load_cleared_q  <= '0;
        kept_q          <= 1'b0;
        local_kept_q    <= 1'b0;
        accept_clears_q <= 1'b0;
        out_wait_q      <= '0;
        op_wait_q       <= '0;
      end else begin
        abort_allowed_q <= abort_allowed;
        enable_q        <= dut.entry_cfg[entry].enable;
        owed_kept_q     <= state.owed & ~load_bit;
        load_cleared_q  <= (dut.message_hit[entry] || event_for_entry) ? '0 : load_bit;
        kept_q          <= !write;
        local_kept_q    <= state.local_owed && !dut.accept[entry] && !write;
        accept_clears_q <= dut.accept[entry] && !dut.local_changed[entry];
        if (!dut.offer_valid[entry] || load) begin
          out_wait_q <= '0;
        end else if (out_load) begin
          out_wait_q <= out_wait_q + 1'b1;
        end
        if (!dut.op_offer_valid[entry] || op_load) begin
          op_wait_q <= '0;
        end else if (dut.op_take) begin
          op_wait_q <= op_wait_q + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
`ifdef CHECK_RELEASE
        // ReleaseEarly_A, ReleaseNotAllowed_A and ReleaseOpNotAllowed_A
        assert (!complete || ((complete_by_message ? heard_all : heard_event) & entry_cfg.mask) ==
                entry_cfg.mask);
        assert (!(load && (offer.kind == LINK_RELEASE)) ||
                (release_allowed_q[offer.destination] &&
                 (offer.generation == release_generation_q)));
        assert (!(op_load && root && !state.local_abort) ||
                (release_op_allowed_q && (state.local_generation == release_generation_q)));

        // Invariants for the induction of link-shipped. They hold in every
        // reachable state and are proved with the rest, so the two-entry tasks
        // check them by abc pdr without relying on them.
        assert ((cfg_q.root == table_cfg.root) && (cfg_q.mask == table_cfg.mask) &&
                (cfg_q.epoch == table_cfg.epoch) && (cfg_q.enable || !table_cfg.enable));
        assert (!table_root || (collecting_q == state.generation));
        assert ((state.arrived & ~heard_q) == '0);
        assert (!table_root || state.owed_abort || ((state.owed & ~release_allowed_q) == '0));
        assert (!table_root || state.owed_abort || (state.owed == '0) ||
                (release_generation_q != state.generation));
        assert (!table_root || !state.local_owed || state.local_abort ||
                (presented && dut.op_attached_q) ||
                (release_op_allowed_q && (state.local_generation == release_generation_q)));
`endif

`ifdef CHECK_EPOCH
        // CountedUnheard_A, CountedOtherEpoch_A, ReleaseUnheard_A and
        // DisabledByAbort_A
        assert ((state.arrived & ~self_bit & ~heard_q) == '0);
        assert (!dut.message_counted[entry] || (message_q.epoch == entry_cfg.epoch));
        assert (root_q || !state.local_owed || state.local_abort ||
                (release_heard_q && (state.local_generation == release_heard_generation_q)));
        assert (!aborted || abort_allowed_q);

        // WriteOverAbort_A and WriteUnsound_A
        assert (!write || !((state.owed_abort && (state.owed != '0)) ||
                            (state.local_owed ? state.local_abort :
                                                (presented && (op.kind == LINK_OP_ABORT)))));
        assert (!table_cfg.enable ||
                (table_cfg.mask[table_cfg.root] && table_cfg.mask[cluster_id_q]));

        // Invariant for the induction
        assert (!release_heard_q || state.local_owed || !table_cfg.enable);
`endif

`ifdef CHECK_ONCE
        // LoadUnowed_A, LoadNotCleared_A, OwedLost_A, AcceptNotCleared_A,
        // LocalOwedLost_A, OpUnowed_A, AcceptStale_A, OutFair_A and OpFair_A
        assert (!load || dut.offer_valid[entry]);
        assert ((state.owed & load_cleared_q) == '0);
        assert (!kept_q || ((owed_kept_q & ~state.owed) == '0) || aborted);
        assert (!accept_clears_q || !state.local_owed);
        assert (!local_kept_q || state.local_owed || aborted);
        assert (!op_load || dut.op_offer_valid[entry]);
        assert (!(op_sent && presented) || (dut.accept[entry] == !(stale_q || !op_current)));
        assert (out_wait_q < wait_t'(NumEntries));
        assert (op_wait_q < wait_t'(NumEntries));

        // Invariants for the induction, with the pointer shape above
        assert ((state.owed & ~(table_root ? (table_cfg.mask & ~table_root_bit) : table_root_bit)) ==
                '0);
        assert (!state.local_owed || !state.local_abort || !table_cfg.enable);
        assert (!table_root || !state.local_owed || state.local_abort ||
                (state.local_generation != state.generation));
        assert (!presented || (dut.op_attached_q == (!stale_q && op_current)));

        // Every load of another entry brings the pointer closer to a waiting one
        assert (32'(out_wait_q) + ((entry + NumEntries - out_start) % NumEntries) < NumEntries);
        assert (32'(op_wait_q) + ((entry + NumEntries - op_start) % NumEntries) < NumEntries);
`endif
      end
    end

`ifdef COVER
    always_comb begin
      if (rst_ni) begin
        cover (complete && complete_by_message && dut.event_counted[entry]);
        cover (load && (offer.kind == LINK_RELEASE) && (state.owed != load_bit));
        cover (dut.message_counted[entry] && (state.owed != '0) && !state.owed_abort);
        cover (aborted && for_entry && (message_q.kind == LINK_ABORT));
        cover (out_wait_q == wait_t'(NumEntries - 1));
      end
    end
`endif
  end

`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (link_out_valid && !link_out_ready_i && dut.out_any);
      cover (op_valid && !dut.op_attached_q && (op.kind == LINK_OP_RELEASE));
      cover (err_valid == 2'b11);
      cover (cfg_write_i && write_held_q && !cfg_write_done);
      cover (cfg_write_done && cfg_write_refused);
      cover (taken_q && ((dut.event_abort | dut.message_abort) != '0));
    end
  end
`endif

endmodule
