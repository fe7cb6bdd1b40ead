module smie_faultq
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // filing ports
    input logic                       rverify_faultq_valid,
    input logic        [DOMAIN_W-1:0] rverify_faultq_domain,
    input smie_fault_t                rverify_faultq_record,
    input logic                       dnport_faultq_valid,
    input logic        [DOMAIN_W-1:0] dnport_faultq_domain,
    input smie_fault_t                dnport_faultq_record,

    // register access
    input  logic                                        regs_faultq_pop_valid,
    input  logic        [   DOMAIN_W-1:0]               regs_faultq_pop_domain,
    input  logic                                        regs_faultq_clear_valid,
    input  logic        [   DOMAIN_W-1:0]               regs_faultq_clear_domain,
    output logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count,
    output smie_fault_t [NUM_DOMAINS-1:0]               faultq_regs_head,
    output logic        [NUM_DOMAINS-1:0]               faultq_regs_overflow,
    output logic        [NUM_DOMAINS-1:0][  DROP_W-1:0] faultq_regs_drops
);

  localparam int unsigned FQ_PTR_W = $clog2(FQ_DEPTH);
  localparam int unsigned FQ_RAM_DEPTH = NUM_DOMAINS * FQ_DEPTH;
  localparam int unsigned FAULT_W = $bits(smie_fault_t);
  localparam logic [FQ_CNT_W-1:0] FQ_FULL = FQ_CNT_W'(FQ_DEPTH);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  // each filing port writes its own bank, so two records of one cycle never meet on a write port
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_RVERIFY = 0;
  localparam int unsigned BANK_DNPORT = 1;

  // queue state
  logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] count_q;
  logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] rd_ptr_q;
  logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] wr_ptr_q;
  logic        [NUM_DOMAINS-1:0][FQ_DEPTH-1:0] bank_q;
  smie_fault_t [NUM_DOMAINS-1:0]               head_q;

  // filing decisions, the rverify port goes first
  logic                                        rverify_accept;
  logic                                        rverify_drop;
  logic                                        dnport_accept;
  logic                                        dnport_drop;
  logic                                        dnport_behind_rverify;
  logic        [   FQ_PTR_W-1:0]               rverify_pos;
  logic        [   FQ_PTR_W-1:0]               dnport_pos;

  assign rverify_accept = rverify_faultq_valid && count_q[rverify_faultq_domain] != FQ_FULL;
  assign rverify_drop = rverify_faultq_valid && !rverify_accept;
  assign rverify_pos = wr_ptr_q[rverify_faultq_domain];
  assign dnport_behind_rverify = rverify_accept && dnport_faultq_domain == rverify_faultq_domain;
  assign dnport_accept = dnport_faultq_valid && (dnport_behind_rverify
      ? count_q[dnport_faultq_domain] < FQ_FULL - 1'b1
      : count_q[dnport_faultq_domain] != FQ_FULL);
  assign dnport_drop = dnport_faultq_valid && !dnport_accept;
  assign dnport_pos = wr_ptr_q[dnport_faultq_domain] + FQ_PTR_W'(dnport_behind_rverify);

  // pop, a pop of an empty queue is ignored
  logic                pop_fire;
  logic                refill_issue;
  logic [FQ_PTR_W-1:0] refill_pos;

  assign pop_fire = regs_faultq_pop_valid && count_q[regs_faultq_pop_domain] != '0;
  assign refill_issue = pop_fire && count_q[regs_faultq_pop_domain] > FQ_CNT_W'(1);
  assign refill_pos = rd_ptr_q[regs_faultq_pop_domain] + 1'b1;

  // record banks
  logic        [NUM_BANKS-1:0]                        bank_wr_en;
  logic        [NUM_BANKS-1:0][DOMAIN_W+FQ_PTR_W-1:0] bank_wr_addr;
  smie_fault_t [NUM_BANKS-1:0]                        bank_wr_data;
  smie_fault_t [NUM_BANKS-1:0]                        bank_rd_data;

  assign bank_wr_en[BANK_RVERIFY]   = rverify_accept;
  assign bank_wr_addr[BANK_RVERIFY] = {rverify_faultq_domain, rverify_pos};
  assign bank_wr_data[BANK_RVERIFY] = rverify_faultq_record;
  assign bank_wr_en[BANK_DNPORT]    = dnport_accept;
  assign bank_wr_addr[BANK_DNPORT]  = {dnport_faultq_domain, dnport_pos};
  assign bank_wr_data[BANK_DNPORT]  = dnport_faultq_record;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    smie_ram_1r1w #(
        .DEPTH(FQ_RAM_DEPTH),
        .WIDTH(FAULT_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_addr[bank]),
        .wr_data(bank_wr_data[bank]),
        .rd_en  (refill_issue),
        .rd_addr({regs_faultq_pop_domain, refill_pos}),
        .rd_data(bank_rd_data[bank])
    );
  end

  // refill of the head register one cycle after a pop
  logic                       refill_valid_q;
  logic        [DOMAIN_W-1:0] refill_domain_q;
  logic                       refill_bank_q;
  smie_fault_t                refill_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_valid_q  <= 1'b0;
      refill_domain_q <= '0;
      refill_bank_q   <= 1'b0;
    end else begin
      refill_valid_q <= refill_issue;
      if (refill_issue) begin
        refill_domain_q <= regs_faultq_pop_domain;
        refill_bank_q   <= bank_q[regs_faultq_pop_domain][refill_pos];
      end
    end
  end

  assign refill_record = bank_rd_data[refill_bank_q];

  // per-domain update
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    logic                rverify_hit;
    logic                dnport_hit;
    logic                pop_hit;
    logic                refill_hit;
    logic [FQ_CNT_W-1:0] count_after_pop;
    logic                head_from_rverify;
    logic                head_from_dnport;
    logic [         1:0] drops;
    logic [    DROP_W:0] drops_sum;
    logic [  DROP_W-1:0] drops_kept;
    logic                clear_hit;

    assign rverify_hit = rverify_accept && rverify_faultq_domain == DOMAIN_W'(domain);
    assign dnport_hit = dnport_accept && dnport_faultq_domain == DOMAIN_W'(domain);
    assign pop_hit = pop_fire && regs_faultq_pop_domain == DOMAIN_W'(domain);
    assign refill_hit = refill_valid_q && refill_domain_q == DOMAIN_W'(domain);
    assign count_after_pop = count_q[domain] - FQ_CNT_W'(pop_hit);

    // a record filed into an empty queue, or just behind a popped last record, is the new head,
    // and the read verifier record goes first when both arrive
    assign head_from_rverify = rverify_hit && count_after_pop == '0;
    assign head_from_dnport = dnport_hit && count_after_pop == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[domain] <= '0;
      end else if (rverify_hit || dnport_hit || pop_hit) begin
        count_q[domain] <= count_after_pop + FQ_CNT_W'(rverify_hit) + FQ_CNT_W'(dnport_hit);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q[domain] <= '0;
      end else if (rverify_hit || dnport_hit) begin
        wr_ptr_q[domain] <= wr_ptr_q[domain] + FQ_PTR_W'(rverify_hit) + FQ_PTR_W'(dnport_hit);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q[domain] <= '0;
      end else if (pop_hit) begin
        rd_ptr_q[domain] <= rd_ptr_q[domain] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[domain] <= '0;
      end else begin
        if (rverify_hit) begin
          bank_q[domain][rverify_pos] <= 1'(BANK_RVERIFY);
        end
        if (dnport_hit) begin
          bank_q[domain][dnport_pos] <= 1'(BANK_DNPORT);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[domain] <= '0;
      end else if (head_from_rverify) begin
        head_q[domain] <= rverify_faultq_record;
      end else if (head_from_dnport) begin
        head_q[domain] <= dnport_faultq_record;
      end else if (refill_hit) begin
        head_q[domain] <= refill_record;
      end
    end

    // in the refill cycle the read data is passed straight through, so the head is never stale
    assign faultq_regs_head[domain] = refill_hit ? refill_record : head_q[domain];
    assign faultq_regs_count[domain] = count_q[domain];

    // overflow and drops, a drop in the cycle of a clear is kept
    assign drops = 2'(rverify_drop && rverify_faultq_domain == DOMAIN_W'(domain))
        + 2'(dnport_drop && dnport_faultq_domain == DOMAIN_W'(domain));
    assign clear_hit = regs_faultq_clear_valid && regs_faultq_clear_domain == DOMAIN_W'(domain);

    // The clear arrives late in the cycle, decoded from an APB access phase, so it selects the
    // count only after the saturating add.
    assign drops_sum = (DROP_W + 1)'(faultq_regs_drops[domain]) + (DROP_W + 1)'(drops);
    assign drops_kept = drops_sum[DROP_W] ? DROP_MAX : drops_sum[DROP_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        faultq_regs_drops[domain] <= '0;
      end else if (clear_hit || drops != '0) begin
        faultq_regs_drops[domain] <= clear_hit ? DROP_W'(drops) : drops_kept;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        faultq_regs_overflow[domain] <= 1'b0;
      end else if (clear_hit || drops != '0) begin
        faultq_regs_overflow[domain] <= (drops != '0);
      end
    end
  end

endmodule
