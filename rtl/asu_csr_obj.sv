// Object command window of the APB block. Software stages an object in
// OBJ_INDEX to OBJ_RING and writes OBJ_CMD, which sends a READ or WRITE to the
// object engine and holds PREADY low until the engine reports it done, and a
// READ loads the window with the object's state. We refuse a command on an
// object the build does not have, and a WRITE that would leave the object
// unusable, so the engine never sees either of them.

`include "asu_assert.svh"

module asu_csr_obj
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration port, decided by asu_csr
    input  apb_req_t                    apb_i,
    input  logic                        decide_i,
    input  logic                        write_i,
    input  logic     [ApbDataWidth-1:0] write_data_i,
    output logic                        hit_o,
    output logic                        refused_o,
    output logic     [ApbDataWidth-1:0] read_data_o,
    output logic                        start_o,
    output logic                        busy_o,
    output logic                        finish_o,
    output logic                        load_o,

    // Object engine
    output logic       obj_cmd_valid_o,
    input  logic       obj_cmd_ready_i,
    output obj_cmd_t   obj_cmd_o,
    input  logic       obj_cmd_done_i,
    input  obj_state_t obj_cmd_state_i
);

  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned ObjModeWidth = $bits(obj_mode_e);

  typedef logic [ApbDataWidth-1:0] word_t;

  // Register fields
  typedef struct packed {
    logic [21:0] unused_31_10;
    domain_t     domain;
    logic        unused_7;
    logic        held;
    logic        waiters;
    logic        generation;
    logic        unused_3;
    obj_mode_e   mode;
  } obj_mode_reg_t;

  typedef struct packed {
    ring_idx_t tail;
    ring_idx_t head;
  } obj_ring_reg_t;

  // OBJ_CMD values
  localparam word_t ObjCmdRead = 32'd1;
  localparam word_t ObjCmdWrite = 32'd2;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_SEND,
    CMD_WAIT
  } cmd_state_e;

  logic            sel_index;
  logic            sel_mode;
  logic            sel_count;
  logic            sel_limit;
  logic            sel_threshold;
  logic            sel_cmd;
  logic            sel_ring;
  word_t           write_mask;
  obj_mode_reg_t   obj_mode;
  obj_ring_reg_t   obj_ring;

  // Window registers
  obj_window_idx_t obj_index_q;
  obj_mode_e       obj_mode_q;
  logic            obj_generation_q;
  logic            obj_waiters_q;
  logic            obj_held_q;
  domain_t         obj_domain_q;
  count_t          obj_count_q;
  count_t          obj_limit_q;
  count_t          obj_threshold_q;
  ring_idx_t       obj_ring_head_q;
  ring_idx_t       obj_ring_tail_q;
  logic            obj_ring_loaded;

  // Command in flight
  word_t           cmd_value;
  logic            cmd_count_above_limit;
  logic            cmd_write_refused;
  logic            cmd_object_missing;
  logic            cmd_valid_value;
  logic            cmd_start;
  logic            cmd_finish;
  logic            cmd_load;
  cmd_state_e      cmd_state_d;
  cmd_state_e      cmd_state_q;
  obj_cmd_t        cmd_q;

  // Address decode
  assign sel_index = apb_i.paddr == RegObjIndex;
  assign sel_mode = apb_i.paddr == RegObjMode;
  assign sel_count = apb_i.paddr == RegObjCount;
  assign sel_limit = apb_i.paddr == RegObjLimit;
  assign sel_threshold = apb_i.paddr == RegObjThreshold;
  assign sel_cmd = apb_i.paddr == RegObjCmd;
  assign sel_ring = apb_i.paddr == RegObjRing;

  assign hit_o = sel_index | sel_mode | sel_count | sel_limit | sel_threshold | sel_cmd | sel_ring;

  always_comb begin
    for (int unsigned b = 0; b < StrobeWidth; b++) begin
      write_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  // Command checks
  assign cmd_value = apb_i.pwdata & write_mask;
  assign cmd_count_above_limit = obj_count_q > obj_limit_q;

  always_comb begin
    case (obj_mode_q)
      MODE_OFF:     cmd_write_refused = 1'b0;
      MODE_CREDIT:  cmd_write_refused = obj_limit_q == '0 || cmd_count_above_limit;
      MODE_FLAG:    cmd_write_refused = obj_count_q > count_t'(1);
      MODE_BARRIER: cmd_write_refused = obj_limit_q == '0 || obj_count_q >= obj_limit_q;
      MODE_RING: begin
        cmd_write_refused = obj_limit_q == '0 || obj_limit_q > count_t'(RingMaxSize) ||
            cmd_count_above_limit || count_t'(obj_ring_head_q) >= obj_limit_q;
      end
      default:      cmd_write_refused = 1'b1;
    endcase
  end

  assign cmd_object_missing = 32'(obj_index_q) >= NumObjects;
  assign cmd_valid_value = !cmd_object_missing &&
      ((cmd_value == ObjCmdRead) || (cmd_value == ObjCmdWrite && !cmd_write_refused));

  assign refused_o = sel_cmd & ~cmd_valid_value;

  // Read data, every select exclusive of the others. OBJ_CMD reads as 0.
  always_comb begin
    obj_mode            = '0;
    obj_mode.mode       = obj_mode_q;
    obj_mode.generation = obj_generation_q;
    obj_mode.waiters    = obj_waiters_q;
    obj_mode.held       = obj_held_q;
    obj_mode.domain     = obj_domain_q;

    obj_ring.head       = obj_ring_head_q;
    obj_ring.tail       = obj_ring_tail_q;
  end

  always_comb begin
    read_data_o = '0;
    read_data_o |= ApbDataWidth'(obj_index_q) & {ApbDataWidth{sel_index}};
    read_data_o |= obj_mode & {ApbDataWidth{sel_mode}};
    read_data_o |= ApbDataWidth'(obj_count_q) & {ApbDataWidth{sel_count}};
    read_data_o |= ApbDataWidth'(obj_limit_q) & {ApbDataWidth{sel_limit}};
    read_data_o |= ApbDataWidth'(obj_threshold_q) & {ApbDataWidth{sel_threshold}};
    read_data_o |= ApbDataWidth'(obj_ring) & {ApbDataWidth{sel_ring}};
  end

  // Command handshake
  assign cmd_start = decide_i & apb_i.pwrite & sel_cmd & cmd_valid_value;
  assign cmd_finish = obj_cmd_done_i &
      ((cmd_state_q == CMD_WAIT) || (obj_cmd_valid_o && obj_cmd_ready_i));
  assign cmd_load = cmd_finish & ~cmd_q.write;

  always_comb begin
    cmd_state_d = cmd_state_q;
    case (cmd_state_q)
      CMD_IDLE: begin
        if (cmd_start) begin
          cmd_state_d = CMD_SEND;
        end
      end
      CMD_SEND: begin
        if (obj_cmd_ready_i) begin
          cmd_state_d = obj_cmd_done_i ? CMD_IDLE : CMD_WAIT;
        end
      end
      CMD_WAIT: begin
        if (obj_cmd_done_i) begin
          cmd_state_d = CMD_IDLE;
        end
      end
      default: begin
        cmd_state_d = CMD_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CMD_IDLE;
    end else begin
      cmd_state_q <= cmd_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      cmd_q.scrub     <= 1'b0;
      cmd_q.write     <= cmd_value == ObjCmdWrite;
      cmd_q.obj       <= obj_idx_t'(obj_index_q);
      cmd_q.domain    <= obj_domain_q;
      cmd_q.mode      <= obj_mode_q;
      cmd_q.count     <= obj_count_q;
      cmd_q.limit     <= obj_limit_q;
      cmd_q.threshold <= obj_threshold_q;
      cmd_q.head      <= obj_ring_head_q;
    end
  end

  assign obj_cmd_valid_o = cmd_state_q == CMD_SEND;
  assign obj_cmd_o       = cmd_q;

  assign start_o         = cmd_start;
  assign busy_o          = cmd_state_q != CMD_IDLE;
  assign finish_o        = cmd_finish;
  assign load_o          = cmd_load;

  // Window registers. Only a READ command loads them, and the bus is held
  // meanwhile, so no write can collide. A READ of any mode but ring leaves
  // OBJ_RING at 0.
  assign obj_ring_loaded = obj_cmd_state_i.mode == MODE_RING;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obj_index_q      <= '0;
      obj_mode_q       <= MODE_OFF;
      obj_generation_q <= 1'b0;
      obj_waiters_q    <= 1'b0;
      obj_held_q       <= 1'b0;
      obj_domain_q     <= '0;
      obj_count_q      <= '0;
      obj_limit_q      <= '0;
      obj_threshold_q  <= '0;
      obj_ring_head_q  <= '0;
      obj_ring_tail_q  <= '0;
    end else if (cmd_load) begin
      obj_mode_q       <= obj_cmd_state_i.mode;
      obj_generation_q <= obj_cmd_state_i.generation;
      obj_waiters_q    <= obj_cmd_state_i.waiters;
      obj_held_q       <= obj_cmd_state_i.held;
      obj_domain_q     <= obj_cmd_state_i.domain;
      obj_count_q      <= obj_cmd_state_i.count;
      obj_limit_q      <= obj_cmd_state_i.limit;
      obj_threshold_q  <= obj_cmd_state_i.threshold;
      obj_ring_head_q  <= obj_ring_loaded ? obj_cmd_state_i.head : '0;
      obj_ring_tail_q  <= obj_ring_loaded ? obj_cmd_state_i.tail : '0;
    end else if (write_i) begin
      if (sel_index) begin
        obj_index_q <= write_data_i[ObjWindowIdxWidth-1:0];
      end
      if (sel_mode) begin
        obj_mode_q   <= obj_mode_e'(write_data_i[ObjModeWidth-1:0]);
        obj_domain_q <= write_data_i[8+:DomainWidth];
      end
      if (sel_count) begin
        obj_count_q <= write_data_i;
      end
      if (sel_limit) begin
        obj_limit_q <= write_data_i;
      end
      if (sel_threshold) begin
        obj_threshold_q <= write_data_i;
      end
      if (sel_ring) begin
        obj_ring_head_q <= write_data_i[RingIdxWidth-1:0];
      end
    end
  end

  // PPROT is ignored
  logic unused_bits;
  assign unused_bits = ^apb_i.pprot;

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  logic apb_access;
  assign apb_access = apb_i.psel & apb_i.penable;

  logic ring_write;
  assign ring_write = decide_i && sel_cmd && cmd_value == ObjCmdWrite && obj_mode_q == MODE_RING;

  `ASU_ASSERT_HANDSHAKE(ObjCmdStable_A, obj_cmd_valid_o, obj_cmd_ready_i, obj_cmd_o)
  `ASU_ASSERT_KNOWN(ObjCmdValidKnown_A, obj_cmd_valid_o)
  `ASU_ASSERT(ObjCmdKnown_A, obj_cmd_valid_o |-> !$isunknown(obj_cmd_o))
  `ASU_ASSERT_NEVER(
      ObjCmdDoneUnexpected_A,
      obj_cmd_done_i && cmd_state_q != CMD_WAIT && !(obj_cmd_valid_o && obj_cmd_ready_i))
  `ASU_ASSERT(ObjCmdHeldByApb_A, cmd_state_q != CMD_IDLE |-> apb_access && apb_i.pwrite)

  `ASU_COVER(CommandWaits_C, obj_cmd_valid_o && !obj_cmd_ready_i)
  `ASU_COVER(RingWriteRefused_C, ring_write && cmd_write_refused)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
