`timescale 1ns / 1ps

// class members are set and read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// the classes of the package are split over include files named after their role
/* verilator lint_off DECLFILENAME */
package smie_tb_pkg;
  import smie_regs_pkg::*;

  typedef class smie_env;
  typedef class smie_tests;

  // earliest grant of a request after each event it waits for
  localparam int ARRIVAL_TO_GRANT = 10;
  localparam int ROOM_TO_GRANT = 4;
  localparam int ID_GRANT_TO_GRANT = 8;
  localparam int LINE_R_TO_GRANT = 11;
  localparam int LINE_B_TO_GRANT = 12;

  `include "smie_tb_aes.svh"
  `include "smie_tb_model.svh"
  `include "smie_tb_model_search.svh"
  `include "smie_tb_ddr.svh"
  `include "smie_tb_axi_master.svh"
  `include "smie_tb_apb.svh"
  `include "smie_tb_scoreboard.svh"
  `include "smie_tb_env.svh"
  `include "smie_tb_meter.svh"
  `include "smie_tb_tests.svh"
  `include "smie_tb_tests_order.svh"
  `include "smie_tb_tests_perf.svh"
  `include "smie_tb_tests_search.svh"
  `include "smie_tb_tests_maint.svh"
  `include "smie_tb_tests_soak.svh"
  `include "smie_tb_tests_isolation.svh"
  `include "smie_tb_tests_model.svh"
  `include "smie_tb_tests_rules.svh"
  `include "smie_tb_tests_regs.svh"
  `include "smie_tb_tests_corner.svh"
  `include "smie_tb_tests_protocol.svh"
  `include "smie_tb_tests_share.svh"
  `include "smie_tb_tests_rate.svh"
  `include "smie_tb_tests_arbiter.svh"
  `include "smie_tb_tests_cap.svh"
  `include "smie_tb_tests_wchan.svh"
  `include "smie_tb_tests_arrival.svh"
  `include "smie_tb_tests_release.svh"
  `include "smie_tb_test_list.svh"
endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
