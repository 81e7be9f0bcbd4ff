// Unit testbench of asu_alu

module tb_alu;
  import asu_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned Latency = 2;
  localparam int unsigned NumOps = 11;

  typedef struct {
    int unsigned due;
    trk_idx_t    entry;
    slot_idx_t   slot;
    data_t       new_word;
    data_t       rsp_data;
    source_t     source;
    tag_t        tag;
    logic        notice;
    line_t       line;
    alu_src_e    src;
    logic        resolve;
    logic        equal;
    mon_handle_t handle;
    logic        armed;
  } expect_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic                           issue_valid;
  alu_issue_t                     issue;
  data_t      [NumOwnedLines-1:0] slot_data;
  logic                           wb_valid;
  slot_idx_t                      wb_slot;
  data_t                          wb_data;
  logic                           done_valid;
  trk_idx_t                       done_entry;
  logic                           rsp_valid;
  core_rsp_t                      rsp;
  logic                           notice_valid;
  line_t                          notice_line;
  logic                           idle;
  logic                           resolve_valid;
  mon_handle_t                    resolve_handle;
  logic                           resolve_equal;
  logic                           resolve_hit = 1'b0;
  logic                           arm_release_valid;
  source_t                        arm_release_source;
  logic                           arm_credit;

  asu_alu dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .issue_valid_i (issue_valid),
      .issue_i       (issue),
      .slot_data_i   (slot_data),
      .wb_valid_o    (wb_valid),
      .wb_slot_o     (wb_slot),
      .wb_data_o     (wb_data),
      .done_valid_o  (done_valid),
      .done_entry_o  (done_entry),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .notice_valid_o(notice_valid),
      .notice_line_o (notice_line),
      .mon_resolve_valid_o(resolve_valid),
      .mon_resolve_handle_o(resolve_handle),
      .mon_resolve_equal_o(resolve_equal),
      .mon_resolve_hit_i(resolve_hit),
      .arm_release_valid_o(arm_release_valid),
      .arm_release_source_o(arm_release_source),
      .arm_credit_o  (arm_credit),
      .idle_o        (idle)
  );

  // Slot registers, written as the home agent writes them
  logic      grant_valid;
  slot_idx_t grant_slot;
  data_t     grant_data;

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      slot_data[wb_slot] <= wb_data;
    end
    if (grant_valid) begin
      slot_data[grant_slot] <= grant_data;
    end
  end

  // Random numbers, xorshift64
  logic [63:0] prng_state;

  function automatic logic [63:0] rand64();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 7);
    prng_state = prng_state ^ (prng_state << 17);
    return prng_state;
  endfunction

  function automatic logic [31:0] rand32();
    return 32'(rand64() >> 32);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  localparam int unsigned NumCorners = 13;
  localparam data_t Corners[NumCorners] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_0002,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'hffff_ffff_ffff_ffff,
      64'h8000_0000_7fff_ffff,
      64'h0000_0001_8000_0000,
      64'hffff_ffff_0000_0000
  };

  // Operand values, often close to the word they meet
  function automatic data_t pick_value(data_t near);
    data_t value;
    case (rand_below(
        6
    ))
      0: value = rand64();
      1: value = Corners[rand_below(NumCorners)];
      2: value = 64'(rand_below(16)) - 64'd8;
      3: value = {near[63:32], rand32()};
      4: value = {rand32(), near[31:0]};
      default: value = near + 64'(rand_below(5)) - 64'd2;
    endcase
    return value;
  endfunction

  // Reference, from the RISC-V A and Zacas definitions
  function automatic void reference(input alu_op_e op, input size_e size, input logic upper,
                                    input data_t word, input data_t data, input data_t compare,
                                    output data_t new_word, output data_t rsp_data);
    logic  [31:0] old32;
    logic  [31:0] src32;
    logic  [31:0] res32;
    data_t        res64;

    if (size == SIZE_64) begin
      case (op)
        ALU_SWAP: res64 = data;
        ALU_ADD:  res64 = word + data;
        ALU_XOR:  res64 = word ^ data;
        ALU_AND:  res64 = word & data;
        ALU_OR:   res64 = word | data;
        ALU_MIN:  res64 = ($signed(word) < $signed(data)) ? word : data;
        ALU_MAX:  res64 = ($signed(word) > $signed(data)) ? word : data;
        ALU_MINU: res64 = (word < data) ? word : data;
        ALU_MAXU: res64 = (word > data) ? word : data;
        ALU_CAS:  res64 = (word == compare) ? data : word;
        default:  res64 = word;
      endcase
      new_word = res64;
      rsp_data = word;
    end else begin
      old32 = upper ? word[63:32] : word[31:0];
      src32 = data[31:0];
      case (op)
        ALU_SWAP: res32 = src32;
        ALU_ADD:  res32 = old32 + src32;
        ALU_XOR:  res32 = old32 ^ src32;
        ALU_AND:  res32 = old32 & src32;
        ALU_OR:   res32 = old32 | src32;
        ALU_MIN:  res32 = ($signed(old32) < $signed(src32)) ? old32 : src32;
        ALU_MAX:  res32 = ($signed(old32) > $signed(src32)) ? old32 : src32;
        ALU_MINU: res32 = (old32 < src32) ? old32 : src32;
        ALU_MAXU: res32 = (old32 > src32) ? old32 : src32;
        ALU_CAS:  res32 = (old32 == compare[31:0]) ? src32 : old32;
        default:  res32 = old32;
      endcase
      new_word = upper ? {res32, word[31:0]} : {word[63:32], res32};
      rsp_data = {{32{old32[31]}}, old32};
    end
  endfunction

  // Test state
  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned issued;
  int unsigned target_ops;
  expect_t     expected           [            $];
  data_t       model_word         [NumOwnedLines];
  line_t       model_line         [NumOwnedLines];
  int          last_issue         [NumOwnedLines];
  int          last_grant         [NumOwnedLines];
  int          prev_issue_cycle;
  int unsigned directed_index;
  int unsigned directed_case;
  int unsigned directed_count;
  logic        directed_pending;
  slot_idx_t   directed_slot;
  int unsigned resets_left;
  int unsigned reset_countdown;

  // Coverage tallies
  int unsigned count_forward;
  int unsigned count_gap_three;
  int unsigned count_back_to_back;
  int unsigned count_cas_hit;
  int unsigned count_cas_miss;
  int unsigned count_op           [           16] [2];
  int unsigned count_arm_src      [            3];
  int unsigned count_armed;
  int unsigned count_arm_hit;
  int unsigned count_arm_differ;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      finish_test();
    end
  endtask

  task automatic finish_test();
    $display("forwarded %0d, gap three %0d, back to back %0d, CAS hit %0d miss %0d, ops %0d",
             count_forward, count_gap_three, count_back_to_back, count_cas_hit, count_cas_miss,
             issued);
    $display("arms: %0d on a slot, %0d read, %0d retry, %0d armed, %0d hit, %0d differ",
             count_arm_src[0], count_arm_src[1], count_arm_src[2], count_armed, count_arm_hit,
             count_arm_differ);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // Output checks
  task automatic check_outputs();
    expect_t item;

    if (idle !== (expected.size() == 0)) begin
      fail($sformatf("idle_o %b with %0d operations in flight", idle, expected.size()));
    end

    if (expected.size() != 0 && expected[0].due == cycle) begin
      item = expected.pop_front();
      if (wb_valid !== (item.src == SRC_SLOT) || !done_valid || rsp_valid !== !item.armed ||
          arm_release_valid !== item.armed || arm_credit !== item.armed) begin
        fail($sformatf(
             "valids: wb %b done %b rsp %b release %b credit %b for source %s armed %b",
             wb_valid,
             done_valid,
             rsp_valid,
             arm_release_valid,
             arm_credit,
             item.src.name(),
             item.armed
             ));
      end
      if (item.armed && arm_release_source !== item.source) begin
        fail($sformatf("arm released source %0d, expected %0d", arm_release_source, item.source));
      end
      if (item.src != SRC_SLOT) begin
        // no write-back to check
      end else if (wb_slot !== item.slot || wb_data !== item.new_word) begin
        fail($sformatf(
             "write-back slot %0d data %h, expected slot %0d data %h",
             wb_slot,
             wb_data,
             item.slot,
             item.new_word
             ));
      end
      if (done_entry !== item.entry) begin
        fail($sformatf("done entry %0d, expected %0d", done_entry, item.entry));
      end
      if (!item.armed && (rsp.data !== item.rsp_data ||
                          rsp.status !== (item.src == SRC_RETRY ? ST_RETRY : ST_OK) ||
                          rsp.source !== item.source || rsp.tag !== item.tag)) begin
        fail($sformatf(
             "response %h %s %0d %0d, expected %h OK %0d %0d",
             rsp.data,
             rsp.status.name(),
             rsp.source,
             rsp.tag,
             item.rsp_data,
             item.source,
             item.tag
             ));
      end
      if (notice_valid !== item.notice || (item.notice && notice_line !== item.line)) begin
        fail($sformatf(
             "notice %b line %h, expected %b line %h",
             notice_valid,
             notice_line,
             item.notice,
             item.line
             ));
      end
    end else if (wb_valid || done_valid || rsp_valid || notice_valid || arm_release_valid ||
                 arm_credit) begin
      fail($sformatf(
           "unexpected output: wb %b done %b rsp %b notice %b release %b credit %b",
           wb_valid,
           done_valid,
           rsp_valid,
           notice_valid,
           arm_release_valid,
           arm_credit
           ));
    end

    // Resolution of the arm in stage two, and the monitor's answer for the next edge
    resolve_hit = 1'b0;
    if (expected.size() != 0 && expected[0].due == cycle + 1 && expected[0].resolve) begin
      if (!resolve_valid || resolve_handle !== expected[0].handle ||
          resolve_equal !== expected[0].equal) begin
        fail($sformatf(
             "resolve %b handle %p equal %b, expected handle %p equal %b",
             resolve_valid,
             resolve_handle,
             resolve_equal,
             expected[0].handle,
             expected[0].equal
             ));
      end
      resolve_hit = chance(30);
      expected[0].armed = expected[0].equal && !resolve_hit;
      if (expected[0].armed) count_armed++;
      else if (expected[0].equal) count_arm_hit++;
      else count_arm_differ++;
    end else if (resolve_valid) begin
      fail("resolve without an arm in stage two");
    end
  endtask

  // Stimulus
  function automatic logic can_issue(slot_idx_t slot);
    return (int'(cycle) - last_issue[slot] >= 2) && (last_grant[slot] != int'(cycle));
  endfunction

  function automatic logic can_grant(slot_idx_t slot);
    return int'(cycle) - last_issue[slot] >= 3;
  endfunction

  task automatic drive_grant(slot_idx_t slot, data_t value);
    grant_valid      = 1'b1;
    grant_slot       = slot;
    grant_data       = value;
    model_word[slot] = value;
    model_line[slot] = line_t'(rand64());
    last_grant[slot] = int'(cycle);
  endtask

  // An arm that read through the home brings its word in data, and a refused
  // arm only passes through to its RETRY
  task automatic drive_issue(slot_idx_t slot, alu_op_e op, size_e size, logic upper, data_t data,
                             data_t compare, alu_src_e src = SRC_SLOT);
    expect_t item;
    data_t   new_word;
    data_t   rsp_data;
    data_t   word;
    logic    equal;

    issue.entry   = trk_idx_t'(rand64());
    issue.slot    = slot;
    issue.kind    = (op == ALU_CMP_READ) ? KIND_ARM : KIND_ATOMIC;
    issue.src     = src;
    issue.op      = op;
    issue.size    = size;
    issue.line    = model_line[slot];
    issue.word    = word_idx_t'(rand64());
    issue.upper   = upper;
    issue.data    = data;
    issue.compare = compare;
    issue.handle  = mon_handle_t'(rand64());
    issue.source  = source_t'(rand64());
    issue.tag     = tag_t'(rand64());
    issue_valid   = 1'b1;

    word = (src == SRC_SLOT) ? model_word[slot] : data;
    reference(op, size, upper, word, data, compare, new_word, rsp_data);
    equal = (size == SIZE_64) ? word == compare :
        (upper ? word[63:32] : word[31:0]) == compare[31:0];

    if (op == ALU_CMP_READ) count_arm_src[int'(src)]++;
    item.src     = src;
    item.resolve = (op == ALU_CMP_READ) && src != SRC_RETRY;
    item.equal   = equal;
    item.handle  = issue.handle;
    item.armed   = 1'b0;
    if (src != SRC_SLOT) begin
      item.due      = cycle + Latency;
      item.entry    = issue.entry;
      item.slot     = slot;
      item.new_word = new_word;
      item.rsp_data = (src == SRC_RETRY) ? '0 : rsp_data;
      item.source   = issue.source;
      item.tag      = issue.tag;
      item.notice   = 1'b0;
      item.line     = issue.line;
      expected.push_back(item);
      prev_issue_cycle = int'(cycle);
      issued++;
      return;
    end

    if (int'(cycle) - last_issue[slot] == 2) begin
      count_forward++;
    end else if (int'(cycle) - last_issue[slot] == 3) begin
      count_gap_three++;
    end
    if (prev_issue_cycle == int'(cycle) - 1) begin
      count_back_to_back++;
    end
    if (op == ALU_CAS) begin
      if (size == SIZE_64 ? (model_word[slot] == compare) :
          ((upper ? model_word[slot][63:32] : model_word[slot][31:0]) == compare[31:0])) begin
        count_cas_hit++;
      end else begin
        count_cas_miss++;
      end
    end
    count_op[int'(op)][int'(size)]++;

    item.due      = cycle + Latency;
    item.entry    = issue.entry;
    item.slot     = slot;
    item.new_word = new_word;
    item.rsp_data = rsp_data;
    item.source   = issue.source;
    item.tag      = issue.tag;
    item.notice   = (op != ALU_CMP_READ);
    item.line     = issue.line;
    expected.push_back(item);

    model_word[slot] = new_word;
    last_issue[slot] = int'(cycle);
    prev_issue_cycle = int'(cycle);
    issued++;
  endtask

  task automatic random_issue(slot_idx_t slot);
    alu_op_e op;
    size_e   size;
    logic    upper;
    data_t   near;
    data_t   data;
    data_t   compare;
    data_t   read_word;
    alu_src_e src;

    op    = alu_op_e'(rand_below(NumOps));
    size  = chance(50) ? SIZE_64 : SIZE_32;
    upper = chance(50);
    near  = model_word[slot];
    src   = SRC_SLOT;
    if (op == ALU_CMP_READ && chance(50)) begin
      src  = chance(70) ? SRC_READ : SRC_RETRY;
      near = rand64();
      if (chance(20)) near = Corners[rand_below(NumCorners)];
    end
    read_word = near;
    if (size == SIZE_32) begin
      near = upper ? {32'h0, near[63:32]} : {32'h0, near[31:0]};
      near = {{32{near[31]}}, near[31:0]};
    end
    data = pick_value(near);
    compare = chance(50) ? near : pick_value(near);

    // The upper half of a 32-bit operand is not used and carries junk
    if (size == SIZE_32) begin
      data[63:32]    = rand32();
      compare[63:32] = rand32();
    end

    if (src != SRC_SLOT) data = read_word;
    drive_issue(slot, op, size, upper, data, compare, src);
  endtask

  // Random traffic with slot grants between operations
  task automatic step_random(int unsigned issue_percent);
    slot_idx_t slot;

    slot = slot_idx_t'(rand_below(NumOwnedLines));
    if (chance(3) && can_grant(slot)) begin
      drive_grant(slot, pick_value(rand64()));
    end

    slot = slot_idx_t'(rand_below(NumOwnedLines));
    if (chance(issue_percent) && can_issue(slot)) begin
      random_issue(slot);
    end
  endtask

  // Same-slot pressure: mostly issue on the slot written two cycles ago
  task automatic step_forward();
    slot_idx_t slot;
    logic      found;

    found = 1'b0;
    if (chance(85)) begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (!found && int'(cycle) - last_issue[s] == 2) begin
          slot  = slot_idx_t'(s);
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      slot  = slot_idx_t'(rand_below(chance(80) ? 2 : NumOwnedLines));
      found = can_issue(slot) && chance(70);
    end
    if (found) begin
      random_issue(slot);
    end
  endtask

  // Every operation and size on every pair of corner values, one case per
  // cycle. Each case grants its slot with the old value a cycle before it
  // issues. CAS runs four compare values: the operand, the old value, and the
  // old value off by one bit in the high or the low half (for a 32-bit CAS the
  // high-half case is a hit with junk in compare[63:32]).
  localparam int unsigned NumModes = 3;
  localparam int unsigned NumCompares = 4;
  localparam int unsigned NumDirected = NumOps * NumModes * NumCorners * NumCorners * NumCompares;

  function automatic alu_op_e directed_op(int unsigned index);
    return alu_op_e'(index / (NumCompares * NumCorners * NumCorners * NumModes));
  endfunction

  function automatic int unsigned directed_mode(int unsigned index);
    return (index / (NumCompares * NumCorners * NumCorners)) % NumModes;
  endfunction

  task automatic step_directed();
    int unsigned        index;
    int unsigned        mode;
    int unsigned        compare_kind;
    data_t              old_word;
    logic        [31:0] old32;
    data_t              data;
    data_t              compare;
    slot_idx_t          slot;

    if (directed_pending) begin
      index        = directed_case;
      mode         = directed_mode(index);
      compare_kind = index % NumCompares;
      old_word     = model_word[directed_slot];
      old32        = (mode == 2) ? old_word[63:32] : old_word[31:0];
      data         = Corners[(index/NumCompares)%NumCorners];
      case (compare_kind)
        0: compare = data;
        1: compare = (mode == 0) ? old_word : {~old32, old32};
        2: compare = (mode == 0) ? old_word ^ 64'h0000_0001_0000_0000 : {old32 ^ 32'h1, old32};
        default: compare = (mode == 0) ? old_word ^ 64'h1 : {old32, old32 ^ 32'h1};
      endcase
      drive_issue(directed_slot, directed_op(index), (mode == 0) ? SIZE_64 : SIZE_32, mode == 2,
                  data, compare);
      directed_pending = 1'b0;
    end

    // Only CAS looks at the compare value
    while (directed_index < NumDirected && directed_op(
        directed_index
    ) != ALU_CAS && directed_index % NumCompares != 0) begin
      directed_index++;
    end

    if (directed_index < NumDirected) begin
      slot = slot_idx_t'(directed_count % NumOwnedLines);
      if (can_grant(slot)) begin
        drive_grant(slot, Corners[(directed_index/(NumCompares*NumCorners))%NumCorners]);
        directed_slot    = slot;
        directed_case    = directed_index;
        directed_pending = 1'b1;
        directed_index++;
        directed_count++;
      end
    end
  endtask

  function automatic logic stimulus_done();
    if (test_name == "alu_corners") begin
      return directed_index >= NumDirected && !directed_pending;
    end
    return issued >= target_ops;
  endfunction

  // Reset with operations in flight. The home agent is reset with us, so
  // every slot is granted again while reset is asserted.
  task automatic apply_reset();
    rst_n       = 1'b0;
    issue_valid = 1'b0;
    expected.delete();
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      @(negedge clk);
      cycle++;
      check_reset_outputs();
      drive_grant(slot_idx_t'(s), pick_value(rand64()));
    end
    @(negedge clk);
    cycle++;
    check_reset_outputs();
    grant_valid = 1'b0;
    rst_n       = 1'b1;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      last_issue[s] = -8;
    end
    prev_issue_cycle = -8;
  endtask

  task automatic check_reset_outputs();
    if (wb_valid || done_valid || rsp_valid || notice_valid || !idle) begin
      fail("outputs active in reset");
    end
  endtask

  // Main loop
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "alu_random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    prng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    $display("test %s seed %0d", test_name, seed);

    cycle            = 0;
    errors           = 0;
    issued           = 0;
    prev_issue_cycle = -8;
    directed_index   = 0;
    directed_count   = 0;
    directed_pending = 1'b0;
    issue_valid      = 1'b0;
    issue            = '0;
    grant_valid      = 1'b0;
    grant_slot       = '0;
    grant_data       = '0;
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      last_issue[s] = -8;
      last_grant[s] = -8;
    end

    case (test_name)
      "alu_random":  target_ops = 30_000;
      "alu_forward": target_ops = 20_000;
      "alu_corners": target_ops = 0;
      "alu_reset":   target_ops = 10_000;
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    resets_left     = (test_name == "alu_reset") ? 12 : 0;
    reset_countdown = 200 + rand_below(600);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every slot starts out granted
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      @(negedge clk);
      cycle++;
      grant_valid = 1'b0;
      drive_grant(slot_idx_t'(s), pick_value(rand64()));
    end

    while (!stimulus_done() || expected.size() != 0) begin
      @(negedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        fail("watchdog expired");
        finish_test();
      end

      check_outputs();
      issue_valid = 1'b0;
      grant_valid = 1'b0;

      if (resets_left != 0 && --reset_countdown == 0) begin
        apply_reset();
        resets_left--;
        reset_countdown = 200 + rand_below(600);
        // Issue in the first cycle out of reset, on a slot the home agent kept
        random_issue(slot_idx_t'(rand_below(NumOwnedLines)));
        continue;
      end

      if (!stimulus_done()) begin
        case (test_name)
          "alu_forward": step_forward();
          "alu_corners": step_directed();
          "alu_reset":   step_random(70);
          default:       step_random(chance(50) ? 95 : 60);
        endcase
      end
    end

    // Slot registers must hold what the reference holds
    @(negedge clk);
    cycle++;
    check_outputs();
    for (int unsigned s = 0; s < NumOwnedLines; s++) begin
      if (slot_data[s] !== model_word[s]) begin
        fail($sformatf("slot %0d holds %h, expected %h", s, slot_data[s], model_word[s]));
      end
    end

    // Every test must have met the cases it is there for
    if (count_back_to_back == 0) begin
      fail("back-to-back issue never exercised");
    end
    if (test_name != "alu_corners" && (count_forward == 0 || count_gap_three == 0)) begin
      fail("same-slot issue two and three cycles apart never exercised");
    end
    if (count_cas_hit == 0 || count_cas_miss == 0) begin
      fail("CAS outcome not exercised both ways");
    end
    if (test_name != "alu_corners" &&
        (count_arm_src[0] == 0 || count_arm_src[1] == 0 || count_arm_src[2] == 0 ||
         count_armed == 0 || count_arm_hit == 0 || count_arm_differ == 0)) begin
      fail("an arm case was not exercised");
    end
    for (int unsigned op = 0; op < NumOps; op++) begin
      if (count_op[op][0] == 0 || count_op[op][1] == 0) begin
        fail($sformatf("operation %0d not exercised at both sizes", op));
      end
    end
    finish_test();
  end

endmodule
