// Behavioural ASAP7 flops for the Verilator gate-level run

// The platform's flop cells are UDP tables, which Verilator 5.052 parses but does
// not reliably evaluate as flops: an asynchronous-reset flop whose D comes through
// logic holds its value. We model only the flops the netlist uses and take every
// other cell from the platform.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// SETN wins when both are low, as in the platform's table. The netlist ties one of the
// two high on every flop, so the release of one while the other is low is not modelled.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
