module smie_rverify_chk
  import smie_pkg::*;
#(
    parameter int unsigned RBUF_BANKS      = 2,
    parameter int unsigned RBUF_BANK_IDX_W = 1 + RD_TRK_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                mac_out_valid,
    // the checker looks at the verdict fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t                                       mac_out,
    input smie_ctx_t                                           optable_refuse,
    input smie_rsp_t     [ NUM_PORTS-1:0]                      rverify_ingress_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                optable_refuse_valid,
    input logic          [ NUM_PORTS-1:0][     NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    input logic          [ NUM_PORTS-1:0]                      ingress_rverify_room,
    input logic          [ NUM_PORTS-1:0]                      rverify_ingress_r_valid,
    input logic          [ NUM_PORTS-1:0][     NUM_RD_TRK-1:0] entry_ready_q,
    input logic          [ NUM_PORTS-1:0][     NUM_RD_TRK-1:0] entry_first_q,
    input logic          [ NUM_PORTS-1:0][     NUM_RD_TRK-1:0] rel_entry_refused,
    input logic          [ NUM_PORTS-1:0]                      rel_rbuf_ask,
    input logic          [ NUM_PORTS-1:0][       RD_TRK_W-1:0] rel_rbuf_trk,
    input logic          [ NUM_PORTS-1:0]                      rel_rbuf_grant,
    input logic          [ NUM_PORTS-1:0]                      rel_pick_valid,
    input logic          [ NUM_PORTS-1:0]                      rel_pick_read,
    input logic          [ NUM_PORTS-1:0]                      rel_pick_bypass,
    input logic          [ NUM_PORTS-1:0]                      rel_pick_refuse,
    input logic          [ NUM_PORTS-1:0][       RD_TRK_W-1:0] rel_pick_trk,
    input logic          [RBUF_BANKS-1:0]                      rbuf_rd_en,
    input logic          [RBUF_BANKS-1:0][RBUF_BANK_IDX_W-1:0] rbuf_rd_idx,
    input logic                                                rverify_faultq_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_fault_t                                         rverify_faultq_record
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Longest run of cycles in which an entry is eligible and not picked. A marked entry waits for at
  // most 31 grants of its port and one grant of the other port of its bank before each. The two
  // other bounds hold only while a verified tracker comes back to the verifier no sooner than 46
  // cycles after its pick, which the request path, the memory and the MAC ensure at the top level.
  localparam int unsigned FIRST_WAIT_MAX = 2 * NUM_RD_TRK - 1;
  localparam int unsigned HELD_WAIT_MAX = 187;
  localparam int unsigned REFUSAL_WAIT_MAX = 124;
  localparam int unsigned WAIT_W = 8;

  logic                  mac_out_read;
  logic                  mac_out_ok;
  logic [    PORT_W-1:0] mac_out_port;
  logic [RBUF_IDX_W-1:0] mac_out_idx;
  logic                  refuse_read;
  logic [RBUF_IDX_W-1:0] refuse_idx;

  assign mac_out_read = mac_out_valid && mac_out.ctx.kind == OP_READ;
  assign mac_out_ok   = mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;
  assign mac_out_port = mac_out.ctx.src[PORT_W-1:0];
  assign mac_out_idx  = {mac_out_port, mac_out.ctx.trk};
  assign refuse_read  = optable_refuse_valid && optable_refuse.kind == OP_READ;
  assign refuse_idx   = {optable_refuse.src[PORT_W-1:0], optable_refuse.trk};

  // trackers passed over by a turn that moves from last to pick, going up from last and round
  function automatic logic [NUM_RD_TRK-1:0] turn_skipped(logic [RD_TRK_W-1:0] last,
                                                         logic [RD_TRK_W-1:0] pick);
    logic [NUM_RD_TRK-1:0] skipped;
    for (int unsigned trk = 0; trk < NUM_RD_TRK; trk++) begin
      if (pick > last) begin
        skipped[trk] = trk > last && trk < pick;
      end else begin
        skipped[trk] = trk > last || trk < pick;
      end
    end
    return skipped;
  endfunction

  // verdict of the last line verified for each entry
  logic [RBUF_DEPTH-1:0] verified_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verified_q <= '0;
    end else begin
      if (mac_out_read) begin
        verified_q[mac_out_idx] <= mac_out_ok;
      end
      if (refuse_read) begin
        verified_q[refuse_idx] <= 1'b0;
      end
    end
  end

  // disable iff samples the asynchronous reset, which is harmless in assertions
  /* verilator lint_off SYNCASYNCNET */

  // one fresh line user per cycle
  a_one_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rel_pick_bypass));
  a_release_has_pick :
  assert property (@(posedge clk) disable iff (!rst_n) rverify_ingress_r_valid == $past(
      rel_pick_valid
  ));
  a_fresh_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_read && rel_pick_bypass == '0 |=> entry_ready_q[$past(
      mac_out_port
  )][$past(
      mac_out.ctx.trk
  )]);

  // one read per bank, the two ports in turn
  for (genvar bank = 0; bank < RBUF_BANKS; bank++) begin : g_bank
    logic [1:0] ask;
    logic [1:0] grant;
    logic       last_odd_q;

    assign ask   = {rel_rbuf_ask[2*bank+1], rel_rbuf_ask[2*bank]};
    assign grant = {rel_rbuf_grant[2*bank+1], rel_rbuf_grant[2*bank]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_odd_q <= 1'b1;
      end else if (ask != '0) begin
        last_odd_q <= grant[1];
      end
    end

    a_one_read_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
    a_grant_asked :
    assert property (@(posedge clk) disable iff (!rst_n) (grant & ~ask) == '0);
    a_grant_when_asked :
    assert property (@(posedge clk) disable iff (!rst_n) ask != '0 |-> grant != '0);
    a_grant_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) ask == 2'b11 |-> grant[1] != last_odd_q);
    a_read_enable :
    assert property (@(posedge clk) disable iff (!rst_n) rbuf_rd_en[bank] == (grant != '0));
    a_read_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant != '0 |-> rbuf_rd_idx[bank] == {grant[1], rel_rbuf_trk[2*bank+grant[1]]});

    cov_both_ask :
    cover property (@(posedge clk) disable iff (!rst_n) ask == 2'b11);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_RD_TRK-1:0] eligible;
    logic [NUM_RD_TRK-1:0] first_eligible;
    logic [NUM_RD_TRK-1:0] verified_eligible;
    logic [NUM_RD_TRK-1:0] refuse_eligible;
    logic                  fresh_eligible;
    logic [  RD_TRK_W-1:0] verified_last_q;
    logic [  RD_TRK_W-1:0] refuse_last_q;
    logic [RBUF_IDX_W-1:0] release_idx;

    assign eligible = entry_ready_q[port] & ingress_rverify_order_ok[port]
        & {NUM_RD_TRK{ingress_rverify_room[port]}};
    assign first_eligible = eligible & entry_first_q[port];
    assign verified_eligible = eligible & ~rel_entry_refused[port];
    assign refuse_eligible = eligible & rel_entry_refused[port];
    assign fresh_eligible = mac_out_read && mac_out_port == PORT_W'(port)
        && ingress_rverify_order_ok[port][mac_out.ctx.trk] && ingress_rverify_room[port];
    assign release_idx = {PORT_W'(port), rverify_ingress_r[port].trk};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verified_last_q <= '0;
        refuse_last_q   <= '0;
      end else begin
        if (rel_pick_read[port]) begin
          verified_last_q <= rel_pick_trk[port];
        end
        if (rel_pick_refuse[port]) begin
          refuse_last_q <= rel_pick_trk[port];
        end
      end
    end

    a_pick_kind_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {rel_pick_read[port], rel_pick_bypass[port], rel_pick_refuse[port]}
    ) && rel_pick_valid[port] ==
        (rel_pick_read[port] || rel_pick_bypass[port] || rel_pick_refuse[port]));
    a_pick_when_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_valid[port] == (fresh_eligible || refuse_eligible != '0 || rel_rbuf_grant[port]));
    a_idle_only_passed_over :
    assert property (@(posedge clk) disable iff (!rst_n)
      eligible != '0 && !rel_pick_valid[port] |-> rel_rbuf_ask[port] && !rel_rbuf_grant[port]);
    a_release_order_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_valid[port] |-> ingress_rverify_order_ok[port][rel_pick_trk[port]]
      && ingress_rverify_room[port]);
    a_refusal_never_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_first_q[port] & rel_entry_refused[port] & entry_ready_q[port]) == '0);

    // marked entries ask ahead of the fresh line, unmarked ones behind it
    a_ask_by_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_rbuf_ask[port] == (first_eligible != '0 || (verified_eligible != '0 && !fresh_eligible)));
    a_read_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_read[port] == rel_rbuf_grant[port]);
    a_read_verified :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_read[port] |-> verified_eligible[rel_pick_trk[port]]);
    a_fresh_unless_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_bypass[port] == (fresh_eligible && !rel_rbuf_grant[port]));
    a_bypass_fresh_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_bypass[port] |-> rel_pick_trk[port] == mac_out.ctx.trk);
    a_refusal_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_refuse[port] == (refuse_eligible != '0 && !fresh_eligible && !rel_rbuf_grant[port]));
    a_refusal_picked_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_refuse[port] |-> refuse_eligible[rel_pick_trk[port]]);

    // one turn for verified entries of both marks, one for refusals
    a_verified_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_read[port]
      |-> (verified_eligible & turn_skipped(
        verified_last_q, rel_pick_trk[port]
    )) == '0);
    a_refusal_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_refuse[port]
      |-> (refuse_eligible & turn_skipped(
        refuse_last_q, rel_pick_trk[port]
    )) == '0);

    cov_read_unmarked_past_marked :
    cover property (@(posedge clk) disable iff (!rst_n)
      rel_pick_read[port] && !entry_first_q[port][rel_pick_trk[port]] && first_eligible != '0);
    cov_marked_at_grant :
    cover property (@(posedge clk) disable iff (!rst_n) rel_pick_read[port] && fresh_eligible);

    // bounded wait of every eligible entry
    for (genvar trk = 0; trk < NUM_RD_TRK; trk++) begin : g_wait
      logic [WAIT_W-1:0] wait_q;
      logic              picked;
      logic [WAIT_W-1:0] wait_max;

      assign picked = (rel_pick_read[port] || rel_pick_refuse[port])
          && rel_pick_trk[port] == RD_TRK_W'(trk);

      always_comb begin
        if (rel_entry_refused[port][trk]) begin
          wait_max = WAIT_W'(REFUSAL_WAIT_MAX);
        end else if (entry_first_q[port][trk]) begin
          wait_max = WAIT_W'(FIRST_WAIT_MAX);
        end else begin
          wait_max = WAIT_W'(HELD_WAIT_MAX);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (eligible[trk] && !picked) begin
          if (wait_q != '1) begin
            wait_q <= wait_q + 1'b1;
          end
        end else begin
          wait_q <= '0;
        end
      end

      a_eligible_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) eligible[trk] |-> wait_q <= wait_max);
    end

    // never a clean answer without a matching tag under the current generation
    a_okay_only_verified :
    assert property (@(posedge clk) disable iff (!rst_n)
      rverify_ingress_r_valid[port] && rverify_ingress_r[port].resp == RESP_OKAY
      |-> verified_q[release_idx] && rverify_ingress_r[port].counted
      && !rverify_ingress_r[port].poison);
  end

  // an entry is filled once before its release
  a_fill_free_entry_mac :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_read |-> !entry_ready_q[mac_out_port][mac_out.ctx.trk]);
  a_fill_free_entry_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse_read |-> !entry_ready_q[optable_refuse.src[PORT_W-1:0]][optable_refuse.trk]);
  a_fill_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_read && refuse_read |-> mac_out_idx != refuse_idx);

  // faults
  a_fault_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rverify_faultq_valid
    |-> rverify_faultq_record.kind inside {FAULT_READ, FAULT_PWRITE, FAULT_SCRUB,
    FAULT_DN_READ});

  cov_scrub_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
    rverify_faultq_valid && rverify_faultq_record.kind == FAULT_SCRUB);

  /* verilator lint_on SYNCASYNCNET */

endmodule
