module smie_ingress_rd
  import smie_pkg::*;
#(
    parameter int unsigned PORT  = 0,
    parameter int unsigned SEQ_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              top_ingress_enable,
    input logic [TIME_W-1:0] optable_ingress_time,

    // axi4 read channels
    input  logic [  ID_W-1:0] s_axi_arid,
    // the offset within the line is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ LEN_W-1:0] s_axi_arlen,
    input  logic [SLOT_W-1:0] s_axi_aruser,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [  ID_W-1:0] s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [RESP_W-1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_ruser,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,

    // read arrivals
    output logic                  read_merge_req_valid,
    output smie_req_t             read_merge_req,
    output logic      [SEQ_W-1:0] read_merge_writes_before,
    input  logic      [SEQ_W-1:0] write_arrival_seq,
    input  logic                  merge_read_req_pop,

    // read responses
    output logic      [NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    output logic                       ingress_rverify_room,
    input  logic                       rverify_ingress_r_valid,
    input  smie_rsp_t                  rverify_ingress_r,

    output logic              ingress_top_rdone_valid,
    output logic [SLOT_W-1:0] ingress_top_rdone_slot
);

  localparam int unsigned R_OUT_DEPTH = 4;
  localparam int unsigned R_OUT_CNT_W = $clog2(R_OUT_DEPTH + 1);
  localparam logic [R_OUT_CNT_W-1:0] R_ROOM_LIMIT = R_OUT_CNT_W'(R_OUT_DEPTH - 2);
  localparam int unsigned ARRIVAL_CNT_W = $clog2(NUM_RD_TRK + 1);

  typedef struct packed {
    logic [SEQ_W-1:0] writes_before;
    smie_req_t        req;
  } arrival_entry_t;

  typedef struct packed {
    logic [RD_TRK_W-1:0] trk;
    logic [ID_W-1:0]     id;
    logic [DATA_W-1:0]   data;
    logic [RESP_W-1:0]   resp;
    logic                last;
    logic                poison;
    logic                counted;
    logic [SLOT_W-1:0]   slot;
  } r_beat_t;

  // read trackers
  logic           [   NUM_RD_TRK-1:0]            taken_q;
  logic           [   NUM_RD_TRK-1:0]            live_q;
  logic           [   NUM_RD_TRK-1:0]            burst_q;
  logic           [   NUM_RD_TRK-1:0][ ID_W-1:0] id_q;
  logic           [   NUM_RD_TRK-1:0][LEN_W-1:0] len_q;
  logic           [   NUM_RD_TRK-1:0]            blocked;
  logic                                          free_any;
  logic           [     RD_TRK_W-1:0]            free_idx;
  logic                                          ar_fire;
  logic                                          ar_burst;

  // local burst answers
  logic                                          burst_busy_q;
  logic                                          burst_armed_q;
  logic           [     RD_TRK_W-1:0]            burst_trk_q;
  logic           [        LEN_W-1:0]            burst_beat_q;
  logic           [        LEN_W-1:0]            burst_len_q;
  logic           [         ID_W-1:0]            burst_id_q;
  logic                                          burst_pick_valid;
  logic           [     RD_TRK_W-1:0]            burst_pick_idx;
  logic                                          burst_load;
  logic                                          burst_push;
  logic                                          burst_last;

  // output buffer
  logic                                          rsp_push;
  logic                                          out_push;
  r_beat_t                                       out_push_beat;
  r_beat_t                                       out_head;
  logic           [  R_OUT_CNT_W-1:0]            out_count;
  logic                                          r_fire;
  logic                                          release_valid;
  logic           [     RD_TRK_W-1:0]            release_idx;

  // arrival queue
  smie_req_t                                     arrival_req;
  arrival_entry_t                                arrival_head;
  logic                                          arrival_push;

  // fifo status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          out_push_ready;
  logic                                          arrival_push_ready;
  logic           [ARRIVAL_CNT_W-1:0]            arrival_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // tracker allocation
  smie_ingress_lowest #(
      .NUM(NUM_RD_TRK)
  ) u_free (
      .request(~taken_q),
      .found  (free_any),
      .index  (free_idx)
  );

  assign s_axi_arready = top_ingress_enable && free_any;
  assign ar_fire       = s_axi_arvalid && s_axi_arready;
  assign ar_burst      = (s_axi_arlen != '0);

  // a tracker stays taken after its last beat leaves for the r buffer, until that beat's handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int t = 0; t < NUM_RD_TRK; t++) begin
        if (ar_fire && (free_idx == RD_TRK_W'(t))) begin
          taken_q[t] <= 1'b1;
        end else if (r_fire && out_head.last && (out_head.trk == RD_TRK_W'(t))) begin
          taken_q[t] <= 1'b0;
        end
      end
    end
  end

  // waiting for the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= '0;
      burst_q <= '0;
    end else begin
      for (int t = 0; t < NUM_RD_TRK; t++) begin
        if (ar_fire && (free_idx == RD_TRK_W'(t))) begin
          live_q[t]  <= 1'b1;
          burst_q[t] <= ar_burst;
        end else if (release_valid && (release_idx == RD_TRK_W'(t))) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_RD_TRK; t++) begin
      if (ar_fire && (free_idx == RD_TRK_W'(t))) begin
        id_q[t]  <= s_axi_arid;
        len_q[t] <= s_axi_arlen;
      end
    end
  end

  smie_ingress_order #(
      .NUM(NUM_RD_TRK)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk_live     (live_q),
      .trk_id       (id_q),
      .alloc_valid  (ar_fire),
      .alloc_idx    (free_idx),
      .alloc_id     (s_axi_arid),
      .release_valid(release_valid),
      .release_idx  (release_idx),
      .trk_blocked  (blocked)
  );

  assign ingress_rverify_order_ok = live_q & ~burst_q & ~blocked;
  assign ingress_rverify_room     = (out_count <= R_ROOM_LIMIT) && !burst_busy_q;

  // read arrivals
  assign arrival_push             = ar_fire && !ar_burst;

  always_comb begin
    arrival_req         = '0;
    arrival_req.kind    = OP_READ;
    arrival_req.src     = SRC_W'(PORT);
    arrival_req.axi_id  = s_axi_arid;
    arrival_req.trk     = free_idx;
    arrival_req.slot    = s_axi_aruser;
    arrival_req.line    = s_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
    arrival_req.arrival = optable_ingress_time;
  end

  smie_fifo #(
      .DEPTH(NUM_RD_TRK),
      .WIDTH($bits(arrival_entry_t))
  ) u_arrival (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(arrival_push),
      .push_ready(arrival_push_ready),
      .push_data ({write_arrival_seq, arrival_req}),
      .pop_valid (read_merge_req_valid),
      .pop_ready (merge_read_req_pop),
      .pop_data  (arrival_head),
      .count     (arrival_count)
  );

  assign read_merge_req           = arrival_head.req;
  assign read_merge_writes_before = arrival_head.writes_before;

  // burst reads, one at a time in id order
  smie_ingress_rr #(
      .NUM(NUM_RD_TRK)
  ) u_burst_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (live_q & burst_q & ~blocked),
      .advance    (burst_load),
      .grant_valid(burst_pick_valid),
      .grant_idx  (burst_pick_idx)
  );

  assign burst_load = !burst_busy_q && burst_pick_valid;

  // the port shows no room during a burst, and the beats start one cycle later, after the last
  // verifier response already picked, so that the burst is not interleaved with other ids
  assign burst_push = burst_armed_q && !rverify_ingress_r_valid && (out_count <= R_ROOM_LIMIT);
  assign burst_last = (burst_beat_q == burst_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_busy_q <= 1'b0;
    end else if (burst_load || (burst_push && burst_last)) begin
      burst_busy_q <= burst_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_armed_q <= 1'b0;
    end else begin
      burst_armed_q <= burst_busy_q && !(burst_push && burst_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beat_q <= '0;
    end else if (burst_load || burst_push) begin
      burst_beat_q <= burst_load ? '0 : burst_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_trk_q <= burst_pick_idx;
      burst_len_q <= len_q[burst_pick_idx];
      burst_id_q  <= id_q[burst_pick_idx];
    end
  end

  // response buffer
  assign rsp_push      = rverify_ingress_r_valid;
  assign out_push      = rsp_push || burst_push;
  assign release_valid = rsp_push || (burst_push && burst_last);
  assign release_idx   = rsp_push ? rverify_ingress_r.trk : burst_trk_q;

  always_comb begin
    out_push_beat = '0;
    if (rsp_push) begin
      out_push_beat.trk     = rverify_ingress_r.trk;
      out_push_beat.id      = id_q[rverify_ingress_r.trk];
      out_push_beat.data    = rverify_ingress_r.data;
      out_push_beat.resp    = rverify_ingress_r.resp;
      out_push_beat.last    = 1'b1;
      out_push_beat.poison  = rverify_ingress_r.poison;
      out_push_beat.counted = rverify_ingress_r.counted;
      out_push_beat.slot    = rverify_ingress_r.slot;
    end else begin
      out_push_beat.trk  = burst_trk_q;
      out_push_beat.id   = burst_id_q;
      out_push_beat.resp = RESP_SLVERR;
      out_push_beat.last = burst_last;
    end
  end

  smie_fifo #(
      .DEPTH(R_OUT_DEPTH),
      .WIDTH($bits(r_beat_t))
  ) u_r_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_push_beat),
      .pop_valid (s_axi_rvalid),
      .pop_ready (s_axi_rready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign s_axi_rid   = out_head.id;
  assign s_axi_rdata = out_head.data;
  assign s_axi_rresp = out_head.resp;
  assign s_axi_rlast = out_head.last;
  assign s_axi_ruser = out_head.poison;
  assign r_fire      = s_axi_rvalid && s_axi_rready;

  // counted answers, one cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_top_rdone_valid <= 1'b0;
    end else begin
      ingress_top_rdone_valid <= r_fire && out_head.counted && out_head.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_top_rdone_slot <= '0;
    end else if (r_fire) begin
      ingress_top_rdone_slot <= out_head.slot;
    end
  end

endmodule
