// Flop models for the Verilator build, for the two flops that synthesis maps to. The UDP tables
// of the sequential library turn into several times the code of a plain flop there, which a
// netlist of the whole engine cannot afford, so that build reads these and the flow's own dff.v
// instead. Icarus still reads the library, because its X behaviour is what the reset check needs.

/* verilator lint_off DECLFILENAME */

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// SETN wins over RESETN, as in the library table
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

/* verilator lint_on DECLFILENAME */
