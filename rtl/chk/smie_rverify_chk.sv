module smie_rverify_chk
  import smie_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          mac_out_valid,
    // the checker looks at the verdict fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t                                 mac_out,
    input smie_ctx_t                                     optable_refuse,
    input smie_rsp_t     [NUM_PORTS-1:0]                 rverify_ingress_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          optable_refuse_valid,
    input logic          [NUM_PORTS-1:0][NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    input logic          [NUM_PORTS-1:0]                 ingress_rverify_room,
    input logic          [NUM_PORTS-1:0]                 rverify_ingress_r_valid,
    input logic          [NUM_PORTS-1:0][NUM_RD_TRK-1:0] entry_ready_q,
    input logic          [NUM_PORTS-1:0][NUM_RD_TRK-1:0] entry_first_q,
    input logic          [NUM_PORTS-1:0][NUM_RD_TRK-1:0] rel_entry_eligible,
    input logic          [NUM_PORTS-1:0][NUM_RD_TRK-1:0] rel_entry_refused,
    input logic          [NUM_PORTS-1:0]                 rel_port_bypass,
    input logic          [NUM_PORTS-1:0]                 rel_pick_valid,
    input logic          [NUM_PORTS-1:0]                 rel_pick_entry,
    input logic          [NUM_PORTS-1:0]                 rel_pick_bypass,
    input logic          [NUM_PORTS-1:0]                 rel_pick_refuse,
    input logic          [NUM_PORTS-1:0][  RD_TRK_W-1:0] rel_pick_trk,
    input logic                                          rverify_faultq_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_fault_t                                   rverify_faultq_record
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Longest run of cycles in which an entry is eligible and not picked. Both hold only while a
  // verified tracker comes back to the verifier no sooner than 46 cycles after its pick, which the
  // request path, the memory and the MAC ensure at the top level.
  localparam int unsigned VERIFIED_WAIT_MAX = NUM_RD_TRK - 1;
  localparam int unsigned REFUSAL_WAIT_MAX = 124;
  localparam int unsigned WAIT_W = 8;

  logic                  mac_out_read;
  logic                  mac_out_ok;
  logic [RBUF_IDX_W-1:0] mac_out_idx;
  logic                  refuse_read;
  logic [RBUF_IDX_W-1:0] refuse_idx;

  assign mac_out_read = mac_out_valid && mac_out.ctx.kind == OP_READ;
  assign mac_out_ok   = mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;
  assign mac_out_idx  = {mac_out.ctx.src[PORT_W-1:0], mac_out.ctx.trk};
  assign refuse_read  = optable_refuse_valid && optable_refuse.kind == OP_READ;
  assign refuse_idx   = {optable_refuse.src[PORT_W-1:0], optable_refuse.trk};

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

  // the fresh line goes to one port at most
  a_one_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rel_pick_bypass));
  a_bypass_fresh_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_pick_bypass != '0 |-> mac_out_read
    && rel_pick_bypass[mac_out.ctx.src[PORT_W-1:0]]
    && rel_pick_trk[mac_out.ctx.src[PORT_W-1:0]] == mac_out.ctx.trk);
  a_release_has_pick :
  assert property (@(posedge clk) disable iff (!rst_n) rverify_ingress_r_valid == $past(
      rel_pick_valid
  ));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_RD_TRK-1:0] first_eligible;
    logic [NUM_RD_TRK-1:0] held_eligible;
    logic [NUM_RD_TRK-1:0] refuse_eligible;
    logic [NUM_RD_TRK-1:0] pick_class;
    logic [NUM_RD_TRK-1:0] below_pick;
    logic [NUM_RD_TRK-1:0] refuse_skipped;
    logic [  RD_TRK_W-1:0] refuse_last_q;
    logic [RBUF_IDX_W-1:0] release_idx;

    assign first_eligible = rel_entry_eligible[port] & entry_first_q[port];
    assign held_eligible = rel_entry_eligible[port] & ~entry_first_q[port]
        & ~rel_entry_refused[port];
    assign refuse_eligible = rel_entry_eligible[port] & rel_entry_refused[port];
    assign pick_class = entry_first_q[port][rel_pick_trk[port]] ? first_eligible : held_eligible;
    assign below_pick = (NUM_RD_TRK'(1) << rel_pick_trk[port]) - NUM_RD_TRK'(1);
    assign release_idx = {PORT_W'(port), rverify_ingress_r[port].trk};

    // refusals passed over since the last refusal pick, going up from it and round
    always_comb begin
      for (int unsigned trk = 0; trk < NUM_RD_TRK; trk++) begin
        if (rel_pick_trk[port] > refuse_last_q) begin
          refuse_skipped[trk] = trk > refuse_last_q && trk < rel_pick_trk[port];
        end else begin
          refuse_skipped[trk] = trk > refuse_last_q || trk < rel_pick_trk[port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refuse_last_q <= '0;
      end else if (rel_pick_refuse[port]) begin
        refuse_last_q <= rel_pick_trk[port];
      end
    end

    a_release_entry_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_entry[port] |-> entry_ready_q[port][rel_pick_trk[port]]);
    a_release_order_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_valid[port] |-> ingress_rverify_order_ok[port][rel_pick_trk[port]]
      && ingress_rverify_room[port]);
    a_pick_kind_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_pick_entry[port] && rel_pick_bypass[port]));
    a_pick_when_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_valid[port] == (rel_entry_eligible[port] != '0 || rel_port_bypass[port]));
    a_refusal_never_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_first_q[port] & rel_entry_refused[port] & entry_ready_q[port]) == '0);

    // first entries, then the fresh line, then entries that waited for order, lowest tracker,
    // then refusals in turn
    a_fresh_after_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_bypass[port] |-> first_eligible == '0);
    a_held_after_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_entry[port] && !entry_first_q[port][rel_pick_trk[port]]
      |-> first_eligible == '0 && !rel_port_bypass[port]);
    a_lowest_of_class :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_entry[port] && !rel_pick_refuse[port] |-> (pick_class & below_pick) == '0);
    a_refusal_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_refuse[port] |-> rel_pick_entry[port] && rel_entry_refused[port][rel_pick_trk[port]]
      && first_eligible == '0 && held_eligible == '0 && !rel_port_bypass[port]);
    a_refusal_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_refuse[port] |-> (refuse_eligible & refuse_skipped) == '0);
    a_refusal_picked_as_refusal :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_pick_entry[port] && rel_entry_refused[port][rel_pick_trk[port]] |-> rel_pick_refuse[port]);

    // bounded wait of every eligible entry
    for (genvar trk = 0; trk < NUM_RD_TRK; trk++) begin : g_wait
      logic [WAIT_W-1:0] wait_q;
      logic              picked;

      assign picked = rel_pick_entry[port] && rel_pick_trk[port] == RD_TRK_W'(trk);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (rel_entry_eligible[port][trk] && !picked) begin
          if (wait_q != '1) begin
            wait_q <= wait_q + 1'b1;
          end
        end else begin
          wait_q <= '0;
        end
      end

      a_eligible_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        rel_entry_eligible[port][trk] |-> wait_q <= (rel_entry_refused[port][trk]
        ? WAIT_W'(REFUSAL_WAIT_MAX)
        : WAIT_W'(VERIFIED_WAIT_MAX)));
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
    mac_out_read |-> !entry_ready_q[mac_out.ctx.src[PORT_W-1:0]][mac_out.ctx.trk]);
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
