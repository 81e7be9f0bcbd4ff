// Behavioural tracker heads and two-stage ALU for the home agent testbench

module tb_own_driver
  import asu_pkg::*;
#(
    parameter int unsigned NumAgents = 12,
    parameter int unsigned MaxOps = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Lookup
    output logic      lookup_valid_o,
    output line_t     lookup_line_o,
    output word_idx_t lookup_word_o,
    output trk_idx_t  lookup_entry_o,
    output logic      lookup_arm_o,
    input  logic      lookup_ack_i,
    input  slot_idx_t lookup_slot_i,
    input  logic      lookup_read_i,

    // READ_DATA for arms that read through the home
    input logic      home_rsp_valid_i,
    input home_rsp_t home_rsp_i,

    // Slot state
    input  logic      [NumOwnedLines-1:0] slot_ready_i,
    input  word_idx_t [NumOwnedLines-1:0] slot_word_i,
    input  data_t     [NumOwnedLines-1:0] slot_data_i,
    input  logic      [NumOwnedLines-1:0] slot_clear_i,
    output logic      [NumOwnedLines-1:0] slot_held_o,

    // Issue and write-back
    output logic      issue_valid_o,
    output slot_idx_t issue_slot_o,
    output logic      wb_valid_o,
    output slot_idx_t wb_slot_o,
    output data_t     wb_data_o,

    // What each issue and write-back was meant for
    output line_t     op_line_o,
    output word_idx_t op_word_o,
    output logic      op_arm_o,
    output line_t     wb_line_o,
    output word_idx_t wb_word_o,

    // Jobs: one head with up to MaxOps increments on one line
    input logic                     job_valid_i,
    input line_t                    job_line_i,
    input word_idx_t   [MaxOps-1:0] job_words_i,
    input logic        [MaxOps-1:0] job_arms_i,
    input int unsigned              job_count_i,
    input logic                     lookup_enable_i,
    input int unsigned              hold_min_i,
    input int unsigned              hold_max_i,

    output logic        busy_o,
    output int unsigned queued_o,
    output int unsigned error_count_o,
    output int unsigned op_count_o,
    output int unsigned nack_count_o,
    output int unsigned clear_count_o,
    output int unsigned arm_slot_count_o,
    output int unsigned arm_read_count_o,
    output longint      last_op_cycle_o
);

  typedef struct packed {
    line_t                  line;
    word_idx_t [MaxOps-1:0] words;
    logic      [MaxOps-1:0] arms;
    int unsigned            count;
  } job_t;

  typedef struct {
    bit          active;
    job_t        job;
    int unsigned index;
    bit          has_slot;
    bit          reading;
    slot_idx_t   slot;
    bit          hold_armed;
    longint      hold_until;
    longint      next_issue;
    longint      retry_at;
  } agent_t;

  job_t                            jobs             [        $];
  agent_t                          agents           [NumAgents];

  logic                            lookup_valid_q;
  logic                            lookup_arm_q;
  int unsigned                     lookup_agent_q;
  line_t                           lookup_line_q;
  word_idx_t                       lookup_word_q;
  int unsigned                     lookup_pointer_q;

  logic                            issue_valid_q;
  logic                            issue_arm_q;
  slot_idx_t                       issue_slot_q;
  line_t                           issue_line_q;
  word_idx_t                       issue_word_q;

  // ALU stages
  logic                            stage_valid_q;
  logic                            stage_arm_q;
  slot_idx_t                       stage_slot_q;
  data_t                           stage_data_q;
  line_t                           stage_line_q;
  word_idx_t                       stage_word_q;
  logic                            out_valid_q;
  slot_idx_t                       out_slot_q;
  data_t                           out_data_q;
  line_t                           out_line_q;
  word_idx_t                       out_word_q;

  logic        [NumOwnedLines-1:0] held_q;
  logic                            busy_q;
  int unsigned                     queued_q;

  int unsigned                     errors = 0;
  int unsigned                     ops = 0;
  int unsigned                     nacks = 0;
  int unsigned                     clears = 0;
  int unsigned                     arm_slots = 0;
  int unsigned                     arm_reads = 0;
  longint                          last_op = 0;

  function automatic word_idx_t agent_word(int unsigned a);
    return agents[a].job.words[agents[a].index];
  endfunction

  function automatic logic agent_arm(int unsigned a);
    return agents[a].job.arms[agents[a].index];
  endfunction

  // The head moves on to its next operation, which keeps the slot only for the same word
  function automatic void advance(int unsigned a);
    agents[a].index++;
    if (agents[a].index == agents[a].job.count) begin
      agents[a].active   = 1'b0;
      agents[a].has_slot = 1'b0;
    end else if (agent_word(a) != agents[a].job.words[agents[a].index-1]) begin
      agents[a].has_slot   = 1'b0;
      agents[a].hold_armed = 1'b0;
    end
  endfunction

  function automatic int unsigned hold_time();
    return (hold_max_i > hold_min_i) ? $urandom_range(hold_max_i, hold_min_i) : hold_min_i;
  endfunction

  function automatic bit line_active(line_t line);
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (agents[a].active && agents[a].job.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(input string message);
    $display("ERROR driver cycle %0d: %s", cycle_i, message);
    errors++;
  endfunction

  // Slots held by heads that still have an operation to issue, as seen after an update
  function automatic logic [NumOwnedLines-1:0] held_slots();
    logic [NumOwnedLines-1:0] held;
    held = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (agents[a].active && agents[a].has_slot) held[agents[a].slot] = 1'b1;
    end
    return held;
  endfunction

  function automatic logic any_work();
    logic work;
    work = jobs.size() != 0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (agents[a].active) work = 1'b1;
    end
    return work;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs.delete();
      for (int unsigned a = 0; a < NumAgents; a++) begin
        agents[a] = '{default: '0};
      end
      lookup_valid_q   <= 1'b0;
      lookup_arm_q     <= 1'b0;
      lookup_agent_q   <= 0;
      lookup_line_q    <= '0;
      lookup_word_q    <= '0;
      lookup_pointer_q <= 0;
      issue_valid_q    <= 1'b0;
      issue_arm_q      <= 1'b0;
      issue_slot_q     <= '0;
      issue_line_q     <= '0;
      issue_word_q     <= '0;
      stage_valid_q    <= 1'b0;
      stage_arm_q      <= 1'b0;
      stage_slot_q     <= '0;
      stage_data_q     <= '0;
      stage_line_q     <= '0;
      stage_word_q     <= '0;
      out_valid_q      <= 1'b0;
      out_slot_q       <= '0;
      out_data_q       <= '0;
      out_line_q       <= '0;
      out_word_q       <= '0;
      held_q           <= '0;
      busy_q           <= 1'b0;
      queued_q         <= 0;
    end else begin
      int unsigned candidates[$];
      int unsigned pick;
      data_t       operand;

      // ALU: the operand comes from the slot or from a result still in the pipeline
      stage_valid_q <= issue_valid_q;
      if (issue_valid_q) begin
        if (stage_valid_q && stage_slot_q == issue_slot_q) begin
          operand = stage_data_q;
        end else if (out_valid_q && out_slot_q == issue_slot_q) begin
          operand = out_data_q;
        end else begin
          operand = slot_data_i[issue_slot_q];
        end
        stage_slot_q <= issue_slot_q;
        stage_arm_q  <= issue_arm_q;
        stage_data_q <= issue_arm_q ? operand : operand + 1;
        stage_line_q <= issue_line_q;
        stage_word_q <= issue_word_q;
      end
      out_valid_q <= stage_valid_q;
      out_slot_q  <= stage_slot_q;
      out_data_q  <= stage_data_q;
      out_line_q  <= stage_line_q;
      out_word_q  <= stage_word_q;

      // Slot clears apply to the heads that held the slot in this cycle
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (agents[a].active && agents[a].has_slot && slot_clear_i[agents[a].slot]) begin
          if (slot_ready_i[agents[a].slot])
            fail($sformatf("slot %0d cleared while ready", agents[a].slot));
          agents[a].has_slot   = 1'b0;
          agents[a].hold_armed = 1'b0;
          clears++;
        end
      end

      // Issue select, one per cycle. A head may issue two cycles after its predecessor.
      candidates.delete();
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (agents[a].active && agents[a].has_slot && !agents[a].reading &&
            slot_ready_i[agents[a].slot] &&
            slot_word_i[agents[a].slot] == agent_word(
                a
            ) && cycle_i >= agents[a].next_issue) begin
          if (!agents[a].hold_armed) begin
            agents[a].hold_armed = 1'b1;
            agents[a].hold_until = cycle_i + longint'(hold_time());
          end
          if (cycle_i >= agents[a].hold_until) candidates.push_back(a);
        end
      end
      issue_valid_q <= 1'b0;
      if (candidates.size() != 0) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        issue_valid_q <= 1'b1;
        issue_arm_q   <= agent_arm(pick);
        issue_slot_q  <= agents[pick].slot;
        issue_line_q  <= agents[pick].job.line;
        issue_word_q  <= agent_word(pick);
        ops++;
        if (agent_arm(pick)) arm_slots++;
        last_op = cycle_i;
        agents[pick].next_issue = cycle_i + 2;
        advance(pick);
      end

      // READ_DATA ends an arm that read through the home
      if (home_rsp_valid_i && home_rsp_i.kind == HRSP_READ_DATA) begin
        int unsigned a;
        a = int'(home_rsp_i.id);
        if (a >= NumAgents || !agents[a].active || !agents[a].reading) begin
          fail($sformatf("READ_DATA for head %0d, which is not reading", a));
        end else begin
          agents[a].reading = 1'b0;
          arm_reads++;
          last_op = cycle_i;
          advance(a);
        end
      end

      // Lookup answer, usable from the next cycle on
      if (lookup_valid_q) begin
        if (lookup_read_i) begin
          if (!lookup_arm_q || lookup_ack_i) fail("READ answer to a lookup that is not an arm's");
          agents[lookup_agent_q].reading = 1'b1;
        end else if (lookup_ack_i) begin
          if (slot_clear_i[lookup_slot_i]) begin
            fail($sformatf("lookup answered with slot %0d while it is cleared", lookup_slot_i));
          end else begin
            agents[lookup_agent_q].has_slot   = 1'b1;
            agents[lookup_agent_q].slot       = lookup_slot_i;
            agents[lookup_agent_q].hold_armed = 1'b0;
          end
        end else begin
          nacks++;
          agents[lookup_agent_q].retry_at = cycle_i + longint'($urandom_range(3, 1));
        end
      end

      // New jobs and their assignment to free heads, one head per line
      if (job_valid_i) begin
        job_t job;
        job.line  = job_line_i;
        job.words = job_words_i;
        job.arms  = job_arms_i;
        job.count = (job_count_i == 0) ? 1 : ((job_count_i > MaxOps) ? MaxOps : job_count_i);
        jobs.push_back(job);
      end
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (!agents[a].active) begin
          for (int j = 0; j < jobs.size(); j++) begin
            if (!line_active(jobs[j].line)) begin
              agents[a]          = '{default: '0};
              agents[a].active   = 1'b1;
              agents[a].job      = jobs[j];
              agents[a].retry_at = cycle_i + 1;
              jobs.delete(j);
              break;
            end
          end
        end
      end

      // Lookup select, round robin over heads without a usable slot. The head whose answer
      // arrives in this cycle waits a cycle, as in the tracker.
      lookup_valid_q <= 1'b0;
      if (lookup_enable_i) begin
        for (int unsigned step = 1; step <= NumAgents; step++) begin
          int unsigned a;
          a = (lookup_pointer_q + step) % NumAgents;
          if (agents[a].active && !agents[a].has_slot && !agents[a].reading &&
              cycle_i >= agents[a].retry_at &&
              !(lookup_valid_q && lookup_agent_q == a)) begin
            lookup_valid_q   <= 1'b1;
            lookup_arm_q     <= agent_arm(a);
            lookup_agent_q   <= a;
            lookup_line_q    <= agents[a].job.line;
            lookup_word_q    <= agent_word(a);
            lookup_pointer_q <= a;
            break;
          end
        end
      end

      held_q   <= held_slots();
      busy_q   <= any_work();
      queued_q <= jobs.size();
    end
  end

  assign slot_held_o     = held_q;
  assign busy_o          = busy_q;

  assign lookup_valid_o  = lookup_valid_q;
  assign lookup_line_o   = lookup_line_q;
  assign lookup_word_o   = lookup_word_q;
  assign lookup_entry_o  = trk_idx_t'(lookup_agent_q);
  assign lookup_arm_o    = lookup_arm_q;
  assign op_arm_o        = issue_arm_q;
  assign arm_slot_count_o = arm_slots;
  assign arm_read_count_o = arm_reads;
  assign issue_valid_o   = issue_valid_q;
  assign issue_slot_o    = issue_slot_q;
  assign op_line_o       = issue_line_q;
  assign op_word_o       = issue_word_q;
  assign wb_valid_o      = out_valid_q;
  assign wb_slot_o       = out_slot_q;
  assign wb_data_o       = out_data_q;
  assign wb_line_o       = out_line_q;
  assign wb_word_o       = out_word_q;
  assign queued_o        = queued_q;
  assign error_count_o   = errors;
  assign op_count_o      = ops;
  assign nack_count_o    = nacks;
  assign clear_count_o   = clears;
  assign last_op_cycle_o = last_op;

endmodule
