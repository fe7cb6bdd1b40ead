module smie_ingress_wr
  import smie_pkg::*;
#(
    parameter int unsigned PORT  = 0,
    parameter int unsigned SEQ_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              top_ingress_enable,
    input logic [TIME_W-1:0] optable_ingress_time,

    // axi4 write channels
    input  logic [  ID_W-1:0] s_axi_awid,
    // the offset within the line is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ LEN_W-1:0] s_axi_awlen,
    input  logic [SLOT_W-1:0] s_axi_awuser,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [STRB_W-1:0] s_axi_wstrb,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [RESP_W-1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,

    // write arrivals
    output logic                  write_merge_req_valid,
    output smie_req_t             write_merge_req,
    output logic      [SEQ_W-1:0] write_merge_seq,
    output logic      [SEQ_W-1:0] write_arrival_seq,
    input  logic                  merge_write_req_pop,

    // write data beats
    output logic                ingress_wpath_wbeat_valid,
    output logic [WR_TRK_W-1:0] ingress_wpath_wbeat_trk,
    output logic [  DATA_W-1:0] ingress_wpath_wbeat_data,
    output logic [  STRB_W-1:0] ingress_wpath_wbeat_strb,
    input  logic                wpath_ingress_wbeat_ready,

    // write responses
    input logic        wpath_ingress_bmac_valid,
    input smie_bresp_t wpath_ingress_bmac,
    input logic        wpath_ingress_bref_valid,
    input smie_bresp_t wpath_ingress_bref,

    output logic              ingress_top_bdone_valid,
    output logic [SLOT_W-1:0] ingress_top_bdone_slot
);

  localparam int unsigned B_OUT_DEPTH = 2;
  localparam int unsigned B_OUT_CNT_W = $clog2(B_OUT_DEPTH + 1);
  localparam int unsigned ORDER_CNT_W = $clog2(NUM_WR_TRK + 1);

  typedef struct packed {
    logic [WR_TRK_W-1:0] trk;
    logic                burst;
    logic [LEN_W-1:0]    len;
    logic [ID_W-1:0]     id;
    logic [SLOT_W-1:0]   slot;
    logic [LINE_W-1:0]   line;
  } aw_entry_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    smie_req_t        req;
  } arrival_entry_t;

  typedef struct packed {
    logic [WR_TRK_W-1:0] trk;
    logic [ID_W-1:0]     id;
    logic [RESP_W-1:0]   resp;
    logic                counted;
    logic [SLOT_W-1:0]   slot;
  } b_beat_t;

  // write trackers
  logic           [ NUM_WR_TRK-1:0]             taken_q;
  logic           [ NUM_WR_TRK-1:0]             live_q;
  logic           [ NUM_WR_TRK-1:0][  ID_W-1:0] id_q;
  logic           [ NUM_WR_TRK-1:0]             blocked;
  logic                                         free_any;
  logic           [   WR_TRK_W-1:0]             free_idx;
  logic                                         aw_fire;
  aw_entry_t                                    aw_entry;

  // w beats in aw order
  logic                                         head_valid;
  aw_entry_t                                    head;
  logic           [      LEN_W-1:0]             beat_q;
  logic                                         w_fire;
  logic                                         w_last;
  logic                                         w_done;
  logic                                         wbeat_load;

  // arrival queue
  smie_req_t                                    arrival_req;
  arrival_entry_t                               arrival_head;
  logic           [      SEQ_W-1:0]             write_seq_q;
  logic                                         arrival_push;

  // held write responses
  logic           [ NUM_WR_TRK-1:0]             b_held_q;
  logic           [ NUM_WR_TRK-1:0][RESP_W-1:0] b_resp_q;
  logic           [ NUM_WR_TRK-1:0]             b_counted_q;
  logic           [ NUM_WR_TRK-1:0][SLOT_W-1:0] b_slot_q;
  logic                                         burst_done;
  logic                                         b_pick_valid;
  logic           [   WR_TRK_W-1:0]             b_pick_idx;
  logic                                         b_push;
  logic                                         out_push_ready;
  b_beat_t                                      out_push_beat;
  b_beat_t                                      out_head;
  logic                                         b_fire;

  // fifo status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         order_push_ready;
  logic           [ORDER_CNT_W-1:0]             order_count;
  logic                                         arrival_push_ready;
  logic           [ORDER_CNT_W-1:0]             arrival_count;
  logic           [B_OUT_CNT_W-1:0]             out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // tracker allocation
  smie_ingress_lowest #(
      .NUM(NUM_WR_TRK)
  ) u_free (
      .request(~taken_q),
      .found  (free_any),
      .index  (free_idx)
  );

  assign s_axi_awready = top_ingress_enable && free_any;
  assign aw_fire       = s_axi_awvalid && s_axi_awready;

  // a tracker stays taken after its response leaves for the b buffer, until the b handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int t = 0; t < NUM_WR_TRK; t++) begin
        if (aw_fire && (free_idx == WR_TRK_W'(t))) begin
          taken_q[t] <= 1'b1;
        end else if (b_fire && (out_head.trk == WR_TRK_W'(t))) begin
          taken_q[t] <= 1'b0;
        end
      end
    end
  end

  // waiting for the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int t = 0; t < NUM_WR_TRK; t++) begin
        if (aw_fire && (free_idx == WR_TRK_W'(t))) begin
          live_q[t] <= 1'b1;
        end else if (b_push && (b_pick_idx == WR_TRK_W'(t))) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_WR_TRK; t++) begin
      if (aw_fire && (free_idx == WR_TRK_W'(t))) begin
        id_q[t] <= s_axi_awid;
      end
    end
  end

  smie_ingress_order #(
      .NUM(NUM_WR_TRK)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk_live     (live_q),
      .trk_id       (id_q),
      .alloc_valid  (aw_fire),
      .alloc_idx    (free_idx),
      .alloc_id     (s_axi_awid),
      .release_valid(b_push),
      .release_idx  (b_pick_idx),
      .trk_blocked  (blocked)
  );

  // aw order for the w channel
  always_comb begin
    aw_entry       = '0;
    aw_entry.trk   = free_idx;
    aw_entry.burst = (s_axi_awlen != '0);
    aw_entry.len   = s_axi_awlen;
    aw_entry.id    = s_axi_awid;
    aw_entry.slot  = s_axi_awuser;
    aw_entry.line  = s_axi_awaddr[ADDR_W-1:LINE_OFFSET_W];
  end

  smie_fifo #(
      .DEPTH(NUM_WR_TRK),
      .WIDTH($bits(aw_entry_t))
  ) u_aw_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(order_push_ready),
      .push_data (aw_entry),
      .pop_valid (head_valid),
      .pop_ready (w_done),
      .pop_data  (head),
      .count     (order_count)
  );

  // Burst beats are taken without the write path. A line beat goes to the port's w register when
  // it is empty or its beat leaves in this cycle, and the write path grants from the registers of
  // all ports, so WREADY depends on flops only.
  assign s_axi_wready = top_ingress_enable && head_valid
                        && (head.burst || !ingress_wpath_wbeat_valid || wpath_ingress_wbeat_ready);
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign w_last = (beat_q == head.len);
  assign w_done = w_fire && w_last;
  assign wbeat_load = w_fire && !head.burst;

  // w register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_wpath_wbeat_valid <= 1'b0;
    end else if (wbeat_load || wpath_ingress_wbeat_ready) begin
      ingress_wpath_wbeat_valid <= wbeat_load;
    end
  end

  always_ff @(posedge clk) begin
    if (wbeat_load) begin
      ingress_wpath_wbeat_trk  <= head.trk;
      ingress_wpath_wbeat_data <= s_axi_wdata;
      ingress_wpath_wbeat_strb <= s_axi_wstrb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  // write arrivals
  assign arrival_push = w_done && !head.burst;

  always_comb begin
    arrival_req         = '0;
    arrival_req.kind    = (&s_axi_wstrb) ? OP_WRITE : OP_PWRITE;
    arrival_req.src     = SRC_W'(PORT);
    arrival_req.axi_id  = head.id;
    arrival_req.trk     = TRK_W'(head.trk);
    arrival_req.slot    = head.slot;
    arrival_req.line    = head.line;
    arrival_req.arrival = optable_ingress_time;
  end

  // arrival sequence number, so that the merge orders writes against reads without a time compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq_q <= '0;
    end else if (arrival_push) begin
      write_seq_q <= write_seq_q + 1'b1;
    end
  end

  assign write_arrival_seq = write_seq_q + SEQ_W'(arrival_push);

  smie_fifo #(
      .DEPTH(NUM_WR_TRK),
      .WIDTH($bits(arrival_entry_t))
  ) u_arrival (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(arrival_push),
      .push_ready(arrival_push_ready),
      .push_data ({write_seq_q, arrival_req}),
      .pop_valid (write_merge_req_valid),
      .pop_ready (merge_write_req_pop),
      .pop_data  (arrival_head),
      .count     (arrival_count)
  );

  assign write_merge_req = arrival_head.req;
  assign write_merge_seq = arrival_head.seq;

  // responses held per tracker
  assign burst_done = w_done && head.burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_held_q <= '0;
    end else begin
      for (int t = 0; t < NUM_WR_TRK; t++) begin
        if ((wpath_ingress_bmac_valid && (wpath_ingress_bmac.trk == WR_TRK_W'(t)))
            || (wpath_ingress_bref_valid && (wpath_ingress_bref.trk == WR_TRK_W'(t)))
            || (burst_done && (head.trk == WR_TRK_W'(t)))) begin
          b_held_q[t] <= 1'b1;
        end else if (b_push && (b_pick_idx == WR_TRK_W'(t))) begin
          b_held_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_WR_TRK; t++) begin
      if (wpath_ingress_bmac_valid && (wpath_ingress_bmac.trk == WR_TRK_W'(t))) begin
        b_resp_q[t]    <= wpath_ingress_bmac.resp;
        b_counted_q[t] <= wpath_ingress_bmac.counted;
        b_slot_q[t]    <= wpath_ingress_bmac.slot;
      end else if (wpath_ingress_bref_valid && (wpath_ingress_bref.trk == WR_TRK_W'(t))) begin
        b_resp_q[t]    <= wpath_ingress_bref.resp;
        b_counted_q[t] <= wpath_ingress_bref.counted;
        b_slot_q[t]    <= wpath_ingress_bref.slot;
      end else if (burst_done && (head.trk == WR_TRK_W'(t))) begin
        b_resp_q[t]    <= RESP_SLVERR;
        b_counted_q[t] <= 1'b0;
        b_slot_q[t]    <= head.slot;
      end
    end
  end

  // release in id order
  smie_ingress_rr #(
      .NUM(NUM_WR_TRK)
  ) u_b_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (b_held_q & ~blocked),
      .advance    (b_push),
      .grant_valid(b_pick_valid),
      .grant_idx  (b_pick_idx)
  );

  assign b_push = b_pick_valid && out_push_ready;

  always_comb begin
    out_push_beat         = '0;
    out_push_beat.trk     = b_pick_idx;
    out_push_beat.id      = id_q[b_pick_idx];
    out_push_beat.resp    = b_resp_q[b_pick_idx];
    out_push_beat.counted = b_counted_q[b_pick_idx];
    out_push_beat.slot    = b_slot_q[b_pick_idx];
  end

  smie_fifo #(
      .DEPTH(B_OUT_DEPTH),
      .WIDTH($bits(b_beat_t))
  ) u_b_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_push),
      .push_ready(out_push_ready),
      .push_data (out_push_beat),
      .pop_valid (s_axi_bvalid),
      .pop_ready (s_axi_bready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign s_axi_bid   = out_head.id;
  assign s_axi_bresp = out_head.resp;
  assign b_fire      = s_axi_bvalid && s_axi_bready;

  // counted answers, one cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_top_bdone_valid <= 1'b0;
    end else begin
      ingress_top_bdone_valid <= b_fire && out_head.counted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_top_bdone_slot <= '0;
    end else if (b_fire) begin
      ingress_top_bdone_slot <= out_head.slot;
    end
  end

endmodule
