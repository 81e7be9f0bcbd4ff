// Formal model of the ASAP7 fakeram_256x128 macro, one word per object

module fakeram_256x128
  import asu_pkg::*;
(
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  // Only the words the engine can address are kept, which keeps the state
  // small. The contents start free, as a real macro does at power-up.
  logic [127:0] memory[NumObjects];

  // Read data in a write cycle is free, so a design that reads through a
  // write fails the proof
  (* anyseq *) logic [127:0] write_cycle_data;

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in[ObjIdxWidth-1:0]] <= wd_in;
        rd_out                           <= write_cycle_data;
      end else begin
        rd_out <= memory[addr_in[ObjIdxWidth-1:0]];
      end
    end
  end

  always_comb begin
    if (ce_in) begin
      assert (addr_in < 8'(NumObjects));
    end
  end

endmodule
