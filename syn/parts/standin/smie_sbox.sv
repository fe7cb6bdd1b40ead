// Stand-in for the S-box in the layout runs that leave out the S-boxes, which the S-box parts lay
// out. Every byte passes through unchanged, so the rounds keep their shift rows, mix columns and
// key additions, and every register they feed stays in the netlist.
module smie_sbox #(
    parameter int unsigned BYTES = 16
) (
    input  logic [8*BYTES-1:0] sbox_in,
    output logic [8*BYTES-1:0] sbox_out
);

  assign sbox_out = sbox_in;

endmodule
