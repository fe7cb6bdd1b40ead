// the checker reads only some fields of the bundles it observes
/* verilator lint_off UNUSEDSIGNAL */
module smie_top_chk
  import smie_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 keystore_top_ready,

  // upstream handshakes
  input logic [NUM_PORTS-1:0]                 s_axi_awvalid,
  input logic [NUM_PORTS-1:0]                 s_axi_awready,
  input logic [NUM_PORTS-1:0]                 s_axi_wvalid,
  input logic [NUM_PORTS-1:0]                 s_axi_wready,
  input logic [NUM_PORTS-1:0][RESP_W-1:0]     s_axi_bresp,
  input logic [NUM_PORTS-1:0]                 s_axi_bvalid,
  input logic [NUM_PORTS-1:0]                 s_axi_bready,
  input logic [NUM_PORTS-1:0][ID_W-1:0]       s_axi_bid,
  input logic [NUM_PORTS-1:0]                 s_axi_arvalid,
  input logic [NUM_PORTS-1:0]                 s_axi_arready,
  input logic [NUM_PORTS-1:0]                 s_axi_rvalid,
  input logic [NUM_PORTS-1:0]                 s_axi_rready,
  input logic [NUM_PORTS-1:0]                 s_axi_rlast,
  input logic [NUM_PORTS-1:0][ID_W-1:0]       s_axi_rid,
  input logic [NUM_PORTS-1:0][RESP_W-1:0]     s_axi_rresp,
  input logic [NUM_PORTS-1:0][DATA_W-1:0]     s_axi_rdata,

  // downstream handshakes
  input logic                                 m_axi_arvalid,
  input logic                                 m_axi_arready,
  input logic                                 m_axi_rvalid,
  input logic                                 m_axi_rready,
  input logic [RESP_W-1:0]                    m_axi_rresp,
  input logic                                 m_axi_awvalid,
  input logic                                 m_axi_awready,
  input logic                                 m_axi_wvalid,
  input logic                                 m_axi_wready,
  input logic                                 m_axi_bvalid,
  input logic                                 m_axi_bready,
  input logic [RESP_W-1:0]                    m_axi_bresp,
  input logic                                 pready,

  // verdicts and releases
  input logic                                 mac_out_valid,
  input smie_mac_out_t                        mac_out,
  input logic [NUM_PORTS-1:0]                 rverify_ingress_r_valid,
  input smie_rsp_t [NUM_PORTS-1:0]            rverify_ingress_r,
  input logic [NUM_SLOTS-1:0][GEN_W-1:0]      keystore_slot_gen,

  // release completion
  input logic [NUM_SLOTS-1:0]                 maint_optable_slot_pending,
  input logic                                 keystore_live_free,
  input logic [SLOT_W-1:0]                    keystore_live_slot,
  input logic [NUM_OPS-1:0]                   optable_entry_valid,
  input logic [NUM_OPS-1:0]                   optable_entry_refuse,
  input logic [SLOT_W-1:0]                    optable_entry_slot [NUM_OPS],
  input logic [SRC_W-1:0]                     optable_entry_src [NUM_OPS],
  input logic [1:0]                           optable_merge_valid_m0,
  input smie_req_t [1:0]                      optable_merge_req_m0,
  input logic [1:0]                           optable_merge_valid_m1,
  input logic [1:0][SRC_W-1:0]                optable_merge_src_m1,
  input logic [1:0][SLOT_W-1:0]               optable_merge_slot_m1
);

  // A reset pulse between two clock edges is not seen by disable iff, so a property that spans
  // the pulse is checked only once an edge has found the reset released.
  logic edge_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_live_q <= 1'b0;
    end else begin
      edge_live_q <= 1'b1;
    end
  end

  localparam int unsigned CNT_W = 10;

  // outstanding upstream transactions per port
  logic [NUM_PORTS-1:0][CNT_W-1:0] rd_open_q;
  logic [NUM_PORTS-1:0][CNT_W-1:0] wr_open_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic ar_fire;
    logic r_last_fire;
    logic aw_fire;
    logic b_fire;

    assign ar_fire     = s_axi_arvalid[port] && s_axi_arready[port];
    assign r_last_fire = s_axi_rvalid[port] && s_axi_rready[port] && s_axi_rlast[port];
    assign aw_fire     = s_axi_awvalid[port] && s_axi_awready[port];
    assign b_fire      = s_axi_bvalid[port] && s_axi_bready[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q[port] <= '0;
      end else if (ar_fire != r_last_fire) begin
        rd_open_q[port] <= ar_fire ? rd_open_q[port] + 1'b1 : rd_open_q[port] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_open_q[port] <= '0;
      end else if (aw_fire != b_fire) begin
        wr_open_q[port] <= aw_fire ? wr_open_q[port] + 1'b1 : wr_open_q[port] - 1'b1;
      end
    end

    // each request is answered once
    a_r_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) r_last_fire |-> (rd_open_q[port] != '0 || ar_fire));
    a_b_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (wr_open_q[port] != '0 || aw_fire));

    // responses hold until taken, unless a reset came between the two edges
    a_r_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid[port] && !s_axi_rready[port] |=> !edge_live_q ||
        (s_axi_rvalid[port] && $stable(s_axi_rid[port]) && $stable(s_axi_rresp[port]) && $stable(s_axi_rdata[port])));
    a_b_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid[port] && !s_axi_bready[port] |=> !edge_live_q ||
        (s_axi_bvalid[port] && $stable(s_axi_bid[port])));

    // closed while the key store zeroizes
    a_closed_until_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      !keystore_top_ready |-> !s_axi_arready[port] && !s_axi_awready[port] && !s_axi_wready[port]);
  end

  a_apb_closed_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !keystore_top_ready |-> !pready);

  // downstream in-flight limits
  logic [CNT_W-1:0] dn_rd_open_q;
  logic [CNT_W-1:0] dn_wr_open_q;
  logic             dn_ar_fire;
  logic             dn_r_fire;
  logic             dn_aw_fire;
  logic             dn_b_fire;

  assign dn_ar_fire = m_axi_arvalid && m_axi_arready;
  assign dn_r_fire  = m_axi_rvalid && m_axi_rready;
  assign dn_aw_fire = m_axi_awvalid && m_axi_awready;
  assign dn_b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_rd_open_q <= '0;
    end else if (dn_ar_fire != dn_r_fire) begin
      dn_rd_open_q <= dn_ar_fire ? dn_rd_open_q + 1'b1 : dn_rd_open_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_wr_open_q <= '0;
    end else if (dn_aw_fire != dn_b_fire) begin
      dn_wr_open_q <= dn_aw_fire ? dn_wr_open_q + 1'b1 : dn_wr_open_q - 1'b1;
    end
  end

  a_dn_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) dn_rd_open_q <= CNT_W'(DN_RD_MAX));
  a_dn_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) dn_wr_open_q <= CNT_W'(DN_WR_MAX));

  // clean release only after a matching verdict under the current generation
  logic [RBUF_DEPTH-1:0]            verified_q;
  logic [RBUF_DEPTH-1:0][GEN_W-1:0] verified_gen_q;
  logic [RBUF_IDX_W-1:0]            verdict_index;
  logic                             verdict_clean;

  assign verdict_index = {mac_out.ctx.src[PORT_W-1:0], mac_out.ctx.trk};
  assign verdict_clean = mac_out_valid && (mac_out.ctx.kind == OP_READ)
                      && mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verified_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rverify_ingress_r_valid[port]) begin
          verified_q[{PORT_W'(port), rverify_ingress_r[port].trk}] <= 1'b0;
        end
      end
      if (verdict_clean) begin
        verified_q[verdict_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_clean) begin
      verified_gen_q[verdict_index] <= mac_out.ctx.gen;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_release
    logic [RBUF_IDX_W-1:0] release_index;

    assign release_index = {PORT_W'(port), rverify_ingress_r[port].trk};

    a_clean_release_verified :
    assert property (@(posedge clk) disable iff (!rst_n)
      rverify_ingress_r_valid[port] && rverify_ingress_r[port].resp == RESP_OKAY |->
        verified_q[release_index]
        && verified_gen_q[release_index]
           == keystore_slot_gen[rverify_ingress_r[port].slot]);
  end

  a_read_generation_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_valid && mac_out.ctx.kind == OP_READ |-> mac_out.gen_ok);

  // A slot is freed only when no maintenance operation of it is left anywhere and no upstream
  // operation of it without the refused mark, checked in the cycle before its bound flag falls.
  logic release_left;

  always_comb begin
    release_left = maint_optable_slot_pending[keystore_live_slot];
    for (int l = 0; l < 2; l++) begin
      release_left |= (optable_merge_valid_m0[l] && optable_merge_req_m0[l].src == SRC_W'(SRC_MAINT)
                       && optable_merge_req_m0[l].slot == keystore_live_slot)
                   || (optable_merge_valid_m1[l] && optable_merge_src_m1[l] == SRC_W'(SRC_MAINT)
                       && optable_merge_slot_m1[l] == keystore_live_slot);
    end
    for (int i = 0; i < NUM_OPS; i++) begin
      release_left |= optable_entry_valid[i] && optable_entry_slot[i] == keystore_live_slot
                   && (!optable_entry_refuse[i] || optable_entry_src[i] == SRC_W'(SRC_MAINT));
    end
  end

  a_release_nothing_left :
  assert property (@(posedge clk) disable iff (!rst_n) keystore_live_free |-> !release_left);

  // response kinds at the ports
  logic up_r_okay;
  logic up_r_slverr;
  logic up_b_okay;
  logic up_b_slverr;

  always_comb begin
    up_r_okay   = 1'b0;
    up_r_slverr = 1'b0;
    up_b_okay   = 1'b0;
    up_b_slverr = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s_axi_rvalid[port] && s_axi_rready[port]) begin
        up_r_okay   |= s_axi_rresp[port] == RESP_OKAY;
        up_r_slverr |= s_axi_rresp[port] == RESP_SLVERR;
      end
      if (s_axi_bvalid[port] && s_axi_bready[port]) begin
        up_b_okay   |= s_axi_bresp[port] == RESP_OKAY;
        up_b_slverr |= s_axi_bresp[port] == RESP_SLVERR;
      end
    end
  end

  cov_up_read_okay :
  cover property (@(posedge clk) disable iff (!rst_n) up_r_okay);
  cov_up_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) up_r_slverr);
  cov_up_write_okay :
  cover property (@(posedge clk) disable iff (!rst_n) up_b_okay);
  cov_up_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) up_b_slverr);
  cov_dn_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) dn_r_fire && m_axi_rresp != RESP_OKAY);
  cov_dn_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) dn_b_fire && m_axi_bresp != RESP_OKAY);

  // each upstream channel stalled at least once on every port
  logic [NUM_PORTS-1:0] up_ar_stalled_q;
  logic [NUM_PORTS-1:0] up_aw_stalled_q;
  logic [NUM_PORTS-1:0] up_w_stalled_q;
  logic [NUM_PORTS-1:0] up_r_stalled_q;
  logic [NUM_PORTS-1:0] up_b_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_ar_stalled_q <= '0;
      up_aw_stalled_q <= '0;
      up_w_stalled_q  <= '0;
      up_r_stalled_q  <= '0;
      up_b_stalled_q  <= '0;
    end else begin
      up_ar_stalled_q <= up_ar_stalled_q | (s_axi_arvalid & ~s_axi_arready);
      up_aw_stalled_q <= up_aw_stalled_q | (s_axi_awvalid & ~s_axi_awready);
      up_w_stalled_q  <= up_w_stalled_q | (s_axi_wvalid & ~s_axi_wready);
      up_r_stalled_q  <= up_r_stalled_q | (s_axi_rvalid & ~s_axi_rready);
      up_b_stalled_q  <= up_b_stalled_q | (s_axi_bvalid & ~s_axi_bready);
    end
  end

  cov_up_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) &up_ar_stalled_q);
  cov_up_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) &up_aw_stalled_q);
  cov_up_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) &up_w_stalled_q);
  cov_up_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) &up_r_stalled_q);
  cov_up_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) &up_b_stalled_q);

  // downstream, the memory stalls the request channels and the engine stalls R
  cov_dn_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  cov_dn_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  cov_dn_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  cov_dn_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
