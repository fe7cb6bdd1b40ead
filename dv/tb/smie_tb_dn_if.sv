`timescale 1ns / 1ps

// driven and sampled by the testbench classes through virtual interfaces
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface smie_tb_dn_if (
    input logic clk
);
  logic [  7:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic [ 63:0] wuser;
  logic         wvalid;
  logic         wready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  7:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic [ 63:0] ruser;
  logic         rvalid;
  logic         rready;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
