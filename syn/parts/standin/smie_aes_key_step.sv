// Stand-in for the AES key step in the layout runs that leave out the rounds. The key passes
// through unchanged, so the key registers of every stage stay in the netlist.
module smie_aes_key_step
  import smie_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned ROUND = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic [KEY_W-1:0] key_in,
    output logic [KEY_W-1:0] key_out
);

  assign key_out = key_in;

endmodule
