// Top-level port checks

module isl_llc_ports_sva (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_beat,
    req_txid,
    req_part,
    req_credit,
    rdat_valid,
    rdat_op,
    rdat_txid,
    rdat_grant,
    rdat_beat,
    rdat_last,
    rdat_poison,
    rdat_home,
    rdat_data,
    snp_valid,
    snp_op,
    snp_addr,
    snp_limit,
    snp_home,
    snp_credit,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    wdat_valid,
    wdat_home,
    wdat_beat,
    wdat_last,
    wdat_poison,
    wdat_data,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    m_ruser,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_wuser,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    win_state,
    slice_gen,
    cf_gen,
    cf_win_base,
    cf_win_limit
);

  parameter int P_CORES = 8;
  parameter int P_SLICES = 4;
  parameter int P_SETS = 2048;
  parameter int P_WAYS = 16;
  parameter int P_MSHRS = 32;
  parameter int P_WBS = 16;
  parameter int P_WATS = 40;
  parameter int P_SNPS = 16;
  parameter int P_WAITS = 16;
  parameter int P_GRANTS = 64;
  parameter int P_PA = 40;

  // Window checks need the window states and generations inside the block
  parameter bit P_CHECK_WINDOWS = 0;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam int C = P_CORES;
  localparam int S = P_SLICES;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] req_valid;
  input logic [C*REQ_OP_W-1:0] req_op;
  input logic [C*LINE_W-1:0] req_addr;
  input logic [C-1:0] req_beat;
  input logic [C*TXID_W-1:0] req_txid;
  input logic [C*PART_W-1:0] req_part;
  input logic [C-1:0] req_credit;
  input logic [C-1:0] rdat_valid;
  input logic [C*RSP_OP_W-1:0] rdat_op;
  input logic [C*TXID_W-1:0] rdat_txid;
  input logic [C*GNT_W-1:0] rdat_grant;
  input logic [C-1:0] rdat_beat;
  input logic [C-1:0] rdat_last;
  input logic [C-1:0] rdat_poison;
  input logic [C*HOME_W-1:0] rdat_home;
  input logic [C*BEAT_BITS-1:0] rdat_data;
  input logic [C-1:0] snp_valid;
  input logic [C*SNP_OP_W-1:0] snp_op;
  input logic [C*LINE_W-1:0] snp_addr;
  input logic [C*LINE_W-1:0] snp_limit;
  input logic [C*HOME_W-1:0] snp_home;
  input logic [C-1:0] snp_credit;
  input logic [C-1:0] srsp_valid;
  input logic [C*SRSP_OP_W-1:0] srsp_op;
  input logic [C*HOME_W-1:0] srsp_home;
  input logic [C*TXID_W-1:0] srsp_txid;
  input logic [C-1:0] wdat_valid;
  input logic [C*HOME_W-1:0] wdat_home;
  input logic [C-1:0] wdat_beat;
  input logic [C-1:0] wdat_last;
  input logic [C-1:0] wdat_poison;
  input logic [C*BEAT_BITS-1:0] wdat_data;
  input logic s_awvalid;
  input logic s_awready;
  input logic [STASH_ID_W-1:0] s_awid;
  input logic [P_PA-1:0] s_awaddr;
  input logic [7:0] s_awlen;
  input logic [2:0] s_awsize;
  input logic [1:0] s_awburst;
  input logic [STASH_USER_W-1:0] s_awuser;
  input logic s_wvalid;
  input logic s_wready;
  input logic [STASH_DATA_W-1:0] s_wdata;
  input logic [STASH_STRB_W-1:0] s_wstrb;
  input logic s_wlast;
  input logic s_bvalid;
  input logic s_bready;
  input logic [STASH_ID_W-1:0] s_bid;
  input logic [1:0] s_bresp;
  input logic [S-1:0] m_arvalid;
  input logic [S-1:0] m_arready;
  input logic [S*MEM_ID_W-1:0] m_arid;
  input logic [S*P_PA-1:0] m_araddr;
  input logic [S*8-1:0] m_arlen;
  input logic [S*3-1:0] m_arsize;
  input logic [S*2-1:0] m_arburst;
  input logic [S-1:0] m_rvalid;
  input logic [S-1:0] m_rready;
  input logic [S*MEM_ID_W-1:0] m_rid;
  input logic [S*MEM_DATA_W-1:0] m_rdata;
  input logic [S*2-1:0] m_rresp;
  input logic [S-1:0] m_rlast;
  input logic [S-1:0] m_ruser;
  input logic [S-1:0] m_awvalid;
  input logic [S-1:0] m_awready;
  input logic [S*MEM_ID_W-1:0] m_awid;
  input logic [S*P_PA-1:0] m_awaddr;
  input logic [S*8-1:0] m_awlen;
  input logic [S*3-1:0] m_awsize;
  input logic [S*2-1:0] m_awburst;
  input logic [S-1:0] m_wvalid;
  input logic [S-1:0] m_wready;
  input logic [S*MEM_DATA_W-1:0] m_wdata;
  input logic [S*32-1:0] m_wstrb;
  input logic [S-1:0] m_wlast;
  input logic [S-1:0] m_wuser;
  input logic [S-1:0] m_bvalid;
  input logic [S-1:0] m_bready;
  input logic [S*MEM_ID_W-1:0] m_bid;
  input logic [S*2-1:0] m_bresp;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [REG_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic [S*WINDOWS*WIN_ST_W-1:0] win_state;
  input logic [S*GEN_W-1:0] slice_gen;
  input logic [GEN_W-1:0] cf_gen;
  input logic [WINDOWS*PAGE_W-1:0] cf_win_base;
  input logic [WINDOWS*PAGE_W-1:0] cf_win_limit;

  localparam int TXNS = 1 << TXID_W;

  // Per-core bookkeeping
  int req_held[C];
  int snp_held[C];
  int rsp_room[C][TXNS];
  longint unsigned line_open[longint unsigned];
  bit bad_req_credit[C];
  bit bad_snp_credit[C];
  bit bad_rdat[C];
  bit bad_line[C];
  bit bad_offer_reuse[C];
  bit bad_offer_answer[C];
  bit bad_offer_late[C];

  // SNP credits held at each offer and line snoops sent on the last credit
  // Only pulses of earlier cycles count as held, because the block cannot spend a credit that
  // reaches it in the cycle of the offer.
  localparam int OFFER_MIN_CREDITS = 2;
  int snp_held_at_offer[C];
  bit snp_pulse_at_offer[C];
  bit bad_offer_credit[C];
  bit snp_on_last_credit[C];

  // REQ credits held when a read leaves, and WriteBacks and Evicts sent on the last credit. A
  // request with no credit at all is the case of a_req_credits, which some tests force.
  localparam int READ_MIN_CREDITS = 2;
  int req_held_at_read[C];
  bit bad_read_credit[C];
  bit req_on_last_credit[C];

  // Offers waiting for their answer, keyed by core and home tag, with their line and cycle
  longint unsigned offer_line[longint unsigned];
  longint unsigned offer_cycle[longint unsigned];
  longint unsigned now;
  localparam int OFFER_ANSWER_LIMIT = 20000;

  // Skip the first sampled edge
  // Flops whose reset was already low at power-up take it only at the first clock edge in
  // simulation, so the ports before that edge are not the design's.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < C; c++) begin
        req_held[c] = 0;
        snp_held[c] = 0;
        for (int t = 0; t < TXNS; t++) rsp_room[c][t] = 0;
        bad_req_credit[c] <= 1'b0;
        bad_snp_credit[c] <= 1'b0;
        bad_rdat[c] <= 1'b0;
        bad_line[c] <= 1'b0;
        bad_offer_reuse[c] <= 1'b0;
        bad_offer_answer[c] <= 1'b0;
        bad_offer_late[c] <= 1'b0;
        snp_held_at_offer[c] <= 0;
        snp_pulse_at_offer[c] <= 1'b0;
        bad_offer_credit[c] <= 1'b0;
        snp_on_last_credit[c] <= 1'b0;
        req_held_at_read[c] <= 0;
        bad_read_credit[c] <= 1'b0;
        req_on_last_credit[c] <= 1'b0;
      end
      line_open.delete();
      offer_line.delete();
      offer_cycle.delete();
    end else begin
      now++;
      for (int c = 0; c < C; c++) begin
        int t;
        longint unsigned key;

        // Check the credits held when an offer or a line snoop leaves
        bad_offer_credit[c] <= 1'b0;
        if (snp_valid[c] && snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_STASH) begin
          snp_held_at_offer[c]  <= snp_held[c];
          snp_pulse_at_offer[c] <= snp_credit[c];
          if (snp_held[c] < OFFER_MIN_CREDITS) bad_offer_credit[c] <= 1'b1;
        end
        snp_on_last_credit[c] <= snp_valid[c] && snp_held[c] == 1 &&
            (snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_SHARED || snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_INV);

        // Check the REQ credits held when a request leaves
        bad_read_credit[c] <= 1'b0;
        req_on_last_credit[c] <= 1'b0;
        if (req_valid[c] && req_held[c] > 0) begin
          case (req_op[c*REQ_OP_W+:REQ_OP_W])
            REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
              req_held_at_read[c] <= req_held[c];
              if (req_held[c] < READ_MIN_CREDITS) bad_read_credit[c] <= 1'b1;
            end
            REQ_WRITE_BACK, REQ_EVICT: if (req_held[c] == 1) req_on_last_credit[c] <= 1'b1;
            default: ;
          endcase
        end

        // Count request and snoop credits
        req_held[c] = req_held[c] + int'(req_credit[c]) - int'(req_valid[c]);
        snp_held[c] = snp_held[c] + int'(snp_credit[c]) - int'(snp_valid[c]);
        bad_req_credit[c] <= (req_held[c] < 0) || (req_held[c] > REQ_CREDITS);
        bad_snp_credit[c] <= (snp_held[c] < 0) || (snp_held[c] > SNP_CREDITS);

        // Take back a request sent without a credit, which the block drops with no credit
        if (req_held[c] < 0) req_held[c] = 0;

        // Check RDAT against the room each request reserved
        bad_rdat[c] <= 1'b0;
        if (rdat_valid[c]) begin
          t = int'(rdat_txid[c*TXID_W+:TXID_W]);
          if (rsp_room[c][t] == 0) bad_rdat[c] <= 1'b1;
          else if (rdat_last[c]) begin
            rsp_room[c][t] = 0;
            foreach (line_open[k])
            if ((k >> 56) == c && line_open[k] == t) begin
              line_open.delete(k);
              break;
            end
          end else rsp_room[c][t]--;
        end

        // Track one request per line
        bad_line[c] <= 1'b0;
        if (req_valid[c]) begin
          t   = int'(req_txid[c*TXID_W+:TXID_W]);
          key = (longint'(c) << 56) | longint'(req_addr[c*LINE_W+:LINE_W]);
          if (line_open.exists(key) || rsp_room[c][t] != 0) bad_line[c] <= 1'b1;
          line_open[key] = t;
          case (req_op[c*REQ_OP_W+:REQ_OP_W])
            REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: rsp_room[c][t] = 2;
            default: rsp_room[c][t] = 1;
          endcase
        end

        // An accepted offer opens a ReadShared of that core and ID, with room for a line
        bad_offer_answer[c] <= 1'b0;
        if (srsp_valid[c] && srsp_op[c*SRSP_OP_W+:SRSP_OP_W] >= SRSP_STASH_ACCEPT) begin
          key = (longint'(c) << 32) | longint'(srsp_home[c*HOME_W+:HOME_W]);
          if (!offer_line.exists(key)) bad_offer_answer[c] <= 1'b1;
          else begin
            if (srsp_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT) begin
              longint unsigned line_key;
              t = int'(srsp_txid[c*TXID_W+:TXID_W]);
              line_key = (longint'(c) << 56) | offer_line[key];
              if (line_open.exists(line_key) || rsp_room[c][t] != 0) bad_line[c] <= 1'b1;
              line_open[line_key] = t;
              rsp_room[c][t] = 2;
            end
            offer_line.delete(key);
            offer_cycle.delete(key);
          end
        end

        // Every offer is answered once, and an entry is not reused before its answer
        bad_offer_reuse[c] <= 1'b0;
        if (snp_valid[c] && snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_STASH) begin
          key = (longint'(c) << 32) | longint'(snp_home[c*HOME_W+:HOME_W]);
          if (offer_line.exists(key)) bad_offer_reuse[c] <= 1'b1;
          offer_line[key]  = longint'(snp_addr[c*LINE_W+:LINE_W]);
          offer_cycle[key] = now;
        end
      end
      foreach (offer_cycle[k])
      if (now - offer_cycle[k] > OFFER_ANSWER_LIMIT) begin
        bad_offer_late[int'(k>>32)] <= 1'b1;
        offer_cycle[k] = now;
      end
    end
  end

  genvar gc;
  genvar gs;
  generate
    for (gc = 0; gc < C; gc++) begin : g_core
      a_req_credits :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_req_credit[gc])
      else $error("core %0d: request credits out of range", gc);
      a_read_keeps_credit :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_read_credit[gc])
      else
        $error(
            "core %0d: read sent with %0d REQ credits held, %0d needed",
            gc,
            req_held_at_read[gc],
            READ_MIN_CREDITS
        );
      a_snp_credits :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_snp_credit[gc])
      else $error("core %0d: snoop credits out of range", gc);
      a_rdat_room :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_rdat[gc])
      else $error("core %0d: RDAT beyond the room the L2 reserved", gc);
      a_one_per_line :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_line[gc])
      else $error("core %0d: second request outstanding for a line or txid", gc);
      a_offer_answer :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_offer_answer[gc])
      else $error("core %0d: offer answer with no offer waiting for it", gc);
      a_offer_reuse :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_offer_reuse[gc])
      else $error("core %0d: SNP_STASH home reused before the earlier offer was answered", gc);
      a_offer_answered :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_offer_late[gc])
      else $error("core %0d: offer not answered within %0d cycles", gc, OFFER_ANSWER_LIMIT);
      a_reset_quiet :
      assert property (@(posedge clk) started && !rst_n |-> !req_credit[gc] && !rdat_valid[gc] && !snp_valid[gc])
      else $error("core %0d: port active in reset", gc);
    end

    for (gs = 0; gs < S; gs++) begin : g_slice
      a_ar_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_arvalid[gs] && !m_arready[gs] |=> m_arvalid[gs] && $stable(
          {m_arid[gs*MEM_ID_W+:MEM_ID_W], m_araddr[gs*P_PA+:P_PA], m_arlen[gs*8+:8],
           m_arsize[gs*3+:3], m_arburst[gs*2+:2]}
      ))
      else $error("slice %0d: AR changed before AREADY", gs);
      a_aw_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_awvalid[gs] && !m_awready[gs] |=> m_awvalid[gs] && $stable(
          {m_awid[gs*MEM_ID_W+:MEM_ID_W], m_awaddr[gs*P_PA+:P_PA], m_awlen[gs*8+:8],
           m_awsize[gs*3+:3], m_awburst[gs*2+:2]}
      ))
      else $error("slice %0d: AW changed before AWREADY", gs);
      a_w_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_wvalid[gs] && !m_wready[gs] |=> m_wvalid[gs] && $stable(
          {m_wdata[gs*MEM_DATA_W+:MEM_DATA_W], m_wstrb[gs*32+:32], m_wlast[gs], m_wuser[gs]}
      ))
      else $error("slice %0d: W changed before WREADY", gs);
      a_r_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_rvalid[gs] && !m_rready[gs] |=> m_rvalid[gs] && $stable(
          {m_rid[gs*MEM_ID_W+:MEM_ID_W], m_rdata[gs*MEM_DATA_W+:MEM_DATA_W], m_rresp[gs*2+:2],
           m_rlast[gs], m_ruser[gs]}
      ))
      else $error("slice %0d: R changed before RREADY", gs);
      a_b_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_bvalid[gs] && !m_bready[gs] |=> m_bvalid[gs] && $stable(
          {m_bid[gs*MEM_ID_W+:MEM_ID_W], m_bresp[gs*2+:2]}
      ))
      else $error("slice %0d: B changed before BREADY", gs);
      a_mem_reset_quiet :
      assert property (@(posedge clk) started && !rst_n |-> !m_arvalid[gs] && !m_awvalid[gs] && !m_wvalid[gs])
      else $error("slice %0d: memory request in reset", gs);
    end
  endgenerate

  // Note the messages that the covers below look for
  bit seen_last_credit_snoop;
  bit seen_last_credit_request;
  bit seen_srsp_lanes_one_slice;
  bit seen_wdat_grant_home;
  bit seen_wdat_range_home;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_last_credit_snoop <= 1'b0;
      seen_last_credit_request <= 1'b0;
      seen_srsp_lanes_one_slice <= 1'b0;
      seen_wdat_grant_home <= 1'b0;
      seen_wdat_range_home <= 1'b0;
    end else begin
      bit last_credit_snoop;
      bit last_credit_request;
      bit grant_home;
      bit range_home;
      int lanes[S];
      last_credit_snoop = 1'b0;
      last_credit_request = 1'b0;
      grant_home = 1'b0;
      range_home = 1'b0;
      for (int s = 0; s < S; s++) lanes[s] = 0;
      for (int c = 0; c < C; c++) begin
        if (snp_on_last_credit[c]) last_credit_snoop = 1'b1;
        if (req_on_last_credit[c]) last_credit_request = 1'b1;
        if (srsp_valid[c] && int'(srsp_home[c*HOME_W+HOME_LOCAL_W+:SLICE_W]) < S)
          lanes[srsp_home[c*HOME_W+HOME_LOCAL_W+:SLICE_W]]++;
        if (wdat_valid[c] && wdat_home[c*HOME_W+HOME_IDX_W+:HOME_KIND_W] == HOME_GRANT)
          grant_home = 1'b1;
        if (wdat_valid[c] && wdat_home[c*HOME_W+HOME_IDX_W+:HOME_KIND_W] == HOME_RANGE)
          range_home = 1'b1;
      end
      seen_last_credit_snoop <= last_credit_snoop;
      seen_last_credit_request <= last_credit_request;
      seen_srsp_lanes_one_slice <= 1'b0;
      for (int s = 0; s < S; s++) if (lanes[s] > 1) seen_srsp_lanes_one_slice <= 1'b1;
      seen_wdat_grant_home <= grant_home;
      seen_wdat_range_home <= range_home;
    end
  end

  c_last_credit_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) seen_last_credit_snoop);
  c_last_credit_request :
  cover property (@(posedge clk) disable iff (!rst_n) seen_last_credit_request);
  c_srsp_lanes_one_slice :
  cover property (@(posedge clk) disable iff (!rst_n) seen_srsp_lanes_one_slice);
  c_wdat_grant_home :
  cover property (@(posedge clk) disable iff (!rst_n) seen_wdat_grant_home);
  c_wdat_range_home :
  cover property (@(posedge clk) disable iff (!rst_n) seen_wdat_range_home);

  genvar go;
  generate
    for (go = 0; go < C; go++) begin : g_offer_credit
      a_offer_two_credits :
      assert property (@(posedge clk) disable iff (!rst_n) !bad_offer_credit[go])
      else
        $error(
            "core %0d: SNP_STASH sent with %0d SNP credits held, %0d needed (%0d returned in that cycle)",
            go,
            snp_held_at_offer[go],
            OFFER_MIN_CREDITS,
            snp_pulse_at_offer[go]
        );
    end
  endgenerate

  // Message kinds seen on any core port
  logic [7:0] seen_req;
  logic [7:0] seen_rsp;
  logic [3:0] seen_gnt;
  logic [7:0] seen_snp;
  logic [7:0] seen_srsp;
  logic seen_rdat_poison;
  logic seen_wdat_poison;

  always_comb begin
    seen_req = '0;
    seen_rsp = '0;
    seen_gnt = '0;
    seen_snp = '0;
    seen_srsp = '0;
    seen_rdat_poison = 1'b0;
    seen_wdat_poison = 1'b0;
    for (int c = 0; c < C; c++) begin
      if (req_valid[c]) seen_req[req_op[c*REQ_OP_W+:REQ_OP_W]] = 1'b1;
      if (rdat_valid[c]) begin
        seen_rsp[rdat_op[c*RSP_OP_W+:RSP_OP_W]] = 1'b1;
        seen_gnt[rdat_grant[c*GNT_W+:GNT_W]] = 1'b1;
        seen_rdat_poison |= rdat_poison[c];
      end
      if (snp_valid[c]) seen_snp[snp_op[c*SNP_OP_W+:SNP_OP_W]] = 1'b1;
      if (srsp_valid[c]) seen_srsp[srsp_op[c*SRSP_OP_W+:SRSP_OP_W]] = 1'b1;
      seen_wdat_poison |= wdat_valid[c] & wdat_poison[c];
    end
  end

  // Cover every message kind
  c_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) seen_req[REQ_READ_SHARED]);
  c_read_unique :
  cover property (@(posedge clk) disable iff (!rst_n) seen_req[REQ_READ_UNIQUE]);
  c_clean_unique :
  cover property (@(posedge clk) disable iff (!rst_n) seen_req[REQ_CLEAN_UNIQUE]);
  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) seen_req[REQ_WRITE_BACK]);
  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) seen_req[REQ_EVICT]);
  c_rsp_data :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_DATA]);
  c_rsp_grant :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_GRANT]);
  c_rsp_write_go :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_WRITE_GO]);
  c_rsp_write_stale :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_WRITE_STALE]);
  c_rsp_evict_ack :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_EVICT_ACK]);
  c_rsp_error :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_ERROR]);
  c_grant_s :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_DATA] && seen_gnt[GNT_S]);
  c_grant_e :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rsp[RSP_DATA] && seen_gnt[GNT_E]);
  c_grant_ro :
  cover property (@(posedge clk) disable iff (!rst_n) seen_gnt[GNT_RO]);
  c_snp_shared :
  cover property (@(posedge clk) disable iff (!rst_n) seen_snp[SNP_SHARED]);
  c_snp_inv :
  cover property (@(posedge clk) disable iff (!rst_n) seen_snp[SNP_INV]);
  c_snp_range_recall :
  cover property (@(posedge clk) disable iff (!rst_n) seen_snp[SNP_RANGE_RECALL]);
  c_snp_range_inv :
  cover property (@(posedge clk) disable iff (!rst_n) seen_snp[SNP_RANGE_INV]);
  c_srsp_ack_data :
  cover property (@(posedge clk) disable iff (!rst_n) seen_srsp[SRSP_ACK_DATA]);
  c_snp_stash :
  cover property (@(posedge clk) disable iff (!rst_n) seen_snp[SNP_STASH]);
  c_srsp_stash_accept :
  cover property (@(posedge clk) disable iff (!rst_n) seen_srsp[SRSP_STASH_ACCEPT]);
  c_srsp_stash_decline :
  cover property (@(posedge clk) disable iff (!rst_n) seen_srsp[SRSP_STASH_DECLINE]);
  c_rdat_poison :
  cover property (@(posedge clk) disable iff (!rst_n) seen_rdat_poison);
  c_wdat_poison :
  cover property (@(posedge clk) disable iff (!rst_n) seen_wdat_poison);
  c_stash_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_awvalid && s_awready && s_awburst == AXI_BURST_WRAP);
  c_stash_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_awvalid && s_awready && s_awburst == AXI_BURST_FIXED);
  c_stash_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) s_awvalid && s_awready && s_awsize < 3'd6);
  c_stash_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_bvalid && s_bready && s_bresp == AXI_RESP_SLVERR);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // Stash port handshakes
  a_saw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_awvalid && !s_awready |=> s_awvalid && $stable(
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser}
  ))
  else $error("stash AW changed before AWREADY");
  a_sw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_wvalid && !s_wready |=> s_wvalid && $stable(
      {s_wdata, s_wstrb, s_wlast}
  ))
  else $error("stash W changed before WREADY");
  a_sb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable(
      {s_bid, s_bresp}
  ))
  else $error("stash B changed before BREADY");
  a_stash_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |-> !s_awready && !s_wready && !s_bvalid)
  else $error("stash port accepts in reset");

  // The internal reset lasts two more cycles through the synchronizer
  a_sync_quiet :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> (!s_awready && !s_wready && req_credit == '0) [* 2])
  else $error("a port accepts before the internal reset ends");

  // APB access phase
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup not followed by access");
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("APB changed before PREADY");

  // Properties 1 and 3 at the ports: no S, E or RO copy beside an exclusive one, RO grants
  // only where a window allows them, no tracked copy in an OPEN window and no RO copy outside
  isl_llc_copies_sva #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA),
      .P_CHECK_WRITER(1),
      .P_CHECK_WINDOWS(P_CHECK_WINDOWS)
  ) u_copies (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_txid(req_txid),
      .rdat_valid(rdat_valid),
      .rdat_op(rdat_op),
      .rdat_txid(rdat_txid),
      .rdat_grant(rdat_grant),
      .rdat_last(rdat_last),
      .snp_valid(snp_valid),
      .snp_op(snp_op),
      .snp_addr(snp_addr),
      .snp_limit(snp_limit),
      .snp_home(snp_home),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .srsp_txid(srsp_txid),
      .win_state(win_state),
      .slice_gen(slice_gen),
      .cf_gen(cf_gen),
      .cf_win_base(cf_win_base),
      .cf_win_limit(cf_win_limit)
  );

