// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_keystore_chk
  import smie_pkg::*;
#(
    parameter int unsigned KEYUSE_W   = 10,
    parameter int unsigned NUM_COPIES = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        keystore_top_ready,
    input logic                                        regs_keystore_cmd_valid,
    input smie_ks_cmd_t                                regs_keystore_cmd,
    input logic                                        keystore_regs_cmd_ready,
    input logic                                        keystore_regs_done_valid,
    input logic         [ NUM_SLOTS-1:0]               keystore_slot_bound,
    input logic         [ NUM_SLOTS-1:0]               keystore_slot_usable,
    input logic         [ NUM_SLOTS-1:0]               keystore_slot_hold,
    input logic         [ NUM_SLOTS-1:0]               keystore_slot_closing,
    input logic                                        keystore_tweak_block,
    input logic                                        keystore_mac_block,
    input logic         [ NUM_SLOTS-1:0][KEYUSE_W-1:0] keyuse_count,
    input logic         [           2:0]               state_q,
    // only the opcode and slot of the running command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_ks_cmd_t                                cmd_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        write_fire,
    input logic                                        write_block_q,
    input logic                                        write_zeroize_q,
    input logic         [    SLOT_W-1:0]               write_slot_q,
    input logic         [NUM_COPIES-1:0]               copy_present,
    input logic         [NUM_COPIES-1:0]               reader_rd_en,
    input logic         [NUM_COPIES-1:0]               reader_rd_en_q
);

  // state_q values of smie_keystore
  localparam logic [2:0] ST_IDLE = 3'd1;
  localparam logic [2:0] ST_DRAIN = 3'd3;
  localparam logic [2:0] ST_WRITE = 3'd4;

  logic keyload_waiting;

  assign keyload_waiting = ((state_q == ST_DRAIN) || (state_q == ST_WRITE))
      && (cmd_q.op == KS_CMD_KEYLOAD);

  // key use counters move by at most one up per cycle, so a wrap below zero shows as a jump
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] keyuse_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keyuse_prev_q <= '0;
    end else begin
      keyuse_prev_q <= keyuse_count;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_keyuse_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (KEYUSE_W + 1)'(keyuse_count[s]) <= (KEYUSE_W + 1)'(keyuse_prev_q[s]) + 1'b1);

    a_usable_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      keystore_slot_usable[s] |-> keystore_slot_bound[s] && !keystore_slot_closing[s]);

    a_hold_only_on_keyload :
    assert property (@(posedge clk) disable iff (!rst_n)
      keystore_slot_hold[s] |-> keyload_waiting && (cmd_q.slot == SLOT_W'(s)));
  end

  // key ram writes
  a_write_no_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire |-> !(|(copy_present & (reader_rd_en | reader_rd_en_q))));

  a_write_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire |-> write_block_q && keystore_tweak_block && keystore_mac_block);

  a_write_no_key_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && !write_zeroize_q |-> (keyuse_count[write_slot_q] == '0));

  a_keyload_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    keyload_waiting |-> keystore_slot_hold[cmd_q.slot]);

  // command handshake
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_keystore_cmd_valid && !keystore_regs_cmd_ready
    |=> regs_keystore_cmd_valid && $stable(
      regs_keystore_cmd
  ));

  a_done_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) keystore_regs_done_valid |-> $past(
      state_q
  ) != ST_IDLE);

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    keystore_regs_cmd_ready |-> keystore_top_ready);

  // zeroization
  a_ready_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) keystore_top_ready |=> keystore_top_ready);

  a_blocked_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !keystore_top_ready |-> keystore_tweak_block && keystore_mac_block);

endmodule
/* verilator lint_on SYNCASYNCNET */
