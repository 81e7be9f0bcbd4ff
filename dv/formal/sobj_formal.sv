// Formal harness of asu_sobj and its waiter pool against an atomic object model

module sobj_formal
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core operation: 0 POST, 1 TAKE, 2 TRY_TAKE, 3 READ (ARRIVE with KEPT)
    input logic           core_valid_i,
    input logic     [1:0] core_kind_i,
    input obj_idx_t       core_obj_i,
    input count_t         core_amount_i,

    input logic     dbl_valid_i,
    input logic     dbl_read_i,
    input obj_idx_t dbl_obj_i,
    input count_t   dbl_data_i,

    input logic      cmd_valid_i,
    input logic      cmd_write_i,
    input obj_idx_t  cmd_obj_i,
    input logic      cmd_credit_i,
    input logic      cmd_ring_i,
    input count_t    cmd_count_i,
    input count_t    cmd_limit_i,
    input ring_idx_t cmd_head_i,

    // Domains of the operations, driven with DOMAIN only
    input domain_t core_domain_i,
    input domain_t dbl_domain_i,
    input domain_t cmd_domain_i,

    // Combined barriers, driven with KEPT only
    input logic [NumCombined-1:0] combined_i,
    input logic                   link_valid_i,
    input link_op_t               link_op_i,

    // Single-bit ECC injection into the record written next
    input logic inject_arm_i,

    input logic rsp_ready_i,
    input logic wake_ready_i
);

  localparam int unsigned NumTags = 8;
  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned LenWidth = $clog2(NumWaiters + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned TotalWidth = CountWidth + 5;

  // The injection flips the lowest count bit, which the model sees in the
  // answers. The ecc proofs cover every other position.
  localparam int unsigned InjectBit = 2 * CountWidth;

  localparam logic [1:0] KindPost = 2'd0;
  localparam logic [1:0] KindTake = 2'd1;
  localparam logic [1:0] KindTryTake = 2'd2;
  localparam logic [1:0] KindRead = 2'd3;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef tag_idx_t [NumWaiters-1:0] tag_list_t;

  typedef enum logic [2:0] {
    TAG_IDLE,
    TAG_PARKED,
    TAG_RELEASED,
    TAG_FLUSHED,
    TAG_DONE
  } tag_state_e;

  // Expected core response. A take's amount counts as granted when the
  // design answers it OK. Ring answers carry a slot index.
  typedef struct packed {
    tag_idx_t tag;
    status_e  status;
    data_t    data;
    obj_idx_t obj;
    logic     post;
    count_t   take;
    logic     slot;
  } expect_rsp_t;

  typedef struct packed {
    logic  fail;
    data_t data;
  } expect_dbl_t;

  function automatic data_t slot_data(input ring_idx_t slot);
    return data_t'(slot) << SlotFieldLsb;
  endfunction

  function automatic data_t read_data(input logic waiters, input obj_mode_e mode,
                                      input count_t count, input ring_idx_t head);
    data_t data;
    data        = slot_data(head) | data_t'(count);
    data[34:33] = mode[1:0];
    data[35]    = waiters;
    data[37]    = mode[2];
    return data;
  endfunction

  // The slot k places on from index, for k at most the ring's size
  function automatic ring_idx_t ring_add(input ring_idx_t index, input count_t k,
                                         input count_t size);
    count_t sum;
    sum = count_t'(index) + k;
    return ring_idx_t'((sum >= size) ? sum - size : sum);
  endfunction

  // Design under test
  logic           core_ready;
  sobj_core_req_t core_req;
  logic           dbl_ready;
  sobj_dbl_req_t  dbl_req;
  logic           dbl_rsp_valid;
  sobj_dbl_rsp_t  dbl_rsp;
  logic           cmd_ready;
  obj_cmd_t       cmd;
  logic           cmd_done;
  obj_state_t     cmd_state;
  logic           rsp_valid;
  core_rsp_t      rsp;
  logic           wake_valid;
  core_rsp_t      wake;
  ecc_inject_t    inject;
  logic           inject_done;
  logic           corrected_valid;
  obj_idx_t       corrected_obj;
  logic           thresh_valid;
  obj_idx_t       thresh_obj;
  logic           init_busy;
  logic           err_valid;
  err_event_t     err;
  logic           idle;
  csr_cfg_t       cfg;
  logic           link_ready;
  logic           link_event_valid;
  link_event_t    link_event;
  logic [NumCombined-1:0] combined;
  logic           link_valid;
  domain_cfg_t    dom_cfg;
  pool_cap_t [NumDomains-1:0] domain_use;
  domain_t        thresh_domain;
  logic           cmd_moved;
  logic           dom_err_valid;
  domain_t        dom_err_domain;

  // Core requests are numbered, and the n-th carries n as its tag and
  // source, so a response or a wake names the request it answers
  tag_t           core_count_q;

  always_comb begin
    cfg          = '0;
    cfg.obj_base = addr_t'('1);

    // Every cap is the whole pool, as after reset
    dom_cfg      = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_cfg.limit[d].pool = pool_cap_t'(NumWaiters);
    end

    core_req     = '0;
    case (core_kind_i)
      KindPost: core_req.op = OP_OBJ_POST;
      KindTake: core_req.op = OP_OBJ_TAKE;
      KindTryTake: core_req.op = OP_OBJ_TRY_TAKE;
