`timescale 1ns / 1ps

// driven and sampled by the testbench classes through virtual interfaces
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface smie_tb_up_if (
    input logic clk
);
  `include "smie_tb_axi_signals.svh"
  logic [5:0] awuser;
  logic [5:0] aruser;
  logic       ruser;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
