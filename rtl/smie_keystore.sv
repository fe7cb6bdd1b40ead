module smie_keystore
  import smie_pkg::*;
#(
    parameter bit SMIE_HAS_SEARCH = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic keystore_top_ready,

    // commands
    input  logic            regs_keystore_cmd_valid,
    input  smie_ks_cmd_t    regs_keystore_cmd,
    output logic            keystore_regs_cmd_ready,
    output logic            keystore_regs_done_valid,
    output smie_ks_status_e keystore_regs_done_status,

    // slot table
    output logic [NUM_SLOTS-1:0]               keystore_slot_bound,
    output logic [NUM_SLOTS-1:0]               keystore_slot_usable,
    output logic [NUM_SLOTS-1:0]               keystore_slot_hold,
    output logic [NUM_SLOTS-1:0]               keystore_slot_closing,
    output logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_slot_domain,
    output logic [NUM_SLOTS-1:0][   GEN_W-1:0] keystore_slot_gen,
    output logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] keystore_slot_weight,
    output logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_slot_max_rd,
    output logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_slot_max_wr,

    // key use events
    input logic                                      arb_keystore_pick_valid,
    input logic          [   SLOT_W-1:0]             arb_keystore_pick_slot,
    input logic                                      arb_keystore_pick_refuse,
    input logic                                      mac_keystore_out_valid,
    input smie_mac_out_t                             mac_keystore_out,
    input logic          [NUM_PORTS-1:0]             ingress_keystore_rdone_valid,
    input logic          [NUM_PORTS-1:0][SLOT_W-1:0] ingress_keystore_rdone_slot,

    // release query
    output logic [SLOT_W-1:0] keystore_optable_query_slot,
    input  logic              optable_keystore_slot_live,

    // key copy for the tweak pipeline
    input  logic                  tweak_keystore_rd_en,
    input  logic [    SLOT_W-1:0] tweak_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_tweak_rd_key,
    output logic                  keystore_tweak_block,

    // key copy for the mac pipeline
    input  logic                  mac_keystore_rd_en,
    input  logic [    SLOT_W-1:0] mac_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_mac_rd_key,
    output logic                  keystore_mac_block,

    // key copy for the correction search
    input  logic                  search_keystore_rd_en,
    input  logic [    SLOT_W-1:0] search_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_search_rd_key,
    output logic                  keystore_search_block
);

  localparam int unsigned KEYUSE_W = 10;
  localparam int unsigned NUM_COPIES = 3;
  localparam int unsigned COPY_TWEAK = 0;
  localparam int unsigned COPY_MAC = 1;
  localparam int unsigned COPY_SEARCH = 2;
  localparam int unsigned SETTLE_W = 3;

  // A pick can still reach the key store two cycles after hold or closing is seen by the
  // arbiter, and the use counters add one register, so the drain looks at the count only
  // after four cycles.
  localparam logic [SETTLE_W-1:0] DRAIN_SETTLE_CYCLES = SETTLE_W'(4);

  // the op table answers the query one or two cycles after the slot is set
  localparam logic [SETTLE_W-1:0] LIVE_SETTLE_CYCLES = SETTLE_W'(3);

  // states, rtl/chk/smie_keystore_chk.sv uses the same values
  localparam int unsigned STATE_W = 3;
  localparam logic [STATE_W-1:0] ST_ZEROIZE = 3'd0;
  localparam logic [STATE_W-1:0] ST_IDLE = 3'd1;
  localparam logic [STATE_W-1:0] ST_CHECK = 3'd2;
  localparam logic [STATE_W-1:0] ST_DRAIN = 3'd3;
  localparam logic [STATE_W-1:0] ST_WRITE = 3'd4;
  localparam logic [STATE_W-1:0] ST_LIVE = 3'd5;

  typedef struct packed {
    logic                bound;
    logic                key_valid;
    logic                closing;
    logic                hold;
    logic [DOMAIN_W-1:0] domain;
    logic [GEN_W-1:0]    gen;
    logic [WEIGHT_W-1:0] weight;
    logic [CAP_W-1:0]    max_rd;
    logic [CAP_W-1:0]    max_wr;
  } smie_ks_slot_t;

  logic            [   STATE_W-1:0]                 state_q;
  logic            [   STATE_W-1:0]                 state_d;
  smie_ks_cmd_t                                     cmd_q;
  logic                                             cmd_fire;
  logic            [  SETTLE_W-1:0]                 settle_q;
  logic                                             settle_done;
  logic                                             done_valid_q;
  smie_ks_status_e                                  done_status_q;
  logic                                             done_valid_d;
  smie_ks_status_e                                  done_status_d;
  logic                                             ready_q;

  smie_ks_slot_t   [ NUM_SLOTS-1:0]                 slot_q;
  smie_ks_slot_t                                    cmd_slot;
  smie_ks_slot_t                                    cmd_slot_next;
  logic                                             cmd_slot_write;
  smie_ks_status_e                                  check_status;

  logic            [ NUM_SLOTS-1:0][  KEYUSE_W-1:0] keyuse_count;
  logic                                             cmd_keyuse_zero;

  logic                                             write_start;
  logic                                             write_pending_q;
  logic                                             write_block_q;
  logic                                             write_zeroize_q;
  logic            [    SLOT_W-1:0]                 write_slot_q;
  logic            [KEY_PAIR_W-1:0]                 write_key_q;
  logic                                             write_free;
  logic                                             write_fire;
  logic                                             write_done;
  logic            [NUM_COPIES-1:0]                 copy_present;
  logic            [NUM_COPIES-1:0]                 reader_rd_en;
  // the search slot goes unread in a build without the search
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NUM_COPIES-1:0][    SLOT_W-1:0] reader_rd_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_COPIES-1:0]                 reader_rd_en_q;
  logic            [NUM_COPIES-1:0][KEY_PAIR_W-1:0] copy_rd_key;

  // key use counters
  smie_keystore_keyuse #(
      .KEYUSE_W(KEYUSE_W)
  ) u_keyuse (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .arb_keyuse_pick_valid     (arb_keystore_pick_valid),
      .arb_keyuse_pick_slot      (arb_keystore_pick_slot),
      .arb_keyuse_pick_refuse    (arb_keystore_pick_refuse),
      .mac_keyuse_out_valid      (mac_keystore_out_valid),
      .mac_keyuse_out            (mac_keystore_out),
      .ingress_keyuse_rdone_valid(ingress_keystore_rdone_valid),
      .ingress_keyuse_rdone_slot (ingress_keystore_rdone_slot),
      .keyuse_keystore_count     (keyuse_count)
  );

  assign cmd_keyuse_zero = (keyuse_count[cmd_q.slot] == '0);

  // command checks
  assign cmd_slot = slot_q[cmd_q.slot];

  always_comb begin
    check_status = KS_ST_OK;
    case (cmd_q.op)
      KS_CMD_BIND: begin
        if (cmd_q.page != DOMAIN_W'(0)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if ((cmd_q.weight == '0) || (cmd_q.max_rd == '0) || (cmd_q.max_wr == '0)) begin
          check_status = KS_ST_BAD_ARG;
        end else if (cmd_slot.closing) begin
          check_status = KS_ST_BUSY;
        end else if (cmd_slot.bound && (cmd_slot.domain != cmd_q.domain)) begin
          check_status = KS_ST_NOT_OWNER;
        end
      end
      KS_CMD_RELEASE: begin
        if (!cmd_slot.bound) begin
          check_status = (cmd_q.page == DOMAIN_W'(0)) ? KS_ST_NOT_BOUND : KS_ST_NOT_OWNER;
        end else if ((cmd_q.page != DOMAIN_W'(0)) && (cmd_slot.domain != cmd_q.page)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if (cmd_slot.closing) begin
          check_status = KS_ST_BUSY;
        end
      end
      KS_CMD_KEYLOAD: begin
        if (!cmd_slot.bound || (cmd_slot.domain != cmd_q.page)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if (cmd_slot.closing) begin
          check_status = KS_ST_BUSY;
        end
      end
      default: check_status = KS_ST_BAD_ARG;
    endcase
  end

  assign settle_done = (state_q == ST_DRAIN) ? (settle_q >= DRAIN_SETTLE_CYCLES)
                                             : (settle_q >= LIVE_SETTLE_CYCLES);

  // command sequence
  always_comb begin
    state_d        = state_q;
    done_valid_d   = 1'b0;
    done_status_d  = KS_ST_OK;
    cmd_slot_write = 1'b0;
    cmd_slot_next  = cmd_slot;
    write_start    = 1'b0;

    case (state_q)
      ST_ZEROIZE: begin
        if (write_done) begin
          state_d = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (cmd_fire) begin
          state_d = ST_CHECK;
        end
      end

      ST_CHECK: begin
        if (check_status != KS_ST_OK) begin
          done_valid_d  = 1'b1;
          done_status_d = check_status;
          state_d       = ST_IDLE;
        end else begin
          cmd_slot_write = 1'b1;
          case (cmd_q.op)
            KS_CMD_BIND: begin
              if (!cmd_slot.bound) begin
                cmd_slot_next.bound     = 1'b1;
                cmd_slot_next.key_valid = 1'b0;
                cmd_slot_next.domain    = cmd_q.domain;
              end
              cmd_slot_next.weight = cmd_q.weight;
              cmd_slot_next.max_rd = cmd_q.max_rd;
              cmd_slot_next.max_wr = cmd_q.max_wr;
              done_valid_d         = 1'b1;
              state_d              = ST_IDLE;
            end
            KS_CMD_RELEASE: begin
              cmd_slot_next.closing = 1'b1;
              state_d               = ST_DRAIN;
            end
            default: begin
              cmd_slot_next.hold = 1'b1;
              state_d            = ST_DRAIN;
            end
          endcase
        end
      end

      ST_DRAIN: begin
        if (settle_done && cmd_keyuse_zero) begin
          write_start = 1'b1;
          state_d     = ST_WRITE;
        end
      end

      ST_WRITE: begin
        if (write_done) begin
          cmd_slot_write = 1'b1;
          if (cmd_q.op == KS_CMD_KEYLOAD) begin
            cmd_slot_next.gen       = cmd_slot.gen + GEN_W'(1);
            cmd_slot_next.key_valid = 1'b1;
            cmd_slot_next.hold      = 1'b0;
            done_valid_d            = 1'b1;
            state_d                 = ST_IDLE;
          end else begin
            cmd_slot_next.key_valid = 1'b0;
            state_d                 = ST_LIVE;
          end
        end
      end

      ST_LIVE: begin
        if (settle_done && !optable_keystore_slot_live) begin
          cmd_slot_write        = 1'b1;
          cmd_slot_next.bound   = 1'b0;
          cmd_slot_next.closing = 1'b0;
          done_valid_d          = 1'b1;
          state_d               = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  assign keystore_regs_cmd_ready = (state_q == ST_IDLE);
  assign cmd_fire = regs_keystore_cmd_valid && keystore_regs_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_ZEROIZE;
      done_valid_q  <= 1'b0;
      done_status_q <= KS_ST_OK;
      settle_q      <= '0;
      ready_q       <= 1'b0;
    end else begin
      state_q       <= state_d;
      done_valid_q  <= done_valid_d;
      done_status_q <= done_status_d;
      if (state_d != state_q) begin
        settle_q <= '0;
      end else if (!settle_done) begin
        settle_q <= settle_q + SETTLE_W'(1);
      end
      if (write_done && write_zeroize_q) begin
        ready_q <= 1'b1;
      end
    end
  end

  // the command keeps its keys only until they are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_fire) begin
      cmd_q <= regs_keystore_cmd;
    end else if (done_valid_d) begin
      cmd_q.k1 <= '0;
      cmd_q.k2 <= '0;
    end
  end

  assign keystore_regs_done_valid    = done_valid_q;
  assign keystore_regs_done_status   = done_status_q;
  assign keystore_top_ready          = ready_q;
  assign keystore_optable_query_slot = cmd_q.slot;

  // slot table
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[s] <= '0;
      end else if (cmd_slot_write && (cmd_q.slot == SLOT_W'(s))) begin
        slot_q[s] <= cmd_slot_next;
      end
    end

    assign keystore_slot_bound[s]   = slot_q[s].bound;
    assign keystore_slot_usable[s]  = slot_q[s].bound && slot_q[s].key_valid && !slot_q[s].closing;
    assign keystore_slot_hold[s]    = slot_q[s].hold;
    assign keystore_slot_closing[s] = slot_q[s].closing;
    assign keystore_slot_domain[s]  = slot_q[s].domain;
    assign keystore_slot_gen[s]     = slot_q[s].gen;
    assign keystore_slot_weight[s]  = slot_q[s].weight;
    assign keystore_slot_max_rd[s]  = slot_q[s].max_rd;
    assign keystore_slot_max_wr[s]  = slot_q[s].max_wr;
  end

  // key writes
  // Every copy is written in the same cycle, once block has been up for a cycle and no reader
  // has read in this cycle or the one before, so a read in flight keeps its data.
  assign copy_present = {SMIE_HAS_SEARCH, 1'b1, 1'b1};
  assign reader_rd_en = {search_keystore_rd_en, mac_keystore_rd_en, tweak_keystore_rd_en};
  assign reader_rd_slot = {search_keystore_rd_slot, mac_keystore_rd_slot, tweak_keystore_rd_slot};

  assign write_free = write_block_q && !(|(copy_present & (reader_rd_en | reader_rd_en_q)));
  assign write_fire = write_pending_q && write_free;
  assign write_done = write_fire && (!write_zeroize_q || (write_slot_q == SLOT_W'(NUM_SLOTS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b1;
      write_block_q   <= 1'b1;
      write_zeroize_q <= 1'b1;
      write_slot_q    <= '0;
      reader_rd_en_q  <= '0;
    end else begin
      reader_rd_en_q <= reader_rd_en & copy_present;
      write_block_q  <= write_pending_q && !write_done;
      if (write_start) begin
        write_pending_q <= 1'b1;
        write_slot_q    <= cmd_q.slot;
      end else if (write_done) begin
        write_pending_q <= 1'b0;
        write_zeroize_q <= 1'b0;
      end else if (write_fire) begin
        write_slot_q <= write_slot_q + SLOT_W'(1);
      end
    end
  end

  // zeroization and release write zeros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_key_q <= '0;
    end else if (write_start) begin
      write_key_q <= (cmd_q.op == KS_CMD_KEYLOAD) ? {cmd_q.k2, cmd_q.k1} : '0;
    end else if (write_done) begin
      write_key_q <= '0;
    end
  end

  // ram copies
  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    if ((c != COPY_SEARCH) || SMIE_HAS_SEARCH) begin : g_ram
      smie_ram_1p #(
          .DEPTH(NUM_SLOTS),
          .WIDTH(KEY_PAIR_W)
      ) u_ram (
          .clk    (clk),
          .en     (reader_rd_en[c] || write_fire),
          .wr_en  (write_fire),
          .addr   (write_fire ? write_slot_q : reader_rd_slot[c]),
          .wr_data(write_key_q),
          .rd_data(copy_rd_key[c])
      );
    end else begin : g_none
      assign copy_rd_key[c] = '0;
    end
  end

  assign keystore_tweak_rd_key  = copy_rd_key[COPY_TWEAK];
  assign keystore_mac_rd_key    = copy_rd_key[COPY_MAC];
  assign keystore_search_rd_key = copy_rd_key[COPY_SEARCH];
  assign keystore_tweak_block   = write_block_q;
  assign keystore_mac_block     = write_block_q;
  assign keystore_search_block  = write_block_q && SMIE_HAS_SEARCH;

endmodule