`ifdef KEPT
      default: core_req.op = OP_OBJ_ARRIVE;
`else
      default: core_req.op = OP_OBJ_READ;
`endif
    endcase
    core_req.obj    = core_obj_i;
    core_req.amount = core_amount_i;
    core_req.source = source_t'(core_count_q);
    core_req.tag    = core_count_q;

    dbl_req         = '0;
    dbl_req.read    = dbl_read_i;
    dbl_req.obj     = dbl_obj_i;
    dbl_req.data    = dbl_data_i;

    cmd             = '0;
    cmd.write       = cmd_write_i;
    cmd.obj         = cmd_obj_i;
`ifdef KEPT
    cmd.mode        = cmd_credit_i ? MODE_BARRIER : MODE_OFF;
    combined        = combined_i;
    link_valid      = link_valid_i;
`else
    cmd.mode        = cmd_ring_i ? MODE_RING : (cmd_credit_i ? MODE_CREDIT : MODE_OFF);
    combined        = '0;
    link_valid      = 1'b0;
`endif
    cmd.count       = cmd_count_i;
    cmd.limit       = cmd_limit_i;
    cmd.head        = cmd_head_i;

    inject          = '0;
    inject.flip_a   = 1'b1;
    inject.bit_a    = record_bit_t'(InjectBit);
`ifdef DOMAIN
    core_req.domain = core_domain_i;
    dbl_req.domain  = dbl_domain_i;
    cmd.domain      = cmd_domain_i;
`endif
  end

`ifdef STREAK
  localparam int unsigned MaxStreak = 1;
`else
  localparam int unsigned MaxStreak = 4;
`endif

  asu_sobj #(
      .MaxStreak(MaxStreak)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .core_valid_i        (core_valid_i),
      .core_ready_o        (core_ready),
      .core_req_i          (core_req),
      .dbl_valid_i         (dbl_valid_i),
      .dbl_ready_o         (dbl_ready),
      .dbl_req_i           (dbl_req),
      .dbl_rsp_valid_o     (dbl_rsp_valid),
      .dbl_rsp_o           (dbl_rsp),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .cmd_done_o          (cmd_done),
      .cmd_state_o         (cmd_state),
      .combined_i          (combined),
      .link_valid_i        (link_valid),
      .link_ready_o        (link_ready),
      .link_op_i           (link_op_i),
      .link_event_valid_o  (link_event_valid),
      .link_event_o        (link_event),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_o               (rsp),
      .wake_valid_o        (wake_valid),
      .wake_ready_i        (wake_ready_i),
      .wake_o              (wake),
      .inject_arm_i        (inject_arm_i),
      .inject_i            (inject),
      .inject_done_o       (inject_done),
      .corrected_valid_o   (corrected_valid),
      .corrected_obj_o     (corrected_obj),
      .thresh_valid_o      (thresh_valid),
      .thresh_obj_o        (thresh_obj),
      .thresh_domain_o     (thresh_domain),
      .cmd_moved_o         (cmd_moved),
      .init_busy_o         (init_busy),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .idle_o              (idle),
      .dom_cfg_i           (dom_cfg),
      .pool_use_o          (domain_use),
      .dom_err_valid_o     (dom_err_valid),
      .dom_err_domain_o    (dom_err_domain)
  );

  // Outputs the model does not follow
  logic unused_outputs;
  assign unused_outputs = ^{inject_done, corrected_valid, corrected_obj, thresh_valid, thresh_obj,
                            init_busy, err_valid, err, link_event_valid, link_event, domain_use,
                            thresh_domain, cmd_moved, dom_err_domain};
`ifndef DOMAIN
  logic unused_domains;
  assign unused_domains = ^{core_domain_i, dbl_domain_i, cmd_domain_i, dom_err_valid};
