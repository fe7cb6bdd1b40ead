module smie_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n
);

  logic [STAGES-2:0] chain_q;
  logic              release_q;

  // assert at once, release after STAGES clock edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else begin
      chain_q <= (STAGES - 1)'({chain_q, 1'b1});
    end
  end

  // kept apart from the chain so that only this flop drives reset pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= chain_q[STAGES-2];
    end
  end

  assign rst_sync_n = release_q;

endmodule
