module smie_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SMIE_ASAP7_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_model
    // behavioural model, stands in for the register file macros
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

`ifdef SMIE_ASAP7_MACROS
  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_ADDR_W = BANK_W + MACRO_ADDR_W;
    localparam int unsigned FULL_W = SLICES * MACRO_WIDTH;

    logic [ FULL_ADDR_W-1:0]             wr_full_addr;
    logic [ FULL_ADDR_W-1:0]             rd_full_addr;
    logic [MACRO_ADDR_W-1:0]             wr_word_addr;
    logic [MACRO_ADDR_W-1:0]             rd_word_addr;
    logic [      BANK_W-1:0]             wr_bank;
    logic [      BANK_W-1:0]             rd_bank;
    logic [      FULL_W-1:0]             full_wr_data;
    // slices past WIDTH are padding and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       BANKS-1:0][FULL_W-1:0] bank_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                rd_fresh_q;
    logic [      BANK_W-1:0]             rd_bank_q;
    logic [       WIDTH-1:0]             rd_word;
    logic [       WIDTH-1:0]             rd_hold_q;

    assign wr_full_addr = FULL_ADDR_W'(wr_addr);
    assign rd_full_addr = FULL_ADDR_W'(rd_addr);
    assign wr_word_addr = wr_full_addr[MACRO_ADDR_W-1:0];
    assign rd_word_addr = rd_full_addr[MACRO_ADDR_W-1:0];
    assign wr_bank      = wr_full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign rd_bank      = rd_full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign full_wr_data = FULL_W'(wr_data);

    // macro tiles, every write is a whole word so the bit mask is all ones
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        if (MACRO_DEPTH == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_bank == BANK_W'(b))),
              .waddr_in (wr_word_addr),
              .wdata_in (full_wr_data[s*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_bank == BANK_W'(b))),
              .raddr_in (rd_word_addr),
              .rdata_out(bank_rd_data[b][s*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_bank == BANK_W'(b))),
              .waddr_in (wr_word_addr),
              .wdata_in (full_wr_data[s*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_bank == BANK_W'(b))),
              .raddr_in (rd_word_addr),
              .rdata_out(bank_rd_data[b][s*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read select
    always_ff @(posedge clk) begin
      rd_fresh_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign rd_word = WIDTH'(bank_rd_data[rd_bank_q]);

    // The macro output is not defined after a cycle without a read, so the last
    // word read is held here as the model holds it.
    always_ff @(posedge clk) begin
      if (rd_fresh_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rd_data = rd_fresh_q ? rd_word : rd_hold_q;
  end
`endif

endmodule
