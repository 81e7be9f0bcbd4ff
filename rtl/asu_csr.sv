// APB4 register block with the configuration, flush control, error log,
// interrupts and the indirect object window. Address decode and read data are
// registered in the setup phase, so PREADY, PRDATA and PSLVERR all come from
// flops and a transfer ends in its first access cycle. An OBJ_CMD write holds
// PREADY low until the object engine reports it done, and a LINK_CFG write
// until asu_link reports it done.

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
    output logic        obj_cmd_valid_o,
    input  logic        obj_cmd_ready_i,
    output obj_cmd_t    obj_cmd_o,
    input  logic        obj_cmd_done_i,
    input  logic        obj_cmd_moved_i,
    input  obj_state_t  obj_cmd_state_i,
    input  logic        init_busy_i,
    input  logic        thresh_valid_i,
    input  obj_idx_t    thresh_obj_i,
    input  domain_t     thresh_domain_i,
    output logic        inject_arm_o,
    output ecc_inject_t inject_o,
    input  logic        inject_done_i,
    input  logic        corrected_valid_i,
    input  obj_idx_t    corrected_obj_i,

    // Software domains
    output domain_cfg_t                  dom_cfg_o,
    input  trk_cap_t    [NumDomains-1:0] trk_use_i,
    input  pool_cap_t   [NumDomains-1:0] pool_use_i,
    input  mon_cap_t    [NumDomains-1:0] mon_use_i,
    input  logic                         dom_err_valid_i,
    input  domain_t                      dom_err_domain_i,

    // Cluster link
    input  cluster_id_t   cluster_id_i,
    output combined_idx_t link_reg_index_o,
    input  link_cfg_t     link_reg_cfg_i,
    input  link_state_t   link_reg_state_i,
    output logic          link_cfg_write_o,
    output combined_idx_t link_cfg_write_index_o,
    output link_cfg_t     link_cfg_write_data_o,
    output link_cfg_t     link_cfg_write_keep_o,
    input  logic          link_cfg_write_done_i,
    input  logic          link_cfg_write_refused_i,

    // Monitor tick
    output logic tick_o,

    output logic                  irq_error_o,
    output logic [NumDomains-1:0] irq_threshold_o
);

  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned AddrHiWidth = AddrWidth - ApbDataWidth;
  localparam int unsigned ErrCountWidth = 16;
  localparam int unsigned ErrSumWidth = ErrCountWidth + unsigned'($clog2(NumErrSources + 1));
  localparam int unsigned ThreshPendIndexWidth = $clog2(NumThreshPendRegs);
  localparam int unsigned ErrCodeWidth = $bits(err_code_e);

  // IRQ_ENABLE bits. THRESHOLD is domain 0's, and the other domains follow
  // DOMAIN. CORRECTED is kept in asu_csr_ecc.
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqThreshold = 1;
  localparam int unsigned IrqDomain = 2;
  localparam int unsigned IrqThresholdOthers = 3;
  localparam int unsigned NumIrqEnables = IrqThresholdOthers + NumDomains - 1;
  localparam int unsigned IrqCorrected = NumIrqEnables;

  // IRQ_STATUS.CORRECTED
  localparam int unsigned IrqStatusCorrected = 3;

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
    logic [9:0]                 unused_31_22;
    tag_t                       tag;
    logic [2:0]                 unused_15_13;
    source_t                    source;
    logic [ErrLogCodeWidth-1:0] code;
    logic [2:0]                 unused_3_1;
    logic                       valid;
  } err_info_reg_t;

  localparam config_reg_t ConfigValue = '{
      log2_lines: 4'($clog2(NumOwnedLines)),
      log2_objects: 4'($clog2(NumObjects)),
      monitors: 8'(NumMonitors),
      waiters: 8'(NumWaiters),
      trackers: 8'(NumTrackers)
  };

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
    SEL_ECC,
    SEL_ERR_INFO,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_ERR_COUNT,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_OBJ,
    SEL_THRESH_PEND,
    SEL_LINK,
    SEL_DOMAIN
  } reg_sel_e;

  typedef logic [AddrWidth-1:LineOffsetWidth] mem_field_t;
  typedef logic [AddrWidth-1:ObjWindowOffsetWidth] obj_field_t;
  typedef logic [ErrSumWidth-1:0] err_sum_t;
  typedef logic [ThreshPendIndexWidth-1:0] thresh_index_t;
  typedef logic [NumObjects-1:0] obj_bits_t;
  typedef logic [NumIrqEnables-1:0] irq_bits_t;
  typedef logic [NumDomains-1:0] domain_bits_t;
  typedef logic [NumDomains+3:0] irq_status_t;
  typedef logic [TickDivWidth-1:0] tick_div_t;
  typedef word_t [NumThreshPendRegs-1:0] thresh_words_t;

  reg_sel_e      reg_sel;
  thresh_index_t thresh_index;
  logic          read_only;
  logic          apb_setup;
  logic          apb_access;
  logic          apb_decide;
  logic          apb_error;
  logic          write_en;
  logic          write_bit0;
  word_t         write_mask;
  word_t         write_data;
  word_t         read_data;

  // APB response registers
  logic          pready_q;
  logic          pslverr_q;
  word_t         prdata_q;

  // Configuration registers
  mem_field_t    mem_base_q;
  mem_field_t    mem_mask_q;
  obj_field_t    obj_base_q;
  quota_t        quota_q;
  tick_div_t     tick_div_q;
  logic          flush_q;

  // Object command window
  logic          obj_hit;
  logic          obj_refused;
  word_t         obj_read_data;
  logic          obj_start;
  logic          obj_busy;
  logic          obj_finish;
  logic          obj_load;

  // Link registers
  logic          link_hit;
  logic          link_read_only;
  word_t         link_read_data;
  logic          link_read_start;
  logic          link_read_cycle;
  logic          link_write_start;
  logic          link_write_pending;
  logic          link_write_cycle;
  logic          link_write_refused;

  // Domain registers
  logic          domain_hit;
  logic          domain_read_only;
  word_t         domain_read_data;

  // ECC registers and the shared command port
  logic          ecc_hit;
  logic          ecc_read_only;
  word_t         ecc_read_data;
  logic          command_valid;
  logic          command_ready;
  obj_cmd_t      command;
  logic          command_done;
  logic          corrected;
  logic          corrected_enable;
  logic          corrected_line_next;

  // Monitor tick
  tick_div_t     tick_left_q;
  logic          tick_q;
  logic          tick_div_write;

  // Error log
  logic          err_any;
  logic          err_capture;
  logic          err_info_clear;
  err_event_t    err_first;
  err_sum_t      err_number;
  err_sum_t      err_sum;
  logic          err_count_clear;
  err_count_t    err_count_base;
  err_count_t    err_count_d;
  err_count_t    err_count_q;
  logic          err_valid_d;
  logic          err_valid_q;
  err_event_t    err_event_q;

  // Interrupts
  logic          irq_error_clear;
  logic          irq_error_d;
  logic          irq_error_q;
  irq_bits_t     irq_enable_d;
  irq_bits_t     irq_enable_q;
  logic          irq_domain_clear;
  logic          irq_domain_d;
  logic          irq_domain_q;
  logic          irq_corrected_clear;
  irq_status_t   irq_status;
  logic          irq_error_out_d;
  logic          irq_error_out_q;
  domain_bits_t  irq_threshold_out_q;
  obj_bits_t     thresh_set;
  obj_bits_t     thresh_clear;
  obj_bits_t     thresh_moved;
  domain_bits_t  thresh_enable_d;
  domain_bits_t  thresh_domain_pend_d;
  domain_bits_t  thresh_domain_pend;
  obj_bits_t     thresh_pend_d;
  obj_bits_t     thresh_pend_q;
  thresh_words_t thresh_pend_words;

  always_comb begin
    reg_sel      = SEL_NONE;
    thresh_index = '0;
    case (apb_i.paddr)
      RegId:        reg_sel = SEL_ID;
      RegConfig:    reg_sel = SEL_CONFIG;
      RegCtrl:      reg_sel = SEL_CTRL;
      RegStatus:    reg_sel = SEL_STATUS;
      RegMemBaseLo: reg_sel = SEL_MEM_BASE_LO;
      RegMemBaseHi: reg_sel = SEL_MEM_BASE_HI;
      RegMemMaskLo: reg_sel = SEL_MEM_MASK_LO;
      RegMemMaskHi: reg_sel = SEL_MEM_MASK_HI;
      RegObjBaseLo: reg_sel = SEL_OBJ_BASE_LO;
      RegObjBaseHi: reg_sel = SEL_OBJ_BASE_HI;
      RegQuota:     reg_sel = SEL_QUOTA;
      RegTickDiv:   reg_sel = SEL_TICK_DIV;
      RegErrInfo:   reg_sel = SEL_ERR_INFO;
      RegErrAddrLo: reg_sel = SEL_ERR_ADDR_LO;
      RegErrAddrHi: reg_sel = SEL_ERR_ADDR_HI;
      RegErrCount:  reg_sel = SEL_ERR_COUNT;
      RegIrqStatus: reg_sel = SEL_IRQ_STATUS;
      RegIrqEnable: reg_sel = SEL_IRQ_ENABLE;
      default: begin
        for (int unsigned k = 0; k < NumThreshPendRegs; k++) begin
          if (apb_i.paddr == RegThreshPend0 + ApbAddrWidth'(4 * k)) begin
            reg_sel      = SEL_THRESH_PEND;
            thresh_index = ThreshPendIndexWidth'(k);
          end
        end
        if (obj_hit) begin
          reg_sel = SEL_OBJ;
        end
        if (link_hit) begin
          reg_sel = SEL_LINK;
        end
        if (domain_hit) begin
          reg_sel = SEL_DOMAIN;
        end
        if (ecc_hit) begin
          reg_sel = SEL_ECC;
        end
      end
    endcase
  end

  assign read_only = reg_sel inside {SEL_ID, SEL_CONFIG, SEL_STATUS, SEL_ERR_ADDR_LO,
                                     SEL_ERR_ADDR_HI} || (reg_sel == SEL_LINK && link_read_only) ||
      (reg_sel == SEL_DOMAIN && domain_read_only) || (reg_sel == SEL_ECC && ecc_read_only);

  assign apb_error = (reg_sel == SEL_NONE) || (apb_i.pwrite && (read_only || obj_refused));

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
  assign irq_status = {thresh_domain_pend, corrected, irq_domain_q, |thresh_pend_q, irq_error_q};

  always_comb begin
    for (int unsigned k = 0; k < NumThreshPendRegs; k++) begin
      thresh_pend_words[k] = thresh_pend_q[ApbDataWidth*k+:ApbDataWidth];
    end
  end

  always_comb begin
    status_reg_t   status;
    err_info_reg_t err_info;

    status            = '0;
    status.idle       = idle_i;
    status.flush_busy = flush_busy_i;
    status.init_busy  = init_busy_i;

    err_info          = '0;
    err_info.valid    = err_valid_q;
    err_info.code     = err_event_q.code[ErrLogCodeWidth-1:0];
    err_info.source   = err_event_q.source;
    err_info.tag      = err_event_q.tag;

    read_data         = '0;
    case (reg_sel)
      SEL_ID:          read_data = AsuIdValue;
      SEL_CONFIG:      read_data = ConfigValue;
      SEL_CTRL:        read_data[0] = flush_busy_i;
      SEL_STATUS:      read_data = status;
      SEL_MEM_BASE_LO: read_data[31:LineOffsetWidth] = mem_base_q[31:LineOffsetWidth];
      SEL_MEM_BASE_HI: read_data[AddrHiWidth-1:0] = mem_base_q[AddrWidth-1:32];
      SEL_MEM_MASK_LO: read_data[31:LineOffsetWidth] = mem_mask_q[31:LineOffsetWidth];
      SEL_MEM_MASK_HI: read_data[AddrHiWidth-1:0] = mem_mask_q[AddrWidth-1:32];
      SEL_OBJ_BASE_LO: read_data[31:ObjWindowOffsetWidth] = obj_base_q[31:ObjWindowOffsetWidth];
      SEL_OBJ_BASE_HI: read_data[AddrHiWidth-1:0] = obj_base_q[AddrWidth-1:32];
      SEL_QUOTA:       read_data[QuotaWidth-1:0] = quota_q;
      SEL_TICK_DIV:    read_data[TickDivWidth-1:0] = tick_div_q;
      SEL_ERR_INFO:    read_data = err_info;
      SEL_ERR_ADDR_LO: read_data = err_event_q.addr[31:0];
      SEL_ERR_ADDR_HI: read_data[AddrHiWidth-1:0] = err_event_q.addr[AddrWidth-1:32];
      SEL_ERR_COUNT:   read_data[ErrCountWidth-1:0] = err_count_q;
      SEL_IRQ_STATUS:  read_data[$bits(irq_status_t)-1:0] = irq_status;
      SEL_IRQ_ENABLE:  read_data[IrqCorrected:0] = {corrected_enable, irq_enable_q};
      SEL_OBJ:         read_data = obj_read_data;
      SEL_THRESH_PEND: read_data = thresh_pend_words[thresh_index];
      SEL_LINK:        read_data = link_read_data;
      SEL_DOMAIN:      read_data = domain_read_data;
      SEL_ECC:         read_data = ecc_read_data;
      default:         read_data = '0;
    endcase
  end

  // APB response, decided in the setup phase. A transfer whose setup phase
  // fell in our reset is decided in its first access cycle instead and ends
  // one cycle later, so a reset of this block alone never hangs the bus.
  // An object command keeps PREADY low until the engine is done with it, and
  // a LINK_CFG write until asu_link reports it written or refused.
  assign apb_decide = apb_setup |
      (apb_access & ~pready_q & ~obj_busy & ~link_write_pending & ~link_read_cycle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= (apb_decide & ~obj_start & ~link_write_start & ~link_read_start) | obj_finish |
          link_write_cycle | link_read_cycle;
      pslverr_q <= (apb_decide & apb_error) | (link_write_cycle & link_write_refused);
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_decide) begin
      prdata_q <= apb_i.pwrite ? '0 : read_data;
    end else if (link_read_cycle) begin
      prdata_q <= read_data;
    end
  end

  assign apb_o.pready  = pready_q;
  assign apb_o.pslverr = pslverr_q;
  assign apb_o.prdata  = prdata_q;

  // Configuration registers. As in the object window, a write gives way to an
  // OBJ_CMD READ that loads the window in the same cycle. Only a master that
  // breaks APB can bring the two together, because the bus is held through
  // every command.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_base_q <= '0;
      mem_mask_q <= '0;
      obj_base_q <= '1;
      quota_q    <= quota_t'(QuotaReset);
      tick_div_q <= tick_div_t'(TickDivReset);
    end else if (write_en && !obj_load) begin
      case (reg_sel)
        SEL_MEM_BASE_LO: mem_base_q[31:LineOffsetWidth] <= write_data[31:LineOffsetWidth];
        SEL_MEM_BASE_HI: mem_base_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_MEM_MASK_LO: mem_mask_q[31:LineOffsetWidth] <= write_data[31:LineOffsetWidth];
        SEL_MEM_MASK_HI: mem_mask_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_OBJ_BASE_LO: obj_base_q[31:ObjWindowOffsetWidth] <= write_data[31:ObjWindowOffsetWidth];
        SEL_OBJ_BASE_HI: obj_base_q[AddrWidth-1:32] <= write_data[AddrHiWidth-1:0];
        SEL_QUOTA: quota_q <= write_data[QuotaWidth-1:0];
        SEL_TICK_DIV: tick_div_q <= write_data[TickDivWidth-1:0];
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

  // Link registers
  asu_csr_link u_link (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .apb_i                   (apb_i),
      .decide_i                (apb_decide),
      .hit_o                   (link_hit),
      .read_only_o             (link_read_only),
      .read_data_o             (link_read_data),
      .read_start_o            (link_read_start),
      .read_cycle_o            (link_read_cycle),
      .write_start_o           (link_write_start),
      .write_pending_o         (link_write_pending),
      .write_cycle_o           (link_write_cycle),
      .write_refused_o         (link_write_refused),
      .cluster_id_i            (cluster_id_i),
      .link_reg_index_o        (link_reg_index_o),
      .link_reg_cfg_i          (link_reg_cfg_i),
      .link_reg_state_i        (link_reg_state_i),
      .link_cfg_write_o        (link_cfg_write_o),
      .link_cfg_write_index_o  (link_cfg_write_index_o),
      .link_cfg_write_data_o   (link_cfg_write_data_o),
      .link_cfg_write_keep_o   (link_cfg_write_keep_o),
      .link_cfg_write_done_i   (link_cfg_write_done_i),
      .link_cfg_write_refused_i(link_cfg_write_refused_i)
  );

  // Object command window
  asu_csr_obj u_obj (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_i          (apb_i),
      .decide_i       (apb_decide),
      .write_i        (write_en && reg_sel == SEL_OBJ),
      .write_data_i   (write_data),
      .hit_o          (obj_hit),
      .refused_o      (obj_refused),
      .read_data_o    (obj_read_data),
      .start_o        (obj_start),
      .busy_o         (obj_busy),
      .finish_o       (obj_finish),
      .load_o         (obj_load),
      .obj_cmd_valid_o(command_valid),
      .obj_cmd_ready_i(command_ready),
      .obj_cmd_o      (command),
      .obj_cmd_done_i (command_done),
      .obj_cmd_state_i(obj_cmd_state_i)
  );

  // ECC registers, patrol scrub and the command port
  asu_csr_ecc u_ecc (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .addr_i                  (apb_i.paddr),
      .wdata_i                 (apb_i.pwdata),
      .strb_i                  (apb_i.pstrb),
      .write_i                 (write_en && reg_sel == SEL_ECC),
      .hit_o                   (ecc_hit),
      .read_only_o             (ecc_read_only),
      .read_data_o             (ecc_read_data),
      .corrected_clear_i       (irq_corrected_clear),
      .corrected_enable_write_i(write_en && reg_sel == SEL_IRQ_ENABLE),
      .corrected_enable_i      (write_data[IrqCorrected]),
      .corrected_o             (corrected),
      .corrected_enable_o      (corrected_enable),
      .corrected_line_next_o   (corrected_line_next),
      .tick_i                  (tick_q),
      .command_valid_i         (command_valid),
      .command_busy_i          (obj_busy),
      .command_i               (command),
      .command_ready_o         (command_ready),
      .command_done_o          (command_done),
      .obj_cmd_valid_o         (obj_cmd_valid_o),
      .obj_cmd_ready_i         (obj_cmd_ready_i),
      .obj_cmd_o               (obj_cmd_o),
      .obj_cmd_done_i          (obj_cmd_done_i),
      .inject_arm_o            (inject_arm_o),
      .inject_o                (inject_o),
      .inject_done_i           (inject_done_i),
      .corrected_valid_i       (corrected_valid_i),
      .corrected_obj_i         (corrected_obj_i)
  );

  // Monitor tick. The count restarts on every TICK_DIV write, and a divider of
  // 0 parks it at 0, where it never fires.
  assign tick_div_write = write_en && reg_sel == SEL_TICK_DIV;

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
  assign irq_domain_clear = write_en && reg_sel == SEL_IRQ_STATUS && apb_i.pstrb[0] &&
      apb_i.pwdata[IrqDomain];
  assign irq_domain_d = dom_err_valid_i | (irq_domain_q & ~irq_domain_clear);
  assign irq_corrected_clear = write_en && reg_sel == SEL_IRQ_STATUS && apb_i.pstrb[0] &&
      apb_i.pwdata[IrqStatusCorrected];

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (write_en && reg_sel == SEL_IRQ_ENABLE) begin
      irq_enable_d = write_data[NumIrqEnables-1:0];
    end
  end

  // Threshold bits, a set from the engine wins over a clear in the same cycle.
  // An OBJ_CMD WRITE that moves the object to another domain clears its bit
  // even against a set, because the engine reports the crossing of an earlier
  // operation no later than the command's done, and that crossing belongs to
  // the old domain.
  always_comb begin
    thresh_set = '0;
    for (int unsigned i = 0; i < NumObjects; i++) begin
      thresh_set[i] = thresh_valid_i && thresh_obj_i == obj_idx_t'(i);
    end
  end

  assign thresh_moved = obj_bits_t'(obj_cmd_moved_i) << command.obj;

  always_comb begin
    thresh_clear = '0;
    if (write_en && reg_sel == SEL_THRESH_PEND) begin
      thresh_clear[ApbDataWidth*32'(thresh_index)+:ApbDataWidth] = apb_i.pwdata & write_mask;
    end
  end

  assign thresh_pend_d = (thresh_set | (thresh_pend_q & ~thresh_clear)) & ~thresh_moved;

  // Interrupt lines
  assign irq_error_out_d = (irq_error_d & irq_enable_d[IrqError]) |
      (irq_domain_d & irq_enable_d[IrqDomain]) | corrected_line_next;
  assign thresh_enable_d = {
    irq_enable_d[NumIrqEnables-1:IrqThresholdOthers], irq_enable_d[IrqThreshold]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_error_q         <= 1'b0;
      irq_enable_q        <= '0;
      thresh_pend_q       <= '0;
      irq_domain_q        <= 1'b0;
      irq_error_out_q     <= 1'b0;
      irq_threshold_out_q <= '0;
    end else begin
      irq_error_q         <= irq_error_d;
      irq_enable_q        <= irq_enable_d;
      thresh_pend_q       <= thresh_pend_d;
      irq_domain_q        <= irq_domain_d;
      irq_error_out_q     <= irq_error_out_d;
      irq_threshold_out_q <= thresh_domain_pend_d & thresh_enable_d;
    end
  end

  assign irq_error_o     = irq_error_out_q;
  assign irq_threshold_o = irq_threshold_out_q;

  // Domain registers and the threshold tags
  asu_csr_domain u_domain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .addr_i            (apb_i.paddr),
      .wdata_i           (apb_i.pwdata),
      .strb_i            (apb_i.pstrb),
      .write_i           (write_en && reg_sel == SEL_DOMAIN),
      .hit_o             (domain_hit),
      .read_only_o       (domain_read_only),
      .read_data_o       (domain_read_data),
      .dom_cfg_o         (dom_cfg_o),
      .trk_use_i         (trk_use_i),
      .pool_use_i        (pool_use_i),
      .mon_use_i         (mon_use_i),
      .dom_err_valid_i   (dom_err_valid_i),
      .dom_err_domain_i  (dom_err_domain_i),
      .thresh_set_i      (thresh_set),
      .thresh_domain_i   (thresh_domain_i),
      .thresh_pend_i     (thresh_pend_d),
      .domain_pend_next_o(thresh_domain_pend_d),
      .domain_pend_o     (thresh_domain_pend)
  );

  // PPROT is ignored, and the log drops the code bit that only ERR_DOMAIN sets
  logic unused_bits;
  assign unused_bits = ^{apb_i.pprot, err_event_q.code[ErrCodeWidth-1:ErrLogCodeWidth]};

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
  `ASU_ASSERT(
      ApbNoWaitState_A,
      apb_access && apb_setup_q && !obj_busy && !link_write_pending && !link_read_cycle |-> apb_o.pready)
  `ASU_ASSERT_NEVER(ApbReadyDuringCommand_A, apb_o.pready && obj_busy)
  `ASU_ASSERT_NEVER(ApbErrorWithoutReady_A, apb_o.pslverr && !apb_o.pready)
  `ASU_ASSERT_KNOWN(ApbReadyKnown_A, apb_o.pready)

  // Log and control
  `ASU_ASSERT_NEVER(ErrCountWrap_A, !err_count_clear && err_count_d < err_count_q)
  `ASU_ASSERT(FlushPulse_A, flush_o |=> !flush_o)
  `ASU_ASSERT(TickPulse_A, tick_o && tick_div_q > tick_div_t'(1) |=> !tick_o)

  // Link write: wait states, then the end of the transfer
  `ASU_ASSERT(LinkWriteWaits_A, link_write_pending |-> apb_access && !apb_o.pready)
  `ASU_ASSERT(LinkWriteEnds_A, link_write_cycle |=> apb_o.pready)
  `ASU_ASSERT(LinkWriteRefused_A, link_write_cycle && link_write_refused |=> apb_o.pslverr)
  `ASU_ASSERT(LinkWriteTaken_A, link_write_cycle && !link_write_refused |=> !apb_o.pslverr)
  `ASU_ASSERT_NEVER(LinkWriteDuringCommand_A, link_write_pending && obj_busy)

  // Domains
  logic err_domain_seen;
  always_comb begin
    err_domain_seen = 1'b0;
    for (int i = 0; i < NumErrSources; i++) begin
      err_domain_seen |= err_valid_i[i] && err_i[i].code == ERR_DOMAIN;
    end
  end

  domain_bits_t thresh_enable_q;
  assign thresh_enable_q = {
    irq_enable_q[NumIrqEnables-1:IrqThresholdOthers], irq_enable_q[IrqThreshold]
  };

  logic move_crossing;
  assign move_crossing = obj_cmd_moved_i && thresh_valid_i && thresh_obj_i == command.obj;

  logic error_line;
  assign error_line = (irq_error_q && irq_enable_q[IrqError]) ||
      (irq_domain_q && irq_enable_q[IrqDomain]) || (corrected && corrected_enable);

  `ASU_ASSERT_NEVER(ErrDomainLogged_A, err_domain_seen)
  `ASU_ASSERT(MoveWithWriteDone_A, obj_cmd_moved_i |-> obj_finish && command.write)
  `ASU_ASSERT(CrossingBeforeMove_A, move_crossing |-> thresh_domain_i != command.domain)
  `ASU_ASSERT_NEVER(ThresholdLineWithoutEnable_A, |(irq_threshold_o & ~thresh_enable_q))
  `ASU_ASSERT_NEVER(ThresholdLineWithoutPending_A, |(irq_threshold_o & ~thresh_domain_pend))
  `ASU_ASSERT(ErrorLine_A, irq_error_o == error_line)
  `ASU_ASSERT_KNOWN(MovedKnown_A, obj_cmd_moved_i)

  `ASU_COVER(ErrCountSaturated_C, err_count_q == '1 && err_any)
  `ASU_COVER(CaptureOnClear_C, err_info_clear && err_any)
  `ASU_COVER(ThresholdSetAndClear_C, |(thresh_set & thresh_clear))
  `ASU_COVER(DomainInterrupt_C, irq_error_o && !irq_error_q)
  `ASU_COVER(DomainSetAndClear_C, dom_err_valid_i && irq_domain_clear)
  `ASU_COVER(MoveClearsPending_C, |(thresh_moved & thresh_pend_q))
  `ASU_COVER(MoveAgainstCrossing_C, |(thresh_moved & thresh_set))

  for (genvar d = 0; d < NumDomains; d++) begin : gen_threshold_lines
    `ASU_COVER(ThresholdLine_C, irq_threshold_o[d])
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
