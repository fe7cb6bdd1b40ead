module smie_ram_1r1w_chk #(
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // disable iff samples the asynchronous reset, which is harmless in assertions
  /* verilator lint_off SYNCASYNCNET */

  // The register file macros leave a read of the word written in the same cycle undefined,
  // so no user of the wrapper may issue one.
  a_no_read_of_word_being_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en && wr_addr == rd_addr));

  /* verilator lint_on SYNCASYNCNET */

endmodule
