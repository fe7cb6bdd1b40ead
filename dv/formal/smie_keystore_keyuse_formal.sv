// The key-use count of a slot equals the key uses of that slot begun and not yet ended, two
// cycles after the events, so a count of zero seen by the key store means that no granted
// operation picked before the previous cycle still uses the old key (smie_keystore_chk
// a_keyuse_exact). A use begins at a normal pick and ends at the upstream R handshake of a read
// or at the last MAC output of any other kind. The slot is a free choice of the solver. The
// harness ends only uses that have begun, in an earlier cycle or the same one, which
// smie_keystore_chk checks as a_keyuse_ends_begun.
module smie_keystore_keyuse_formal
  import smie_pkg::*;
#(
    parameter  int unsigned KEYUSE_W = 10,
    localparam int unsigned EVENT_W  = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      pick_valid,
    input logic          [   SLOT_W-1:0]             pick_slot,
    input logic                                      pick_refuse,
    input logic                                      mac_valid,
    input smie_mac_out_t                             mac_out,
    input logic          [NUM_PORTS-1:0]             rdone_valid,
    input logic          [NUM_PORTS-1:0][SLOT_W-1:0] rdone_slot
);

  localparam logic [KEYUSE_W-1:0] USES_MAX = '1;

  logic                               reset_q = 1'b1;
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] count;

  logic [   SLOT_W-1:0]               watch_slot;

  // a free constant, the register starts at any value and keeps it
  always_ff @(posedge clk) begin
    watch_slot <= watch_slot;
  end

  smie_keystore_keyuse #(
      .KEYUSE_W(KEYUSE_W)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .arb_keyuse_pick_valid     (pick_valid),
      .arb_keyuse_pick_slot      (pick_slot),
      .arb_keyuse_pick_refuse    (pick_refuse),
      .mac_keyuse_out_valid      (mac_valid),
      .mac_keyuse_out            (mac_out),
      .ingress_keyuse_rdone_valid(rdone_valid),
      .ingress_keyuse_rdone_slot (rdone_slot),
      .keyuse_keystore_count     (count)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  // begins and ends of the watched slot in this cycle
  logic               mac_last;
  logic               begins;
  logic [EVENT_W-1:0] ends;

  always_comb begin
    case (mac_out.ctx.kind)
      OP_WRITE, OP_INIT, OP_WBACK, OP_SCRUB, OP_RAW: mac_last = 1'b1;
      OP_PWRITE: begin
        mac_last = mac_out.merged || !mac_out.tag_equal || !mac_out.gen_ok || mac_out.dn_err;
      end
      default: mac_last = 1'b0;
    endcase
    begins = pick_valid && !pick_refuse && (pick_slot == watch_slot);
    ends   = EVENT_W'(mac_valid && mac_last && (mac_out.ctx.slot == watch_slot));
    for (int p = 0; p < NUM_PORTS; p++) begin
      ends += EVENT_W'(rdone_valid[p] && (rdone_slot[p] == watch_slot));
    end
  end

  // uses of the watched slot, after the events of the last cycle and of the one before
  logic [KEYUSE_W-1:0] uses_q;
  logic [KEYUSE_W-1:0] uses_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uses_q      <= '0;
      uses_prev_q <= '0;
    end else begin
      uses_q      <= uses_q + KEYUSE_W'(begins) - KEYUSE_W'(ends);
      uses_prev_q <= uses_q;
    end
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    if (mac_valid) begin
      assume (mac_out.ctx.kind inside {OP_READ, OP_WRITE, OP_PWRITE, OP_INIT, OP_SCRUB, OP_RAW, OP_WBACK});
    end
    assume (KEYUSE_W'(ends) <= uses_q + KEYUSE_W'(begins));
    assume (uses_q != USES_MAX);
  end

  always_comb begin
    if (rst_n) begin
      assert (count[watch_slot] == uses_prev_q);
    end
  end

endmodule
