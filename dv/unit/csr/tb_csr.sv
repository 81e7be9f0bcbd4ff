// Unit testbench of asu_csr

module tb_csr;
  import asu_pkg::*;

  localparam int unsigned NumErrSources = 5;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxReportedErrors = 20;

  // Offsets and values as the register map gives them
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffConfig = 12'h004;
  localparam logic [11:0] OffCtrl = 12'h008;
  localparam logic [11:0] OffStatus = 12'h00c;
  localparam logic [11:0] OffMemBaseLo = 12'h010;
  localparam logic [11:0] OffMemBaseHi = 12'h014;
  localparam logic [11:0] OffMemMaskLo = 12'h018;
  localparam logic [11:0] OffMemMaskHi = 12'h01c;
  localparam logic [11:0] OffObjBaseLo = 12'h020;
  localparam logic [11:0] OffObjBaseHi = 12'h024;
  localparam logic [11:0] OffQuota = 12'h028;
  localparam logic [11:0] OffTickDiv = 12'h02c;
  localparam logic [11:0] OffEccInject = 12'h030;
  localparam logic [11:0] OffErrInfo = 12'h040;
  localparam logic [11:0] OffErrAddrLo = 12'h044;
  localparam logic [11:0] OffErrAddrHi = 12'h048;
  localparam logic [11:0] OffErrCount = 12'h04c;
  localparam logic [11:0] OffIrqStatus = 12'h050;
  localparam logic [11:0] OffIrqEnable = 12'h054;
  localparam logic [11:0] OffObjIndex = 12'h060;
  localparam logic [11:0] OffObjMode = 12'h064;
  localparam logic [11:0] OffObjCount = 12'h068;
  localparam logic [11:0] OffObjLimit = 12'h06c;
  localparam logic [11:0] OffObjThreshold = 12'h070;
  localparam logic [11:0] OffObjCmd = 12'h074;
  localparam logic [11:0] OffObjRing = 12'h078;
  localparam logic [11:0] OffThreshPend = 12'h100;
  localparam logic [11:0] OffClusterId = 12'h034;
  localparam logic [11:0] OffLinkCfg = 12'h200;
  localparam logic [11:0] OffLinkState = 12'h240;
  localparam int unsigned LinkEntries = 16;
  localparam logic [31:0] LinkCfgFields = 32'h000f_0f31;
  localparam int unsigned RingSizeMax = 65535;
  localparam logic [11:0] OffSrcDomain = 12'h080;
  localparam logic [11:0] OffDmaDomain = 12'h088;
  localparam logic [11:0] OffDomainLimit = 12'h090;
  localparam logic [11:0] OffDomainUse = 12'h0a0;
  localparam logic [11:0] OffDomainViolation = 12'h0b0;
  localparam int unsigned Domains = 4;
  localparam logic [31:0] DomainLimitFields = 32'h003f_3f7f;
  localparam logic [11:0] OffEccCount = 12'h0c0;
  localparam logic [11:0] OffEccLast = 12'h0c4;
  localparam logic [11:0] OffScrub = 12'h0c8;
  localparam logic [31:0] EccInjectFields = 32'h007f_7f07;
  localparam int unsigned CheckBit0 = 116;

  // 32 trackers, 64 waiters, 8 lines, and 32 monitors with 256 objects or
  // 8 monitors with 64 objects
`ifdef ASU_REDUCED
  localparam int unsigned BuiltObjects = 64;
  localparam logic [31:0] ConfigExpected = 32'h3608_4020;
  localparam logic [31:0] DomainLimitReset = 32'h0020_0840;
`else
  localparam int unsigned BuiltObjects = 256;
  localparam logic [31:0] ConfigExpected = 32'h3820_4020;
  localparam logic [31:0] DomainLimitReset = 32'h0020_2040;
