// Simulation models of the ASAP7 memory macros, named and pinned as their Liberty and LEF views.
// The platform ships the one-port RAM as an empty black box, and its register file models have
// the pins of a one-port RAM and merge a write into the old word with OR, so neither can stand in
// for the macros that synthesis places.

/* verilator lint_off DECLFILENAME */

module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input      [  5:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // the output is defined only after a read, so a write or an idle cycle leaves it unknown
  always @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= {256{1'bx}};
  end

endmodule

module smie_gate_regfile #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter WIDTH  = 64
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // A read of the word written on the same edge returns the old word, as the wrapper's
  // behavioural model does. A cycle without a read leaves the output unknown.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  smie_gate_regfile #(
      .DEPTH (128),
      .ADDR_W(7),
      .WIDTH (64)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  smie_gate_regfile #(
      .DEPTH (64),
      .ADDR_W(6),
      .WIDTH (64)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

/* verilator lint_on DECLFILENAME */
