// Single-port RAM on the ASAP7 fakeram_256x128 macro

`include "asu_assert.svh"

module asu_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 128;
  localparam int unsigned MacroAddrWidth = 8;

  if (Depth > MacroDepth || Width > MacroWidth) begin : g_size_check
    $error("asu_ram_sp: %0d words of %0d bits do not fit fakeram_256x128", Depth, Width);
  end

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [    MacroWidth-1:0] macro_wdata;
  logic [    MacroWidth-1:0] macro_rdata;

  // Unused top address bits and data bits are tied low
  assign macro_addr  = MacroAddrWidth'(addr_i);
  assign macro_wdata = MacroWidth'(wdata_i);
  assign rdata_o     = macro_rdata[Width-1:0];

  if (Width < MacroWidth) begin : g_rdata_unused
    logic unused_rdata;
    assign unused_rdata = ^macro_rdata[MacroWidth-1:Width];
  end

  fakeram_256x128 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(macro_addr),
      .wd_in  (macro_wdata),
      .rd_out (macro_rdata)
  );

  // Assertions
  `ASU_ASSERT_KNOWN(RequestKnown_A, req_i)
  `ASU_ASSERT_KNOWN(AccessKnown_A, req_i ? {we_i, addr_i} : '0)

  // Non-power-of-two depths only
  if (Depth < (1 << AddrWidth)) begin : g_addr_check
    `ASU_ASSERT_NEVER(AddrRange_A, req_i && (addr_i >= AddrWidth'(Depth)))
  end

endmodule
