// the checker samples rst_n synchronously in disable iff
/* verilator lint_off SYNCASYNCNET */
module smie_arb_chk
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           arb_optable_pick_valid,
    input logic          [    SRC_W-1:0]                                  arb_optable_pick_src,
    input logic          [   SLOT_W-1:0]                                  arb_optable_pick_slot,
    input logic                                                           arb_optable_pick_channel,
    input logic                                                           arb_optable_pick_refuse,
    input smie_op_kind_e                                                  arb_optable_pick_kind,
    input logic          [ NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_ready,
    input logic          [NUM_SLOTS-1:0]                                  keystore_arb_slot_usable,
    input logic          [NUM_SLOTS-1:0]                                  keystore_arb_slot_hold,
    input logic          [NUM_SLOTS-1:0][    CAP_W-1:0]                   keystore_arb_slot_max_rd,
    input logic          [NUM_SLOTS-1:0][    CAP_W-1:0]                   keystore_arb_slot_max_wr,
    input logic                                                           keystore_arb_tweak_block,
    input logic          [NUM_SLOTS-1:0][    CAP_W-1:0]                   cap_rd_count_q,
    input logic          [NUM_SLOTS-1:0][    CAP_W-1:0]                   cap_wr_count_q,
    input logic          [          7:0]                                  credit_wq_q,
    input logic          [          7:0]                                  credit_ar_q,
    input logic          [          7:0]                                  credit_wtag_q,
    input logic signed   [          2:0]                                  meter_q,
    input logic          [NUM_PORTS-1:0]                                  ingress_arb_rdone_valid,
    input logic          [NUM_PORTS-1:0][   SLOT_W-1:0]                   ingress_arb_rdone_slot,
    input logic          [NUM_PORTS-1:0]                                  ingress_arb_bdone_valid,
    input logic          [NUM_PORTS-1:0][   SLOT_W-1:0]                   ingress_arb_bdone_slot
);

  logic pick_normal;
  logic pick_capped;
  logic [NUM_SLOTS-1:0] usable_prev_q;
  logic [NUM_SLOTS-1:0] hold_prev_q;
  logic tweak_block_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_prev_q      <= '0;
      hold_prev_q        <= '0;
      tweak_block_prev_q <= 1'b0;
    end else begin
      usable_prev_q      <= keystore_arb_slot_usable;
      hold_prev_q        <= keystore_arb_slot_hold;
      tweak_block_prev_q <= keystore_arb_tweak_block;
    end
  end

  assign pick_normal = arb_optable_pick_valid && !arb_optable_pick_refuse;
  assign pick_capped = pick_normal && (arb_optable_pick_src != SRC_W'(SRC_MAINT)) &&
      (arb_optable_pick_kind inside {OP_READ, OP_WRITE, OP_PWRITE});

  // credits stay within the fifo depths
  a_credit_wq :
  assert property (@(posedge clk) disable iff (!rst_n) credit_wq_q <= 8'(WQ_DEPTH));

  a_credit_ar :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ar_q <= 8'd16);

  a_credit_wtag :
  assert property (@(posedge clk) disable iff (!rst_n) credit_wtag_q <= 8'd16);

  // caps hold at every counted pick
  a_cap_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_capped && arb_optable_pick_kind == OP_READ |->
        cap_rd_count_q[arb_optable_pick_slot] < keystore_arb_slot_max_rd[arb_optable_pick_slot]);

  a_cap_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_capped && arb_optable_pick_kind != OP_READ |->
        cap_wr_count_q[arb_optable_pick_slot] < keystore_arb_slot_max_wr[arb_optable_pick_slot]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_done
    a_rdone_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_arb_rdone_valid[p] |-> cap_rd_count_q[ingress_arb_rdone_slot[p]] != '0);

    a_bdone_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_arb_bdone_valid[p] |-> cap_wr_count_q[ingress_arb_bdone_slot[p]] != '0);
  end

  // meter never overdrawn by more than one partial write
  a_meter :
  assert property (@(posedge clk) disable iff (!rst_n) meter_q >= -3'sd1);

  // a normal pick saw its slot usable, unheld and the tweak pipeline open
  a_pick_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_normal |-> usable_prev_q[arb_optable_pick_slot] && !hold_prev_q[arb_optable_pick_slot] &&
        !tweak_block_prev_q);

  // reads and writes are picked from their own queues
  a_pick_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_optable_pick_valid |-> arb_optable_pick_channel == op_needs_wq(
      arb_optable_pick_kind
  ));
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_optable_pick_valid |->
        optable_arb_head_ready[arb_optable_pick_src][arb_optable_pick_slot][arb_optable_pick_channel]);

endmodule
/* verilator lint_on SYNCASYNCNET */
