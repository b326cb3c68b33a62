// LLC formal harness

module isl_llc_formal (
    clk,
    any_req_valid,
    any_req_op,
    any_req_addr,
    any_req_beat,
    any_req_txid,
    any_req_part,
    any_snp_data,
    any_ack_go,
    any_wdat_go,
    any_wdat_poison,
    any_s_aw_go,
    any_s_awid,
    any_s_awaddr,
    any_s_awuser,
    any_s_w_go,
    any_s_wfull,
    any_m_arready,
    any_m_r_go,
    any_m_r_pick,
    any_m_rresp,
    any_m_ruser,
    any_m_awready,
    any_m_wready,
    any_m_b_go,
    any_m_b_pick,
    any_m_bresp,
    any_apb_go,
    any_apb_reg,
    any_apb_wdata,
    any_track_line
);

  parameter P_CORES = 2;
  parameter P_SLICES = 1;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"
  `include "isl_tag_fields.vh"

  // Environment limits
`ifdef ONE_TX
  localparam TX_MAX = 1;
`else
  localparam TX_MAX = 2;
`endif
  localparam ACK_DEPTH = 4;
  localparam WD_DEPTH = 4;
  localparam WD_W = 2;
  localparam ACK_WAIT_MAX = 2;
  localparam WD_WAIT_MAX = 2;
  localparam MEM_WAIT_MAX = 6;
`ifdef RSP_BOUND_CYCLES
  localparam RSP_BOUND = `RSP_BOUND_CYCLES;
`else
  localparam RSP_BOUND = 96;
`endif
  localparam AGE_W = 8;
  localparam [TXID_W-1:0] TXID_LIMIT = TX_MAX;

  // Addresses come from eight tags per set, enough to overflow every set
  localparam TAG_FREE = 3;

  // Runs that do not need stash writes or configuration changes leave those ports idle
`ifdef NO_STASH
  localparam STASH_ON = 1'b0;
`else
  localparam STASH_ON = 1'b1;
`endif
`ifdef NO_APB
  localparam APB_ON = 1'b0;
