`timescale 1ns / 1ps

// driven and sampled by the testbench classes through virtual interfaces
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface smie_tb_ctl_if (
    input logic clk
);
  logic   rst_n;
  longint cycle;
  logic   force_accept;
  int     optable_live;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
