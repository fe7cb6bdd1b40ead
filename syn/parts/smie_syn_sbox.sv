// Layout harness of one S-box bank between two registers, as a round uses it (16 bytes) or the
// key step (4 bytes).
module smie_syn_sbox #(
    parameter int unsigned BYTES = 16
) (
    input logic clk,

    input logic [8*BYTES-1:0] src_sbox_in,

    output logic [8*BYTES-1:0] sbox_dst_out_q
);

  logic [8*BYTES-1:0] sbox_in_q;
  logic [8*BYTES-1:0] sbox_out;

  always_ff @(posedge clk) begin
    sbox_in_q <= src_sbox_in;
  end

  smie_sbox #(
      .BYTES(BYTES)
  ) u_sbox (
      .sbox_in (sbox_in_q),
      .sbox_out(sbox_out)
  );

  always_ff @(posedge clk) begin
    sbox_dst_out_q <= sbox_out;
  end

endmodule
