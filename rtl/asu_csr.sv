// APB4 register block with the configuration, flush control, error log,
// interrupts, the indirect object window and the link table registers. Address
// decode and read data are registered in the setup phase, so PREADY, PRDATA and
// PSLVERR all come from flops and a transfer ends in its first access cycle. The
// one exception is an OBJ_CMD write, which is handed to the object engine and
// holds PREADY low until the engine reports it done. The link table itself lives
// in asu_link, and we read its entries and merge LINK_CFG writes over them in the
// setup phase like any other register.

`include "asu_assert.svh"

module asu_csr
  import asu_pkg::*;
#(
    parameter int unsigned NumErrSources = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration port
    input  apb_req_t apb_i,
    output apb_rsp_t apb_o,

    // Block control and status
    output csr_cfg_t cfg_o,
    output logic     flush_o,
    input  logic     flush_busy_i,
    input  logic     idle_i,

    // Error log producers
    input logic       [NumErrSources-1:0] err_valid_i,
    input err_event_t [NumErrSources-1:0] err_i,

    // Object engine
    output logic       obj_cmd_valid_o,
    input  logic       obj_cmd_ready_i,
    output obj_cmd_t   obj_cmd_o,
    input  logic       obj_cmd_done_i,
    input  obj_state_t obj_cmd_state_i,
    input  logic       init_busy_i,
    input  logic       thresh_valid_i,
    input  obj_idx_t   thresh_obj_i,
    output logic       parity_inject_o,
    input  logic       parity_inject_done_i,

    // Cluster link
    input  cluster_id_t   cluster_id_i,
    output combined_idx_t link_reg_index_o,
    input  link_cfg_t     link_reg_cfg_i,
    input  link_state_t   link_reg_state_i,
    output logic          link_cfg_write_o,
    output combined_idx_t link_cfg_write_index_o,
    output link_cfg_t     link_cfg_write_data_o,

    // Monitor tick
    output logic tick_o,

    output logic irq_error_o,
    output logic irq_threshold_o
);

  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned WordOffsetWidth = $clog2(StrobeWidth);
  localparam int unsigned AddrHiWidth = AddrWidth - ApbDataWidth;
  localparam int unsigned ErrCountWidth = 16;
  localparam int unsigned ErrSumWidth = ErrCountWidth + unsigned'($clog2(NumErrSources + 1));
  localparam int unsigned ThreshPendIndexWidth = $clog2(NumThreshPendRegs);
  localparam int unsigned ObjModeWidth = $bits(obj_mode_e);
  localparam int unsigned NumIrqs = 2;

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [ErrCountWidth-1:0] err_count_t;

  // Register fields
  typedef struct packed {
    logic [3:0] log2_lines;
    logic [3:0] log2_objects;
    logic [7:0] monitors;
    logic [7:0] waiters;
    logic [7:0] trackers;
  } config_reg_t;

  typedef struct packed {
    logic [28:0] unused_31_3;
    logic        init_busy;
    logic        flush_busy;
    logic        idle;
  } status_reg_t;

  typedef struct packed {
    logic [9:0] unused_31_22;
    tag_t       tag;
    logic [2:0] unused_15_13;
    source_t    source;
    err_code_e  code;
    logic [2:0] unused_3_1;
    logic       valid;
  } err_info_reg_t;

  typedef struct packed {
    logic [24:0] unused_31_7;
    logic        held;
    logic        waiters;
    logic        generation;
    logic [1:0]  unused_3_2;
    obj_mode_e   mode;
  } obj_mode_reg_t;

  typedef struct packed {
    logic [11:0]   unused_31_20;
    epoch_t        epoch;
    logic [3:0]    unused_15_12;
    cluster_mask_t mask;
    logic [1:0]    unused_7_6;
    cluster_id_t   root;
    logic [2:0]    unused_3_1;
    logic          enable;
  } link_cfg_reg_t;

  typedef struct packed {
    logic [15:0]   unused_31_16;
    logic          local_generation;
    logic          local_abort;
    logic          local_owed;
    logic          owed_abort;
    cluster_mask_t owed;
    cluster_mask_t arrived;
    logic [2:0]    unused_3_1;
    logic          generation;
  } link_state_reg_t;

  localparam config_reg_t ConfigValue = '{
      log2_lines: 4'($clog2(NumOwnedLines)),
      log2_objects: 4'($clog2(NumObjects)),
      monitors: 8'(NumMonitors),
      waiters: 8'(NumWaiters),
      trackers: 8'(NumTrackers)
  };

  // Entry index bits of the LINK_CFG and LINK_STATE arrays
  localparam reg_addr_t LinkIndexMask = ApbAddrWidth'((NumCombined - 1) << WordOffsetWidth);

  // Address decode
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_STATUS,
    SEL_MEM_BASE_LO,
    SEL_MEM_BASE_HI,
    SEL_MEM_MASK_LO,
    SEL_MEM_MASK_HI,
    SEL_OBJ_BASE_LO,
    SEL_OBJ_BASE_HI,
    SEL_QUOTA,
    SEL_TICK_DIV,
    SEL_PARITY_INJECT,
    SEL_ERR_INFO,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_ERR_COUNT,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_OBJ_INDEX,
    SEL_OBJ_MODE,
    SEL_OBJ_COUNT,
    SEL_OBJ_LIMIT,
    SEL_OBJ_THRESHOLD,
    SEL_OBJ_CMD,
    SEL_THRESH_PEND,
    SEL_CLUSTER_ID,
    SEL_LINK_CFG,
    SEL_LINK_STATE
  } reg_sel_e;

  typedef logic [AddrWidth-1:LineOffsetWidth] mem_field_t;
  typedef logic [AddrWidth-1:ObjWindowOffsetWidth] obj_field_t;
  typedef logic [ErrSumWidth-1:0] err_sum_t;
  typedef logic [ThreshPendIndexWidth-1:0] thresh_index_t;
  typedef logic [NumObjects-1:0] obj_bits_t;
  typedef logic [NumIrqs-1:0] irq_bits_t;
  typedef logic [TickDivWidth-1:0] tick_div_t;
  typedef word_t [NumThreshPendRegs-1:0] thresh_words_t;

  // OBJ_CMD values
  localparam word_t ObjCmdRead = 32'd1;
  localparam word_t ObjCmdWrite = 32'd2;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_SEND,
    CMD_WAIT
  } cmd_state_e;

  reg_sel_e        reg_sel;
  thresh_index_t   thresh_index;
  reg_addr_t       link_base;
  logic            read_only;
  logic            apb_setup;
  logic            apb_access;
  logic            apb_decide;
  logic            apb_error;
  logic            write_en;
  logic            write_bit0;
  word_t           write_mask;
  word_t           write_data;
  word_t           read_data;

  // APB response registers
  logic            pready_q;
  logic            pslverr_q;
  word_t           prdata_q;

  // Configuration registers
  mem_field_t      mem_base_q;
  mem_field_t      mem_mask_q;
  obj_field_t      obj_base_q;
  quota_t          quota_q;
  tick_div_t       tick_div_q;
  logic            parity_inject_q;
  logic            flush_q;

  // Object command window
  obj_window_idx_t obj_index_q;
  obj_mode_e       obj_mode_q;
  logic            obj_generation_q;
  logic            obj_waiters_q;
  logic            obj_held_q;
  count_t          obj_count_q;
  count_t          obj_limit_q;
  count_t          obj_threshold_q;

  // Object command in flight
  word_t           cmd_value;
  logic            cmd_write_refused;
  logic            cmd_object_missing;
  logic            cmd_valid_value;
  logic            cmd_start;
  logic            cmd_finish;
  logic            cmd_load;
  cmd_state_e      cmd_state_d;
  cmd_state_e      cmd_state_q;
  obj_cmd_t        cmd_q;

  // Link table write
  link_cfg_reg_t   link_written;
  link_cfg_t       link_write_cfg;
  logic            link_write_refused;
  logic            link_write_q;
  combined_idx_t   link_write_index_q;
  link_cfg_t       link_write_cfg_q;

  // Monitor tick
  tick_div_t       tick_left_q;
  logic            tick_q;
  logic            tick_div_write;

  // Error log
  logic            err_any;
  logic            err_capture;
  logic            err_info_clear;
  err_event_t      err_first;
  err_sum_t        err_number;
  err_sum_t        err_sum;
  logic            err_count_clear;
  err_count_t      err_count_base;
  err_count_t      err_count_d;
  err_count_t      err_count_q;
  logic            err_valid_d;
  logic            err_valid_q;
  err_event_t      err_event_q;

  // Interrupts
  logic            irq_error_clear;
  logic            irq_error_d;
  logic            irq_error_q;
  irq_bits_t       irq_enable_d;
  irq_bits_t       irq_enable_q;
  logic            irq_error_out_q;
  logic            irq_threshold_out_q;
  obj_bits_t       thresh_set;
  obj_bits_t       thresh_clear;
  obj_bits_t       thresh_pend_d;
  obj_bits_t       thresh_pend_q;
  thresh_words_t   thresh_pend_words;

  always_comb begin
    reg_sel      = SEL_NONE;
    thresh_index = '0;
    case (apb_i.paddr)
      RegId:           reg_sel = SEL_ID;
      RegConfig:       reg_sel = SEL_CONFIG;
      RegCtrl:         reg_sel = SEL_CTRL;
      RegStatus:       reg_sel = SEL_STATUS;
      RegMemBaseLo:    reg_sel = SEL_MEM_BASE_LO;
      RegMemBaseHi:    reg_sel = SEL_MEM_BASE_HI;
      RegMemMaskLo:    reg_sel = SEL_MEM_MASK_LO;
      RegMemMaskHi:    reg_sel = SEL_MEM_MASK_HI;
      RegObjBaseLo:    reg_sel = SEL_OBJ_BASE_LO;
      RegObjBaseHi:    reg_sel = SEL_OBJ_BASE_HI;
      RegQuota:        reg_sel = SEL_QUOTA;
      RegTickDiv:      reg_sel = SEL_TICK_DIV;
      RegParityInject: reg_sel = SEL_PARITY_INJECT;
      RegClusterId:    reg_sel = SEL_CLUSTER_ID;
      RegErrInfo:      reg_sel = SEL_ERR_INFO;
      RegErrAddrLo:    reg_sel = SEL_ERR_ADDR_LO;
      RegErrAddrHi:    reg_sel = SEL_ERR_ADDR_HI;
      RegErrCount:     reg_sel = SEL_ERR_COUNT;
      RegIrqStatus:    reg_sel = SEL_IRQ_STATUS;
      RegIrqEnable:    reg_sel = SEL_IRQ_ENABLE;
      RegObjIndex:     reg_sel = SEL_OBJ_INDEX;
      RegObjMode:      reg_sel = SEL_OBJ_MODE;
      RegObjCount:     reg_sel = SEL_OBJ_COUNT;
      RegObjLimit:     reg_sel = SEL_OBJ_LIMIT;
      RegObjThreshold: reg_sel = SEL_OBJ_THRESHOLD;
      RegObjCmd:       reg_sel = SEL_OBJ_CMD;
      default: begin
        for (int unsigned k = 0; k < NumThreshPendRegs; k++) begin
          if (apb_i.paddr == RegThreshPend0 + ApbAddrWidth'(4 * k)) begin
            reg_sel      = SEL_THRESH_PEND;
            thresh_index = ThreshPendIndexWidth'(k);
          end
        end
        if (link_base == RegLinkCfg0) begin
          reg_sel = SEL_LINK_CFG;
        end
        if (link_base == RegLinkState0) begin
          reg_sel = SEL_LINK_STATE;
        end
      end
    endcase
  end

  assign link_base = apb_i.paddr & ~LinkIndexMask;
  assign link_reg_index_o = apb_i.paddr[WordOffsetWidth+:CombinedIdxWidth];

  assign read_only = reg_sel inside {SEL_ID, SEL_CONFIG, SEL_STATUS, SEL_ERR_ADDR_LO,
                                     SEL_ERR_ADDR_HI, SEL_CLUSTER_ID, SEL_LINK_STATE};

  // OBJ_CMD checks. A command on an object the build does not have, and a
  // WRITE that would leave an object unusable, are refused here, so the
  // engine never sees them.
  assign cmd_value = apb_i.pwdata & write_mask;
  assign cmd_write_refused = ((obj_mode_q == MODE_CREDIT || obj_mode_q == MODE_BARRIER) &&
                              obj_limit_q == '0) ||
      (obj_mode_q == MODE_CREDIT && obj_count_q > obj_limit_q) ||
      (obj_mode_q == MODE_BARRIER && obj_count_q >= obj_limit_q) ||
      (obj_mode_q == MODE_FLAG && obj_count_q > count_t'(1));
  assign cmd_object_missing = 32'(obj_index_q) >= NumObjects;
  assign cmd_valid_value = !cmd_object_missing &&
      ((cmd_value == ObjCmdRead) || (cmd_value == ObjCmdWrite && !cmd_write_refused));

  // LINK_CFG checks. The merged value must keep the root and this cluster in
  // the mask whenever it enables the entry.
  assign link_written = link_cfg_reg_t'(write_data);
  assign link_write_cfg = '{
          enable: link_written.enable,
          root: link_written.root,
          mask: link_written.mask,
          epoch: link_written.epoch
      };
  assign link_write_refused = link_write_cfg.enable &&
      (!link_write_cfg.mask[link_write_cfg.root] || !link_write_cfg.mask[cluster_id_i]);

  assign apb_error = (reg_sel == SEL_NONE) ||
      (apb_i.pwrite && (read_only || (reg_sel == SEL_OBJ_CMD && !cmd_valid_value) ||
                        (reg_sel == SEL_LINK_CFG && link_write_refused)));

  assign apb_setup = apb_i.psel & ~apb_i.penable;
  assign apb_access = apb_i.psel & apb_i.penable;
  assign write_en = apb_access & pready_q & apb_i.pwrite & ~pslverr_q;
  assign write_bit0 = write_en & apb_i.pstrb[0] & apb_i.pwdata[0];

  always_comb begin
    for (int unsigned b = 0; b < StrobeWidth; b++) begin
      write_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  // The read value holds the current bits of the addressed register in place,
  // so merging the enabled bytes over it gives the new value of every field.
  assign write_data = (read_data & ~write_mask) | (apb_i.pwdata & write_mask);

  // Read data
  always_comb begin
    for (int unsigned k = 0; k < NumThreshPendRegs; k++) begin
      thresh_pend_words[k] = thresh_pend_q[ApbDataWidth*k+:ApbDataWidth];
    end
  end

  always_comb begin
    status_reg_t     status;
    err_info_reg_t   err_info;
    obj_mode_reg_t   obj_mode;
    link_cfg_reg_t   link_cfg;
    link_state_reg_t link_state;

    status                      = '0;
    status.idle                 = idle_i;
    status.flush_busy           = flush_busy_i;
    status.init_busy            = init_busy_i;

    err_info                    = '0;
    err_info.valid              = err_valid_q;
    err_info.code               = err_event_q.code;
    err_info.source             = err_event_q.source;
    err_info.tag                = err_event_q.tag;

    obj_mode                    = '0;
    obj_mode.mode               = obj_mode_q;
    obj_mode.generation         = obj_generation_q;
    obj_mode.waiters            = obj_waiters_q;
    obj_mode.held               = obj_held_q;

    link_cfg                    = '0;
    link_cfg.enable             = link_reg_cfg_i.enable;
    link_cfg.root               = link_reg_cfg_i.root;
    link_cfg.mask               = link_reg_cfg_i.mask;
    link_cfg.epoch              = link_reg_cfg_i.epoch;

    link_state                  = '0;
    link_state.generation       = link_reg_state_i.generation;
    link_state.arrived          = link_reg_state_i.arrived;
    link_state.owed             = link_reg_state_i.owed;
    link_state.owed_abort       = link_reg_state_i.owed_abort;
    link_state.local_owed       = link_reg_state_i.local_owed;
    link_state.local_abort      = link_reg_state_i.local_abort;
    link_state.local_generation = link_reg_state_i.local_generation;

    read_data                   = '0;
    case (reg_sel)
      SEL_ID:            read_data = AsuIdValue;
      SEL_CONFIG:        read_data = ConfigValue;
      SEL_CTRL:          read_data[0] = flush_busy_i;
      SEL_STATUS:        read_data = status;
      SEL_MEM_BASE_LO:   read_data[31:LineOffsetWidth] = mem_base_q[31:LineOffsetWidth];
      SEL_MEM_BASE_HI:   read_data[AddrHiWidth-1:0] = mem_base_q[AddrWidth-1:32];
      SEL_MEM_MASK_LO:   read_data[31:LineOffsetWidth] = mem_mask_q[31:LineOffsetWidth];
      SEL_MEM_MASK_HI:   read_data[AddrHiWidth-1:0] = mem_mask_q[AddrWidth-1:32];
      SEL_OBJ_BASE_LO:   read_data[31:ObjWindowOffsetWidth] = obj_base_q[31:ObjWindowOffsetWidth];
      SEL_OBJ_BASE_HI:   read_data[AddrHiWidth-1:0] = obj_base_q[AddrWidth-1:32];
      SEL_QUOTA:         read_data[QuotaWidth-1:0] = quota_q;
      SEL_TICK_DIV:      read_data[TickDivWidth-1:0] = tick_div_q;
      SEL_PARITY_INJECT: read_data[0] = parity_inject_q;
      SEL_CLUSTER_ID:    read_data[ClusterIdWidth-1:0] = cluster_id_i;
      SEL_ERR_INFO:      read_data = err_info;
      SEL_ERR_ADDR_LO:   read_data = err_event_q.addr[31:0];
      SEL_ERR_ADDR_HI:   read_data[AddrHiWidth-1:0] = err_event_q.addr[AddrWidth-1:32];
      SEL_ERR_COUNT:     read_data[ErrCountWidth-1:0] = err_count_q;
      SEL_IRQ_STATUS:    read_data[NumIrqs-1:0] = {|thresh_pend_q, irq_error_q};
      SEL_IRQ_ENABLE:    read_data[NumIrqs-1:0] = irq_enable_q;
      SEL_OBJ_INDEX:     read_data[ObjWindowIdxWidth-1:0] = obj_index_q;
      SEL_OBJ_MODE:      read_data = obj_mode;
      SEL_OBJ_COUNT:     read_data = obj_count_q;
      SEL_OBJ_LIMIT:     read_data = obj_limit_q;
      SEL_OBJ_THRESHOLD: read_data = obj_threshold_q;
      SEL_THRESH_PEND:   read_data = thresh_pend_words[thresh_index];
      SEL_LINK_CFG:      read_data = link_cfg;
      SEL_LINK_STATE:    read_data = link_state;
      default:           read_data = '0;
    endcase
  end

  // APB response, decided in the setup phase. A transfer whose setup phase
  // fell in our reset is decided in its first access cycle instead and ends
  // one cycle later, so a reset of this block alone never hangs the bus.
  // An object command keeps PREADY low until the engine is done with it.
  assign apb_decide = apb_setup | (apb_access & ~pready_q & (cmd_state_q == CMD_IDLE));
  assign cmd_start  = apb_decide & apb_i.pwrite & (reg_sel == SEL_OBJ_CMD) & ~apb_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= (apb_decide & ~cmd_start) | cmd_finish;
      pslverr_q <= apb_decide & apb_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_decide) begin
      prdata_q <= apb_i.pwrite ? '0 : read_data;
    end
  end

  assign apb_o.pready  = pready_q;
  assign apb_o.pslverr = pslverr_q;
  assign apb_o.prdata  = prdata_q;

  // Configuration and object window registers. Only a READ command loads the
  // object window, and the bus is held meanwhile, so no write can collide.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_base_q       <= '0;
      mem_mask_q       <= '0;
      obj_base_q       <= '1;
      quota_q          <= quota_t'(QuotaReset);
      tick_div_q       <= tick_div_t'(TickDivReset);
      obj_index_q      <= '0;
      obj_mode_q       <= MODE_OFF;
      obj_generation_q <= 1'b0;
      obj_waiters_q    <= 1'b0;
      obj_held_q       <= 1'b0;
      obj_count_q      <= '0;
      obj_limit_q      <= '0;
      obj_threshold_q  <= '0;
    end else if (cmd_load) begin
      obj_mode_q       <= obj_cmd_state_i.mode;
      obj_generation_q <= obj_cmd_state_i.generation;
      obj_waiters_q    <= obj_cmd_state_i.waiters;
      obj_held_q       <= obj_cmd_state_i.held;
      obj_count_q      <= obj_cmd_state_i.count;
      obj_limit_q      <= obj_cmd_state_i.limit;
      obj_threshold_q  <= obj_cmd_state_i.threshold;
    end else if (write_en) begin
      case (reg_sel)
        SEL_MEM_BASE_LO: mem_base_q[31:LineOffsetWidth] <= write_data[31:LineOffsetWidth];
        SEL_MEM_BASE_HI: mem_base_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_MEM_MASK_LO: mem_mask_q[31:LineOffsetWidth] <= write_data[31:LineOffsetWidth];
        SEL_MEM_MASK_HI: mem_mask_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_OBJ_BASE_LO: obj_base_q[31:ObjWindowOffsetWidth] <= write_data[31:ObjWindowOffsetWidth];
        SEL_OBJ_BASE_HI: obj_base_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_QUOTA: quota_q <= write_data[QuotaWidth-1:0];
        SEL_TICK_DIV: tick_div_q <= write_data[TickDivWidth-1:0];
        SEL_OBJ_INDEX: obj_index_q <= write_data[ObjWindowIdxWidth-1:0];
        SEL_OBJ_MODE: obj_mode_q <= obj_mode_e'(write_data[ObjModeWidth-1:0]);
        SEL_OBJ_COUNT: obj_count_q <= write_data;
        SEL_OBJ_LIMIT: obj_limit_q <= write_data;
        SEL_OBJ_THRESHOLD: obj_threshold_q <= write_data;
        default: begin
        end
      endcase
    end
  end

  assign cfg_o.mem_base = {mem_base_q, LineOffsetWidth'(0)};
  assign cfg_o.mem_mask = {mem_mask_q, LineOffsetWidth'(0)};
  assign cfg_o.obj_base = {obj_base_q, ObjWindowOffsetWidth'(0)};
  assign cfg_o.quota    = quota_q;
  assign cfg_o.tick_div = tick_div_q;

  // Parity injection, a software write wins over the engine's clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_inject_q <= 1'b0;
    end else if (write_en && reg_sel == SEL_PARITY_INJECT) begin
      parity_inject_q <= write_data[0];
    end else if (parity_inject_done_i) begin
      parity_inject_q <= 1'b0;
    end
  end

  assign parity_inject_o = parity_inject_q;

  // Link table write. The merged value is taken in the setup phase, and the
  // write reaches asu_link in the access cycle that ends the transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_write_q <= 1'b0;
    end else begin
      link_write_q <= apb_decide & apb_i.pwrite & (reg_sel == SEL_LINK_CFG) & ~apb_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_decide) begin
      link_write_index_q <= link_reg_index_o;
      link_write_cfg_q   <= link_write_cfg;
    end
  end

  assign link_cfg_write_o = link_write_q;
  assign link_cfg_write_index_o = link_write_index_q;
  assign link_cfg_write_data_o = link_write_cfg_q;

  // Object command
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
      cmd_q.write     <= cmd_value == ObjCmdWrite;
      cmd_q.obj       <= obj_idx_t'(obj_index_q);
      cmd_q.mode      <= obj_mode_q;
      cmd_q.count     <= obj_count_q;
      cmd_q.limit     <= obj_limit_q;
      cmd_q.threshold <= obj_threshold_q;
    end
  end

  assign obj_cmd_valid_o = cmd_state_q == CMD_SEND;
  assign obj_cmd_o       = cmd_q;

  // Monitor tick. The count restarts on every TICK_DIV write, and a divider of
  // 0 parks it at 0, where it never fires.
  assign tick_div_write  = write_en && reg_sel == SEL_TICK_DIV;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_left_q <= tick_div_t'(TickDivReset);
      tick_q      <= 1'b0;
    end else if (tick_div_write) begin
      tick_left_q <= write_data[TickDivWidth-1:0];
      tick_q      <= 1'b0;
    end else begin
      tick_q <= tick_left_q == tick_div_t'(1);
      if (tick_left_q == tick_div_t'(1)) begin
        tick_left_q <= tick_div_q;
      end else if (tick_left_q != '0) begin
        tick_left_q <= tick_left_q - tick_div_t'(1);
      end
    end
  end

  assign tick_o = tick_q;

  // Flush request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= write_bit0 && reg_sel == SEL_CTRL;
    end
  end

  assign flush_o = flush_q;

  // Error capture, lowest producer first
  always_comb begin
    err_any    = 1'b0;
    err_first  = err_i[0];
    err_number = '0;
    for (int i = NumErrSources - 1; i >= 0; i--) begin
      if (err_valid_i[i]) begin
        err_any   = 1'b1;
        err_first = err_i[i];
      end
      err_number = err_number + ErrSumWidth'(err_valid_i[i]);
    end
  end

  // A new error in the cycle VALID is cleared is captured, so none is missed
  assign err_info_clear = write_bit0 && reg_sel == SEL_ERR_INFO;
  assign err_capture    = err_any & (~err_valid_q | err_info_clear);
  assign err_valid_d    = err_capture | (err_valid_q & ~err_info_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_event_q <= '0;
    end else begin
      err_valid_q <= err_valid_d;
      if (err_capture) begin
        err_event_q <= err_first;
      end
    end
  end

  // Error count, saturating, cleared by any write with a byte enabled
  assign err_count_clear = write_en && reg_sel == SEL_ERR_COUNT && |apb_i.pstrb;
  assign err_count_base = err_count_clear ? '0 : err_count_q;
  assign err_sum = ErrSumWidth'(err_count_base) + err_number;
  assign err_count_d     = (err_sum > ErrSumWidth'({ErrCountWidth{1'b1}})) ? '1 :
      err_sum[ErrCountWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q <= '0;
    end else begin
      err_count_q <= err_count_d;
    end
  end

  // Interrupt status, a new error wins over a clear in the same cycle
  assign irq_error_clear = write_bit0 && reg_sel == SEL_IRQ_STATUS;
  assign irq_error_d = err_any | (irq_error_q & ~irq_error_clear);

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (write_en && reg_sel == SEL_IRQ_ENABLE) begin
      irq_enable_d = write_data[NumIrqs-1:0];
    end
  end

  // Threshold bits, a set from the engine wins over a clear in the same cycle
  always_comb begin
    thresh_set = '0;
    for (int unsigned i = 0; i < NumObjects; i++) begin
      thresh_set[i] = thresh_valid_i && thresh_obj_i == obj_idx_t'(i);
    end
  end

  always_comb begin
    thresh_clear = '0;
    if (write_en && reg_sel == SEL_THRESH_PEND) begin
      thresh_clear[ApbDataWidth*32'(thresh_index)+:ApbDataWidth] = apb_i.pwdata & write_mask;
    end
  end

  assign thresh_pend_d = thresh_set | (thresh_pend_q & ~thresh_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_error_q         <= 1'b0;
      irq_enable_q        <= '0;
      thresh_pend_q       <= '0;
      irq_error_out_q     <= 1'b0;
      irq_threshold_out_q <= 1'b0;
    end else begin
      irq_error_q         <= irq_error_d;
      irq_enable_q        <= irq_enable_d;
      thresh_pend_q       <= thresh_pend_d;
      irq_error_out_q     <= irq_error_d & irq_enable_d[0];
      irq_threshold_out_q <= |thresh_pend_d & irq_enable_d[1];
    end
  end

  assign irq_error_o     = irq_error_out_q;
  assign irq_threshold_o = irq_threshold_out_q;

  // PPROT and the reserved bits of LINK_CFG are ignored
  logic unused_bits;
  assign unused_bits = ^{
      apb_i.pprot,
      link_written.unused_31_20,
      link_written.unused_15_12,
      link_written.unused_7_6,
      link_written.unused_3_1
  };

`ifndef SYNTHESIS
  // The disable iff of every assertion samples the reset as data
  /* verilator lint_off SYNCASYNCNET */
  logic apb_wait;
  assign apb_wait = apb_setup | (apb_access & ~apb_o.pready);
  logic apb_setup_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_setup_q <= 1'b0;
    end else begin
      apb_setup_q <= apb_setup;
    end
  end

  // APB protocol
  `ASU_ASSERT_NEVER(ApbEnableWithoutSelect_A, apb_i.penable && !apb_i.psel)
  `ASU_ASSERT(ApbSetupThenAccess_A, apb_setup |=> apb_access)
  `ASU_ASSERT(ApbAccessAfterSetup_A, apb_access |-> $past(apb_wait))
  `ASU_ASSERT(ApbAddrStable_A, apb_access |-> $stable(apb_i.paddr) && $stable(apb_i.pwrite))
  `ASU_ASSERT(ApbDataStable_A, apb_access && apb_i.pwrite |-> $stable({apb_i.pwdata, apb_i.pstrb}))
  `ASU_ASSERT(ApbNoWaitState_A,
              apb_access && apb_setup_q && cmd_state_q == CMD_IDLE |-> apb_o.pready)
  `ASU_ASSERT_NEVER(ApbReadyDuringCommand_A, apb_o.pready && cmd_state_q != CMD_IDLE)
  `ASU_ASSERT_NEVER(ApbErrorWithoutReady_A, apb_o.pslverr && !apb_o.pready)
  `ASU_ASSERT_KNOWN(ApbReadyKnown_A, apb_o.pready)

  // Log and control
  `ASU_ASSERT_NEVER(ErrCountWrap_A, !err_count_clear && err_count_d < err_count_q)
  `ASU_ASSERT(FlushPulse_A, flush_o |=> !flush_o)
  `ASU_ASSERT(TickPulse_A, tick_o && tick_div_q > tick_div_t'(1) |=> !tick_o)

  // Object command handshake
  `ASU_ASSERT_HANDSHAKE(ObjCmdStable_A, obj_cmd_valid_o, obj_cmd_ready_i, obj_cmd_o)
  `ASU_ASSERT_KNOWN(ObjCmdValidKnown_A, obj_cmd_valid_o)
  `ASU_ASSERT(ObjCmdKnown_A, obj_cmd_valid_o |-> !$isunknown(obj_cmd_o))
  `ASU_ASSERT_NEVER(
      ObjCmdDoneUnexpected_A,
      obj_cmd_done_i && cmd_state_q != CMD_WAIT && !(obj_cmd_valid_o && obj_cmd_ready_i))
  `ASU_ASSERT(ObjCmdHeldByApb_A, cmd_state_q != CMD_IDLE |-> apb_access && apb_i.pwrite)

  // Cluster link
  logic link_members;
  assign link_members = link_cfg_write_data_o.mask[link_cfg_write_data_o.root] &&
      link_cfg_write_data_o.mask[cluster_id_i];
  logic [$bits(combined_idx_t)+$bits(link_cfg_t)-1:0] link_write_payload;
  assign link_write_payload = {link_cfg_write_index_o, link_cfg_write_data_o};

  `ASU_ASSERT(ClusterIdStable_A, $stable(cluster_id_i))
  `ASU_ASSERT(LinkWriteInAccess_A,
              link_cfg_write_o |-> apb_access && apb_o.pready && !apb_o.pslverr && apb_i.pwrite)
  `ASU_ASSERT(LinkWriteIndex_A, link_cfg_write_o |-> link_cfg_write_index_o == link_reg_index_o)
  `ASU_ASSERT(LinkWritePulse_A, link_cfg_write_o |=> !link_cfg_write_o)
  `ASU_ASSERT(LinkWriteMembers_A, link_cfg_write_o && link_cfg_write_data_o.enable |-> link_members)
  `ASU_ASSERT(LinkWriteKnown_A, link_cfg_write_o |-> !$isunknown(link_write_payload))

  `ASU_COVER(ErrCountSaturated_C, err_count_q == '1 && err_any)
  `ASU_COVER(CaptureOnClear_C, err_info_clear && err_any)
  `ASU_COVER(CommandWaits_C, obj_cmd_valid_o && !obj_cmd_ready_i)
  `ASU_COVER(ThresholdSetAndClear_C, |(thresh_set & thresh_clear))
  `ASU_COVER(ParityWriteAndDone_C, parity_inject_done_i && write_en && reg_sel == SEL_PARITY_INJECT)
  `ASU_COVER(LinkWriteRefused_C,
             apb_decide && apb_i.pwrite && reg_sel == SEL_LINK_CFG && link_write_refused)
  `ASU_COVER(LinkWritePartial_C, link_cfg_write_o && apb_i.pstrb != '1 && apb_i.pstrb != '0)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
