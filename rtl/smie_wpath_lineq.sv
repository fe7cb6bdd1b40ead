module smie_wpath_lineq #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned OUT_DEPTH = 3,
    localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic [CNT_W-1:0] ram_count
);

  logic [    PTR_W-1:0] wr_ptr_q;
  logic [    PTR_W-1:0] rd_ptr_q;
  logic [    CNT_W-1:0] ram_count_q;
  logic                 read_issue;
  logic                 read_pending_q;
  logic [    WIDTH-1:0] ram_rd_data;
  // the prefetch counts the read in flight, so the output stage is never full on a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_CNT_W-1:0] out_count;
  logic [  OUT_CNT_W:0] out_used;

  // storage
  smie_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (read_issue),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // prefetch into the output stage while it has room for the read in flight
  assign out_used   = (OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(read_pending_q);
  assign read_issue = (ram_count_q != '0) && (out_used < (OUT_CNT_W + 1)'(OUT_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_valid) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (read_issue) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (push_valid != read_issue) begin
      ram_count_q <= push_valid ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
    end
  end

  // output stage
  smie_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(WIDTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pending_q),
      .push_ready(out_push_ready),
      .push_data (ram_rd_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (out_count)
  );

  assign ram_count = ram_count_q;

endmodule
