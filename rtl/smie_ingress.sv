module smie_ingress
  import smie_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              top_ingress_enable,
    input logic [TIME_W-1:0] optable_ingress_time,

    // axi4 slave
    input  logic [  ID_W-1:0] s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [ LEN_W-1:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic [SLOT_W-1:0] s_axi_awuser,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [STRB_W-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [RESP_W-1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    input  logic [  ID_W-1:0] s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [ LEN_W-1:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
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

    // arrivals
    output logic                   ingress_optable_req_valid,
    output smie_req_t              ingress_optable_req,
    input  logic                   optable_ingress_req_ready,
    output logic                   ingress_optable_next_valid,
    output logic      [TIME_W-1:0] ingress_optable_next_time,

    // write data beats
    output logic                ingress_wpath_wbeat_valid,
    output logic [WR_TRK_W-1:0] ingress_wpath_wbeat_trk,
    output logic [  DATA_W-1:0] ingress_wpath_wbeat_data,
    output logic [  STRB_W-1:0] ingress_wpath_wbeat_strb,
    input  logic                wpath_ingress_wbeat_ready,

    // read responses
    output logic      [NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    output logic                       ingress_rverify_room,
    input  logic                       rverify_ingress_r_valid,
    input  smie_rsp_t                  rverify_ingress_r,

    // write responses, mac path and refusal path
    input logic        wpath_ingress_bmac_valid,
    input smie_bresp_t wpath_ingress_bmac,
    input logic        wpath_ingress_bref_valid,
    input smie_bresp_t wpath_ingress_bref,

    // upstream answers of counted operations
    output logic              ingress_top_rdone_valid,
    output logic [SLOT_W-1:0] ingress_top_rdone_slot,
    output logic              ingress_top_bdone_valid,
    output logic [SLOT_W-1:0] ingress_top_bdone_slot
);

  localparam int unsigned WRITE_SEQ_W = WR_TRK_W + 1;

  smie_req_t                   read_merge_req;
  logic      [WRITE_SEQ_W-1:0] read_merge_writes_before;
  logic      [WRITE_SEQ_W-1:0] write_merge_seq;
  logic      [WRITE_SEQ_W-1:0] write_arrival_seq;
  smie_req_t                   write_merge_req;
  logic                        read_merge_req_valid;
  logic                        write_merge_req_valid;
  logic                        merge_read_req_pop;
  logic                        merge_write_req_pop;
  logic                        merge_take_write;
  logic                        merge_req_valid;
  smie_req_t                   merge_req;
  logic                        merge_out_ready;
  logic                        merge_out_push;
  logic                        out_pop;
  logic                        out_head_valid_q;
  smie_req_t                   out_head_q;
  logic                        out_second_valid_q;
  smie_req_t                   out_second_q;
  logic                        port_open_q;
  logic                        port_enable;

  // size, burst type and wlast carry no information for single-line requests
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        unused_axi_fields;
  assign unused_axi_fields = ^{s_axi_awsize, s_axi_awburst, s_axi_arsize, s_axi_arburst,
                               s_axi_wlast};
  /* verilator lint_on UNUSEDSIGNAL */

  // the port stays closed while the block is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  assign port_enable = top_ingress_enable && port_open_q;

  smie_ingress_rd #(
      .PORT (PORT),
      .SEQ_W(WRITE_SEQ_W)
  ) u_rd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .top_ingress_enable      (port_enable),
      .optable_ingress_time    (optable_ingress_time),
      .s_axi_arid              (s_axi_arid),
      .s_axi_araddr            (s_axi_araddr),
      .s_axi_arlen             (s_axi_arlen),
      .s_axi_aruser            (s_axi_aruser),
      .s_axi_arvalid           (s_axi_arvalid),
      .s_axi_arready           (s_axi_arready),
      .s_axi_rid               (s_axi_rid),
      .s_axi_rdata             (s_axi_rdata),
      .s_axi_rresp             (s_axi_rresp),
      .s_axi_rlast             (s_axi_rlast),
      .s_axi_ruser             (s_axi_ruser),
      .s_axi_rvalid            (s_axi_rvalid),
      .s_axi_rready            (s_axi_rready),
      .read_merge_req_valid    (read_merge_req_valid),
      .read_merge_req          (read_merge_req),
      .read_merge_writes_before(read_merge_writes_before),
      .write_arrival_seq       (write_arrival_seq),
      .merge_read_req_pop      (merge_read_req_pop),
      .ingress_rverify_order_ok(ingress_rverify_order_ok),
      .ingress_rverify_room    (ingress_rverify_room),
      .rverify_ingress_r_valid (rverify_ingress_r_valid),
      .rverify_ingress_r       (rverify_ingress_r),
      .ingress_top_rdone_valid (ingress_top_rdone_valid),
      .ingress_top_rdone_slot  (ingress_top_rdone_slot)
  );

  smie_ingress_wr #(
      .PORT (PORT),
      .SEQ_W(WRITE_SEQ_W)
  ) u_wr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ingress_enable       (port_enable),
      .optable_ingress_time     (optable_ingress_time),
      .s_axi_awid               (s_axi_awid),
      .s_axi_awaddr             (s_axi_awaddr),
      .s_axi_awlen              (s_axi_awlen),
      .s_axi_awuser             (s_axi_awuser),
      .s_axi_awvalid            (s_axi_awvalid),
      .s_axi_awready            (s_axi_awready),
      .s_axi_wdata              (s_axi_wdata),
      .s_axi_wstrb              (s_axi_wstrb),
      .s_axi_wvalid             (s_axi_wvalid),
      .s_axi_wready             (s_axi_wready),
      .s_axi_bid                (s_axi_bid),
      .s_axi_bresp              (s_axi_bresp),
      .s_axi_bvalid             (s_axi_bvalid),
      .s_axi_bready             (s_axi_bready),
      .write_merge_req_valid    (write_merge_req_valid),
      .write_merge_req          (write_merge_req),
      .write_merge_seq          (write_merge_seq),
      .write_arrival_seq        (write_arrival_seq),
      .merge_write_req_pop      (merge_write_req_pop),
      .ingress_wpath_wbeat_valid(ingress_wpath_wbeat_valid),
      .ingress_wpath_wbeat_trk  (ingress_wpath_wbeat_trk),
      .ingress_wpath_wbeat_data (ingress_wpath_wbeat_data),
      .ingress_wpath_wbeat_strb (ingress_wpath_wbeat_strb),
      .wpath_ingress_wbeat_ready(wpath_ingress_wbeat_ready),
      .wpath_ingress_bmac_valid (wpath_ingress_bmac_valid),
      .wpath_ingress_bmac       (wpath_ingress_bmac),
      .wpath_ingress_bref_valid (wpath_ingress_bref_valid),
      .wpath_ingress_bref       (wpath_ingress_bref),
      .ingress_top_bdone_valid  (ingress_top_bdone_valid),
      .ingress_top_bdone_slot   (ingress_top_bdone_slot)
  );

  // a queued write is older than the read head unless it is the first write after that read, and
  // writes of the read's own cycle count as earlier
  assign merge_take_write = write_merge_req_valid
                            && (!read_merge_req_valid || (write_merge_seq != read_merge_writes_before));

  assign merge_req_valid = read_merge_req_valid || write_merge_req_valid;
  assign merge_req = merge_take_write ? write_merge_req : read_merge_req;
  assign merge_write_req_pop = merge_out_ready && merge_take_write;
  assign merge_read_req_pop = merge_out_ready && read_merge_req_valid && !merge_take_write;

  // Two-entry output queue of registers, so that the op table merge starts from flops. The
  // second entry and the queue heads behind it give the next arrival of the port.
  assign merge_out_ready = !out_second_valid_q;
  assign merge_out_push = merge_req_valid && merge_out_ready;
  assign out_pop = out_head_valid_q && optable_ingress_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_valid_q   <= 1'b0;
      out_second_valid_q <= 1'b0;
    end else begin
      if (!out_head_valid_q || out_pop) begin
        out_head_valid_q <= out_second_valid_q || merge_out_push;
      end
      out_second_valid_q <= out_second_valid_q ? !out_pop :
          (merge_out_push && out_head_valid_q && !out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!out_head_valid_q || out_pop) begin
      out_head_q <= out_second_valid_q ? out_second_q : merge_req;
    end
    if (merge_out_push && out_head_valid_q && !out_pop) begin
      out_second_q <= merge_req;
    end
  end

  assign ingress_optable_req_valid  = out_head_valid_q;
  assign ingress_optable_req        = out_head_q;
  assign ingress_optable_next_valid = out_second_valid_q || merge_req_valid;
  assign ingress_optable_next_time  = out_second_valid_q ? out_second_q.arrival : merge_req.arrival;

endmodule