`endif

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Handshakes
  logic core_fire;
  logic dbl_fire;
  logic cmd_fire;
  logic rsp_fire;
  logic wake_fire;

  assign core_fire = core_valid_i && core_ready;
  assign dbl_fire  = dbl_valid_i && dbl_ready;
  assign cmd_fire  = cmd_valid_i && cmd_ready;
  assign rsp_fire  = rsp_valid && rsp_ready_i;
  assign wake_fire = wake_valid && wake_ready_i;

  // Model state. Every object is off, a credit object or a ring, with its
  // parked takes and the takes released but not yet woken, in list order.
  // A ring keeps its size in limit. Its head is the next slot to grant, and
  // each released take keeps the first slot it was granted.
  obj_mode_e         mode_q        [NumObjects];
  count_t            count_q       [NumObjects];
  count_t            limit_q       [NumObjects];
  ring_idx_t         ring_head_q   [NumObjects];
  tag_list_t         parked_q      [NumObjects];
  len_t              parked_len_q  [NumObjects];
  tag_list_t         released_q    [NumObjects];
  len_t              released_len_q[NumObjects];
  total_t            supplied_q    [NumObjects];
  total_t            granted_q     [NumObjects];
  tag_state_e        tag_state_q   [   NumTags];
  obj_idx_t          tag_obj_q     [   NumTags];
  count_t            tag_amount_q  [   NumTags];
  ring_idx_t         tag_slot_q    [   NumTags];

  obj_mode_e         mode_d        [NumObjects];
  count_t            count_d       [NumObjects];
  count_t            limit_d       [NumObjects];
  ring_idx_t         ring_head_d   [NumObjects];
  tag_list_t         parked_d      [NumObjects];
  len_t              parked_len_d  [NumObjects];
  tag_list_t         released_d    [NumObjects];
  len_t              released_len_d[NumObjects];
  total_t            supplied_d    [NumObjects];
  total_t            granted_d     [NumObjects];
  tag_state_e        tag_state_d   [   NumTags];
  obj_idx_t          tag_obj_d     [   NumTags];
  count_t            tag_amount_d  [   NumTags];
  ring_idx_t         tag_slot_d    [   NumTags];

  // Expected responses in the order the engine takes the operations
  expect_rsp_t       rsp_queue_q   [QueueDepth];
  queue_ptr_t        rsp_read_q;
  queue_ptr_t        rsp_write_q;
  logic        [2:0] rsp_fill_q;
  expect_dbl_t       dbl_queue_q   [QueueDepth];
  queue_ptr_t        dbl_read_q;
  queue_ptr_t        dbl_write_q;
  logic        [2:0] dbl_fill_q;
  obj_state_t        cmd_queue_q   [QueueDepth];
  queue_ptr_t        cmd_read_q;
  queue_ptr_t        cmd_write_q;
  logic        [2:0] cmd_fill_q;

  // Pool entries held by the model: parked, released and flushed
  logic        [3:0] pool_use;
  logic        [3:0] flushed_count;

  always_comb begin
    flushed_count = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      flushed_count += 4'(tag_state_q[t] == TAG_FLUSHED);
    end
    pool_use = flushed_count;
    for (int unsigned o = 0; o < NumObjects; o++) begin
      pool_use += 4'(parked_len_q[o]) + 4'(released_len_q[o]);
    end
  end

  // One model step: a wake leaves, then the operation the engine took acts
  // on its object at once, a post together with every take it frees
  tag_idx_t          core_tag;
  tag_idx_t          wake_tag;
  logic              rsp_push;
  expect_rsp_t       rsp_entry;
  logic              dbl_push;
  expect_dbl_t       dbl_entry;
  logic              cmd_push;
  obj_state_t        cmd_entry;
  obj_idx_t          op_obj;
  count_t            op_amount;
  logic              post;
  logic              post_ok;
  count_t            available;
  tag_idx_t          head;
  logic        [1:0] post_released;
  logic              credit;
  logic              ring;
  ring_idx_t         slot;

  assign core_tag = tag_idx_t'(core_count_q);
  assign wake_tag = tag_idx_t'(wake.tag);

  always_comb begin
    mode_d         = mode_q;
    count_d        = count_q;
    limit_d        = limit_q;
    ring_head_d    = ring_head_q;
    parked_d       = parked_q;
    parked_len_d   = parked_len_q;
    released_d     = released_q;
    released_len_d = released_len_q;
    supplied_d     = supplied_q;
    granted_d      = granted_q;
    tag_state_d    = tag_state_q;
    tag_obj_d      = tag_obj_q;
    tag_amount_d   = tag_amount_q;
    tag_slot_d     = tag_slot_q;

    rsp_push       = 1'b0;
    rsp_entry      = '0;
    dbl_push       = 1'b0;
    dbl_entry      = '0;
    cmd_push       = 1'b0;
    cmd_entry      = '0;
    op_obj         = '0;
    op_amount      = '0;
    post           = 1'b0;
    post_ok        = 1'b0;
    available      = '0;
    head           = '0;
    post_released  = '0;
    credit         = 1'b0;
    ring           = 1'b0;
    slot           = '0;

    // Wake and response leaving
    if (wake_fire) begin
      if (tag_state_q[wake_tag] == TAG_RELEASED) begin
        released_d[tag_obj_q[wake_tag]] = released_q[tag_obj_q[wake_tag]] >> TagIdxWidth;
        released_len_d[tag_obj_q[wake_tag]] = released_len_q[tag_obj_q[wake_tag]] - 1'b1;
        granted_d[tag_obj_q[wake_tag]]      = granted_q[tag_obj_q[wake_tag]] +
            total_t'(tag_amount_q[wake_tag]);
      end
      tag_state_d[wake_tag] = TAG_DONE;
    end
    if (rsp_fire && (rsp.status == ST_OK)) begin
      granted_d[rsp_queue_q[rsp_read_q].obj] = granted_d[rsp_queue_q[rsp_read_q].obj] +
          total_t'(rsp_queue_q[rsp_read_q].take);
    end

    // Operation taken by the engine. A ring acts as a credit object whose
    // grants also carry the first slot index.
    if (core_fire) begin
      op_obj                 = core_obj_i;
      op_amount              = core_amount_i;
      credit                 = mode_q[op_obj] inside {MODE_CREDIT, MODE_RING};
      ring                   = mode_q[op_obj] == MODE_RING;
      slot                   = ring_head_q[op_obj];
      tag_obj_d[core_tag]    = core_obj_i;
      tag_amount_d[core_tag] = core_amount_i;
      rsp_push               = 1'b1;
      rsp_entry.tag          = core_tag;
      rsp_entry.obj          = core_obj_i;
      rsp_entry.status       = ST_ERROR;
      rsp_entry.post         = core_kind_i == KindPost;
      if (core_kind_i inside {KindTake, KindTryTake}) begin
        rsp_entry.take = core_amount_i;
      end
      if (credit) begin
        case (core_kind_i)
          KindPost: begin
            post = 1'b1;
          end
          KindTake: begin
            if ((op_amount == '0) || (op_amount > limit_q[op_obj])) begin
              rsp_entry.status = ST_ERROR;
            end else if ((parked_len_q[op_obj] == '0) && (op_amount <= count_q[op_obj])) begin
              rsp_entry.status = ST_OK;
              rsp_entry.slot   = ring;
              rsp_entry.data   = data_t'(count_q[op_obj]);
              count_d[op_obj]  = count_q[op_obj] - op_amount;
              if (ring) begin
                rsp_entry.data      = rsp_entry.data | slot_data(slot);
                ring_head_d[op_obj] = ring_add(slot, op_amount, limit_q[op_obj]);
              end
            end else begin
              rsp_push                               = 1'b0;
              tag_state_d[core_tag]                  = TAG_PARKED;
              parked_d[op_obj][parked_len_q[op_obj]] = core_tag;
              parked_len_d[op_obj]                   = parked_len_q[op_obj] + 1'b1;
            end
          end
          KindTryTake: begin
            rsp_entry.slot = ring;
            rsp_entry.data = data_t'(count_q[op_obj]);
            if (ring) begin
              rsp_entry.data = rsp_entry.data | slot_data(slot);
            end
            if ((parked_len_q[op_obj] != '0) || (op_amount > count_q[op_obj])) begin
              rsp_entry.status = ST_FAIL;
            end else begin
              rsp_entry.status = ST_OK;
              count_d[op_obj]  = count_q[op_obj] - op_amount;
              if (ring) begin
                ring_head_d[op_obj] = ring_add(slot, op_amount, limit_q[op_obj]);
              end
            end
          end
          default: begin
            rsp_entry.status = ST_OK;
            rsp_entry.data   = read_data(parked_len_q[op_obj] != '0, mode_q[op_obj],
                                         count_q[op_obj], slot);
          end
        endcase
      end
    end

    if (dbl_fire) begin
      op_obj         = dbl_obj_i;
      op_amount      = dbl_data_i;
      credit         = mode_q[op_obj] inside {MODE_CREDIT, MODE_RING};
      ring           = mode_q[op_obj] == MODE_RING;
      slot           = ring_head_q[op_obj];
      dbl_push       = 1'b1;
      dbl_entry.fail = 1'b1;
      if (credit) begin
        if (dbl_read_i) begin
          dbl_entry.fail = 1'b0;
          dbl_entry.data = read_data(parked_len_q[op_obj] != '0, mode_q[op_obj], count_q[op_obj],
                                     slot);
        end else begin
          post = 1'b1;
        end
      end
    end

    // A post past the limit changes nothing. Otherwise the count rises and
    // the takes at the head of the list are served while the count covers
    // them, each from the ring's head of the moment.
    if (post) begin
      post_ok = ({1'b0, count_q[op_obj]} + {1'b0, op_amount}) <= {1'b0, limit_q[op_obj]};
      if (post_ok) begin
        rsp_entry.status   = ST_OK;
        rsp_entry.slot     = ring;
        rsp_entry.data     = data_t'(count_q[op_obj]);
        dbl_entry.fail     = 1'b0;
        supplied_d[op_obj] = supplied_q[op_obj] + total_t'(op_amount);
        available          = count_q[op_obj] + op_amount;
        if (ring) begin
          rsp_entry.data = rsp_entry.data |
              slot_data(ring_add(slot, count_q[op_obj], limit_q[op_obj]));
        end
        for (int unsigned k = 0; k < NumWaiters; k++) begin
          head = parked_d[op_obj][0];
          if ((parked_len_d[op_obj] != '0) && (tag_amount_q[head] <= available)) begin
            available                                  = available - tag_amount_q[head];
            tag_state_d[head]                          = TAG_RELEASED;
            tag_slot_d[head]                           = ring ? slot : '0;
            released_d[op_obj][released_len_d[op_obj]] = head;
            released_len_d[op_obj]                     = released_len_d[op_obj] + 1'b1;
            parked_d[op_obj]                           = parked_d[op_obj] >> TagIdxWidth;
            parked_len_d[op_obj]                       = parked_len_d[op_obj] - 1'b1;
            post_released                              = post_released + 1'b1;
            if (ring) begin
              slot = ring_add(slot, tag_amount_q[head], limit_q[op_obj]);
            end
          end
        end
        count_d[op_obj]     = available;
        ring_head_d[op_obj] = slot;
      end
    end

    // A command write replaces the record and flushes the parked takes
    if (cmd_fire) begin
      cmd_push = 1'b1;
      if (cmd_write_i) begin
        cmd_entry.mode = cmd.mode;
        cmd_entry.count = cmd_count_i;
        cmd_entry.limit = cmd_limit_i;
        mode_d[cmd_obj_i] = cmd.mode;
        count_d[cmd_obj_i] = cmd_count_i;
        limit_d[cmd_obj_i] = cmd_limit_i;
        ring_head_d[cmd_obj_i] = (cmd.mode == MODE_RING) ? cmd_head_i : '0;
        parked_len_d[cmd_obj_i] = '0;
        supplied_d[cmd_obj_i] = supplied_q[cmd_obj_i] - total_t'(count_q[cmd_obj_i]) +
            total_t'(cmd_count_i);
        if (cmd.mode == MODE_RING) begin
          cmd_entry.head = cmd_head_i;
          cmd_entry.tail = ring_add(cmd_head_i, cmd_count_i, cmd_limit_i);
        end
        for (int unsigned t = 0; t < NumTags; t++) begin
          if ((tag_state_q[t] == TAG_PARKED) && (tag_obj_q[t] == cmd_obj_i)) begin
            tag_state_d[t] = TAG_FLUSHED;
          end
        end
      end else begin
        cmd_entry.mode    = mode_q[cmd_obj_i];
        cmd_entry.waiters = parked_len_q[cmd_obj_i] != '0;
        cmd_entry.count   = count_q[cmd_obj_i];
        cmd_entry.limit   = limit_q[cmd_obj_i];
        if (mode_q[cmd_obj_i] == MODE_RING) begin
          cmd_entry.head = ring_head_q[cmd_obj_i];
          cmd_entry.tail = ring_add(ring_head_q[cmd_obj_i], count_q[cmd_obj_i],
                                    limit_q[cmd_obj_i]);
        end
      end
    end
  end

  // Model registers. After the sweep every object is off with count 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_count_q <= '0;
      rsp_read_q   <= '0;
      rsp_write_q  <= '0;
      rsp_fill_q   <= '0;
      dbl_read_q   <= '0;
      dbl_write_q  <= '0;
      dbl_fill_q   <= '0;
      cmd_read_q   <= '0;
      cmd_write_q  <= '0;
      cmd_fill_q   <= '0;
      for (int unsigned o = 0; o < NumObjects; o++) begin
        mode_q[o]         <= MODE_OFF;
        count_q[o]        <= '0;
        limit_q[o]        <= '0;
        ring_head_q[o]    <= '0;
        parked_len_q[o]   <= '0;
        released_len_q[o] <= '0;
        supplied_q[o]     <= '0;
        granted_q[o]      <= '0;
      end
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_state_q[t] <= TAG_IDLE;
      end
    end else begin
      core_count_q   <= core_count_q + tag_t'(core_fire);
      mode_q         <= mode_d;
      count_q        <= count_d;
      limit_q        <= limit_d;
      ring_head_q    <= ring_head_d;
      parked_len_q   <= parked_len_d;
      released_len_q <= released_len_d;
      supplied_q     <= supplied_d;
      granted_q      <= granted_d;
      tag_state_q    <= tag_state_d;

      if (rsp_push) begin
        rsp_write_q <= rsp_write_q + 1'b1;
      end
      if (rsp_fire) begin
        rsp_read_q <= rsp_read_q + 1'b1;
      end
      rsp_fill_q <= rsp_fill_q + 3'(rsp_push) - 3'(rsp_fire);

      if (dbl_push) begin
        dbl_write_q <= dbl_write_q + 1'b1;
      end
      if (dbl_rsp_valid) begin
        dbl_read_q <= dbl_read_q + 1'b1;
      end
      dbl_fill_q <= dbl_fill_q + 3'(dbl_push) - 3'(dbl_rsp_valid);

      if (cmd_push) begin
        cmd_write_q <= cmd_write_q + 1'b1;
      end
      if (cmd_done) begin
        cmd_read_q <= cmd_read_q + 1'b1;
      end
      cmd_fill_q <= cmd_fill_q + 3'(cmd_push) - 3'(cmd_done);
    end
  end

  always_ff @(posedge clk_i) begin
    parked_q     <= parked_d;
    released_q   <= released_d;
    tag_obj_q    <= tag_obj_d;
    tag_amount_q <= tag_amount_d;
    tag_slot_q   <= tag_slot_d;
    if (rsp_push) begin
      rsp_queue_q[rsp_write_q] <= rsp_entry;
    end
    if (dbl_push) begin
      dbl_queue_q[dbl_write_q] <= dbl_entry;
    end
    if (cmd_push) begin
      cmd_queue_q[cmd_write_q] <= cmd_entry;
    end
  end

  // Requests held until their handshake
  logic           core_hold_q;
  logic           dbl_hold_q;
  logic           cmd_hold_q;
  logic           link_hold_q;
  sobj_core_req_t core_prev_q;
  sobj_dbl_req_t  dbl_prev_q;
  obj_cmd_t       cmd_prev_q;
  link_op_t       link_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_hold_q <= 1'b0;
      dbl_hold_q  <= 1'b0;
      cmd_hold_q  <= 1'b0;
      link_hold_q <= 1'b0;
    end else begin
      core_hold_q <= core_valid_i && !core_ready;
      dbl_hold_q  <= dbl_valid_i && !dbl_ready;
      cmd_hold_q  <= cmd_valid_i && !cmd_ready;
      link_hold_q <= link_valid && !link_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    core_prev_q <= core_req;
    dbl_prev_q  <= dbl_req;
    cmd_prev_q  <= cmd;
    link_prev_q <= link_op_i;
  end

  // Environment
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (core_hold_q) begin
      assume (core_valid_i && (core_req == core_prev_q));
    end
    if (dbl_hold_q) begin
      assume (dbl_valid_i && (dbl_req == dbl_prev_q));
    end
    if (cmd_hold_q) begin
      assume (cmd_valid_i && (cmd == cmd_prev_q));
    end
    if (link_hold_q) begin
      assume (link_valid_i && (link_op_i == link_prev_q));
    end
    if (link_valid_i) begin
      assume (link_op_i.barrier < combined_idx_t'(NumObjects));
    end

    // Amounts stay below 4 while counts and limits use the whole 4-bit
    // range, so a post can still pass the top of the count. A take is sent
    // only while the model has a pool entry free, so the pool never answers
    // RETRY.
    if (core_valid_i) begin
      assume (core_count_q < tag_t'(NumTags));
      assume (core_amount_i < count_t'(4));
      if (core_kind_i == KindTake) begin
        assume (pool_use < 4'(NumWaiters));
      end
    end
    if (dbl_valid_i) begin
      assume (dbl_data_i < count_t'(4));
    end

    // Only configurations the register block lets through. A ring fits the
    // 2-bit index of this build, so its size is 1 to 3.
    if (cmd_valid_i && cmd_write_i && cmd_credit_i) begin
      assume ((cmd_limit_i != '0) && (cmd_count_i <= cmd_limit_i));
    end
    if (cmd_valid_i && cmd_write_i && cmd_ring_i) begin
      assume ((cmd_limit_i != '0) && (cmd_limit_i <= count_t'(RingMaxSize)) &&
              (cmd_count_i <= cmd_limit_i) && (count_t'(cmd_head_i) < cmd_limit_i));
    end
  end

`ifdef COUNT
  // Credit granted at the ports never exceeds the initial counts and the
  // accepted posts, and a post past the limit is refused with no effect
  always_comb begin
    if (rst_ni) begin
      for (int unsigned o = 0; o < NumObjects; o++) begin
        assert (granted_q[o] <= supplied_q[o]);
        if (mode_q[o] inside {MODE_CREDIT, MODE_RING}) begin
          assert (count_q[o] <= limit_q[o]);
        end
        if (idle) begin
          assert (granted_q[o] + total_t'(count_q[o]) == supplied_q[o]);
        end
      end
      if (rsp_fire && (rsp.status == ST_OK)) begin
        assert (granted_q[rsp_queue_q[rsp_read_q].obj] + total_t'(rsp_queue_q[rsp_read_q].take)
                <= supplied_q[rsp_queue_q[rsp_read_q].obj]);
      end
      if (wake_fire && (wake.status == ST_OK)) begin
        assert (granted_q[tag_obj_q[wake_tag]] + total_t'(tag_amount_q[wake_tag])
                <= supplied_q[tag_obj_q[wake_tag]]);
      end
      if (rsp_valid && rsp_queue_q[rsp_read_q].post) begin
        assert (rsp.status == rsp_queue_q[rsp_read_q].status);
      end
      if (dbl_rsp_valid) begin
        assert ((dbl_fill_q != '0) && (dbl_rsp.fail == dbl_queue_q[dbl_read_q].fail));
      end
    end
  end
`endif

`ifdef ORDER
  // Every wake answers one released or flushed take, once. The takes of one
  // object are woken OK in the order they parked, each with the first slot
  // the model granted it (0 on a credit object).
  always_comb begin
    if (rst_ni) begin
      if (wake_valid) begin
        assert (wake.tag < tag_t'(NumTags));
        assert (wake.source == source_t'(wake.tag));
        if (wake.status == ST_OK) begin
          assert (wake.data == slot_data(tag_slot_q[wake_tag]));
          assert (tag_state_q[wake_tag] == TAG_RELEASED);
          assert (released_q[tag_obj_q[wake_tag]][0] == wake_tag);
        end else begin
          assert ((wake.status == ST_ERROR) && (tag_state_q[wake_tag] == TAG_FLUSHED));
          assert (wake.data == '0);
        end
      end
      if (idle) begin
        assert (flushed_count == '0);
        for (int unsigned o = 0; o < NumObjects; o++) begin
          assert (released_len_q[o] == '0);
        end
      end
    end
  end
`endif

`ifdef ATOMIC
  // Every answer is the one of the atomic model, in which a post and the
  // takes it frees act at once and a new take never passes a parked one
  always_comb begin
    if (rst_ni) begin
      if (rsp_valid) begin
        assert (rsp_fill_q != '0);
        assert (rsp.tag == tag_t'(rsp_queue_q[rsp_read_q].tag));
        assert (rsp.source == source_t'(rsp_queue_q[rsp_read_q].tag));
        assert (rsp.status == rsp_queue_q[rsp_read_q].status);
        assert (rsp.data == rsp_queue_q[rsp_read_q].data);
      end
      if (idle) begin
        assert (rsp_fill_q == '0);
      end
    end
  end
`endif

`ifdef KEPT
  // Every core operation is answered at most once, by a response or a wake.
  // Once a rewrite or a link abort of its object has been taken after it, it
  // is answered by the time the engine is idle, so a kept completer is
  // answered exactly once.
  logic [NumTags-1:0] accepted_q;
  logic [NumTags-1:0] answered_q;
  logic [NumTags-1:0] cleared_q;
  logic               link_fire;
  logic               clear;
  obj_idx_t           clear_obj;
  tag_idx_t           rsp_tag;

  assign link_fire = link_valid && link_ready;
  assign clear = (cmd_fire && cmd_write_i) || (link_fire && (link_op_i.kind == LINK_OP_ABORT));
  assign clear_obj = cmd_fire ? cmd_obj_i : obj_idx_t'(link_op_i.barrier);
  assign rsp_tag = tag_idx_t'(rsp.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      answered_q <= '0;
      cleared_q  <= '0;
    end else begin
      if (core_fire) begin
        accepted_q[core_tag] <= 1'b1;
      end
      if (rsp_fire) begin
        answered_q[rsp_tag] <= 1'b1;
      end
      if (wake_fire) begin
        answered_q[wake_tag] <= 1'b1;
      end
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (clear && accepted_q[t] && (tag_obj_q[t] == clear_obj)) begin
          cleared_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (rsp_fire) begin
        assert (rsp.tag < tag_t'(NumTags));
        assert (accepted_q[rsp_tag] && !answered_q[rsp_tag]);
      end
      if (wake_fire) begin
        assert (wake.tag < tag_t'(NumTags));
        assert (accepted_q[wake_tag] && !answered_q[wake_tag]);
      end
      if (rsp_fire && wake_fire) begin
        assert (rsp.tag != wake.tag);
      end
      if (idle) begin
        assert ((accepted_q & cleared_q & ~answered_q) == '0);
      end
    end
  end

  // A completer is kept, and its answer leaves, OK after a release and
  // ERROR after a rewrite or abort
  always_comb begin
    if (rst_ni) begin
      cover (link_event_valid && (link_event.kind == LINK_EVENT_COMPLETE) && (accepted_q != '0));
      cover (rsp_fire && (rsp.status == ST_OK) && dut.u_completer.owed_o);
      cover (rsp_fire && (rsp.status == ST_ERROR) && cleared_q[rsp_tag] && dut.u_completer.owed_o);
      cover (idle && ((cleared_q & answered_q) != '0));
    end
  end
`endif

`ifdef RING
  // Every ring record written back keeps its count within its size and its
  // head below it. Every answer to a post, take or try-take on a ring and
  // every OK wake carry the slot the model expects. The model moves its head
  // on by its own take amounts, so a slot granted twice, or skipped between
  // two posts, shows up as a mismatch.
  obj_record_t                      written;
  ring_idx_t                        written_size;
  ring_idx_t                        written_head;
  expect_rsp_t                      rsp_expected;
  logic        [SlotFieldWidth-1:0] rsp_slot;
  logic        [SlotFieldWidth-1:0] rsp_expected_slot;
  logic        [SlotFieldWidth-1:0] wake_slot;

  assign written           = dut.s3_record_q;
  assign written_size      = written.limit[RingIdxWidth-1:0];
  assign written_head      = written.limit[CountWidth-1:RingIdxWidth];
  assign rsp_expected      = rsp_queue_q[rsp_read_q];
  assign rsp_slot          = rsp.data[DataWidth-1:SlotFieldLsb];
  assign rsp_expected_slot = rsp_expected.data[DataWidth-1:SlotFieldLsb];
  assign wake_slot         = wake.data[DataWidth-1:SlotFieldLsb];

  always_comb begin
    if (rst_ni) begin
      if (dut.s3_valid_q && (written.mode == MODE_RING)) begin
        assert (written.count <= count_t'(written_size));
        assert (written_head < written_size);
      end
      if (rsp_valid && rsp_expected.slot) begin
        assert ((rsp_fill_q != '0) && (rsp.tag == tag_t'(rsp_expected.tag)) &&
                (rsp.status == rsp_expected.status) && (rsp_slot == rsp_expected_slot));
      end
      if (wake_valid && (wake.status == ST_OK)) begin
        assert ((tag_state_q[wake_tag] == TAG_RELEASED) &&
                (wake_slot == SlotFieldWidth'(tag_slot_q[wake_tag])));
      end
    end
  end
`endif

`ifdef DOMAIN
  // A core or doorbell operation of another domain writes its record back as
  // it read it, a record changes its domain only by a command write, and
  // only cores and doorbells make domain errors. Injections flip one bit
  // only, so every record the compute stage sees is sound.
  localparam int unsigned PayloadWidth = RecordDataWidth;

  logic        compute_foreign;
  logic        foreign_q;
  logic        command_write_q;
  logic        port_op_q;
  obj_record_t read_record_q;
  obj_record_t written;

  assign compute_foreign = dut.s2_valid_q &&
      (dut.s2_op_q.src inside {SOBJ_SRC_CORE, SOBJ_SRC_DBL}) &&
      (dut.s2_op_q.domain != dut.s2_record_q.domain);
  assign written = dut.s3_record_q;

  always_ff @(posedge clk_i) begin
    foreign_q       <= compute_foreign;
    command_write_q <= dut.s2_op_q.op == SOP_CMD_WRITE;
    port_op_q       <= dut.s2_op_q.src inside {SOBJ_SRC_CORE, SOBJ_SRC_DBL};
    read_record_q   <= dut.s2_record_q;
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      assert (!(dut.s3_valid_q && foreign_q) ||
              (written[PayloadWidth-1:0] == read_record_q[PayloadWidth-1:0]));
      assert (!dut.s3_valid_q || command_write_q || (written.domain == read_record_q.domain));
      assert (!dom_err_valid || (dut.s3_valid_q && port_op_q && foreign_q));
    end
  end

  // Foreign operations meet records of every kind within the depth
  always_comb begin
    if (rst_ni && !first_q) begin
      cover (dut.s3_valid_q && foreign_q && written.list_valid);
      cover (dut.s3_valid_q && foreign_q && (written.mode == MODE_RING) &&
             (written.count != '0));
      cover (dom_err_valid && dbl_rsp_valid && dbl_rsp.fail);
      cover (cmd_done && cmd_moved && (cmd_state.domain != '0));
    end
  end
`endif

`ifdef PORTS
  // Doorbell results and command reads see the same atomic model
  always_comb begin
    if (rst_ni) begin
      if (dbl_rsp_valid) begin
        assert (dbl_fill_q != '0);
        assert (dbl_rsp == sobj_dbl_rsp_t'(dbl_queue_q[dbl_read_q]));
      end
      if (cmd_done) begin
        assert ((cmd_fill_q != '0) && (cmd_state == cmd_queue_q[cmd_read_q]));
      end
      if (idle) begin
        assert ((dbl_fill_q == '0) && (cmd_fill_q == '0));
      end
    end
  end
`endif

  // ECC hold in every build. A hold follows only an operation accepted from
  // the SRAM, lasts one cycle, takes no new operation and passes the same one
  // on. Every accepted operation reaches the compute stage exactly once, so
  // the two counts differ by the operation in compute or in the hold.
  logic           hold;
  logic           hold_q;
  logic           sram_accept_q;
  sobj_op_t       read_op_q;
  logic     [4:0] accepted_count_q;
  logic     [4:0] computed_count_q;

  assign hold = dut.u_read.hold_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q           <= 1'b0;
      sram_accept_q    <= 1'b0;
      accepted_count_q <= '0;
      computed_count_q <= '0;
    end else begin
      hold_q           <= hold;
      sram_accept_q    <= dut.u_read.accept_o && !dut.u_read.bypass_o;
      accepted_count_q <= accepted_count_q + 5'(dut.u_read.accept_o);
      computed_count_q <= computed_count_q + 5'(dut.s2_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    read_op_q <= dut.read_op;
  end

  always_comb begin
    if (rst_ni) begin
      assert (!hold || (sram_accept_q && !hold_q));
      assert (!hold || (!dut.u_read.bypass_o && !dut.u_read.accept_o && !dut.s2_valid_q));
      assert (!hold || (dut.u_read.advance_o && (dut.read_op == read_op_q)));
      assert (accepted_count_q - computed_count_q == 5'(dut.s2_valid_q) + 5'(hold));
    end
  end

`ifndef KEPT
  // Reachable within the bounded depth
  logic [1:0] released_by_post_q;
  logic       ring_post_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_by_post_q <= '0;
      ring_post_q        <= 1'b0;
    end else if (post) begin
      released_by_post_q <= post_released;
      ring_post_q        <= ring;
    end
  end

`ifdef RING_COVER
  count_t woken_end;

  assign woken_end = count_t'(tag_slot_q[wake_tag]) + tag_amount_q[wake_tag];

  always_comb begin
    if (rst_ni) begin
      cover (core_fire && ring && (rsp_entry.status == ST_OK) && (rsp_entry.take > count_t'(1)) &&
             (count_t'(ring_head_q[op_obj]) + rsp_entry.take > limit_q[op_obj]));
      cover (wake_fire && (wake.status == ST_OK) && ring_post_q && (released_by_post_q == 2'd2) &&
             (released_len_q[tag_obj_q[wake_tag]] == 3'd1) && (tag_slot_q[wake_tag] != '0));
      cover (wake_fire && (wake.status == ST_OK) && (mode_q[tag_obj_q[wake_tag]] == MODE_RING) &&
             (woken_end > limit_q[tag_obj_q[wake_tag]]));
      cover (core_fire && ring && (core_kind_i == KindTryTake) && (parked_len_q[op_obj] != '0) &&
             (core_amount_i <= count_q[op_obj]));
      cover (post && ring && !post_ok && (parked_len_q[op_obj] != '0));
      cover (core_fire && ring && (core_kind_i == KindTake) && (rsp_entry.status == ST_ERROR));
      cover (cmd_fire && cmd_write_i && (cmd.mode == MODE_CREDIT) &&
             (mode_q[cmd_obj_i] == MODE_RING) && (parked_len_q[cmd_obj_i] != '0));
    end
  end
`elsif DOMAIN
  // The domain build has its own cover points
`else
  always_comb begin
    if (rst_ni) begin
      cover (post && (post_released == 2'd2));
      cover (wake_fire && (wake.status == ST_OK) && (released_by_post_q == 2'd2) &&
             (released_len_q[tag_obj_q[wake_tag]] == 3'd1));
      cover (core_fire && (released_len_q[core_obj_i] == 3'd2));
      cover (wake_fire && (wake.status == ST_ERROR));
      cover (core_fire && (core_kind_i == KindTryTake) && (parked_len_q[core_obj_i] != '0) &&
             (core_amount_i <= count_q[core_obj_i]));
      cover (post && !post_ok && (parked_len_q[op_obj] != '0));
      cover (hold && (dut.read_op.src == SOBJ_SRC_CORE));
      cover (hold && (dut.read_op.src == SOBJ_SRC_DBL));
    end
  end
`endif
`endif

endmodule
