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
    any_range_dirty,
    any_stash_accept,
    any_stash_txid,
    any_ack_go,
    any_wdat_go,
    any_wdat_poison,
    any_wdat_data,
    any_s_aw_go,
    any_s_awid,
    any_s_awaddr,
    any_s_awlen,
    any_s_awsize,
    any_s_awburst,
    any_s_awuser,
    any_s_w_go,
    any_s_wstrb,
    any_s_wdata,
    any_s_bready,
    any_m_arready,
    any_m_r_go,
    any_m_r_pick,
    any_m_rresp,
    any_m_ruser,
    any_m_rdata,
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
  parameter P_OFFERS = 2;
  parameter P_PF_STREAMS = 1;
  parameter P_PF_QUEUE = 2;
  parameter P_PF_MSHRS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"
  `include "isl_tag_fields.vh"

  // Environment limits
  localparam TX_MAX = 2;
  localparam ACK_DEPTH = 4;
  localparam WD_DEPTH = 4;
  localparam WD_W = 2;
  localparam ACK_WAIT_MAX = 2;
  localparam WD_WAIT_MAX = 2;
`ifdef MEM_WAIT_CYCLES
  localparam MEM_WAIT_MAX = `MEM_WAIT_CYCLES;
`else
  localparam MEM_WAIT_MAX = 0;
`endif
  localparam AGE_W = 8;
  localparam DATA_W = 16;
  localparam [TXID_W-1:0] TXID_LIMIT = TX_MAX;
  localparam [TXID_W-1:0] WARM_PULL_TXID = 1;

  // Lines: two page bits, one tag bit and the set bits, so 32 lines in four pages, eight per set
  localparam KEY_W = 5;
  localparam LINES = 32;
  localparam PAGE_LSB = PAGE_OFS_W - LINE_OFS_W;

  // Runs that do not need stash writes, configuration changes or data leave them idle or zero
`ifdef NO_STASH
  localparam STASH_ON = 1'b0;
`else
  localparam STASH_ON = 1'b1;
`endif
`ifdef NO_DATA
  localparam DATA_ON = 1'b0;
`else
  localparam DATA_ON = 1'b1;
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
  input [P_CORES-1:0] any_range_dirty;
  input [P_CORES-1:0] any_stash_accept;
  input [P_CORES*TXID_W-1:0] any_stash_txid;
  input [P_CORES-1:0] any_ack_go;
  input [P_CORES-1:0] any_wdat_go;
  input [P_CORES-1:0] any_wdat_poison;
  input [DATA_W-1:0] any_wdat_data;
  input any_s_aw_go;
  input [STASH_ID_W-1:0] any_s_awid;
  input [P_PA-1:0] any_s_awaddr;
  input any_s_awlen;
  input [2:0] any_s_awsize;
  input [1:0] any_s_awburst;
  input [STASH_USER_W-1:0] any_s_awuser;
  input any_s_w_go;
  input [7:0] any_s_wstrb;
  input [DATA_W-1:0] any_s_wdata;
  input any_s_bready;
  input any_m_arready;
  input any_m_r_go;
  input [MSHR_W-1:0] any_m_r_pick;
  input [1:0] any_m_rresp;
  input any_m_ruser;
  input [DATA_W-1:0] any_m_rdata;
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
  integer k;
  integer w;

  // Line keys and addresses
  `define ISL_KEY(line) {line[PAGE_LSB+1:PAGE_LSB], line[2:0]}
  `define ISL_LINE(
      key) {{(LINE_W - PAGE_LSB - 2) {1'b0}}, key[4:3], {(PAGE_LSB - 3) {1'b0}}, key[2:0]}
  `define ISL_LEGAL(line) ((line[LINE_W-1:PAGE_LSB+2] == 0) && (line[PAGE_LSB-1:3] == 0))
  wire [LINE_W-1:0] key_lines[0:LINES-1];
  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_key
      wire [KEY_W-1:0] key = g;
      assign key_lines[g] = `ISL_LINE(key);
    end
  endgenerate

  // Reset, tag walk and preload

  // Hold reset for two cycles, let the tag walk end, then run the preload script. The proof
  // scripts simulate SIM_CYCLES cycles and start the search from the state they reach, so a
  // run picks its start point along the script by its cycle count.
  localparam BOOT_CYCLES = 14;
`ifdef SIM_CYCLES
  localparam WARM_LENGTH = `SIM_CYCLES - BOOT_CYCLES;
