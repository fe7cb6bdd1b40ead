module smie_keystore_keyuse
  import smie_pkg::*;
#(
    parameter int unsigned KEYUSE_W = 10
) (
    input logic clk,
    input logic rst_n,

    // key use events
    input logic                                      arb_keyuse_pick_valid,
    input logic          [   SLOT_W-1:0]             arb_keyuse_pick_slot,
    input logic                                      arb_keyuse_pick_refuse,
    input logic                                      mac_keyuse_out_valid,
    // only the context and the check results decide a last key use
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t                             mac_keyuse_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NUM_PORTS-1:0]             ingress_keyuse_rdone_valid,
    input logic          [NUM_PORTS-1:0][SLOT_W-1:0] ingress_keyuse_rdone_slot,

    // counts, one per slot
    output logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] keyuse_keystore_count
);

  localparam int unsigned NUM_DEC = NUM_PORTS + 1;
  localparam int unsigned DEC_CNT_W = $clog2(NUM_DEC + 1);

  logic                               inc_valid_s0;
  logic                               mac_last_use_s0;
  logic                               inc_valid_q;
  logic [   SLOT_W-1:0]               inc_slot_q;
  logic [  NUM_DEC-1:0]               dec_valid_q;
  logic [  NUM_DEC-1:0][  SLOT_W-1:0] dec_slot_q;
  logic [NUM_SLOTS-1:0][KEYUSE_W-1:0] count_q;

  // last key use at the mac output
  always_comb begin
    case (mac_keyuse_out.ctx.kind)
      OP_WRITE, OP_INIT, OP_WBACK, OP_SCRUB, OP_RAW: mac_last_use_s0 = 1'b1;
      OP_PWRITE: begin
        mac_last_use_s0 = mac_keyuse_out.merged
            || !(mac_keyuse_out.tag_equal && mac_keyuse_out.gen_ok && !mac_keyuse_out.dn_err);
      end
      default: mac_last_use_s0 = 1'b0;
    endcase
  end

  assign inc_valid_s0 = arb_keyuse_pick_valid && !arb_keyuse_pick_refuse;

  // event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      dec_valid_q <= '0;
    end else begin
      inc_valid_q <= inc_valid_s0;
      dec_valid_q <= {mac_keyuse_out_valid && mac_last_use_s0, ingress_keyuse_rdone_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (inc_valid_s0) begin
      inc_slot_q <= arb_keyuse_pick_slot;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rdone_slot
    always_ff @(posedge clk) begin
      if (ingress_keyuse_rdone_valid[p]) begin
        dec_slot_q[p] <= ingress_keyuse_rdone_slot[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mac_keyuse_out_valid) begin
      dec_slot_q[NUM_PORTS] <= mac_keyuse_out.ctx.slot;
    end
  end

  // per slot update
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic                 slot_inc;
    logic [DEC_CNT_W-1:0] slot_dec;

    always_comb begin
      slot_inc = inc_valid_q && (inc_slot_q == SLOT_W'(s));
      slot_dec = '0;
      for (int e = 0; e < NUM_DEC; e++) begin
        slot_dec += DEC_CNT_W'(dec_valid_q[e] && (dec_slot_q[e] == SLOT_W'(s)));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[s] <= '0;
      end else if (slot_inc || (slot_dec != '0)) begin
        count_q[s] <= count_q[s] + KEYUSE_W'(slot_inc) - KEYUSE_W'(slot_dec);
      end
    end
  end

  assign keyuse_keystore_count = count_q;

endmodule