`else
  localparam APB_ON = 1'b1;
`endif

  input clk;
  input [P_CORES-1:0] any_req_valid;
  input [P_CORES*REQ_OP_W-1:0] any_req_op;
  input [P_CORES*LINE_W-1:0] any_req_addr;
  input [P_CORES-1:0] any_req_beat;
  input [P_CORES*TXID_W-1:0] any_req_txid;
  input [P_CORES*PART_W-1:0] any_req_part;
  input [P_CORES-1:0] any_snp_data;
  input [P_CORES-1:0] any_ack_go;
  input [P_CORES-1:0] any_wdat_go;
  input [P_CORES-1:0] any_wdat_poison;
  input any_s_aw_go;
  input [STASH_ID_W-1:0] any_s_awid;
  input [P_PA-1:0] any_s_awaddr;
  input [STASH_USER_W-1:0] any_s_awuser;
  input any_s_w_go;
  input any_s_wfull;
  input any_m_arready;
  input any_m_r_go;
  input [MSHR_W-1:0] any_m_r_pick;
  input [1:0] any_m_rresp;
  input any_m_ruser;
  input any_m_awready;
  input any_m_wready;
  input any_m_b_go;
  input [WAT_W-1:0] any_m_b_pick;
  input [1:0] any_m_bresp;
  input any_apb_go;
  input [3:0] any_apb_reg;
  input [31:0] any_apb_wdata;
  input [LINE_W-1:0] any_track_line;

  integer c;
  integer t;
  integer i;

  // Data values do not matter to these properties, so every data input is tied to zero

  // Hold reset for two cycles, then let traffic start once the tag walk is over.
  // The proof scripts simulate these cycles and start the search from the state they reach.
  localparam [3:0] BOOT_CYCLES = 4'd14;
  reg [3:0] env_boot = 4'd0;
  wire rst_n = (env_boot >= 4'd2);
  wire env_live = (env_boot == BOOT_CYCLES);
  always @(posedge clk) begin
    if (!env_live) env_boot <= env_boot + 4'd1;
  end
`ifdef ONE_CORE
  localparam [P_CORES-1:0] CORES_ON = 1;
`else
  localparam [P_CORES-1:0] CORES_ON = {P_CORES{1'b1}};
`endif
  wire [P_CORES-1:0] env_req_valid = env_live ? (any_req_valid & CORES_ON) : {P_CORES{1'b0}};

  // Design ports
  wire [P_CORES-1:0] req_credit;
  wire [P_CORES-1:0] rdat_valid;
  wire [P_CORES*RSP_OP_W-1:0] rdat_op;
  wire [P_CORES*TXID_W-1:0] rdat_txid;
  wire [P_CORES*GNT_W-1:0] rdat_grant;
  wire [P_CORES-1:0] rdat_beat;
  wire [P_CORES-1:0] rdat_last;
  wire [P_CORES-1:0] rdat_poison;
  wire [P_CORES*HOME_W-1:0] rdat_home;
  wire [P_CORES*BEAT_BITS-1:0] rdat_data;
  wire [P_CORES-1:0] snp_valid;
  wire [P_CORES*SNP_OP_W-1:0] snp_op;
  wire [P_CORES*LINE_W-1:0] snp_addr;
  wire [P_CORES*LINE_W-1:0] snp_limit;
  wire [P_CORES*HOME_W-1:0] snp_home;
  reg [P_CORES-1:0] snp_credit;
  reg [P_CORES-1:0] srsp_valid;
  reg [P_CORES*SRSP_OP_W-1:0] srsp_op;
  reg [P_CORES*HOME_W-1:0] srsp_home;
  reg [P_CORES-1:0] wdat_valid;
  reg [P_CORES*HOME_W-1:0] wdat_home;
  reg [P_CORES-1:0] wdat_beat;
  reg [P_CORES-1:0] wdat_last;
  wire s_awready;
  wire s_wready;
  wire s_bvalid;
  wire [STASH_ID_W-1:0] s_bid;
  wire [1:0] s_bresp;
  wire [P_SLICES-1:0] m_arvalid;
  wire [P_SLICES*MEM_ID_W-1:0] m_arid;
  wire [P_SLICES*P_PA-1:0] m_araddr;
  wire [P_SLICES*8-1:0] m_arlen;
  wire [P_SLICES*3-1:0] m_arsize;
  wire [P_SLICES*2-1:0] m_arburst;
  wire [P_SLICES-1:0] m_rready;
  wire [P_SLICES-1:0] m_awvalid;
  wire [P_SLICES*MEM_ID_W-1:0] m_awid;
  wire [P_SLICES*P_PA-1:0] m_awaddr;
  wire [P_SLICES*8-1:0] m_awlen;
  wire [P_SLICES*3-1:0] m_awsize;
  wire [P_SLICES*2-1:0] m_awburst;
  wire [P_SLICES-1:0] m_wvalid;
  wire [P_SLICES*MEM_DATA_W-1:0] m_wdata;
  wire [P_SLICES*32-1:0] m_wstrb;
  wire [P_SLICES-1:0] m_wlast;
  wire [P_SLICES-1:0] m_wuser;
  wire [P_SLICES-1:0] m_bready;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // Stash master state
  reg env_saw_valid;
  reg [STASH_ID_W-1:0] env_saw_id;
  reg [P_PA-1:0] env_saw_addr;
  reg [STASH_USER_W-1:0] env_saw_user;
  reg env_sw_valid;
  reg env_sw_full;
  reg [2:0] env_sw_owed;

  // Memory slave state
  reg env_r_busy;
  reg env_r_second;
  reg [MSHR_W-1:0] env_r_id;
  reg [1:0] env_r_resp;
  reg env_r_user;
  reg [P_MSHRS-1:0] env_rd_pend;
  reg [P_WATS-1:0] env_aw_pend;
  reg [P_WATS-1:0] env_w_done;
  reg [WAT_W-1:0] env_wq_id[0:1];
  reg [1:0] env_wq_count;
  reg env_b_busy;
  reg [WAT_W-1:0] env_b_id;
  reg [1:0] env_b_resp;

  // APB master state
  reg [1:0] env_apb_state;
  reg [REG_ADDR_W-1:0] env_apb_addr;
  reg [31:0] env_apb_wdata;

  wire [P_SLICES-1:0] m_rvalid = env_r_busy;
  wire [P_SLICES*MEM_ID_W-1:0] m_rid = {{(MEM_ID_W - MSHR_W) {1'b0}}, env_r_id};
  wire [P_SLICES*MEM_ID_W-1:0] m_bid = {{(MEM_ID_W - WAT_W) {1'b0}}, env_b_id};
  wire [STASH_STRB_W-1:0] s_wstrb = env_sw_full ? {STASH_STRB_W{1'b1}} :
      {{(STASH_STRB_W / 2) {1'b0}}, {(STASH_STRB_W / 2) {1'b1}}};
  wire psel = (env_apb_state != 2'd0);
  wire penable = (env_apb_state == 2'd2);

  isl_llc #(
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
      .P_PA(P_PA)
  ) u_llc (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(env_req_valid),
      .req_op(any_req_op),
      .req_addr(any_req_addr),
      .req_beat(any_req_beat),
      .req_txid(any_req_txid),
      .req_part(any_req_part),
      .req_credit(req_credit),
      .rdat_valid(rdat_valid),
      .rdat_op(rdat_op),
      .rdat_txid(rdat_txid),
      .rdat_grant(rdat_grant),
      .rdat_beat(rdat_beat),
      .rdat_last(rdat_last),
      .rdat_poison(rdat_poison),
      .rdat_home(rdat_home),
      .rdat_data(rdat_data),
      .snp_valid(snp_valid),
      .snp_op(snp_op),
      .snp_addr(snp_addr),
      .snp_limit(snp_limit),
      .snp_home(snp_home),
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .wdat_valid(wdat_valid),
      .wdat_home(wdat_home),
      .wdat_beat(wdat_beat),
      .wdat_last(wdat_last),
      .wdat_poison(any_wdat_poison),
      .wdat_data({P_CORES * BEAT_BITS{1'b0}}),
      .s_awvalid(env_saw_valid),
      .s_awready(s_awready),
      .s_awid(env_saw_id),
      .s_awaddr(env_saw_addr),
      .s_awlen(8'd0),
      .s_awsize(3'd6),
      .s_awburst(AXI_BURST_INCR),
      .s_awuser(env_saw_user),
      .s_wvalid(env_sw_valid),
      .s_wready(s_wready),
      .s_wdata({STASH_DATA_W{1'b0}}),
      .s_wstrb(s_wstrb),
      .s_wlast(1'b1),
      .s_bvalid(s_bvalid),
      .s_bready(1'b1),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(any_m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata({P_SLICES * MEM_DATA_W{1'b0}}),
      .m_rresp(env_r_resp),
      .m_rlast(env_r_second),
      .m_ruser(env_r_user),
      .m_awvalid(m_awvalid),
      .m_awready(any_m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(any_m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_wuser(m_wuser),
      .m_bvalid(env_b_busy),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(env_b_resp),
      .psel(psel),
      .penable(penable),
      .pwrite(1'b1),
      .paddr(env_apb_addr),
      .pwdata(env_apb_wdata),
      .pstrb(4'hF),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // L2 models, one per core

  // Per-core request bookkeeping
  reg [4:0] env_cred[0:P_CORES-1];
  reg env_cred_seen[0:P_CORES-1];
  reg [TX_MAX-1:0] env_tx_busy[0:P_CORES-1];
  reg [LINE_W-1:0] env_tx_addr[0:P_CORES-1][0:TX_MAX-1];
  reg [REQ_OP_W-1:0] env_tx_op[0:P_CORES-1][0:TX_MAX-1];
  reg [AGE_W-1:0] env_tx_age[0:P_CORES-1][0:TX_MAX-1];

  // Tracked copy of the chosen line
  reg [LINE_W-1:0] env_line;
  reg env_line_fixed;
  reg [P_CORES-1:0] env_has;
  reg [P_CORES-1:0] env_excl;

  // Snoop answers, CompAcks and WDAT jobs
  reg [3:0] env_sc_owed[0:P_CORES-1];
  reg [HOME_W-1:0] env_ack_q[0:P_CORES-1][0:ACK_DEPTH-1];
  reg [2:0] env_ack_count[0:P_CORES-1];
  reg [1:0] env_ack_wait[0:P_CORES-1];
  reg [HOME_W-1:0] env_wd_q[0:P_CORES-1][0:WD_DEPTH-1];
  reg [WD_W:0] env_wd_count[0:P_CORES-1];
  reg env_wd_second[0:P_CORES-1];
  reg [1:0] env_wd_wait[0:P_CORES-1];

  // Decode per-core port fields
  wire [REQ_OP_W-1:0] req_op_c[0:P_CORES-1];
  wire [LINE_W-1:0] req_addr_c[0:P_CORES-1];
  wire [TXID_W-1:0] req_txid_c[0:P_CORES-1];
  wire [RSP_OP_W-1:0] rdat_op_c[0:P_CORES-1];
  wire [TXID_W-1:0] rdat_txid_c[0:P_CORES-1];
  wire [GNT_W-1:0] rdat_grant_c[0:P_CORES-1];
  wire [HOME_W-1:0] rdat_home_c[0:P_CORES-1];
  wire [SNP_OP_W-1:0] snp_op_c[0:P_CORES-1];
  wire [LINE_W-1:0] snp_addr_c[0:P_CORES-1];
  wire [HOME_W-1:0] snp_home_c[0:P_CORES-1];
  genvar g;
  generate
    for (g = 0; g < P_CORES; g = g + 1) begin : g_port
      assign req_op_c[g] = any_req_op[g*REQ_OP_W+:REQ_OP_W];
      assign req_addr_c[g] = any_req_addr[g*LINE_W+:LINE_W];
      assign req_txid_c[g] = any_req_txid[g*TXID_W+:TXID_W];
      assign rdat_op_c[g] = rdat_op[g*RSP_OP_W+:RSP_OP_W];
      assign rdat_txid_c[g] = rdat_txid[g*TXID_W+:TXID_W];
      assign rdat_grant_c[g] = rdat_grant[g*GNT_W+:GNT_W];
      assign rdat_home_c[g] = rdat_home[g*HOME_W+:HOME_W];
      assign snp_op_c[g] = snp_op[g*SNP_OP_W+:SNP_OP_W];
      assign snp_addr_c[g] = snp_addr[g*LINE_W+:LINE_W];
      assign snp_home_c[g] = snp_home[g*HOME_W+:HOME_W];
    end
  endgenerate

  // Classify responses and snoop answers
  reg [P_CORES-1:0] env_rsp_end;
  reg [P_CORES-1:0] env_rsp_tracked;
  reg [P_CORES-1:0] env_rsp_writego;
  reg [P_CORES-1:0] env_snp_line;
  reg [P_CORES-1:0] env_snp_has_data;
  reg [P_CORES-1:0] env_wb_line;
  reg [P_CORES-1:0] env_ack_send;
  reg [P_CORES-1:0] env_wd_send;
  reg [TX_MAX-1:0] env_txid_dec[0:P_CORES-1];
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      env_rsp_end[c] = rdat_valid[c] && rdat_last[c];
      env_rsp_tracked[c] = env_rsp_end[c] &&
          ((rdat_op_c[c] == RSP_DATA) || (rdat_op_c[c] == RSP_GRANT)) &&
          ((rdat_grant_c[c] == GNT_S) || (rdat_grant_c[c] == GNT_E));
      env_rsp_writego[c] = rdat_valid[c] && (rdat_op_c[c] == RSP_WRITE_GO);
      env_snp_line[c] = snp_valid[c] && (snp_addr_c[c] == env_line);
      env_wb_line[c] = 1'b0;
      for (t = 0; t < TX_MAX; t = t + 1) begin
        if (env_tx_busy[c][t] && (env_tx_op[c][t] == REQ_WRITE_BACK) && (env_tx_addr[c][t] == env_line))
          env_wb_line[c] = 1'b1;
      end

      // Answer with data only from room in the WDAT queue, and for the chosen line only as its owner
      env_snp_has_data[c] = snp_valid[c] && any_snp_data[c] && (env_wd_count[c] <= 1) &&
          ((snp_op_c[c] == SNP_SHARED) || (snp_op_c[c] == SNP_INV)) &&
          (!env_snp_line[c] || (env_has[c] && env_excl[c]) || env_wb_line[c]);
      env_ack_send[c] = !snp_valid[c] && (env_ack_count[c] != 0) &&
          (any_ack_go[c] || (env_ack_wait[c] == ACK_WAIT_MAX));
      env_wd_send[c] = (env_wd_count[c] != 0) &&
          (any_wdat_go[c] || (env_wd_wait[c] == WD_WAIT_MAX) || env_wd_second[c]);
      for (t = 0; t < TX_MAX; t = t + 1) begin
        env_txid_dec[c][t] = (rdat_txid_c[c] == t);
      end
    end
  end

  // Constrain requests to the L2 rules
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      if (env_req_valid[c]) begin
        assume (env_cred[c] != 0);
        assume (req_txid_c[c] < TXID_LIMIT);
        assume (req_op_c[c] <= REQ_EVICT);
        assume (req_addr_c[c][LINE_W-1:SET_W+TAG_FREE] == 0);
        if (req_op_c[c] == REQ_WRITE_BACK) assume (env_wd_count[c] == 0);
        for (t = 0; t < TX_MAX; t = t + 1) begin
          if (req_txid_c[c] == t) assume (!env_tx_busy[c][t]);
          if (env_tx_busy[c][t]) assume (env_tx_addr[c][t] != req_addr_c[c]);
        end
        if (req_addr_c[c] == env_line) begin
          if (env_has[c] && env_excl[c])
            assume ((req_op_c[c] == REQ_WRITE_BACK) || (req_op_c[c] == REQ_EVICT));
            else if (env_has[c])
              assume ((req_op_c[c] == REQ_CLEAN_UNIQUE) || (req_op_c[c] == REQ_EVICT));
              else assume ((req_op_c[c] == REQ_READ_SHARED) || (req_op_c[c] == REQ_READ_UNIQUE));
        end
      end
    end
  end

  // Fix the tracked line after the first cycle
  always @* begin
    if (env_line_fixed) assume (any_track_line == env_line);
  end

  // Update L2 state
  always @(posedge clk) begin
    env_line_fixed <= env_live;
    env_line <= any_track_line;
    if (!rst_n) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        env_cred[c] <= 5'd0;
        env_cred_seen[c] <= 1'b0;
        env_tx_busy[c] <= {TX_MAX{1'b0}};
        env_sc_owed[c] <= 4'd0;
        env_ack_count[c] <= 3'd0;
        env_ack_wait[c] <= 2'd0;
        env_wd_count[c] <= {(WD_W + 1) {1'b0}};
        env_wd_second[c] <= 1'b0;
        env_wd_wait[c] <= 2'd0;
        srsp_valid[c] <= 1'b0;
        snp_credit[c] <= 1'b0;
      end
      env_has  <= {P_CORES{1'b0}};
      env_excl <= {P_CORES{1'b0}};
    end else begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        // Count REQ credits
        env_cred[c] <= env_cred[c] + req_credit[c] - env_req_valid[c];
        if (req_credit[c]) env_cred_seen[c] <= 1'b1;

        // Track outstanding transactions
        for (t = 0; t < TX_MAX; t = t + 1) begin
          if (env_tx_busy[c][t]) env_tx_age[c][t] <= env_tx_age[c][t] + 1'b1;
          if (env_rsp_end[c] && env_txid_dec[c][t]) env_tx_busy[c][t] <= 1'b0;
          if (env_req_valid[c] && (req_txid_c[c] == t)) begin
            env_tx_busy[c][t] <= 1'b1;
            env_tx_addr[c][t] <= req_addr_c[c];
            env_tx_op[c][t]   <= req_op_c[c];
            env_tx_age[c][t]  <= {AGE_W{1'b0}};
          end
        end

        // Follow the chosen line
        if (env_rsp_tracked[c]) begin
          for (t = 0; t < TX_MAX; t = t + 1) begin
            if (env_txid_dec[c][t] && env_tx_busy[c][t] && (env_tx_addr[c][t] == env_line)) begin
              env_has[c]  <= 1'b1;
              env_excl[c] <= (rdat_grant_c[c] == GNT_E);
            end
          end
        end
        if (env_snp_line[c] && (snp_op_c[c] == SNP_SHARED)) env_excl[c] <= 1'b0;
        if (env_snp_line[c] && (snp_op_c[c] != SNP_SHARED)) env_has[c] <= 1'b0;
        if (env_req_valid[c] && (req_addr_c[c] == env_line) &&
            ((req_op_c[c] == REQ_WRITE_BACK) || (req_op_c[c] == REQ_EVICT)))
          env_has[c] <= 1'b0;

        // Answer every snoop in the next cycle
        srsp_valid[c] <= snp_valid[c] || env_ack_send[c];
        if (snp_valid[c]) begin
          srsp_home[c*HOME_W+:HOME_W] <= snp_home_c[c];
          if ((snp_op_c[c] == SNP_RANGE_RECALL) || (snp_op_c[c] == SNP_RANGE_INV))
            srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_RANGE_ACK;
          else if (env_snp_has_data[c]) srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_ACK_DATA;
          else srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_ACK;
        end else if (env_ack_send[c]) begin
          srsp_home[c*HOME_W+:HOME_W] <= env_ack_q[c][0];
          srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_COMP_ACK;
        end

        // Return SNP credits after the first REQ credit
        snp_credit[c] <= (env_sc_owed[c] != 0) && !snp_credit[c];
        env_sc_owed[c] <= env_sc_owed[c] + ((req_credit[c] && !env_cred_seen[c]) ? 4'd4 : 4'd0) +
            (snp_valid[c] ? 4'd1 : 4'd0) - ((env_sc_owed[c] != 0) && !snp_credit[c] ? 4'd1 : 4'd0);

        // Queue CompAck after the last message of a tracked grant
        if (env_ack_send[c]) begin
          for (i = 0; i < ACK_DEPTH - 1; i = i + 1) env_ack_q[c][i] <= env_ack_q[c][i+1];
        end
        if (env_rsp_tracked[c])
          env_ack_q[c][env_ack_count[c]-(env_ack_send[c]?3'd1 : 3'd0)] <= rdat_home_c[c];
        env_ack_count[c] <= env_ack_count[c] + env_rsp_tracked[c] - env_ack_send[c];
        if (env_ack_send[c] || (env_ack_count[c] == 0)) env_ack_wait[c] <= 2'd0;
        else if (env_ack_wait[c] != ACK_WAIT_MAX) env_ack_wait[c] <= env_ack_wait[c] + 2'd1;
      end
    end
  end

  // Send WDAT beats, snoop data and WriteBack data in arrival order
  reg [WD_W:0] env_wd_pos_a[0:P_CORES-1];
  reg [WD_W:0] env_wd_pos_b[0:P_CORES-1];
  reg [WD_W:0] env_wd_pop  [0:P_CORES-1];
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      env_wd_pop[c]   = (env_wd_send[c] && env_wd_second[c]) ? 1 : 0;
      env_wd_pos_a[c] = env_wd_count[c] - env_wd_pop[c];
      env_wd_pos_b[c] = env_wd_pos_a[c] + (env_snp_has_data[c] ? 1 : 0);
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      wdat_valid <= {P_CORES{1'b0}};
    end else begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        wdat_valid[c] <= env_wd_send[c];
        wdat_home[c*HOME_W+:HOME_W] <= env_wd_q[c][0];
        wdat_beat[c] <= env_wd_second[c];
        wdat_last[c] <= env_wd_second[c];
        if (env_wd_send[c]) env_wd_second[c] <= !env_wd_second[c];
        if (env_wd_pop[c] != 0) begin
          for (i = 0; i < WD_DEPTH - 1; i = i + 1) env_wd_q[c][i] <= env_wd_q[c][i+1];
        end
        if (env_snp_has_data[c]) env_wd_q[c][env_wd_pos_a[c]] <= snp_home_c[c];
        if (env_rsp_writego[c]) env_wd_q[c][env_wd_pos_b[c]] <= rdat_home_c[c];
        env_wd_count[c] <= env_wd_pos_b[c] + (env_rsp_writego[c] ? 1 : 0);
        if (env_wd_send[c] || (env_wd_count[c] == 0)) env_wd_wait[c] <= 2'd0;
        else if (env_wd_wait[c] != WD_WAIT_MAX) env_wd_wait[c] <= env_wd_wait[c] + 2'd1;
      end
    end
  end

  // Stash master: single-beat line writes, full or half strobes

  always @(posedge clk) begin
    if (!rst_n) begin
      env_saw_valid <= 1'b0;
      env_sw_valid  <= 1'b0;
      env_sw_owed   <= 3'd0;
    end else begin
      if (!env_saw_valid && any_s_aw_go && env_live && STASH_ON) begin
        env_saw_valid <= 1'b1;
        env_saw_id <= any_s_awid;
        env_saw_addr <= {
          {(LINE_W - SET_W - TAG_FREE) {1'b0}},
          any_s_awaddr[LINE_OFS_W+:SET_W+TAG_FREE],
          {LINE_OFS_W{1'b0}}
        };
        env_saw_user <= any_s_awuser;
      end else if (env_saw_valid && s_awready) begin
        env_saw_valid <= 1'b0;
      end
      if (!env_sw_valid && any_s_w_go && (env_sw_owed != 0)) begin
        env_sw_valid <= 1'b1;
        env_sw_full  <= any_s_wfull;
      end else if (env_sw_valid && s_wready) begin
        env_sw_valid <= 1'b0;
      end
      env_sw_owed <= env_sw_owed + (env_saw_valid && s_awready) - (env_sw_valid && s_wready);
    end
  end

  // Memory slave: one R burst and one B at a time

  always @(posedge clk) begin
    if (!rst_n) begin
      env_r_busy   <= 1'b0;
      env_r_second <= 1'b0;
      env_rd_pend  <= {P_MSHRS{1'b0}};
      env_aw_pend  <= {P_WATS{1'b0}};
      env_w_done   <= {P_WATS{1'b0}};
      env_wq_count <= 2'd0;
      env_b_busy   <= 1'b0;
    end else begin
      // Accept reads
      if (m_arvalid[0] && any_m_arready) env_rd_pend[m_arid[MSHR_W-1:0]] <= 1'b1;

      // Return two beats per read
      if (!env_r_busy && any_m_r_go && env_rd_pend[any_m_r_pick]) begin
        env_r_busy <= 1'b1;
        env_r_second <= 1'b0;
        env_r_id <= any_m_r_pick;
        env_r_resp <= any_m_rresp;
        env_r_user <= any_m_ruser;
      end else if (env_r_busy && m_rready[0]) begin
        env_r_resp <= any_m_rresp;
        env_r_user <= any_m_ruser;
        if (env_r_second) begin
          env_r_busy <= 1'b0;
          env_rd_pend[env_r_id] <= 1'b0;
        end
        env_r_second <= !env_r_second;
      end

      // Accept writes, W in AW order
      if (m_awvalid[0] && any_m_awready) begin
        env_aw_pend[m_awid[WAT_W-1:0]] <= 1'b1;
        env_wq_id[env_wq_count - ((m_wvalid[0] && any_m_wready && m_wlast[0]) ? 1 : 0)] <=
            m_awid[WAT_W-1:0];
      end
      if (m_wvalid[0] && any_m_wready && m_wlast[0]) begin
        env_w_done[env_wq_id[0]] <= 1'b1;
        env_wq_id[0] <= env_wq_id[1];
      end
      env_wq_count <= env_wq_count + (m_awvalid[0] && any_m_awready) -
          (m_wvalid[0] && any_m_wready && m_wlast[0]);

      // Answer each completed write
      if (!env_b_busy && any_m_b_go && env_w_done[any_m_b_pick]) begin
        env_b_busy <= 1'b1;
        env_b_id   <= any_m_b_pick;
        env_b_resp <= any_m_bresp;
      end else if (env_b_busy && m_bready[0]) begin
        env_b_busy <= 1'b0;
        env_aw_pend[env_b_id] <= 1'b0;
        env_w_done[env_b_id] <= 1'b0;
      end
    end
  end

  // Keep responses legal and in time
  reg [3:0] env_rd_wait;
  reg [3:0] env_b_wait;
  reg [1:0] env_ar_wait;
  reg [1:0] env_aw_wait;
  reg [1:0] env_w_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      env_rd_wait <= 4'd0;
      env_b_wait  <= 4'd0;
      env_ar_wait <= 2'd0;
      env_aw_wait <= 2'd0;
      env_w_wait  <= 2'd0;
    end else begin
      env_rd_wait <= (env_r_busy || (env_rd_pend == 0)) ? 4'd0 : env_rd_wait + 4'd1;
      env_b_wait  <= (env_b_busy || (env_w_done == 0)) ? 4'd0 : env_b_wait + 4'd1;
      env_ar_wait <= (m_arvalid[0] && !any_m_arready) ? env_ar_wait + 2'd1 : 2'd0;
      env_aw_wait <= (m_awvalid[0] && !any_m_awready) ? env_aw_wait + 2'd1 : 2'd0;
      env_w_wait  <= (m_wvalid[0] && !any_m_wready) ? env_w_wait + 2'd1 : 2'd0;
    end
  end
  always @* begin
    assume (any_m_rresp != AXI_RESP_EXOKAY);
    assume (any_m_bresp == AXI_RESP_OKAY || any_m_bresp == AXI_RESP_SLVERR);
    assume (env_rd_wait <= MEM_WAIT_MAX);
    assume (env_b_wait <= MEM_WAIT_MAX);
    if (env_ar_wait == 2'd2) assume (any_m_arready);
    if (env_aw_wait == 2'd2) assume (any_m_awready);
    if (env_w_wait == 2'd2) assume (any_m_wready);
  end

  // APB master: writes to shadow masks, the pinned mask and COMMIT

  reg [REG_ADDR_W-1:0] env_apb_pick;
  always @* begin
    if (any_apb_reg < 4'd8) env_apb_pick = REG_SHADOW_MASK0 + {any_apb_reg[2:0], 2'b00};
    else if (any_apb_reg == 4'd8) env_apb_pick = REG_SHADOW_PINNED;
    else env_apb_pick = REG_COMMIT;
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      env_apb_state <= 2'd0;
    end else begin
      case (env_apb_state)
        2'd0: begin
          if (any_apb_go && env_live && APB_ON) begin
            env_apb_state <= 2'd1;
            env_apb_addr  <= env_apb_pick;
            env_apb_wdata <= any_apb_wdata;
          end
        end
        2'd1: env_apb_state <= 2'd2;
        default: if (pready) env_apb_state <= 2'd0;
      endcase
    end
  end

  // Port properties

  // Check the environment model against the design
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid[0]) assert (m_arid[MEM_ID_W-1:0] < P_MSHRS);
      if (m_awvalid[0]) assert (m_awid[MEM_ID_W-1:0] < P_WATS);
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (env_rsp_tracked[c]) assert (env_ack_count[c] < ACK_DEPTH);
      end
    end
  end

`ifdef CHECK_COVER
  // Reachability of the behaviour the properties talk about
  wire cov_ms_alloc = u_llc.g_slice[0].u_slice.u_tag_pipe.tp_ms_alloc_valid;
  wire cov_sn_alloc = u_llc.g_slice[0].u_slice.u_tag_pipe.tp_sn_alloc_valid;
  wire cov_stash_ack = u_llc.g_slice[0].u_slice.u_tag_pipe.tp_sa_valid;
  wire cov_new_gen = (u_llc.g_slice[0].u_slice.u_tag_pipe.tp_act_gen != 0);
  wire [P_MSHRS-1:0] cov_ms_valid = u_llc.g_slice[0].u_slice.u_mshr.ms_valid;
  always @(posedge clk) begin
    if (rst_n) begin
      cover (rdat_valid != 0);
      cover (cov_ms_alloc);
      cover (rdat_valid[0] && rdat_last[0] && (rdat_op_c[0] == RSP_DATA));
      cover (snp_valid != 0);
      cover (cov_sn_alloc);
      cover (cov_stash_ack);
      cover (cov_new_gen);
      cover ((cov_ms_valid & (cov_ms_valid - 1'b1)) != 0);
      cover (env_has != 0);
    end
  end
`endif

`ifdef CHECK_P3
  // Property 3: no RO grant while no window is open
  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (rdat_valid[c]) assert (rdat_grant_c[c] != GNT_RO);
      end
    end
  end

`endif

`ifdef CHECK_P7
  // Property 7: every request is answered within RSP_BOUND cycles
  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        for (t = 0; t < TX_MAX; t = t + 1) begin
          if (env_tx_busy[c][t]) assert (env_tx_age[c][t] < RSP_BOUND);
        end
      end
    end
  end

`endif

`ifdef CHECK_P2
  // Property 2: inclusion of the tracked line
  localparam WAY_CELL = TAG_W + 4 + P_CORES + PART_W + 1;
  localparam SET_CELL = P_WAYS * WAY_CELL;
  reg [SET_CELL-1:0] chk_tags[0:P_SETS-1];
  wire ta_we = u_llc.g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_tag_p5;
  wire [SET_W-1:0] ta_set = u_llc.g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_set_p5;
  wire [SET_CELL-1:0] ta_word = u_llc.g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_tag_word_p5;
  always @(posedge clk) begin
    if (ta_we) chk_tags[ta_set] <= ta_word;
  end
  // An install op between its front-end issue and its P5 write still tracks its targets
  wire [4:0] chk_pipe_install = {
    u_llc.g_slice[0].u_slice.u_tag_pipe.tp_valid_p5 && (u_llc.g_slice[0].u_slice.u_tag_pipe.tp_kind_p5 == OPK_INSTALL),
    u_llc.g_slice[0].u_slice.u_tag_pipe.tp_valid_p4 && (u_llc.g_slice[0].u_slice.u_tag_pipe.tp_pay_p4[OFS_KIND+:OPK_W] == OPK_INSTALL),
    u_llc.g_slice[0].u_slice.u_tag_pipe.tp_valid_p3 && (u_llc.g_slice[0].u_slice.u_tag_pipe.tp_pay_p3[OFS_KIND+:OPK_W] == OPK_INSTALL),
    u_llc.g_slice[0].u_slice.u_tag_pipe.tp_valid_p2 && (u_llc.g_slice[0].u_slice.u_tag_pipe.tp_kind_p2 == OPK_INSTALL),
    u_llc.g_slice[0].u_slice.u_tag_pipe.fe_op_valid_p1 &&
        (u_llc.g_slice[0].u_slice.u_tag_pipe.fe_op_kind_p1 == OPK_INSTALL)
  };
  wire [5*LINE_W-1:0] chk_pipe_addr = u_llc.g_slice[0].u_slice.u_tag_pipe.tp_stage_addr;
  reg [P_CORES-1:0] chk_present;
  reg chk_open;
  always @* begin
    chk_present = {P_CORES{1'b0}};
    for (i = 0; i < P_WAYS; i = i + 1) begin
      if (chk_tags[env_line[SET_W-1:0]][i*WAY_CELL+TAG_W] &&
          (chk_tags[env_line[SET_W-1:0]][i*WAY_CELL+:TAG_W] == env_line[LINE_W-1:SET_W]))
        chk_present = chk_present | chk_tags[env_line[SET_W-1:0]][i*WAY_CELL+TAG_W+4+:P_CORES];
    end
    chk_open = 1'b0;
    for (i = 0; i < P_MSHRS; i = i + 1) begin
      if (u_llc.g_slice[0].u_slice.u_mshr.ms_valid[i] &&
          (u_llc.g_slice[0].u_slice.u_mshr.ms_addr[i] == env_line))
        chk_open = 1'b1;
    end
    for (i = 0; i < 4; i = i + 1) begin
      if (u_llc.g_slice[0].u_slice.u_mshr.u_install_buf.ms_ib_valid[i] &&
          (u_llc.g_slice[0].u_slice.u_mshr.u_install_buf.ms_ib_addr[i] == env_line))
        chk_open = 1'b1;
    end
    for (i = 0; i < 5; i = i + 1) begin
      if (chk_pipe_install[i] && (chk_pipe_addr[i*LINE_W+:LINE_W] == env_line)) chk_open = 1'b1;
    end
  end
  reg [P_CORES-1:0] chk_snooping;
  always @* begin
    chk_snooping = {P_CORES{1'b0}};
    for (i = 0; i < P_SNPS; i = i + 1) begin
      if (u_llc.g_slice[0].u_slice.u_snoop.sn_valid[i] &&
          (u_llc.g_slice[0].u_slice.u_snoop.sn_addr[i] == env_line))
        chk_snooping = chk_snooping | u_llc.g_slice[0].u_slice.u_snoop.sn_tgt[i];
    end
  end
  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (env_has[c]) assert (chk_present[c] || chk_open || chk_snooping[c]);
      end
    end
  end
`endif

endmodule
