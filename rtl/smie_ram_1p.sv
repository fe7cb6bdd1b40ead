module smie_ram_1p #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wr_data,
  output logic [WIDTH-1:0]  rd_data
);

  // behavioural model, stands in for the one-port macro
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (en && wr_en) begin
      mem_q[addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !wr_en) begin
      rd_data <= mem_q[addr];
    end
  end

endmodule
