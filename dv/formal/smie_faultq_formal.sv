// In the queue of one domain, a free choice of the solver, a record filed while the queue has
// room is accepted, and one record filed at a free choice is followed until it is popped. It
// must be the head once every record filed before it has been popped, so records are neither
// lost, duplicated nor reordered (smie_faultq_chk a_head_in_order and a_count_exact). A record
// filed to a full queue is dropped, sets OVERFLOW and is counted in the drops, saturating, until
// the next clear (a_drops_exact). Both filing ports, pops and clears of all eight domains are
// free. The assertions on the pointers and the record banks only make the proof inductive.
module smie_faultq_formal
  import smie_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rverify_valid,
    input logic        [DOMAIN_W-1:0] rverify_domain,
    input smie_fault_t                rverify_record,
    input logic                       dnport_valid,
    input logic        [DOMAIN_W-1:0] dnport_domain,
    input smie_fault_t                dnport_record,
    input logic                       pop_valid,
    input logic        [DOMAIN_W-1:0] pop_domain,
    input logic                       clear_valid,
    input logic        [DOMAIN_W-1:0] clear_domain,
    input logic                       watch_start
);

  localparam int unsigned FQ_PTR_W = $clog2(FQ_DEPTH);
  localparam logic [FQ_CNT_W-1:0] FQ_FULL = FQ_CNT_W'(FQ_DEPTH);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  logic                                        reset_q = 1'b1;
  logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] count;
  smie_fault_t [NUM_DOMAINS-1:0]               head;
  logic        [NUM_DOMAINS-1:0]               overflow;
  logic        [NUM_DOMAINS-1:0][  DROP_W-1:0] drops;
  logic        [   DOMAIN_W-1:0]               domain;

  // a free constant, the register starts at any value and keeps it
  always_ff @(posedge clk) begin
    domain <= domain;
  end

  smie_faultq u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rverify_faultq_valid    (rverify_valid),
      .rverify_faultq_domain   (rverify_domain),
      .rverify_faultq_record   (rverify_record),
      .dnport_faultq_valid     (dnport_valid),
      .dnport_faultq_domain    (dnport_domain),
      .dnport_faultq_record    (dnport_record),
      .regs_faultq_pop_valid   (pop_valid),
      .regs_faultq_pop_domain  (pop_domain),
      .regs_faultq_clear_valid (clear_valid),
      .regs_faultq_clear_domain(clear_domain),
      .faultq_regs_count       (count),
      .faultq_regs_head        (head),
      .faultq_regs_overflow    (overflow),
      .faultq_regs_drops       (drops)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
  end

  // the queue of the watched domain as the registers describe it
  logic                rverify_here;
  logic                dnport_here;
  logic                rverify_taken;
  logic                dnport_taken;
  logic                pop_here;
  logic                clear_here;
  logic [         1:0] dropped;
  logic [    DROP_W:0] drops_sum;
  logic [FQ_CNT_W-1:0] count_q;
  logic [  DROP_W-1:0] drops_q;
  logic                overflow_q;

  assign rverify_here  = rverify_valid && (rverify_domain == domain);
  assign dnport_here   = dnport_valid && (dnport_domain == domain);
  assign rverify_taken = rverify_here && (count_q != FQ_FULL);
  assign dnport_taken  = dnport_here && ((count_q + FQ_CNT_W'(rverify_taken)) != FQ_FULL);
  assign pop_here      = pop_valid && (pop_domain == domain) && (count_q != '0);
  assign clear_here    = clear_valid && (clear_domain == domain);
  assign dropped       = 2'(rverify_here && !rverify_taken) + 2'(dnport_here && !dnport_taken);
  assign drops_sum     = (clear_here ? '0 : (DROP_W + 1)'(drops_q)) + (DROP_W + 1)'(dropped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      drops_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      count_q <= count_q - FQ_CNT_W'(pop_here) + FQ_CNT_W'(rverify_taken) + FQ_CNT_W'(dnport_taken);
      if (clear_here || (dropped != '0)) begin
        drops_q    <= drops_sum[DROP_W] ? DROP_MAX : drops_sum[DROP_W-1:0];
        overflow_q <= dropped != '0;
      end
    end
  end

  // the watched record and the records still ahead of it
  logic                       watch_q;
  smie_fault_t                watch_record_q;
  logic        [FQ_CNT_W-1:0] watch_ahead_q;
  logic        [FQ_CNT_W-1:0] count_after_pop;

  assign count_after_pop = count_q - FQ_CNT_W'(pop_here);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q        <= 1'b0;
      watch_record_q <= '0;
      watch_ahead_q  <= '0;
    end else if (!watch_q) begin
      if (watch_start && rverify_taken) begin
        watch_q        <= 1'b1;
        watch_record_q <= rverify_record;
        watch_ahead_q  <= count_after_pop;
      end else if (watch_start && dnport_taken) begin
        watch_q        <= 1'b1;
        watch_record_q <= dnport_record;
        watch_ahead_q  <= count_after_pop + FQ_CNT_W'(rverify_taken);
      end
    end else if (pop_here) begin
      watch_q       <= watch_ahead_q != '0;
      watch_ahead_q <= watch_ahead_q - 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count_q <= FQ_FULL);
      assert (count[domain] == count_q);
      assert (drops[domain] == drops_q);
      assert (overflow[domain] == overflow_q);
      if (watch_q) begin
        assert (watch_ahead_q < count_q);
        if (watch_ahead_q == '0) begin
          assert (head[domain] == watch_record_q);
        end
      end
    end
  end

  // pointers, and the watched record in its bank
  logic        [FQ_PTR_W-1:0] watch_pos;
  logic                       watch_bank;
  smie_fault_t                watch_stored;

  assign watch_pos = FQ_PTR_W'(u_dut.rd_ptr_q[domain] + FQ_PTR_W'(watch_ahead_q));
  assign watch_bank = u_dut.bank_q[domain][watch_pos];
  assign watch_stored = watch_bank ? u_dut.g_bank[1].u_ram.g_model.mem_q[{domain, watch_pos}] :
      u_dut.g_bank[0].u_ram.g_model.mem_q[{domain, watch_pos}];

  always_comb begin
    if (rst_n) begin
      assert (FQ_PTR_W'(u_dut.rd_ptr_q[domain] + FQ_PTR_W'(count_q)) == u_dut.wr_ptr_q[domain]);
      if (watch_q && (watch_ahead_q != '0)) begin
        assert (watch_stored == watch_record_q);
      end
    end
  end

endmodule
