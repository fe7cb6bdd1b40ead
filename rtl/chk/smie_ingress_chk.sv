// disable iff samples the asynchronous reset, which is harmless in a checker
/* verilator lint_off SYNCASYNCNET */
module smie_ingress_chk
  import smie_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         top_ingress_enable,
    input logic        [      ID_W-1:0] s_axi_awid,
    input logic                         s_axi_awvalid,
    input logic                         s_axi_awready,
    input logic                         s_axi_wlast,
    input logic                         s_axi_wvalid,
    input logic                         s_axi_wready,
    input logic        [      ID_W-1:0] s_axi_bid,
    input logic        [    RESP_W-1:0] s_axi_bresp,
    input logic                         s_axi_bvalid,
    input logic                         s_axi_bready,
    input logic        [      ID_W-1:0] s_axi_arid,
    input logic                         s_axi_arvalid,
    input logic                         s_axi_arready,
    input logic        [      ID_W-1:0] s_axi_rid,
    input logic        [    DATA_W-1:0] s_axi_rdata,
    input logic        [    RESP_W-1:0] s_axi_rresp,
    input logic                         s_axi_rlast,
    input logic                         s_axi_ruser,
    input logic                         s_axi_rvalid,
    input logic                         s_axi_rready,
    input logic                         ingress_optable_req_valid,
    input smie_req_t                    ingress_optable_req,
    input logic                         optable_ingress_req_ready,
    input logic                         ingress_optable_next_valid,
    input logic        [    TIME_W-1:0] ingress_optable_next_time,
    input logic                         out_head_valid_q,
    input logic                         out_second_valid_q,
    input smie_req_t                    out_second_q,
    input logic        [NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    input logic                         rverify_ingress_r_valid,
    input logic                         wpath_ingress_bmac_valid,
    input logic                         wpath_ingress_bref_valid,
    input logic                         ingress_wpath_wbeat_valid,
    input logic        [  WR_TRK_W-1:0] ingress_wpath_wbeat_trk,
    input logic        [    DATA_W-1:0] ingress_wpath_wbeat_data,
    input logic        [    STRB_W-1:0] ingress_wpath_wbeat_strb,
    input logic                         wpath_ingress_wbeat_ready,
    // only the tracker fields of the internal responses are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_rsp_t                    rverify_ingress_r,
    input smie_bresp_t                  wpath_ingress_bmac,
    input smie_bresp_t                  wpath_ingress_bref
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned OUTSTANDING_W = 8;

  logic [   NUM_RD_TRK-1:0]                    rd_live;
  logic [   NUM_RD_TRK-1:0]                    rd_burst;
  logic [   NUM_WR_TRK-1:0]                    wr_live;
  logic [   NUM_WR_TRK-1:0]                    wr_held;
  logic [      2**ID_W-1:0][OUTSTANDING_W-1:0] rd_outstanding_q;
  logic [      2**ID_W-1:0][OUTSTANDING_W-1:0] wr_outstanding_q;
  logic [OUTSTANDING_W-1:0]                    rd_live_count_q;
  logic [OUTSTANDING_W-1:0]                    wr_live_count_q;
  logic [OUTSTANDING_W-1:0]                    rd_open_count_q;
  logic [OUTSTANDING_W-1:0]                    wr_open_count_q;
  logic                                        ar_fire;
  logic                                        aw_fire;
  logic                                        r_fire;
  logic                                        b_fire;
  logic                                        rd_release;
  logic                                        wr_release;
  logic                                        arrival_trk_live;
  logic [       TIME_W-1:0]                    last_arrival_q;
  logic                                        last_arrival_valid_q;

  // tracker state of the read and write sides
  assign rd_live    = u_rd.live_q;
  assign rd_burst   = u_rd.burst_q;
  assign wr_live    = u_wr.live_q;
  assign wr_held    = u_wr.b_held_q;
  assign rd_release = u_rd.release_valid;
  assign wr_release = u_wr.b_push;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;

  // upstream requests per axi id
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding_q <= '0;
      wr_outstanding_q <= '0;
    end else begin
      if (ar_fire) begin
        rd_outstanding_q[s_axi_arid] <= rd_outstanding_q[s_axi_arid] + 1'b1
            - OUTSTANDING_W'(r_fire && s_axi_rlast && (s_axi_rid == s_axi_arid));
      end
      if (r_fire && s_axi_rlast && !(ar_fire && (s_axi_rid == s_axi_arid))) begin
        rd_outstanding_q[s_axi_rid] <= rd_outstanding_q[s_axi_rid] - 1'b1;
      end
      if (aw_fire) begin
        wr_outstanding_q[s_axi_awid] <= wr_outstanding_q[s_axi_awid] + 1'b1
            - OUTSTANDING_W'(b_fire && (s_axi_bid == s_axi_awid));
      end
      if (b_fire && !(aw_fire && (s_axi_bid == s_axi_awid))) begin
        wr_outstanding_q[s_axi_bid] <= wr_outstanding_q[s_axi_bid] - 1'b1;
      end
    end
  end

  // live tracker counts from the handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live_count_q <= '0;
      wr_live_count_q <= '0;
    end else begin
      rd_live_count_q <= rd_live_count_q + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(rd_release);
      wr_live_count_q <= wr_live_count_q + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(wr_release);
    end
  end

  // accepted requests without a response handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_count_q <= '0;
      wr_open_count_q <= '0;
    end else begin
      rd_open_count_q <= rd_open_count_q + OUTSTANDING_W'(ar_fire)
          - OUTSTANDING_W'(r_fire && s_axi_rlast);
      wr_open_count_q <= wr_open_count_q + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);
    end
  end

  // older live trackers of the same id, taken at allocation and dropped at release
  logic [NUM_RD_TRK-1:0][NUM_RD_TRK-1:0] rd_older_q;
  logic [NUM_WR_TRK-1:0][NUM_WR_TRK-1:0] wr_older_q;
  logic [NUM_RD_TRK-1:0]                 rd_order_blocked;
  logic [NUM_WR_TRK-1:0]                 wr_order_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_older_q <= '0;
    end else begin
      for (int t = 0; t < NUM_RD_TRK; t++) begin
        for (int u = 0; u < NUM_RD_TRK; u++) begin
          if (rd_release && (u_rd.release_idx == RD_TRK_W'(u))) begin
            rd_older_q[t][u] <= 1'b0;
          end else if (ar_fire && (u_rd.free_idx == RD_TRK_W'(t))) begin
            rd_older_q[t][u] <= rd_live[u] && (u_rd.id_q[u] == s_axi_arid);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_older_q <= '0;
    end else begin
      for (int t = 0; t < NUM_WR_TRK; t++) begin
        for (int u = 0; u < NUM_WR_TRK; u++) begin
          if (wr_release && (u_wr.b_pick_idx == WR_TRK_W'(u))) begin
            wr_older_q[t][u] <= 1'b0;
          end else if (aw_fire && (u_wr.free_idx == WR_TRK_W'(t))) begin
            wr_older_q[t][u] <= wr_live[u] && (u_wr.id_q[u] == s_axi_awid);
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_RD_TRK; t++) begin
      rd_order_blocked[t] = rd_live[t] && (rd_older_q[t] != '0);
    end
    for (int t = 0; t < NUM_WR_TRK; t++) begin
      wr_order_blocked[t] = wr_live[t] && (wr_older_q[t] != '0);
    end
  end

  // time of the previous arrival handed on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_arrival_valid_q <= 1'b0;
      last_arrival_q       <= '0;
    end else if (ingress_optable_req_valid && optable_ingress_req_ready) begin
      last_arrival_valid_q <= 1'b1;
      last_arrival_q       <= ingress_optable_req.arrival;
    end
  end

  always_comb begin
    if (ingress_optable_req.kind == OP_READ) begin
      arrival_trk_live = rd_live[ingress_optable_req.trk];
    end else begin
      arrival_trk_live = wr_live[ingress_optable_req.trk[WR_TRK_W-1:0]];
    end
  end

  // upstream handshakes
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_closed_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_ingress_enable |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);

  // w register
  a_wbeat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_wpath_wbeat_valid && !wpath_ingress_wbeat_ready |=> ingress_wpath_wbeat_valid
      && $stable(
      {ingress_wpath_wbeat_trk, ingress_wpath_wbeat_data, ingress_wpath_wbeat_strb}
  ));

  a_wbeat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_wr.wbeat_load |-> !ingress_wpath_wbeat_valid || wpath_ingress_wbeat_ready);

  a_wbeat_live_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_wpath_wbeat_valid |-> wr_live[ingress_wpath_wbeat_trk]);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> rd_outstanding_q[s_axi_rid] != '0);

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> wr_outstanding_q[s_axi_bid] != '0);

  // trackers
  a_rd_tracker_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_live_count_q == OUTSTANDING_W'($countones(
      rd_live
  )));

  a_wr_tracker_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_live_count_q == OUTSTANDING_W'($countones(
      wr_live
  )));

  a_rd_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_live_count_q <= OUTSTANDING_W'(NUM_RD_TRK));

  a_wr_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_live_count_q <= OUTSTANDING_W'(NUM_WR_TRK));

  // a tracker is held from the request handshake to the response handshake
  a_rd_accepted_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_open_count_q <= OUTSTANDING_W'(NUM_RD_TRK));

  a_wr_accepted_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_open_count_q <= OUTSTANDING_W'(NUM_WR_TRK));

  a_rd_full_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_open_count_q == OUTSTANDING_W'(NUM_RD_TRK) |-> !s_axi_arready);

  a_wr_full_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_open_count_q == OUTSTANDING_W'(NUM_WR_TRK) |-> !s_axi_awready);

  a_rd_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_open_count_q == OUTSTANDING_W'($countones(
      u_rd.taken_q
  )));

  a_wr_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_open_count_q == OUTSTANDING_W'($countones(
      u_wr.taken_q
  )));

  a_rd_live_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_live & ~u_rd.taken_q) == '0);

  a_wr_live_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_live & ~u_wr.taken_q) == '0);

  // a tracker waits exactly while an older tracker of its id is live
  a_rd_order_exact :
  assert property (@(posedge clk) disable iff (!rst_n) u_rd.blocked == rd_order_blocked);

  a_wr_order_exact :
  assert property (@(posedge clk) disable iff (!rst_n) u_wr.blocked == wr_order_blocked);

  a_rd_release_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_release |-> rd_live[u_rd.release_idx] && !u_rd.blocked[u_rd.release_idx]);

  a_wr_release_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_release |-> wr_live[u_wr.b_pick_idx] && !u_wr.blocked[u_wr.b_pick_idx]);

  a_order_ok_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ingress_rverify_order_ok & ~(rd_live & ~rd_burst)) == '0);

  // arrivals
  a_arrival_trk_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid |-> arrival_trk_live);

  a_arrival_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid |-> ingress_optable_req.src == SRC_W'(PORT));

  a_arrival_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid |-> ingress_optable_req.kind inside {OP_READ, OP_WRITE, OP_PWRITE});

  a_arrival_time_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid && last_arrival_valid_q
      |-> $signed(
      ingress_optable_req.arrival - last_arrival_q
  ) >= 0);

  a_arrival_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid && !optable_ingress_req_ready |=> ingress_optable_req_valid
      && $stable(
      ingress_optable_req
  ));

  // The next arrival is never older than the head, and the arrival handed on after a pop is the
  // one shown as next at the pop.
  logic              next_seen_q;
  logic [TIME_W-1:0] next_seen_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seen_q      <= 1'b0;
      next_seen_time_q <= '0;
    end else if (ingress_optable_req_valid && optable_ingress_req_ready) begin
      next_seen_q      <= ingress_optable_next_valid;
      next_seen_time_q <= ingress_optable_next_time;
    end
  end

  a_next_not_older :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid && ingress_optable_next_valid |-> $signed(
      ingress_optable_next_time - ingress_optable_req.arrival
  ) >= 0);

  a_next_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_optable_req_valid && next_seen_q |-> ingress_optable_req.arrival == next_seen_time_q);

  a_next_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_second_valid_q |-> out_head_valid_q && ingress_optable_next_valid &&
        (ingress_optable_next_time == out_second_q.arrival));

  // internal responses name a waiting tracker
  a_rsp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rverify_ingress_r_valid |-> ingress_rverify_order_ok[rverify_ingress_r.trk]);

  a_bmac_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_ingress_bmac_valid
      |-> wr_live[wpath_ingress_bmac.trk] && !wr_held[wpath_ingress_bmac.trk]);

  a_bref_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_ingress_bref_valid
      |-> wr_live[wpath_ingress_bref.trk] && !wr_held[wpath_ingress_bref.trk]);

  a_b_sources_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_ingress_bmac_valid && wpath_ingress_bref_valid
      |-> wpath_ingress_bmac.trk != wpath_ingress_bref.trk);

  // queues never overflow
  a_rd_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_rd.arrival_push |-> u_rd.arrival_push_ready);

  a_wr_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_wr.arrival_push |-> u_wr.arrival_push_ready);

  a_aw_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> u_wr.order_push_ready);

  a_r_out_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rverify_ingress_r_valid && u_rd.burst_push));

  a_r_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_rd.out_push |-> u_rd.out_push_ready);

endmodule
/* verilator lint_on SYNCASYNCNET */
