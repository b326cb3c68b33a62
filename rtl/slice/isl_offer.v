// L2 stash offer table

module isl_offer (
    clk,
    rst_n,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err,
    tp_sa_addr,
    sn_snp_wait,
    of_sel,
    sn_snp_tgt,
    of_sn_acc,
    sn_snp_op,
    sn_snp_addr,
    sn_snp_limit,
    sn_snp_home,
    of_snp_tgt,
    xb_snp_acc,
    of_snp_op,
    of_snp_addr,
    of_snp_limit,
    of_snp_home,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    xb_sr_txid,
    of_pl_valid,
    fe_rq_ready,
    of_pl_core,
    of_pl_addr,
    of_pl_txid,
    of_pl_part,
    of_err_valid,
    of_err_kind,
    of_err_addr,
    of_err_info,
    of_err_more,
    of_cnt_offer,
    of_cnt_accept,
    of_cnt_skip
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
  parameter P_OFFERS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam OFFER_W = (P_OFFERS > 1) ? $clog2(P_OFFERS) : 1;
  localparam ERR_KIND_W = 3;
  localparam ERR_INFO_W = 16;
  localparam PINFO_CORE_W = ERR_INFO_W - PINFO_CORE_LSB;
  localparam [ERR_KIND_W-1:0] ERR_KIND_PROTO = ERR_PROTO;
  localparam [P_CORES-1:0] CORE_ONE = 1;
  localparam [P_OFFERS-1:0] OFFER_ONE = 1;

  // Entry states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_FREE = 2'd0;
  localparam [ST_W-1:0] ST_SEND = 2'd1;
  localparam [ST_W-1:0] ST_ANSWER = 2'd2;
  localparam [ST_W-1:0] ST_PULL = 2'd3;

  input wire clk;
  input wire rst_n;

  // Stash acknowledgments of the slice
  input wire tp_sa_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The transaction bits of the tag belong to the stash port.
  input wire [STASH_TAG_W-1:0] tp_sa_tag;
  // verilator lint_on UNUSEDSIGNAL
  input wire tp_sa_err;
  input wire [LINE_W-1:0] tp_sa_addr;

  // Snoop engine output
  input wire sn_snp_wait;
  output reg of_sel;
  input wire [P_CORES-1:0] sn_snp_tgt;
  output wire [P_CORES-1:0] of_sn_acc;
  input wire [SNP_OP_W-1:0] sn_snp_op;
  input wire [LINE_W-1:0] sn_snp_addr;
  input wire [LINE_W-1:0] sn_snp_limit;
  input wire [HOME_LOCAL_W-1:0] sn_snp_home;

  // Snoop output of the slice
  output wire [P_CORES-1:0] of_snp_tgt;
  input wire [P_CORES-1:0] xb_snp_acc;
  output wire [SNP_OP_W-1:0] of_snp_op;
  output wire [LINE_W-1:0] of_snp_addr;
  output wire [LINE_W-1:0] of_snp_limit;
  output wire [HOME_LOCAL_W-1:0] of_snp_home;

  // Offer answers, one lane per core
  input wire [P_CORES-1:0] xb_sr_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  input wire [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  input wire [P_CORES*TXID_W-1:0] xb_sr_txid;

  // Pull into the request queue
  output reg of_pl_valid;
  input wire fe_rq_ready;
  output reg [CORE_W-1:0] of_pl_core;
  output reg [LINE_W-1:0] of_pl_addr;
  output reg [TXID_W-1:0] of_pl_txid;
  output reg [PART_W-1:0] of_pl_part;

  // Protocol errors
  output reg of_err_valid;
  output wire [ERR_KIND_W-1:0] of_err_kind;
  output wire [LINE_W-1:0] of_err_addr;
  output reg [ERR_INFO_W-1:0] of_err_info;
  output reg of_err_more;

  // Count pulses
  output reg of_cnt_offer;
  output reg of_cnt_accept;
  output reg of_cnt_skip;

  // Entries
  reg [ST_W-1:0] of_state[0:P_OFFERS-1];
  reg [LINE_W-1:0] of_addr[0:P_OFFERS-1];
  reg [CORE_W-1:0] of_core[0:P_OFFERS-1];
  reg [PART_W-1:0] of_part[0:P_OFFERS-1];
  reg [TXID_W-1:0] of_txid[0:P_OFFERS-1];
  wire [P_OFFERS-1:0] of_free;
  wire [P_OFFERS-1:0] of_send;
  wire [P_OFFERS-1:0] of_pull;

  // Registered acknowledgment
  reg of_ack_valid;
  reg [LINE_W-1:0] of_ack_addr;
  reg [CORE_W-1:0] of_ack_core;
  reg [PART_W-1:0] of_ack_part;
  wire of_alloc_any;
  // verilator lint_off UNUSEDSIGNAL
  // Entries load by the one-hot pick.
  wire [OFFER_W-1:0] of_alloc_idx;
  // verilator lint_on UNUSEDSIGNAL
  wire [P_OFFERS-1:0] of_alloc_onehot;
  wire of_alloc;

  // Offer on the snoop output
  reg of_out_valid;
  reg [OFFER_W-1:0] of_out_idx;
  reg [CORE_W-1:0] of_out_core;
  reg [LINE_W-1:0] of_out_addr;
  wire [P_CORES-1:0] of_out_tgt;
  wire of_sent;
  wire [P_OFFERS-1:0] of_sent_onehot;
  wire [P_OFFERS-1:0] of_shown_onehot;
  wire [P_OFFERS-1:0] of_send_left;
  wire [P_OFFERS-1:0] of_send_gnt;
  wire of_send_any;
  reg [OFFER_W-1:0] of_send_idx;
  reg [HOME_LOCAL_W-1:0] of_out_home;

  // Answers
  reg [P_OFFERS-1:0] of_ans_hit;
  reg [P_OFFERS-1:0] of_ans_accept;
  reg [TXID_W-1:0] of_ans_txid[0:P_OFFERS-1];
  reg [P_CORES-1:0] of_ans_bad;
  reg [P_CORES-1:0] of_bad_d1;
  reg [P_CORES*SRSP_OP_W-1:0] of_bad_op_d1;
  reg [P_CORES*HOME_LOCAL_W-1:0] of_bad_home_d1;
  reg of_err_any;
  reg [PINFO_CORE_W-1:0] of_err_core;
  reg [SRSP_OP_W-1:0] of_err_op;
  reg [HOME_LOCAL_W-1:0] of_err_home;
  reg [ERR_INFO_W-1:0] of_err_word;

  // Pull
  wire of_pl_take;
  wire [P_OFFERS-1:0] of_pl_onehot;
  wire [P_OFFERS-1:0] of_pull_left;
  wire [P_OFFERS-1:0] of_pull_gnt;
  wire of_pull_any;
  reg [OFFER_W-1:0] of_pull_idx;
  reg [OFFER_W-1:0] of_pl_idx;

  integer lane;
  integer entry;
  integer send_entry;
  integer pull_entry;
  integer err_lane;
  genvar ge;

  // Decode entry states
  generate
    for (ge = 0; ge < P_OFFERS; ge = ge + 1) begin : g_vec
      assign of_free[ge] = of_state[ge] == ST_FREE;
      assign of_send[ge] = of_state[ge] == ST_SEND;
      assign of_pull[ge] = of_state[ge] == ST_PULL;
    end
  endgenerate

  // Register hinted acknowledgments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_ack_valid <= 1'b0;
    end else begin
      of_ack_valid <= tp_sa_valid && !tp_sa_err && tp_sa_tag[STAG_L2];
    end
  end

  always @(posedge clk) begin
    of_ack_addr <= tp_sa_addr;
    of_ack_core <= tp_sa_tag[STAG_CORE_LSB+:CORE_W];
    of_ack_part <= tp_sa_tag[STAG_PART_LSB+:PART_W];
  end

  // Pick a free entry
  isl_prio_enc #(
      .N(P_OFFERS)
  ) u_alloc_pick (
      .pe_vec   (of_free),
      .pe_any   (of_alloc_any),
      .pe_idx   (of_alloc_idx),
      .pe_onehot(of_alloc_onehot)
  );

  assign of_alloc = of_ack_valid && of_alloc_any;

  // Choose the offer to show
  // The choice is made every cycle, round robin, among the entries to send other than the one
  // just shown, so an offer to a core without SNP credits never holds back the offers to other
  // cores. Leaving out the shown entry whether or not it is taken keeps the crossbar's accept
  // off the arbiter.
  assign of_sent = of_sel && of_out_valid && ((of_out_tgt & xb_snp_acc) != {P_CORES{1'b0}});
  assign of_sent_onehot = of_sent ? (OFFER_ONE << of_out_idx) : {P_OFFERS{1'b0}};
  assign of_shown_onehot = (of_sel && of_out_valid) ? (OFFER_ONE << of_out_idx) :
      {P_OFFERS{1'b0}};
  assign of_send_left = of_send & ~of_shown_onehot;
  assign of_send_any = |of_send_left;

  isl_rr_arb #(
      .N(P_OFFERS)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (of_send_left),
      .arb_gnt    (of_send_gnt),
      .arb_advance(1'b1)
  );

  always @* begin
    of_send_idx = {OFFER_W{1'b0}};
    for (send_entry = 0; send_entry < P_OFFERS; send_entry = send_entry + 1) begin
      if (of_send_gnt[send_entry]) of_send_idx = of_send_idx | send_entry[OFFER_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_out_valid <= 1'b0;
      of_out_idx   <= {OFFER_W{1'b0}};
      of_out_core  <= {CORE_W{1'b0}};
      of_out_addr  <= {LINE_W{1'b0}};
    end else begin
      of_out_valid <= of_send_any;
      if (of_send_any) begin
        of_out_idx  <= of_send_idx;
        of_out_core <= of_core[of_send_idx];
        of_out_addr <= of_addr[of_send_idx];
      end
    end
  end

  // Take turns with the snoop engine
  // While both wait, an offer shown in one cycle gives the next to the engine and the reverse,
  // and either side keeps the output while the other has nothing. The engine reports a snoop
  // that it shows or will show in the next cycle, so a new snoop waits at most one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) of_sel <= 1'b0;
    else of_sel <= (|of_send) && (!sn_snp_wait || !of_sel);
  end

  always @* begin
    of_out_home = {HOME_LOCAL_W{1'b0}};
    of_out_home[HOME_IDX_W+:HOME_KIND_W] = HOME_SNOOP;
    of_out_home[OFFER_W-1:0] = of_out_idx;
  end

  assign of_out_tgt = of_out_valid ? (CORE_ONE << of_out_core) : {P_CORES{1'b0}};
  assign of_sn_acc = of_sel ? {P_CORES{1'b0}} : xb_snp_acc;
  assign of_snp_tgt = of_sel ? of_out_tgt : sn_snp_tgt;
  assign of_snp_op = of_sel ? SNP_STASH : sn_snp_op;
  assign of_snp_addr = of_sel ? of_out_addr : sn_snp_addr;
  assign of_snp_limit = of_sel ? {LINE_W{1'b0}} : sn_snp_limit;
  assign of_snp_home = of_sel ? of_out_home : sn_snp_home;

  // Match answers to entries
  // An answer counts only for an entry that waits for an answer from the lane's own core, so
  // each entry takes at most one answer a cycle and every other answer is a protocol error.
  always @* begin
    of_ans_hit = {P_OFFERS{1'b0}};
    of_ans_accept = {P_OFFERS{1'b0}};
    of_ans_bad = {P_CORES{1'b0}};
    for (entry = 0; entry < P_OFFERS; entry = entry + 1) of_ans_txid[entry] = {TXID_W{1'b0}};
    for (lane = 0; lane < P_CORES; lane = lane + 1) begin
      if (xb_sr_valid[lane]) of_ans_bad[lane] = 1'b1;
      for (entry = 0; entry < P_OFFERS; entry = entry + 1) begin
        if (xb_sr_valid[lane] && (of_state[entry] == ST_ANSWER) &&
            (of_core[entry] == lane[CORE_W-1:0]) &&
            (xb_sr_home[lane*HOME_LOCAL_W+HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP) &&
            (xb_sr_home[lane*HOME_LOCAL_W+:HOME_IDX_W] == entry[HOME_IDX_W-1:0]) &&
            ((xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT) ||
             (xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_DECLINE))) begin
          of_ans_hit[entry] = 1'b1;
          of_ans_bad[lane]  = 1'b0;
          if (xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT) begin
            of_ans_accept[entry] = 1'b1;
            of_ans_txid[entry]   = xb_sr_txid[lane*TXID_W+:TXID_W];
          end
        end
      end
    end
  end

  // Present one accepted entry as a pull
  assign of_pl_take   = of_pl_valid && fe_rq_ready;
  assign of_pl_onehot = of_pl_take ? (OFFER_ONE << of_pl_idx) : {P_OFFERS{1'b0}};
  assign of_pull_left = of_pull & ~of_pl_onehot;
  assign of_pull_any  = |of_pull_left;

  isl_rr_arb #(
      .N(P_OFFERS)
  ) u_pull_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (of_pull_left),
      .arb_gnt    (of_pull_gnt),
      .arb_advance(!of_pl_valid || of_pl_take)
  );

  always @* begin
    of_pull_idx = {OFFER_W{1'b0}};
    for (pull_entry = 0; pull_entry < P_OFFERS; pull_entry = pull_entry + 1) begin
      if (of_pull_gnt[pull_entry]) of_pull_idx = of_pull_idx | pull_entry[OFFER_W-1:0];
    end
  end

  // Hold the pull until the request queue takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_pl_valid <= 1'b0;
      of_pl_idx   <= {OFFER_W{1'b0}};
      of_pl_core  <= {CORE_W{1'b0}};
      of_pl_addr  <= {LINE_W{1'b0}};
      of_pl_txid  <= {TXID_W{1'b0}};
      of_pl_part  <= {PART_W{1'b0}};
    end else if (!of_pl_valid || of_pl_take) begin
      of_pl_valid <= of_pull_any;
      if (of_pull_any) begin
        of_pl_idx  <= of_pull_idx;
        of_pl_core <= of_core[of_pull_idx];
        of_pl_addr <= of_addr[of_pull_idx];
        of_pl_txid <= of_txid[of_pull_idx];
        of_pl_part <= of_part[of_pull_idx];
      end
    end
  end

  // Move entries through their states
  generate
    for (ge = 0; ge < P_OFFERS; ge = ge + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          of_state[ge] <= ST_FREE;
        end else begin
          case (of_state[ge])
            ST_FREE: if (of_alloc && of_alloc_onehot[ge]) of_state[ge] <= ST_SEND;
            ST_SEND: if (of_sent_onehot[ge]) of_state[ge] <= ST_ANSWER;
            ST_ANSWER: begin
              if (of_ans_hit[ge]) of_state[ge] <= of_ans_accept[ge] ? ST_PULL : ST_FREE;
            end
            default: if (of_pl_onehot[ge]) of_state[ge] <= ST_FREE;
          endcase
        end
      end

      // Keep the offer and the accepted ID
      always @(posedge clk) begin
        if (of_alloc && of_alloc_onehot[ge]) begin
          of_addr[ge] <= of_ack_addr;
          of_core[ge] <= of_ack_core;
          of_part[ge] <= of_ack_part;
        end
        if (of_ans_accept[ge]) of_txid[ge] <= of_ans_txid[ge];
      end
    end
  endgenerate

  // Pulse the counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_cnt_offer  <= 1'b0;
      of_cnt_accept <= 1'b0;
      of_cnt_skip   <= 1'b0;
    end else begin
      of_cnt_offer  <= of_alloc;
      of_cnt_accept <= of_pl_take;
      of_cnt_skip   <= of_ack_valid && !of_alloc_any;
    end
  end

  // Register the dropped answers before the error pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) of_bad_d1 <= {P_CORES{1'b0}};
    else of_bad_d1 <= of_ans_bad;
  end

  always @(posedge clk) begin
    of_bad_op_d1   <= xb_sr_op;
    of_bad_home_d1 <= xb_sr_home;
  end

  // Pick the lowest lane with a dropped answer
  always @* begin
    of_err_any  = 1'b0;
    of_err_core = {PINFO_CORE_W{1'b0}};
    of_err_op   = {SRSP_OP_W{1'b0}};
    of_err_home = {HOME_LOCAL_W{1'b0}};
    for (err_lane = P_CORES - 1; err_lane >= 0; err_lane = err_lane - 1) begin
      if (of_bad_d1[err_lane]) begin
        of_err_any  = 1'b1;
        of_err_core = err_lane[PINFO_CORE_W-1:0];
        of_err_op   = of_bad_op_d1[err_lane*SRSP_OP_W+:SRSP_OP_W];
        of_err_home = of_bad_home_d1[err_lane*HOME_LOCAL_W+:HOME_LOCAL_W];
      end
    end
    of_err_word = {ERR_INFO_W{1'b0}};
    of_err_word[PINFO_CORE_LSB+:PINFO_CORE_W] = of_err_core;
    of_err_word[PINFO_OP_LSB+:SRSP_OP_W] = of_err_op;
    of_err_word[PINFO_SRSP] = 1'b1;
    of_err_word[HOME_LOCAL_W-1:0] = of_err_home;
  end

  // Flag answers of several cores dropped in one cycle
  wire of_err_several = (of_bad_d1 & (of_bad_d1 - 1'b1)) != {P_CORES{1'b0}};

  // Log the error
  // The protocol log keeps no address, so none is sent.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_err_valid <= 1'b0;
      of_err_more  <= 1'b0;
      of_err_info  <= {ERR_INFO_W{1'b0}};
    end else begin
      of_err_valid <= of_err_any;
      of_err_more  <= of_err_several;
      if (of_err_any) of_err_info <= of_err_word;
    end
  end

  assign of_err_kind = ERR_KIND_PROTO;
  assign of_err_addr = {LINE_W{1'b0}};

endmodule
