// Behavioural home agent with eight slots for the tracker testbench

module tb_tracker_own
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                           lookup_valid_i,
    input  line_t                          lookup_line_i,
    input  word_idx_t                      lookup_word_i,
    input  trk_idx_t                       lookup_entry_i,
    input  logic                           lookup_arm_i,
    output logic                           lookup_ack_o,
    output slot_idx_t                      lookup_slot_o,
    output logic                           lookup_read_o,
    output logic                           home_rsp_valid_o,
    output home_rsp_t                      home_rsp_o,
    output logic       [NumOwnedLines-1:0] slot_ready_o,
    output word_idx_t  [NumOwnedLines-1:0] slot_word_o,
    output logic       [NumOwnedLines-1:0] slot_clear_o,
    input  logic       [NumOwnedLines-1:0] slot_held_i,
    input  logic                           issue_valid_i,
    input  alu_issue_t                     issue_i,
    input  logic                           wb_valid_i,
    input  slot_idx_t                      wb_slot_i,

    // Test controls
    input int unsigned grant_min_i,
    input int unsigned grant_max_i,
    input int unsigned read_min_i,
    input int unsigned read_max_i,
    input int unsigned recall_permille_i,
    input int unsigned nack_permille_i,
    input logic        recall_valid_i,
    input line_t       recall_line_i,
    input logic        release_on_wb_i,

    output int unsigned error_count_o,
    output int unsigned clear_count_o,
    output int unsigned held_clear_count_o,
    output int unsigned nack_count_o,
    output int unsigned switch_count_o,
    output int unsigned evict_count_o,
    output int unsigned release_count_o,
    output int unsigned read_count_o,
    output int unsigned drop_count_o,
    output logic        read_busy_o
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ACQUIRING,
    SLOT_OWNED
  } slot_state_e;

  // Slot table
  slot_state_e                     state_q         [NumOwnedLines];
  line_t                           line_q          [NumOwnedLines];
  word_idx_t                       word_q          [NumOwnedLines];
  int unsigned                     timer_q         [NumOwnedLines];
  int unsigned                     in_flight_q     [NumOwnedLines];
  int unsigned                     ops_q           [NumOwnedLines];
  logic                            block_q         [NumOwnedLines];
  logic                            switch_q        [NumOwnedLines];
  word_idx_t                       switch_word_q   [NumOwnedLines];
  int unsigned                     switch_wait_q   [NumOwnedLines];
  longint                          granted_at_q    [NumOwnedLines];

  logic        [NumOwnedLines-1:0] ready_q;
  logic        [NumOwnedLines-1:0] clear_q;
  logic                            nack_roll_q;
  longint                          cycle_q;

  // Slot view of the previous cycle, for checking what an issue was selected on
  slot_state_e                     prev_state_q    [NumOwnedLines];
  line_t                           prev_line_q     [NumOwnedLines];
  word_idx_t                       prev_word_q     [NumOwnedLines];
  logic        [NumOwnedLines-1:0] prev_ready_q;

  // Counters run across resets
  int unsigned                     errors = 0;
  int unsigned                     clears = 0;
  int unsigned                     held_clears = 0;
  int unsigned                     nacks = 0;
  int unsigned                     switches = 0;
  int unsigned                     evicts = 0;
  int unsigned                     releases = 0;
  int unsigned                     reads = 0;
  int unsigned                     drops = 0;

  // READs waiting for their data, one per tracker entry
  typedef struct {
    trk_idx_t entry;
    data_t    data;
    longint   due;
  } read_t;

  read_t                           read_queue      [$];
  logic                            rsp_valid_q;
  home_rsp_t                       rsp_q;

  assign error_count_o      = errors;
  assign clear_count_o      = clears;
  assign held_clear_count_o = held_clears;
  assign nack_count_o       = nacks;
  assign switch_count_o     = switches;
  assign evict_count_o      = evicts;
  assign release_count_o    = releases;
  assign read_count_o       = reads;
  assign drop_count_o       = drops;
  assign read_busy_o        = read_queue.size() != 0 || rsp_valid_q;
  assign home_rsp_valid_o   = rsp_valid_q;
  assign home_rsp_o         = rsp_q;

  function automatic int unsigned roll_latency();
    return (grant_max_i > grant_min_i) ? $urandom_range(grant_max_i, grant_min_i) : grant_min_i;
  endfunction

  // Work still in the ALU, not counting a write-back seen in this cycle
  function automatic int unsigned busy_ops(int unsigned s);
    int unsigned count;
    count = in_flight_q[s];
    if (wb_valid_i && wb_slot_i == slot_idx_t'(s) && count != 0) count--;
    if (issue_valid_i && issue_i.slot == slot_idx_t'(s)) count++;
    return count;
  endfunction

  // Lookup answer
  typedef enum logic [2:0] {
    ANSWER_NONE,
    ANSWER_HIT,
    ANSWER_SWITCH,
    ANSWER_FREE,
    ANSWER_EVICT,
    ANSWER_BUSY,
    ANSWER_READ,
    ANSWER_DROP
  } answer_e;

  answer_e   answer;
  slot_idx_t answer_slot;

  always_comb begin
    logic hit;
    logic free;
    logic evict;
    slot_idx_t hit_slot;
    slot_idx_t free_slot;
    slot_idx_t evict_slot;
    hit        = 1'b0;
    free       = 1'b0;
    evict      = 1'b0;
    hit_slot   = '0;
    free_slot  = '0;
    evict_slot = '0;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      if (state_q[s] != SLOT_FREE && line_q[s] == lookup_line_i && !hit) begin
        hit      = 1'b1;
        hit_slot = slot_idx_t'(s);
      end
      if (state_q[s] == SLOT_FREE && !free) begin
        free      = 1'b1;
        free_slot = slot_idx_t'(s);
      end
      if (state_q[s] == SLOT_OWNED && !slot_held_i[s] && busy_ops(
              s
          ) == 0 && !block_q[s] && !switch_q[s] && !evict) begin
        evict      = 1'b1;
        evict_slot = slot_idx_t'(s);
      end
    end

    answer      = ANSWER_NONE;
    answer_slot = '0;
    if (lookup_valid_i && lookup_arm_i) begin
      // An arm uses a slot only for its own word. It gives up a slot of its line
      // that holds another word, and reads a line that is not held.
      if (nack_roll_q) begin
        answer = ANSWER_BUSY;
      end else if (hit) begin
        answer_slot = hit_slot;
        if (switch_q[hit_slot] || block_q[hit_slot]) begin
          answer = ANSWER_BUSY;
        end else if (word_q[hit_slot] == lookup_word_i) begin
          answer = ANSWER_HIT;
        end else if (state_q[hit_slot] == SLOT_OWNED) begin
          answer = ANSWER_DROP;
        end else begin
          answer = ANSWER_BUSY;
        end
      end else begin
        answer = ANSWER_READ;
      end
    end else if (lookup_valid_i) begin
      if (nack_roll_q) begin
        answer = ANSWER_BUSY;
      end else if (hit) begin
        answer_slot = hit_slot;
        if (switch_q[hit_slot] && switch_word_q[hit_slot] != lookup_word_i) begin
          answer = ANSWER_BUSY;
        end else if (switch_q[hit_slot] || word_q[hit_slot] == lookup_word_i) begin
          answer = ANSWER_HIT;
        end else if (block_q[hit_slot] || state_q[hit_slot] != SLOT_OWNED) begin
          answer = ANSWER_BUSY;
        end else begin
          answer = ANSWER_SWITCH;
        end
      end else if (free) begin
        answer      = ANSWER_FREE;
        answer_slot = free_slot;
      end else if (evict) begin
        answer      = ANSWER_EVICT;
        answer_slot = evict_slot;
      end else begin
        answer = ANSWER_BUSY;
      end
    end
  end

  assign lookup_ack_o  = answer inside {ANSWER_HIT, ANSWER_SWITCH, ANSWER_FREE, ANSWER_EVICT};
  assign lookup_read_o = answer == ANSWER_READ;
  assign lookup_slot_o = answer_slot;
  assign slot_ready_o  = ready_q;
  assign slot_clear_o  = clear_q;

  always_comb begin
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      slot_word_o[s] = word_q[s];
    end
  end

  task automatic fail(input string message);
    $display("ERROR own model cycle %0d: %s", cycle_q, message);
    errors++;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        state_q[s]       <= SLOT_FREE;
        line_q[s]        <= '0;
        word_q[s]        <= '0;
        timer_q[s]       <= 0;
        in_flight_q[s]   <= 0;
        ops_q[s]         <= 0;
        block_q[s]       <= 1'b0;
        switch_q[s]      <= 1'b0;
        switch_word_q[s] <= '0;
        switch_wait_q[s] <= 0;
        granted_at_q[s]  <= 0;
        prev_state_q[s]  <= SLOT_FREE;
        prev_line_q[s]   <= '0;
        prev_word_q[s]   <= '0;
      end
      ready_q      <= '0;
      clear_q      <= '0;
      prev_ready_q <= '0;
      read_queue.delete();
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      nack_roll_q  <= 1'b0;
      cycle_q      <= 0;
    end else begin
      slot_state_e                     state_n      [NumOwnedLines];
      line_t                           line_n       [NumOwnedLines];
      word_idx_t                       word_n       [NumOwnedLines];
      int unsigned                     timer_n      [NumOwnedLines];
      int unsigned                     in_flight_n  [NumOwnedLines];
      int unsigned                     ops_n        [NumOwnedLines];
      logic                            block_n      [NumOwnedLines];
      logic                            switch_n     [NumOwnedLines];
      word_idx_t                       switch_word_n[NumOwnedLines];
      int unsigned                     switch_wait_n[NumOwnedLines];
      longint                          granted_at_n [NumOwnedLines];
      logic        [NumOwnedLines-1:0] ready_n;
      logic        [NumOwnedLines-1:0] clear_n;

      state_n       = state_q;
      line_n        = line_q;
      word_n        = word_q;
      timer_n       = timer_q;
      in_flight_n   = in_flight_q;
      ops_n         = ops_q;
      block_n       = block_q;
      switch_n      = switch_q;
      switch_word_n = switch_word_q;
      switch_wait_n = switch_wait_q;
      granted_at_n  = granted_at_q;
      clear_n       = '0;

      // Issue and write-back
      if (issue_valid_i) begin
        int unsigned s;
        s = int'(issue_i.slot);
        if (prev_state_q[s] != SLOT_OWNED || !prev_ready_q[s] || prev_line_q[s] != issue_i.line ||
            prev_word_q[s] != issue_i.word) begin
          fail($sformatf(
               "issue of entry %0d on slot %0d line %h word %0d not ready or not owned",
               issue_i.entry,
               s,
               issue_i.line,
               issue_i.word
               ));
        end
        in_flight_n[s]++;
        ops_n[s]++;
      end
      if (wb_valid_i) begin
        if (in_flight_n[wb_slot_i] == 0) fail("write-back without operation in flight");
        else in_flight_n[wb_slot_i]--;
      end

      // Grants
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        if (state_q[s] == SLOT_ACQUIRING) begin
          if (timer_q[s] <= 1) begin
            state_n[s]      = SLOT_OWNED;
            ops_n[s]        = 0;
            granted_at_n[s] = cycle_q;
          end else begin
            timer_n[s] = timer_q[s] - 1;
          end
        end
      end

      // Lookup
      case (answer)
        ANSWER_FREE, ANSWER_EVICT: begin
          if (answer == ANSWER_EVICT) evicts++;
          state_n[answer_slot]  = SLOT_ACQUIRING;
          line_n[answer_slot]   = lookup_line_i;
          word_n[answer_slot]   = lookup_word_i;
          timer_n[answer_slot]  = roll_latency();
          ops_n[answer_slot]    = 0;
          block_n[answer_slot]  = 1'b0;
          switch_n[answer_slot] = 1'b0;
        end
        ANSWER_SWITCH: begin
          // The slot stays ready for its old word for a few cycles
          switch_n[answer_slot]      = 1'b1;
          switch_word_n[answer_slot] = lookup_word_i;
          switch_wait_n[answer_slot] = $urandom_range(3);
        end
        ANSWER_DROP: begin
          drops++;
          nacks++;
          block_n[answer_slot] = 1'b1;
        end
        ANSWER_READ: begin
          read_t read;
          int unsigned latency;
          latency = (read_max_i > read_min_i) ? $urandom_range(read_max_i, read_min_i) : read_min_i;
          read.entry = lookup_entry_i;
          read.data  = {$urandom, $urandom};
          read.due   = cycle_q + longint'(latency);
          read_queue.push_back(read);
          reads++;
        end
        ANSWER_BUSY: begin
          nacks++;
          if (!nack_roll_q) begin
            // Force the release of the least recently granted slot
            int victim;
            victim = -1;
            for (int s = 0; s < NumOwnedLines; s++) begin
              if (state_q[s] == SLOT_OWNED && !block_q[s] && !switch_q[s] &&
                  (victim < 0 || granted_at_q[s] < granted_at_q[victim])) begin
                victim = s;
              end
            end
            if (victim >= 0) block_n[victim] = 1'b1;
          end
        end
        default: ;
      endcase

      // Recalls from the test and at random
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        if (state_q[s] == SLOT_OWNED && !switch_q[s] &&
            ((recall_valid_i && line_q[s] == recall_line_i) ||
             $urandom_range(
                999
            ) < recall_permille_i)) begin
          block_n[s] = 1'b1;
        end
      end

      // Word switch and release once nothing is in the ALU
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        logic quiet;
        logic idle;
        idle  = busy_ops(s) == 0;
        quiet = idle && !ready_q[s];
        if (switch_q[s] && switch_wait_q[s] != 0) switch_wait_n[s] = switch_wait_q[s] - 1;
        if (state_q[s] == SLOT_OWNED && switch_q[s] && quiet && state_n[s] == SLOT_OWNED) begin
          switches++;
          state_n[s]  = SLOT_ACQUIRING;
          word_n[s]   = switch_word_q[s];
          timer_n[s]  = roll_latency();
          switch_n[s] = 1'b0;
          ops_n[s]    = 0;
        end else if (state_q[s] == SLOT_OWNED && block_q[s] && (ops_q[s] != 0 || !slot_held_i[s]) &&
                     quiet) begin
          clears++;
          state_n[s] = SLOT_FREE;
          block_n[s] = 1'b0;
          if (slot_held_i[s] || (lookup_ack_o && answer_slot == slot_idx_t'(s))) begin
            held_clears++;
            clear_n[s] = 1'b1;
          end
        end else if (release_on_wb_i && state_q[s] == SLOT_OWNED && wb_valid_i &&
                     wb_slot_i == slot_idx_t'(s) && idle && !block_q[s] && !switch_q[s] &&
                     !slot_held_i[s] && !(lookup_ack_o && answer_slot == slot_idx_t'(s))) begin
          // Released in the write-back cycle without holders, as a flush does
          releases++;
          state_n[s] = SLOT_FREE;
        end
      end

      // One operation after each grant, then a pending block stops the slot
      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        ready_n[s] = state_n[s] == SLOT_OWNED && !(switch_n[s] && switch_wait_n[s] == 0) &&
            !(block_n[s] && ops_n[s] != 0);
      end

      for (int unsigned s = 0; s < NumOwnedLines; s++) begin
        prev_state_q[s] <= state_q[s];
        prev_line_q[s]  <= line_q[s];
        prev_word_q[s]  <= word_q[s];
      end
      prev_ready_q  <= ready_q;

      state_q       <= state_n;
      line_q        <= line_n;
      word_q        <= word_n;
      timer_q       <= timer_n;
      in_flight_q   <= in_flight_n;
      ops_q         <= ops_n;
      block_q       <= block_n;
      switch_q      <= switch_n;
      switch_word_q <= switch_word_n;
      switch_wait_q <= switch_wait_n;
      granted_at_q  <= granted_at_n;
      ready_q       <= ready_n;
      clear_q       <= clear_n;
      nack_roll_q   <= $urandom_range(999) < nack_permille_i;
      cycle_q       <= cycle_q + 1;

      // READ_DATA in order of the READs, one per cycle, never stalled
      rsp_valid_q <= 1'b0;
      if (read_queue.size() != 0 && read_queue[0].due <= cycle_q) begin
        read_t read;
        read = read_queue.pop_front();
        rsp_valid_q <= 1'b1;
        rsp_q       <= '{kind: HRSP_READ_DATA, id: home_id_t'(read.entry), line: '0,
                         data: read.data};
      end
    end
  end

endmodule
