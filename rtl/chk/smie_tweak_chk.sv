module smie_tweak_chk
  import smie_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   optable_tweak_grant_valid,
    input smie_ctx_t              optable_tweak_grant,
    input logic                   tweak_keystore_rd_en,
    input logic      [SLOT_W-1:0] tweak_keystore_rd_slot,
    input logic                   tweak_dnport_ar_valid,
    input smie_ctx_t              tweak_dnport_ar,
    input logic                   tweak_wpath_wtag_valid,
    input smie_ctx_t              tweak_wpath_wtag
);

  localparam int unsigned LATENCY = 1 + AES_ROUNDS;

  // the reset is used only as an asynchronous flop reset, so properties wait on this flop
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // grant history
  logic      [LATENCY-1:0] grant_history_q;
  smie_ctx_t [LATENCY-1:0] ctx_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_history_q <= '0;
      ctx_history_q   <= '0;
    end else begin
      grant_history_q <= {grant_history_q[LATENCY-2:0], optable_tweak_grant_valid};
      ctx_history_q   <= {ctx_history_q[LATENCY-2:0], optable_tweak_grant};
    end
  end

  // key read in the grant cycle
  tweak_key_read_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      tweak_keystore_rd_en == optable_tweak_grant_valid);

  tweak_key_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      tweak_keystore_rd_en |-> tweak_keystore_rd_slot == optable_tweak_grant.slot);

  // every grant leaves once, on the output of its type
  tweak_one_output_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      !(tweak_dnport_ar_valid && tweak_wpath_wtag_valid));

  tweak_out_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      (tweak_dnport_ar_valid | tweak_wpath_wtag_valid) == grant_history_q[LATENCY-1]);

  tweak_ar_ctx_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      tweak_dnport_ar_valid |-> tweak_dnport_ar == ctx_history_q[LATENCY-1]
      && op_is_read_type(
      tweak_dnport_ar.kind
  ));

  tweak_wtag_ctx_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      tweak_wpath_wtag_valid |-> tweak_wpath_wtag == ctx_history_q[LATENCY-1]
      && !op_is_read_type(
      tweak_wpath_wtag.kind
  ));

endmodule
