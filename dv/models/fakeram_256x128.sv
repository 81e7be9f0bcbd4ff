// Simulation model of the ASAP7 fakeram_256x128 macro

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] memory[256];

  // With +fakeram_random the macro starts with random contents, as a real one
  // does at power-up, so nothing can rely on a cleared array
  initial begin
    if ($test$plusargs("fakeram_random")) begin
      for (int i = 0; i < 256; i++) begin
        memory[i] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // Read data is held while ce_in is low. The macro promises nothing for
  // read data in a write cycle, so we drive X there and a design that reads
  // through a write fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out          <= 'x;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && ($isunknown(we_in) || $isunknown(addr_in))) begin
      $error("%m: access with unknown write enable or address");
    end
  end

endmodule