`endif
  localparam int unsigned ThreshPendRegs = BuiltObjects / 32;
  localparam int unsigned CmdWaitLimit = 1000;
  localparam logic [31:0] IdExpected = 32'h4153_5510;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] mask;
    logic [31:0] reset;
  } plain_reg_t;

  // Plain read-write registers: offset, writable bits, reset value
  localparam int unsigned NumPlainRegs = 23;
  localparam int unsigned PlainTickDiv = 7;
  localparam int unsigned PlainEccInject = 8;
  localparam int unsigned PlainIrqEnable = 9;
  localparam int unsigned PlainObjIndex = 10;
  localparam int unsigned PlainObjMode = 11;
  localparam int unsigned PlainObjCount = 12;
  localparam int unsigned PlainObjLimit = 13;
  localparam int unsigned PlainObjThreshold = 14;
  localparam int unsigned PlainObjRing = 15;
  localparam int unsigned PlainSrcDomain = 16;
  localparam int unsigned PlainDmaDomain = 18;
  localparam int unsigned PlainDomainLimit = 19;
  plain_reg_t plain_regs[NumPlainRegs] = '{
      '{OffMemBaseLo, 32'hffff_ffc0, 32'h0},
      '{OffMemBaseHi, 32'h0000_00ff, 32'h0},
      '{OffMemMaskLo, 32'hffff_ffc0, 32'h0},
      '{OffMemMaskHi, 32'h0000_00ff, 32'h0},
      '{OffObjBaseLo, 32'hffff_f800, 32'hffff_f800},
      '{OffObjBaseHi, 32'h0000_00ff, 32'h0000_00ff},
      '{OffQuota, 32'h0000_003f, 32'h4},
      '{OffTickDiv, 32'h0000_ffff, 32'd64},
      '{OffEccInject, EccInjectFields, 32'h0},
      '{OffIrqEnable, 32'h0000_007f, 32'h0},
      '{OffObjIndex, 32'h0000_00ff, 32'h0},
      '{OffObjMode, 32'h0000_0307, 32'h0},
      '{OffObjCount, 32'hffff_ffff, 32'h0},
      '{OffObjLimit, 32'hffff_ffff, 32'h0},
      '{OffObjThreshold, 32'hffff_ffff, 32'h0},
      '{OffObjRing, 32'h0000_ffff, 32'h0},
      '{OffSrcDomain, 32'hffff_ffff, 32'h0},
      '{OffSrcDomain + 12'h4, 32'hffff_ffff, 32'h0},
      '{OffDmaDomain, 32'hffff_ffff, 32'h0},
      '{OffDomainLimit, DomainLimitFields, DomainLimitReset},
      '{OffDomainLimit + 12'h4, DomainLimitFields, DomainLimitReset},
      '{OffDomainLimit + 12'h8, DomainLimitFields, DomainLimitReset},
      '{OffDomainLimit + 12'hc, DomainLimitFields, DomainLimitReset}
  };

  import "DPI-C" function int asu_header_value(
    input string name,
    output longint unsigned value
  );
  import "DPI-C" function int asu_header_entries();

  // DUT ports
  logic                              clk;
  logic                              rst_n;
  apb_req_t                          apb;
  apb_rsp_t                          apb_rsp;
  csr_cfg_t                          cfg;
  logic                              flush;
  logic                              flush_busy;
  logic                              idle;
  logic          [NumErrSources-1:0] err_valid;
  err_event_t    [NumErrSources-1:0] err_events;
  logic                              irq_error;
  logic          [      Domains-1:0] irq_threshold;
  logic                              cmd_valid;
  logic                              cmd_ready;
  obj_cmd_t                          cmd;
  logic                              cmd_done;
  obj_state_t                        cmd_state;
  logic                              init_busy;
  logic                              thresh_valid;
  obj_idx_t                          thresh_obj;
  logic                              inject_arm;
  ecc_inject_t                       inject;
  logic                              inject_done;
  logic                              corrected_valid;
  obj_idx_t                          corrected_obj;
  logic                              tick;
  cluster_id_t                       cluster_id;
  combined_idx_t                     link_reg_index;
  link_cfg_t                         link_reg_cfg;
  link_state_t                       link_reg_state;
  logic                              link_write;
  combined_idx_t                     link_write_index;
  link_cfg_t                         link_write_data;
  link_cfg_t                         link_write_keep;
  logic                              link_write_done;
  logic                              link_write_refused;
  logic                              cmd_moved;
  domain_t                           thresh_domain;
  logic                              thresh_valid_in;
  obj_idx_t                          thresh_obj_in;
  domain_t                           thresh_domain_in;
  domain_cfg_t                       dom_cfg;
  trk_cap_t      [   NumDomains-1:0] trk_use;
  pool_cap_t     [   NumDomains-1:0] pool_use;
  mon_cap_t      [   NumDomains-1:0] mon_use;
  logic                              dom_err_valid;
  domain_t                           dom_err_domain;

  asu_csr #(
      .NumErrSources(NumErrSources)
  ) dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .apb_i                   (apb),
      .apb_o                   (apb_rsp),
      .cfg_o                   (cfg),
      .flush_o                 (flush),
      .flush_busy_i            (flush_busy),
      .idle_i                  (idle),
      .err_valid_i             (err_valid),
      .err_i                   (err_events),
      .obj_cmd_valid_o         (cmd_valid),
      .obj_cmd_ready_i         (cmd_ready),
      .obj_cmd_o               (cmd),
      .obj_cmd_done_i          (cmd_done),
      .obj_cmd_moved_i         (cmd_moved),
      .obj_cmd_state_i         (cmd_state),
      .init_busy_i             (init_busy),
      .thresh_valid_i          (thresh_valid_in),
      .thresh_obj_i            (thresh_obj_in),
      .thresh_domain_i         (thresh_domain_in),
      .inject_arm_o            (inject_arm),
      .inject_o                (inject),
      .inject_done_i           (inject_done),
      .corrected_valid_i       (corrected_valid),
      .corrected_obj_i         (corrected_obj),
      .dom_cfg_o               (dom_cfg),
      .trk_use_i               (trk_use),
      .pool_use_i              (pool_use),
      .mon_use_i               (mon_use),
      .dom_err_valid_i         (dom_err_valid),
      .dom_err_domain_i        (dom_err_domain),
      .cluster_id_i            (cluster_id),
      .link_reg_index_o        (link_reg_index),
      .link_reg_cfg_i          (link_reg_cfg),
      .link_reg_state_i        (link_reg_state),
      .link_cfg_write_o        (link_write),
      .link_cfg_write_index_o  (link_write_index),
      .link_cfg_write_data_o   (link_write_data),
      .link_cfg_write_keep_o   (link_write_keep),
      .link_cfg_write_done_i   (link_write_done),
      .link_cfg_write_refused_i(link_write_refused),
      .tick_o                  (tick),
      .irq_error_o             (irq_error),
      .irq_threshold_o         (irq_threshold)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  string                test_name;
  int unsigned          seed;
  int                   error_count;
  longint               cycle;

  // Stimulus knobs
  int unsigned          err_pct;
  int unsigned          idle_pct;
  int unsigned          busy_pct;
  bit                   err_random;
  int unsigned          cmd_ready_pct;
  int unsigned          cmd_latency_max;
  int unsigned          cmd_latency_min;
  int unsigned          thresh_pct;
  int unsigned          inject_done_pct;
  int unsigned          corrected_pct;
  int unsigned          sweep_cycles;
  bit                   thresh_manual;
  bit                   parity_manual;
  bit                   manual_thresh_valid;
  obj_idx_t             manual_thresh_obj;
  bit                   manual_inject_done;
  int unsigned          link_state_pct;
  int unsigned          link_abort_pct;
  int unsigned          dom_err_pct;
  bit                   use_random;
  bit                   cross_at_done;

  // Reference model of the register map
  logic          [31:0] m_plain             [NumPlainRegs];
  int                   m_violation         [     Domains];
  bit                   m_irq_domain;
  bit                   m_err_valid;
  err_event_t           m_err_event;
  int                   m_err_count;
  bit                   m_irq_error;
  bit                   m_flush;
  bit                   m_setup_seen;
  logic          [31:0] m_read_expect;
  bit                   m_slverr_expect;
  int                   flush_pulses;
  int                   flush_busy_left;
  bit                   flush_busy_extra;

  // Model of the object command window and threshold bits
  bit                   m_pend              [BuiltObjects];
  domain_t              m_tag               [BuiltObjects];
  int                   m_cmd_phase;
  obj_cmd_t             m_cmd_expect;
  bit                   m_cmd_sent;
  int                   m_tick_edges;
  int                   m_tick_period;
  int                   cmds_read;
  int                   cmds_written;
  int                   ticks_seen;

  // Model of the ECC registers, the patrol scrub and the command port. The
  // port is free, carries the OBJ_CMD or carries the scrub, from the offer
  // to the engine's done.
  typedef enum {
    PORT_FREE,
    PORT_COMMAND,
    PORT_SCRUB
  } port_owner_e;

  int                   m_ecc_count;
  int                   m_ecc_last;
  bit                   m_corrected;
  bit                   m_scrub_enable;
  int                   m_scrub_interval;
  int                   m_scrub_ticks;
  bit                   m_scrub_pending;
  int                   m_scrub_next;
  bit                   m_scrub_taken;
  port_owner_e          m_port;
  int                   m_scrubs_before_command;
  int                   scrubs_due;
  int                   scrubs_dropped;
  int                   scrubs_taken;
  int                   scrubs_done;
  int                   scrub_objects       [$];
  longint               scrub_take_cycles   [$];
  longint               command_take_cycle;
  longint               command_done_cycle;
  longint               scrub_done_cycle;

  // Model of the link table writes: 1 from the setup phase to the write
  // cycle and 5 in the cycle of the answer, both with PREADY low, then 2
  // until the transfer ends
  int                   m_link_phase;
  combined_idx_t        m_link_index;

  // Object engine stub: its own record per object and the command in service
  obj_state_t           stub_objects        [BuiltObjects];
  bit                   stub_busy;
  int                   stub_wait;
  obj_cmd_t             stub_cmd;
  int                   sweep_left;
  bit                   stub_churn;
  bit                   stub_moved;
  domain_t              stub_old_domain;
  obj_idx_t             move_obj;
  domain_t              move_old_domain;
  bit                   stub_cross;
  int                   moves;

  // Link table stub: the configuration as the write port leaves it and the
  // state as the bench drives it. An abort request clears one entry's enable,
  // as asu_link does when a combined barrier is aborted.
  link_cfg_t            link_table          [ LinkEntries];
  link_state_t          link_states         [ LinkEntries];
  bit                   abort_request;
  combined_idx_t        abort_index;
  bit                   state_request;
  combined_idx_t        state_index;
  link_state_t          state_value;
  int                   link_writes;
  combined_idx_t        last_write_index;
  link_cfg_t            last_write_cfg;

  // Reports

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= MaxReportedErrors) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Reference model

  function automatic int plain_index(logic [11:0] offset);
    foreach (plain_regs[i]) if (plain_regs[i].offset == offset) return i;
    return -1;
  endfunction

  function automatic bit is_thresh_pend(logic [11:0] offset);
    return offset >= OffThreshPend && offset < OffThreshPend + 12'(4 * ThreshPendRegs) &&
        offset[1:0] == 2'b00;
  endfunction

  function automatic bit is_link_cfg(logic [11:0] offset);
    return offset >= OffLinkCfg && offset < OffLinkCfg + 12'(4 * LinkEntries) &&
        offset[1:0] == 2'b00;
  endfunction

  function automatic bit is_link_state(logic [11:0] offset);
    return offset >= OffLinkState && offset < OffLinkState + 12'(4 * LinkEntries) &&
        offset[1:0] == 2'b00;
  endfunction

  function automatic combined_idx_t link_entry(logic [11:0] offset);
    return combined_idx_t'(offset[11:2]);
  endfunction

  // DOMAIN_USE[d] and DOMAIN_VIOLATION[d], one word per domain
  function automatic bit is_domain_reg(logic [11:0] offset, logic [11:0] base);
    return offset >= base && offset < base + 12'(4 * Domains) && offset[1:0] == 2'b00;
  endfunction

  function automatic int domain_index(logic [11:0] offset);
    return int'(offset[3:2]);
  endfunction

  function automatic bit is_read_only(logic [11:0] offset);
    return offset inside {OffId, OffConfig, OffStatus, OffErrAddrLo, OffErrAddrHi, OffClusterId,
                          OffEccLast} ||
        is_link_state(offset) || is_domain_reg(offset, OffDomainUse);
  endfunction

  function automatic bit is_mapped(logic [11:0] offset);
    return plain_index(offset) >= 0 || is_read_only(offset) || is_thresh_pend(offset) ||
        is_link_cfg(offset) || is_domain_reg(offset, OffDomainViolation) ||
        offset inside {OffCtrl, OffErrInfo, OffErrCount, OffIrqStatus, OffObjCmd, OffEccCount,
                       OffScrub};
  endfunction

  // DOMAIN_LIMIT and DOMAIN_USE: POOL [6:0], MONITOR [13:8], TRACKER [21:16]
  function automatic logic [31:0] caps_word(trk_cap_t tracker, mon_cap_t monitor, pool_cap_t pool);
    return {10'b0, tracker, 2'b0, monitor, 1'b0, pool};
  endfunction

  function automatic logic [31:0] use_word(int d);
    return caps_word(trk_use[d], mon_use[d], pool_use[d]);
  endfunction

  // IRQ_STATUS bit 4 + d: a pending bit of domain d is set
  function automatic logic [Domains-1:0] pending_domains();
    logic [Domains-1:0] bits;
    bits = '0;
    foreach (m_pend[i]) if (m_pend[i]) bits[m_tag[i]] = 1'b1;
    return bits;
  endfunction

  // Threshold enables: IRQ_ENABLE[1] for domain 0, IRQ_ENABLE[2 + d] for the others
  function automatic logic [Domains-1:0] threshold_enables();
    logic [31:0] enable;
    enable = m_plain[PlainIrqEnable];
    return {enable[5:3], enable[1]};
  endfunction

  // Maps and caps as the registers give them
  function automatic domain_cfg_t model_dom_cfg();
    domain_cfg_t c;
    logic [31:0] limit;
    for (int src = 0; src < NumSources; src++) begin
      c.src_domain[src] = m_plain[PlainSrcDomain+src/16][2*(src%16)+:2];
    end
    for (int id = 0; id < NumAxiIds; id++) c.dma_domain[id] = m_plain[PlainDmaDomain][2*id+:2];
    for (int d = 0; d < Domains; d++) begin
      limit = m_plain[PlainDomainLimit+d];
      c.limit[d] = '{tracker: limit[21:16], monitor: limit[13:8], pool: limit[6:0]};
    end
    return c;
  endfunction

  // LINK_CFG: ENABLE [0], ROOT [5:4], MASK [11:8], EPOCH [19:16]
  function automatic logic [31:0] link_cfg_word(link_cfg_t entry);
    return {12'b0, entry.epoch, 4'b0, entry.mask, 2'b0, entry.root, 3'b0, entry.enable};
  endfunction

  function automatic link_cfg_t link_cfg_value(logic [31:0] word);
    link_cfg_t entry;
    entry.enable = word[0];
    entry.root   = word[5:4];
    entry.mask   = word[11:8];
    entry.epoch  = word[19:16];
    return entry;
  endfunction

  // LINK_STATE: GENERATION [0], ARRIVED [7:4], OWED [11:8], OWED_ABORT [12],
  // LOCAL_OWED [13], LOCAL_ABORT [14], LOCAL_GENERATION [15]
  function automatic logic [31:0] link_state_word(link_state_t state);
    return {
      16'b0,
      state.local_generation,
      state.local_abort,
      state.local_owed,
      state.owed_abort,
      state.owed,
      state.arrived,
      3'b0,
      state.generation
    };
  endfunction

  // The bytes a LINK_CFG write leaves out keep the entry's value of its write cycle
  function automatic link_cfg_t link_merge(logic [11:0] offset, logic [31:0] data,
                                           logic [3:0] strb);
    logic [31:0] mask;
    mask = byte_mask(strb);
    return link_cfg_value((link_cfg_word(link_table[link_entry(offset)]) & ~mask) | (data & mask));
  endfunction

  function automatic bit link_refused(link_cfg_t entry);
    return entry.enable && (!entry.mask[entry.root] || !entry.mask[cluster_id]);
  endfunction

  // Fields a LINK_CFG write leaves to the entry, by the strobes of their bytes
  function automatic link_cfg_t link_keep(logic [3:0] strb);
    link_cfg_t keep;
    keep.enable = !strb[0];
    keep.root   = {2{!strb[0]}};
    keep.mask   = {4{!strb[1]}};
    keep.epoch  = {4{!strb[2]}};
    return keep;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] offset);
    int index;
    index = plain_index(offset);
    if (index >= 0) return m_plain[index];
    case (offset)
      OffId: return IdExpected;
      OffConfig: return ConfigExpected;
      OffCtrl: return {31'b0, flush_busy};
      OffStatus: return {29'b0, init_busy, flush_busy, idle};
      OffErrInfo: begin
        return {
          10'b0, m_err_event.tag, 3'b0, m_err_event.source, 4'(m_err_event.code), 3'b0, m_err_valid
        };
      end
      OffErrAddrLo: return m_err_event.addr[31:0];
      OffErrAddrHi: return {24'b0, m_err_event.addr[39:32]};
      OffErrCount: return 32'(m_err_count);
      OffIrqStatus:
      return {24'b0, pending_domains(), m_corrected, m_irq_domain, any_pending(), m_irq_error};
      OffEccCount: return 32'(m_ecc_count);
      OffEccLast: return 32'(m_ecc_last);
      OffScrub: return scrub_word();
      OffClusterId: return {30'b0, cluster_id};
      default: begin
        if (is_thresh_pend(offset)) return pending_word((offset - OffThreshPend) / 4);
        if (is_link_cfg(offset)) return link_cfg_word(link_table[link_entry(offset)]);
        if (is_link_state(offset)) return link_state_word(link_states[link_entry(offset)]);
        if (is_domain_reg(offset, OffDomainUse)) return use_word(domain_index(offset));
        if (is_domain_reg(offset, OffDomainViolation))
          return 32'(m_violation[domain_index(offset)]);
        return 32'h0;
      end
    endcase
  endfunction

  function automatic bit any_pending();
    foreach (m_pend[i]) if (m_pend[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] pending_word(int k);
    logic [31:0] word;
    for (int i = 0; i < 32; i++) word[i] = m_pend[32*k+i];
    return word;
  endfunction

  // An OBJ_CMD write is refused when its value is not a command, when the
  // selected object is not built, and for a WRITE of a record that no
  // operation could reach: a credit or barrier object without a limit, a
  // credit count above its limit, a barrier count at or above its limit, a
  // flag count above 1, a ring without a size or above 65,535 slots, with a
  // count above its size or a head not below it, and modes 5 to 7
  function automatic bit command_refused(logic [31:0] value);
    logic [ 2:0] mode;
    logic [31:0] count;
    logic [31:0] limit;
    logic [31:0] head;
    mode  = m_plain[PlainObjMode][2:0];
    count = m_plain[PlainObjCount];
    limit = m_plain[PlainObjLimit];
    head  = {16'b0, m_plain[PlainObjRing][15:0]};
    if (value != 32'd1 && value != 32'd2) return 1'b1;
    if (m_plain[PlainObjIndex] >= BuiltObjects) return 1'b1;
    if (value == 32'd2) begin
      if (mode inside {3'd1, 3'd3, 3'd4} && limit == 0) return 1'b1;
      if (mode == 3'd1 && count > limit) return 1'b1;
      if (mode == 3'd3 && count >= limit) return 1'b1;
      if (mode == 3'd2 && count > 1) return 1'b1;
      if (mode == 3'd4 && (limit > RingSizeMax || count > limit || head >= limit)) return 1'b1;
      if (mode > 3'd4) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit model_error(bit write, logic [11:0] offset, logic [31:0] data,
                                     logic [3:0] strb);
    if (!is_mapped(offset)) return 1'b1;
    if (write && offset == OffObjCmd) return command_refused(data & byte_mask(strb));
    return write && is_read_only(offset);
  endfunction

  function automatic obj_cmd_t model_command(logic [31:0] value);
    obj_cmd_t c;
    c.write     = value == 32'd2;
    c.obj       = obj_idx_t'(m_plain[PlainObjIndex]);
    c.mode      = obj_mode_e'(m_plain[PlainObjMode][2:0]);
    c.count     = m_plain[PlainObjCount];
    c.limit     = m_plain[PlainObjLimit];
    c.threshold = m_plain[PlainObjThreshold];
    c.head      = m_plain[PlainObjRing][15:0];
    c.domain    = m_plain[PlainObjMode][9:8];
    return c;
  endfunction

  // OBJ_MODE: MODE [2:0], GENERATION [4], WAITERS [5], HELD [6], DOMAIN [9:8]
  function automatic logic [31:0] obj_mode_word(obj_state_t state);
    return {
      22'b0, state.domain, 1'b0, state.held, state.waiters, state.generation, 1'b0, 3'(state.mode)
    };
  endfunction

  // OBJ_RING after a READ: HEAD [15:0] and TAIL [31:16] of a ring, 0 otherwise
  function automatic logic [31:0] obj_ring_word(obj_state_t state);
    return state.mode == MODE_RING ? {state.tail, state.head} : 32'h0;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic void model_reset();
    foreach (plain_regs[i]) m_plain[i] = plain_regs[i].reset;
    m_err_valid  = 1'b0;
    m_err_event  = '0;
    m_err_count  = 0;
    m_irq_error  = 1'b0;
    m_irq_domain = 1'b0;
    m_flush      = 1'b0;
    m_setup_seen = 1'b0;
    foreach (m_violation[d]) m_violation[d] = 0;
    foreach (m_pend[i]) m_pend[i] = 1'b0;
    m_cmd_phase   = 0;
    m_cmd_sent    = 1'b0;
    m_tick_edges  = 0;
    m_tick_period = 64;
    m_link_phase  = 0;
    m_ecc_count = 0;
    m_ecc_last = 0;
    m_corrected = 1'b0;
    m_scrub_enable = 1'b0;
    m_scrub_interval = 0;
    m_scrub_ticks = 0;
    m_scrub_pending = 1'b0;
    m_scrub_next = 0;
    m_scrub_taken = 1'b0;
    m_port = PORT_FREE;
    m_scrubs_before_command = 0;
  endfunction

  // SCRUB: ENABLE [0], PENDING [1], INTERVAL [15:8], NEXT [23:16]
  function automatic logic [31:0] scrub_word();
    return {8'b0, 8'(m_scrub_next), 8'(m_scrub_interval), 6'b0, m_scrub_pending, m_scrub_enable};
  endfunction

  // ECC_INJECT as the engine sees it. With USE_A and USE_B clear, ARM flips
  // check bits 0 and 1.
  function automatic ecc_inject_t inject_flips(logic [31:0] word);
    if (!word[1] && !word[2]) begin
      return '{flip_a: 1'b1, bit_a: 7'(CheckBit0), flip_b: 1'b1, bit_b: 7'(CheckBit0 + 1)};
    end
    return '{flip_a: word[1], bit_a: word[14:8], flip_b: word[2], bit_b: word[22:16]};
  endfunction

  function automatic obj_cmd_t scrub_command(int index);
    obj_cmd_t c;
    c       = '0;
    c.scrub = 1'b1;
    c.obj   = obj_idx_t'(index);
    return c;
  endfunction

  function automatic csr_cfg_t model_cfg();
    csr_cfg_t c;
    c.mem_base = {m_plain[1][7:0], m_plain[0]};
    c.mem_mask = {m_plain[3][7:0], m_plain[2]};
    c.obj_base = {m_plain[5][7:0], m_plain[4]};
    c.quota    = quota_t'(m_plain[6]);
    c.tick_div = m_plain[PlainTickDiv][15:0];
    return c;
  endfunction

  // Model and checks, one step per clock edge on the values of the ending cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (cycle != 0 && (apb_rsp.pready || flush || irq_error || irq_threshold != 0 || cmd_valid ||
                         tick || inject_arm || link_write)) begin
        fail("output asserted in reset");
      end
    end else begin
      bit              clear_valid;
      bit              clear_count;
      bit              clear_irq;
      bit              clear_domain_irq;
      int              clear_violation;
      int              moved_obj;
      bit              write_flush;
      bit              wrote_inject;
      bit              wrote_tick;
      bit              clear_ecc_count;
      bit              clear_corrected;
      bit              wrote_scrub;
      bit              command_busy;
      bit              scrub_offered;
      bit              command_offered;
      bit              due;
      bit              tick_expected;
      bit              ready_expected;
      bit              link_write_expected;
      logic     [31:0] thresh_clear;
      int              thresh_word;
      int              first;
      int              number;
      csr_cfg_t        want_cfg;

      want_cfg = model_cfg();
      if (cfg != want_cfg) fail($sformatf("cfg %p, expected %p", cfg, want_cfg));
      if (irq_error != ((m_irq_error && m_plain[PlainIrqEnable][0]) ||
                        (m_irq_domain && m_plain[PlainIrqEnable][2]) ||
                        (m_corrected && m_plain[PlainIrqEnable][6]))) begin
        fail("irq_error_o level");
      end
      if (irq_threshold != (pending_domains() & threshold_enables())) begin
        fail($sformatf(
             "irq_threshold_o %b, expected %b",
             irq_threshold,
             pending_domains() & threshold_enables()
             ));
      end
      if (dom_cfg != model_dom_cfg()) begin
        fail($sformatf("dom_cfg_o %p, expected %p", dom_cfg, model_dom_cfg()));
      end
      if (flush != m_flush) fail($sformatf("flush_o %0d, expected %0d", flush, m_flush));
      if (inject_arm != m_plain[PlainEccInject][0]) begin
        fail($sformatf("inject_arm_o %0d, expected %0d", inject_arm, m_plain[PlainEccInject][0]
             ));
      end
      if (inject != inject_flips(m_plain[PlainEccInject])) begin
        fail($sformatf(
             "inject_o %p, expected %p", inject, inject_flips(m_plain[PlainEccInject])));
      end

      // An OBJ_CMD is in service from the cycle after its setup phase
      command_busy = m_cmd_phase == 1;

      // Tick every TICK_DIV cycles, counted from reset or the last TICK_DIV write
      m_tick_edges++;
      tick_expected = m_tick_period != 0 && m_tick_edges == m_tick_period + 1;
      if (tick != tick_expected) begin
        fail($sformatf(
             "tick_o %0d, expected %0d (period %0d, cycle %0d of it)",
             tick,
             tick_expected,
             m_tick_period,
             m_tick_edges
             ));
      end
      if (tick_expected) m_tick_edges = 1;
      if (tick) ticks_seen++;

      // An OBJ_CMD write holds PREADY low until the cycle after its done, a
      // LINK_CFG write until the cycle after its write cycle and a link
      // register read for one cycle
      ready_expected = apb.psel && apb.penable && m_cmd_phase != 1 && m_link_phase != 1 &&
          m_link_phase != 3 && m_link_phase != 5;
      if (apb_rsp.pready != ready_expected) begin
        if (!(apb.psel && apb.penable && !m_setup_seen)) begin
          fail($sformatf(
               "PREADY %0d, expected %0d (command phase %0d)",
               apb_rsp.pready,
               ready_expected,
               m_cmd_phase
               ));
        end
      end

      clear_valid  = 1'b0;
      clear_count  = 1'b0;
      clear_irq    = 1'b0;
      clear_domain_irq = 1'b0;
      clear_violation = -1;
      moved_obj    = -1;
      write_flush  = 1'b0;
      wrote_inject = 1'b0;
      wrote_tick   = 1'b0;
      clear_ecc_count = 1'b0;
      clear_corrected = 1'b0;
      wrote_scrub = 1'b0;
      thresh_clear = '0;
      thresh_word  = -1;

      // A LINK_CFG write asks asu_link from its first access cycle on, with
      // the written fields and the fields the strobes leave out, until the
      // write cycle. That is the first access cycle in which the entry owes
      // no ABORT, and the write is checked on the value it leaves merged over
      // the entry as it stands then. The request stays up in the cycle after,
      // while the answer comes back, and falls when PREADY rises in the next.
      // A link register read takes the entry as it is in its first access
      // cycle.
      link_write_expected = (m_link_phase == 1 || m_link_phase == 5) && apb.psel && apb.penable;
      if (link_write != link_write_expected) begin
        fail($sformatf("link_cfg_write_o %0d, expected %0d", link_write, link_write_expected));
      end else if (link_write && (link_write_index != m_link_index ||
                                  link_write_data != link_cfg_value(apb.pwdata) ||
                                  link_write_keep != link_keep(apb.pstrb))) begin
        fail($sformatf(
             "link write of entry %0d with %p keeping %p, expected entry %0d with %p keeping %p",
             link_write_index,
             link_write_data,
             link_write_keep,
             m_link_index,
             link_cfg_value(apb.pwdata),
             link_keep(apb.pstrb)
             ));
      end
      if (m_link_phase == 1 && link_write_expected && !link_owes_abort(m_link_index)) begin
        m_slverr_expect = link_refused(link_merge(apb.paddr, apb.pwdata, apb.pstrb));
        m_link_phase    = 5;
      end else if (m_link_phase == 5) begin
        m_link_phase = 2;
      end else if (m_link_phase == 3 && apb.psel && apb.penable) begin
        m_read_expect = model_read(apb.paddr);
        m_link_phase  = 4;
      end

      // The slave samples a transfer at the end of its setup phase, or in the
      // first access cycle of a transfer whose setup it missed in reset
      if (apb.psel && (!apb.penable || (!apb_rsp.pready && !m_setup_seen))) begin
        logic [31:0] value;
        value           = apb.pwdata & byte_mask(apb.pstrb);
        m_read_expect   = model_read(apb.paddr);
        m_slverr_expect = model_error(apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb);
        m_setup_seen    = 1'b1;
        m_link_phase    = (apb.pwrite && is_link_cfg(apb.paddr)) ? 1 :
            (!apb.pwrite && (is_link_cfg(apb.paddr) || is_link_state(apb.paddr))) ? 3 : 0;
        m_link_index    = link_entry(apb.paddr);
        if (apb.pwrite && apb.paddr == OffObjCmd && !m_slverr_expect) begin
          m_cmd_phase  = 1;
          m_cmd_sent   = 1'b0;
          m_cmd_expect = model_command(value);
          m_scrubs_before_command = 0;
        end
      end else if (apb.psel && apb.penable && apb_rsp.pready) begin
        if (apb_rsp.pslverr != m_slverr_expect) begin
          fail($sformatf(
               "PSLVERR %0d at 0x%03h write %0d, expected %0d",
               apb_rsp.pslverr,
               apb.paddr,
               apb.pwrite,
               m_slverr_expect
               ));
        end
        if (!apb.pwrite && apb_rsp.prdata != m_read_expect) begin
          fail($sformatf(
               "read 0x%03h returned 0x%08h, expected 0x%08h",
               apb.paddr,
               apb_rsp.prdata,
               m_read_expect
               ));
        end
        if (apb.pwrite && !m_slverr_expect) begin
          int          index;
          logic [31:0] mask;
          mask  = byte_mask(apb.pstrb);
          index = plain_index(apb.paddr);
          if (index >= 0) begin
            mask &= plain_regs[index].mask;
            m_plain[index] = (m_plain[index] & ~mask) | (apb.pwdata & mask);
          end
          write_flush  = apb.paddr == OffCtrl && apb.pstrb[0] && apb.pwdata[0];
          clear_valid  = apb.paddr == OffErrInfo && apb.pstrb[0] && apb.pwdata[0];
          clear_irq    = apb.paddr == OffIrqStatus && apb.pstrb[0] && apb.pwdata[0];
          clear_domain_irq = apb.paddr == OffIrqStatus && apb.pstrb[0] && apb.pwdata[2];
          if (is_domain_reg(apb.paddr, OffDomainViolation) && apb.pstrb != 0) begin
            clear_violation = domain_index(apb.paddr);
          end
          clear_count  = apb.paddr == OffErrCount && apb.pstrb != 0;
          wrote_inject = apb.paddr == OffEccInject;
          wrote_tick   = apb.paddr == OffTickDiv;
          clear_ecc_count = apb.paddr == OffEccCount && apb.pstrb != 0;
          clear_corrected = apb.paddr == OffIrqStatus && apb.pstrb[0] && apb.pwdata[3];
          wrote_scrub = apb.paddr == OffScrub && apb.pstrb != 0;
          if (wrote_scrub && apb.pstrb[0]) m_scrub_enable = apb.pwdata[0];
          if (wrote_scrub && apb.pstrb[1]) m_scrub_interval = int'(apb.pwdata[15:8]);
          if (is_thresh_pend(apb.paddr)) begin
            thresh_word  = (apb.paddr - OffThreshPend) / 4;
            thresh_clear = apb.pwdata & byte_mask(apb.pstrb);
          end
        end
        m_link_phase = 0;
        m_setup_seen = 1'b0;
        m_cmd_phase  = 0;
      end

      // Command port. A free port goes to an OBJ_CMD in service, or else to a
      // pending scrub, and stays with it until the engine's done. Nothing
      // else is ever offered, and an OBJ_CMD waits behind one scrub at most.
      if (m_port == PORT_FREE) begin
        if (command_busy) m_port = PORT_COMMAND;
        else if (m_scrub_pending) m_port = PORT_SCRUB;
      end
      scrub_offered   = m_port == PORT_SCRUB && !m_scrub_taken;
      command_offered = m_port == PORT_COMMAND && !m_cmd_sent;
      if (cmd_valid != (scrub_offered || command_offered)) begin
        fail($sformatf(
             "object command valid %0d, expected %0d with the port %s",
             cmd_valid,
             scrub_offered || command_offered,
             m_port.name()
             ));
      end else if (scrub_offered && cmd != scrub_command(m_scrub_next)) begin
        fail($sformatf("scrub %p, expected one of object %0d", cmd, m_scrub_next));
      end
      if (cmd_valid && cmd_ready && scrub_offered) begin
        m_scrub_taken   = 1'b1;
        m_scrub_pending = 1'b0;
        m_scrub_next    = (m_scrub_next + 1) % BuiltObjects;
        if (m_cmd_phase == 1) m_scrubs_before_command++;
        if (m_scrubs_before_command > 1) fail("OBJ_CMD waits behind a second scrub");
      end else if (cmd_valid && cmd_ready && command_offered) begin
        if (cmd != m_cmd_expect) begin
          fail($sformatf("object command %p, expected %p", cmd, m_cmd_expect));
        end
        m_cmd_sent = 1'b1;
      end
      if (cmd_moved && !cmd_done) fail("move without a done");
      if (cmd_done && m_port == PORT_SCRUB && m_scrub_taken) begin
        if (cmd_moved) fail("move with the done of a scrub");
        m_scrub_taken = 1'b0;
        m_port        = PORT_FREE;
      end else if (cmd_done) begin
        if (m_port != PORT_COMMAND || m_cmd_phase != 1 || !m_cmd_sent) begin
          fail("done without a command in service");
        end else begin
          m_port      = PORT_FREE;
          m_cmd_phase = 2;
          if (m_cmd_expect.write) begin
            cmds_written++;
            if (cmd_moved) moved_obj = int'(m_cmd_expect.obj);
          end else begin
            cmds_read++;
            m_plain[PlainObjMode] = obj_mode_word(cmd_state);
            m_plain[PlainObjCount] = cmd_state.count;
            m_plain[PlainObjLimit] = cmd_state.limit;
            m_plain[PlainObjThreshold] = cmd_state.threshold;
            m_plain[PlainObjRing] = obj_ring_word(cmd_state);
          end
        end
      end

      // Threshold bits, a set wins over a clear in the same cycle and keeps
      // the domain of its crossing. A WRITE that moves the object clears its
      // bit, also against a crossing in the cycle of its done, which the
      // engine ran before the WRITE.
      if (thresh_word >= 0) begin
        for (int i = 0; i < 32; i++) if (thresh_clear[i]) m_pend[32*thresh_word+i] = 1'b0;
      end
      if (thresh_valid_in) begin
        m_pend[thresh_obj_in] = 1'b1;
        m_tag[thresh_obj_in]  = thresh_domain_in;
      end
      if (moved_obj >= 0) m_pend[moved_obj] = 1'b0;

      // Domain errors: never logged, counted per domain after a clear in the
      // same cycle, saturating, and the status bit wins over its clear
      if (clear_violation >= 0) m_violation[clear_violation] = 0;
      if (dom_err_valid && m_violation[dom_err_domain] < 16'hffff) m_violation[dom_err_domain]++;
      m_irq_domain = dom_err_valid || (m_irq_domain && !clear_domain_irq);

      // Injection, a write wins over the engine's clear of ARM
      if (inject_done && !wrote_inject) m_plain[PlainEccInject][0] = 1'b0;

      if (wrote_tick) begin
        m_tick_period = int'(m_plain[PlainTickDiv][15:0]);
        m_tick_edges  = 0;
      end

      // Scrub cadence, on the ticks checked above. A write to SCRUB restarts
      // the count and takes the tick of its own cycle.
      due = 1'b0;
      if (wrote_scrub) begin
        m_scrub_ticks = 0;
      end else if (tick_expected && m_scrub_enable) begin
        m_scrub_ticks++;
        if (m_scrub_ticks >= (m_scrub_interval == 0 ? 1 : m_scrub_interval)) begin
          due           = 1'b1;
          m_scrub_ticks = 0;
        end
      end
      if (due) begin
        scrubs_due++;
        if (m_scrub_pending) scrubs_dropped++;
        m_scrub_pending = 1'b1;
      end

      // Corrections: counted after a clear in the same cycle, saturating, and
      // the status bit wins over its clear
      if (clear_ecc_count) m_ecc_count = 0;
      if (corrected_valid) begin
        if (m_ecc_count < 16'hffff) m_ecc_count++;
        m_ecc_last = int'(corrected_obj);
      end
      m_corrected = corrected_valid || (m_corrected && !clear_corrected);

      // Error log: every event counts, the lowest producer is captured, and a
      // new error wins over a clear in the same cycle
      first  = -1;
      number = 0;
      for (int i = NumErrSources - 1; i >= 0; i--) begin
        if (err_valid[i]) begin
          first = i;
          number++;
        end
      end
      if (first >= 0 && (!m_err_valid || clear_valid)) begin
        m_err_valid = 1'b1;
        m_err_event = err_events[first];
      end else if (clear_valid) begin
        m_err_valid = 1'b0;
      end
      if (clear_count) m_err_count = 0;
      m_err_count = m_err_count + number;
      if (m_err_count > 16'hffff) m_err_count = 16'hffff;
      m_irq_error = (first >= 0) || (m_irq_error && !clear_irq);
      m_flush     = write_flush;
    end
  end

  // Flush busy as the home agent drives it, from the request cycle to its end
  assign flush_busy = flush || flush_busy_left != 0 || flush_busy_extra;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_busy_left <= 0;
      flush_pulses    <= 0;
    end else begin
      if (flush) begin
        flush_pulses    <= flush_pulses + 1;
        flush_busy_left <= $urandom_range(12, 6);
      end else if (flush_busy_left != 0) begin
        flush_busy_left <= flush_busy_left - 1;
      end
    end
  end

  // Status inputs
  always @(posedge clk) begin
    idle             <= $urandom_range(99) < idle_pct;
    flush_busy_extra <= $urandom_range(99) < busy_pct;
  end

  // Object engine stub. It keeps its own record of every object, holds ready
  // low through the sweep after reset, and answers each command after a
  // random delay, sometimes in the cycle it takes it. Head and tail are
  // random in every mode, so the register block must clear them for all but
  // rings.
  function automatic obj_state_t random_state();
    obj_state_t state;
    state.domain     = domain_t'($urandom);
    state.held       = 1'($urandom);
    state.mode       = obj_mode_e'($urandom_range(4));
    state.generation = 1'($urandom);
    state.waiters    = 1'($urandom);
    state.count      = $urandom;
    state.limit      = $urandom;
    state.threshold  = $urandom;
    state.head       = ring_idx_t'($urandom);
    state.tail       = ring_idx_t'($urandom);
    return state;
  endfunction

  function automatic ring_idx_t ring_tail(obj_cmd_t c);
    longint unsigned sum;
    if (c.limit == 0) return '0;
    sum = longint'(c.head) + longint'(c.count);
    return ring_idx_t'(sum % longint'(c.limit));
  endfunction

  // A WRITE reports a move when it gives the record another domain
  function automatic obj_state_t serve_command(obj_cmd_t c);
    stub_moved      = c.write && stub_objects[c.obj].domain != c.domain;
    if (c.scrub) return stub_objects[c.obj];
    stub_old_domain = stub_objects[c.obj].domain;
    if (c.write) begin
      stub_objects[c.obj] = '{
          domain: c.domain,
          held: 1'b0,
          mode: c.mode,
          generation: 1'b0,
          waiters: 1'b0,
          count: c.count,
          limit: c.limit,
          threshold: c.threshold,
          head: c.mode == MODE_RING ? c.head : ring_idx_t'($urandom),
          tail: c.mode == MODE_RING ? ring_tail(c) : ring_idx_t'($urandom)
      };
    end else if (stub_churn && $urandom_range(3) == 0) begin
      // Waiters come and go, barriers flip and combined barriers hold between commands
      stub_objects[c.obj].generation = 1'($urandom);
      stub_objects[c.obj].waiters    = 1'($urandom);
      stub_objects[c.obj].held       = 1'($urandom);
    end
    return stub_objects[c.obj];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ready  <= 1'b0;
      cmd_done   <= 1'b0;
      cmd_moved  <= 1'b0;
      stub_cross <= 1'b0;
      init_busy  <= 1'b0;
      stub_busy  = 1'b0;
      sweep_left = sweep_cycles;
    end else begin
      bit ready_next;
      bit valid_next;
      cmd_done   <= 1'b0;
      cmd_moved  <= 1'b0;
      stub_cross <= 1'b0;
      cmd_state  <= random_state();
      if (cmd_valid && cmd_ready && !cmd_done) begin
        stub_busy = 1'b1;
        stub_cmd  = cmd;
        stub_wait = $urandom_range(cmd_latency_max, cmd_latency_min);
      end
      if (stub_busy) begin
        if (stub_wait == 0) begin
          stub_busy = 1'b0;
          cmd_done  <= 1'b1;
          cmd_state <= serve_command(stub_cmd);
          report_move(stub_cmd.obj);
        end else begin
          stub_wait--;
        end
      end

      if (sweep_left != 0) sweep_left--;
      init_busy <= sweep_left != 0;
      ready_next = sweep_left == 0 && !stub_busy && $urandom_range(99) < cmd_ready_pct;
      valid_next = cmd_valid && !cmd_ready;
      cmd_ready <= ready_next;
      if (ready_next && valid_next && !stub_busy && cmd_latency_min == 0 &&
          $urandom_range(3) == 0) begin
        cmd_done  <= 1'b1;
        cmd_state <= serve_command(cmd);
        report_move(cmd.obj);
      end
    end
  end

  // The move goes with the done. With cross_at_done the engine also reports
  // a crossing of the object in that cycle, from an operation it ran before
  // the WRITE, so with the old domain.
  task automatic report_move(obj_idx_t obj);
    cmd_moved       <= stub_moved;
    move_obj        <= obj;
    move_old_domain <= stub_old_domain;
    stub_cross      <= stub_moved && cross_at_done;
    if (stub_moved) moves++;
  endtask

  // What the engine saw, for the tests: every scrub with its object and
  // cycle, and the cycles of the last OBJ_CMD and scrub taken and done
  bit stub_scrub_in_service;
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      stub_scrub_in_service = cmd.scrub;
      if (cmd.scrub) begin
        scrubs_taken++;
        scrub_objects.push_back(int'(cmd.obj));
        scrub_take_cycles.push_back(cycle);
      end else begin
        command_take_cycle = cycle;
      end
    end
    if (rst_n && cmd_done) begin
      if (stub_scrub_in_service) begin
        scrubs_done++;
        scrub_done_cycle = cycle;
      end else begin
        command_done_cycle = cycle;
      end
    end
  end

  // Engine order: a crossing of the moved object in the cycle of the move is
  // always from an earlier operation, so it carries the old domain
  assign thresh_valid_in = thresh_valid || stub_cross;
  assign thresh_obj_in = stub_cross ? move_obj : thresh_obj;
  assign thresh_domain_in = (cmd_moved && thresh_obj_in == move_obj) ? move_old_domain :
      thresh_domain;

  // Use of each domain, random while use_random is set
  always @(posedge clk) begin
    if (use_random) begin
      for (int d = 0; d < Domains; d++) begin
        trk_use[d]  <= trk_cap_t'($urandom);
        pool_use[d] <= pool_cap_t'($urandom);
        mon_use[d]  <= mon_cap_t'($urandom);
      end
    end
  end

  // Link table stub. As asu_link does, it takes a write request in the
  // first cycle in which the entry owes no part of an abort, merges the
  // fields left out from the entry, and refuses an enabled value without the
  // root or this cluster. It answers done, and refused with it, from flops in
  // the next cycle. A write sets the entry and clears its state, and an
  // abort of the same entry in the same cycle then disables what it wrote,
  // as asu_link applies the write first. A request still presented in the
  // cycle of the answer is taken again, as asu_link would.
  link_state_t state_random;
  bit          abort_drain = 1'b1;

  // Parts of an abort that a LINK_CFG write must not clear
  function automatic bit link_owes_abort(int unsigned index);
    return (link_states[index].owed_abort && link_states[index].owed != '0) ||
        (link_states[index].local_owed && link_states[index].local_abort);
  endfunction

  link_cfg_t   stub_entry;
  link_state_t stub_state;
  link_cfg_t   stub_merged;
  bit          stub_take;
  bit          stub_refused;

  assign link_reg_cfg   = link_table[link_reg_index];
  assign link_reg_state = link_states[link_reg_index];

  assign stub_entry = link_table[link_write_index];
  assign stub_state = link_states[link_write_index];
  assign stub_merged = link_cfg_t'((link_write_data & ~link_write_keep) |
                                   (stub_entry & link_write_keep));
  assign stub_take = link_write && !link_write_done &&
      !((stub_state.owed_abort && stub_state.owed != '0) ||
        (stub_state.local_owed && stub_state.local_abort));
  assign stub_refused = stub_merged.enable &&
      !(stub_merged.mask[stub_merged.root] && stub_merged.mask[cluster_id]);

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (link_table[i]) link_table[i] <= '0;
      foreach (link_states[i]) link_states[i] <= '0;
      link_write_done    <= 1'b0;
      link_write_refused <= 1'b0;
    end else begin
      link_write_done    <= stub_take;
      link_write_refused <= stub_take && stub_refused;
      // Owed ABORTs leave one at a time, as they do through the link output,
      // and random states owe none, so a LINK_CFG write never waits for good
      foreach (link_states[i]) begin
        if (abort_drain && link_states[i].owed_abort && link_states[i].owed != '0 &&
            $urandom_range(1) == 0)
          link_states[i].owed <= link_states[i].owed & (link_states[i].owed - 1'b1);
        if (abort_drain && link_states[i].local_owed && link_states[i].local_abort &&
            $urandom_range(3) == 0)
          link_states[i].local_owed <= 1'b0;
      end
      if (state_request) begin
        link_states[state_index] <= state_value;
      end else if ($urandom_range(99) < link_state_pct) begin
        state_random = link_state_t'($urandom);
        if (state_random.owed_abort) state_random.owed = '0;
        if (state_random.local_abort) state_random.local_owed = 1'b0;
        link_states[$urandom_range(LinkEntries-1)] <= state_random;
      end
      if (stub_take && !stub_refused) begin
        link_table[link_write_index]  <= stub_merged;
        link_states[link_write_index] <= '0;
        link_writes                   <= link_writes + 1;
        last_write_index              <= link_write_index;
        last_write_cfg                <= stub_merged;
      end
      if (abort_request) begin
        link_table[abort_index].enable <= 1'b0;
      end else if ($urandom_range(99) < link_abort_pct) begin
        link_table[$urandom_range(LinkEntries-1)].enable <= 1'b0;
      end
    end
  end

  // Random producers of errors, threshold crossings, corrections and injection done pulses,
  // run beside the APB traffic until err_random drops
  task automatic random_errors();
    while (err_random) begin
      for (int i = 0; i < NumErrSources; i++) begin
        err_valid[i]  = $urandom_range(99) < err_pct;
        err_events[i] = random_event();
      end
      thresh_valid   = $urandom_range(99) < thresh_pct;
      thresh_obj     = obj_idx_t'($urandom_range(BuiltObjects - 1));
      thresh_domain  = domain_t'($urandom);
      inject_done    = $urandom_range(99) < inject_done_pct;
      corrected_valid = $urandom_range(99) < corrected_pct;
      corrected_obj  = obj_idx_t'($urandom_range(BuiltObjects - 1));
      dom_err_valid  = $urandom_range(99) < dom_err_pct;
      dom_err_domain = domain_t'($urandom);
      @(negedge clk);
    end
    err_valid     = '0;
    thresh_valid  = 1'b0;
    inject_done   = 1'b0;
    dom_err_valid = 1'b0;
    corrected_valid = 1'b0;
  endtask

  task automatic start_random_errors(int unsigned percent);
    err_pct    = percent;
    err_random = 1'b1;
    fork
      random_errors();
    join_none
  endtask

  task automatic stop_random_errors();
    err_random = 1'b0;
    cycles(2);
  endtask

  function automatic err_event_t random_event();
    err_event_t e;
    e.code   = err_code_e'($urandom_range(15));
    e.source = source_t'($urandom);
    e.tag    = tag_t'($urandom);
    e.addr   = addr_t'({$urandom, $urandom});
    return e;
  endfunction

  // APB master. One always block owns the bus and runs the queued transfers,
  // back to back when several are queued.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_txn_t;

  typedef struct {
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
  } apb_result_t;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  apb_txn_t    apb_queue            [$];
  apb_result_t apb_results          [$];
  apb_phase_e  apb_phase = APB_IDLE;
  int          apb_waits = 0;
  int          last_waits = 0;

  function automatic apb_req_t idle_request();
    apb_req_t req;
    req.psel    = 1'b0;
    req.penable = 1'b0;
    req.pwrite  = 1'($urandom);
    req.paddr   = 12'($urandom);
    req.pwdata  = $urandom;
    req.pstrb   = 4'($urandom);
    req.pprot   = 3'($urandom);
    return req;
  endfunction

  always @(posedge clk) begin
    apb_req_t req;
    req = (apb_phase == APB_IDLE) ? idle_request() : apb;
    if (apb_phase == APB_SETUP) begin
      req.penable = 1'b1;
      apb_phase   = APB_ACCESS;
      apb_waits   = 0;
    end else if (apb_phase == APB_ACCESS) begin
      if (apb_rsp.pready) begin
        apb_results.push_back('{apb_rsp.prdata, apb_rsp.pslverr, apb_waits});
        req       = idle_request();
        apb_phase = APB_IDLE;
        apb_waits = 0;
      end else begin
        apb_waits++;
      end
    end
    if (apb_phase == APB_IDLE && apb_queue.size() != 0) begin
      apb_txn_t txn;
      txn         = apb_queue.pop_front();
      req.psel    = 1'b1;
      req.penable = 1'b0;
      req.pwrite  = txn.write;
      req.paddr   = txn.addr;
      req.pwdata  = txn.write ? txn.wdata : $urandom;
      req.pstrb   = txn.write ? txn.strb : 4'h0;
      req.pprot   = 3'($urandom);
      apb_phase   = APB_SETUP;
    end
    apb <= req;
  end

  // Test code runs between clock edges, on the falling edge
  task automatic apb_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                              output logic [31:0] rdata, output bit slverr, input int gap = 0,
                              input bit allow_wait = 1'b0);
    apb_result_t result;
    bit          command;
    bit          link_write;
    bit          link_read;
    command    = write && addr == OffObjCmd;
    link_write = write && is_link_cfg(addr);
    link_read  = !write && (is_link_cfg(addr) || is_link_state(addr));
    apb_queue.push_back('{write, addr, wdata, strb});
    while (apb_results.size() == 0) begin
      @(negedge clk);
      if (apb_waits > (command ? CmdWaitLimit : link_write ? 64 : 4)) begin
        fail($sformatf("no PREADY for the transfer at 0x%03h", addr));
        $fatal(1, "APB hang");
      end
    end
    result = apb_results.pop_front();
    last_waits = result.waits;
    if (!allow_wait && !command && (link_write ? result.waits < 2 : result.waits != (link_read ? 1 : 0))) begin
      fail($sformatf("%0d wait states at 0x%03h", result.waits, addr));
    end
    rdata  = result.rdata;
    slverr = result.slverr;
    repeat (gap) @(negedge clk);
  endtask

  // Several transfers queued at once run back to back
  task automatic apb_back_to_back(apb_txn_t txns[$], output apb_result_t results[$]);
    foreach (txns[i]) apb_queue.push_back(txns[i]);
    while (apb_results.size() < txns.size()) @(negedge clk);
    results = apb_results;
    apb_results.delete();
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          slverr;
    apb_transfer(1'b1, addr, data, strb, rdata, slverr);
    if (slverr != expect_error) begin
      fail($sformatf("write 0x%03h PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr != expect_error) begin
      fail($sformatf("read 0x%03h PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, bit expect_error = 1'b0);
    logic [31:0] data;
    apb_read(addr, data, expect_error);
    if (data !== expected) begin
      fail($sformatf("read 0x%03h = 0x%08h, expected 0x%08h", addr, data, expected));
    end
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    cycles(length);
    rst_n = 1'b1;
  endtask

  // One cycle of error events from the given producers
  task automatic raise_errors(logic [NumErrSources-1:0] valid, err_event_t events[NumErrSources]);
    for (int i = 0; i < NumErrSources; i++) begin
      err_valid[i]  = valid[i];
      err_events[i] = events[i];
    end
    @(negedge clk);
    err_valid = '0;
  endtask

  function automatic err_event_t make_event(err_code_e code, int source, int tag, addr_t addr);
    err_event_t e;
    e.code   = code;
    e.source = source_t'(source);
    e.tag    = tag_t'(tag);
    e.addr   = addr;
    return e;
  endfunction

  // Tests

  task automatic test_reset_values();
    if (cfg.mem_base != '0 || cfg.mem_mask != '0 || cfg.obj_base != 40'hff_ffff_f800 ||
        cfg.quota != 6'd4 || cfg.tick_div != 16'd64) begin
      fail($sformatf("configuration after reset %p", cfg));
    end
    idle_pct = 100;
    busy_pct = 0;
    cycles(2);
    read_expect(OffId, IdExpected);
    read_expect(OffConfig, ConfigExpected);
    read_expect(OffCtrl, 32'h0);
    read_expect(OffStatus, 32'h1);
    read_expect(OffMemBaseLo, 32'h0);
    read_expect(OffMemBaseHi, 32'h0);
    read_expect(OffMemMaskLo, 32'h0);
    read_expect(OffMemMaskHi, 32'h0);
    read_expect(OffObjBaseLo, 32'hffff_f800);
    read_expect(OffObjBaseHi, 32'h0000_00ff);
    read_expect(OffQuota, 32'd4);
    read_expect(OffTickDiv, 32'd64);
    read_expect(OffEccInject, 32'h0);
    if (inject_arm || inject != '{1'b1, 7'd116, 1'b1, 7'd117}) begin
      fail($sformatf("injection after reset: ARM %0d, flips %p", inject_arm, inject));
    end
    read_expect(OffEccCount, 32'h0);
    read_expect(OffEccLast, 32'h0);
    read_expect(OffScrub, 32'h0);
    read_expect(OffErrInfo, 32'h0);
    read_expect(OffErrAddrLo, 32'h0);
    read_expect(OffErrAddrHi, 32'h0);
    read_expect(OffErrCount, 32'h0);
    read_expect(OffIrqStatus, 32'h0);
    read_expect(OffIrqEnable, 32'h0);
    read_expect(OffObjIndex, 32'h0);
    read_expect(OffObjMode, 32'h0);
    read_expect(OffObjCount, 32'h0);
    read_expect(OffObjLimit, 32'h0);
    read_expect(OffObjThreshold, 32'h0);
    read_expect(OffObjCmd, 32'h0);
    read_expect(OffObjRing, 32'h0);
    for (int k = 0; k < ThreshPendRegs; k++) read_expect(OffThreshPend + 12'(4 * k), 32'h0);
    read_expect(OffClusterId, {30'b0, cluster_id});
    for (int b = 0; b < LinkEntries; b++) begin
      read_expect(OffLinkCfg + 12'(4 * b), 32'h0);
      read_expect(OffLinkState + 12'(4 * b), 32'h0);
    end

    // Domain registers: every source, AXI ID and object in domain 0, every
    // cap the whole resource, and DOMAIN_USE as the units report it
    use_random = 1'b0;
    trk_use    = '0;
    pool_use   = '0;
    mon_use    = '0;
    cycles(1);
    read_expect(OffSrcDomain, 32'h0);
    read_expect(OffSrcDomain + 12'h4, 32'h0);
    read_expect(OffDmaDomain, 32'h0);
    for (int d = 0; d < Domains; d++) begin
      read_expect(OffDomainLimit + 12'(4 * d), DomainLimitReset);
      read_expect(OffDomainUse + 12'(4 * d), 32'h0);
      read_expect(OffDomainViolation + 12'(4 * d), 32'h0);
      if (dom_cfg.limit[d] != '{tracker: 6'd32, monitor: mon_cap_t'(DomainLimitReset[13:8]),
                                pool: 7'd64}) begin
        fail($sformatf("caps of domain %0d after reset %p", d, dom_cfg.limit[d]));
      end
    end
    if (dom_cfg.src_domain != '0 || dom_cfg.dma_domain != '0) fail("maps after reset");
    if (irq_threshold != '0) fail("threshold line after reset");
    use_random = 1'b1;

    idle_pct = 0;
    cycles(2);
    read_expect(OffStatus, 32'h0);
  endtask

  task automatic test_read_write();
    foreach (plain_regs[i]) begin
      logic [31:0] value;
      apb_write(plain_regs[i].offset, 32'hffff_ffff);
      read_expect(plain_regs[i].offset, plain_regs[i].mask);
      apb_write(plain_regs[i].offset, 32'h0);
      read_expect(plain_regs[i].offset, 32'h0);
      repeat (4) begin
        value = $urandom;
        apb_write(plain_regs[i].offset, value);
        read_expect(plain_regs[i].offset, value & plain_regs[i].mask);
      end
    end

    // Field placement in the configuration
    apb_write(OffMemBaseLo, 32'h1234_5678);
    apb_write(OffMemBaseHi, 32'hffff_ffab);
    apb_write(OffMemMaskLo, 32'hfff0_00ff);
    apb_write(OffMemMaskHi, 32'h0000_00c0);
    apb_write(OffObjBaseLo, 32'h8765_4fff);
    apb_write(OffObjBaseHi, 32'h0000_0102);
    apb_write(OffQuota, 32'h0000_00e5);
    apb_write(OffTickDiv, 32'habcd_1234);
    cycles(1);
    if (cfg.mem_base != 40'hab_1234_5640 || cfg.mem_mask != 40'hc0_fff0_00c0 ||
        cfg.obj_base != 40'h02_8765_4800 || cfg.quota != 6'h25 || cfg.tick_div != 16'h1234) begin
      fail($sformatf("configuration fields %p", cfg));
    end

    // Back-to-back transfers
    for (int i = 0; i < 20; i++) begin
      apb_txn_t    txns[$];
      apb_result_t results[$];
      txns = '{
          '{1'b1, OffObjCount, 32'(i), 4'hf},
          '{1'b0, OffObjCount, 32'h0, 4'h0},
          '{1'b1, OffObjLimit, 32'(i + 1), 4'hf},
          '{1'b0, OffObjLimit, 32'h0, 4'h0}
      };
      apb_back_to_back(txns, results);
      if (results[1].rdata != 32'(i) || results[3].rdata != 32'(i + 1)) begin
        fail("back-to-back read after write");
      end
    end
  endtask

  task automatic test_strobes();
    foreach (plain_regs[i]) begin
      logic [31:0] value;
      logic [31:0] data;
      logic [ 3:0] strb;
      value = $urandom;
      apb_write(plain_regs[i].offset, value);
      for (int b = 0; b < 16; b++) begin
        strb = 4'(b);
        data = $urandom;
        apb_write(plain_regs[i].offset, data, strb);
        value = (value & ~byte_mask(strb)) | (data & byte_mask(strb));
        read_expect(plain_regs[i].offset, value & plain_regs[i].mask);
      end
    end

    // A write clear needs the strobe of its byte
    apb_write(OffIrqEnable, 32'h3);
    raise_errors(5'b00001, '{make_event(ERR_ADDR, 1, 2, 40'h10), '0, '0, '0, '0});
    apb_write(OffErrInfo, 32'h1, 4'he);
    apb_write(OffIrqStatus, 32'h1, 4'he);
    apb_write(OffErrCount, 32'h0, 4'h0);
    read_expect(OffErrInfo, 32'h0002_0111);
    read_expect(OffIrqStatus, 32'h1);
    read_expect(OffErrCount, 32'h1);
    apb_write(OffErrCount, 32'h0, 4'h8);
    read_expect(OffErrCount, 32'h0);
    apb_write(OffErrInfo, 32'h1, 4'h1);
    apb_write(OffIrqStatus, 32'h1, 4'h1);
    read_expect(OffErrInfo, 32'h0002_0110);
    read_expect(OffIrqStatus, 32'h0);
    apb_write(OffCtrl, 32'h1, 4'he);
    cycles(2);
    if (flush_pulses != 0) fail("flush without the strobe of byte 0");
  endtask

  task automatic test_slverr();
    logic [11:0] unmapped[$] = '{
        12'h038,
        12'h03c,
        12'h058,
        12'h05c,
        12'h07c,
        12'h08c,
        12'h081,
        12'h0a2,
        12'h0b1,
        12'h0c1,
        12'h0c6,
        12'h0cc,
        12'h0fc,
        12'h120,
        12'h124,
        12'h1fc,
        12'h201,
        12'h242,
        12'h27e,
        12'h280,
        12'h2fc,
        12'h7fc,
        12'hffc,
        12'h001,
        12'h002,
        12'h013,
        12'h041,
        12'h102,
        12'h103
    };
    logic [11:0] read_only[$] = '{
        OffId,
        OffConfig,
        OffStatus,
        OffErrAddrLo,
        OffErrAddrHi,
        OffClusterId,
        OffLinkState,
        OffLinkState + 12'h3c,
        OffDomainUse,
        OffDomainUse + 12'h4,
        OffDomainUse + 12'h8,
        OffDomainUse + 12'hc,
        OffEccLast
    };
    logic [31:0] bad_commands[$] = '{32'h0, 32'h3, 32'h4, 32'h101, 32'h8000_0001, 32'hffff_ffff};

    foreach (plain_regs[i]) apb_write(plain_regs[i].offset, $urandom);
    foreach (unmapped[i]) begin
      read_expect(unmapped[i], 32'h0, 1'b1);
      apb_write(unmapped[i], 32'hffff_ffff, 4'hf, 1'b1);
    end
    foreach (read_only[i]) begin
      apb_write(read_only[i], 32'hffff_ffff, 4'hf, 1'b1);
      apb_write(read_only[i], 32'h0, 4'h0, 1'b1);
    end
    read_expect(OffId, IdExpected);
    read_expect(OffConfig, ConfigExpected);
    foreach (bad_commands[i]) apb_write(OffObjCmd, bad_commands[i], 4'hf, 1'b1);
    apb_write(OffObjCmd, 32'h1, 4'h0, 1'b1);
    read_expect(OffObjCmd, 32'h0);
    for (int k = 0; k < ThreshPendRegs; k++) begin
      apb_write(OffThreshPend + 12'(4 * k), 32'hffff_ffff);
      read_expect(OffThreshPend + 12'(4 * k), 32'h0);
    end

    // None of the refused writes changed a register, the model checks every read
    foreach (plain_regs[i]) begin
      logic [31:0] data;
      apb_read(plain_regs[i].offset, data);
    end
  endtask

  task automatic test_flush();
    int                 pulses;
    logic        [31:0] status;
    apb_txn_t           txns   [$];
    apb_result_t        results[$];
    pulses = flush_pulses;
    apb_write(OffCtrl, 32'h1);
    if (!flush) fail("no flush pulse in the cycle after the write");
    @(negedge clk);
    if (flush) fail("flush pulse longer than one cycle");
    if (flush_pulses != pulses + 1) fail("flush pulse count");
    read_expect(OffCtrl, 32'h1);
    apb_read(OffStatus, status);
    if (status[2:1] != 2'b01) fail($sformatf("STATUS 0x%08h during a flush", status));
    cycles(16);
    read_expect(OffCtrl, 32'h0);

    pulses = flush_pulses;
    apb_write(OffCtrl, 32'h0);
    apb_write(OffCtrl, 32'hffff_fffe);
    apb_write(OffCtrl, 32'h1, 4'h0);
    cycles(2);
    if (flush_pulses != pulses) fail("flush without FLUSH written as 1");

    // Back-to-back flush writes give one pulse each
    pulses = flush_pulses;
    txns = '{
        '{1'b1, OffCtrl, 32'h1, 4'hf},
        '{1'b1, OffCtrl, 32'h1, 4'hf},
        '{1'b1, OffCtrl, 32'h1, 4'hf}
    };
    apb_back_to_back(txns, results);
    cycles(2);
    if (flush_pulses != pulses + 3) fail("back-to-back flush writes");

    // Busy read from the input alone
    busy_pct = 100;
    cycles(2);
    read_expect(OffCtrl, 32'h1);
    busy_pct = 0;
    cycles(16);
    read_expect(OffCtrl, 32'h0);
  endtask

  task automatic test_error_log();
    err_event_t none[NumErrSources];
    foreach (none[i]) none[i] = '0;

    apb_write(OffIrqEnable, 32'h1);
    raise_errors(5'b00001, '{make_event(ERR_ALIGN, 5, 33, 40'hab_cdef_0124), '0, '0, '0, '0});
    if (!irq_error) fail("no error interrupt in the cycle after the error");
    read_expect(OffErrInfo, 32'h0021_0521);
    read_expect(OffErrAddrLo, 32'hcdef_0124);
    read_expect(OffErrAddrHi, 32'h0000_00ab);
    read_expect(OffErrCount, 32'h1);
    read_expect(OffIrqStatus, 32'h1);

    // Later errors count but keep the capture, all five producers in one cycle
    raise_errors(5'b00010, '{'0, make_event(ERR_OPCODE, 7, 1, 40'h1), '0, '0, '0});
    raise_errors(5'b11111,
                 '{
                     make_event(ERR_WINDOW, 1, 1, 40'h2),
                     make_event(ERR_ADDR, 2, 2, 40'h3),
                     make_event(ERR_CAS_BEAT, 3, 3, 40'h4),
                     make_event(ERR_LINK, 0, 2, 40'h5),
                     make_event(ERR_ABORT, 0, 0, 40'h6)
                 });
    read_expect(OffErrInfo, 32'h0021_0521);
    read_expect(OffErrCount, 32'h7);

    // Clear and capture again, lowest producer first
    apb_write(OffErrInfo, 32'h1);
    read_expect(OffErrInfo, 32'h0021_0520);
    raise_errors(5'b00110,
                 '{
                     '0,
                     make_event(ERR_ABORT, 9, 10, 40'h77_0000_0008),
                     make_event(ERR_DOORBELL, 11, 12, 40'h5),
                     '0,
                     '0
                 });
    read_expect(OffErrInfo, 32'h000a_0961);
    read_expect(OffErrAddrLo, 32'h0000_0008);
    read_expect(OffErrAddrHi, 32'h0000_0077);
    read_expect(OffErrCount, 32'h9);

    // The link producers: a dropped message with its reason in TAG and its
    // bits in ERR_ADDR_LO, then an abort and a held refusal
    apb_write(OffErrInfo, 32'h1);
    raise_errors(5'b11000,
                 '{
                     '0,
                     '0,
                     '0,
                     make_event(ERR_LINK, 0, int'(DROP_EPOCH), 40'h0000_0000_2a5b),
                     make_event(ERR_ABORT, 0, 0, 40'h12_3456_7818)
                 });
    read_expect(OffErrInfo, 32'h0002_00f1);
    read_expect(OffErrAddrLo, 32'h0000_2a5b);
    read_expect(OffErrAddrHi, 32'h0000_0000);
    apb_write(OffErrInfo, 32'h1);
    raise_errors(5'b10000, '{'0, '0, '0, '0, make_event(ERR_ABORT, 0, 0, 40'h12_3456_7818)});
    read_expect(OffErrInfo, 32'h0000_0061);
    read_expect(OffErrAddrLo, 32'h3456_7818);
    read_expect(OffErrAddrHi, 32'h0000_0012);
    apb_write(OffErrInfo, 32'h1);
    raise_errors(5'b00010, '{'0, make_event(ERR_HELD, 17, 40, 40'h12_3456_7800), '0, '0, '0});
    read_expect(OffErrInfo, 32'h0028_11e1);
    read_expect(OffErrCount, 32'd13);

    // Interrupt clear and enable
    apb_write(OffIrqStatus, 32'h1);
    if (irq_error) fail("error interrupt after its clear");
    read_expect(OffIrqStatus, 32'h0);
    apb_write(OffIrqEnable, 32'h0);
    raise_errors(5'b00100, '{'0, '0, make_event(ERR_ECC, 1, 1, 40'h8), '0, '0});
    cycles(2);
    if (irq_error) fail("error interrupt while disabled");
    read_expect(OffIrqStatus, 32'h1);
    apb_write(OffIrqEnable, 32'h1);
    if (!irq_error) fail("error interrupt after enable");
    apb_write(OffIrqEnable, 32'h2);
    if (irq_error || irq_threshold) fail("interrupt with its enable clear");
    read_expect(OffIrqStatus, 32'h1);

    // Count clear by any write
    apb_write(OffErrCount, 32'h1234_5678);
    read_expect(OffErrCount, 32'h0);

    // Clears in the same cycle as new errors: the errors win
    fork
      apb_write(OffErrInfo, 32'h1);
      begin
        cycles(2);
        raise_errors(5'b00010, '{'0, make_event(ERR_RECONFIG, 4, 4, 40'h44), '0, '0, '0});
      end
    join
    read_expect(OffErrInfo, 32'h0004_04c1);
    fork
      apb_write(OffErrCount, 32'h0);
      begin
        cycles(2);
        raise_errors(
            5'b01001,
            '{make_event(ERR_ADDR, 1, 1, 40'h1), '0, '0, make_event(ERR_LINK, 0, 1, 40'h1), '0});
      end
    join
    read_expect(OffErrCount, 32'h2);
    fork
      apb_write(OffIrqStatus, 32'h1);
      begin
        cycles(2);
        raise_errors(5'b10000, '{'0, '0, '0, '0, make_event(ERR_ABORT, 0, 0, 40'h1)});
      end
    join
    read_expect(OffIrqStatus, 32'h1);

    // Saturation, five at a time up to 0xfffa
    apb_write(OffErrCount, 32'h0);
    err_valid = '1;
    cycles(13106);
    err_valid = '0;
    read_expect(OffErrCount, 32'h0000_fffa);
    raise_errors(5'b11111, none);
    read_expect(OffErrCount, 32'h0000_ffff);
    raise_errors(5'b11111, none);
    raise_errors(5'b00001, none);
    read_expect(OffErrCount, 32'h0000_ffff);
    apb_write(OffErrCount, 32'h0);
    read_expect(OffErrCount, 32'h0);
  endtask

  task automatic test_interrupts();
    // Clears of threshold bits that are not set
    apb_write(OffIrqEnable, 32'h3);
    for (int k = 0; k < ThreshPendRegs; k++) begin
      apb_write(OffThreshPend + 12'(4 * k), $urandom, 4'($urandom));
      read_expect(OffThreshPend + 12'(4 * k), 32'h0);
    end
    cycles(2);
    if (irq_threshold) fail("threshold interrupt without a pending bit");
    read_expect(OffIrqStatus, {31'b0, m_irq_error});
    apb_write(OffIrqStatus, 32'h3);
    read_expect(OffIrqStatus, 32'h0);

    // Error interrupt follows status and enable
    for (int i = 0; i < 50; i++) begin
      err_event_t events[NumErrSources];
      foreach (events[j]) events[j] = random_event();
      case ($urandom_range(
          3
      ))
        0: raise_errors(NumErrSources'($urandom), events);
        1: apb_write(OffIrqStatus, $urandom);
        2: apb_write(OffIrqEnable, $urandom);
        default: cycles($urandom_range(3));
      endcase
    end
  endtask

  task automatic random_access(int gap);
    logic [11:0] addr;
    logic [31:0] rdata;
    bit          slverr;
    int          pick;
    pick = $urandom_range(99);
    if (pick < 50) addr = plain_regs[$urandom_range(NumPlainRegs-1)].offset;
    else if (pick < 65) begin
      addr = ($urandom_range(1) == 0 ? OffLinkCfg : OffLinkState) +
          12'(4 * $urandom_range(LinkEntries - 1));
    end else if (pick < 85) begin
      logic [11:0] special[$] = '{
          OffId,
          OffConfig,
          OffCtrl,
          OffStatus,
          OffErrInfo,
          OffErrAddrLo,
          OffErrAddrHi,
          OffErrCount,
          OffIrqStatus,
          OffObjCmd,
          OffThreshPend,
          OffClusterId,
          OffDomainUse + 12'(4 * $urandom_range(Domains - 1)),
          OffDomainViolation + 12'(4 * $urandom_range(Domains - 1)),
          OffEccCount,
          OffEccLast,
          OffScrub
      };
      addr = special[$urandom_range(special.size()-1)];
    end else addr = 12'($urandom);
    if ($urandom_range(3) != 0) addr[1:0] = 2'b00;
    if (addr == OffObjCmd && $urandom_range(1) == 0) begin
      apb_transfer(1'b1, addr, 32'($urandom_range(2, 1)), 4'($urandom_range(15, 1) | 1), rdata,
                   slverr, gap < 0 ? 0 : gap);
      return;
    end
    if (is_link_cfg(addr) && $urandom_range(1) == 0) begin
      apb_transfer(1'b1, addr, link_cfg_word(random_link_cfg(1'($urandom))) | 32'($urandom),
                   4'($urandom), rdata, slverr, gap < 0 ? 0 : gap);
      return;
    end
    if (gap < 0) begin
      apb_txn_t    txns[$];
      apb_result_t results[$];
      txns.push_back('{1'($urandom), addr, $urandom, 4'($urandom)});
      txns.push_back('{1'($urandom), addr, $urandom, 4'($urandom)});
      apb_back_to_back(txns, results);
    end else begin
      apb_transfer(1'($urandom), addr, $urandom, 4'($urandom), rdata, slverr, gap);
    end
  endtask

  task automatic test_random();
    start_random_errors(10);
    for (int round = 0; round < 4; round++) begin
      err_pct         = $urandom_range(30);
      idle_pct        = $urandom_range(100);
      busy_pct        = $urandom_range(20);
      thresh_pct      = $urandom_range(10);
      inject_done_pct = $urandom_range(10);
      cmd_ready_pct   = $urandom_range(100, 10);
      cmd_latency_max = $urandom_range(12);
      link_state_pct  = $urandom_range(100);
      link_abort_pct  = $urandom_range(5);
      dom_err_pct     = $urandom_range(20);
      cross_at_done   = 1'($urandom);
      corrected_pct   = $urandom_range(10);
      apb_write(OffTickDiv, 32'($urandom_range(6, 1)));
      apb_write(OffScrub, {16'b0, 8'($urandom_range(3)), 8'h1});
      for (int i = 0; i < 1500; i++) random_access(int'($urandom_range(4)) - 1);
    end
    stop_random_errors();
  endtask

  task automatic test_reset_traffic();
    logic [31:0] rdata;
    bit          slverr;
    start_random_errors(20);
    idle_pct        = 50;
    thresh_pct      = 5;
    inject_done_pct = 5;
    cmd_ready_pct   = 50;
    cmd_latency_max = 6;
    link_state_pct  = 20;
    link_abort_pct  = 2;
    dom_err_pct     = 10;
    corrected_pct   = 5;
    for (int round = 0; round < 6; round++) begin
      sweep_cycles = $urandom_range(60);
      for (int i = 0; i < 200; i++) random_access($urandom_range(2));
      apply_reset($urandom_range(3, 1));
      // A transfer starting in the first cycle after reset
      if (round % 2 == 0) begin
        apb_transfer(1'b0, OffQuota, 32'h0, 4'h0, rdata, slverr);
        if (rdata != 32'd4 || slverr) fail("first read after reset");
      end else begin
        apb_transfer(1'b1, OffObjCmd, 32'h1, 4'hf, rdata, slverr);
        if (slverr) fail("first command after reset");
        if (last_waits < int'(sweep_cycles) - 2) begin
          fail($sformatf(
               "command done after %0d waits in a sweep of %0d cycles", last_waits, sweep_cycles));
        end
      end
    end

    // A reset while a command waits for the engine, which restarts it
    sweep_cycles  = 0;
    cmd_ready_pct = 0;
    fork
      apb_transfer(1'b1, OffObjCmd, 32'h1, 4'hf, rdata, slverr);
      begin
        cycles(8);
        apply_reset(2);
        cycles(4);
        cmd_ready_pct = 100;
      end
    join
    if (slverr) fail("command across reset");
    cmd_ready_pct = 50;

    // A transfer whose setup phase falls in reset ends with one wait state
    for (int round = 0; round < 4; round++) begin
      apb_write(OffTickDiv, 32'h1111);
      fork
        apb_transfer(round[0], OffTickDiv, 32'h2222, 4'hf, rdata, slverr, 0, 1'b1);
        apply_reset(round / 2 + 2);
      join
      if (slverr) fail("error on a transfer across reset");
      if (!round[0] && rdata != 32'd64) fail("read across reset");
      read_expect(OffTickDiv, round[0] ? 32'h2222 : 32'd64);
    end
    stop_random_errors();
  endtask

  // Object commands

  task automatic set_object_window(int index, obj_mode_e mode, logic [31:0] count,
                                   logic [31:0] limit, logic [31:0] threshold);
    apb_write(OffObjIndex, 32'(index));
    apb_write(OffObjMode, 32'(mode));
    apb_write(OffObjCount, count);
    apb_write(OffObjLimit, limit);
    apb_write(OffObjThreshold, threshold);
  endtask

  task automatic read_object(int index);
    obj_state_t state;
    apb_write(OffObjIndex, 32'(index));
    apb_write(OffObjCmd, 32'h1);
    state = stub_objects[index];
    read_expect(OffObjMode, obj_mode_word(state));
    read_expect(OffObjCount, state.count);
    read_expect(OffObjLimit, state.limit);
    read_expect(OffObjThreshold, state.threshold);
    read_expect(OffObjRing, obj_ring_word(state));
  endtask

  task automatic test_obj_cmd();
    logic [31:0] rdata;
    bit          slverr;
    int          reads;
    int          writes;
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;

    // READ loads the window, including the read-only bits of OBJ_MODE
    for (int i = 0; i < 24; i++) read_object($urandom_range(BuiltObjects - 1));
    read_object(0);
    read_object(BuiltObjects - 1);

    // Mode writes keep the generation and waiter bits of the last READ
    do read_object($urandom_range(BuiltObjects - 1)); while (m_plain[PlainObjMode][5:4] == 2'b00);
    apb_write(OffObjMode, 32'hffff_fffa);
    apb_read(OffObjMode, rdata);

    // A WRITE loads nothing back into the window
    apb_write(OffObjCount, 32'd1);
    apb_write(OffObjLimit, 32'd5);
    apb_write(OffObjCmd, 32'h2);
    apb_read(OffObjMode, rdata);

    // WRITE sends the window and a READ sees generation 0 and no waiters
    set_object_window(5, MODE_CREDIT, 32'd3, 32'd7, 32'd2);
    apb_write(OffObjCmd, 32'h2);
    read_object(5);
    set_object_window(BuiltObjects - 2, MODE_BARRIER, 32'd0, 32'd8, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    read_object(BuiltObjects - 2);
    set_object_window(7, MODE_FLAG, 32'd1, 32'd0, 32'd1);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(8, MODE_OFF, 32'hffff_ffff, 32'd0, 32'd5);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(9, MODE_BARRIER, 32'd3, 32'd4, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(10, MODE_CREDIT, 32'hffff_fffe, 32'hffff_fffe, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(12, MODE_BARRIER, 32'hffff_fffe, 32'hffff_ffff, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(13, MODE_FLAG, 32'd0, 32'hffff_ffff, 32'd0);
    apb_write(OffObjCmd, 32'h2);

    // Refused WRITEs send nothing and change nothing
    reads  = cmds_read;
    writes = cmds_written;
    set_object_window(11, MODE_CREDIT, 32'd0, 32'd0, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_BARRIER, 32'd0, 32'd0, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_CREDIT, 32'd8, 32'd7, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_CREDIT, 32'h8000_0000, 32'h7fff_ffff, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_BARRIER, 32'd4, 32'd4, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_BARRIER, 32'd5, 32'd4, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_BARRIER, 32'hffff_ffff, 32'hffff_ffff, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_BARRIER, 32'd1, 32'd0, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_FLAG, 32'd2, 32'd0, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    set_object_window(11, MODE_FLAG, 32'hffff_ffff, 32'd5, 32'd0);
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    apb_write(OffObjCmd, 32'h1);
    if (cmds_written != writes || cmds_read != reads + 1) fail("refused WRITE reached the engine");

    // Only the written bytes make the command
    apb_write(OffObjCmd, 32'hffff_ff01, 4'h1);
    apb_write(OffObjCmd, 32'h0000_0200, 4'h2, 1'b1);
    apb_write(OffObjCmd, 32'h0000_0002, 4'h0, 1'b1);

    // Objects past the built ones are refused in the reduced build
    if (BuiltObjects < 256) begin
      apb_write(OffObjIndex, 32'(BuiltObjects));
      read_expect(OffObjIndex, 32'(BuiltObjects));
      apb_write(OffObjCmd, 32'h1, 4'hf, 1'b1);
      set_object_window(255, MODE_FLAG, 32'd0, 32'd1, 32'd0);
      apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    end

    // The engine takes its time, and answers in the cycle it takes the command
    for (int i = 0; i < 40; i++) begin
      cmd_ready_pct   = $urandom_range(100, 5);
      cmd_latency_max = $urandom_range(3) == 0 ? 0 : $urandom_range(20);
      if ($urandom_range(1) == 0) begin
        read_object($urandom_range(BuiltObjects - 1));
      end else begin
        logic [31:0] limit;
        case ($urandom_range(
            2
        ))
          0:       limit = 32'hffff_ffff;
          1:       limit = $urandom;
          default: limit = $urandom_range(2);
        endcase
        set_object_window($urandom_range(BuiltObjects - 1), obj_mode_e'($urandom_range(7)),
                          $urandom_range(1) == 0 ? $urandom : $urandom_range(2), limit, $urandom);
        apb_write(OffObjRing, $urandom_range(1) == 0 ? $urandom : $urandom_range(3));
        apb_transfer(1'b1, OffObjCmd, 32'h2, 4'hf, rdata, slverr);
      end
    end

    // Back to back with a register read
    for (int i = 0; i < 10; i++) begin
      apb_txn_t    txns   [$];
      apb_result_t results[$];
      txns = '{
          '{1'b1, OffObjIndex, 32'($urandom_range(BuiltObjects - 1)), 4'hf},
          '{1'b1, OffObjCmd, 32'h1, 4'hf},
          '{1'b0, OffObjCount, 32'h0, 4'h0},
          '{1'b0, OffObjMode, 32'h0, 4'h0}
      };
      apb_back_to_back(txns, results);
    end

    // A command waits for the sweep after reset, which STATUS shows
    cmd_ready_pct   = 100;
    cmd_latency_max = 2;
    sweep_cycles    = 2 * BuiltObjects;
    idle_pct        = 100;
    apply_reset(2);
    read_expect(OffStatus, 32'h5);
    apb_transfer(1'b1, OffObjCmd, 32'h1, 4'hf, rdata, slverr);
    if (slverr || last_waits < int'(sweep_cycles) - 8) begin
      fail($sformatf("command during the sweep: PSLVERR %0d after %0d waits", slverr, last_waits));
    end
    read_expect(OffStatus, 32'h1);
    sweep_cycles = 0;
    $display("object commands: %0d READ, %0d WRITE", cmds_read, cmds_written);
  endtask

  // Ring objects

  function automatic obj_state_t ring_state(logic [31:0] count, logic [31:0] size, int head);
    obj_state_t state;
    state            = random_state();
    state.mode       = MODE_RING;
    state.held       = 1'b0;
    state.generation = 1'b0;
    state.count      = count;
    state.limit      = size;
    state.head       = ring_idx_t'(head);
    state.tail       = ring_idx_t'((longint'(head) + longint'(count)) % longint'(size));
    return state;
  endfunction

  task automatic set_ring_window(int index, logic [31:0] count, logic [31:0] size, int head,
                                 logic [31:0] threshold = 32'h0);
    set_object_window(index, MODE_RING, count, size, threshold);
    apb_write(OffObjRing, 32'(head));
  endtask

  // A ring WRITE that the register block must take, checked at the engine
  task automatic ring_write_taken(int index, logic [31:0] count, logic [31:0] size, int head);
    int writes;
    writes = cmds_written;
    set_ring_window(index, count, size, head);
    apb_write(OffObjCmd, 32'h2);
    if (cmds_written != writes + 1) fail($sformatf("ring of %0d slots not written", size));
    if (stub_objects[index].mode != MODE_RING || stub_objects[index].count != count ||
        stub_objects[index].limit != size || stub_objects[index].head != ring_idx_t'(head)) begin
      fail($sformatf("ring %0d at the engine %p", index, stub_objects[index]));
    end
  endtask

  // A WRITE that must be refused with PSLVERR, reach no engine and change nothing
  task automatic write_refused(int index, obj_mode_e mode, logic [31:0] count, logic [31:0] size,
                               int head);
    int                reads;
    int                writes;
    obj_state_t        state;
    logic       [31:0] window;
    reads  = cmds_read;
    writes = cmds_written;
    state  = stub_objects[index];
    set_object_window(index, mode, count, size, 32'd1);
    apb_write(OffObjRing, 32'(head));
    apb_write(OffObjCmd, 32'h2, 4'hf, 1'b1);
    if (cmds_written != writes || cmds_read != reads) begin
      fail($sformatf(
           "refused WRITE of mode %0d, count %0d, size %0d, head %0d reached the engine",
           mode,
           count,
           size,
           head
           ));
    end
    if (stub_objects[index] != state) fail("refused WRITE changed the object");
    apb_read(OffObjMode, window);
    if (window[2:0] != 3'(mode)) fail($sformatf("OBJ_MODE 0x%08h after a refused WRITE", window));
    apb_read(OffObjRing, window);
    if (window[15:0] != 16'(head)) fail($sformatf("OBJ_RING 0x%08h after a refused WRITE", window));
  endtask

  task automatic test_obj_ring();
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;
    stub_churn      = 1'b0;

    // HEAD is read-write and TAIL read only, both 0 from reset
    read_expect(OffObjRing, 32'h0);
    apb_write(OffObjRing, 32'hffff_ffff);
    read_expect(OffObjRing, 32'h0000_ffff);
    apb_write(OffObjRing, 32'h1234_5678);
    read_expect(OffObjRing, 32'h0000_5678);
    apb_write(OffObjRing, 32'hab00_00cd, 4'h9);
    read_expect(OffObjRing, 32'h0000_56cd);
    apb_write(OffObjRing, 32'h0000_0000, 4'h0);
    read_expect(OffObjRing, 32'h0000_56cd);

    // TAIL loaded by READ keeps its value through writes, without PSLVERR
    stub_objects[20]            = ring_state(32'd5, 32'd9, 7);
    stub_objects[20].generation = 1'b0;
    stub_objects[20].waiters    = 1'b1;
    stub_objects[20].domain     = 2'd2;
    read_object(20);
    read_expect(OffObjRing, 32'h0003_0007);
    apb_write(OffObjRing, 32'hffff_0000);
    read_expect(OffObjRing, 32'h0003_0000);
    apb_write(OffObjRing, 32'h0000_0008, 4'h1);
    read_expect(OffObjRing, 32'h0003_0008);
    apb_write(OffObjRing, 32'h5555_aaaa, 4'hc);
    read_expect(OffObjRing, 32'h0003_0008);
    apb_write(OffObjRing, 32'h5555_aaaa, 4'h2);
    read_expect(OffObjRing, 32'h0003_aa08);

    // OBJ_MODE keeps three mode bits and the domain next to the read-only bits of the READ
    read_expect(OffObjMode, 32'h0000_0224);
    for (int mode = 0; mode < 8; mode++) begin
      apb_write(OffObjMode, 32'hffff_ff08 | 32'(mode));
      read_expect(OffObjMode, 32'h0000_0320 | 32'(mode));
    end
    apb_write(OffObjMode, 32'h0000_0004, 4'h1);
    read_expect(OffObjMode, 32'h0000_0324);

    // A reset clears both fields
    apply_reset(2);
    cycles(1);
    read_expect(OffObjRing, 32'h0);
    read_expect(OffObjMode, 32'h0);
    stub_churn = 1'b1;
  endtask

  task automatic test_ring_cmd();
    obj_mode_e others[4] = '{MODE_OFF, MODE_CREDIT, MODE_FLAG, MODE_BARRIER};
    cmd_ready_pct    = 100;
    cmd_latency_max  = 3;
    stub_churn       = 1'b0;

    // READ of a ring loads its size, count, head and tail
    stub_objects[30] = ring_state(32'd3, 32'd5, 4);
    read_object(30);
    read_expect(OffObjMode, 32'h0000_0004 | (32'(stub_objects[30].waiters) << 5) |
                (32'(stub_objects[30].domain) << 8));
    read_expect(OffObjCount, 32'd3);
    read_expect(OffObjLimit, 32'd5);
    read_expect(OffObjRing, 32'h0002_0004);
    stub_objects[31] = ring_state(32'd65535, 32'd65535, 65534);
    read_object(31);
    read_expect(OffObjRing, 32'hfffe_fffe);

    // READ of any other mode loads OBJ_RING as 0, whatever the engine reports
    foreach (others[i]) begin
      stub_objects[32]      = random_state();
      stub_objects[32].mode = others[i];
      stub_objects[32].head = ring_idx_t'(16'h1234 + i);
      stub_objects[32].tail = ring_idx_t'(16'h8765 - i);
      read_object(30);
      read_object(32);
      read_expect(OffObjRing, 32'h0);
    end

    // A READ and a write-back keep the ring where it was
    stub_objects[30] = ring_state(32'd3, 32'd5, 4);
    read_object(30);
    apb_write(OffObjThreshold, 32'd2);
    apb_write(OffObjCmd, 32'h2);
    if (stub_objects[30].head != 16'd4 || stub_objects[30].count != 3 ||
        stub_objects[30].limit != 5 || stub_objects[30].threshold != 2) begin
      fail($sformatf("ring after a write-back %p", stub_objects[30]));
    end
    read_object(30);
    read_expect(OffObjRing, 32'h0002_0004);

    // Accepted rings carry their head, at the bounds of size, count and head
    ring_write_taken(33, 32'd0, 32'd1, 0);
    ring_write_taken(33, 32'd1, 32'd1, 0);
    ring_write_taken(33, 32'd4, 32'd4, 3);
    ring_write_taken(33, 32'd0, 32'd4, 3);
    ring_write_taken(33, 32'd2, 32'd7, 6);
    ring_write_taken(34, 32'd65535, 32'd65535, 65534);
    ring_write_taken(34, 32'd0, 32'd65535, 0);
    ring_write_taken(BuiltObjects - 1, 32'd100, 32'd1000, 999);
    read_object(34);
    read_expect(OffObjRing, 32'h0000_0000);

    // Other modes take any head and send it as it stands
    apb_write(OffObjRing, 32'h0000_abcd);
    set_object_window(35, MODE_CREDIT, 32'd1, 32'd2, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    set_object_window(35, MODE_OFF, 32'd0, 32'd0, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    read_object(35);
    read_expect(OffObjRing, 32'h0);

    // Random rings, refused or not, back to back with the engine at random speed
    for (int i = 0; i < 200; i++) begin
      logic [31:0] size;
      logic [31:0] count;
      logic [31:0] rdata;
      bit          slverr;
      int          head;
      int          pick;
      cmd_ready_pct   = $urandom_range(100, 10);
      cmd_latency_max = $urandom_range(6);
      pick            = $urandom_range(3);
      case (pick)
        0:       size = $urandom_range(4, 1);
        1:       size = $urandom_range(65537, 65530);
        2:       size = $urandom;
        default: size = $urandom_range(300);
      endcase
      count = ($urandom_range(3) == 0) ? $urandom : $urandom_range(size + 1);
      head  = ($urandom_range(3) == 0) ? $urandom_range(65535) : $urandom_range(size);
      set_ring_window($urandom_range(BuiltObjects - 1), count, size, head, $urandom);
      apb_transfer(1'b1, OffObjCmd, 32'h2, 4'hf, rdata, slverr);
      if ($urandom_range(3) == 0) read_object($urandom_range(BuiltObjects - 1));
    end
    stub_churn = 1'b1;
    $display("object commands: %0d READ, %0d WRITE", cmds_read, cmds_written);
  endtask

  task automatic test_ring_refused();
    cmd_ready_pct   = 100;
    cmd_latency_max = 2;

    write_refused(40, MODE_RING, 32'd0, 32'd0, 0);
    write_refused(40, MODE_RING, 32'd0, 32'd65536, 0);
    write_refused(40, MODE_RING, 32'd1, 32'd65536, 1);
    write_refused(40, MODE_RING, 32'd0, 32'h8000_0000, 0);
    write_refused(40, MODE_RING, 32'd0, 32'hffff_ffff, 0);
    write_refused(40, MODE_RING, 32'd5, 32'd4, 0);
    write_refused(40, MODE_RING, 32'd65536, 32'd65535, 0);
    write_refused(40, MODE_RING, 32'hffff_ffff, 32'd4, 0);
    write_refused(40, MODE_RING, 32'd0, 32'd4, 4);
    write_refused(40, MODE_RING, 32'd2, 32'd4, 5);
    write_refused(40, MODE_RING, 32'd0, 32'd1, 1);
    write_refused(40, MODE_RING, 32'd0, 32'd65535, 65535);
    write_refused(40, MODE_RING, 32'd0, 32'd1000, 65535);
    for (int mode = 5; mode < 8; mode++) begin
      write_refused(41, obj_mode_e'(mode), 32'd0, 32'd1, 0);
      write_refused(41, obj_mode_e'(mode), 32'd0, 32'd0, 0);
      write_refused(41, obj_mode_e'(mode), 32'd3, 32'd4, 2);
    end

    // The 1.0 refusals still hold next to a valid head
    write_refused(42, MODE_CREDIT, 32'd0, 32'd0, 0);
    write_refused(42, MODE_CREDIT, 32'd5, 32'd4, 0);
    write_refused(42, MODE_BARRIER, 32'd4, 32'd4, 0);
    write_refused(42, MODE_FLAG, 32'd2, 32'd1, 0);

    // The same window becomes valid once the field at fault is fixed
    ring_write_taken(40, 32'd4, 32'd4, 3);
    read_object(40);
    read_expect(OffObjRing, 32'h0003_0003);
  endtask

  // Threshold bits and interrupt

  task automatic raise_threshold(int index, int length = 1);
    thresh_valid = 1'b1;
    thresh_obj   = obj_idx_t'(index);
    repeat (length) @(negedge clk);
    thresh_valid = 1'b0;
  endtask

  task automatic test_thresholds();
    int last;
    last = BuiltObjects - 1;
    apb_write(OffIrqEnable, 32'h2);
    raise_threshold(0);
    raise_threshold(31);
    raise_threshold(32);
    raise_threshold(last);
    cycles(1);
    if (!irq_threshold) fail("no threshold interrupt");
    read_expect(OffThreshPend, 32'h8000_0001);
    read_expect(OffThreshPend + 12'(4 * (ThreshPendRegs - 1)),
                (ThreshPendRegs == 2) ? 32'h8000_0001 : 32'h8000_0000);
    if (ThreshPendRegs > 2) read_expect(OffThreshPend + 12'h4, 32'h0000_0001);
    read_expect(OffIrqStatus, 32'h12);

    // IRQ_STATUS.THRESHOLD is read only and takes no clear
    apb_write(OffIrqStatus, 32'h2);
    read_expect(OffIrqStatus, 32'h12);

    // Write one to clear, by byte
    apb_write(OffThreshPend, 32'h8000_0001, 4'h1);
    read_expect(OffThreshPend, 32'h8000_0000);
    apb_write(OffThreshPend, 32'h8000_0000, 4'h7);
    read_expect(OffThreshPend, 32'h8000_0000);
    apb_write(OffThreshPend, 32'hffff_ffff);
    apb_write(OffThreshPend + 12'h4, 32'h1);
    read_expect(OffIrqStatus, 32'h12);
    apb_write(OffThreshPend + 12'(4 * (ThreshPendRegs - 1)), 32'h8000_0000);
    read_expect(OffIrqStatus, 32'h0);
    if (irq_threshold) fail("threshold interrupt after every clear");

    // A set in the cycle of its clear wins
    for (int delay = 0; delay < 4; delay++) begin
      raise_threshold(40);
      fork
        apb_write(OffThreshPend + 12'h4, 32'h0000_0100);
        begin
          cycles(delay);
          raise_threshold(40);
        end
      join
      cycles(2);
      apb_read(OffThreshPend + 12'h4, m_read_expect);
      apb_write(OffThreshPend + 12'h4, 32'hffff_ffff);
    end

    // Enable gates the level, status does not
    raise_threshold(3, 3);
    apb_write(OffIrqEnable, 32'h1);
    if (irq_threshold) fail("threshold interrupt while disabled");
    read_expect(OffIrqStatus, 32'h12);
    apb_write(OffIrqEnable, 32'h2);
    if (!irq_threshold) fail("threshold interrupt after enable");

    // Every object has its own bit
    for (int i = 0; i < BuiltObjects; i++) raise_threshold(i);
    for (int k = 0; k < ThreshPendRegs; k++) begin
      read_expect(OffThreshPend + 12'(4 * k), 32'hffff_ffff);
      apb_write(OffThreshPend + 12'(4 * k), 32'hffff_ffff);
    end
    read_expect(OffIrqStatus, 32'h0);
  endtask

  // Injection ARM with the other fields at reset

  task automatic test_parity();
    apb_write(OffEccInject, 32'h1);
    if (!inject_arm) fail("ECC_INJECT.ARM not driven");
    cycles(3);
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    if (inject_arm) fail("ECC_INJECT.ARM not cleared by the engine");
    read_expect(OffEccInject, 32'h0);

    // A write in the cycle of the clear wins, whatever it writes
    for (int delay = 0; delay < 3; delay++) begin
      for (int value = 0; value < 2; value++) begin
        apb_write(OffEccInject, 32'h1);
        fork
          apb_write(OffEccInject, 32'(value));
          begin
            cycles(delay);
            inject_done = 1'b1;
            @(negedge clk);
            inject_done = 1'b0;
          end
        join
        cycles(1);
        apb_read(OffEccInject, m_read_expect);
      end
    end
    apb_write(OffEccInject, 32'h1, 4'he);
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    read_expect(OffEccInject, 32'h0);
  endtask

  // Cluster link registers

  function automatic link_cfg_t make_link_cfg(bit enable, int root, logic [3:0] mask, int epoch);
    link_cfg_t entry;
    entry.enable = enable;
    entry.root   = cluster_id_t'(root);
    entry.mask   = mask;
    entry.epoch  = epoch_t'(epoch);
    return entry;
  endfunction

  // A configuration that is never refused here: the root and this cluster are members
  function automatic link_cfg_t random_link_cfg(bit enable);
    link_cfg_t entry;
    entry = make_link_cfg(enable, $urandom_range(3), 4'($urandom), $urandom_range(15));
    entry.mask[entry.root] = 1'b1;
    entry.mask[cluster_id] = 1'b1;
    return entry;
  endfunction

  // A write with its outcome checked at the register and at the link port
  task automatic link_write_check(int entry, logic [31:0] data, logic [3:0] strb, bit refused);
    int          writes;
    logic [31:0] previous;
    logic [31:0] expected;
    logic [31:0] stored;
    logic [11:0] offset;
    offset = OffLinkCfg + 12'(4 * entry);
    writes = link_writes;
    previous = link_cfg_word(link_table[entry]);
    expected = refused ?
        previous : (previous & ~byte_mask(strb)) | (data & byte_mask(strb) & LinkCfgFields);
    apb_write(offset, data, strb, refused);
    if (refused && link_writes != writes)
      fail($sformatf("refused write of entry %0d reached the link", entry));
    if (!refused && (link_writes != writes + 1 || last_write_index != combined_idx_t'(entry))) begin
      fail($sformatf("write of entry %0d not seen once at the link port", entry));
    end
    stored = link_cfg_word(link_table[entry]);
    if (stored != expected) begin
      fail($sformatf(
           "entry %0d holds 0x%08h after the write, expected 0x%08h", entry, stored, expected));
    end
    read_expect(offset, expected);
  endtask

  task automatic reset_with_cluster(int id);
    rst_n = 1'b0;
    cycles(1);
    cluster_id = cluster_id_t'(id);
    cycles(2);
    rst_n = 1'b1;
    cycles(1);
  endtask

  task automatic test_cluster_id();
    for (int id = 0; id < 4; id++) begin
      int other;
      reset_with_cluster(id);
      read_expect(OffClusterId, 32'(id));
      apb_write(OffClusterId, 32'hffff_ffff, 4'hf, 1'b1);
      apb_write(OffClusterId, 32'h0, 4'h0, 1'b1);
      read_expect(OffClusterId, 32'(id));

      // An enabled entry must have this cluster as a member
      for (int root = 0; root < 4; root++) begin
        for (int mask = 0; mask < 16; mask++) begin
          bit refused;
          refused = !mask[root] || !mask[id];
          link_write_check(root, link_cfg_word(make_link_cfg(1'b1, root, 4'(mask), mask)), 4'hf,
                           refused);
        end
      end
      other = (id + 1) % 4;
      link_write_check(4, link_cfg_word(make_link_cfg(1'b1, other, 4'(1 << other), 3)), 4'hf, 1'b1);
      link_write_check(4, link_cfg_word(make_link_cfg(1'b1, id, 4'(1 << id), 3)), 4'hf, 1'b0);
    end
  endtask

  task automatic test_link_cfg();
    link_cfg_t        entries[LinkEntries];
    logic      [31:0] rdata;
    bit               slverr;

    // Every entry takes a full write and reads back with its reserved bits 0
    foreach (entries[b]) begin
      entries[b] = random_link_cfg(1'($urandom));
      link_write_check(b, link_cfg_word(entries[b]) | ($urandom & ~LinkCfgFields), 4'hf, 1'b0);
    end
    foreach (entries[b]) read_expect(OffLinkCfg + 12'(4 * b), link_cfg_word(entries[b]));

    // All ones sets every field and no reserved bit
    link_write_check(0, 32'hffff_ffff, 4'hf, 1'b0);
    read_expect(OffLinkCfg, LinkCfgFields);

    // Each strobe pattern: bytes left out keep their value, and a merged value
    // that loses the root or this cluster is refused
    for (int strb = 0; strb < 16; strb++) begin
      repeat (6) begin
        int          entry;
        logic [31:0] data;
        logic [31:0] merged;
        entry = $urandom_range(LinkEntries - 1);
        data  = link_cfg_word(random_link_cfg(1'($urandom))) | ($urandom & ~LinkCfgFields);
        if ($urandom_range(3) == 0) data = $urandom;
        merged = (link_cfg_word(link_table[entry]) & ~byte_mask(4'(strb))) |
            (data & byte_mask(4'(strb)));
        link_write_check(entry, data, 4'(strb), link_refused(link_cfg_value(merged)));
      end
    end

    // A read right after a write sees the new value
    for (int i = 0; i < 20; i++) begin
      apb_txn_t    txns   [$];
      apb_result_t results[$];
      link_cfg_t   first;
      link_cfg_t   second;
      int          entry;
      entry = $urandom_range(LinkEntries - 1);
      first = random_link_cfg(1'($urandom));
      second = random_link_cfg(1'($urandom));
      txns = '{
          '{1'b1, OffLinkCfg + 12'(4 * entry), link_cfg_word(first), 4'hf},
          '{1'b0, OffLinkCfg + 12'(4 * entry), 32'h0, 4'h0},
          '{1'b1, OffLinkCfg + 12'(4 * entry), link_cfg_word(second), 4'h2},
          '{1'b0, OffLinkCfg + 12'(4 * entry), 32'h0, 4'h0}
      };
      apb_back_to_back(txns, results);
      if (results[1].rdata != link_cfg_word(first)) fail("LINK_CFG read right after its write");
    end

    // An abort of the entry that lands between the setup phase and the write
    // cycle is kept: the bytes left out come from the disabled entry
    link_write_check(3, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 9)), 4'hf, 1'b0);
    fork
      apb_transfer(1'b1, OffLinkCfg + 12'h00c, 32'h0005_0000, 4'h4, rdata, slverr);
      abort_after_setup(3, 0);
    join
    if (slverr) fail("LINK_CFG write across an abort refused");
    read_expect(OffLinkCfg + 12'h00c, link_cfg_word(make_link_cfg(1'b0, cluster_id, 4'hf, 5)));

    // The same race with ENABLE written: the written value wins
    link_write_check(3, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 5)), 4'hf, 1'b0);
    fork
      apb_transfer(1'b1, OffLinkCfg + 12'h00c, link_cfg_word(
                   make_link_cfg(1'b1, cluster_id, 4'h0, 0)), 4'h1, rdata, slverr);
      begin
        while (!(apb.psel && !apb.penable)) @(negedge clk);
        abort_request = 1'b1;
        abort_index   = 3;
        @(negedge clk);
        abort_request = 1'b0;
      end
    join
    read_expect(OffLinkCfg + 12'h00c, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 5)));
    $display("link table writes: %0d", link_writes);
  endtask

  // Disable an entry as an abort does, a given number of cycles after the
  // setup phase of the next transfer: 0 lands it before the write cycle, 1 in
  // the write cycle itself and 2 in the cycle after, while the answer comes
  // back
  task automatic abort_after_setup(int entry, int delay);
    while (!(apb.psel && !apb.penable)) @(negedge clk);
    repeat (delay) @(negedge clk);
    abort_request = 1'b1;
    abort_index   = combined_idx_t'(entry);
    @(negedge clk);
    abort_request = 1'b0;
  endtask

  // Partial LINK_CFG writes racing an abort of their entry. The bytes left
  // out come from the entry of the write cycle, the refusal is decided on the
  // value written, and an abort in the write cycle disables what was written.
  // A write to an entry that owes ABORTs waits until the last has left
  task automatic test_link_abort_wait();
    link_state_t owing;
    for (int round = 0; round < 40; round++) begin
      int b;
      b = $urandom_range(LinkEntries - 1);
      owing = '0;
      owing.owed_abort = $urandom_range(1);
      owing.owed = owing.owed_abort ? cluster_mask_t'($urandom_range(1, (1 << NumClusters) - 1)) : '0;
      owing.local_owed = !owing.owed_abort || $urandom_range(1);
      owing.local_abort = owing.local_owed;
      set_link_state(b, owing);
      link_write_check(b, $urandom & ~32'h1, 4'($urandom) | 4'h1, 1'b0);
      if (link_states[b] != '0) fail($sformatf("entry %0d state not cleared by the write", b));
    end
  endtask

  task automatic test_link_abort();
    int          kept;
    int          lifted;
    logic [31:0] rdata;
    bit          slverr;
    kept   = 0;
    lifted = 0;

    // Epoch alone over an enabled entry, the abort previous the write cycle
    link_write_check(9, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 9)), 4'hf, 1'b0);
    fork
      apb_transfer(1'b1, OffLinkCfg + 12'h024, 32'h0007_0000, 4'h4, rdata, slverr);
      abort_after_setup(9, 0);
    join
    if (slverr) fail("epoch write over an aborted entry refused");
    if (last_write_cfg.enable) fail("epoch write enabled an aborted entry again");
    read_expect(OffLinkCfg + 12'h024, link_cfg_word(make_link_cfg(1'b0, cluster_id, 4'hf, 7)));

    // A mask without the root is refused over the enabled entry, and taken
    // once the abort has disabled it
    link_write_check(9, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 9)), 4'hf, 1'b0);
    link_write_check(9, 32'(1 << (8 + (int'(cluster_id) + 1) % 4)), 4'h2, 1'b1);
    fork
      apb_transfer(1'b1, OffLinkCfg + 12'h024, 32'(1 << (8 + (int'(cluster_id) + 1) % 4)), 4'h2,
                   rdata, slverr);
      abort_after_setup(9, 0);
    join
    if (slverr) fail("mask write over an aborted entry refused");
    read_expect(OffLinkCfg + 12'h024, link_cfg_word(
                make_link_cfg(1'b0, cluster_id, 4'(1 << (int'(cluster_id) + 1) % 4), 9)));

    // No byte enabled: the entry is written again as the abort left it
    link_write_check(9, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'hf, 2)), 4'hf, 1'b0);
    fork
      apb_transfer(1'b1, OffLinkCfg + 12'h024, 32'hffff_ffff, 4'h0, rdata, slverr);
      abort_after_setup(9, 0);
    join
    read_expect(OffLinkCfg + 12'h024, link_cfg_word(make_link_cfg(1'b0, cluster_id, 4'hf, 2)));

    // Every strobe pattern, with the abort previous, in and after the write cycle
    for (int round = 0; round < 240; round++) begin
      int               entry;
      int               delay;
      int               writes;
      logic      [ 3:0] strb;
      logic      [31:0] data;
      link_cfg_t        previous;
      link_cfg_t        base;
      link_cfg_t        merged;
      link_cfg_t        expected;
      bit               refused;
      entry = $urandom_range(LinkEntries - 1);
      delay = round % 3;
      strb  = 4'(round / 3);
      data  = (round % 4 == 0) ? $urandom : link_cfg_word(random_link_cfg(1'($urandom)));
      link_write_check(entry, link_cfg_word(random_link_cfg(1'b1)), 4'hf, 1'b0);
      previous = link_table[entry];
      base = previous;
      if (delay == 0) base.enable = 1'b0;
      merged  = link_cfg_value((link_cfg_word(base) & ~byte_mask(strb)) | (data & byte_mask(strb)));
      refused = link_refused(merged);
      if (delay == 0) begin
        expected = refused ? base : merged;
      end else begin
        expected = refused ? previous : merged;
        expected.enable = 1'b0;
      end
      writes = link_writes;
      fork
        apb_transfer(1'b1, OffLinkCfg + 12'(4 * entry), data, strb, rdata, slverr);
        abort_after_setup(entry, delay);
      join
      if (slverr != refused) begin
        fail($sformatf(
             "LINK_CFG write 0x%08h strobes %b abort at %0d: PSLVERR %0d", data, strb, delay, slverr
             ));
      end
      if (link_writes != writes + (refused ? 0 : 1)) fail("link write count across an abort");
      if (link_table[entry] != expected) begin
        fail($sformatf(
             "entry %0d is %p after a write and an abort at %0d, expected %p",
             entry,
             link_table[entry],
             delay,
             expected
             ));
      end
      read_expect(OffLinkCfg + 12'(4 * entry), link_cfg_word(expected));
      if (delay == 0 && !strb[0] && !refused) kept++;
      merged =
          link_cfg_value((link_cfg_word(previous) & ~byte_mask(strb)) | (data & byte_mask(strb)));
      if (delay == 0 && !strb[0] && !refused && link_refused(merged)) lifted++;
    end
    if (kept == 0 || lifted == 0) begin
      fail($sformatf("aborts kept %0d, refusals lifted %0d", kept, lifted));
    end
    $display("aborts kept by partial writes: %0d, refusals lifted by an abort: %0d", kept, lifted);
  endtask

  task automatic test_link_refused();
    for (int id = 0; id < 4; id++) begin
      reset_with_cluster(id);
      link_refusals();
    end
  endtask

  task automatic link_refusals();
    int other;
    int third;
    other = (int'(cluster_id) + 1) % 4;
    third = (int'(cluster_id) + 2) % 4;

    // Full writes with ENABLE set
    link_write_check(5, link_cfg_word(make_link_cfg(1'b1, other, 4'(1 << cluster_id), 1)), 4'hf,
                     1'b1);
    link_write_check(5, link_cfg_word(make_link_cfg(1'b1, other, 4'(1 << other), 1)), 4'hf, 1'b1);
    link_write_check(5, link_cfg_word(make_link_cfg(1'b1, other, 4'h0, 1)), 4'hf, 1'b1);
    link_write_check(5, link_cfg_word(make_link_cfg(1'b1, cluster_id, 4'(1 << other), 1)), 4'hf,
                     1'b1);
    link_write_check(5, link_cfg_word(
                     make_link_cfg(1'b1, third, 4'(1 << other | 1 << cluster_id), 1)), 4'hf, 1'b1);

    // A disabled entry takes any mask
    link_write_check(6, link_cfg_word(make_link_cfg(1'b0, other, 4'h0, 2)), 4'hf, 1'b0);
    link_write_check(6, link_cfg_word(make_link_cfg(1'b0, other, 4'(1 << cluster_id), 2)), 4'hf,
                     1'b0);

    // ENABLE over a mask without the root, the root written again unchanged
    link_write_check(6, 32'(other << 4) | 32'h1, 4'h1, 1'b1);
    link_write_check(6, 32'hffff_ff01 | 32'(other << 4), 4'h1, 1'b1);

    // MASK alone, then ENABLE
    link_write_check(6, 32'(1 << (8 + other) | 1 << (8 + cluster_id)), 4'h2, 1'b0);
    link_write_check(6, 32'(other << 4) | 32'h1, 4'h1, 1'b0);

    // MASK alone over an enabled entry: without this cluster, without the root, empty
    link_write_check(6, 32'(1 << (8 + other)), 4'h2, 1'b1);
    link_write_check(6, 32'(1 << (8 + cluster_id)), 4'h2, 1'b1);
    link_write_check(6, 32'h0, 4'h2, 1'b1);

    // ROOT moved outside the mask, with and without ENABLE
    link_write_check(6, 32'(third << 4) | 32'h1, 4'h1, 1'b1);
    link_write_check(6, 32'(third << 4), 4'h1, 1'b0);

    // No byte enabled: the entry is written again with its own value
    link_write_check(7, link_cfg_word(random_link_cfg(1'b1)), 4'hf, 1'b0);
    link_write_check(7, 32'h0, 4'h0, 1'b0);
    link_write_check(7, 32'hffff_ffff, 4'h8, 1'b0);

    // ENABLE = 0 with an empty mask
    link_write_check(7, 32'h000f_0000, 4'hf, 1'b0);
  endtask

  task automatic set_link_state(int entry, link_state_t value);
    state_index   = combined_idx_t'(entry);
    state_value   = value;
    state_request = 1'b1;
    @(negedge clk);
    state_request = 1'b0;
  endtask

  task automatic test_link_state();
    // Register bit of each bit of the state, LOCAL_GENERATION first
    int register_bit[13] = '{15, 14, 13, 12, 8, 9, 10, 11, 4, 5, 6, 7, 0};

    abort_drain = 1'b0;

    // One field bit at a time on every entry
    for (int b = 0; b < LinkEntries; b++) begin
      for (int k = 0; k < 13; k++) begin
        set_link_state(b, link_state_t'(1 << k));
        read_expect(OffLinkState + 12'(4 * b), 32'(1) << register_bit[k]);
      end
      set_link_state(b, '1);
      read_expect(OffLinkState + 12'(4 * b), 32'h0000_fff1);
    end

    // Read only: writes are refused, change nothing and never reach the link
    for (int b = 0; b < LinkEntries; b++) begin
      int writes;
      writes = link_writes;
      set_link_state(b, link_state_t'($urandom));
      apb_write(OffLinkState + 12'(4 * b), 32'hffff_ffff, 4'hf, 1'b1);
      apb_write(OffLinkState + 12'(4 * b), 32'h0, 4'h0, 1'b1);
      apb_write(OffLinkState + 12'(4 * b), $urandom, 4'($urandom), 1'b1);
      if (link_writes != writes) fail("LINK_STATE write reached the link");
      read_expect(OffLinkState + 12'(4 * b), link_state_word(link_states[b]));
    end

    // A LINK_CFG write clears the entry's state in the link table, once the
    // ABORTs it owes have left
    abort_drain = 1'b1;
    set_link_state(2, '1);
    link_write_check(2, 32'h0, 4'hf, 1'b0);
    read_expect(OffLinkState + 12'h008, 32'h0);

    // State that changes every cycle reads as it was in the setup cycle
    link_state_pct = 100;
    for (int i = 0; i < 300; i++) begin
      logic [31:0] rdata;
      apb_read(OffLinkState + 12'(4 * $urandom_range(LinkEntries - 1)), rdata);
    end
    link_state_pct = 0;
  endtask

  task automatic test_obj_held();
    logic [31:0] held_window;
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;
    stub_churn      = 1'b0;

    // READ loads HELD with the rest of the state
    for (int i = 0; i < 16; i++) begin
      int index;
      index = $urandom_range(BuiltObjects - 1);
      stub_objects[index].held = 1'(i);
      read_object(index);
      if (m_plain[PlainObjMode][6] != 1'(i)) fail("OBJ_MODE.HELD after READ");
    end

    // HELD is read only, and a mode write keeps it
    stub_objects[3]      = random_state();
    stub_objects[3].held = 1'b1;
    read_object(3);
    held_window = obj_mode_word(stub_objects[3]) & ~32'h307;
    apb_write(OffObjMode, 32'hffff_ffff);
    read_expect(OffObjMode, held_window | 32'h307);
    apb_write(OffObjMode, 32'h0);
    read_expect(OffObjMode, held_window);
    apb_write(OffObjMode, 32'h40, 4'h1);
    read_expect(OffObjMode, held_window);

    // A WRITE loads nothing, and the engine clears HELD with the record
    set_object_window(3, MODE_BARRIER, 32'd0, 32'd4, 32'd0);
    apb_write(OffObjCmd, 32'h2);
    read_expect(OffObjMode, held_window | 32'h3);
    read_object(3);
    read_expect(OffObjMode, 32'h3);
    stub_churn = 1'b1;
  endtask

  // Monitor tick

  task automatic test_tick();
    int seen;
    int periods[$] = '{1, 2, 3, 7, 64, 300};
    seen = ticks_seen;
    cycles(200);
    if (ticks_seen - seen < 2) fail("no tick at the reset divider");
    foreach (periods[i]) begin
      apb_write(OffTickDiv, 32'(periods[i]));
      seen = ticks_seen;
      cycles(4 * periods[i] + 3);
      if (ticks_seen - seen < 4)
        fail($sformatf("%0d ticks at divider %0d", ticks_seen - seen, periods[i]));
    end

    // Divider 0 stops the tick, and a write restarts the count
    apb_write(OffTickDiv, 32'h0);
    seen = ticks_seen;
    cycles(500);
    if (ticks_seen != seen) fail("tick with divider 0");
    apb_write(OffTickDiv, 32'h5);
    for (int i = 0; i < 20; i++) begin
      cycles($urandom_range(9));
      apb_write(OffTickDiv, 32'($urandom_range(6, 4)), 4'($urandom_range(15)));
    end
    apb_write(OffTickDiv, 32'h1_0002, 4'h3);
    cycles(20);
  endtask

  task automatic check_header(string name, logic [63:0] expected);
    longint unsigned value;
    if (asu_header_value(name, value) == 0) begin
      fail($sformatf("header has no %s", name));
    end else if (value != expected) begin
      fail($sformatf("header %s = 0x%0h, expected 0x%0h", name, value, expected));
    end
  endtask

  task automatic test_header();
    int checked;
    string names[$];
    logic [63:0] values[$];

    // Register map
    names = '{
        "REG_ID",
        "REG_CONFIG",
        "REG_CTRL",
        "REG_STATUS",
        "REG_MEM_BASE_LO",
        "REG_MEM_BASE_HI",
        "REG_MEM_MASK_LO",
        "REG_MEM_MASK_HI",
        "REG_OBJ_BASE_LO",
        "REG_OBJ_BASE_HI",
        "REG_QUOTA",
        "REG_TICK_DIV",
        "REG_PARITY_INJECT",
        "REG_ERR_INFO",
        "REG_ERR_ADDR_LO",
        "REG_ERR_ADDR_HI",
        "REG_ERR_COUNT",
        "REG_IRQ_STATUS",
        "REG_IRQ_ENABLE",
        "REG_OBJ_INDEX",
        "REG_OBJ_MODE",
        "REG_OBJ_COUNT",
        "REG_OBJ_LIMIT",
        "REG_OBJ_THRESHOLD",
        "REG_OBJ_CMD",
        "REG_THRESH_PEND0",
        "REG_THRESH_PEND7",
        "THRESH_PEND_REGS",
        "ID_VALUE",
        "REG_CLUSTER_ID",
        "REG_LINK_CFG0",
        "REG_LINK_CFG15",
        "REG_LINK_STATE0",
        "REG_LINK_STATE15",
        "LINK_ENTRIES"
    };
    values = '{
        OffId,
        OffConfig,
        OffCtrl,
        OffStatus,
        OffMemBaseLo,
        OffMemBaseHi,
        OffMemMaskLo,
        OffMemMaskHi,
        OffObjBaseLo,
        OffObjBaseHi,
        OffQuota,
        OffTickDiv,
        OffEccInject,
        OffErrInfo,
        OffErrAddrLo,
        OffErrAddrHi,
        OffErrCount,
        OffIrqStatus,
        OffIrqEnable,
        OffObjIndex,
        OffObjMode,
        OffObjCount,
        OffObjLimit,
        OffObjThreshold,
        OffObjCmd,
        OffThreshPend,
        OffThreshPend + 12'h1c,
        32'd8,
        IdExpected,
        OffClusterId,
        OffLinkCfg,
        OffLinkCfg + 12'h3c,
        OffLinkState,
        OffLinkState + 12'h3c,
        32'd16
    };

    // Fields
    names = {
      names,
      "CONFIG_TRACKERS_MASK",
      "CONFIG_WAITERS_MASK",
      "CONFIG_MONITORS_MASK",
      "CONFIG_LOG2_OBJECTS_MASK",
      "CONFIG_LOG2_LINES_MASK",
      "CONFIG_TRACKERS_SHIFT",
      "CONFIG_WAITERS_SHIFT",
      "CONFIG_MONITORS_SHIFT",
      "CONFIG_LOG2_OBJECTS_SHIFT",
      "CONFIG_LOG2_LINES_SHIFT",
      "CTRL_FLUSH_MASK",
      "STATUS_IDLE_MASK",
      "STATUS_FLUSH_BUSY_MASK",
      "STATUS_INIT_BUSY_MASK",
      "MEM_BASE_LO_MASK",
      "MEM_BASE_HI_MASK",
      "MEM_MASK_LO_MASK",
      "MEM_MASK_HI_MASK",
      "OBJ_BASE_LO_MASK",
      "OBJ_BASE_HI_MASK",
      "OBJ_STRIDE",
      "OBJ_WINDOW_BYTES",
      "QUOTA_MASK",
      "QUOTA_MAX",
      "TICK_DIV_MASK",
      "PARITY_INJECT_ARM_MASK",
      "ERR_INFO_VALID_MASK",
      "ERR_INFO_CODE_MASK",
      "ERR_INFO_CODE_SHIFT",
      "ERR_INFO_SOURCE_MASK",
      "ERR_INFO_SOURCE_SHIFT",
      "ERR_INFO_TAG_MASK",
      "ERR_INFO_TAG_SHIFT",
      "ERR_ADDR_HI_MASK",
      "ERR_COUNT_MASK",
      "IRQ_ERROR_MASK",
      "IRQ_THRESHOLD_MASK",
      "OBJ_INDEX_MASK",
      "OBJ_MODE_MODE_MASK",
      "OBJ_MODE_GENERATION_MASK",
      "OBJ_MODE_WAITERS_MASK",
      "OBJ_CMD_READ",
      "OBJ_CMD_WRITE",
      "CTRL_FLUSH_SHIFT",
      "STATUS_IDLE_SHIFT",
      "STATUS_FLUSH_BUSY_SHIFT",
      "STATUS_INIT_BUSY_SHIFT",
      "QUOTA_SHIFT",
      "TICK_DIV_SHIFT",
      "PARITY_INJECT_ARM_SHIFT",
      "ERR_INFO_VALID_SHIFT",
      "ERR_COUNT_SHIFT",
      "IRQ_ERROR_SHIFT",
      "IRQ_THRESHOLD_SHIFT",
      "OBJ_INDEX_SHIFT",
      "OBJ_MODE_MODE_SHIFT",
      "OBJ_MODE_GENERATION_SHIFT",
      "OBJ_MODE_WAITERS_SHIFT",
      "OBJ_MODE_HELD_SHIFT",
      "OBJ_MODE_HELD_MASK",
      "CLUSTER_ID_SHIFT",
      "CLUSTER_ID_MASK",
      "LINK_CFG_ENABLE_SHIFT",
      "LINK_CFG_ENABLE_MASK",
      "LINK_CFG_ROOT_SHIFT",
      "LINK_CFG_ROOT_MASK",
      "LINK_CFG_MASK_SHIFT",
      "LINK_CFG_MASK_MASK",
      "LINK_CFG_EPOCH_SHIFT",
      "LINK_CFG_EPOCH_MASK",
      "LINK_STATE_GENERATION_SHIFT",
      "LINK_STATE_GENERATION_MASK",
      "LINK_STATE_ARRIVED_SHIFT",
      "LINK_STATE_ARRIVED_MASK",
      "LINK_STATE_OWED_SHIFT",
      "LINK_STATE_OWED_MASK",
      "LINK_STATE_OWED_ABORT_SHIFT",
      "LINK_STATE_OWED_ABORT_MASK",
      "LINK_STATE_LOCAL_OWED_SHIFT",
      "LINK_STATE_LOCAL_OWED_MASK",
      "LINK_STATE_LOCAL_ABORT_SHIFT",
      "LINK_STATE_LOCAL_ABORT_MASK",
      "LINK_STATE_LOCAL_GENERATION_SHIFT",
      "LINK_STATE_LOCAL_GENERATION_MASK"
    };
    values = {
      values,
      32'h0000_00ff,
      32'h0000_ff00,
      32'h00ff_0000,
      32'h0f00_0000,
      32'hf000_0000,
      32'd0,
      32'd8,
      32'd16,
      32'd24,
      32'd28,
      32'h1,
      32'h1,
      32'h2,
      32'h4,
      32'hffff_ffc0,
      32'hff,
      32'hffff_ffc0,
      32'hff,
      32'hffff_f800,
      32'hff,
      32'd8,
      32'd2048,
      32'h3f,
      32'd32,
      32'hffff,
      32'h1,
      32'h1,
      32'hf0,
      32'd4,
      32'h1f00,
      32'd8,
      32'h3f_0000,
      32'd16,
      32'hff,
      32'hffff,
      32'h1,
      32'h2,
      32'hff,
      32'h7,
      32'h10,
      32'h20,
      32'd1,
      32'd2,
      32'd0,
      32'd0,
      32'd1,
      32'd2,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd1,
      32'd0,
      32'd0,
      32'd4,
      32'd5,
      32'd6,
      32'h40,
      32'd0,
      32'h3,
      32'd0,
      32'h1,
      32'd4,
      32'h30,
      32'd8,
      32'hf00,
      32'd16,
      32'hf_0000,
      32'd0,
      32'h1,
      32'd4,
      32'hf0,
      32'd8,
      32'hf00,
      32'd12,
      32'h1000,
      32'd13,
      32'h2000,
      32'd14,
      32'h4000,
      32'd15,
      32'h8000
    };

    // Encodings shared with the package
    names = {
      names,
      "MODE_OFF",
      "MODE_CREDIT",
      "MODE_FLAG",
      "MODE_BARRIER",
      "SIZE_32",
      "SIZE_64",
      "ST_OK",
      "ST_FAIL",
      "ST_RETRY",
      "ST_TIMEOUT",
      "ST_ERROR"
    };
    values = {
      values,
      32'(MODE_OFF),
      32'(MODE_CREDIT),
      32'(MODE_FLAG),
      32'(MODE_BARRIER),
      32'(SIZE_32),
      32'(SIZE_64),
      32'(ST_OK),
      32'(ST_FAIL),
      32'(ST_RETRY),
      32'(ST_TIMEOUT),
      32'(ST_ERROR)
    };
    for (int op = 0; op < 32; op++) begin
      opcode_e code;
      code = opcode_e'(op);
      if (code.name() != "") begin
        names.push_back(code.name());
        values.push_back(32'(op));
      end
    end
    for (int e = 0; e < 16; e++) begin
      err_code_e code;
      code = err_code_e'(e);
      if (code.name() != "") begin
        names.push_back(code.name());
        values.push_back(32'(e));
      end
    end
    for (int k = 0; k < 4; k++) begin
      link_kind_e kind;
      kind = link_kind_e'(k);
      if (kind.name() != "") begin
        names.push_back(kind.name());
        values.push_back(32'(k));
      end
    end
    for (int d = 0; d < 16; d++) begin
      link_drop_e reason;
      reason = link_drop_e'(d);
      if (reason.name() != "") begin
        names.push_back({"LINK_", reason.name()});
        values.push_back(32'(d));
      end
    end

    // Link message fields as the package packs them
    names.push_back("LINK_MSG_BITS");
    values.push_back($bits(link_msg_t));
    for (int f = 0; f < 6; f++) begin
      string            field;
      link_msg_t        message;
      logic      [31:0] mask;
      int               shift;
      message = '0;
      case (f)
        0: begin
          field = "GENERATION";
          message.generation = '1;
        end
        1: begin
          field = "EPOCH";
          message.epoch = '1;
        end
        2: begin
          field = "BARRIER";
          message.barrier = '1;
        end
        3: begin
          field = "SOURCE";
          message.source = '1;
        end
        4: begin
          field = "DESTINATION";
          message.destination = '1;
        end
        default: begin
          field = "KIND";
          message.kind = link_kind_e'('1);
        end
      endcase
      mask  = 32'(message);
      shift = 0;
      while (!mask[shift]) shift++;
      names.push_back({"LINK_MSG_", field, "_MASK"});
      values.push_back(mask);
      names.push_back({"LINK_MSG_", field, "_SHIFT"});
      values.push_back(32'(shift));
    end

    // Ring register, and the 64-bit object data: count, generation, mode bits
    // 1 and 0, waiters, held and mode bit 2 as the READ layout gives them,
    // and the slot index where the package puts it
    names = {
      names,
      "REG_OBJ_RING",
      "OBJ_RING_HEAD_SHIFT",
      "OBJ_RING_HEAD_MASK",
      "OBJ_RING_TAIL_SHIFT",
      "OBJ_RING_TAIL_MASK",
      "RING_SIZE_MAX",
      "MODE_RING",
      "OBJ_DATA_COUNT_SHIFT",
      "OBJ_DATA_COUNT_MASK",
      "OBJ_DATA_GENERATION_SHIFT",
      "OBJ_DATA_GENERATION_MASK",
      "OBJ_DATA_MODE_LOW_SHIFT",
      "OBJ_DATA_MODE_LOW_MASK",
      "OBJ_DATA_WAITERS_SHIFT",
      "OBJ_DATA_WAITERS_MASK",
      "OBJ_DATA_HELD_SHIFT",
      "OBJ_DATA_HELD_MASK",
      "OBJ_DATA_MODE_HIGH_SHIFT",
      "OBJ_DATA_MODE_HIGH_MASK",
      "OBJ_DATA_SLOT_SHIFT",
      "OBJ_DATA_SLOT_MASK"
    };
    values = {
      values,
      64'(OffObjRing),
      64'd0,
      64'h0000_ffff,
      64'd16,
      64'hffff_0000,
      64'(RingMaxSize),
      64'(MODE_RING),
      64'd0,
      64'h0000_0000_ffff_ffff,
      64'd32,
      64'h0000_0001_0000_0000,
      64'd33,
      64'h0000_0006_0000_0000,
      64'd35,
      64'h0000_0008_0000_0000,
      64'd36,
      64'h0000_0010_0000_0000,
      64'd37,
      64'h0000_0020_0000_0000,
      64'(SlotFieldLsb),
      ((64'd1 << SlotFieldWidth) - 64'd1) << SlotFieldLsb
    };

    // Domain registers and fields
    names = {
      names,
      "REG_SRC_DOMAIN0",
      "REG_SRC_DOMAIN1",
      "SRC_DOMAIN_REGS",
      "REG_DMA_DOMAIN",
      "REG_DOMAIN_LIMIT0",
      "REG_DOMAIN_LIMIT3",
      "REG_DOMAIN_USE0",
      "REG_DOMAIN_USE3",
      "REG_DOMAIN_VIOLATION0",
      "REG_DOMAIN_VIOLATION3",
      "DOMAINS",
      "IRQ_DOMAIN_SHIFT",
      "IRQ_DOMAIN_MASK",
      "IRQ_STATUS_THRESHOLD_DOMAIN_SHIFT",
      "IRQ_STATUS_THRESHOLD_DOMAIN_MASK",
      "IRQ_ENABLE_THRESHOLD_DOMAIN_SHIFT",
      "IRQ_ENABLE_THRESHOLD_DOMAIN_MASK",
      "OBJ_MODE_DOMAIN_SHIFT",
      "OBJ_MODE_DOMAIN_MASK",
      "DOMAIN_BITS",
      "DOMAIN_MASK",
      "DOMAINS_PER_REG",
      "DOMAIN_POOL_SHIFT",
      "DOMAIN_POOL_MASK",
      "DOMAIN_MONITOR_SHIFT",
      "DOMAIN_MONITOR_MASK",
      "DOMAIN_TRACKER_SHIFT",
      "DOMAIN_TRACKER_MASK",
      "DOMAIN_VIOLATION_SHIFT",
      "DOMAIN_VIOLATION_MASK"
    };
    values = {
      values,
      64'(OffSrcDomain),
      64'(OffSrcDomain + 12'h4),
      64'd2,
      64'(OffDmaDomain),
      64'(OffDomainLimit),
      64'(OffDomainLimit + 12'hc),
      64'(OffDomainUse),
      64'(OffDomainUse + 12'hc),
      64'(OffDomainViolation),
      64'(OffDomainViolation + 12'hc),
      64'(Domains),
      64'd2,
      64'h4,
      64'd4,
      64'hf0,
      64'd3,
      64'h38,
      64'd8,
      64'h300,
      64'd2,
      64'h3,
      64'd16,
      64'd0,
      64'h7f,
      64'd8,
      64'h3f00,
      64'd16,
      64'h3f_0000,
      64'd0,
      64'hffff
    };
    // ECC registers and fields, and the names they had before ECC
    names = {
      names,
      "REG_ECC_INJECT",
      "ECC_INJECT_ARM_SHIFT",
      "ECC_INJECT_ARM_MASK",
      "ECC_INJECT_USE_A_SHIFT",
      "ECC_INJECT_USE_A_MASK",
      "ECC_INJECT_USE_B_SHIFT",
      "ECC_INJECT_USE_B_MASK",
      "ECC_INJECT_BIT_A_SHIFT",
      "ECC_INJECT_BIT_A_MASK",
      "ECC_INJECT_BIT_B_SHIFT",
      "ECC_INJECT_BIT_B_MASK",
      "REG_ECC_COUNT",
      "ECC_COUNT_SHIFT",
      "ECC_COUNT_MASK",
      "REG_ECC_LAST",
      "ECC_LAST_SHIFT",
      "ECC_LAST_MASK",
      "REG_SCRUB",
      "SCRUB_ENABLE_SHIFT",
      "SCRUB_ENABLE_MASK",
      "SCRUB_PENDING_SHIFT",
      "SCRUB_PENDING_MASK",
      "SCRUB_INTERVAL_SHIFT",
      "SCRUB_INTERVAL_MASK",
      "SCRUB_NEXT_SHIFT",
      "SCRUB_NEXT_MASK",
      "IRQ_STATUS_CORRECTED_SHIFT",
      "IRQ_STATUS_CORRECTED_MASK",
      "IRQ_ENABLE_CORRECTED_SHIFT",
      "IRQ_ENABLE_CORRECTED_MASK",
      "ERR_PARITY"
    };
    values = {
      values,
      64'(OffEccInject),
      64'd0,
      64'h1,
      64'd1,
      64'h2,
      64'd2,
      64'h4,
      64'd8,
      64'h7f00,
      64'd16,
      64'h7f_0000,
      64'(OffEccCount),
      64'd0,
      64'hffff,
      64'(OffEccLast),
      64'd0,
      64'hff,
      64'(OffScrub),
      64'd0,
      64'h1,
      64'd1,
      64'h2,
      64'd8,
      64'hff00,
      64'd16,
      64'hff_0000,
      64'd3,
      64'h8,
      64'd6,
      64'h40,
      64'hb
    };
    if (RegEccInject != OffEccInject || RegEccCount != OffEccCount || RegEccLast != OffEccLast ||
        RegScrub != OffScrub || RecordDataWidth != CheckBit0 || EccCountWidth != 16 ||
        ScrubIntervalWidth != 8 || RecordBitWidth != 7 || int'(ERR_ECC) != 'hb) begin
      fail("package ECC constants differ from the register map");
    end

    if (RegSrcDomain0 != OffSrcDomain || NumSrcDomainRegs != 2 || RegDmaDomain != OffDmaDomain ||
        RegDomainLimit0 != OffDomainLimit || RegDomainUse0 != OffDomainUse ||
        RegDomainViolation0 != OffDomainViolation || NumDomains != Domains) begin
      fail("package domain constants differ from the register map");
    end

    // Package offsets agree with the map as well
    if (RegObjRing != OffObjRing || RingMaxSize != RingSizeMax || SlotFieldLsb != 48 ||
        SlotFieldWidth != 16 || int'(MODE_RING) != 4) begin
      fail("package ring constants differ from the register map");
    end
    if (RegId != OffId || RegConfig != OffConfig || RegCtrl != OffCtrl || RegStatus != OffStatus ||
        RegErrInfo != OffErrInfo || RegObjCmd != OffObjCmd || RegThreshPend0 != OffThreshPend ||
        NumThreshPendRegs != ThreshPendRegs || AsuIdValue != IdExpected ||
        RegClusterId != OffClusterId || RegLinkCfg0 != OffLinkCfg ||
        RegLinkState0 != OffLinkState || NumCombined != LinkEntries) begin
      fail("package register constants differ from the register map");
    end

    if (names.size() != values.size()) fail("name and value lists differ in length");
    foreach (names[i]) check_header(names[i], values[i]);
    checked = names.size();
    if (checked != asu_header_entries()) begin
      fail($sformatf("checked %0d header values of %0d", checked, asu_header_entries()));
    end
    $display("header values checked: %0d", checked);
  endtask

  // Software domains

  // One cycle of a domain error of domain d
  task automatic raise_domain_error(int d, int length = 1);
    dom_err_valid  = 1'b1;
    dom_err_domain = domain_t'(d);
    repeat (length) @(negedge clk);
    dom_err_valid = 1'b0;
  endtask

  // A threshold crossing reported with the record's domain
  task automatic raise_domain_threshold(int index, int d);
    thresh_domain = domain_t'(d);
    raise_threshold(index);
    thresh_domain = '0;
  endtask

  task automatic set_use(int d, int tracker, int monitor, int pool);
    trk_use[d]  = trk_cap_t'(tracker);
    mon_use[d]  = mon_cap_t'(monitor);
    pool_use[d] = pool_cap_t'(pool);
  endtask

  task automatic test_domain_regs();
    logic [31:0] value;

    // Source map: two bits per source, sixteen sources to a register
    for (int src = 0; src < NumSources; src++) begin
      apb_write(OffSrcDomain, 32'h0);
      apb_write(OffSrcDomain + 12'h4, 32'h0);
      apb_write(OffSrcDomain + 12'(4 * (src / 16)), 32'(3 - src % 4) << (2 * (src % 16)));
      cycles(1);
      for (int other = 0; other < NumSources; other++) begin
        if (dom_cfg.src_domain[other] != ((other == src) ? domain_t'(3 - src % 4) : '0)) begin
          fail($sformatf("source %0d in domain %0d after a write of source %0d", other,
                         dom_cfg.src_domain[other], src));
        end
      end
    end

    // AXI ID map
    for (int id = 0; id < NumAxiIds; id++) begin
      apb_write(OffDmaDomain, 32'(1 + id % 3) << (2 * id));
      cycles(1);
      for (int other = 0; other < NumAxiIds; other++) begin
        if (dom_cfg.dma_domain[other] != ((other == id) ? domain_t'(1 + id % 3) : '0)) begin
          fail($sformatf("AXI ID %0d in domain %0d after a write of ID %0d", other,
                         dom_cfg.dma_domain[other], id));
        end
      end
    end

    // Maps read back as written, by byte
    apb_write(OffSrcDomain, 32'h1234_5678);
    apb_write(OffSrcDomain, 32'hffff_abff, 4'h2);
    read_expect(OffSrcDomain, 32'h1234_ab78);
    apb_write(OffDmaDomain, 32'h8765_4321);
    apb_write(OffDmaDomain, 32'h00ff_ffff, 4'h8);
    read_expect(OffDmaDomain, 32'h0065_4321);

    // Caps: fields read back as written, also above the resource's size
    apb_write(OffDomainLimit, 32'hffff_ffff);
    read_expect(OffDomainLimit, 32'h003f_3f7f);
    cycles(1);
    if (dom_cfg.limit[0] != '{tracker: 6'd63, monitor: 6'd63, pool: 7'd127}) begin
      fail($sformatf("caps of domain 0 %p", dom_cfg.limit[0]));
    end
    for (int d = 0; d < Domains; d++) begin
      value = caps_word(trk_cap_t'(10 + d), mon_cap_t'(20 + d), pool_cap_t'(40 + d));
      apb_write(OffDomainLimit + 12'(4 * d), value | 32'hffc0_c080);
      read_expect(OffDomainLimit + 12'(4 * d), value);
    end
    cycles(1);
    for (int d = 0; d < Domains; d++) begin
      if (dom_cfg.limit[d] != '{tracker: 6'(10 + d), monitor: 6'(20 + d), pool: 7'(40 + d)}) begin
        fail($sformatf("caps of domain %0d %p", d, dom_cfg.limit[d]));
      end
    end
    apb_write(OffDomainLimit + 12'h8, 32'h0000_0500, 4'h2);
    read_expect(OffDomainLimit + 12'h8, caps_word(6'd12, 6'd5, 7'd42));
    apb_write(OffDomainLimit + 12'h8, 32'h0000_0000, 4'h0);
    read_expect(OffDomainLimit + 12'h8, caps_word(6'd12, 6'd5, 7'd42));

    // Use as the units report it, read only
    use_random = 1'b0;
    for (int d = 0; d < Domains; d++) set_use(d, 32 - d, 1 + d, 64 - d);
    cycles(1);
    for (int d = 0; d < Domains; d++) begin
      read_expect(OffDomainUse + 12'(4 * d), caps_word(trk_cap_t'(32 - d), mon_cap_t'(1 + d),
                                                      pool_cap_t'(64 - d)));
    end
    for (int d = 0; d < Domains; d++) begin
      apb_write(OffDomainUse + 12'(4 * d), 32'h0, 4'hf, 1'b1);
      apb_write(OffDomainUse + 12'(4 * d), 32'hffff_ffff, 4'h0, 1'b1);
      read_expect(OffDomainUse + 12'(4 * d), caps_word(trk_cap_t'(32 - d), mon_cap_t'(1 + d),
                                                      pool_cap_t'(64 - d)));
    end
    for (int d = 0; d < Domains; d++) set_use(d, 63, 63, 127);
    cycles(1);
    read_expect(OffDomainUse + 12'h4, 32'h003f_3f7f);
    use_random = 1'b1;
    for (int i = 0; i < 40; i++) begin
      apb_read(OffDomainUse + 12'(4 * $urandom_range(Domains - 1)), value);
    end

    // Random values and strobes on every domain register, checked by the model
    for (int i = 0; i < 200; i++) begin
      logic [11:0] offset;
      case ($urandom_range(4))
        0: offset = OffSrcDomain + 12'(4 * $urandom_range(1));
        1: offset = OffDmaDomain;
        2: offset = OffDomainLimit + 12'(4 * $urandom_range(Domains - 1));
        3: offset = OffDomainUse + 12'(4 * $urandom_range(Domains - 1));
        default: offset = OffDomainViolation + 12'(4 * $urandom_range(Domains - 1));
      endcase
      if ($urandom_range(1) == 0) begin
        logic [31:0] rdata;
        bit          slverr;
        apb_transfer(1'b1, offset, $urandom, 4'($urandom), rdata, slverr);
      end else begin
        apb_read(offset, value);
      end
    end

    // A reset brings back every source, AXI ID and cap
    apply_reset(2);
    cycles(1);
    for (int d = 0; d < Domains; d++) read_expect(OffDomainLimit + 12'(4 * d), DomainLimitReset);
    read_expect(OffSrcDomain, 32'h0);
    read_expect(OffDmaDomain, 32'h0);
  endtask

  task automatic test_domain_violation();
    int counts[Domains] = '{3, 1, 0, 7};
    apb_write(OffIrqEnable, 32'h0000_003f);

    // Each domain counts its own errors, and nothing reaches the error log
    foreach (counts[d]) repeat (counts[d]) raise_domain_error(d);
    raise_domain_error(3, 5);
    counts[3] += 5;
    foreach (counts[d]) read_expect(OffDomainViolation + 12'(4 * d), 32'(counts[d]));
    read_expect(OffErrInfo, 32'h0);
    read_expect(OffErrAddrLo, 32'h0);
    read_expect(OffErrAddrHi, 32'h0);
    read_expect(OffErrCount, 32'h0);
    read_expect(OffIrqStatus, 32'h4);

    // A clear needs a byte enabled, any byte, and clears only its own domain
    apb_write(OffDomainViolation + 12'hc, 32'hffff_ffff, 4'h0);
    read_expect(OffDomainViolation + 12'hc, 32'd12);
    apb_write(OffDomainViolation + 12'hc, 32'h0, 4'h8);
    read_expect(OffDomainViolation + 12'hc, 32'h0);
    read_expect(OffDomainViolation, 32'd3);
    apb_write(OffDomainViolation, 32'h1234_5678, 4'h1);
    read_expect(OffDomainViolation, 32'h0);
    read_expect(OffDomainViolation + 12'h4, 32'd1);

    // An error in the cycle of the clear counts after it, as for ERR_COUNT
    for (int delay = 0; delay < 4; delay++) begin
      raise_domain_error(1, 2);
      fork
        apb_write(OffDomainViolation + 12'h4, 32'h1);
        begin
          cycles(delay);
          raise_domain_error(1);
        end
      join
      apb_read(OffDomainViolation + 12'h4, m_read_expect);
    end
    raise_domain_error(2, 3);
    fork
      apb_write(OffDomainViolation + 12'h8, 32'h1);
      begin
        cycles(2);
        raise_domain_error(2);
      end
    join
    read_expect(OffDomainViolation + 12'h8, 32'h1);

    // An error of another domain in the cycle of a clear
    fork
      apb_write(OffDomainViolation + 12'h8, 32'h1);
      begin
        cycles(2);
        raise_domain_error(0);
      end
    join
    read_expect(OffDomainViolation + 12'h8, 32'h0);
    read_expect(OffDomainViolation, 32'h1);

    // Saturation at 0xffff, one error per cycle
    apb_write(OffDomainViolation + 12'h8, 32'h0);
    raise_domain_error(2, 65534);
    read_expect(OffDomainViolation + 12'h8, 32'h0000_fffe);
    raise_domain_error(2);
    read_expect(OffDomainViolation + 12'h8, 32'h0000_ffff);
    raise_domain_error(2, 3);
    read_expect(OffDomainViolation + 12'h8, 32'h0000_ffff);
    read_expect(OffDomainViolation, 32'h1);
    apb_write(OffDomainViolation + 12'h8, 32'h0, 4'h4);
    read_expect(OffDomainViolation + 12'h8, 32'h0);
    read_expect(OffErrCount, 32'h0);
    read_expect(OffErrInfo, 32'h0);
  endtask

  task automatic test_domain_irq();
    err_event_t parity[NumErrSources];
    foreach (parity[i]) parity[i] = '0;
    parity[2] = make_event(ERR_ECC, 3, 4, 40'h88);

    // DOMAIN alone drives the error line, and only with its enable
    apb_write(OffIrqEnable, 32'h1);
    raise_domain_error(1);
    cycles(1);
    if (irq_error) fail("error line from DOMAIN with only ERROR enabled");
    read_expect(OffIrqStatus, 32'h4);
    apb_write(OffIrqEnable, 32'h4);
    if (!irq_error) fail("no error line with DOMAIN enabled");

    // RW1C on bit 2, with the strobe of byte 0; bit 0 and bit 1 leave it
    apb_write(OffIrqStatus, 32'h3);
    read_expect(OffIrqStatus, 32'h4);
    apb_write(OffIrqStatus, 32'h4, 4'he);
    read_expect(OffIrqStatus, 32'h4);
    apb_write(OffIrqStatus, 32'h4, 4'h1);
    read_expect(OffIrqStatus, 32'h0);
    if (irq_error) fail("error line after DOMAIN was cleared");

    // A domain error in the cycle of the clear wins
    for (int delay = 0; delay < 4; delay++) begin
      raise_domain_error(delay);
      fork
        apb_write(OffIrqStatus, 32'h4);
        begin
          cycles(delay);
          raise_domain_error(3 - delay);
        end
      join
      cycles(1);
      apb_read(OffIrqStatus, m_read_expect);
      apb_write(OffIrqStatus, 32'h4);
    end
    raise_domain_error(0);
    fork
      apb_write(OffIrqStatus, 32'h4);
      begin
        cycles(2);
        raise_domain_error(2);
      end
    join
    read_expect(OffIrqStatus, 32'h4);

    // ERROR and DOMAIN side by side: a logged error does not set DOMAIN, a
    // domain error does not set ERROR, and the line is the OR of both
    apb_write(OffIrqStatus, 32'h5);
    raise_errors(5'b00100, parity);
    read_expect(OffIrqStatus, 32'h1);
    if (irq_error) fail("error line from ERROR with only DOMAIN enabled");
    raise_domain_error(2);
    read_expect(OffIrqStatus, 32'h5);
    read_expect(OffErrInfo, 32'h0004_03b1);
    read_expect(OffErrCount, 32'h1);
    for (int enable = 0; enable < 8; enable++) begin
      apb_write(OffIrqEnable, 32'(enable));
      if (irq_error != (enable[0] || enable[2])) begin
        fail($sformatf("error line %0d with IRQ_ENABLE 0x%0h", irq_error, enable));
      end
    end
    apb_write(OffIrqEnable, 32'h5);
    apb_write(OffIrqStatus, 32'h1);
    if (!irq_error) fail("no error line with DOMAIN still set");
    apb_write(OffIrqStatus, 32'h4);
    if (irq_error) fail("error line with both clear");
    read_expect(OffIrqStatus, 32'h0);
  endtask

  // Lines expected from the crossings raised so far, kept by the test
  task automatic expect_lines(logic [Domains-1:0] pending, logic [Domains-1:0] enables);
    logic [31:0] status;
    cycles(1);
    if (irq_threshold != (pending & enables)) begin
      fail($sformatf("threshold lines %b, expected %b", irq_threshold, pending & enables));
    end
    apb_read(OffIrqStatus, status);
    if (status[7:4] != pending || status[1] != (pending != 0)) begin
      fail($sformatf("IRQ_STATUS 0x%08h with domains %b pending", status, pending));
    end
  endtask

  task automatic test_threshold_domains();
    int objects[Domains] = '{0, 33, BuiltObjects - 2, 17};

    // Each domain's crossing raises its own line, with its own enable
    apb_write(OffIrqEnable, 32'h0);
    foreach (objects[d]) raise_domain_threshold(objects[d], d);
    expect_lines(4'hf, 4'h0);
    for (int d = 0; d < Domains; d++) begin
      apb_write(OffIrqEnable, d == 0 ? 32'h2 : 32'(1) << (2 + d));
      expect_lines(4'hf, 4'(1 << d));
    end
    apb_write(OffIrqEnable, 32'h3a);
    expect_lines(4'hf, 4'hf);
    apb_write(OffIrqEnable, 32'h05);
    expect_lines(4'hf, 4'h0);
    apb_write(OffIrqEnable, 32'h3a);

    // Clearing a pending bit drops only its domain's line
    apb_write(OffThreshPend + 12'h4, 32'h0000_0002);
    expect_lines(4'hd, 4'hf);
    apb_write(OffThreshPend, 32'h0002_0000);
    expect_lines(4'h5, 4'hf);

    // A new crossing of a pending object takes the domain it reports
    raise_domain_threshold(objects[2], 1);
    expect_lines(4'h3, 4'hf);
    raise_domain_threshold(objects[0], 3);
    expect_lines(4'ha, 4'hf);
    raise_domain_threshold(5, 3);
    apb_write(OffThreshPend, 32'h0000_0020);
    expect_lines(4'ha, 4'hf);

    // Every object can be tagged with every domain
    for (int i = 0; i < BuiltObjects; i++) raise_domain_threshold(i, i % Domains);
    expect_lines(4'hf, 4'hf);
    for (int k = 0; k < ThreshPendRegs; k++) begin
      apb_write(OffThreshPend + 12'(4 * k), 32'h7777_7777);
    end
    expect_lines(4'h8, 4'hf);
    for (int k = 0; k < ThreshPendRegs; k++) begin
      apb_write(OffThreshPend + 12'(4 * k), 32'hffff_ffff);
    end
    expect_lines(4'h0, 4'hf);

    // With every crossing from domain 0, line 0 is the single line of old
    apb_write(OffIrqEnable, 32'h2);
    raise_threshold(9);
    expect_lines(4'h1, 4'h1);
    read_expect(OffIrqStatus, 32'h12);
    apb_write(OffThreshPend, 32'h0000_0200);
    expect_lines(4'h0, 4'h1);
    read_expect(OffIrqStatus, 32'h0);

    // Random crossings, clears and enables, checked by the model
    for (int i = 0; i < 300; i++) begin
      case ($urandom_range(3))
        0: raise_domain_threshold($urandom_range(BuiltObjects - 1), $urandom_range(Domains - 1));
        1: apb_write(OffThreshPend + 12'(4 * $urandom_range(ThreshPendRegs - 1)), $urandom);
        2: apb_write(OffIrqEnable, $urandom);
        default: apb_read(OffIrqStatus, m_read_expect);
      endcase
    end
  endtask

  // A WRITE of object index to domain d, with the engine's record in domain old
  task automatic write_object_domain(int index, int old, int d);
    stub_objects[index].domain = domain_t'(old);
    set_object_window(index, MODE_CREDIT, 32'd0, 32'd4, 32'd1);
    apb_write(OffObjMode, 32'(MODE_CREDIT) | (32'(d) << 8));
    apb_write(OffObjCmd, 32'h2);
    if (stub_objects[index].domain != domain_t'(d)) fail("WRITE left the object's domain");
  endtask

  task automatic test_domain_move();
    int moves_seen;
    cmd_ready_pct   = 100;
    cmd_latency_max = 3;
    stub_churn      = 1'b0;
    apb_write(OffIrqEnable, 32'h3a);

    // A move clears the pending bit and the old domain's line
    raise_domain_threshold(9, 1);
    raise_domain_threshold(40, 1);
    expect_lines(4'h2, 4'hf);
    moves_seen = moves;
    write_object_domain(9, 1, 2);
    if (moves != moves_seen + 1) fail("no move reported");
    read_expect(OffThreshPend, 32'h0);
    expect_lines(4'h2, 4'hf);
    write_object_domain(40, 1, 0);
    read_expect(OffThreshPend + 12'h4, 32'h0);
    expect_lines(4'h0, 4'hf);

    // A WRITE that keeps the domain keeps the bit
    raise_domain_threshold(41, 3);
    write_object_domain(41, 3, 3);
    read_expect(OffThreshPend + 12'h4, 32'h0000_0200);
    expect_lines(4'h8, 4'hf);

    // A crossing after the move is kept with the new domain
    write_object_domain(41, 3, 2);
    expect_lines(4'h0, 4'hf);
    raise_domain_threshold(41, 2);
    expect_lines(4'h4, 4'hf);

    // A crossing that the engine ran before the WRITE, reported with its done,
    // is cleared with the move
    cross_at_done = 1'b1;
    for (int i = 0; i < 8; i++) begin
      cmd_latency_max = i % 3;
      write_object_domain(41, 2 + i % 2, 3 - i % 2);
      read_expect(OffThreshPend + 12'h4, 32'h0);
      expect_lines(4'h0, 4'hf);
      raise_domain_threshold(41, 3 - i % 2);
    end
    cross_at_done = 1'b0;

    // Other objects and their lines stay
    raise_domain_threshold(3, 0);
    raise_domain_threshold(4, 1);
    write_object_domain(5, 0, 1);
    read_expect(OffThreshPend, 32'h0000_0018);
    write_object_domain(3, 0, 1);
    read_expect(OffThreshPend, 32'h0000_0010);
    stub_churn = 1'b1;
    $display("moves: %0d", moves);
  endtask

  task automatic test_obj_domain();
    cmd_ready_pct   = 100;
    cmd_latency_max = 2;
    stub_churn      = 1'b0;

    // READ loads the record's domain
    for (int d = 0; d < Domains; d++) begin
      stub_objects[50 + d]        = random_state();
      stub_objects[50 + d].domain = domain_t'(d);
      read_object(50 + d);
      read_expect(OffObjMode, obj_mode_word(stub_objects[50+d]));
    end

    // DOMAIN reads back as written, by byte, beside the read-only bits
    apb_write(OffObjMode, 32'h0000_0200, 4'h2);
    apb_read(OffObjMode, m_read_expect);
    apb_write(OffObjMode, 32'h0000_0101, 4'h1);
    apb_read(OffObjMode, m_read_expect);
    apb_write(OffObjMode, 32'h0000_0100, 4'h3);
    apb_read(OffObjMode, m_read_expect);

    // WRITE gives the record the domain of OBJ_MODE, which the model checks
    // in the command, and a READ shows it
    for (int d = 0; d < Domains; d++) begin
      set_object_window(60 + d, MODE_FLAG, 32'd0, 32'd1, 32'd0);
      apb_write(OffObjMode, 32'(MODE_FLAG) | (32'(d) << 8));
      apb_write(OffObjCmd, 32'h2);
      if (stub_objects[60+d].domain != domain_t'(d)) fail("WRITE did not send the domain");
      apb_write(OffObjMode, 32'h0);
      read_object(60 + d);
      read_expect(OffObjMode, 32'(MODE_FLAG) | (32'(d) << 8));
    end

    // A READ and a write-back keep the domain
    stub_objects[70]        = random_state();
    stub_objects[70].mode   = MODE_CREDIT;
    stub_objects[70].limit  = 32'd10;
    stub_objects[70].count  = 32'd3;
    stub_objects[70].domain = 2'd3;
    read_object(70);
    apb_write(OffObjThreshold, 32'd5);
    apb_write(OffObjCmd, 32'h2);
    if (stub_objects[70].domain != 2'd3 || stub_objects[70].threshold != 5) begin
      fail($sformatf("object after a write-back %p", stub_objects[70]));
    end

    // A reset puts OBJ_MODE.DOMAIN back to 0
    apply_reset(2);
    cycles(1);
    read_expect(OffObjMode, 32'h0);
    stub_churn = 1'b1;
  endtask

  // ECC registers

  // Corrections reported by the engine, one per cycle
  task automatic raise_corrected(int index, int length = 1);
    corrected_valid = 1'b1;
    corrected_obj   = obj_idx_t'(index);
    repeat (length) @(negedge clk);
    corrected_valid = 1'b0;
  endtask

  task automatic pulse_inject_done();
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
  endtask

  function automatic ecc_inject_t flips(bit flip_a, int bit_a, bit flip_b, int bit_b);
    return '{flip_a: flip_a, bit_a: 7'(bit_a), flip_b: flip_b, bit_b: 7'(bit_b)};
  endfunction

  task automatic expect_flips(bit arm, ecc_inject_t expected);
    if (inject_arm != arm || inject != expected) begin
      fail($sformatf("ARM %0d with flips %p, expected %0d with %p", inject_arm, inject, arm, expected
           ));
    end
  endtask

  task automatic test_ecc_regs();
    logic [31:0] data;

    // ECC_INJECT reads back its fields, by byte
    apb_write(OffEccInject, 32'hffff_ffff);
    read_expect(OffEccInject, EccInjectFields);
    for (int i = 0; i < 40; i++) begin
      apb_write(OffEccInject, $urandom, 4'($urandom));
      apb_read(OffEccInject, data);
    end
    apb_write(OffEccInject, 32'h0);
    read_expect(OffEccInject, 32'h0);

    // SCRUB: ENABLE and INTERVAL read back, PENDING and NEXT take no write.
    // TICK_DIV 0 keeps every scrub from falling due meanwhile.
    apb_write(OffTickDiv, 32'h0);
    apb_write(OffScrub, 32'hffff_ffff);
    read_expect(OffScrub, 32'h0000_ff01);
    apb_write(OffScrub, 32'h00ab_cd02, 4'h3);
    read_expect(OffScrub, 32'h0000_cd00);
    apb_write(OffScrub, 32'hffff_00ff, 4'hd);
    read_expect(OffScrub, 32'h0000_cd01);
    apb_write(OffScrub, 32'hffff_ffff, 4'h0);
    read_expect(OffScrub, 32'h0000_cd01);
    for (int i = 0; i < 40; i++) begin
      apb_write(OffScrub, $urandom, 4'($urandom));
      apb_read(OffScrub, data);
    end
    apb_write(OffScrub, 32'h0);
    read_expect(OffScrub, 32'h0);

    // ECC_COUNT: a write with any byte enabled clears it, one without does not
    raise_corrected(3, 5);
    read_expect(OffEccCount, 32'd5);
    apb_write(OffEccCount, 32'hffff_ffff, 4'h0);
    read_expect(OffEccCount, 32'd5);
    for (int b = 0; b < 4; b++) begin
      raise_corrected(4);
      apb_write(OffEccCount, 32'h1234_5678, 4'(1 << b));
      read_expect(OffEccCount, 32'h0);
    end

    // ECC_LAST is read only, and a write answers PSLVERR and changes nothing
    raise_corrected(BuiltObjects - 3);
    read_expect(OffEccLast, 32'(BuiltObjects - 3));
    apb_write(OffEccLast, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(OffEccLast, 32'h0, 4'h0, 1'b1);
    read_expect(OffEccLast, 32'(BuiltObjects - 3));
    raise_corrected(0);
    read_expect(OffEccLast, 32'h0);
    raise_corrected(BuiltObjects - 1);
    read_expect(OffEccLast, 32'(BuiltObjects - 1));

    // Corrections never reach the error log
    read_expect(OffErrInfo, 32'h0);
    read_expect(OffErrCount, 32'h0);
    read_expect(OffIrqStatus, 32'h8);
  endtask

  task automatic test_ecc_inject();
    int bits[$] = '{0, 1, 31, 57, 95, 115, 116, 117, 122, 123, 124, 126, 127};

    // ARM alone flips check bits 0 and 1, where PARITY_INJECT made a parity error
    expect_flips(1'b0, flips(1, 116, 1, 117));
    apb_write(OffEccInject, 32'h1);
    expect_flips(1'b1, flips(1, 116, 1, 117));
    cycles(5);
    pulse_inject_done();
    expect_flips(1'b0, flips(1, 116, 1, 117));
    read_expect(OffEccInject, 32'h0);

    // BIT_A and BIT_B alone do nothing until their USE bit is set
    apb_write(OffEccInject, 32'h0033_2201);
    expect_flips(1'b1, flips(1, 116, 1, 117));
    pulse_inject_done();
    read_expect(OffEccInject, 32'h0033_2200);

    // One bit through either field, two bits, and one bit twice, which the
    // engine takes as no flip. ARM clears at the done and the fields stay.
    foreach (bits[i]) begin
      int other;
      other = bits[(i + 5) % bits.size()];
      apb_write(OffEccInject, 32'h3 | (32'(bits[i]) << 8) | (32'(other) << 16));
      expect_flips(1'b1, flips(1, bits[i], 0, other));
      pulse_inject_done();
      expect_flips(1'b0, flips(1, bits[i], 0, other));
      apb_write(OffEccInject, 32'h5 | (32'(other) << 8) | (32'(bits[i]) << 16));
      expect_flips(1'b1, flips(0, other, 1, bits[i]));
      pulse_inject_done();
      apb_write(OffEccInject, 32'h7 | (32'(bits[i]) << 8) | (32'(other) << 16));
      expect_flips(1'b1, flips(1, bits[i], 1, other));
      pulse_inject_done();
      apb_write(OffEccInject, 32'h7 | (32'(bits[i]) << 8) | (32'(bits[i]) << 16));
      expect_flips(1'b1, flips(1, bits[i], 1, bits[i]));
      pulse_inject_done();
      read_expect(OffEccInject, 32'h6 | (32'(bits[i]) << 8) | (32'(bits[i]) << 16));
    end

    // Fields by byte, and ARM set with USE in one write of byte 0
    apb_write(OffEccInject, 32'h0);
    apb_write(OffEccInject, 32'h0000_2a00, 4'h2);
    expect_flips(1'b0, flips(1, 116, 1, 117));
    apb_write(OffEccInject, 32'h0045_0000, 4'h4);
    apb_write(OffEccInject, 32'hffff_ff03, 4'h1);
    expect_flips(1'b1, flips(1, 42, 0, 69));
    read_expect(OffEccInject, 32'h0045_2a03);
    pulse_inject_done();

    // A write in the cycle of the engine's done wins, whatever it writes, and
    // ARM stays while no done comes
    for (int delay = 0; delay < 3; delay++) begin
      for (int value = 0; value < 2; value++) begin
        apb_write(OffEccInject, 32'h1);
        fork
          apb_write(OffEccInject, 32'(value) | 32'h0000_1102, 4'h3);
          begin
            cycles(delay);
            pulse_inject_done();
          end
        join
        cycles(1);
        apb_read(OffEccInject, m_read_expect);
      end
    end
    apb_write(OffEccInject, 32'h1);
    fork
      apb_write(OffEccInject, 32'h0);
      begin
        cycles(2);
        pulse_inject_done();
      end
    join
    read_expect(OffEccInject, 32'h0);
    apb_write(OffEccInject, 32'h1);
    fork
      apb_write(OffEccInject, 32'h0000_0101, 4'h2);
      begin
        cycles(2);
        pulse_inject_done();
      end
    join
    read_expect(OffEccInject, 32'h0000_0101);
    cycles(20);
    expect_flips(1'b1, flips(1, 116, 1, 117));
  endtask

  // Each ECC register written in the first cycle after a reset
  task automatic test_ecc_first_cycle();
    apply_reset(2);
    apb_write(OffEccInject, 32'h0011_2207);
    read_expect(OffEccInject, 32'h0011_2207);
    expect_flips(1'b1, flips(1, 34, 1, 17));

    apply_reset(3);
    fork
      apb_write(OffEccCount, 32'h0);
      begin
        cycles(2);
        raise_corrected(6);
      end
    join
    read_expect(OffEccCount, 32'h1);
    read_expect(OffEccLast, 32'd6);

    apply_reset(2);
    apb_write(OffEccLast, 32'hffff_ffff, 4'hf, 1'b1);
    read_expect(OffEccLast, 32'h0);

    apply_reset(1);
    fork
      apb_write(OffIrqStatus, 32'h8);
      begin
        cycles(2);
        raise_corrected(7);
      end
    join
    read_expect(OffIrqStatus, 32'h8);

    apply_reset(2);
    apb_write(OffIrqEnable, 32'h40);
    if (irq_error) fail("error line without CORRECTED");
    raise_corrected(8);
    if (!irq_error) fail("no error line from CORRECTED");

    // SCRUB enabled at once: the first scrub comes at the first tick
    apply_reset(2);
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;
    apb_write(OffScrub, 32'h0000_0101);
    read_expect(OffScrub, 32'h0000_0101);
    cycles(70);
    if (scrubs_taken != 1 || scrub_objects[$] != 0) begin
      fail($sformatf("%0d scrubs after one tick", scrubs_taken));
    end
    read_expect(OffScrub, 32'h0001_0101);

    // A reset with a scrub pending and one in service leaves nothing behind
    apb_write(OffTickDiv, 32'h1);
    cmd_latency_min = 30;
    cmd_latency_max = 30;
    cycles(10);
    read_expect(OffScrub, 32'h0002_0103);
    apply_reset(2);
    cmd_latency_min = 0;
    cmd_latency_max = 0;
    read_expect(OffScrub, 32'h0);
    cycles(200);
    if (scrubs_taken != 2) fail($sformatf("%0d scrubs after the reset", scrubs_taken));
    apb_write(OffScrub, 32'h0000_0101);
    read_expect(OffScrub, 32'h0000_0101);
  endtask

  task automatic test_ecc_count();
    // Count and last object
    raise_corrected(5);
    read_expect(OffEccCount, 32'h1);
    read_expect(OffEccLast, 32'd5);
    raise_corrected(BuiltObjects - 1, 3);
    read_expect(OffEccCount, 32'd4);
    read_expect(OffEccLast, 32'(BuiltObjects - 1));

    // Back to back on two objects, the later one stays
    corrected_valid = 1'b1;
    corrected_obj   = obj_idx_t'(10);
    @(negedge clk);
    corrected_obj = obj_idx_t'(11);
    @(negedge clk);
    corrected_valid = 1'b0;
    read_expect(OffEccCount, 32'd6);
    read_expect(OffEccLast, 32'd11);

    // A correction in the cycle of the clearing write counts after the clear
    for (int delay = 0; delay < 4; delay++) begin
      raise_corrected(7, 2);
      fork
        apb_write(OffEccCount, 32'h1);
        begin
          cycles(delay);
          raise_corrected(9);
        end
      join
      apb_read(OffEccCount, m_read_expect);
    end
    raise_corrected(7, 2);
    fork
      apb_write(OffEccCount, 32'h1);
      begin
        cycles(2);
        raise_corrected(9);
      end
    join
    read_expect(OffEccCount, 32'h1);

    // Saturation at 0xffff, one correction per cycle
    apb_write(OffEccCount, 32'h0);
    raise_corrected(1, 65534);
    read_expect(OffEccCount, 32'h0000_fffe);
    raise_corrected(2);
    read_expect(OffEccCount, 32'h0000_ffff);
    raise_corrected(3, 3);
    read_expect(OffEccCount, 32'h0000_ffff);
    read_expect(OffEccLast, 32'd3);
    fork
      apb_write(OffEccCount, 32'h0, 4'h8);
      begin
        cycles(2);
        raise_corrected(4);
      end
    join
    read_expect(OffEccCount, 32'h1);
    apb_write(OffEccCount, 32'h0);
    read_expect(OffEccCount, 32'h0);
    read_expect(OffErrCount, 32'h0);
  endtask

  task automatic test_ecc_irq();
    err_event_t events[NumErrSources];
    foreach (events[i]) events[i] = '0;
    events[1] = make_event(ERR_ECC, 6, 2, 40'h40);

    // CORRECTED alone drives the error line, and only with its enable
    apb_write(OffIrqEnable, 32'h3f);
    raise_corrected(3);
    cycles(1);
    if (irq_error) fail("error line from CORRECTED without its enable");
    read_expect(OffIrqStatus, 32'h8);
    apb_write(OffIrqEnable, 32'h40);
    if (!irq_error) fail("no error line with CORRECTED enabled");

    // RW1C on bit 3, with the strobe of byte 0; other bits leave it
    apb_write(OffIrqStatus, 32'h7);
    read_expect(OffIrqStatus, 32'h8);
    apb_write(OffIrqStatus, 32'h8, 4'he);
    read_expect(OffIrqStatus, 32'h8);
    apb_write(OffIrqStatus, 32'h8, 4'h1);
    read_expect(OffIrqStatus, 32'h0);
    if (irq_error) fail("error line after CORRECTED was cleared");

    // A correction in the cycle of the clear leaves the bit set
    for (int delay = 0; delay < 4; delay++) begin
      raise_corrected(delay);
      fork
        apb_write(OffIrqStatus, 32'h8);
        begin
          cycles(delay);
          raise_corrected(20 + delay);
        end
      join
      cycles(1);
      apb_read(OffIrqStatus, m_read_expect);
      apb_write(OffIrqStatus, 32'h8);
    end
    raise_corrected(1);
    fork
      apb_write(OffIrqStatus, 32'h8);
      begin
        cycles(2);
        raise_corrected(2);
      end
    join
    read_expect(OffIrqStatus, 32'h8);
    if (!irq_error) fail("no error line after a correction beside the clear");

    // ERROR, DOMAIN and CORRECTED each set their own bit, and the line is the
    // OR of the enabled ones
    apb_write(OffIrqStatus, 32'hd);
    read_expect(OffIrqStatus, 32'h0);
    raise_errors(5'b00010, events);
    read_expect(OffIrqStatus, 32'h1);
    raise_domain_error(3);
    read_expect(OffIrqStatus, 32'h5);
    raise_corrected(40);
    read_expect(OffIrqStatus, 32'hd);
    for (int enable = 0; enable < 8; enable++) begin
      logic [31:0] word;
      word = {25'b0, 1'(enable >> 2), 3'b0, 1'(enable >> 1), 1'b0, 1'(enable)};
      apb_write(OffIrqEnable, word);
      if (irq_error != (enable != 0)) begin
        fail($sformatf("error line %0d with IRQ_ENABLE 0x%0h", irq_error, word));
      end
    end
    apb_write(OffIrqEnable, 32'h40);
    apb_write(OffIrqStatus, 32'h5);
    read_expect(OffIrqStatus, 32'h8);
    if (!irq_error) fail("no error line with CORRECTED still set");
    apb_write(OffIrqEnable, 32'h5);
    if (irq_error) fail("error line with only CORRECTED set and enabled off");
    apb_write(OffIrqStatus, 32'h8);
    read_expect(OffIrqStatus, 32'h0);
    read_expect(OffErrCount, 32'h1);
    read_expect(OffEccCount, 32'd12);

    // The enable reads back beside the others, by byte
    apb_write(OffIrqEnable, 32'hffff_ffff);
    read_expect(OffIrqEnable, 32'h7f);
    apb_write(OffIrqEnable, 32'h0, 4'he);
    read_expect(OffIrqEnable, 32'h7f);
    apb_write(OffIrqEnable, 32'h3f, 4'h1);
    read_expect(OffIrqEnable, 32'h3f);
  endtask

  // Patrol scrub

  // Cycles between the scrubs the engine took, from take first on
  task automatic check_spacing(int first, int period, int number);
    if (scrub_take_cycles.size() < first + number + 1) begin
      fail($sformatf(
           "%0d scrubs with a period of %0d cycles, expected %0d",
           scrub_take_cycles.size() - first,
           period,
           number + 1
           ));
      return;
    end
    for (int i = first + 1; i <= first + number; i++) begin
      if (scrub_take_cycles[i] - scrub_take_cycles[i-1] != period) begin
        fail($sformatf(
             "scrubs %0d cycles apart, expected %0d",
             scrub_take_cycles[i] - scrub_take_cycles[i-1],
             period
             ));
      end
    end
  endtask

  // Objects of the scrubs from first on follow each other
  task automatic check_objects(int first);
    for (int i = first + 1; i < scrub_objects.size(); i++) begin
      if (scrub_objects[i] != (scrub_objects[i-1] + 1) % BuiltObjects) begin
        fail($sformatf("scrub of object %0d after object %0d", scrub_objects[i],
                       scrub_objects[i-1]));
      end
    end
  endtask

  task automatic test_scrub_cadence();
    int tick_divs[] = '{2, 2, 3, 1, 3, 5, 64, 4};
    int intervals[] = '{0, 1, 1, 3, 4, 7, 2, 255};
    int first;
    int taken;
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;

    // One scrub every INTERVAL ticks of TICK_DIV cycles, INTERVAL 0 as 1
    foreach (tick_divs[i]) begin
      int period;
      period = tick_divs[i] * (intervals[i] == 0 ? 1 : intervals[i]);
      apb_write(OffScrub, 32'h0);
      apb_write(OffTickDiv, 32'(tick_divs[i]));
      cycles(4);
      first = scrub_take_cycles.size();
      apb_write(OffScrub, (32'(intervals[i]) << 8) | 32'h1);
      cycles(5 * period + 8);
      check_spacing(first, period, 4);
    end
    check_objects(0);

    // TICK_DIV 0 stops the ticks and the scrub with them
    apb_write(OffTickDiv, 32'h0);
    cycles(4);
    taken = scrubs_taken;
    cycles(300);
    if (scrubs_taken != taken) fail("scrub with TICK_DIV 0");
    apb_read(OffScrub, m_read_expect);

    // ENABLE 0 makes no scrub
    apb_write(OffTickDiv, 32'h1);
    apb_write(OffScrub, 32'h0000_0100);
    cycles(4);
    taken = scrubs_taken;
    cycles(100);
    if (scrubs_taken != taken) fail("scrub with ENABLE 0");

    // A write to SCRUB with a byte enabled restarts the count. Writes closer
    // than the interval keep every scrub from falling due, and writes
    // without a byte enabled do not.
    apb_write(OffTickDiv, 32'h4);
    apb_write(OffScrub, 32'h0000_0401);
    taken = scrubs_taken;
    for (int i = 0; i < 20; i++) begin
      cycles(8);
      apb_write(OffScrub, 32'h0000_0401, 4'($urandom_range(15, 1)) | 4'h3);
    end
    if (scrubs_taken != taken) fail("scrub despite the restarts");
    for (int i = 0; i < 20; i++) begin
      cycles(8);
      apb_write(OffScrub, 32'h0000_0000, 4'h0);
    end
    if (scrubs_taken - taken < 10) fail($sformatf("%0d scrubs", scrubs_taken - taken));

    // The tick of a write's own cycle is not counted. With a tick every cycle
    // and INTERVAL 2, back-to-back writes every second cycle leave one tick
    // counted between them, so no scrub falls due.
    apb_write(OffTickDiv, 32'h1);
    apb_write(OffScrub, 32'h0000_0201);
    cycles(4);
    taken = scrubs_taken;
    begin
      apb_txn_t    txns   [$];
      apb_result_t results[$];
      for (int i = 0; i < 30; i++) txns.push_back('{1'b1, OffScrub, 32'h0000_0201, 4'h3});
      apb_back_to_back(txns, results);
    end
    if (scrubs_taken > taken + 2) begin
      fail($sformatf("%0d scrubs between back-to-back SCRUB writes", scrubs_taken - taken));
    end
    taken = scrubs_taken;
    cycles(6);
    if (scrubs_taken == taken) fail("no scrub after the SCRUB writes");

    // A changed TICK_DIV changes the cadence
    apb_write(OffScrub, 32'h0000_0201);
    apb_write(OffTickDiv, 32'h7);
    cycles(20);
    first = scrub_take_cycles.size();
    cycles(5 * 14 + 4);
    check_spacing(first, 14, 4);
    apb_write(OffScrub, 32'h0);
    check_objects(0);
  endtask

  task automatic test_scrub_pending();
    int taken;
    int first;

    // With the engine taking nothing one scrub is pending, and later ones
    // are dropped without moving NEXT
    cmd_ready_pct   = 0;
    cmd_latency_max = 0;
    apb_write(OffTickDiv, 32'h2);
    apb_write(OffScrub, 32'h0000_0101);
    cycles(40);
    read_expect(OffScrub, 32'h0000_0103);
    if (scrubs_dropped < 10) fail($sformatf("%0d scrubs dropped", scrubs_dropped));

    // Clearing ENABLE keeps the one pending, and the engine then takes it alone
    apb_write(OffScrub, 32'h0000_0100);
    read_expect(OffScrub, 32'h0000_0102);
    taken = scrubs_taken;
    cmd_ready_pct = 100;
    cycles(40);
    if (scrubs_taken != taken + 1 || scrub_objects[$] != 0) begin
      fail($sformatf("%0d scrubs after ENABLE was cleared", scrubs_taken - taken));
    end
    read_expect(OffScrub, 32'h0001_0100);

    // A slow engine: every scrub waits for the one before, and none is doubled
    // or skipped
    first = scrub_objects.size();
    cmd_latency_max = 12;
    apb_write(OffTickDiv, 32'h1);
    apb_write(OffScrub, 32'h0000_0101);
    cycles(600);
    apb_write(OffScrub, 32'h0);
    cycles(40);
    check_objects(first - 1);
    if (scrubs_done != scrubs_taken) fail("scrub without a done");
    $display("scrubs: %0d due, %0d dropped, %0d taken", scrubs_due, scrubs_dropped, scrubs_taken);
  endtask

  task automatic test_scrub_next();
    int first;
    int limit;
    cmd_ready_pct   = 100;
    cmd_latency_max = 0;
    read_expect(OffScrub, 32'h0);

    // NEXT walks every object and wraps from the last to 0
    apb_write(OffTickDiv, 32'h1);
    apb_write(OffScrub, 32'h0000_0001);
    limit = 0;
    while (scrubs_taken < BuiltObjects + 20 && limit < 100 * BuiltObjects) begin
      cycles(1);
      limit++;
    end
    apb_write(OffScrub, 32'h0);
    cycles(10);
    first = 0;
    if (scrub_objects.size() < BuiltObjects + 20 || scrub_objects[0] != 0 ||
        scrub_objects[BuiltObjects-1] != BuiltObjects - 1 || scrub_objects[BuiltObjects] != 0) begin
      fail($sformatf("%0d scrubs without a wrap at %0d", scrub_objects.size(), BuiltObjects - 1));
    end
    check_objects(first);
    read_expect(OffScrub, {8'b0, 8'(scrubs_taken % BuiltObjects), 16'h0});

    // A reset puts NEXT back to 0
    apply_reset(2);
    read_expect(OffScrub, 32'h0);
  endtask

  task automatic test_scrub_port();
    logic [31:0] rdata;
    bit          slverr;
    int          taken;
    cmd_ready_pct   = 100;
    cmd_latency_min = 30;
    cmd_latency_max = 30;

    // Scrubs fall due while a slow OBJ_CMD is in service and wait for its done
    apb_write(OffTickDiv, 32'h1);
    apb_write(OffScrub, 32'h0000_0801);
    for (int i = 0; i < 6; i++) begin
      taken = scrubs_taken;
      apb_write(OffObjIndex, 32'(i));
      apb_write(OffObjCmd, 32'h1);
      cycles(2);
      foreach (scrub_take_cycles[k]) begin
        if (scrub_take_cycles[k] >= command_take_cycle &&
            scrub_take_cycles[k] <= command_done_cycle) begin
          fail("scrub taken while an OBJ_CMD was in service");
        end
      end
      if (scrubs_taken == taken) fail("no scrub during the OBJ_CMD");
    end

    // An OBJ_CMD written while a scrub is in service waits for the scrub's done
    for (int i = 0; i < 6; i++) begin
      longint in_service;
      taken = scrubs_taken;
      while (scrubs_taken == taken) cycles(1);
      in_service = scrub_take_cycles[taken];
      cycles(i);
      apb_write(OffObjIndex, 32'(i + 100));
      apb_write(OffObjCmd, 32'h1);
      if (scrub_done_cycle <= in_service || command_take_cycle <= scrub_done_cycle) begin
        fail("OBJ_CMD taken before the scrub in service was done");
      end
    end

    // An OBJ_CMD written while a scrub is offered but not taken follows it,
    // and goes ahead of the scrubs that fall due meanwhile
    apb_write(OffScrub, 32'h0);
    cycles(80);
    cmd_ready_pct = 0;
    apb_write(OffScrub, 32'h0000_0101);
    cycles(4);
    apb_read(OffScrub, rdata);
    if (!rdata[1]) fail("no scrub pending with the engine taking nothing");
    taken = scrubs_taken;
    fork
      apb_transfer(1'b1, OffObjCmd, 32'h1, 4'hf, rdata, slverr);
      begin
        cycles(10);
        cmd_ready_pct = 100;
      end
    join
    if (slverr || scrubs_taken < taken + 1 || scrub_take_cycles[taken] >= command_take_cycle ||
        (scrubs_taken > taken + 1 && scrub_take_cycles[taken+1] <= command_take_cycle)) begin
      fail("OBJ_CMD not taken right after the scrub that was offered first");
    end
    apb_write(OffScrub, 32'h0);
    cycles(80);

    // Random commands beside a scrub of random cadence, checked by the model
    cmd_latency_min = 0;
    for (int i = 0; i < 300; i++) begin
      if (i % 30 == 0) begin
        apb_write(OffTickDiv, 32'($urandom_range(4, 1)));
        apb_write(OffScrub, {16'b0, 8'($urandom_range(4)), 8'h1});
        cmd_ready_pct   = $urandom_range(100, 10);
        cmd_latency_max = $urandom_range(3) == 0 ? 0 : $urandom_range(20);
      end
      case ($urandom_range(3))
        0: read_object($urandom_range(BuiltObjects - 1));
        1: begin
          set_object_window($urandom_range(BuiltObjects - 1), MODE_CREDIT, 32'd1, 32'd4, 32'd2);
          apb_write(OffObjCmd, 32'h2);
        end
        2: apb_read(OffScrub, rdata);
        default: cycles($urandom_range(12));
      endcase
    end
    apb_write(OffScrub, 32'h0);
    cycles(60);
    check_objects(0);
    if (scrubs_done != scrubs_taken) fail("scrub without a done");
    $display("scrubs: %0d due, %0d dropped, %0d taken, %0d OBJ_CMD", scrubs_due, scrubs_dropped,
             scrubs_taken, cmds_read + cmds_written);
  endtask

  task automatic finish_test();
    cycles(4);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    error_count      = 0;
    cycle            = 0;
    err_random       = 1'b0;
    err_pct          = 0;
    idle_pct         = 50;
    busy_pct         = 0;
    flush_busy_extra = 1'b0;
    idle             = 1'b0;
    err_valid        = '0;
    err_events       = '0;
    thresh_valid     = 1'b0;
    thresh_obj       = '0;
    thresh_domain    = '0;
    inject_done      = 1'b0;
    corrected_valid  = 1'b0;
    corrected_obj    = '0;
    corrected_pct    = 0;
    scrubs_due       = 0;
    scrubs_dropped   = 0;
    scrubs_taken     = 0;
    scrubs_done      = 0;
    dom_err_valid    = 1'b0;
    dom_err_domain   = '0;
    dom_err_pct      = 0;
    use_random       = 1'b1;
    cross_at_done    = 1'b0;
    moves            = 0;
    thresh_pct       = 0;
    inject_done_pct  = 0;
    cmd_ready_pct    = 70;
    cmd_latency_max  = 4;
    cmd_latency_min  = 0;
    sweep_cycles     = 0;
    cmds_read        = 0;
    cmds_written     = 0;
    ticks_seen       = 0;
    link_state_pct   = 0;
    link_abort_pct   = 0;
    abort_request    = 1'b0;
    abort_index      = '0;
    state_request    = 1'b0;
    state_index      = '0;
    state_value      = '0;
    link_writes      = 0;
    stub_churn       = 1'b1;
    cluster_id       = cluster_id_t'($urandom);
    foreach (stub_objects[i]) stub_objects[i] = random_state();
    rst_n = 1'b0;
    model_reset();

    cycles(5);
    rst_n = 1'b1;
    cycles(1);

    case (test_name)
      "reset_values": test_reset_values();
      "read_write": test_read_write();
      "strobes": test_strobes();
      "slverr": test_slverr();
      "flush": test_flush();
      "error_log": test_error_log();
      "interrupts": test_interrupts();
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      "header": test_header();
      "obj_cmd": test_obj_cmd();
      "thresholds": test_thresholds();
      "parity": test_parity();
      "tick": test_tick();
      "cluster_id": test_cluster_id();
      "link_cfg": test_link_cfg();
      "link_refused": test_link_refused();
      "link_state": test_link_state();
      "obj_held": test_obj_held();
      "obj_ring": test_obj_ring();
      "ring_cmd": test_ring_cmd();
      "ring_refused": test_ring_refused();
      "link_abort": test_link_abort();
      "link_abort_wait": test_link_abort_wait();
      "domain_regs": test_domain_regs();
      "domain_violation": test_domain_violation();
      "domain_irq": test_domain_irq();
      "threshold_domains": test_threshold_domains();
      "domain_move": test_domain_move();
      "obj_domain": test_obj_domain();
      "ecc_regs": test_ecc_regs();
      "ecc_inject": test_ecc_inject();
      "ecc_first_cycle": test_ecc_first_cycle();
      "ecc_count": test_ecc_count();
      "ecc_irq": test_ecc_irq();
      "scrub_cadence": test_scrub_cadence();
      "scrub_pending": test_scrub_pending();
      "scrub_next": test_scrub_next();
      "scrub_port": test_scrub_port();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
