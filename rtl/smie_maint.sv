module smie_maint
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] optable_maint_time,

    // clients
    input  logic      search_maint_req_valid,
    input  smie_req_t search_maint_req,
    output logic      maint_search_req_ready,
    input  logic      init_maint_req_valid,
    input  smie_req_t init_maint_req,
    output logic      maint_init_req_ready,
    input  logic      scrub_maint_req_valid,
    input  smie_req_t scrub_maint_req,
    output logic      maint_scrub_req_ready,

    // source 4 of the op table
    output logic      maint_optable_req_valid,
    output smie_req_t maint_optable_req,
    input  logic      optable_maint_req_ready,

    // slots with a request not yet taken by the op table, for the release query
    output logic [NUM_SLOTS-1:0] maint_optable_slot_pending
);

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned CLIENT_SEARCH = 0;
  localparam int unsigned CLIENT_INIT = 1;
  localparam int unsigned CLIENT_SCRUB = 2;

  logic      [NUM_CLIENTS-1:0] client_valid;
  smie_req_t [NUM_CLIENTS-1:0] client_req;
  logic      [NUM_CLIENTS-1:0] client_grant;
  logic      [NUM_CLIENTS-1:0] rr_last_q;
  logic                        slot_free;
  logic                        slot_load;
  smie_req_t                   slot_req;

  assign client_valid[CLIENT_SEARCH] = search_maint_req_valid;
  assign client_valid[CLIENT_INIT]   = init_maint_req_valid;
  assign client_valid[CLIENT_SCRUB]  = scrub_maint_req_valid;
  assign client_req[CLIENT_SEARCH]   = search_maint_req;
  assign client_req[CLIENT_INIT]     = init_maint_req;
  assign client_req[CLIENT_SCRUB]    = scrub_maint_req;

  // round robin after the client served last
  always_comb begin
    client_grant = '0;
    for (int unsigned step = 1; step <= NUM_CLIENTS; step++) begin
      for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
        if ((client_grant == '0) && client_valid[client]
            && rr_last_q[(client + NUM_CLIENTS - step) % NUM_CLIENTS]) begin
          client_grant[client] = 1'b1;
        end
      end
    end
  end

  assign slot_free = !maint_optable_req_valid || optable_maint_req_ready;
  assign slot_load = slot_free && (client_valid != '0);

  assign maint_search_req_ready = slot_load && client_grant[CLIENT_SEARCH];
  assign maint_init_req_ready   = slot_load && client_grant[CLIENT_INIT];
  assign maint_scrub_req_ready  = slot_load && client_grant[CLIENT_SCRUB];

  // the request arrives in the cycle of its client handshake
  always_comb begin
    slot_req = '0;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      if (client_grant[client]) begin
        slot_req = client_req[client];
      end
    end
    slot_req.src     = SRC_W'(SRC_MAINT);
    slot_req.axi_id  = '0;
    slot_req.arrival = optable_maint_time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_optable_req_valid <= 1'b0;
      rr_last_q               <= NUM_CLIENTS'(1) << (NUM_CLIENTS - 1);
    end else begin
      if (slot_free) begin
        maint_optable_req_valid <= slot_load;
      end
      if (slot_load) begin
        rr_last_q <= client_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      maint_optable_req <= slot_req;
    end
  end

  // requests of the clients and of the output register
  always_comb begin
    maint_optable_slot_pending = '0;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      if (client_valid[client]) begin
        maint_optable_slot_pending[client_req[client].slot] = 1'b1;
      end
    end
    if (maint_optable_req_valid) begin
      maint_optable_slot_pending[maint_optable_req.slot] = 1'b1;
    end
  end

endmodule
