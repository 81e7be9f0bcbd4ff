// Tracker scoreboard, built from the rules of the far-atomic path

module tb_tracker_scoreboard
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           alloc_valid_i,
    input logic                           alloc_ready_i,
    input trk_req_t                       alloc_req_i,
    input logic                           src_release_valid_i,
    input source_t                        src_release_source_i,
    input logic                           lookup_valid_i,
    input line_t                          lookup_line_i,
    input word_idx_t                      lookup_word_i,
    input trk_idx_t                       lookup_entry_i,
    input logic                           lookup_arm_i,
    input logic                           lookup_ack_i,
    input slot_idx_t                      lookup_slot_i,
    input logic                           lookup_read_i,
    input logic                           home_rsp_valid_i,
    input home_rsp_t                      home_rsp_i,
    input logic                           mon_alloc_valid_i,
    input mon_alloc_t                     mon_alloc_i,
    input logic                           mon_alloc_ok_i,
    input mon_handle_t                    mon_alloc_handle_i,
    input logic                           resolve_valid_i,
    input mon_handle_t                    resolve_handle_i,
    input logic       [NumOwnedLines-1:0] slot_clear_i,
    input logic                           issue_valid_i,
    input alu_issue_t                     issue_i,
    input logic                           done_valid_i,
    input trk_idx_t                       done_entry_i,
    input logic                           rsp_credit_i,
    input logic                           arm_credit_i,
    input logic                           free_valid_i,
    input domain_t                        free_domain_i,

    output int unsigned error_count_o,
    output int unsigned alloc_count_o,
    output int unsigned issue_count_o,
    output int unsigned release_count_o,
    output int unsigned pending_count_o,
    output int unsigned outstanding_o,
    output int unsigned peak_outstanding_o,
    output int unsigned open_handles_o,
    output int unsigned refused_count_o,
    output int unsigned read_issue_count_o,
    output int unsigned slot_arm_count_o,
    output int unsigned inherited_arm_count_o
);

  typedef enum int {
    MON_NONE,
    MON_ALLOCATED,
    MON_REFUSED
  } mon_state_e;

  typedef struct {
    int unsigned seq;
    line_t       line;
    word_idx_t   word;
  } pending_t;

  typedef struct {
    int unsigned seq;
    slot_idx_t   slot;
    word_idx_t   word;
    logic        cleared;
  } open_issue_t;

  typedef struct {
    source_t source;
    longint  deadline;
  } release_t;

  // Requests by sequence number, carried in data[31:0]
  trk_req_t    requests      [int unsigned];
  logic        issued        [int unsigned];
  logic        reserved      [int unsigned];
  pending_t    pending       [            $];

  // Per line: last issued operation that is not done, and whether the next
  // head must take its slot over without a lookup
  open_issue_t open_issue    [       line_t];
  slot_idx_t   inherit_slot  [       line_t];

  // Per line: slot that the head was given by its lookup
  slot_idx_t   granted_slot  [       line_t];

  int unsigned entry_seq     [  NumTrackers];
  logic        entry_busy    [  NumTrackers];
  longint      slot_issued_at[NumOwnedLines];
  release_t    releases      [            $];

  longint      cycle;
  int unsigned allocs;
  int unsigned issues;
  int unsigned dones;
  int unsigned released;
  int unsigned credits;
  int unsigned peak;

  int unsigned errors = 0;

  // Arms: monitor state, handle and READ value by sequence number
  mon_state_e  mon_state     [int unsigned];
  mon_handle_t mon_handle    [int unsigned];
  logic        reading       [int unsigned];
  data_t       read_value    [int unsigned];
  int unsigned read_entry_seq[NumTrackers];
  int unsigned open_handles  [mon_handle_t];
  int unsigned refused_count = 0;
  int unsigned read_issues = 0;
  int unsigned slot_arms = 0;
  int unsigned inherited_arms = 0;

  assign error_count_o      = errors;
  assign alloc_count_o      = allocs;
  assign issue_count_o      = issues;
  assign release_count_o    = released;
  assign pending_count_o    = pending.size();
  assign outstanding_o      = issues - credits;
  assign peak_outstanding_o = peak;
  assign open_handles_o     = open_handles.num();
  assign refused_count_o    = refused_count;
  assign read_issue_count_o = read_issues;
  assign slot_arm_count_o   = slot_arms;
  assign inherited_arm_count_o = inherited_arms;

  task automatic fail(input string message);
    $display("ERROR scoreboard cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int first_of_line(input line_t line);
    foreach (pending[i]) begin
      if (pending[i].line == line) return i;
    end
    return -1;
  endfunction

  // Response places taken: reserved heads plus responses not yet credited back
  task automatic check_places(input string where);
    int unsigned taken;
    taken = reserved.num() + (issues - credits);
    if (taken > peak) peak = taken;
    if (taken > AluRspDepth) begin
      fail($sformatf("%s: %0d response places taken, only %0d exist", where, taken, AluRspDepth));
    end
  endtask

  task automatic clear_state();
    requests.delete();
    issued.delete();
    reserved.delete();
    pending.delete();
    open_issue.delete();
    inherit_slot.delete();
    granted_slot.delete();
    releases.delete();
    mon_state.delete();
    mon_handle.delete();
    reading.delete();
    read_value.delete();
    open_handles.delete();
    for (int unsigned e = 0; e < NumTrackers; e++) entry_busy[e] = 1'b0;
    for (int unsigned s = 0; s < NumOwnedLines; s++) slot_issued_at[s] = -100;
    allocs   = 0;
    issues   = 0;
    dones    = 0;
    released = 0;
    credits  = 0;
    peak     = 0;
  endtask

  // The entry retires in the cycle of its done and gives its request's
  // domain back
  task automatic on_done(input trk_idx_t entry);
    int unsigned seq;
    trk_req_t req;
    if (!entry_busy[entry]) begin
      fail($sformatf("done for entry %0d that has nothing issued", entry));
      return;
    end
    entry_busy[entry] = 1'b0;
    seq = entry_seq[entry];
    req = requests[seq];
    if (!free_valid_i || free_domain_i != req.domain) begin
      fail($sformatf("request %0d of domain %0d retired with free %0d of domain %0d", seq,
                     req.domain, free_valid_i, free_domain_i));
    end
    releases.push_back('{source: req.source, deadline: cycle + 1});
    if (open_issue.exists(req.line) && open_issue[req.line].seq == seq) begin
      open_issue.delete(req.line);
    end
    dones++;
  endtask

  task automatic on_release(input source_t source);
    release_t expected;
    if (releases.size() == 0) begin
      fail($sformatf("source release %0d without a freed entry", source));
      return;
    end
    expected = releases.pop_front();
    if (expected.source != source) begin
      fail($sformatf("source release %0d, expected %0d", source, expected.source));
    end
    released++;
  endtask

  task automatic on_clear(input logic [NumOwnedLines-1:0] clear);
    foreach (open_issue[line]) begin
      if (clear[open_issue[line].slot]) open_issue[line].cleared = 1'b1;
    end
    foreach (inherit_slot[line]) begin
      if (clear[inherit_slot[line]]) inherit_slot.delete(line);
    end
    foreach (granted_slot[line]) begin
      if (clear[granted_slot[line]]) granted_slot.delete(line);
    end
  endtask

  task automatic on_alloc(input trk_req_t req);
    int unsigned seq;
    seq = req.data[31:0];
    if (requests.exists(seq)) begin
      fail($sformatf("request %0d allocated twice", seq));
      return;
    end
    // A request that arrives behind an issued, unfinished operation of its
    // line continues that chain and inherits the slot when the word matches
    if (first_of_line(
            req.line
        ) < 0 && open_issue.exists(
            req.line
        ) && !open_issue[req.line].cleared && open_issue[req.line].word == req.word) begin
      inherit_slot[req.line] = open_issue[req.line].slot;
    end
    requests[seq]  = req;
    issued[seq]    = 1'b0;
    mon_state[seq] = MON_NONE;
    reading[seq]   = 1'b0;
    pending.push_back('{seq: seq, line: req.line, word: req.word});
    allocs++;
  endtask

  task automatic on_lookup(input line_t line, input word_idx_t word, input trk_idx_t entry,
                           input logic arm, input logic ack, input slot_idx_t slot,
                           input logic read, input logic [NumOwnedLines-1:0] clear);
    int first;
    int unsigned seq;
    first = first_of_line(line);
    if (first < 0) begin
      fail($sformatf("lookup for line %h with no waiting request", line));
      return;
    end
    if (pending[first].word != word) begin
      fail($sformatf(
           "lookup for line %h word %0d, head wants word %0d", line, word, pending[first].word));
    end
    if (inherit_slot.exists(line)) begin
      fail($sformatf("lookup for line %h between two operations of its chain", line));
    end
    if (granted_slot.exists(line)) begin
      fail($sformatf("lookup for line %h whose head holds slot %0d", line, granted_slot[line]));
    end
    seq = pending[first].seq;
    if (arm != (requests[seq].kind == KIND_ARM)) begin
      fail($sformatf("lookup of request %0d with arm flag %0b", seq, arm));
    end
    if (requests[seq].kind == KIND_ARM) begin
      if (mon_state[seq] != MON_ALLOCATED) begin
        fail($sformatf("arm %0d looked its line up without a pending monitor", seq));
      end
      if (reading[seq] || read_value.exists(seq)) begin
        fail($sformatf("arm %0d looked its line up again after its READ", seq));
      end
    end else if (read) begin
      fail($sformatf("READ answered for atomic request %0d", seq));
    end
    if (read) begin
      reading[seq] = 1'b1;
      read_entry_seq[entry] = seq;
    end
    // An answer that meets a clear of its own slot may be kept or dropped
    if (ack && !clear[slot]) granted_slot[line] = slot;
    reserved[seq] = 1'b1;
    check_places("lookup");
  endtask

  // Monitor allocation of the head of a line, before anything else of the arm
  task automatic on_mon_alloc(input mon_alloc_t alloc, input logic ok, input mon_handle_t handle);
    int first;
    int unsigned seq;
    trk_req_t req;
    first = first_of_line(alloc.line);
    if (first < 0) begin
      fail($sformatf("monitor allocation for line %h with no waiting request", alloc.line));
      return;
    end
    seq = pending[first].seq;
    req = requests[seq];
    if (req.kind != KIND_ARM) begin
      fail($sformatf("monitor allocation for atomic request %0d", seq));
      return;
    end
    if (mon_state[seq] != MON_NONE) begin
      fail($sformatf("second monitor allocation for arm %0d", seq));
    end
    if (alloc.source != req.source || alloc.tag != req.tag || alloc.timeout != req.arg ||
        alloc.domain != req.domain) begin
      fail($sformatf("monitor allocation of arm %0d carries another source, tag, timeout or domain",
                     seq));
    end
    if (ok) begin
      mon_state[seq]  = MON_ALLOCATED;
      mon_handle[seq] = handle;
      if (open_handles.exists(handle)) fail($sformatf("handle %p handed out twice", handle));
      open_handles[handle] = seq;
    end else begin
      mon_state[seq] = MON_REFUSED;
      refused_count++;
    end
    reserved[seq] = 1'b1;
    check_places("monitor allocation");
  endtask

  task automatic on_read_data(input home_rsp_t rsp);
    int unsigned seq;
    if (rsp.kind != HRSP_READ_DATA) return;
    seq = read_entry_seq[trk_idx_t'(rsp.id)];
    if (!reading.exists(seq) || !reading[seq]) begin
      fail($sformatf("READ_DATA for entry %0d, which sent no READ", rsp.id));
      return;
    end
    reading[seq]    = 1'b0;
    read_value[seq] = rsp.data;
  endtask

  task automatic on_resolve(input mon_handle_t handle);
    if (!open_handles.exists(handle)) begin
      fail($sformatf("monitor %p resolved without an allocation", handle));
      return;
    end
    open_handles.delete(handle);
  endtask

  task automatic on_issue(input alu_issue_t op);
    int unsigned seq;
    int first;
    trk_req_t req;
    seq = (op.kind == KIND_ARM) ? op.compare[31:0] : op.data[31:0];
    if (!requests.exists(seq)) begin
      fail($sformatf("issue of unknown request %0d", seq));
      return;
    end
    if (issued[seq]) begin
      fail($sformatf("request %0d issued twice", seq));
      return;
    end
    req = requests[seq];
    if (op.kind != req.kind || op.op != req.op || op.size != req.size || op.line != req.line ||
        op.word != req.word || op.upper != req.upper || op.source != req.source ||
        op.tag != req.tag) begin
      fail($sformatf("issue of request %0d carries a payload that differs from the request", seq));
    end
    // A 32-bit operation uses only the low halves, and only CAS has a compare value
    if (req.kind == KIND_ATOMIC) begin
      logic data_ok;
      logic compare_ok;
      data_ok = (req.size == SIZE_32) ? op.data[31:0] == req.data[31:0] : op.data == req.data;
      compare_ok = req.op != ALU_CAS || ((req.size == SIZE_32) ?
          op.compare[31:0] == req.compare[31:0] : op.compare == req.compare);
      if (op.src != SRC_SLOT || !data_ok || !compare_ok) begin
        fail($sformatf("atomic %0d issued with source %s or other operands", seq, op.src.name()));
      end
    end else begin
      // An arm compares against its expected value with the value of its slot or READ
      if (op.compare != req.data) begin
        fail($sformatf("arm %0d issued with another expected value", seq));
      end
      case (mon_state[seq])
        MON_REFUSED: begin
          if (op.src != SRC_RETRY) begin
            fail($sformatf("refused arm %0d issued as %s", seq, op.src.name()));
          end
        end
        MON_ALLOCATED: begin
          if (op.handle != mon_handle[seq]) begin
            fail($sformatf("arm %0d issued with another handle", seq));
          end
          if (reading[seq]) fail($sformatf("arm %0d issued before its READ_DATA", seq));
          if (read_value.exists(seq)) begin
            if (op.src != SRC_READ || op.data != read_value[seq]) begin
              fail($sformatf("arm %0d issued without the value its READ returned", seq));
            end
            read_issues++;
          end else begin
            if (op.src != SRC_SLOT) fail($sformatf("arm %0d issued as %s", seq, op.src.name()));
            slot_arms++;
            if (inherit_slot.exists(req.line)) inherited_arms++;
          end
        end
        default: fail($sformatf("arm %0d issued before its monitor was allocated", seq));
      endcase
    end

    // Arrival order per line
    first = first_of_line(req.line);
    if (first < 0 || pending[first].seq != seq) begin
      fail($sformatf(
           "request %0d on line %h issued ahead of request %0d",
           seq,
           req.line,
           first < 0 ? 0 : pending[first].seq
           ));
    end
    foreach (pending[i]) begin
      if (pending[i].seq == seq) begin
        pending.delete(i);
        break;
      end
    end

    // Issues without a slot leave nothing for the next head to take over
    if (op.src != SRC_SLOT) begin
      // A refused arm may drop a slot it took over, an arm that read never had one
      if (op.src == SRC_READ && inherit_slot.exists(req.line)) begin
        fail($sformatf("arm %0d read its word while its chain holds a slot", seq));
      end
      inherit_slot.delete(req.line);
      granted_slot.delete(req.line);
      if (entry_busy[op.entry]) begin
        fail($sformatf("entry %0d issued again before it was done", op.entry));
      end
      entry_busy[op.entry] = 1'b1;
      entry_seq[op.entry] = seq;
      issued[seq] = 1'b1;
      if (reserved.exists(seq)) reserved.delete(seq);
      issues++;
      check_places("issue");
      if (open_issue.exists(req.line)) open_issue.delete(req.line);
      return;
    end

    // Two cycles between operations on one slot
    if (cycle - slot_issued_at[op.slot] < 2) begin
      fail($sformatf(
           "slot %0d issued in cycles %0d and %0d", op.slot, slot_issued_at[op.slot], cycle));
    end
    slot_issued_at[op.slot] = cycle;

    if (inherit_slot.exists(req.line) && inherit_slot[req.line] != op.slot) begin
      fail($sformatf(
           "request %0d issued on slot %0d, its chain holds slot %0d",
           seq,
           op.slot,
           inherit_slot[req.line]
           ));
    end
    inherit_slot.delete(req.line);
    granted_slot.delete(req.line);

    if (entry_busy[op.entry]) begin
      fail($sformatf("entry %0d issued again before it was done", op.entry));
    end
    entry_busy[op.entry] = 1'b1;
    entry_seq[op.entry] = seq;

    issued[seq] = 1'b1;
    if (reserved.exists(seq)) reserved.delete(seq);
    issues++;
    check_places("issue");

    open_issue[req.line] = '{seq: seq, slot: op.slot, word: op.word, cleared: 1'b0};
    first = first_of_line(req.line);
    if (first >= 0 && pending[first].word == op.word) begin
      inherit_slot[req.line] = op.slot;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle = 0;
    end else begin
      if (done_valid_i) on_done(done_entry_i);
      else if (free_valid_i) fail("entry freed without a done");
      if (src_release_valid_i) on_release(src_release_source_i);
      if (|slot_clear_i) on_clear(slot_clear_i);
      if (issue_valid_i) on_issue(issue_i);
      if (alloc_valid_i && alloc_ready_i) on_alloc(alloc_req_i);
      if (lookup_valid_i)
        on_lookup(lookup_line_i, lookup_word_i, lookup_entry_i, lookup_arm_i, lookup_ack_i,
                  lookup_slot_i, lookup_read_i, slot_clear_i);
      if (mon_alloc_valid_i) on_mon_alloc(mon_alloc_i, mon_alloc_ok_i, mon_alloc_handle_i);
      if (home_rsp_valid_i) on_read_data(home_rsp_i);
      if (resolve_valid_i) on_resolve(resolve_handle_i);
      if (arm_credit_i) credits++;
      if (releases.size() != 0 && releases[0].deadline < cycle) begin
        fail($sformatf("no source release by cycle %0d for a freed entry", releases[0].deadline));
        void'(releases.pop_front());
      end
      if (rsp_credit_i) credits++;
      cycle++;
    end
  end

endmodule
