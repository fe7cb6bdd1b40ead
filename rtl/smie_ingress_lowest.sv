module smie_ingress_lowest #(
    parameter  int unsigned NUM   = 32,
    localparam int unsigned IDX_W = $clog2(NUM)
) (
    input  logic [  NUM-1:0] request,
    output logic             found,
    output logic [IDX_W-1:0] index
);

  logic [NUM-1:0] first;

  function automatic logic [NUM-1:0] below_mask(input int unsigned position);
    logic [NUM-1:0] mask;
    for (int t = 0; t < NUM; t++) begin
      mask[t] = (t < position);
    end
    return mask;
  endfunction

  function automatic logic [NUM-1:0] index_bit_mask(input int unsigned index_bit);
    logic [NUM-1:0] mask;
    for (int t = 0; t < NUM; t++) begin
      mask[t] = ((t >> index_bit) & 1) != 0;
    end
    return mask;
  endfunction

  // reductions over constant masks, so that every bit is a balanced tree even without restructuring
  always_comb begin
    for (int t = 0; t < NUM; t++) begin
      first[t] = request[t] && !(|(request & below_mask(t)));
    end
    for (int b = 0; b < IDX_W; b++) begin
      index[b] = |(first & index_bit_mask(b));
    end
  end

  assign found = |request;

endmodule
