// Overflow filter of the monitor unit, one bit per line hash

`include "asu_assert.svh"

module asu_mon_filter
  import asu_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup and clear, one per notice port
    input  logic        [NumPorts-1:0] lookup_valid_i,
    input  filter_idx_t [NumPorts-1:0] lookup_index_i,
    output logic        [NumPorts-1:0] lookup_hit_o,

    // Set by an overflow allocation
    input logic        set_valid_i,
    input filter_idx_t set_index_i,

    output logic [FilterBits-1:0] bits_o
);

  // The index is decoded in two halves so that each bit costs one AND gate
  localparam int unsigned LowWidth = FilterIdxWidth / 2;
  localparam int unsigned HighWidth = FilterIdxWidth - LowWidth;
  localparam int unsigned LowRows = 2 ** LowWidth;
  localparam int unsigned HighRows = 2 ** HighWidth;

  typedef logic [FilterBits-1:0] mask_t;

  function automatic mask_t decode(logic valid, filter_idx_t index);
    logic [LowRows-1:0] low;
    logic [HighRows-1:0] high;
    mask_t mask;
    low  = LowRows'(1) << index[LowWidth-1:0];
    high = valid ? (HighRows'(1) << index[FilterIdxWidth-1:LowWidth]) : '0;
    for (int unsigned row = 0; row < HighRows; row++) begin
      mask[row*LowRows+:LowRows] = high[row] ? low : '0;
    end
    return mask;
  endfunction

  mask_t bits_q;
  mask_t set_mask;
  mask_t clear_mask;

  // Set and clear masks
  always_comb begin
    clear_mask = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      clear_mask = clear_mask | decode(lookup_valid_i[port], lookup_index_i[port]);
    end
    set_mask = decode(set_valid_i, set_index_i);
  end

  // An allocation in the cycle of a clear of its own bit must leave the bit
  // set, because the lookup that clears it has not seen the new slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else begin
      bits_q <= (bits_q & ~clear_mask) | set_mask;
    end
  end

  // Lookup
  for (genvar port = 0; port < NumPorts; port++) begin : g_lookup
    assign lookup_hit_o[port] = lookup_valid_i[port] & bits_q[lookup_index_i[port]];
  end

  assign bits_o = bits_q;

  // Assertions
  `ASU_ASSERT_KNOWN(LookupValidKnown_A, lookup_valid_i)
  `ASU_ASSERT_KNOWN(SetValidKnown_A, set_valid_i)
  `ASU_ASSERT(SetWins_A, set_valid_i |=> bits_q[$past(set_index_i)])

  // A bit rises only on its set and falls only on its lookup
  `ASU_ASSERT(RiseOnSet_A, (bits_q & ~$past(bits_q) & ~$past(set_mask)) == '0)
  `ASU_ASSERT(FallOnLookup_A, (~bits_q & $past(bits_q) & ~$past(clear_mask)) == '0)

endmodule
