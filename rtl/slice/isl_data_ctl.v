// Data array controller

module isl_data_ctl (
    clk,
    rst_n,
    tp_dc_valid,
    tp_dc_op,
    tp_dc_set,
    tp_dc_way,
    tp_dc_addr,
    tp_dc_wdata,
    tp_dc_wpoison,
    tp_dc_wmask,
    tp_dc_wb_idx,
    tp_dc_core,
    tp_dc_txid,
    tp_dc_grant,
    tp_dc_home,
    tp_dc_beat,
    dc_rs_valid,
    dc_rs_core,
    dc_rs_txid,
    dc_rs_grant,
    dc_rs_home,
    dc_rs_beat,
    dc_rs_data,
    dc_rs_poison,
    dc_wb_valid,
    dc_wb_idx,
    dc_wb_data,
    dc_wb_poison,
    dc_sc_valid,
    fe_sc_ready,
    dc_sc_addr,
    dc_sc_data,
    dc_sc_poison,
    tp_lk_addr_p1,
    dc_lk_block_p2,
    dc_lk_wmask_p2,
    dc_rel_valid,
    dc_rel_addr,
    dc_err_valid,
    dc_err_kind,
    dc_err_addr,
    dc_err_info
);

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  // Bank word: {poison per beat, check bits per word, data}
  localparam WORDS = LINE_BITS / WORD_BITS;
  localparam LINE_CHECK_W = WORDS * CHECK_BITS;
  localparam RAM_W = LINE_BITS + LINE_CHECK_W + 2;
  localparam BANK_DEPTH = BANK_SETS * P_WAYS;
  localparam ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam SUP_STAGES = 5;
  localparam INFO_WAY_W = 4;

  input wire clk;
  input wire rst_n;
  input wire tp_dc_valid;
  input wire [DC_OP_W-1:0] tp_dc_op;
  input wire [SET_W-1:0] tp_dc_set;
  input wire [WAY_W-1:0] tp_dc_way;
  input wire [LINE_W-1:0] tp_dc_addr;
  input wire [LINE_BITS-1:0] tp_dc_wdata;
  input wire [1:0] tp_dc_wpoison;
  input wire [LINE_BYTES-1:0] tp_dc_wmask;
  input wire [WB_W-1:0] tp_dc_wb_idx;
  input wire [CORE_W-1:0] tp_dc_core;
  input wire [TXID_W-1:0] tp_dc_txid;
  input wire [GNT_W-1:0] tp_dc_grant;
  input wire [HOME_LOCAL_W-1:0] tp_dc_home;
  input wire tp_dc_beat;
  output wire dc_rs_valid;
  output wire [CORE_W-1:0] dc_rs_core;
  output wire [TXID_W-1:0] dc_rs_txid;
  output wire [GNT_W-1:0] dc_rs_grant;
  output wire [HOME_LOCAL_W-1:0] dc_rs_home;
  output wire dc_rs_beat;
  output wire [LINE_BITS-1:0] dc_rs_data;
  output wire [1:0] dc_rs_poison;
  output wire dc_wb_valid;
  output wire [WB_W-1:0] dc_wb_idx;
  output wire [LINE_BITS-1:0] dc_wb_data;
  output wire [1:0] dc_wb_poison;
  output wire dc_sc_valid;
  input wire fe_sc_ready;
  output wire [LINE_W-1:0] dc_sc_addr;
  output wire [LINE_BITS-1:0] dc_sc_data;
  output wire [1:0] dc_sc_poison;
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  output reg dc_lk_block_p2;
  output reg [P_WAYS-1:0] dc_lk_wmask_p2;
  output wire dc_rel_valid;
  output wire [LINE_W-1:0] dc_rel_addr;
  output reg dc_err_valid;
  output reg [2:0] dc_err_kind;
  output reg [LINE_W-1:0] dc_err_addr;
  output reg [15:0] dc_err_info;

  // Command decode at P5
  wire dc_cmd_write;
  wire dc_cmd_suppress;
  wire dc_cmd_take;
  wire [ROW_W-1:0] dc_cmd_row;
  wire [BANK_W-1:0] dc_cmd_bank;

  // Pipeline registers D1..D3
  reg dc_valid_d1;
  reg [DC_OP_W-1:0] dc_op_d1;
  reg [BANK_W-1:0] dc_bank_d1;
  reg [ROW_W-1:0] dc_row_d1;
  reg [WAY_W-1:0] dc_way_d1;
  reg [LINE_W-1:0] dc_addr_d1;
  reg [LINE_BITS-1:0] dc_wdata_d1;
  reg [1:0] dc_wpoison_d1;
  reg [LINE_BYTES-1:0] dc_wmask_d1;
  reg [WB_W-1:0] dc_wb_idx_d1;
  reg [CORE_W-1:0] dc_core_d1;
  reg [TXID_W-1:0] dc_txid_d1;
  reg [GNT_W-1:0] dc_grant_d1;
  reg [HOME_LOCAL_W-1:0] dc_home_d1;
  reg dc_beat_d1;
  wire [LINE_CHECK_W-1:0] dc_wcheck_d1;

  reg dc_valid_d2;
  reg [DC_OP_W-1:0] dc_op_d2;
  reg [BANK_W-1:0] dc_bank_d2;
  reg [ROW_W-1:0] dc_row_d2;
  reg [WAY_W-1:0] dc_way_d2;
  reg [LINE_W-1:0] dc_addr_d2;
  reg [LINE_BITS-1:0] dc_wdata_d2;
  reg [LINE_CHECK_W-1:0] dc_wcheck_d2;
  reg [1:0] dc_wpoison_d2;
  reg [LINE_BYTES-1:0] dc_wmask_d2;
  reg [WB_W-1:0] dc_wb_idx_d2;
  reg [CORE_W-1:0] dc_core_d2;
  reg [TXID_W-1:0] dc_txid_d2;
  reg [GNT_W-1:0] dc_grant_d2;
  reg [HOME_LOCAL_W-1:0] dc_home_d2;
  reg dc_beat_d2;

  reg dc_valid_d3;
  reg [DC_OP_W-1:0] dc_op_d3;
  reg [BANK_W-1:0] dc_bank_d3;
  reg [ROW_W-1:0] dc_row_d3;
  reg [WAY_W-1:0] dc_way_d3;
  reg [LINE_W-1:0] dc_addr_d3;
  reg [LINE_BITS-1:0] dc_wdata_d3;
  reg [LINE_CHECK_W-1:0] dc_wcheck_d3;
  reg [1:0] dc_wpoison_d3;
  reg [LINE_BYTES-1:0] dc_wmask_d3;
  reg [WB_W-1:0] dc_wb_idx_d3;
  reg [CORE_W-1:0] dc_core_d3;
  reg [TXID_W-1:0] dc_txid_d3;
  reg [GNT_W-1:0] dc_grant_d3;
  reg [HOME_LOCAL_W-1:0] dc_home_d3;
  reg dc_beat_d3;
  reg [RAM_W-1:0] dc_word_d3;

  // Merge write at D4
  reg [ROW_W-1:0] dc_row_d4;
  reg [LINE_BITS-1:0] dc_data_d4;
  reg [1:0] dc_poison_d4;
  wire [LINE_CHECK_W-1:0] dc_check_d4;

  // Bank ports
  reg [BANKS-1:0] dc_port_d1;
  reg [BANKS-1:0] dc_port_d3;
  reg [BANKS-1:0] dc_port_d4;
  reg [BANKS-1:0] dc_ram_en;
  reg [BANKS-1:0] dc_ram_we;
  reg [BANKS*ROW_W-1:0] dc_ram_addr;
  reg [BANKS*RAM_W-1:0] dc_ram_wdata;
  wire [BANKS*RAM_W-1:0] dc_ram_rdata;

  // Correction at D3
  wire [LINE_BITS-1:0] dc_data_d3;
  wire [WORDS-1:0] dc_single_d3;
  wire [WORDS-1:0] dc_double_d3;
  wire [1:0] dc_beat_single_d3;
  wire [1:0] dc_beat_double_d3;
  wire [1:0] dc_poison_d3;
  wire dc_read_d3;
  wire dc_error_d3;
  wire [LINE_BITS-1:0] dc_bitmask_d3;
  wire [LINE_BITS-1:0] dc_merged_d3;
  wire [1:0] dc_beat_full_d3;
  wire [1:0] dc_merged_poison_d3;

  // Scrub queue: slot A is offered, slot B waits behind it
  reg sc_a_valid;
  reg sc_a_stale;
  reg [LINE_W-1:0] sc_a_addr;
  reg [BANK_W-1:0] sc_a_bank;
  reg [ROW_W-1:0] sc_a_row;
  reg [WAY_W-1:0] sc_a_way;
  reg [LINE_BITS-1:0] sc_a_data;
  reg [1:0] sc_a_poison;
  reg sc_b_valid;
  reg sc_b_stale;
  reg [LINE_W-1:0] sc_b_addr;
  reg [BANK_W-1:0] sc_b_bank;
  reg [ROW_W-1:0] sc_b_row;
  reg [WAY_W-1:0] sc_b_way;
  reg [LINE_BITS-1:0] sc_b_data;
  reg [1:0] sc_b_poison;
  wire sc_new;
  wire sc_new_hit;
  wire sc_a_hit;
  wire sc_b_hit;
  wire sc_accept;
  wire sc_a_load_b;
  wire sc_a_open;
  wire sc_b_open;
  wire sc_a_load_new;
  wire sc_b_load_new;
  wire sc_drop;

  // Suppressed scrub writes, one stage per pipeline step after acceptance
  reg [SUP_STAGES-1:0] sup_valid;
  reg [SUP_STAGES*BANK_W-1:0] sup_bank;
  reg [SUP_STAGES*ROW_W-1:0] sup_row;

  wire [INFO_WAY_W-1:0] dc_info_way_d3;
  wire [P_WAYS-1:0] dc_lk_wmask_a;
  wire [P_WAYS-1:0] dc_lk_wmask_b;

  genvar b;
  genvar w;
  integer bank;

  // Form bank row from set and way
  assign dc_cmd_bank = tp_dc_set[BANK_W-1:0];
  generate
    if (BANK_SETS > 1) begin : g_row_set
      assign dc_cmd_row = {tp_dc_set[SET_W-1:BANK_W], tp_dc_way};
    end else begin : g_row_way
      assign dc_cmd_row = tp_dc_way;
    end
  endgenerate

  // Classify command
  assign dc_cmd_write = tp_dc_valid &&
      ((tp_dc_op == DC_WR) || (tp_dc_op == DC_RD_WB_WR) || (tp_dc_op == DC_MERGE));

  // A scrub accepted while a newer write reached its line arrives here exactly five cycles
  // later as a plain DC_WR. Drop that write, because the line already holds newer data.
  assign dc_cmd_suppress = sup_valid[SUP_STAGES-1] && tp_dc_valid && (tp_dc_op == DC_WR) &&
      (sup_bank[(SUP_STAGES-1)*BANK_W+:BANK_W] == dc_cmd_bank) &&
      (sup_row[(SUP_STAGES-1)*ROW_W+:ROW_W] == dc_cmd_row);
  assign dc_cmd_take = tp_dc_valid && !dc_cmd_suppress;

  // Advance control pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_d1 <= 1'b0;
      dc_valid_d2 <= 1'b0;
      dc_valid_d3 <= 1'b0;
    end else begin
      dc_valid_d1 <= dc_cmd_take;
      dc_valid_d2 <= dc_valid_d1;
      dc_valid_d3 <= dc_valid_d2;
    end
  end

  // Decode the bank of each port stage a cycle early
  // Every select drives the write data of one bank only, so its buffer tree stays inside
  // that bank's macros.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_port_d1 <= {BANKS{1'b0}};
      dc_port_d3 <= {BANKS{1'b0}};
      dc_port_d4 <= {BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        dc_port_d1[bank] <= dc_cmd_take && (dc_cmd_bank == bank[BANK_W-1:0]);
        dc_port_d3[bank] <= dc_valid_d2 && (dc_op_d2 == DC_RD_WB_WR) &&
            (dc_bank_d2 == bank[BANK_W-1:0]);
        dc_port_d4[bank] <= dc_valid_d3 && (dc_op_d3 == DC_MERGE) &&
            (dc_bank_d3 == bank[BANK_W-1:0]);
      end
    end
  end

  // Register command fields
  always @(posedge clk) begin
    dc_op_d1 <= tp_dc_op;
    dc_bank_d1 <= dc_cmd_bank;
    dc_row_d1 <= dc_cmd_row;
    dc_way_d1 <= tp_dc_way;
    dc_addr_d1 <= tp_dc_addr;
    dc_wdata_d1 <= tp_dc_wdata;
    dc_wpoison_d1 <= tp_dc_wpoison;
    dc_wmask_d1 <= tp_dc_wmask;
    dc_wb_idx_d1 <= tp_dc_wb_idx;
    dc_core_d1 <= tp_dc_core;
    dc_txid_d1 <= tp_dc_txid;
    dc_grant_d1 <= tp_dc_grant;
    dc_home_d1 <= tp_dc_home;
    dc_beat_d1 <= tp_dc_beat;

    dc_op_d2 <= dc_op_d1;
    dc_bank_d2 <= dc_bank_d1;
    dc_row_d2 <= dc_row_d1;
    dc_way_d2 <= dc_way_d1;
    dc_addr_d2 <= dc_addr_d1;
    dc_wdata_d2 <= dc_wdata_d1;
    dc_wcheck_d2 <= dc_wcheck_d1;
    dc_wpoison_d2 <= dc_wpoison_d1;
    dc_wmask_d2 <= dc_wmask_d1;
    dc_wb_idx_d2 <= dc_wb_idx_d1;
    dc_core_d2 <= dc_core_d1;
    dc_txid_d2 <= dc_txid_d1;
    dc_grant_d2 <= dc_grant_d1;
    dc_home_d2 <= dc_home_d1;
    dc_beat_d2 <= dc_beat_d1;

    dc_op_d3 <= dc_op_d2;
    dc_bank_d3 <= dc_bank_d2;
    dc_row_d3 <= dc_row_d2;
    dc_way_d3 <= dc_way_d2;
    dc_addr_d3 <= dc_addr_d2;
    dc_wdata_d3 <= dc_wdata_d2;
    dc_wcheck_d3 <= dc_wcheck_d2;
    dc_wpoison_d3 <= dc_wpoison_d2;
    dc_wmask_d3 <= dc_wmask_d2;
    dc_wb_idx_d3 <= dc_wb_idx_d2;
    dc_core_d3 <= dc_core_d2;
    dc_txid_d3 <= dc_txid_d2;
    dc_grant_d3 <= dc_grant_d2;
    dc_home_d3 <= dc_home_d2;
    dc_beat_d3 <= dc_beat_d2;
    dc_word_d3 <= dc_ram_rdata[dc_bank_d2*RAM_W+:RAM_W];

    dc_row_d4 <= dc_row_d3;
    dc_data_d4 <= dc_merged_d3;
    dc_poison_d4 <= dc_merged_poison_d3;
  end

  // Encode write data per word
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      isl_secded_enc u_enc_d1 (
          .enc_data (dc_wdata_d1[w*WORD_BITS+:WORD_BITS]),
          .enc_check(dc_wcheck_d1[w*CHECK_BITS+:CHECK_BITS])
      );

      isl_secded_enc u_enc_d4 (
          .enc_data (dc_data_d4[w*WORD_BITS+:WORD_BITS]),
          .enc_check(dc_check_d4[w*CHECK_BITS+:CHECK_BITS])
      );

      isl_secded_dec u_dec_d3 (
          .dec_data    (dc_word_d3[w*WORD_BITS+:WORD_BITS]),
          .dec_check   (dc_word_d3[LINE_BITS+w*CHECK_BITS+:CHECK_BITS]),
          .dec_data_out(dc_data_d3[w*WORD_BITS+:WORD_BITS]),
          .dec_single  (dc_single_d3[w]),
          .dec_double  (dc_double_d3[w])
      );
    end
  endgenerate

  // Drive bank ports, later stages first
  // A port that no stage uses still sees the D1 row and data, because its enable is low.
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      dc_ram_en[bank] = dc_port_d1[bank] || dc_port_d3[bank] || dc_port_d4[bank];
      dc_ram_we[bank] = (dc_port_d1[bank] && (dc_op_d1 == DC_WR)) || dc_port_d3[bank] ||
          dc_port_d4[bank];
      if (dc_port_d4[bank]) begin
        dc_ram_addr[bank*ROW_W+:ROW_W]  = dc_row_d4;
        dc_ram_wdata[bank*RAM_W+:RAM_W] = {dc_poison_d4, dc_check_d4, dc_data_d4};
      end else if (dc_port_d3[bank]) begin
        dc_ram_addr[bank*ROW_W+:ROW_W]  = dc_row_d3;
        dc_ram_wdata[bank*RAM_W+:RAM_W] = {dc_wpoison_d3, dc_wcheck_d3, dc_wdata_d3};
      end else begin
        dc_ram_addr[bank*ROW_W+:ROW_W]  = dc_row_d1;
        dc_ram_wdata[bank*RAM_W+:RAM_W] = {dc_wpoison_d1, dc_wcheck_d1, dc_wdata_d1};
      end
    end
  end

  // Instantiate banks
  // Testbenches inject errors by writing gen_bank[b].u_ram.ram_mem[row] of this module, with
  // row = {set[SET_W-1:2], way} and the word laid out as {poison[1:0], check[63:0], data[511:0]}.
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      isl_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (dc_ram_en[b]),
          .ram_we   (dc_ram_we[b]),
          .ram_addr (dc_ram_addr[b*ROW_W+:ROW_W]),
          .ram_wdata(dc_ram_wdata[b*RAM_W+:RAM_W]),
          .ram_rdata(dc_ram_rdata[b*RAM_W+:RAM_W])
      );
    end
  endgenerate

  // Summarize errors per beat
  assign dc_beat_single_d3[0] = |dc_single_d3[WORDS/2-1:0];
  assign dc_beat_single_d3[1] = |dc_single_d3[WORDS-1:WORDS/2];
  assign dc_beat_double_d3[0] = |dc_double_d3[WORDS/2-1:0];
  assign dc_beat_double_d3[1] = |dc_double_d3[WORDS-1:WORDS/2];
  assign dc_poison_d3 = dc_word_d3[RAM_W-1-:2] | dc_beat_double_d3;
  assign dc_read_d3 = dc_valid_d3 && (dc_op_d3 != DC_WR);
  assign dc_error_d3 = dc_read_d3 && ((|dc_beat_single_d3) || (|dc_beat_double_d3));

  // Merge masked bytes over corrected data
  generate
    for (w = 0; w < LINE_BYTES; w = w + 1) begin : g_mask
      assign dc_bitmask_d3[w*8+:8] = {8{dc_wmask_d3[w]}};
    end
  endgenerate
  assign dc_merged_d3 = (dc_data_d3 & ~dc_bitmask_d3) | (dc_wdata_d3 & dc_bitmask_d3);
  assign dc_beat_full_d3[0] = &dc_wmask_d3[BEAT_BYTES-1:0];
  assign dc_beat_full_d3[1] = &dc_wmask_d3[LINE_BYTES-1:BEAT_BYTES];
  assign dc_merged_poison_d3 = (dc_beat_full_d3 & dc_wpoison_d3) |
      (~dc_beat_full_d3 & (dc_poison_d3 | dc_wpoison_d3));

  // Send hit data to the response unit
  assign dc_rs_valid = dc_valid_d3 && (dc_op_d3 == DC_RD);
  assign dc_rs_core = dc_core_d3;
  assign dc_rs_txid = dc_txid_d3;
  assign dc_rs_grant = dc_grant_d3;
  assign dc_rs_home = dc_home_d3;
  assign dc_rs_beat = dc_beat_d3;
  assign dc_rs_data = dc_data_d3;
  assign dc_rs_poison = dc_poison_d3;

  // Send victim data to the writeback entry
  assign dc_wb_valid = dc_valid_d3 && ((dc_op_d3 == DC_RD_WB) || (dc_op_d3 == DC_RD_WB_WR));
  assign dc_wb_idx = dc_wb_idx_d3;
  assign dc_wb_data = dc_data_d3;
  assign dc_wb_poison = dc_poison_d3;

  // Queue scrubs for core reads only, since every other read is followed by a write or an eviction
  assign sc_new = dc_valid_d3 && (dc_op_d3 == DC_RD) && dc_error_d3;
  assign sc_new_hit = dc_cmd_write && (dc_cmd_bank == dc_bank_d3) && (dc_cmd_row == dc_row_d3);
  assign sc_a_hit = dc_cmd_write && sc_a_valid && (dc_cmd_bank == sc_a_bank) &&
      (dc_cmd_row == sc_a_row);
  assign sc_b_hit = dc_cmd_write && sc_b_valid && (dc_cmd_bank == sc_b_bank) &&
      (dc_cmd_row == sc_b_row);
  assign sc_accept = sc_a_valid && fe_sc_ready;
  assign sc_a_load_b = sc_accept && sc_b_valid;
  assign sc_a_open = !sc_a_valid || (sc_accept && !sc_b_valid);
  assign sc_b_open = !sc_a_open && (!sc_b_valid || sc_a_load_b);
  assign sc_a_load_new = sc_new && sc_a_open;
  assign sc_b_load_new = sc_new && sc_b_open;
  assign sc_drop = sc_new && !sc_a_open && !sc_b_open;

  // Track scrub slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_a_valid <= 1'b0;
      sc_a_stale <= 1'b0;
      sc_b_valid <= 1'b0;
      sc_b_stale <= 1'b0;
    end else begin
      if (sc_a_load_b) begin
        sc_a_valid <= 1'b1;
        sc_a_stale <= sc_b_stale || sc_b_hit;
      end else if (sc_a_load_new) begin
        sc_a_valid <= 1'b1;
        sc_a_stale <= sc_new_hit;
      end else if (sc_accept) begin
        sc_a_valid <= 1'b0;
        sc_a_stale <= 1'b0;
      end else begin
        sc_a_stale <= sc_a_stale || sc_a_hit;
      end

      if (sc_b_load_new) begin
        sc_b_valid <= 1'b1;
        sc_b_stale <= sc_new_hit;
      end else if (sc_a_load_b) begin
        sc_b_valid <= 1'b0;
        sc_b_stale <= 1'b0;
      end else begin
        sc_b_stale <= sc_b_stale || sc_b_hit;
      end
    end
  end

  // Hold scrub lines
  // An open slot takes every D3 line, needed or not. Only the valid bits wait for the error
  // check, which keeps the decoder off the enables of the line registers.
  always @(posedge clk) begin
    if (sc_a_load_b) begin
      sc_a_addr <= sc_b_addr;
      sc_a_bank <= sc_b_bank;
      sc_a_row <= sc_b_row;
      sc_a_way <= sc_b_way;
      sc_a_data <= sc_b_data;
      sc_a_poison <= sc_b_poison;
    end else if (sc_a_open) begin
      sc_a_addr <= dc_addr_d3;
      sc_a_bank <= dc_bank_d3;
      sc_a_row <= dc_row_d3;
      sc_a_way <= dc_way_d3;
      sc_a_data <= dc_data_d3;
      sc_a_poison <= dc_poison_d3;
    end
    if (sc_b_open) begin
      sc_b_addr <= dc_addr_d3;
      sc_b_bank <= dc_bank_d3;
      sc_b_row <= dc_row_d3;
      sc_b_way <= dc_way_d3;
      sc_b_data <= dc_data_d3;
      sc_b_poison <= dc_poison_d3;
    end
  end

  // Offer the oldest scrub
  assign dc_sc_valid  = sc_a_valid;
  assign dc_sc_addr   = sc_a_addr;
  assign dc_sc_data   = sc_a_data;
  assign dc_sc_poison = sc_a_poison;

  // Release the line as the scrub is taken
  assign dc_rel_valid = sc_accept;
  assign dc_rel_addr  = sc_a_addr;

  // Remember stale scrubs until their write arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_valid <= {SUP_STAGES{1'b0}};
    end else begin
      sup_valid <= {sup_valid[SUP_STAGES-2:0], sc_accept && (sc_a_stale || sc_a_hit)};
    end
  end

  always @(posedge clk) begin
    sup_bank <= {sup_bank[(SUP_STAGES-1)*BANK_W-1:0], sc_a_bank};
    sup_row  <= {sup_row[(SUP_STAGES-1)*ROW_W-1:0], sc_a_row};
  end

  // Look up pending scrubs
  generate
    for (w = 0; w < P_WAYS; w = w + 1) begin : g_wmask
      assign dc_lk_wmask_a[w] = sc_a_valid && (sc_a_way == w) &&
          (sc_a_addr[SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0]);
      assign dc_lk_wmask_b[w] = sc_b_valid && (sc_b_way == w) &&
          (sc_b_addr[SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_lk_block_p2 <= 1'b0;
      dc_lk_wmask_p2 <= {P_WAYS{1'b0}};
    end else begin
      dc_lk_block_p2 <= (sc_a_valid && (sc_a_addr == tp_lk_addr_p1)) ||
          (sc_b_valid && (sc_b_addr == tp_lk_addr_p1));
      dc_lk_wmask_p2 <= dc_lk_wmask_a | dc_lk_wmask_b;
    end
  end

  // Report errors
  // Info holds the word error mask in bits 7:0, the way in 11:8, the command in 14:12 and a
  // dropped scrub in bit 15.
  generate
    if (WAY_W >= INFO_WAY_W) begin : g_info_way
      assign dc_info_way_d3 = dc_way_d3[INFO_WAY_W-1:0];
    end else begin : g_info_way_pad
      assign dc_info_way_d3 = {{(INFO_WAY_W - WAY_W) {1'b0}}, dc_way_d3};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_err_valid <= 1'b0;
      dc_err_kind  <= 3'd0;
    end else begin
      dc_err_valid <= dc_error_d3;
      dc_err_kind  <= (|dc_beat_double_d3) ? ERR_UNCORR[2:0] : ERR_CORR[2:0];
    end
  end

  always @(posedge clk) begin
    dc_err_addr <= dc_addr_d3;
    dc_err_info <= {sc_drop, dc_op_d3, dc_info_way_d3, dc_single_d3 | dc_double_d3};
  end

endmodule
