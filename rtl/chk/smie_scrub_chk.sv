// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_scrub_chk
  import smie_pkg::*;
#(
    parameter int unsigned MAX_READS_IN_FLIGHT = 8,
    parameter int unsigned INFLIGHT_W = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_scrub_enable,
    input logic      [SCRUB_INTERVAL_W-1:0] regs_scrub_interval,
    input logic                             scrub_maint_req_valid,
    input smie_req_t                        scrub_maint_req,
    input logic                             maint_scrub_req_ready,
    input logic      [     NUM_DOMAINS-1:0] region_live,
    input logic      [        DOMAIN_W-1:0] pick,
    input logic                             req_load,
    input logic                             req_fire,
    input logic                             end_mac,
    input logic                             end_refuse,
    input logic      [      INFLIGHT_W-1:0] inflight_q,
    input logic      [       NUM_SLOTS-1:0] keystore_scrub_slot_closing,
    input logic      [       NUM_SLOTS-1:0] closing_recent
);

  // handshake
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_maint_req_valid && !maint_scrub_req_ready
    |=> scrub_maint_req_valid && $stable(
      scrub_maint_req
  ));

  a_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_maint_req_valid |-> scrub_maint_req.kind == OP_SCRUB);

  // reads in flight
  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q <= INFLIGHT_W'(MAX_READS_IN_FLIGHT));

  a_inflight_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_mac || end_refuse |-> inflight_q >= INFLIGHT_W'(end_mac) + INFLIGHT_W'(end_refuse));

  // a new read only while enabled, from a live region
  a_load_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_load |-> regs_scrub_enable && region_live[pick]);

  // a new request waits at least the interval since the last one was taken or since enable
  localparam logic [SCRUB_INTERVAL_W-1:0] ONE = SCRUB_INTERVAL_W'(1);

  logic [SCRUB_INTERVAL_W-1:0] since_q;
  logic [SCRUB_INTERVAL_W-1:0] needed_q;
  logic                        offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q  <= '0;
      needed_q <= ONE;
      offer_q  <= 1'b0;
    end else begin
      offer_q <= req_load;
      if (!regs_scrub_enable) begin
        since_q  <= '0;
        needed_q <= (regs_scrub_interval == '0) ? ONE : regs_scrub_interval;
      end else if (req_fire) begin
        since_q  <= ONE;
        needed_q <= (regs_scrub_interval == '0) ? ONE : regs_scrub_interval;
      end else if (since_q != '1) begin
        since_q <= since_q + ONE;
      end
    end
  end

  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) offer_q |-> since_q >= needed_q);

  // a release drops its regions from the cycle it is seen
  a_closing_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (keystore_scrub_slot_closing & ~closing_recent) == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
