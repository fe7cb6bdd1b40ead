module smie_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SMIE_ASAP7_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_model
    // behavioural model, stands in for the one-port macro
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en && wr_en) begin
        mem_q[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_data <= mem_q[addr];
      end
    end
  end

`ifdef SMIE_ASAP7_MACROS
  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 64;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDR_W = 6;
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_ADDR_W = BANK_W + MACRO_ADDR_W;
    localparam int unsigned FULL_W = SLICES * MACRO_WIDTH;

    logic [ FULL_ADDR_W-1:0]             full_addr;
    logic [MACRO_ADDR_W-1:0]             word_addr;
    logic [      BANK_W-1:0]             bank;
    logic [      FULL_W-1:0]             full_wr_data;
    // slices past WIDTH are padding and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       BANKS-1:0][FULL_W-1:0] bank_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                read;
    logic                                rd_fresh_q;
    logic [      BANK_W-1:0]             rd_bank_q;
    logic [       WIDTH-1:0]             rd_word;
    logic [       WIDTH-1:0]             rd_hold_q;

    assign full_addr    = FULL_ADDR_W'(addr);
    assign word_addr    = full_addr[MACRO_ADDR_W-1:0];
    assign bank         = full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign full_wr_data = FULL_W'(wr_data);
    assign read         = en && !wr_en;

    // macro tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en && (bank == BANK_W'(b))),
            .we_in  (wr_en),
            .addr_in(word_addr),
            .wd_in  (full_wr_data[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (bank_rd_data[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // read select
    always_ff @(posedge clk) begin
      rd_fresh_q <= read;
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rd_bank_q <= bank;
      end
    end

    assign rd_word = WIDTH'(bank_rd_data[rd_bank_q]);

    // The macro output changes on a write and is not defined after an idle cycle,
    // so the last word read is held here as the model holds it.
    always_ff @(posedge clk) begin
      if (rd_fresh_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rd_data = rd_fresh_q ? rd_word : rd_hold_q;
  end
`endif

endmodule
