// ECC registers of the APB block: the injection, the count and last object of
// corrected errors with their interrupt bit, and the patrol scrub. A scrub
// falls due every INTERVAL-th monitor tick and stays pending until the object
// engine takes it from the command port. We share that port between OBJ_CMD
// and the scrub, and whichever is offered first keeps it until its done.

`include "asu_assert.svh"

module asu_csr_ecc
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access, decided by asu_csr
    input  logic [  ApbAddrWidth-1:0] addr_i,
    input  logic [  ApbDataWidth-1:0] wdata_i,
    input  logic [ApbDataWidth/8-1:0] strb_i,
    input  logic                      write_i,
    output logic                      hit_o,
    output logic                      read_only_o,
    output logic [  ApbDataWidth-1:0] read_data_o,

    // IRQ_STATUS.CORRECTED and IRQ_ENABLE.CORRECTED, written through asu_csr
    input  logic corrected_clear_i,
    input  logic corrected_enable_write_i,
    input  logic corrected_enable_i,
    output logic corrected_o,
    output logic corrected_enable_o,
    output logic corrected_line_next_o,

    // Monitor tick
    input logic tick_i,

    // OBJ_CMD from the object window
    input  logic     command_valid_i,
    input  logic     command_busy_i,
    input  obj_cmd_t command_i,
    output logic     command_ready_o,
    output logic     command_done_o,

    // Object engine
    output logic        obj_cmd_valid_o,
    input  logic        obj_cmd_ready_i,
    output obj_cmd_t    obj_cmd_o,
    input  logic        obj_cmd_done_i,
    output logic        inject_arm_o,
    output ecc_inject_t inject_o,
    input  logic        inject_done_i,
    input  logic        corrected_valid_i,
    input  obj_idx_t    corrected_obj_i
);

  typedef logic [ScrubIntervalWidth-1:0] interval_t;
  typedef logic [EccCountWidth-1:0] ecc_count_t;

  // Register fields
  typedef struct packed {
    logic [8:0]  unused_31_23;
    record_bit_t bit_b;
    logic        unused_15;
    record_bit_t bit_a;
    logic [4:0]  unused_7_3;
    logic        use_b;
    logic        use_a;
    logic        arm;
  } inject_reg_t;

  typedef struct packed {
    logic [7:0] unused_31_24;
    logic [7:0] next;
    interval_t  interval;
    logic [5:0] unused_7_2;
    logic       pending;
    logic       enable;
  } scrub_reg_t;

  // Check bits 0 and 1, the flips of ARM alone
  localparam ecc_inject_t InjectDefault = '{
      flip_a: 1'b1,
      bit_a: record_bit_t'(RecordDataWidth),
      flip_b: 1'b1,
      bit_b: record_bit_t'(RecordDataWidth + 1)
  };

  typedef enum logic [1:0] {
    SCRUB_NONE,
    SCRUB_SEND,
    SCRUB_WAIT
  } scrub_port_e;

  logic        sel_inject;
  logic        sel_count;
  logic        sel_last;
  logic        sel_scrub;
  inject_reg_t inject_word;
  scrub_reg_t  scrub_word;

  // Injection
  logic        inject_write;
  logic        arm_q;
  logic        use_a_q;
  logic        use_b_q;
  record_bit_t bit_a_q;
  record_bit_t bit_b_q;

  // Corrected errors
  logic        count_clear;
  ecc_count_t  count_base;
  ecc_count_t  count_d;
  ecc_count_t  count_q;
  obj_idx_t    last_q;
  logic        corrected_d;
  logic        corrected_q;
  logic        corrected_enable_d;
  logic        corrected_enable_q;

  // Patrol scrub
  logic        scrub_write;
  logic        enable_q;
  interval_t   interval_q;
  interval_t   interval_last;
  interval_t   ticks_q;
  logic        tick_last;
  logic        due;
  logic        pending_q;
  obj_idx_t    next_q;
  obj_cmd_t    scrub_cmd;

  // Command port
  scrub_port_e scrub_state_d;
  scrub_port_e scrub_state_q;
  logic        scrub_offer;
  logic        scrub_take;
  logic        command_owner;

  // Address decode
  assign sel_inject  = addr_i == RegEccInject;
  assign sel_count   = addr_i == RegEccCount;
  assign sel_last    = addr_i == RegEccLast;
  assign sel_scrub   = addr_i == RegScrub;

  assign hit_o       = sel_inject | sel_count | sel_last | sel_scrub;
  assign read_only_o = sel_last;

  // Read data
  always_comb begin
    inject_word         = '0;
    inject_word.arm     = arm_q;
    inject_word.use_a   = use_a_q;
    inject_word.use_b   = use_b_q;
    inject_word.bit_a   = bit_a_q;
    inject_word.bit_b   = bit_b_q;

    scrub_word          = '0;
    scrub_word.enable   = enable_q;
    scrub_word.pending  = pending_q;
    scrub_word.interval = interval_q;
    scrub_word.next     = 8'(next_q);
  end

  always_comb begin
    read_data_o = '0;
    read_data_o |= inject_word & {ApbDataWidth{sel_inject}};
    read_data_o |= ApbDataWidth'(count_q) & {ApbDataWidth{sel_count}};
    read_data_o |= ApbDataWidth'(last_q) & {ApbDataWidth{sel_last}};
    read_data_o |= scrub_word & {ApbDataWidth{sel_scrub}};
  end

  // Injection. A write wins over the engine's clear of ARM, whatever bytes it
  // enables.
  assign inject_write = write_i & sel_inject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q   <= 1'b0;
      use_a_q <= 1'b0;
      use_b_q <= 1'b0;
      bit_a_q <= '0;
      bit_b_q <= '0;
    end else if (inject_write) begin
      if (strb_i[0]) begin
        arm_q   <= wdata_i[0];
        use_a_q <= wdata_i[1];
        use_b_q <= wdata_i[2];
      end
      if (strb_i[1]) begin
        bit_a_q <= wdata_i[8+:RecordBitWidth];
      end
      if (strb_i[2]) begin
        bit_b_q <= wdata_i[16+:RecordBitWidth];
      end
    end else if (inject_done_i) begin
      arm_q <= 1'b0;
    end
  end

  always_comb begin
    inject_o = InjectDefault;
    if (use_a_q || use_b_q) begin
      inject_o = '{flip_a: use_a_q, bit_a: bit_a_q, flip_b: use_b_q, bit_b: bit_b_q};
    end
  end

  assign inject_arm_o = arm_q;

  // Corrected count, saturating. A correction in the cycle of a clear counts after it.
  assign count_clear = write_i & sel_count & (|strb_i);
  assign count_base = count_clear ? '0 : count_q;
  assign count_d      = (corrected_valid_i && count_base != '1) ? count_base + ecc_count_t'(1) :
      count_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      last_q  <= '0;
    end else begin
      count_q <= count_d;
      if (corrected_valid_i) begin
        last_q <= corrected_obj_i;
      end
    end
  end

  // CORRECTED status and enable, a correction wins over a clear
  assign corrected_d = corrected_valid_i | (corrected_q & ~corrected_clear_i);
  assign corrected_enable_d = corrected_enable_write_i ? corrected_enable_i : corrected_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q        <= 1'b0;
      corrected_enable_q <= 1'b0;
    end else begin
      corrected_q        <= corrected_d;
      corrected_enable_q <= corrected_enable_d;
    end
  end

  assign corrected_o           = corrected_q;
  assign corrected_enable_o    = corrected_enable_q;
  assign corrected_line_next_o = corrected_d & corrected_enable_d;

  // Scrub cadence. A write to SCRUB restarts the tick count and takes a tick
  // of its own cycle with it. INTERVAL 0 acts as 1.
  assign scrub_write           = write_i & sel_scrub & (|strb_i);
  assign interval_last         = (interval_q == '0) ? '0 : interval_q - interval_t'(1);
  assign tick_last             = ticks_q == interval_last;
  assign due                   = tick_i & enable_q & tick_last & ~scrub_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      interval_q <= '0;
      ticks_q    <= '0;
    end else if (scrub_write) begin
      if (strb_i[0]) begin
        enable_q <= wdata_i[0];
      end
      if (strb_i[1]) begin
        interval_q <= wdata_i[8+:ScrubIntervalWidth];
      end
      ticks_q <= '0;
    end else if (tick_i && enable_q) begin
      ticks_q <= tick_last ? '0 : ticks_q + interval_t'(1);
    end
  end

  // A due scrub is dropped while another is pending, so NEXT skips nothing.
  // One that falls due in the cycle the engine takes the last is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      next_q    <= '0;
    end else begin
      pending_q <= due | (pending_q & ~scrub_take);
      if (scrub_take) begin
        next_q <= (32'(next_q) == NumObjects - 1) ? '0 : next_q + obj_idx_t'(1);
      end
    end
  end

  always_comb begin
    scrub_cmd       = '0;
    scrub_cmd.scrub = 1'b1;
    scrub_cmd.obj   = next_q;
  end

  // Command port. OBJ_CMD keeps it from its offer to its done, and so does a
  // scrub, which is offered only while no OBJ_CMD is offered or in service.
  assign command_owner = command_busy_i & (scrub_state_q == SCRUB_NONE);
  assign scrub_offer = (scrub_state_q == SCRUB_SEND) ||
      (scrub_state_q == SCRUB_NONE && pending_q && !command_busy_i);
  assign scrub_take = scrub_offer & obj_cmd_ready_i;

  always_comb begin
    scrub_state_d = scrub_state_q;
    if (scrub_offer) begin
      if (!obj_cmd_ready_i) begin
        scrub_state_d = SCRUB_SEND;
      end else begin
        scrub_state_d = obj_cmd_done_i ? SCRUB_NONE : SCRUB_WAIT;
      end
    end else if (scrub_state_q == SCRUB_WAIT && obj_cmd_done_i) begin
      scrub_state_d = SCRUB_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q <= SCRUB_NONE;
    end else begin
      scrub_state_q <= scrub_state_d;
    end
  end

  assign obj_cmd_valid_o = scrub_offer | (command_owner & command_valid_i);
  assign obj_cmd_o       = command_owner ? command_i : scrub_cmd;
  assign command_ready_o = obj_cmd_ready_i & command_owner;
  assign command_done_o  = obj_cmd_done_i & command_owner;

  // Bits of the write data that no field takes
  logic unused_bits;
  assign unused_bits = ^{wdata_i[31:23], wdata_i[7:3]};

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */

  // Scrub requests accepted and not yet taken, kept apart from the pending bit
  int unsigned requests_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= 0;
    end else begin
      requests_q <= requests_q + 32'(due && (!pending_q || scrub_take)) - 32'(scrub_take);
    end
  end

  logic scrub_done;
  assign scrub_done = obj_cmd_done_i &&
      (scrub_state_q == SCRUB_WAIT || (scrub_offer && obj_cmd_ready_i));

  `ASU_ASSERT_HANDSHAKE(CmdStable_A, obj_cmd_valid_o, obj_cmd_ready_i, obj_cmd_o)
  `ASU_ASSERT_KNOWN(CmdValidKnown_A, obj_cmd_valid_o)
  `ASU_ASSERT(CmdKnown_A, obj_cmd_valid_o |-> !$isunknown(obj_cmd_o))
  `ASU_ASSERT_NEVER(CommandAndScrubOffered_A, scrub_offer && command_owner)
  `ASU_ASSERT_NEVER(DoneWithoutOwner_A, obj_cmd_done_i && !command_owner && !scrub_done)
  `ASU_ASSERT(SendWhilePending_A, scrub_state_q == SCRUB_SEND |-> pending_q)
  `ASU_ASSERT(PendingOnce_A, requests_q == 32'(pending_q))
  `ASU_ASSERT(PendingFromDue_A, $rose(pending_q) |-> $past(due))
  `ASU_ASSERT(NextOnTake_A, next_q != $past(next_q) |-> $past(scrub_take))
  `ASU_ASSERT(DueBecomesPending_A, due |=> pending_q)
  `ASU_ASSERT(
      ScrubOffered_A,
      pending_q && !command_busy_i && scrub_state_q != SCRUB_WAIT |-> obj_cmd_valid_o && obj_cmd_o.scrub)
  `ASU_ASSERT_NEVER(TicksPastInterval_A, ticks_q > interval_last)
  `ASU_ASSERT_NEVER(CountWrap_A, !count_clear && count_d < count_q)
  `ASU_ASSERT(CorrectedKnown_A, !$isunknown({corrected_valid_i, inject_done_i}))

  `ASU_COVER(ScrubDropped_C, due && pending_q && !scrub_take)
  `ASU_COVER(ScrubDueAtTake_C, due && scrub_take)
  `ASU_COVER(ScrubTakenAndDone_C, scrub_take && obj_cmd_done_i)
  `ASU_COVER(CommandBehindScrub_C, command_valid_i && scrub_state_q != SCRUB_NONE)
  `ASU_COVER(ScrubBehindCommand_C, pending_q && command_busy_i && scrub_state_q == SCRUB_NONE)
  `ASU_COVER(CountClearAndCorrection_C, count_clear && corrected_valid_i)
  `ASU_COVER(CorrectedClearAndSet_C, corrected_clear_i && corrected_valid_i)
  `ASU_COVER(CountSaturated_C, count_q == '1 && corrected_valid_i)
  `ASU_COVER(InjectWriteAndDone_C, inject_write && inject_done_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
