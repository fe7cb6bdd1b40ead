module smie_rverify_pick
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // entries of the port
    input logic [NUM_RD_TRK-1:0] entry_ready,
    input logic [NUM_RD_TRK-1:0] entry_first,
    input logic [NUM_RD_TRK-1:0] entry_refused,

    // ingress state of the port
    input logic [NUM_RD_TRK-1:0] order_ok,
    input logic                  room,

    // fresh line of the port
    input logic                fresh_valid,
    input logic [RD_TRK_W-1:0] fresh_trk,

    // buffer grant of the bank
    output logic                rbuf_ask,
    output logic [RD_TRK_W-1:0] rbuf_trk,
    input  logic                rbuf_grant,

    // final pick
    output logic                pick_valid,
    output logic                pick_read,
    output logic                pick_bypass,
    output logic                pick_refuse,
    output logic [RD_TRK_W-1:0] pick_trk
);

  // candidates
  logic [NUM_RD_TRK-1:0] entry_eligible;
  logic [NUM_RD_TRK-1:0] first_eligible;
  logic [NUM_RD_TRK-1:0] verified_eligible;
  logic [NUM_RD_TRK-1:0] refuse_eligible;
  logic                  has_first;
  logic                  has_verified;
  logic                  has_refuse;
  logic                  fresh_eligible;
  logic [  RD_TRK_W-1:0] refuse_trk;

  assign entry_eligible    = entry_ready & order_ok & {NUM_RD_TRK{room}};
  assign first_eligible    = entry_eligible & entry_first;
  assign verified_eligible = entry_eligible & ~entry_refused;
  assign refuse_eligible   = entry_eligible & entry_refused;
  assign has_first         = |first_eligible;
  assign fresh_eligible    = fresh_valid && order_ok[fresh_trk] && room;

  // Verified entries of both marks share one turn, so that lines re-marked in the grant cycles of
  // the port cannot hold back an entry without the mark. The mark only decides whether the port
  // asks for the buffer ahead of its fresh line.
  smie_ingress_rr #(
      .NUM(NUM_RD_TRK)
  ) u_verified_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (verified_eligible),
      .advance    (rbuf_grant),
      .grant_valid(has_verified),
      .grant_idx  (rbuf_trk)
  );

  smie_ingress_rr #(
      .NUM(NUM_RD_TRK)
  ) u_refuse_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (refuse_eligible),
      .advance    (pick_refuse),
      .grant_valid(has_refuse),
      .grant_idx  (refuse_trk)
  );

  // own pick
  assign rbuf_ask = has_first || (has_verified && !fresh_eligible);

  // final pick, a port passed over takes its fresh line or else a refusal
  assign pick_read = rbuf_grant;
  assign pick_bypass = fresh_eligible && !rbuf_grant;
  assign pick_refuse = has_refuse && !fresh_eligible && !rbuf_grant;
  assign pick_valid = pick_read || pick_bypass || pick_refuse;

  always_comb begin
    if (pick_read) begin
      pick_trk = rbuf_trk;
    end else if (pick_refuse) begin
      pick_trk = refuse_trk;
    end else begin
      pick_trk = fresh_trk;
    end
  end

endmodule
