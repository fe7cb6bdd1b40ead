// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_keystore_chk
  import smie_pkg::*;
#(
    parameter int unsigned KEYUSE_W   = 10,
    parameter int unsigned NUM_COPIES = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          keystore_top_ready,
    input logic                                          regs_keystore_cmd_valid,
    // only the page of a command is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_ks_cmd_t                                  regs_keystore_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          keystore_regs_cmd_ready,
    input logic                                          keystore_regs_done_valid,
    input logic          [   DOMAIN_W-1:0]               keystore_regs_done_page,
    input logic          [  NUM_SLOTS-1:0]               keystore_slot_bound,
    input logic          [  NUM_SLOTS-1:0]               keystore_slot_usable,
    input logic          [  NUM_SLOTS-1:0]               keystore_slot_hold,
    input logic          [  NUM_SLOTS-1:0]               keystore_slot_closing,
    input logic                                          keystore_tweak_block,
    input logic                                          keystore_mac_block,
    input logic          [  NUM_SLOTS-1:0][KEYUSE_W-1:0] keyuse_count,
    input logic                                          arb_keystore_pick_valid,
    input logic          [     SLOT_W-1:0]               arb_keystore_pick_slot,
    input logic                                          arb_keystore_pick_refuse,
    input logic                                          mac_keystore_out_valid,
    // only the context and the check results decide a last key use
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t                                 mac_keystore_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  NUM_PORTS-1:0]               ingress_keystore_rdone_valid,
    input logic          [  NUM_PORTS-1:0][  SLOT_W-1:0] ingress_keystore_rdone_slot,
    input logic          [NUM_DOMAINS-1:0][         2:0] page_state_q,
    input smie_ks_op_e   [NUM_DOMAINS-1:0]               page_op_q,
    input logic          [NUM_DOMAINS-1:0][  SLOT_W-1:0] page_slot_q,
    input logic                                          drain_push,
    input logic                                          write_queue_ready,
    input logic                                          write_start,
    input logic          [   DOMAIN_W-1:0]               write_queue_page,
    input logic                                          write_fire,
    input logic                                          write_block_q,
    input logic                                          write_zeroize_q,
    input logic                                          write_keyload_q,
    input logic          [   DOMAIN_W-1:0]               write_page_q,
    input logic          [     SLOT_W-1:0]               write_slot_q,
    input logic          [ NUM_COPIES-1:0]               copy_present,
    input logic          [ NUM_COPIES-1:0]               reader_rd_en,
    input logic          [ NUM_COPIES-1:0]               reader_rd_en_q,
    input logic                                          live_free,
    input logic          [   DOMAIN_W-1:0]               live_page_q,
    input logic          [     SLOT_W-1:0]               live_slot_q
);

  // page_state_q values of smie_keystore
  localparam logic [2:0] PAGE_IDLE = 3'd0;
  localparam logic [2:0] PAGE_DRAIN = 3'd2;
  localparam logic [2:0] PAGE_QUEUED = 3'd3;
  localparam logic [2:0] PAGE_LIVE = 3'd4;
  localparam logic [2:0] PAGE_DONE = 3'd5;

  // pages with a load or release past its check
  logic [NUM_DOMAINS-1:0] page_loading;
  logic [NUM_DOMAINS-1:0] page_releasing;

  for (genvar p = 0; p < NUM_DOMAINS; p++) begin : g_page_kind
    assign page_loading[p] = (page_op_q[p] == KS_CMD_KEYLOAD)
        && ((page_state_q[p] == PAGE_DRAIN) || (page_state_q[p] == PAGE_QUEUED));
    assign page_releasing[p] = (page_op_q[p] == KS_CMD_RELEASE)
        && ((page_state_q[p] == PAGE_DRAIN) || (page_state_q[p] == PAGE_QUEUED)
            || (page_state_q[p] == PAGE_LIVE));
  end

  // key use counters move by at most one up per cycle, so a wrap below zero shows as a jump
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] keyuse_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keyuse_prev_q <= '0;
    end else begin
      keyuse_prev_q <= keyuse_count;
    end
  end

  // Key uses of every slot from the port events, in force two cycles later. A use begins at a
  // normal pick and ends at the upstream R handshake of a read or at the last MAC output of
  // any other kind.
  logic                               mac_last_use;
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] uses_q;
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] uses_prev_q;
  logic [NUM_SLOTS-1:0][         2:0] use_ends;
  logic [NUM_SLOTS-1:0]               use_ends_bad;

  always_comb begin
    case (mac_keystore_out.ctx.kind)
      OP_WRITE, OP_INIT, OP_WBACK, OP_SCRUB, OP_RAW: mac_last_use = 1'b1;
      OP_PWRITE: begin
        mac_last_use = mac_keystore_out.merged || !mac_keystore_out.tag_equal
            || !mac_keystore_out.gen_ok || mac_keystore_out.dn_err;
      end
      default: mac_last_use = 1'b0;
    endcase
    for (int s = 0; s < NUM_SLOTS; s++) begin
      use_ends[s] = 3'(mac_keystore_out_valid && mac_last_use
          && (mac_keystore_out.ctx.slot == SLOT_W'(s)));
      for (int p = 0; p < NUM_PORTS; p++) begin
        use_ends[s] += 3'(ingress_keystore_rdone_valid[p]
            && (ingress_keystore_rdone_slot[p] == SLOT_W'(s)));
      end
      use_ends_bad[s] = KEYUSE_W'(use_ends[s]) > uses_q[s] + KEYUSE_W'(arb_keystore_pick_valid
          && !arb_keystore_pick_refuse && (arb_keystore_pick_slot == SLOT_W'(s)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uses_q      <= '0;
      uses_prev_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        uses_q[s] <= uses_q[s] - KEYUSE_W'(use_ends[s]) + KEYUSE_W'(arb_keystore_pick_valid
            && !arb_keystore_pick_refuse && (arb_keystore_pick_slot == SLOT_W'(s)));
      end
      uses_prev_q <= uses_q;
    end
  end

  a_keyuse_ends_begun :
  assert property (@(posedge clk) disable iff (!rst_n) use_ends_bad == '0);

  a_keyuse_exact :
  assert property (@(posedge clk) disable iff (!rst_n) keyuse_count == uses_prev_q);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic slot_loading;
    logic slot_releasing;

    always_comb begin
      slot_loading   = 1'b0;
      slot_releasing = 1'b0;
      for (int p = 0; p < NUM_DOMAINS; p++) begin
        slot_loading |= page_loading[p] && (page_slot_q[p] == SLOT_W'(s));
        slot_releasing |= page_releasing[p] && (page_slot_q[p] == SLOT_W'(s));
      end
    end

    a_keyuse_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (KEYUSE_W + 1)'(keyuse_count[s]) <= (KEYUSE_W + 1)'(keyuse_prev_q[s]) + 1'b1);

    a_usable_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      keystore_slot_usable[s] |-> keystore_slot_bound[s] && !keystore_slot_closing[s]);

    a_hold_only_on_keyload :
    assert property (@(posedge clk) disable iff (!rst_n) keystore_slot_hold[s] == slot_loading);

    a_closing_only_on_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      keystore_slot_closing[s] == slot_releasing);

    a_one_command_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n) !(slot_loading && slot_releasing));
  end

  // pages in progress name different slots
  for (genvar p = 0; p < NUM_DOMAINS; p++) begin : g_page
    for (genvar q = p + 1; q < NUM_DOMAINS; q++) begin : g_other
      a_slots_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (page_loading[p] || page_releasing[p]) && (page_loading[q] || page_releasing[q])
        |-> page_slot_q[p] != page_slot_q[q]);
    end
  end

  // drain order and key ram writes
  a_write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_push |-> write_queue_ready);

  a_write_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_start |-> page_state_q[write_queue_page] == PAGE_QUEUED);

  a_write_page_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && !write_zeroize_q
    |-> (page_state_q[write_page_q] == PAGE_QUEUED) && (page_slot_q[write_page_q] == write_slot_q)
        && (write_keyload_q == (page_op_q[write_page_q] == KS_CMD_KEYLOAD)));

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
    write_fire && !write_zeroize_q && write_keyload_q |-> keystore_slot_hold[write_slot_q]);

  a_release_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && !write_zeroize_q && !write_keyload_q |-> keystore_slot_closing[write_slot_q]);

  a_free_after_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_free |-> (page_state_q[live_page_q] == PAGE_LIVE)
        && (page_slot_q[live_page_q] == live_slot_q) && (keyuse_count[live_slot_q] == '0));

  // command handshake
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_keystore_cmd_valid && !keystore_regs_cmd_ready
    |=> regs_keystore_cmd_valid && $stable(
      regs_keystore_cmd
  ));

  a_cmd_page_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_keystore_cmd_valid && keystore_regs_cmd_ready
    |-> page_state_q[regs_keystore_cmd.page] == PAGE_IDLE);

  logic [NUM_DOMAINS-1:0] page_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_done_q <= '0;
    end else begin
      for (int p = 0; p < NUM_DOMAINS; p++) begin
        page_done_q[p] <= (page_state_q[p] == PAGE_DONE);
      end
    end
  end

  a_done_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    keystore_regs_done_valid |-> page_done_q[keystore_regs_done_page]);

  a_ready_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    keystore_regs_cmd_ready |-> keystore_top_ready);

  // zeroization
  a_ready_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) keystore_top_ready |=> keystore_top_ready);

  a_blocked_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !keystore_top_ready |-> keystore_tweak_block && keystore_mac_block);

  // drains that wait for operations of their slot
  logic drain_keyload_busy;
  logic drain_release_busy;

  always_comb begin
    drain_keyload_busy = 1'b0;
    drain_release_busy = 1'b0;
    for (int p = 0; p < NUM_DOMAINS; p++) begin
      if ((page_state_q[p] == PAGE_DRAIN) && (keyuse_count[page_slot_q[p]] != '0)) begin
        drain_keyload_busy |= page_op_q[p] == KS_CMD_KEYLOAD;
        drain_release_busy |= page_op_q[p] == KS_CMD_RELEASE;
      end
    end
  end

  cov_keyload_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) drain_keyload_busy);
  cov_release_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) drain_release_busy);

endmodule
/* verilator lint_on SYNCASYNCNET */
