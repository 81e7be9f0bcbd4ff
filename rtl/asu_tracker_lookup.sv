// Lookup stage of the tracker and the response credits that heads reserve. One head a
// cycle is picked round robin and registered on the lookup port of asu_own, or on the
// monitor allocation port when it is an arm that has no monitor yet. A head reserves a
// response place when it is picked, unless it already holds one.

`include "asu_assert.svh"

module asu_tracker_lookup
  import asu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input logic      [NumTrackers-1:0] head_i,
    input logic      [NumTrackers-1:0] request_i,
    input logic      [NumTrackers-1:0] allocate_i,
    input logic      [NumTrackers-1:0] arm_i,
    input logic      [NumTrackers-1:0] reserved_i,
    input line_t     [NumTrackers-1:0] line_i,
    input word_idx_t [NumTrackers-1:0] word_i,
    input source_t   [NumTrackers-1:0] source_i,
    input tag_t      [NumTrackers-1:0] tag_i,
    input arg_t      [NumTrackers-1:0] timeout_i,
    input domain_t   [NumTrackers-1:0] domain_i,

    output logic [NumTrackers-1:0] grant_o,
    output logic [NumTrackers-1:0] busy_o,

    // Response credits
    input  logic issue_fresh_i,
    input  logic rsp_credit_i,
    input  logic arm_credit_i,
    output logic credit_o,

    // Slot lookup in asu_own
    output logic      lookup_valid_o,
    output line_t     lookup_line_o,
    output word_idx_t lookup_word_o,
    output trk_idx_t  lookup_entry_o,
    output logic      lookup_arm_o,

    // Monitor allocation
    output logic       mon_alloc_valid_o,
    output mon_alloc_t mon_alloc_o
);

  localparam int unsigned CreditWidth = $clog2(AluRspDepth + 1);

  // A head without a reservation may look up only while two credits are left,
  // so that an issue in the same cycle still finds one.
  localparam int unsigned LookupCreditMin = 2;

  typedef logic [NumTrackers-1:0] entry_vec_t;
  typedef logic [CreditWidth-1:0] credit_t;

  typedef struct packed {
    logic      allocate;
    logic      arm;
    line_t     line;
    word_idx_t word;
    source_t   source;
    tag_t      tag;
    arg_t      timeout;
    domain_t   domain;
  } lookup_t;

  credit_t                      credits_q;
  credit_t                      credits_d;

  logic                         lookup_valid_q;
  logic                         lookup_allocate_q;
  logic                         lookup_arm_q;
  line_t                        lookup_line_q;
  word_idx_t                    lookup_word_q;
  trk_idx_t                     lookup_entry_q;
  source_t                      lookup_source_q;
  tag_t                         lookup_tag_q;
  arg_t                         lookup_timeout_q;
  domain_t                      lookup_domain_q;

  // Lookup select
  entry_vec_t                   lookup_busy;
  entry_vec_t                   lookup_request;
  entry_vec_t                   lookup_grant;
  trk_idx_t                     lookup_grant_index;
  logic                         lookup_any;
  logic                         lookup_fresh;

  lookup_t    [NumTrackers-1:0] lookup_rows;
  lookup_t                      lookup_pick;

  // The entry in the lookup register is left out for a cycle, because its
  // answer only lands at the end of this one.
  assign lookup_busy = lookup_valid_q ? entry_vec_t'(1) << lookup_entry_q : '0;

  assign lookup_request = head_i & request_i & ~lookup_busy &
                          (reserved_i | {NumTrackers{credits_q >= credit_t'(LookupCreditMin)}});

  asu_rr_pick #(
      .Width(NumTrackers)
  ) u_lookup_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(lookup_request),
      .take_i   (1'b1),
      .grant_o  (lookup_grant),
      .valid_o  (lookup_any)
  );

  assign lookup_fresh = lookup_any & ~|(lookup_grant & reserved_i);

  asu_onehot_index #(
      .Width(NumTrackers)
  ) u_lookup_index (
      .onehot_i(lookup_grant),
      .index_o (lookup_grant_index)
  );

  // Row mux
  always_comb begin
    for (int unsigned i = 0; i < NumTrackers; i++) begin
      lookup_rows[i].allocate = allocate_i[i];
      lookup_rows[i].arm      = arm_i[i];
      lookup_rows[i].line     = line_i[i];
      lookup_rows[i].word     = word_i[i];
      lookup_rows[i].source   = source_i[i];
      lookup_rows[i].tag      = tag_i[i];
      lookup_rows[i].timeout  = timeout_i[i];
      lookup_rows[i].domain   = domain_i[i];
    end
  end

  asu_onehot_mux #(
      .Rows (NumTrackers),
      .Width($bits(lookup_t))
  ) u_lookup_mux (
      .select_i(lookup_grant),
      .rows_i  (lookup_rows),
      .row_o   (lookup_pick)
  );

  // The three credit counts are formed ahead of the picks, which only select one.
  credit_t credits_kept;
  credit_t credits_less_one;
  credit_t credits_less_two;

  assign credits_kept     = credits_q + credit_t'(rsp_credit_i) + credit_t'(arm_credit_i);
  assign credits_less_one = credits_kept - credit_t'(1);
  assign credits_less_two = credits_kept - credit_t'(2);

  always_comb begin
    if (issue_fresh_i && lookup_fresh) begin
      credits_d = credits_less_two;
    end else if (issue_fresh_i || lookup_fresh) begin
      credits_d = credits_less_one;
    end else begin
      credits_d = credits_kept;
    end
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q      <= credit_t'(AluRspDepth);
      lookup_valid_q <= 1'b0;
    end else begin
      credits_q      <= credits_d;
      lookup_valid_q <= lookup_any;
    end
  end

  // Payload, stale while lookup_valid_q is low
  always_ff @(posedge clk_i) begin
    lookup_allocate_q <= lookup_pick.allocate;
    lookup_arm_q      <= lookup_pick.arm;
    lookup_line_q     <= lookup_pick.line;
    lookup_word_q     <= lookup_pick.word;
    lookup_entry_q    <= lookup_grant_index;
    lookup_source_q   <= lookup_pick.source;
    lookup_tag_q      <= lookup_pick.tag;
    lookup_timeout_q  <= lookup_pick.timeout;
    lookup_domain_q   <= lookup_pick.domain;
  end

  // Outputs
  assign grant_o           = lookup_grant;
  assign busy_o            = lookup_busy;
  assign credit_o          = credits_q != '0;

  assign lookup_valid_o    = lookup_valid_q & ~lookup_allocate_q;
  assign lookup_line_o     = lookup_line_q;
  assign lookup_word_o     = lookup_word_q;
  assign lookup_entry_o    = lookup_entry_q;
  assign lookup_arm_o      = lookup_arm_q;

  assign mon_alloc_valid_o = lookup_valid_q & lookup_allocate_q;

  always_comb begin
    mon_alloc_o         = '0;
    mon_alloc_o.line    = lookup_line_q;
    mon_alloc_o.source  = lookup_source_q;
    mon_alloc_o.tag     = lookup_tag_q;
    mon_alloc_o.timeout = lookup_timeout_q;
    mon_alloc_o.domain  = lookup_domain_q;
  end

  // Credits
  `ASU_ASSERT(CreditsBounded_A, credits_q <= credit_t'(AluRspDepth))
  `ASU_ASSERT(CreditsCovered_A, $countones(reserved_i) + int'(credits_q) <= int'(AluRspDepth))
  `ASU_ASSERT_NEVER(CreditsUnderflow_A,
                    int'(credits_q) + int'(rsp_credit_i) < int'(issue_fresh_i) + int'(lookup_fresh))

  `ASU_COVER(CreditsEmpty_C, credits_q == '0)

endmodule