`else
  localparam WARM_LENGTH = 512;
`endif
  localparam COUNT_W = 11;
  localparam [COUNT_W-1:0] WARM_CYCLES = WARM_LENGTH;
  localparam STEP_W = 5;
  reg [3:0] env_boot = 4'd0;
  reg [COUNT_W-1:0] env_warm_count = {COUNT_W{1'b0}};
  wire rst_n = (env_boot >= 4'd2);
  wire env_booted = (env_boot == BOOT_CYCLES);
  wire env_live = env_booted && (env_warm_count == WARM_CYCLES);
  wire env_warm = env_booted && !env_live;
  wire [COUNT_W-STEP_W-1:0] warm_step = env_warm_count[COUNT_W-1:STEP_W];
  wire warm_issue = env_warm && (env_warm_count[STEP_W-1:0] == 1);
  always @(posedge clk) begin
    if (!env_booted) env_boot <= env_boot + 4'd1;
    else if (!env_live) env_warm_count <= env_warm_count + 1'b1;
  end

  // Preload script: pinned way 3, window 0 open over page 1, four lines of set 0 and two of
  // set 1 held by the cores, a pinned stash line, then window 1 and a smaller mask of
  // partition 0 staged in the shadow registers for one COMMIT to apply. The script then goes
  // on through that COMMIT, which closes window 0 while a read to it waits on memory and
  // opens window 1, for the runs that start inside the two transitions.
  localparam [KEY_W-1:0] K_A0 = 5'b00_0_00;
  localparam [KEY_W-1:0] K_A1 = 5'b10_0_00;
  localparam [KEY_W-1:0] K_A2 = 5'b00_1_00;
  localparam [KEY_W-1:0] K_P0 = 5'b11_0_00;
  localparam [KEY_W-1:0] K_R0 = 5'b01_0_01;
  localparam [KEY_W-1:0] K_B0 = 5'b00_0_01;
  localparam [KEY_W-1:0] K_W0 = 5'b01_0_10;
  localparam READ_STEP = 16;
  localparam COMMIT_STEP = 17;
  localparam RELEASE_STEP = 18;
  reg warm_apb;
  reg [REG_ADDR_W-1:0] warm_apb_addr;
  reg [31:0] warm_apb_wdata;
  reg [P_CORES-1:0] warm_req;
  reg [REQ_OP_W-1:0] warm_op;
  reg [KEY_W-1:0] warm_key;
  reg warm_stash;
  always @* begin
    warm_apb = 1'b0;
    warm_apb_addr = REG_COMMIT;
    warm_apb_wdata = 32'd0;
    warm_req = {P_CORES{1'b0}};
    warm_op = REQ_READ_SHARED;
    warm_key = K_A0;
    warm_stash = 1'b0;
    case (warm_step)
      4'd0: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_PINNED;
        warm_apb_wdata = 32'h8;
      end
      4'd1: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN0_BASE;
        warm_apb_wdata = 32'd1;
      end
      4'd2: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN0_LIMIT;
        warm_apb_wdata = 32'd1;
      end
      4'd3: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN1_BASE;
        warm_apb_wdata = 32'd2;
      end
      4'd4: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN1_LIMIT;
        warm_apb_wdata = 32'd2;
      end
      4'd5: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN_EN;
        warm_apb_wdata = 32'd1;
      end
      4'd6: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_COMMIT;
        warm_apb_wdata = 32'd1;
      end
      4'd7: begin
        warm_req = 2'b01;
        warm_op  = REQ_READ_UNIQUE;
        warm_key = K_A0;
      end
      4'd8: begin
        warm_req = 2'b10;
        warm_op  = REQ_READ_UNIQUE;
        warm_key = K_A1;
      end
      4'd9: begin
        warm_req = 2'b01;
        warm_op  = REQ_READ_SHARED;
        warm_key = K_A2;
      end
      4'd10: begin
        warm_req = 2'b10;
        warm_op  = REQ_READ_SHARED;
        warm_key = K_A2;
      end
      4'd11:   warm_stash = 1'b1;
      4'd12: begin
        warm_req = 2'b01;
        warm_op  = REQ_READ_SHARED;
        warm_key = K_R0;
      end
      4'd13: begin
        warm_req = 2'b10;
        warm_op  = REQ_READ_UNIQUE;
        warm_key = K_B0;
      end
      4'd14: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_WIN_EN;
        warm_apb_wdata = 32'd2;
      end
      4'd15: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_SHADOW_MASK0;
        warm_apb_wdata = 32'hC;
      end
      READ_STEP: begin
        warm_req = 2'b10;
        warm_op  = REQ_READ_SHARED;
        warm_key = K_W0;
      end
      COMMIT_STEP: begin
        warm_apb = 1'b1;
        warm_apb_addr = REG_COMMIT;
        warm_apb_wdata = 32'd1;
      end
      default: ;
    endcase
  end

  // Hold memory reads from the read of window 0 until a step after the COMMIT
  wire warm_r_hold = (warm_step >= READ_STEP) && (warm_step < RELEASE_STEP);

  // Runs that start with offers in flight stash a line of set 2 for core 0 and one of set 3
  // for core 1 late in the last step. Core 0 accepts its offer before the search starts, and
  // the offer to core 1 arrives after it, so the search answers it.
  localparam [KEY_W-1:0] K_O0 = 5'b00_0_10;
  localparam [KEY_W-1:0] K_O1 = 5'b00_0_11;
  localparam [STASH_USER_W-1:0] WARM_HINT_CORE0 = 8'h10;
  localparam [STASH_USER_W-1:0] WARM_HINT_CORE1 = 8'h30;
`ifdef PRELOAD_OFFER
  localparam [COUNT_W-1:0] OFFER0_AT = `PRELOAD_OFFER0_AT - BOOT_CYCLES;
  localparam [COUNT_W-1:0] OFFER1_AT = `PRELOAD_OFFER1_AT - BOOT_CYCLES;
  wire warm_offer0 = env_warm && (env_warm_count == OFFER0_AT);
  wire warm_offer1 = env_warm && (env_warm_count == OFFER1_AT);
`else
  wire warm_offer0 = 1'b0;
  wire warm_offer1 = 1'b0;
`endif
  wire [KEY_W-1:0] warm_stash_key = warm_offer0 ? K_O0 : (warm_offer1 ? K_O1 : K_P0);
  wire [STASH_USER_W-1:0] warm_stash_hint = warm_offer0 ? WARM_HINT_CORE0 :
      (warm_offer1 ? WARM_HINT_CORE1 : 8'h01);

  // Inputs as the design sees them: the script during the preload, the solver's choice after it
  wire [P_CORES-1:0] in_req_valid = env_live ? any_req_valid : (warm_issue ? warm_req : {P_CORES{1'b0}});
  wire [P_CORES*REQ_OP_W-1:0] in_req_op = env_live ? any_req_op : {P_CORES{warm_op}};
  wire [P_CORES*LINE_W-1:0] in_req_addr = env_live ? any_req_addr : {P_CORES{`ISL_LINE(warm_key)}};
  wire [P_CORES-1:0] in_req_beat = env_live ? any_req_beat : {P_CORES{1'b0}};
  wire [P_CORES*TXID_W-1:0] in_req_txid = env_live ? any_req_txid : {P_CORES * TXID_W{1'b0}};
  wire [P_CORES*PART_W-1:0] in_req_part = env_live ? any_req_part : {P_CORES * PART_W{1'b0}};
  wire [P_CORES-1:0] in_snp_data = env_live ? any_snp_data : {P_CORES{1'b1}};
  wire [P_CORES-1:0] in_range_dirty = env_live ? any_range_dirty : {P_CORES{1'b0}};
  wire [P_CORES-1:0] in_stash_accept = env_live ? any_stash_accept : {P_CORES{1'b1}};
  wire [P_CORES*TXID_W-1:0] in_stash_txid = env_live ? any_stash_txid : {P_CORES{WARM_PULL_TXID}};
  wire [P_CORES-1:0] in_ack_go = env_live ? any_ack_go : {P_CORES{1'b1}};
  wire [P_CORES-1:0] in_wdat_go = env_live ? any_wdat_go : {P_CORES{1'b1}};
  wire [P_CORES-1:0] in_wdat_poison = env_live ? any_wdat_poison : {P_CORES{1'b0}};
  wire [DATA_W-1:0] in_wdat_data = (env_live && DATA_ON) ? any_wdat_data : {DATA_W{1'b0}};
  wire in_s_aw_go = env_live ? (any_s_aw_go && STASH_ON) :
      ((warm_issue && warm_stash) || warm_offer0 || warm_offer1);
  wire [STASH_ID_W-1:0] in_s_awid = env_live ? any_s_awid : {STASH_ID_W{1'b0}};
  wire [KEY_W-1:0] any_s_key = any_s_awaddr[LINE_OFS_W+:KEY_W];
  wire [LINE_W-1:0] in_s_line = env_live ? `ISL_LINE(any_s_key) : `ISL_LINE(warm_stash_key);
  wire [LINE_OFS_W-1:0] in_s_offset = env_live ? any_s_awaddr[LINE_OFS_W-1:0] : {LINE_OFS_W{1'b0}};
  wire in_s_awlen = env_live ? any_s_awlen : 1'b0;
  wire [2:0] in_s_awsize = env_live ? any_s_awsize : 3'd6;
  wire [1:0] in_s_awburst = env_live ? any_s_awburst : AXI_BURST_INCR;
  wire [STASH_USER_W-1:0] in_s_awuser = env_live ? any_s_awuser : warm_stash_hint;
  wire in_s_w_go = env_live ? any_s_w_go : 1'b1;
  wire [7:0] in_s_wstrb = env_live ? any_s_wstrb : 8'hFF;
  wire [DATA_W-1:0] in_s_wdata = (env_live && DATA_ON) ? any_s_wdata : {DATA_W{1'b0}};
  wire in_s_bready = env_live ? any_s_bready : 1'b1;
  wire in_m_arready = env_live ? any_m_arready : 1'b1;
  wire in_m_r_go = env_live ? any_m_r_go : !warm_r_hold;
  wire [1:0] in_m_rresp = env_live ? any_m_rresp : AXI_RESP_OKAY;
  wire in_m_ruser = env_live ? any_m_ruser : 1'b0;
  wire [DATA_W-1:0] in_m_rdata = (env_live && DATA_ON) ? any_m_rdata : {DATA_W{1'b0}};
  wire in_m_awready = env_live ? any_m_awready : 1'b1;
  wire in_m_wready = env_live ? any_m_wready : 1'b1;
  wire in_m_b_go = env_live ? any_m_b_go : 1'b1;
  wire [1:0] in_m_bresp = env_live ? any_m_bresp : AXI_RESP_OKAY;
  wire in_apb_go = env_live ? (any_apb_go && APB_ON) : (warm_issue && warm_apb);
  wire [31:0] in_apb_wdata = env_live ? any_apb_wdata : warm_apb_wdata;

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
  reg [P_CORES*TXID_W-1:0] srsp_txid;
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
  reg [7:0] env_saw_len;
  reg [2:0] env_saw_size;
  reg [1:0] env_saw_burst;
  reg [STASH_USER_W-1:0] env_saw_user;
  reg env_sw_valid;
  reg [7:0] env_sw_strb;
  reg [DATA_W-1:0] env_sw_data;
  reg [1:0] env_sw_owed;

  // Memory slave state
  reg env_r_busy;
  reg env_r_second;
  reg [MSHR_W-1:0] env_r_id;
  reg [1:0] env_r_resp;
  reg env_r_user;
  reg [DATA_W-1:0] env_r_data;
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
  wire psel = (env_apb_state != 2'd0);
  wire penable = (env_apb_state == 2'd2);

  // Spread each byte strobe over eight bytes and each data pattern over its bus
  reg [STASH_STRB_W-1:0] s_wstrb;
  always @* begin
    for (i = 0; i < STASH_STRB_W; i = i + 1) s_wstrb[i] = env_sw_strb[i/8];
  end
  wire [STASH_DATA_W-1:0] s_wdata = {(STASH_DATA_W / DATA_W) {env_sw_data}};
  wire [P_SLICES*MEM_DATA_W-1:0] m_rdata = {(MEM_DATA_W / DATA_W) {env_r_data}};
  wire [P_CORES*BEAT_BITS-1:0] wdat_data = {(P_CORES * BEAT_BITS / DATA_W) {in_wdat_data}};
  wire s_wlast = (env_sw_owed == 2'd1);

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
      .P_PA(P_PA),
      .P_OFFERS(P_OFFERS),
      .P_PF_STREAMS(P_PF_STREAMS),
      .P_PF_QUEUE(P_PF_QUEUE),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) u_llc (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(in_req_valid),
      .req_op(in_req_op),
      .req_addr(in_req_addr),
      .req_beat(in_req_beat),
      .req_txid(in_req_txid),
      .req_part(in_req_part),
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
      .srsp_txid(srsp_txid),
      .wdat_valid(wdat_valid),
      .wdat_home(wdat_home),
      .wdat_beat(wdat_beat),
      .wdat_last(wdat_last),
      .wdat_poison(in_wdat_poison),
      .wdat_data(wdat_data),
      .s_awvalid(env_saw_valid),
      .s_awready(s_awready),
      .s_awid(env_saw_id),
      .s_awaddr(env_saw_addr),
      .s_awlen(env_saw_len),
      .s_awsize(env_saw_size),
      .s_awburst(env_saw_burst),
      .s_awuser(env_saw_user),
      .s_wvalid(env_sw_valid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(in_s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(in_m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(env_r_resp),
      .m_rlast(env_r_second),
      .m_ruser(env_r_user),
      .m_awvalid(m_awvalid),
      .m_awready(in_m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(in_m_wready),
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

  // Window state of the slice
  wire [WINDOWS*WIN_ST_W-1:0] win_state = u_llc.g_slice[0].u_slice.wc_win_state;
  wire [WINDOWS*PAGE_W-1:0] win_base = u_llc.g_slice[0].u_slice.tp_act_win_base;
  wire [WINDOWS*PAGE_W-1:0] win_limit = u_llc.g_slice[0].u_slice.tp_act_win_limit;

  // Windows that cover each line, and those among them not CLOSED or OPEN
  reg [WINDOWS-1:0] line_win[0:LINES-1];
  reg [LINES-1:0] line_live_win;
  reg [LINES-1:0] line_open_win;
  always @* begin
    for (k = 0; k < LINES; k = k + 1) begin
      line_live_win[k] = 1'b0;
      line_open_win[k] = 1'b0;
      for (w = 0; w < WINDOWS; w = w + 1) begin
        line_win[k][w] = (key_lines[k] >> PAGE_LSB) >= win_base[w*PAGE_W+:PAGE_W] &&
            (key_lines[k] >> PAGE_LSB) <= win_limit[w*PAGE_W+:PAGE_W];
        if (line_win[k][w] && (win_state[w*WIN_ST_W+:WIN_ST_W] != WIN_CLOSED))
          line_live_win[k] = 1'b1;
        if (line_win[k][w] && (win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPEN))
          line_open_win[k] = 1'b1;
      end
    end
  end

  // L2 models, one per core

  // Per-core request bookkeeping
  reg [4:0] env_cred[0:P_CORES-1];
  reg env_cred_seen[0:P_CORES-1];
  reg [TX_MAX-1:0] env_tx_busy[0:P_CORES-1];
  reg [TX_MAX-1:0] env_tx_mark[0:P_CORES-1];
  reg [LINE_W-1:0] env_tx_addr[0:P_CORES-1][0:TX_MAX-1];
  reg [REQ_OP_W-1:0] env_tx_op[0:P_CORES-1][0:TX_MAX-1];
  reg [AGE_W-1:0] env_tx_age[0:P_CORES-1][0:TX_MAX-1];
  reg [TX_MAX-1:0] env_tx_pull[0:P_CORES-1];

  // Copies per core and line: tracked, exclusive and read-only
  reg [LINES-1:0] l2_has[0:P_CORES-1];
  reg [LINES-1:0] l2_excl[0:P_CORES-1];
  reg [LINES-1:0] l2_ro[0:P_CORES-1];

  // Range recall in progress
  reg [P_CORES-1:0] env_rr_pend;
  reg [LINE_W-1:0] env_rr_first[0:P_CORES-1];
  reg [LINE_W-1:0] env_rr_last[0:P_CORES-1];
  reg [HOME_W-1:0] env_rr_home[0:P_CORES-1];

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
  wire [PART_W-1:0] req_part_c[0:P_CORES-1];
  wire [RSP_OP_W-1:0] rdat_op_c[0:P_CORES-1];
  wire [TXID_W-1:0] rdat_txid_c[0:P_CORES-1];
  wire [GNT_W-1:0] rdat_grant_c[0:P_CORES-1];
  wire [HOME_W-1:0] rdat_home_c[0:P_CORES-1];
  wire [SNP_OP_W-1:0] snp_op_c[0:P_CORES-1];
  wire [LINE_W-1:0] snp_addr_c[0:P_CORES-1];
  wire [LINE_W-1:0] snp_limit_c[0:P_CORES-1];
  wire [HOME_W-1:0] snp_home_c[0:P_CORES-1];
  generate
    for (g = 0; g < P_CORES; g = g + 1) begin : g_port
      assign req_op_c[g] = in_req_op[g*REQ_OP_W+:REQ_OP_W];
      assign req_addr_c[g] = in_req_addr[g*LINE_W+:LINE_W];
      assign req_txid_c[g] = in_req_txid[g*TXID_W+:TXID_W];
      assign req_part_c[g] = in_req_part[g*PART_W+:PART_W];
      assign rdat_op_c[g] = rdat_op[g*RSP_OP_W+:RSP_OP_W];
      assign rdat_txid_c[g] = rdat_txid[g*TXID_W+:TXID_W];
      assign rdat_grant_c[g] = rdat_grant[g*GNT_W+:GNT_W];
      assign rdat_home_c[g] = rdat_home[g*HOME_W+:HOME_W];
      assign snp_op_c[g] = snp_op[g*SNP_OP_W+:SNP_OP_W];
      assign snp_addr_c[g] = snp_addr[g*LINE_W+:LINE_W];
      assign snp_limit_c[g] = snp_limit[g*LINE_W+:LINE_W];
      assign snp_home_c[g] = snp_home[g*HOME_W+:HOME_W];
    end
  endgenerate

  // Classify responses, snoops and snoop answers
  reg [P_CORES-1:0] env_rsp_end;
  reg [P_CORES-1:0] env_rsp_tracked;
  reg [P_CORES-1:0] env_rsp_ro;
  reg [P_CORES-1:0] env_rsp_writego;
  reg [LINE_W-1:0] env_rsp_line[0:P_CORES-1];
  reg [P_CORES-1:0] env_rsp_marked;
  reg [P_CORES-1:0] env_snp_line;
  reg [P_CORES-1:0] env_snp_range;
  reg [P_CORES-1:0] env_snp_stash;
  reg [P_CORES-1:0] env_stash_take;
  reg [TXID_W-1:0] env_stash_id[0:P_CORES-1];
  reg [P_CORES-1:0] env_rsp_pull;
  reg [P_CORES-1:0] env_snp_wb;
  reg [P_CORES-1:0] env_snp_owner;
  reg [P_CORES-1:0] env_snp_has_data;
  reg [P_CORES-1:0] env_rr_ready;
  reg [P_CORES-1:0] env_ack_send;
  reg [P_CORES-1:0] env_wd_send;
  reg [LINES-1:0] env_in_snp[0:P_CORES-1];
  reg [LINES-1:0] env_in_rr[0:P_CORES-1];
  reg [TX_MAX-1:0] env_txid_dec[0:P_CORES-1];
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      for (t = 0; t < TX_MAX; t = t + 1) env_txid_dec[c][t] = (rdat_txid_c[c] == t);
      env_rsp_end[c] = rdat_valid[c] && rdat_last[c];
      env_rsp_line[c] = env_tx_addr[c][0];
      env_rsp_marked[c] = env_tx_mark[c][0];
      env_rsp_pull[c] = env_tx_pull[c][0];
      for (t = 1; t < TX_MAX; t = t + 1) begin
        if (env_txid_dec[c][t]) begin
          env_rsp_line[c]   = env_tx_addr[c][t];
          env_rsp_marked[c] = env_tx_mark[c][t];
          env_rsp_pull[c]   = env_tx_pull[c][t];
        end
      end
      env_rsp_tracked[c] = env_rsp_end[c] &&
          ((rdat_op_c[c] == RSP_DATA) || (rdat_op_c[c] == RSP_GRANT)) &&
          ((rdat_grant_c[c] == GNT_S) || (rdat_grant_c[c] == GNT_E));
      env_rsp_ro[c] = env_rsp_end[c] && (rdat_op_c[c] == RSP_DATA) && (rdat_grant_c[c] == GNT_RO);
      env_rsp_writego[c] = rdat_valid[c] && (rdat_op_c[c] == RSP_WRITE_GO);

      env_snp_line[c] = snp_valid[c] && ((snp_op_c[c] == SNP_SHARED) || (snp_op_c[c] == SNP_INV));
      env_snp_range[c] = snp_valid[c] &&
          ((snp_op_c[c] == SNP_RANGE_RECALL) || (snp_op_c[c] == SNP_RANGE_INV));
      env_snp_stash[c] = snp_valid[c] && (snp_op_c[c] == SNP_STASH);

      // Accept an offer only with no copy, no request on the line and a free ID. Decline the
      // lines outside the 32 that the copies follow, which a burst crossing a line can stash.
      env_stash_id[c] = in_stash_txid[c*TXID_W+:TXID_W];
      env_stash_take[c] = env_snp_stash[c] && in_stash_accept[c] && `ISL_LEGAL(snp_addr_c[c]) &&
          !l2_has[c][`ISL_KEY(snp_addr_c[c])] && !l2_ro[c][`ISL_KEY(snp_addr_c[c])] &&
          (env_stash_id[c] < TXID_LIMIT);
      if (in_req_valid[c] && ((req_addr_c[c] == snp_addr_c[c]) || (req_txid_c[c] == env_stash_id[c])))
        env_stash_take[c] = 1'b0;
      for (t = 0; t < TX_MAX; t = t + 1) begin
        if (env_tx_busy[c][t] && ((env_tx_addr[c][t] == snp_addr_c[c]) || (env_stash_id[c] == t)))
          env_stash_take[c] = 1'b0;
      end
      for (k = 0; k < LINES; k = k + 1) begin
        env_in_snp[c][k] = (key_lines[k] >= snp_addr_c[c]) && (key_lines[k] <= snp_limit_c[c]);
        env_in_rr[c][k]  = (key_lines[k] >= env_rr_first[c]) && (key_lines[k] <= env_rr_last[c]);
      end

      // A line with a WriteBack outstanding answers with its data
      env_snp_wb[c] = 1'b0;
      for (t = 0; t < TX_MAX; t = t + 1) begin
        if (env_tx_busy[c][t] && (env_tx_op[c][t] == REQ_WRITE_BACK) &&
            (env_tx_addr[c][t] == snp_addr_c[c]))
          env_snp_wb[c] = 1'b1;
      end
      env_snp_owner[c] = l2_has[c][`ISL_KEY(snp_addr_c[c])] && l2_excl[c][`ISL_KEY(snp_addr_c[c])];
      env_snp_has_data[c] = env_snp_line[c] && (env_snp_wb[c] || (env_snp_owner[c] && in_snp_data[c]));

      // Acknowledge a range recall once no copy and no WriteBack of the range is left
      env_rr_ready[c] = env_rr_pend[c] && !snp_valid[c] && ((l2_has[c] & env_in_rr[c]) == 0);
      for (t = 0; t < TX_MAX; t = t + 1) begin
        if (env_tx_busy[c][t] && (env_tx_op[c][t] == REQ_WRITE_BACK) &&
            (env_tx_addr[c][t] >= env_rr_first[c]) && (env_tx_addr[c][t] <= env_rr_last[c]))
          env_rr_ready[c] = 1'b0;
      end

      env_ack_send[c] = !snp_valid[c] && !env_rr_ready[c] && (env_ack_count[c] != 0) &&
          (in_ack_go[c] || (env_ack_wait[c] == ACK_WAIT_MAX));
      env_wd_send[c] = (env_wd_count[c] != 0) &&
          (in_wdat_go[c] || (env_wd_wait[c] == WD_WAIT_MAX) || env_wd_second[c]);
    end
  end

  // Constrain requests to the L2 rules
  reg [KEY_W-1:0] req_key;
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      req_key = `ISL_KEY(req_addr_c[c]);
      if (in_req_valid[c]) begin
        assume (env_cred[c] != 0);
        assume (req_txid_c[c] < TXID_LIMIT);
        assume (req_op_c[c] <= REQ_EVICT);
        assume (`ISL_LEGAL(req_addr_c[c]));
        if (req_op_c[c] == REQ_WRITE_BACK) assume (env_wd_count[c] == 0);
        for (t = 0; t < TX_MAX; t = t + 1) begin
          if (req_txid_c[c] == t) assume (!env_tx_busy[c][t]);
          if (env_tx_busy[c][t]) assume (env_tx_addr[c][t] != req_addr_c[c]);
        end
        if (l2_has[c][req_key] && l2_excl[c][req_key])
          assume ((req_op_c[c] == REQ_WRITE_BACK) || (req_op_c[c] == REQ_EVICT));
          else if (l2_has[c][req_key])
            assume ((req_op_c[c] == REQ_CLEAN_UNIQUE) || (req_op_c[c] == REQ_EVICT));
            else if (l2_ro[c][req_key])
              assume (req_op_c[c] == REQ_EVICT);
              else assume ((req_op_c[c] == REQ_READ_SHARED) || (req_op_c[c] == REQ_READ_UNIQUE));
      end
    end
  end

  // Update L2 state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        env_cred[c] <= 5'd0;
        env_cred_seen[c] <= 1'b0;
        env_tx_busy[c] <= {TX_MAX{1'b0}};
        env_tx_mark[c] <= {TX_MAX{1'b0}};
        env_tx_pull[c] <= {TX_MAX{1'b0}};
        env_sc_owed[c] <= 4'd0;
        env_ack_count[c] <= 3'd0;
        env_ack_wait[c] <= 2'd0;
        srsp_valid[c] <= 1'b0;
        snp_credit[c] <= 1'b0;
        l2_has[c] <= {LINES{1'b0}};
        l2_excl[c] <= {LINES{1'b0}};
        l2_ro[c] <= {LINES{1'b0}};
        env_rr_pend[c] <= 1'b0;
      end
    end else begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        // Count REQ credits
        env_cred[c] <= env_cred[c] + req_credit[c] - in_req_valid[c];
        if (req_credit[c]) env_cred_seen[c] <= 1'b1;

        // Track outstanding transactions
        for (t = 0; t < TX_MAX; t = t + 1) begin
          if (env_tx_busy[c][t]) env_tx_age[c][t] <= env_tx_age[c][t] + 1'b1;
          if (env_rsp_end[c] && env_txid_dec[c][t]) env_tx_busy[c][t] <= 1'b0;
          if (env_snp_range[c] && (snp_op_c[c] == SNP_RANGE_INV) && env_tx_busy[c][t] &&
              (env_tx_op[c][t] == REQ_READ_SHARED) && (env_tx_addr[c][t] >= snp_addr_c[c]) &&
              (env_tx_addr[c][t] <= snp_limit_c[c]))
            env_tx_mark[c][t] <= 1'b1;
          if (in_req_valid[c] && (req_txid_c[c] == t)) begin
            env_tx_busy[c][t] <= 1'b1;
            env_tx_mark[c][t] <= 1'b0;
            env_tx_addr[c][t] <= req_addr_c[c];
            env_tx_op[c][t]   <= req_op_c[c];
            env_tx_age[c][t]  <= {AGE_W{1'b0}};
            env_tx_pull[c][t] <= 1'b0;
          end

          // An accepted offer is a ReadShared from the cycle its answer is sent
          if (env_stash_take[c] && (env_stash_id[c] == t)) begin
            env_tx_busy[c][t] <= 1'b1;
            env_tx_mark[c][t] <= 1'b0;
            env_tx_addr[c][t] <= snp_addr_c[c];
            env_tx_op[c][t]   <= REQ_READ_SHARED;
            env_tx_age[c][t]  <= {AGE_W{1'b0}};
            env_tx_pull[c][t] <= 1'b1;
          end
        end

        // Follow every line's copy, later events first in priority
        for (k = 0; k < LINES; k = k + 1) begin
          if (env_rsp_tracked[c] && (`ISL_KEY(env_rsp_line[c]) == k)) begin
            l2_has[c][k]  <= 1'b1;
            l2_excl[c][k] <= (rdat_grant_c[c] == GNT_E);
          end
          if (env_rsp_ro[c] && !env_rsp_marked[c] && (`ISL_KEY(env_rsp_line[c]) == k))
            l2_ro[c][k] <= 1'b1;
          if (env_snp_line[c] && (`ISL_KEY(snp_addr_c[c]) == k)) begin
            l2_excl[c][k] <= 1'b0;
            if (snp_op_c[c] == SNP_INV) l2_has[c][k] <= 1'b0;
          end
          if (env_snp_range[c] && env_in_snp[c][k]) begin
            l2_ro[c][k] <= 1'b0;
            if ((snp_op_c[c] == SNP_RANGE_RECALL) && !(l2_excl[c][k] && in_range_dirty[c])) begin
              l2_has[c][k]  <= 1'b0;
              l2_excl[c][k] <= 1'b0;
            end
          end
          if (env_rr_ready[c] && env_in_rr[c][k]) l2_ro[c][k] <= 1'b0;
          if (in_req_valid[c] && (
              `ISL_KEY(req_addr_c[c])
              == k) && ((req_op_c[c] == REQ_WRITE_BACK) || (req_op_c[c] == REQ_EVICT))) begin
            l2_has[c][k]  <= 1'b0;
            l2_excl[c][k] <= 1'b0;
            l2_ro[c][k]   <= 1'b0;
          end
        end

        // Start a range recall
        if (env_snp_range[c] && (snp_op_c[c] == SNP_RANGE_RECALL)) begin
          env_rr_pend[c]  <= 1'b1;
          env_rr_first[c] <= snp_addr_c[c];
          env_rr_last[c]  <= snp_limit_c[c];
          env_rr_home[c]  <= snp_home_c[c];
        end else if (env_rr_ready[c]) begin
          env_rr_pend[c] <= 1'b0;
        end

        // Answer line snoops and SnpRangeInv in the next cycle, a recall when it is done
        srsp_valid[c] <= (snp_valid[c] && (snp_op_c[c] != SNP_RANGE_RECALL)) || env_rr_ready[c] ||
            env_ack_send[c];
        if (snp_valid[c]) begin
          srsp_home[c*HOME_W+:HOME_W] <= snp_home_c[c];
          srsp_txid[c*TXID_W+:TXID_W] <= env_stash_id[c];
          if (snp_op_c[c] == SNP_RANGE_INV) srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_RANGE_ACK;
          else if (env_stash_take[c]) srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_STASH_ACCEPT;
          else if (env_snp_stash[c]) srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_STASH_DECLINE;
          else if (env_snp_has_data[c]) srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_ACK_DATA;
          else srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_ACK;
        end else if (env_rr_ready[c]) begin
          srsp_home[c*HOME_W+:HOME_W] <= env_rr_home[c];
          srsp_op[c*SRSP_OP_W+:SRSP_OP_W] <= SRSP_RANGE_ACK;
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
      for (c = 0; c < P_CORES; c = c + 1) begin
        env_wd_count[c]  <= {(WD_W + 1) {1'b0}};
        env_wd_second[c] <= 1'b0;
        env_wd_wait[c]   <= 2'd0;
      end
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

  // Stash master: one or two beats of any size and burst type, sparse strobes, any hint

  always @(posedge clk) begin
    if (!rst_n) begin
      env_saw_valid <= 1'b0;
      env_sw_valid  <= 1'b0;
      env_sw_owed   <= 2'd0;
    end else begin
      if (!env_saw_valid && in_s_aw_go && (env_sw_owed == 0)) begin
        env_saw_valid <= 1'b1;
        env_saw_id <= in_s_awid;
        env_saw_addr <= {in_s_line, in_s_offset};
        env_saw_len <= {7'd0, in_s_awlen};
        env_saw_size <= in_s_awsize;
        env_saw_burst <= in_s_awburst;
        env_saw_user <= in_s_awuser;
      end else if (env_saw_valid && s_awready) begin
        env_saw_valid <= 1'b0;
      end
      if (!env_sw_valid && in_s_w_go && (env_sw_owed != 0) && !env_saw_valid) begin
        env_sw_valid <= 1'b1;
        env_sw_strb  <= in_s_wstrb;
        env_sw_data  <= in_s_wdata;
      end else if (env_sw_valid && s_wready) begin
        env_sw_valid <= 1'b0;
      end
      env_sw_owed <= env_sw_owed + ((env_saw_valid && s_awready) ? env_saw_len[1:0] + 2'd1 : 2'd0) -
          ((env_sw_valid && s_wready) ? 2'd1 : 2'd0);
    end
  end

  // Memory slave: one R burst and one B at a time, in any ID order, from the next cycle on

  reg [MSHR_W-1:0] env_first_rd;
  reg [WAT_W-1:0] env_first_wr;
  wire env_ar_take = m_arvalid[0] && in_m_arready;
  wire [MSHR_W-1:0] env_ar_id = m_arid[MSHR_W-1:0];
  wire [MSHR_W-1:0] in_m_r_pick = env_live ? any_m_r_pick : (env_ar_take ? env_ar_id : env_first_rd);
  wire [WAT_W-1:0] in_m_b_pick = env_live ? any_m_b_pick : env_first_wr;
  always @* begin
    env_first_rd = {MSHR_W{1'b0}};
    for (i = P_MSHRS - 1; i >= 0; i = i - 1) if (env_rd_pend[i]) env_first_rd = i;
    env_first_wr = {WAT_W{1'b0}};
    for (i = P_WATS - 1; i >= 0; i = i - 1) if (env_w_done[i]) env_first_wr = i;
  end
  wire env_r_start = !env_r_busy && in_m_r_go &&
      (env_rd_pend[in_m_r_pick] || (env_ar_take && (env_ar_id == in_m_r_pick)));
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
      // Accept reads and return two beats per read
      if (env_ar_take) env_rd_pend[env_ar_id] <= 1'b1;
      if (env_r_start) begin
        env_r_busy <= 1'b1;
        env_r_second <= 1'b0;
        env_r_id <= in_m_r_pick;
        env_r_resp <= in_m_rresp;
        env_r_user <= in_m_ruser;
        env_r_data <= in_m_rdata;
      end else if (env_r_busy && m_rready[0]) begin
        env_r_resp <= in_m_rresp;
        env_r_user <= in_m_ruser;
        env_r_data <= in_m_rdata;
        if (env_r_second) begin
          env_r_busy <= 1'b0;
          env_rd_pend[env_r_id] <= 1'b0;
        end
        env_r_second <= !env_r_second;
      end

      // Accept writes, W in AW order
      if (m_awvalid[0] && in_m_awready) begin
        env_aw_pend[m_awid[WAT_W-1:0]] <= 1'b1;
        env_wq_id[env_wq_count-((m_wvalid[0]&&in_m_wready&&m_wlast[0])?1 : 0)] <= m_awid[WAT_W-1:0];
      end
      if (m_wvalid[0] && in_m_wready && m_wlast[0]) begin
        env_w_done[env_wq_id[0]] <= 1'b1;
        env_wq_id[0] <= env_wq_id[1];
      end
      env_wq_count <= env_wq_count + (m_awvalid[0] && in_m_awready) -
          (m_wvalid[0] && in_m_wready && m_wlast[0]);

      // Answer each completed write
      if (!env_b_busy && in_m_b_go && env_w_done[in_m_b_pick]) begin
        env_b_busy <= 1'b1;
        env_b_id   <= in_m_b_pick;
        env_b_resp <= in_m_bresp;
      end else if (env_b_busy && m_bready[0]) begin
        env_b_busy <= 1'b0;
        env_aw_pend[env_b_id] <= 1'b0;
        env_w_done[env_b_id] <= 1'b0;
      end
    end
  end

  // Keep responses legal, and in time where a run bounds the memory latency
  always @* begin
    assume (any_m_rresp != AXI_RESP_EXOKAY);
    assume (any_m_bresp == AXI_RESP_OKAY || any_m_bresp == AXI_RESP_SLVERR);
  end
`ifdef MEM_WAIT_CYCLES
  reg [3:0] env_rd_age  [0:P_MSHRS-1];
  reg [3:0] env_b_wait;
  reg [1:0] env_ar_wait;
  reg [1:0] env_aw_wait;
  reg [1:0] env_w_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < P_MSHRS; i = i + 1) env_rd_age[i] <= 4'd0;
      env_b_wait  <= 4'd0;
      env_ar_wait <= 2'd0;
      env_aw_wait <= 2'd0;
      env_w_wait  <= 2'd0;
    end else begin
      for (i = 0; i < P_MSHRS; i = i + 1)
      env_rd_age[i] <= (env_rd_pend[i] && !(env_r_busy && (env_r_id == i))) ? env_rd_age[i] + 4'd1 : 4'd0;
      env_b_wait  <= (env_b_busy || (env_w_done == 0)) ? 4'd0 : env_b_wait + 4'd1;
      env_ar_wait <= (m_arvalid[0] && !any_m_arready) ? env_ar_wait + 2'd1 : 2'd0;
      env_aw_wait <= (m_awvalid[0] && !any_m_awready) ? env_aw_wait + 2'd1 : 2'd0;
      env_w_wait  <= (m_wvalid[0] && !any_m_wready) ? env_w_wait + 2'd1 : 2'd0;
    end
  end
  always @* begin
    for (i = 0; i < P_MSHRS; i = i + 1) assume (env_rd_age[i] <= MEM_WAIT_MAX);
    assume (env_b_wait <= MEM_WAIT_MAX);
    assume (any_s_bready);
    if (env_ar_wait == 2'd2) assume (any_m_arready);
    if (env_aw_wait == 2'd2) assume (any_m_awready);
    if (env_w_wait == 2'd2) assume (any_m_wready);
  end
`endif

  // APB master: masks, pinned ways, windows, COMMIT and maintenance

  reg [REG_ADDR_W-1:0] env_apb_pick;
  always @* begin
    case (any_apb_reg)
      4'd0, 4'd1, 4'd2, 4'd3: env_apb_pick = REG_SHADOW_MASK0 + {any_apb_reg[1:0], 2'b00};
      4'd4: env_apb_pick = REG_SHADOW_PINNED;
      4'd5: env_apb_pick = REG_SHADOW_WIN0_BASE;
      4'd6: env_apb_pick = REG_SHADOW_WIN0_LIMIT;
      4'd7: env_apb_pick = REG_SHADOW_WIN1_BASE;
      4'd8: env_apb_pick = REG_SHADOW_WIN1_LIMIT;
      4'd9: env_apb_pick = REG_SHADOW_WIN_EN;
      4'd10: env_apb_pick = REG_COMMIT;
      4'd11: env_apb_pick = REG_MNT_CTRL;
      4'd12: env_apb_pick = REG_MNT_SET;
      4'd13: env_apb_pick = REG_MNT_BASE;
      4'd14: env_apb_pick = REG_MNT_LIMIT;
      default: env_apb_pick = REG_MNT_STATUS;
    endcase
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      env_apb_state <= 2'd0;
    end else begin
      case (env_apb_state)
        2'd0: begin
          if (in_apb_go) begin
            env_apb_state <= 2'd1;
            env_apb_addr  <= env_live ? env_apb_pick : warm_apb_addr;
            env_apb_wdata <= in_apb_wdata;
          end
        end
        2'd1: env_apb_state <= 2'd2;
        default: if (pready) env_apb_state <= 2'd0;
      endcase
    end
  end

  // Tracked line, chosen freely when the search starts and held from then on
  reg env_line_fixed;
  reg [LINE_W-1:0] env_line_held;
  wire [LINE_W-1:0] env_line = any_track_line;
  wire [KEY_W-1:0] env_key = `ISL_KEY(env_line);
  always @(posedge clk) begin
    env_line_fixed <= env_live;
    env_line_held  <= any_track_line;
  end
  always @* begin
    assume (`ISL_LEGAL(any_track_line));
    if (env_line_fixed) assume (any_track_line == env_line_held);
  end
  reg [P_CORES-1:0] env_has;
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) env_has[c] = l2_has[c][env_key];
  end

  // Check the environment model against the design, and the state the preload left
  `define ISL_SLICE u_llc.g_slice[0].u_slice
  reg env_first = 1'b1;
  always @(posedge clk) env_first <= env_first && !env_live;
  wire warm_quiet = (env_tx_busy[0] == 0) && (env_tx_busy[1] == 0) && (env_ack_count[0] == 0) &&
      (env_ack_count[1] == 0) && (env_wd_count[0] == 0) && (env_wd_count[1] == 0) &&
      (env_rd_pend == 0) && (env_w_done == 0) && !env_b_busy && (env_sw_owed == 0) &&
      !s_bvalid && (env_apb_state == 2'd0) && (env_rr_pend == 0);
  wire warm_lines = l2_excl[0][K_A0] && l2_has[0][K_A2] && l2_has[1][K_A2] && l2_excl[1][K_B0];
  wire warm_recalled = `ISL_SLICE.wc_win_recalled[1];
`ifdef START_CLOSE
  // Window 0 CLOSING before its SnpRangeInv, core 0 holding an RO copy in it and core 1's read
  // of it waiting on memory
  wire [KEY_W-1:0] warm_read_key = `ISL_KEY(env_tx_addr[1][0]);
  wire warm_start = warm_lines && l2_excl[1][K_A1] && l2_ro[0][K_R0] && env_tx_busy[1][0] &&
      (warm_read_key == K_W0) && !env_tx_mark[1][0] && (env_rd_pend != 0) && (env_rr_pend == 0) &&
      (win_state == {WIN_OPENING, WIN_CLOSING});
`elsif START_RECALL
  // Window 1 OPENING and drained, before its SnpRangeRecall, with core 1 owning a line in it
  wire warm_start = warm_quiet && warm_lines && l2_excl[1][K_A1] && !warm_recalled &&
      (win_state == {WIN_OPENING, WIN_CLOSED});
`elsif START_SWEEP
  // Window 1 OPENING with its recall acknowledged and the sweep running
  wire warm_start = warm_quiet && warm_lines && !l2_has[1][K_A1] && warm_recalled &&
      (win_state == {WIN_OPENING, WIN_CLOSED});
`elsif PRELOAD_OFFER
  // As below, with core 0's pull of its offered line outstanding and the offer to core 1 on
  // its snoop port
  wire warm_start = warm_lines && l2_excl[1][K_A1] && l2_ro[0][K_R0] &&
      (win_state == {WIN_CLOSED, WIN_OPEN}) && (env_tx_busy[0] == 2'b10) && env_tx_pull[0][1] &&
      (`ISL_KEY(env_tx_addr[0][1]) == K_O0) && (env_tx_busy[1] == 0) && env_snp_stash[1] &&
      (`ISL_KEY(snp_addr_c[1]) == K_O1) &&
      (env_rd_pend == 0) && (env_apb_state == 2'd0);
`else
  // Window 0 OPEN with an RO copy, window 1 and the new mask staged for one COMMIT
  wire warm_start = warm_quiet && warm_lines && l2_excl[1][K_A1] && l2_ro[0][K_R0] &&
      (win_state == {WIN_CLOSED, WIN_OPEN});
`endif
  always @(posedge clk) begin
    if (rst_n) begin
      if (env_live && env_first) assert (warm_start);
      if (m_arvalid[0]) assert (m_arid[MEM_ID_W-1:0] < P_MSHRS);
      if (m_awvalid[0]) assert (m_awid[MEM_ID_W-1:0] < P_WATS);
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (snp_valid[c]) assert (snp_op_c[c] <= SNP_STASH);
        if (env_snp_stash[c]) begin
          assert (snp_limit_c[c] == {LINE_W{1'b0}});
          assert (snp_home_c[c][HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP);
          assert (snp_home_c[c][HOME_IDX_W-1:0] < P_OFFERS);
        end
        if (env_rsp_tracked[c]) assert (env_ack_count[c] < ACK_DEPTH);
        if (env_snp_has_data[c] || env_rsp_writego[c]) assert (env_wd_count[c] < WD_DEPTH - 1);
      end
    end
  end

  // Internal events named by the covers
  wire [P_SNPS-1:0] cov_sn_valid = `ISL_SLICE.u_snoop.sn_valid;
  wire [P_SNPS-1:0] cov_sn_victim = `ISL_SLICE.u_snoop.sn_victim;
  wire [P_SNPS-1:0] cov_sn_has_data = `ISL_SLICE.u_snoop.sn_has_data;
  wire cov_p5_valid = `ISL_SLICE.u_tag_pipe.tp_valid_p5;
  wire [OPK_W-1:0] cov_p5_kind = `ISL_SLICE.u_tag_pipe.tp_kind_p5;
  wire [LINE_W-1:0] cov_p5_addr = `ISL_SLICE.u_tag_pipe.tp_addr_p5;
  wire cov_sn_alloc = `ISL_SLICE.u_tag_pipe.tp_sn_alloc_valid;
  wire [P_MSHRS-1:0] cov_ms_valid = `ISL_SLICE.u_mshr.ms_valid;
  reg [P_CORES-1:0] cov_snp_wb;
  reg cov_stash_fill;
  reg [WINDOWS-1:0] cov_win_prev_opening;
  reg [WINDOWS-1:0] cov_close_ro;
  reg [WINDOWS-1:0] cov_close_read;
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) cov_snp_wb[c] = env_snp_line[c] && env_snp_wb[c];
    cov_stash_fill = 1'b0;
    for (i = 0; i < P_MSHRS; i = i + 1) begin
      if (cov_p5_valid && (cov_p5_kind == OPK_STASH) && cov_ms_valid[i] &&
          (`ISL_SLICE.u_mshr.ms_addr[i] == cov_p5_addr) && (`ISL_SLICE.u_mshr.ms_kind[i] != MSK_STASH))
        cov_stash_fill = 1'b1;
    end
    for (w = 0; w < WINDOWS; w = w + 1) begin
      cov_close_ro[w]   = 1'b0;
      cov_close_read[w] = 1'b0;
      for (k = 0; k < LINES; k = k + 1) begin
        for (c = 0; c < P_CORES; c = c + 1) begin
          if (line_win[k][w] && l2_ro[c][k]) cov_close_ro[w] = 1'b1;
          for (t = 0; t < TX_MAX; t = t + 1) begin
            if (env_tx_busy[c][t] && (env_tx_op[c][t] == REQ_READ_SHARED) && (
                `ISL_KEY(env_tx_addr[c][t])
                == k) && line_win[k][w])
              cov_close_read[w] = 1'b1;
          end
        end
      end
      if (win_state[w*WIN_ST_W+:WIN_ST_W] != WIN_CLOSING) begin
        cov_close_ro[w]   = 1'b0;
        cov_close_read[w] = 1'b0;
      end
    end
  end
  reg [WINDOWS-1:0] cov_win_prev_closing;
  reg [WINDOWS-1:0] cov_win_opened;
  reg [WINDOWS-1:0] cov_win_closed;
  always @* begin
    for (w = 0; w < WINDOWS; w = w + 1) begin
      cov_win_opened[w] = cov_win_prev_opening[w] && (win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPEN);
      cov_win_closed[w] = cov_win_prev_closing[w] && (win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSED);
    end
  end
  always @(posedge clk) begin
    for (w = 0; w < WINDOWS; w = w + 1) begin
      cov_win_prev_opening[w] <= (win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPENING);
      cov_win_prev_closing[w] <= (win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSING);
    end
  end

  // A range recall that waits on a WriteBack, and a ReadUnique or CleanUnique refused in a window
  reg [P_CORES-1:0] cov_rr_wb;
  reg [P_CORES-1:0] cov_refused;
  reg [  KEY_W-1:0] cov_tx_key;
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      cov_rr_wb[c]   = 1'b0;
      cov_refused[c] = 1'b0;
      for (t = 0; t < TX_MAX; t = t + 1) begin
        cov_tx_key = `ISL_KEY(env_tx_addr[c][t]);
        if (env_rr_pend[c] && env_tx_busy[c][t] && (env_tx_op[c][t] == REQ_WRITE_BACK) &&
            (env_tx_addr[c][t] >= env_rr_first[c]) && (env_tx_addr[c][t] <= env_rr_last[c]))
          cov_rr_wb[c] = 1'b1;
        if (rdat_valid[c] && (rdat_op_c[c] == RSP_ERROR) && env_txid_dec[c][t] &&
            ((env_tx_op[c][t] == REQ_READ_UNIQUE) || (env_tx_op[c][t] == REQ_CLEAN_UNIQUE)) &&
            line_live_win[cov_tx_key])
          cov_refused[c] = 1'b1;
      end
    end
  end

`ifdef CHECK_P1
  // Property 1 at the ports: an exclusive copy is the only copy of its line
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      for (k = 0; k < LINES; k = k + 1) begin
        if (l2_has[0][k] && l2_excl[0][k]) assert (!l2_has[1][k] && !l2_ro[1][k]);
        if (l2_has[1][k] && l2_excl[1][k]) assert (!l2_has[0][k] && !l2_ro[0][k]);
      end
    end
  end
`endif

`ifdef PF_FREE
  // Offer the slice any prefetch of a legal line while its queue has room
  always @* begin
    assume (!u_llc.pf_pq_valid[0] || u_llc.fe_pq_ready[0]);
    assume (`ISL_LEGAL(u_llc.pf_pq_addr));
  end

  // Prefetch events in the tag pipeline, or in the queue while a window transition runs
  always @(posedge clk) begin
    if (rst_n && env_live) begin
`ifdef COVER_PF_PIPE
      cover (`ISL_SLICE.tp_pf_alloc);
      cover (`ISL_SLICE.tp_pf_drop);
      cover (`ISL_SLICE.sl_pf_late);
`endif
`ifdef COVER_PF_QUEUE
      cover (`ISL_SLICE.fe_pf_drop);
`endif
    end
  end
`endif

`ifdef COVER_SNOOPS
  // Snoop events of properties 1 and 2
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      cover (env_snp_has_data != 0);
      cover ((cov_sn_valid & cov_sn_victim & cov_sn_has_data) != 0);
      cover (cov_p5_valid && (cov_p5_kind == OPK_STASH) && cov_sn_alloc);
      cover (cov_snp_wb != 0);
    end
  end
`endif

`ifdef COVER_OFFERS
  // Offer events: a pull granted, a snoop meeting a pull, an offer declined
  reg [P_CORES-1:0] cov_pull_granted;
  reg [P_CORES-1:0] cov_pull_snooped;
  reg [P_CORES-1:0] cov_declined;
  always @* begin
    for (c = 0; c < P_CORES; c = c + 1) begin
      cov_pull_granted[c] = env_rsp_end[c] && env_rsp_pull[c] && (rdat_op_c[c] == RSP_DATA) &&
          (rdat_grant_c[c] != GNT_NONE);
      cov_pull_snooped[c] = env_snp_line[c] && ((env_tx_busy[c] & env_tx_pull[c]) != 0);
      cov_declined[c] = srsp_valid[c] && (srsp_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_DECLINE);
    end
  end
  c_pull_granted :
  cover property (@(posedge clk) rst_n && env_live && (cov_pull_granted != 0));
  c_pull_snooped :
  cover property (@(posedge clk) rst_n && env_live && (cov_pull_snooped != 0));
  c_offer_declined :
  cover property (@(posedge clk) rst_n && env_live && (cov_declined != 0));
`endif

`ifdef CHECK_P2
  // Property 2: inclusion of the tracked line
  localparam WAY_CELL = TAG_W + 4 + P_CORES + PART_W + 1;
  localparam SET_CELL = P_WAYS * WAY_CELL;
  reg [SET_CELL-1:0] chk_tags[0:P_SETS-1];
  wire ta_we = `ISL_SLICE.u_tag_pipe.u_arrays.ta_wr_tag_p5;
  wire [SET_W-1:0] ta_set = `ISL_SLICE.u_tag_pipe.u_arrays.ta_wr_set_p5;
  wire [SET_CELL-1:0] ta_word = `ISL_SLICE.u_tag_pipe.u_arrays.ta_wr_tag_word_p5;
  always @(posedge clk) begin
    if (ta_we) chk_tags[ta_set] <= ta_word;
  end
  // An install op between its front-end issue and its P5 write still tracks its targets
  wire [4:0] chk_pipe_install = {
    `ISL_SLICE.u_tag_pipe.tp_valid_p5 && (`ISL_SLICE.u_tag_pipe.tp_kind_p5 == OPK_INSTALL),
    `ISL_SLICE.u_tag_pipe.tp_valid_p4 && (`ISL_SLICE.u_tag_pipe.tp_pay_p4[OFS_KIND+:OPK_W] == OPK_INSTALL),
    `ISL_SLICE.u_tag_pipe.tp_valid_p3 && (`ISL_SLICE.u_tag_pipe.tp_pay_p3[OFS_KIND+:OPK_W] == OPK_INSTALL),
    `ISL_SLICE.u_tag_pipe.tp_valid_p2 && (`ISL_SLICE.u_tag_pipe.tp_kind_p2 == OPK_INSTALL),
    `ISL_SLICE.u_tag_pipe.fe_op_valid_p1 && (`ISL_SLICE.u_tag_pipe.fe_op_kind_p1 == OPK_INSTALL)
  };
  wire [5*LINE_W-1:0] chk_pipe_addr = `ISL_SLICE.u_tag_pipe.tp_stage_addr;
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
      if (`ISL_SLICE.u_mshr.ms_valid[i] && (`ISL_SLICE.u_mshr.ms_addr[i] == env_line))
        chk_open = 1'b1;
    end
    for (i = 0; i < 4; i = i + 1) begin
      if (`ISL_SLICE.u_mshr.u_install_buf.ms_ib_valid[i] &&
          (`ISL_SLICE.u_mshr.u_install_buf.ms_ib_addr[i] == env_line))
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
      if (`ISL_SLICE.u_snoop.sn_valid[i] && (`ISL_SLICE.u_snoop.sn_addr[i] == env_line))
        chk_snooping = chk_snooping | `ISL_SLICE.u_snoop.sn_tgt[i];
    end
  end
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (env_has[c]) assert (chk_present[c] || chk_open || chk_snooping[c]);
      end
    end
  end
`endif

`ifdef CHECK_P3
  // Property 3: RO grants only where a window allows them, no tracked copy in an OPEN window,
  // and no RO copy outside a window that is not CLOSED. A read that a SnpRangeInv marked may
  // still get its RO grant after CLOSED, and the L2 uses it once.
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (rdat_valid[c] && (rdat_grant_c[c] == GNT_RO))
          assert (line_live_win[`ISL_KEY(env_rsp_line[c])] || env_rsp_marked[c]);
        for (k = 0; k < LINES; k = k + 1) begin
          if (line_open_win[k]) assert (!l2_has[c][k]);
          if (l2_ro[c][k]) assert (line_live_win[k]);
        end
      end
    end
  end

  // Window events, chosen per run to suit its start point
  always @(posedge clk) begin
    if (rst_n && env_live) begin
`ifdef COVER_COMMIT
      cover (cov_close_ro != 0);
      cover (cov_close_read != 0);
`endif
`ifdef COVER_RO
      cover (env_rsp_ro != 0);
`endif
`ifdef COVER_USE_ONCE
      cover ((env_rsp_ro & env_rsp_marked) != 0);
`endif
`ifdef COVER_RECALL_WB
      cover (cov_rr_wb != 0);
`endif
`ifdef COVER_REFUSED
      cover (cov_refused != 0);
`endif
`ifdef COVER_OPEN
      cover (cov_win_opened != 0);
`endif
`ifdef COVER_CLOSED
      cover (cov_win_closed != 0);
`endif
    end
  end
`endif

`ifdef CHECK_P4
  // Events of property 4
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      cover (`ISL_SLICE.u_tag_pipe.tp_ms_merge_valid);
      cover (cov_stash_fill);
    end
  end
`endif

`ifdef CHECK_P5
  // Events of property 5: a fill whose way left the active mask of its partition
  reg cov_way_removed;
  always @* begin
    cov_way_removed = 1'b0;
    for (i = 0; i < P_MSHRS; i = i + 1) begin
      if (cov_ms_valid[i] && (`ISL_SLICE.u_mshr.ms_kind[i] != MSK_STASH) &&
          !`ISL_SLICE.u_tag_pipe.tp_act_masks[`ISL_SLICE.u_mshr.ms_part[i]*P_WAYS+`ISL_SLICE.u_mshr.ms_way[i]])
        cov_way_removed = 1'b1;
    end
  end
`ifdef COVER_COMMIT
  always @(posedge clk) begin
    if (rst_n && env_live) cover (cov_way_removed);
  end
`endif
`endif

`ifdef CHECK_P6
  // Events of property 6: a pinned stash victim, and a core miss with every unpinned way valid
  wire [OPK_W-1:0] cov_p4_kind = `ISL_SLICE.u_tag_pipe.tp_pay_p4[OFS_KIND+:OPK_W];
  wire [TAG_SET_W-1:0] cov_p4_set = `ISL_SLICE.u_tag_pipe.tp_tag_set_p4;
  wire [P_WAYS-1:0] cov_pinned = `ISL_SLICE.u_tag_pipe.tp_act_pinned;
  wire [WAY_W-1:0] cov_victim = `ISL_SLICE.u_tag_pipe.tp_victim_way_p4;
  wire cov_p4_alloc = `ISL_SLICE.u_tag_pipe.tp_valid_p4 && `ISL_SLICE.u_tag_pipe.u_issue.tp_go_p4 &&
      `ISL_SLICE.u_tag_pipe.tp_miss_p4;
  reg cov_full_unpinned;
  always @* begin
    cov_full_unpinned = (cov_pinned != 0);
    for (i = 0; i < P_WAYS; i = i + 1) begin
      if (!cov_pinned[i] && !cov_p4_set[i*WAY_CELL_W+WAY_VALID]) cov_full_unpinned = 1'b0;
    end
  end
`ifdef COVER_COMMIT
  always @(posedge clk) begin
    if (rst_n && env_live) begin
      cover (cov_p4_alloc && (cov_p4_kind == OPK_STASH) && cov_pinned[cov_victim] &&
          cov_p4_set[cov_victim*WAY_CELL_W+WAY_VALID]);
      cover (cov_p4_alloc && (cov_p4_kind == OPK_CORE) && cov_full_unpinned);
    end
  end
`endif
`endif

  `undef ISL_SLICE
  `undef ISL_KEY
  `undef ISL_LINE
  `undef ISL_LEGAL

endmodule
