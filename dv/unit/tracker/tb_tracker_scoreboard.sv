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
    input logic                           lookup_ack_i,
    input slot_idx_t                      lookup_slot_i,
    input logic       [NumOwnedLines-1:0] slot_clear_i,
    input logic                           issue_valid_i,
    input alu_issue_t                     issue_i,
    input logic                           done_valid_i,
    input trk_idx_t                       done_entry_i,
    input logic                           rsp_credit_i,

    output int unsigned error_count_o,
    output int unsigned alloc_count_o,
    output int unsigned issue_count_o,
    output int unsigned release_count_o,
    output int unsigned pending_count_o,
    output int unsigned outstanding_o,
    output int unsigned peak_outstanding_o
);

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

  assign error_count_o      = errors;
  assign alloc_count_o      = allocs;
  assign issue_count_o      = issues;
  assign release_count_o    = released;
  assign pending_count_o    = pending.size();
  assign outstanding_o      = issues - credits;
  assign peak_outstanding_o = peak;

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
    for (int unsigned e = 0; e < NumTrackers; e++) entry_busy[e] = 1'b0;
    for (int unsigned s = 0; s < NumOwnedLines; s++) slot_issued_at[s] = -100;
    allocs   = 0;
    issues   = 0;
    dones    = 0;
    released = 0;
    credits  = 0;
    peak     = 0;
  endtask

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
    requests[seq] = req;
    issued[seq]   = 1'b0;
    pending.push_back('{seq: seq, line: req.line, word: req.word});
    allocs++;
  endtask

  task automatic on_lookup(input line_t line, input word_idx_t word, input logic ack,
                           input slot_idx_t slot, input logic [NumOwnedLines-1:0] clear);
    int first;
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
    // An answer that meets a clear of its own slot may be kept or dropped
    if (ack && !clear[slot]) granted_slot[line] = slot;
    reserved[pending[first].seq] = 1'b1;
    check_places("lookup");
  endtask

  task automatic on_issue(input alu_issue_t op);
    int unsigned seq;
    int first;
    trk_req_t req;
    seq = op.data[31:0];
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
        op.word != req.word || op.upper != req.upper || op.data != req.data ||
        op.compare != req.compare || op.arg != req.arg || op.source != req.source ||
        op.tag != req.tag) begin
      fail($sformatf("issue of request %0d carries a payload that differs from the request", seq));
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
      if (src_release_valid_i) on_release(src_release_source_i);
      if (|slot_clear_i) on_clear(slot_clear_i);
      if (issue_valid_i) on_issue(issue_i);
      if (alloc_valid_i && alloc_ready_i) on_alloc(alloc_req_i);
      if (lookup_valid_i)
        on_lookup(lookup_line_i, lookup_word_i, lookup_ack_i, lookup_slot_i, slot_clear_i);
      if (releases.size() != 0 && releases[0].deadline < cycle) begin
        fail($sformatf("no source release by cycle %0d for a freed entry", releases[0].deadline));
        void'(releases.pop_front());
      end
      if (rsp_credit_i) credits++;
      cycle++;
    end
  end

endmodule