endmodule

// Private copies followed at the core ports
//
// A range recall drops its copies only at the core's SRSP_RANGE_ACK, the latest moment the L2
// rules allow, so a copy that the L2 dropped earlier still counts until then.
module isl_llc_copies_sva (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_txid,
    rdat_valid,
    rdat_op,
    rdat_txid,
    rdat_grant,
    rdat_last,
    snp_valid,
    snp_op,
    snp_addr,
    snp_limit,
    snp_home,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    win_state,
    slice_gen,
    cf_gen,
    cf_win_base,
    cf_win_limit
);

  parameter int P_CORES = 8;
  parameter int P_SLICES = 4;
  parameter int P_SETS = 2048;
  parameter int P_WAYS = 16;
  parameter int P_MSHRS = 32;
  parameter int P_WBS = 16;
  parameter int P_WATS = 40;
  parameter int P_SNPS = 16;
  parameter int P_WAITS = 16;
  parameter int P_GRANTS = 64;
  parameter int P_PA = 40;
  parameter bit P_CHECK_WRITER = 1;
  parameter bit P_CHECK_WINDOWS = 0;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam int C = P_CORES;
  localparam int TXNS = 1 << TXID_W;
  localparam int GENS = 1 << GEN_W;
  localparam byte COPY_S = 1;
  localparam byte COPY_E = 2;
  localparam byte COPY_RO = 3;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] req_valid;
  input logic [C*REQ_OP_W-1:0] req_op;
  input logic [C*LINE_W-1:0] req_addr;
  input logic [C*TXID_W-1:0] req_txid;
  input logic [C-1:0] rdat_valid;
  input logic [C*RSP_OP_W-1:0] rdat_op;
  input logic [C*TXID_W-1:0] rdat_txid;
  input logic [C*GNT_W-1:0] rdat_grant;
  input logic [C-1:0] rdat_last;
  input logic [C-1:0] snp_valid;
  input logic [C*SNP_OP_W-1:0] snp_op;
  input logic [C*LINE_W-1:0] snp_addr;
  input logic [C*LINE_W-1:0] snp_limit;
  input logic [C*HOME_W-1:0] snp_home;
  input logic [C-1:0] srsp_valid;
  input logic [C*SRSP_OP_W-1:0] srsp_op;
  input logic [C*HOME_W-1:0] srsp_home;
  input logic [C*TXID_W-1:0] srsp_txid;
  input logic [P_SLICES*WINDOWS*WIN_ST_W-1:0] win_state;
  input logic [P_SLICES*GEN_W-1:0] slice_gen;
  input logic [GEN_W-1:0] cf_gen;
  input logic [WINDOWS*PAGE_W-1:0] cf_win_base;
  input logic [WINDOWS*PAGE_W-1:0] cf_win_limit;

  // Open transactions per core and transaction ID
  longint unsigned tx_line[C][TXNS];
  bit tx_read_shared[C][TXNS];
  bit tx_mark[C][TXNS];

  // Copies keyed by core and line, range recalls keyed by core and home tag
  byte copy_st[longint unsigned];
  longint unsigned offer_at[longint unsigned];
  longint unsigned recall_lo[longint unsigned];
  longint unsigned recall_hi[longint unsigned];

  // Window base and limit of every generation seen
  logic [WINDOWS*PAGE_W-1:0] gen_base[GENS];
  logic [WINDOWS*PAGE_W-1:0] gen_limit[GENS];
  logic [P_SLICES*(WINDOWS*WIN_ST_W+GEN_W)-1:0] win_seen;

  // Failures of the cycle and counts for the summary
  bit bad_writer;
  bit bad_ro_grant;
  bit bad_open_copy;
  bit bad_ro_copy;
  string why;
  int unsigned n_writer_checks;
  int unsigned n_ro_beats;
  int unsigned n_ro_marked;
  int unsigned n_ro_closed;
  int unsigned n_recall_drops;
  int unsigned n_scans;

  function automatic longint unsigned key_of(int core, longint unsigned line);
    return (longint'(core) << 56) | line;
  endfunction

  function automatic byte copy_of(int core, longint unsigned line);
    longint unsigned key;
    key = key_of(core, line);
    return copy_st.exists(key) ? copy_st[key] : 0;
  endfunction

  function automatic void drop(int core, longint unsigned line);
    copy_st.delete(key_of(core, line));
  endfunction

  // Home slice, the XOR of the SLICE_W-bit groups of the line address
  function automatic int unsigned home_of(longint unsigned line);
    int unsigned s;
    s = 0;
    if (P_SLICES <= 1) return 0;
    for (int b = 0; b < LINE_W; b += SLICE_W) s ^= int'((line >> b) & ((64'd1 << SLICE_W) - 1));
    return s;
  endfunction

  // Whether a window over the line is not CLOSED (bit 0) or OPEN (bit 1) in its home slice
  function automatic bit [1:0] windows_of(longint unsigned line);
    int unsigned s;
    logic [GEN_W-1:0] g;
    longint unsigned page;
    longint unsigned base;
    longint unsigned limit;
    logic [WIN_ST_W-1:0] st;
    bit [1:0] r;
    r = 2'b00;
    s = home_of(line);
    g = slice_gen[s*GEN_W+:GEN_W];
    page = line >> (PAGE_OFS_W - LINE_OFS_W);
    for (int w = 0; w < WINDOWS; w++) begin
      base = longint'(gen_base[g][w*PAGE_W+:PAGE_W]);
      limit = longint'(gen_limit[g][w*PAGE_W+:PAGE_W]);
      st = win_state[(s*WINDOWS+w)*WIN_ST_W+:WIN_ST_W];
      if (page >= base && page <= limit) begin
        if (st != WIN_CLOSED) r[0] = 1'b1;
        if (st == WIN_OPEN) r[1] = 1'b1;
      end
    end
    return r;
  endfunction

  // Check a grant beat against the copies of the other cores
  function automatic void check_writer(int core, longint unsigned line, logic [GNT_W-1:0] gnt);
    byte other;
    if (!P_CHECK_WRITER) return;
    n_writer_checks++;
    for (int o = 0; o < C; o++) begin
      if (o == core) continue;
      other = copy_of(o, line);
      if ((gnt == GNT_E && other != 0) || (gnt != GNT_E && other == COPY_E)) begin
        bad_writer = 1'b1;
        why = $sformatf(
            "core %0d granted %0d on line %h while core %0d holds copy %0d",
            core,
            gnt,
            line,
            o,
            other
        );
      end
    end
  endfunction

  // Check one copy against the windows over its line
  function automatic void check_copy(int core, longint unsigned line, byte st);
    bit [1:0] win;
    if (!P_CHECK_WINDOWS) return;
    win = windows_of(line);
    if ((st == COPY_S || st == COPY_E) && win[1]) begin
      bad_open_copy = 1'b1;
      why = $sformatf("core %0d holds copy %0d of line %h in an OPEN window", core, st, line);
    end
    if (st == COPY_RO && !win[0]) begin
      bad_ro_copy = 1'b1;
      why = $sformatf("core %0d holds an RO copy of line %h outside a window that is not CLOSED",
                      core, line);
    end
  endfunction

  // Take one RDAT message
  function automatic void take_rdat(int core);
    int t;
    longint unsigned line;
    logic [RSP_OP_W-1:0] op;
    logic [GNT_W-1:0] gnt;
    bit [1:0] win;
    byte st;
    t = int'(rdat_txid[core*TXID_W+:TXID_W]);
    line = tx_line[core][t];
    op = rdat_op[core*RSP_OP_W+:RSP_OP_W];
    gnt = rdat_grant[core*GNT_W+:GNT_W];

    // An RO grant needs a window that is not CLOSED, or a read that a SnpRangeInv marked
    if (P_CHECK_WINDOWS && gnt == GNT_RO) begin
      n_ro_beats++;
      if (tx_mark[core][t]) n_ro_marked++;
      win = windows_of(line);
      if (!win[0]) begin
        if (tx_mark[core][t]) n_ro_closed++;
        else begin
          bad_ro_grant = 1'b1;
          why = $sformatf("core %0d granted RO on line %h, no window open and the read unmarked",
                          core, line);
        end
      end
    end

    case (op)
      RSP_DATA: begin
        if (!(gnt == GNT_RO && tx_mark[core][t])) check_writer(core, line, gnt);
        if (rdat_last[core]) begin
          st = (gnt == GNT_E) ? COPY_E : (gnt == GNT_S) ? COPY_S : COPY_RO;
          if (gnt == GNT_RO && tx_mark[core][t]) st = 0;
          if (st != 0) begin
            copy_st[key_of(core, line)] = st;
            check_copy(core, line, st);
          end
        end
      end
      RSP_GRANT: begin
        check_writer(core, line, gnt);
        copy_st[key_of(core, line)] = COPY_E;
        check_copy(core, line, COPY_E);
      end
      RSP_WRITE_GO, RSP_WRITE_STALE: drop(core, line);
      default: ;
    endcase
  endfunction

  // Take one snoop
  function automatic void take_snoop(int core);
    logic [SNP_OP_W-1:0] op;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned key;
    longint unsigned gone[$];
    op = snp_op[core*SNP_OP_W+:SNP_OP_W];
    lo = longint'(snp_addr[core*LINE_W+:LINE_W]);
    hi = longint'(snp_limit[core*LINE_W+:LINE_W]);
    case (op)
      SNP_INV: drop(core, lo);
      SNP_SHARED: if (copy_of(core, lo) == COPY_E) copy_st[key_of(core, lo)] = COPY_S;
      SNP_STASH: offer_at[(longint'(core)<<32)|longint'(snp_home[core*HOME_W+:HOME_W])] = lo;
      SNP_RANGE_INV: begin
        foreach (copy_st[k])
        if ((k >> 56) == core && (k & 56'hFF_FFFF_FFFF_FFFF) >= lo &&
            (k & 56'hFF_FFFF_FFFF_FFFF) <= hi && copy_st[k] == COPY_RO)
          gone.push_back(k);
        foreach (gone[i]) copy_st.delete(gone[i]);
        for (int t = 0; t < TXNS; t++)
        if (tx_read_shared[core][t] && tx_line[core][t] >= lo && tx_line[core][t] <= hi)
          tx_mark[core][t] = 1'b1;
      end
      default: begin
        key = (longint'(core) << 32) | longint'(snp_home[core*HOME_W+:HOME_W]);
        recall_lo[key] = lo;
        recall_hi[key] = hi;
      end
    endcase
  endfunction

  // An accept opens a ReadShared of the offered line with the ID it carries
  function automatic void take_offer_answer(int core);
    longint unsigned key;
    int t;
    key = (longint'(core) << 32) | longint'(srsp_home[core*HOME_W+:HOME_W]);
    if (!offer_at.exists(key)) return;
    if (srsp_op[core*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT) begin
      t = int'(srsp_txid[core*TXID_W+:TXID_W]);
      tx_line[core][t] = offer_at[key];
      tx_read_shared[core][t] = 1'b1;
      tx_mark[core][t] = 1'b0;
    end
    offer_at.delete(key);
  endfunction

  // Drop every copy of a recalled range at its acknowledgment
  function automatic void take_range_ack(int core);
    longint unsigned key;
    longint unsigned gone[$];
    key = (longint'(core) << 32) | longint'(srsp_home[core*HOME_W+:HOME_W]);
    if (!recall_lo.exists(key)) return;
    foreach (copy_st[k])
    if ((k >> 56) == core && (k & 56'hFF_FFFF_FFFF_FFFF) >= recall_lo[key] &&
        (k & 56'hFF_FFFF_FFFF_FFFF) <= recall_hi[key])
      gone.push_back(k);
    foreach (gone[i]) copy_st.delete(gone[i]);
    n_recall_drops += gone.size();
    recall_lo.delete(key);
    recall_hi.delete(key);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_st.delete();
      offer_at.delete();
      recall_lo.delete();
      recall_hi.delete();
      for (int c = 0; c < C; c++)
      for (int t = 0; t < TXNS; t++) begin
        tx_read_shared[c][t] = 1'b0;
        tx_mark[c][t] = 1'b0;
      end
      win_seen = '0;
      bad_writer = 1'b0;
      bad_ro_grant = 1'b0;
      bad_open_copy = 1'b0;
      bad_ro_copy = 1'b0;
    end else begin
      bit [P_SLICES*(WINDOWS*WIN_ST_W+GEN_W)-1:0] now_seen;
      bad_writer = 1'b0;
      bad_ro_grant = 1'b0;
      bad_open_copy = 1'b0;
      bad_ro_copy = 1'b0;
      gen_base[cf_gen] = cf_win_base;
      gen_limit[cf_gen] = cf_win_limit;

      // Requests and range acknowledgments were sent before this cycle's messages were seen
      for (int c = 0; c < C; c++) begin
        if (req_valid[c]) begin
          int t;
          t = int'(req_txid[c*TXID_W+:TXID_W]);
          tx_line[c][t] = longint'(req_addr[c*LINE_W+:LINE_W]);
          tx_read_shared[c][t] = (req_op[c*REQ_OP_W+:REQ_OP_W] == REQ_READ_SHARED);
          tx_mark[c][t] = 1'b0;
          if (req_op[c*REQ_OP_W+:REQ_OP_W] == REQ_EVICT) drop(c, tx_line[c][t]);
        end
        if (srsp_valid[c] && srsp_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_RANGE_ACK) take_range_ack(c);
        if (srsp_valid[c] && srsp_op[c*SRSP_OP_W+:SRSP_OP_W] >= SRSP_STASH_ACCEPT)
          take_offer_answer(c);
      end

      // Responses before snoops, as the L2 takes them
      for (int c = 0; c < C; c++) begin
        if (rdat_valid[c]) begin
          take_rdat(c);
          if (rdat_last[c]) tx_read_shared[c][int'(rdat_txid[c*TXID_W+:TXID_W])] = 1'b0;
        end
      end
      for (int c = 0; c < C; c++) if (snp_valid[c]) take_snoop(c);

      // Check every copy again when a slice changes a window state or its generation
      now_seen = {win_state, slice_gen};
      if (P_CHECK_WINDOWS && now_seen != win_seen) begin
        n_scans++;
        foreach (copy_st[k]) check_copy(int'(k >> 56), k & 56'hFF_FFFF_FFFF_FFFF, copy_st[k]);
      end
      win_seen = now_seen;
      if (bad_writer || bad_ro_grant || bad_open_copy || bad_ro_copy)
        $display("[%0t] copies: %s", $time, why);
    end
  end

  a_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_writer)
  else $error("property 1 at the ports: a second copy beside an exclusive one");

  a_ro_grant_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_ro_grant)
  else $error("property 3: RO grant outside a window that is not CLOSED, read not marked");

  a_no_tracked_copy_open :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_open_copy)
  else $error("property 3: S or E copy in an OPEN window");

  a_no_ro_copy_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_ro_copy)
  else $error("property 3: RO copy outside a window that is not CLOSED");

  final begin
    if (P_CHECK_WRITER)
      $display("copies: %0d grant beats checked for a single writer", n_writer_checks);
    if (P_CHECK_WINDOWS)
      $display(
          "copies: %0d RO beats checked, %0d to marked reads, %0d of them after CLOSED, %0d window scans, %0d copies dropped at range recalls",
          n_ro_beats,
          n_ro_marked,
          n_ro_closed,
          n_scans,
          n_recall_drops
      );
  end

endmodule
