module smie_mac_chk
  import smie_pkg::*;
#(
    // generation check, enabled only where the key store drains before a reload
    parameter bit CHECK_GEN = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wpath_mac_merge_valid,
    input logic          [OP_W-1:0] wpath_mac_merge_op,
    input logic                     mac_wpath_merge_ready,
    input logic                     dnport_mac_rline_valid,
    input logic          [OP_W-1:0] dnport_mac_rline_op,
    input logic                     mac_dnport_rline_ready,
    input logic                     wpath_mac_wtag_valid,
    input logic          [OP_W-1:0] wpath_mac_wtag_op,
    input logic                     mac_wpath_wtag_ready,
    input logic                     keystore_mac_block,
    input logic                     mac_keystore_rd_en,
    input logic                     mac_tweak_rd_en,
    input logic                     mac_out_valid,
    input logic          [OP_W-1:0] mac_out_op,
    input smie_op_kind_e            mac_out_kind,
    input logic                     mac_out_gen_ok
);

  localparam int unsigned LATENCY = 1 + 2 * AES_ROUNDS;

  logic            take_merge;
  logic            take_rline;
  logic            take_wtag;
  logic            take_any;
  logic [OP_W-1:0] take_op;

  assign take_merge = wpath_mac_merge_valid & mac_wpath_merge_ready;
  assign take_rline = dnport_mac_rline_valid & mac_dnport_rline_ready;
  assign take_wtag  = wpath_mac_wtag_valid & mac_wpath_wtag_ready;
  assign take_any   = take_merge | take_rline | take_wtag;

  always_comb begin
    if (take_merge) begin
      take_op = wpath_mac_merge_op;
    end else if (take_rline) begin
      take_op = dnport_mac_rline_op;
    end else begin
      take_op = wpath_mac_wtag_op;
    end
  end

  // the reset is used only as an asynchronous flop reset, so properties wait on this flop
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // accept history
  logic [LATENCY-1:0]           take_history_q;
  logic [LATENCY-1:0][OP_W-1:0] op_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q <= '0;
      op_history_q   <= '0;
    end else begin
      take_history_q <= {take_history_q[LATENCY-2:0], take_any};
      op_history_q   <= {op_history_q[LATENCY-2:0], take_op};
    end
  end

  // input handshakes
  mac_one_line_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) $onehot0(
      {take_merge, take_rline, take_wtag}
  ));

  mac_block_no_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      keystore_mac_block |-> !(mac_wpath_merge_ready | mac_dnport_rline_ready | mac_wpath_wtag_ready));

  mac_rline_priority_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mac_dnport_rline_ready |-> !wpath_mac_merge_valid);

  mac_wtag_priority_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mac_wpath_wtag_ready |-> !wpath_mac_merge_valid);

  // a returned line and a write tag offered together, exactly one taken
  mac_turn_one_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      (wpath_mac_wtag_valid && dnport_mac_rline_valid && !wpath_mac_merge_valid &&
       !keystore_mac_block) |-> (mac_wpath_wtag_ready != mac_dnport_rline_ready));

  // cycles a write tag waits with the input free of merges and key writes
  logic [5:0] wtag_free_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_free_wait_q <= '0;
    end else if (!wpath_mac_wtag_valid || take_wtag) begin
      wtag_free_wait_q <= '0;
    end else if (!wpath_mac_merge_valid && !keystore_mac_block) begin
      wtag_free_wait_q <= wtag_free_wait_q + 1'b1;
    end
  end

  // a write tag loses at most one free cycle to a returned line
  mac_wtag_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      wtag_free_wait_q <= 6'd1);

  mac_read_on_take_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      (mac_keystore_rd_en == take_any) && (mac_tweak_rd_en == take_any));

  // every line leaves once, after the fixed latency
  mac_out_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mac_out_valid == take_history_q[LATENCY-1]);

  mac_out_op_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mac_out_valid |-> mac_out_op == op_history_q[LATENCY-1]);

  // a read released after a key reload would be checked under the wrong key
  if (CHECK_GEN) begin : g_gen
    mac_read_gen_ok_a :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        mac_out_valid && mac_out_kind == OP_READ |-> mac_out_gen_ok);
  end

endmodule
