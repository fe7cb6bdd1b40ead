// Stand-in for an AES round in the layout runs of the MAC and tweak remainders and the
// run-ahead part of the search. It adds the round key only, so the stage registers, the key
// pipeline and the logic around the rounds stay in the netlist while the rounds, laid out in the
// AES stage parts, drop out.
module smie_aes_round
  import smie_pkg::*;
#(
    // the last round differs only in the part left out here
    /* verilator lint_off UNUSEDPARAM */
    parameter bit LAST = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic [BLOCK_W-1:0] round_state_in,
    input  logic [  KEY_W-1:0] round_key,
    output logic [BLOCK_W-1:0] round_state_out
);

  assign round_state_out = round_state_in ^ round_key;

endmodule
