module smie_scrub
  import smie_pkg::*;
#(
    parameter int unsigned MAX_READS_IN_FLIGHT = 8,
    localparam int unsigned INFLIGHT_W = $clog2(MAX_READS_IN_FLIGHT + 1)
) (
    input logic clk,
    input logic rst_n,

    // regions, one per domain, and patrol control
    input logic                                   regs_scrub_cmd_valid,
    input smie_range_cmd_t                        regs_scrub_cmd,
    input logic                                   regs_scrub_enable,
    input logic            [SCRUB_INTERVAL_W-1:0] regs_scrub_interval,

    // slot state
    input logic [NUM_SLOTS-1:0] keystore_scrub_slot_closing,

    // scrub reads
    output logic      scrub_maint_req_valid,
    output smie_req_t scrub_maint_req,
    input  logic      maint_scrub_req_ready,

    // ends of scrub reads, only kind and source are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          mac_out_valid,
    input smie_mac_out_t mac_out,
    input logic          optable_refuse_valid,
    input smie_ctx_t     optable_refuse
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [LINE_W-1:0]  base;
    logic [LINES_W-1:0] lines;
    logic [LINES_W-1:0] cursor;
  } smie_scrub_region_t;

  // regions
  smie_scrub_region_t [     NUM_DOMAINS-1:0] region_q;
  logic               [     NUM_DOMAINS-1:0] region_live;
  logic               [       NUM_SLOTS-1:0] closing_d1_q;
  logic               [       NUM_SLOTS-1:0] closing_d2_q;
  logic               [       NUM_SLOTS-1:0] closing_recent;

  // turn over the domains
  logic               [        DOMAIN_W-1:0] turn_q;
  logic               [        DOMAIN_W-1:0] pick;
  logic               [          SLOT_W-1:0] pick_slot;
  logic               [          LINE_W-1:0] pick_line;

  // interval
  logic               [SCRUB_INTERVAL_W-1:0] interval_cycles;
  logic               [SCRUB_INTERVAL_W-1:0] gap_q;
  logic                                      gap_over;

  // requests and reads in flight
  logic                                      req_valid_q;
  logic                                      req_fire;
  logic                                      req_load;
  logic               [      INFLIGHT_W-1:0] inflight_q;
  logic                                      end_mac;
  logic                                      end_refuse;

  // The register block checks the owner of a new region two cycles before the region is
  // written, so a release seen in the last three cycles also drops it.
  assign closing_recent = keystore_scrub_slot_closing | closing_d1_q | closing_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_d1_q <= '0;
      closing_d2_q <= '0;
    end else begin
      closing_d1_q <= keystore_scrub_slot_closing;
      closing_d2_q <= closing_d1_q;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_region
    logic cmd_here;
    logic [LINES_W-1:0] cursor_next;

    assign cmd_here       = regs_scrub_cmd_valid && (regs_scrub_cmd.page == DOMAIN_W'(d));
    assign region_live[d] = region_q[d].valid && !closing_recent[region_q[d].slot];
    assign cursor_next    = region_q[d].cursor + LINES_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        region_q[d] <= '0;
      end else if (cmd_here) begin
        region_q[d].valid  <= (regs_scrub_cmd.lines != '0);
        region_q[d].slot   <= regs_scrub_cmd.slot;
        region_q[d].base   <= regs_scrub_cmd.base;
        region_q[d].lines  <= regs_scrub_cmd.lines;
        region_q[d].cursor <= '0;
      end else if (region_q[d].valid && !region_live[d]) begin
        region_q[d].valid <= 1'b0;
      end else if (req_load && (pick == DOMAIN_W'(d))) begin
        region_q[d].cursor <= (cursor_next == region_q[d].lines) ? '0 : cursor_next;
      end
    end
  end

  // first live region at or after the turn
  always_comb begin
    pick = turn_q;
    for (int i = NUM_DOMAINS - 1; i >= 0; i--) begin
      if (region_live[turn_q+DOMAIN_W'(i)]) begin
        pick = turn_q + DOMAIN_W'(i);
      end
    end
    pick_slot = region_q[pick].slot;
    pick_line = region_q[pick].base + LINE_W'(region_q[pick].cursor);
  end

  // The interval runs from the cycle in which the maintenance source takes a read, so a read
  // that waits delays the later ones and none is made up. An interval of 0 acts as 1.
  assign interval_cycles = (regs_scrub_interval == '0) ? SCRUB_INTERVAL_W'(1) : regs_scrub_interval;
  assign gap_over = req_valid_q ? (req_fire && (interval_cycles == SCRUB_INTERVAL_W'(1)))
                                : (gap_q <= SCRUB_INTERVAL_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (!regs_scrub_enable) begin
      gap_q <= interval_cycles;
    end else if (req_fire) begin
      gap_q <= interval_cycles - SCRUB_INTERVAL_W'(1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - SCRUB_INTERVAL_W'(1);
    end
  end

  // scrub read requests, held until the maintenance source takes them
  assign req_fire = req_valid_q && maint_scrub_req_ready;
  assign req_load = regs_scrub_enable && (region_live != '0) && gap_over
      && (inflight_q + INFLIGHT_W'(req_fire) < INFLIGHT_W'(MAX_READS_IN_FLIGHT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      turn_q      <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      turn_q      <= pick + DOMAIN_W'(1);
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_maint_req <= '0;
    end else if (req_load) begin
      scrub_maint_req      <= '0;
      scrub_maint_req.kind <= OP_SCRUB;
      scrub_maint_req.slot <= pick_slot;
      scrub_maint_req.line <= pick_line;
    end
  end

  assign scrub_maint_req_valid = req_valid_q;

  // a read ends at the mac output or at its refusal
  assign end_mac = mac_out_valid && (mac_out.ctx.kind == OP_SCRUB)
      && (mac_out.ctx.src == SRC_W'(SRC_MAINT));
  assign end_refuse = optable_refuse_valid && (optable_refuse.kind == OP_SCRUB)
      && (optable_refuse.src == SRC_W'(SRC_MAINT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (req_fire || end_mac || end_refuse) begin
      inflight_q <= inflight_q + INFLIGHT_W'(req_fire) - INFLIGHT_W'(end_mac)
          - INFLIGHT_W'(end_refuse);
    end
  end

endmodule
