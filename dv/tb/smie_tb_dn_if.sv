`timescale 1ns / 1ps

// driven and sampled by the testbench classes through virtual interfaces
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface smie_tb_dn_if (
    input logic clk
);
  `include "smie_tb_axi_signals.svh"
  logic [63:0] wuser;
  logic [63:0] ruser;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
