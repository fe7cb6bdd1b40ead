module smie_ingress_rr #(
    parameter  int unsigned NUM   = 16,
    localparam int unsigned IDX_W = $clog2(NUM)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [  NUM-1:0] request,
    input  logic             advance,
    output logic             grant_valid,
    output logic [IDX_W-1:0] grant_idx
);

  logic [IDX_W-1:0] last_q;
  logic [  NUM-1:0] upper_mask;
  logic             upper_any;
  logic [IDX_W-1:0] upper_idx;
  logic [IDX_W-1:0] lower_idx;

  // requests above the last grant first, then from the bottom
  always_comb begin
    for (int t = 0; t < NUM; t++) begin
      upper_mask[t] = (IDX_W'(t) > last_q);
    end
  end

  smie_ingress_lowest #(
      .NUM(NUM)
  ) u_upper (
      .request(request & upper_mask),
      .found  (upper_any),
      .index  (upper_idx)
  );

  smie_ingress_lowest #(
      .NUM(NUM)
  ) u_lower (
      .request(request),
      .found  (grant_valid),
      .index  (lower_idx)
  );

  assign grant_idx = upper_any ? upper_idx : lower_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (advance && grant_valid) begin
      last_q <= grant_idx;
    end
  end

endmodule
