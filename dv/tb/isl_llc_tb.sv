// Isotherm LLC top-level testbench

// Run against the behavioural home for the testbench self-test
`ifdef ISL_TB_SELFTEST
`define ISL_TB_DUT isl_tb_selftest_home
`else
`define ISL_TB_DUT isl_llc
`endif

module isl_llc_tb
  import isl_tb_pkg::*;
#(
    parameter int P_CORES = 8,
    parameter int P_SLICES = 4,
    parameter int P_SETS = 2048,
    parameter int P_WAYS = 16,
    parameter int P_MSHRS = 32,
    parameter int P_WBS = 16,
    parameter int P_WATS = 40,
    parameter int P_SNPS = 16,
    parameter int P_WAITS = 16,
    parameter int P_GRANTS = 64,
    parameter int P_PA = 40,
    parameter int P_OFFERS = 8,
    parameter string TEST = "req_types",
    parameter int CYCLES = 20000
);

  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam int C = P_CORES;
  localparam int S = P_SLICES;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Core channels
  logic [C-1:0] req_valid;
  logic [C*REQ_OP_W-1:0] req_op;
  logic [C*LINE_W-1:0] req_addr;
  logic [C-1:0] req_beat;
  logic [C*TXID_W-1:0] req_txid;
  logic [C*PART_W-1:0] req_part;
  logic [C-1:0] req_credit;
  logic [C-1:0] rdat_valid;
  logic [C*RSP_OP_W-1:0] rdat_op;
  logic [C*TXID_W-1:0] rdat_txid;
  logic [C*GNT_W-1:0] rdat_grant;
  logic [C-1:0] rdat_beat;
  logic [C-1:0] rdat_last;
  logic [C-1:0] rdat_poison;
  logic [C*HOME_W-1:0] rdat_home;
  logic [C*BEAT_BITS-1:0] rdat_data;
  logic [C-1:0] snp_valid;
  logic [C*SNP_OP_W-1:0] snp_op;
  logic [C*LINE_W-1:0] snp_addr;
  logic [C*LINE_W-1:0] snp_limit;
  logic [C*HOME_W-1:0] snp_home;
  logic [C-1:0] snp_credit;
  logic [C-1:0] srsp_valid;
  logic [C*SRSP_OP_W-1:0] srsp_op;
  logic [C*HOME_W-1:0] srsp_home;
  logic [C*TXID_W-1:0] srsp_txid;
  logic [C-1:0] wdat_valid;
  logic [C*HOME_W-1:0] wdat_home;
  logic [C-1:0] wdat_beat;
  logic [C-1:0] wdat_last;
  logic [C-1:0] wdat_poison;
  logic [C*BEAT_BITS-1:0] wdat_data;

  // Stash port
  logic s_awvalid;
  logic s_awready;
  logic [STASH_ID_W-1:0] s_awid;
  logic [P_PA-1:0] s_awaddr;
  logic [7:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic [STASH_USER_W-1:0] s_awuser;
  logic s_wvalid;
  logic s_wready;
  logic [STASH_DATA_W-1:0] s_wdata;
  logic [STASH_STRB_W-1:0] s_wstrb;
  logic s_wlast;
  logic s_bvalid;
  logic s_bready;
  logic [STASH_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;

  // Memory masters
  logic [S-1:0] m_arvalid;
  logic [S-1:0] m_arready;
  logic [S*MEM_ID_W-1:0] m_arid;
  logic [S*P_PA-1:0] m_araddr;
  logic [S*8-1:0] m_arlen;
  logic [S*3-1:0] m_arsize;
  logic [S*2-1:0] m_arburst;
  logic [S-1:0] m_rvalid;
  logic [S-1:0] m_rready;
  logic [S*MEM_ID_W-1:0] m_rid;
  logic [S*MEM_DATA_W-1:0] m_rdata;
  logic [S*2-1:0] m_rresp;
  logic [S-1:0] m_rlast;
  logic [S-1:0] m_ruser;
  logic [S-1:0] m_awvalid;
  logic [S-1:0] m_awready;
  logic [S*MEM_ID_W-1:0] m_awid;
  logic [S*P_PA-1:0] m_awaddr;
  logic [S*8-1:0] m_awlen;
  logic [S*3-1:0] m_awsize;
  logic [S*2-1:0] m_awburst;
  logic [S-1:0] m_wvalid;
  logic [S-1:0] m_wready;
  logic [S*MEM_DATA_W-1:0] m_wdata;
  logic [S*32-1:0] m_wstrb;
  logic [S-1:0] m_wlast;
  logic [S-1:0] m_wuser;
  logic [S-1:0] m_bvalid;
  logic [S-1:0] m_bready;
  logic [S*MEM_ID_W-1:0] m_bid;
  logic [S*2-1:0] m_bresp;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  `ISL_TB_DUT #(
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
      .P_OFFERS(P_OFFERS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_beat(req_beat),
      .req_txid(req_txid),
      .req_part(req_part),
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
      .wdat_poison(wdat_poison),
      .wdat_data(wdat_data),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .m_ruser(m_ruser),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_wuser(m_wuser),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // L2 models
  genvar gc;
  generate
    for (gc = 0; gc < C; gc++) begin : g_l2
      isl_tb_l2 #(
          .CORE    (gc),
          .LINE_W  (LINE_W),
          .HOME_W  (HOME_W),
          .P_OFFERS(P_OFFERS)
      ) u_l2 (
          .clk(clk),
          .rst_n(rst_n),
          .req_valid(req_valid[gc]),
          .req_op(req_op[gc*REQ_OP_W+:REQ_OP_W]),
          .req_addr(req_addr[gc*LINE_W+:LINE_W]),
          .req_beat(req_beat[gc]),
          .req_txid(req_txid[gc*TXID_W+:TXID_W]),
          .req_part(req_part[gc*PART_W+:PART_W]),
          .req_credit(req_credit[gc]),
          .rdat_valid(rdat_valid[gc]),
          .rdat_op(rdat_op[gc*RSP_OP_W+:RSP_OP_W]),
          .rdat_txid(rdat_txid[gc*TXID_W+:TXID_W]),
          .rdat_grant(rdat_grant[gc*GNT_W+:GNT_W]),
          .rdat_beat(rdat_beat[gc]),
          .rdat_last(rdat_last[gc]),
          .rdat_poison(rdat_poison[gc]),
          .rdat_home(rdat_home[gc*HOME_W+:HOME_W]),
          .rdat_data(rdat_data[gc*BEAT_BITS+:BEAT_BITS]),
          .snp_valid(snp_valid[gc]),
          .snp_op(snp_op[gc*SNP_OP_W+:SNP_OP_W]),
          .snp_addr(snp_addr[gc*LINE_W+:LINE_W]),
          .snp_limit(snp_limit[gc*LINE_W+:LINE_W]),
          .snp_home(snp_home[gc*HOME_W+:HOME_W]),
          .snp_credit(snp_credit[gc]),
          .srsp_valid(srsp_valid[gc]),
          .srsp_op(srsp_op[gc*SRSP_OP_W+:SRSP_OP_W]),
          .srsp_home(srsp_home[gc*HOME_W+:HOME_W]),
          .srsp_txid(srsp_txid[gc*TXID_W+:TXID_W]),
          .wdat_valid(wdat_valid[gc]),
          .wdat_home(wdat_home[gc*HOME_W+:HOME_W]),
          .wdat_beat(wdat_beat[gc]),
          .wdat_last(wdat_last[gc]),
          .wdat_poison(wdat_poison[gc]),
          .wdat_data(wdat_data[gc*BEAT_BITS+:BEAT_BITS])
      );
    end
  endgenerate

  // Hold the address channels of every memory port when a test asks
  logic [S-1:0] mem_arready;
  logic [S-1:0] mem_awready;

  assign m_arready = mem_arready & {S{~mem_addr_hold}};
  assign m_awready = mem_awready & {S{~(mem_addr_hold | mem_aw_hold)}};

  // Demand reads open per core and transaction ID, and the lines of the offers made
  addr_t demand_txn[C*16][$];
  addr_t offer_line[longint unsigned];

  function automatic void demand_watch();
    for (int c = 0; c < C; c++) begin
      int op;
      int key;
      longint unsigned offer;

      // Open a core read at its request and a pull at its accept
      op = int'(req_op[c*REQ_OP_W+:REQ_OP_W]);
      key = c * 16 + int'(req_txid[c*TXID_W+:TXID_W]);
      if (req_valid[c] && (op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_CLEAN_UNIQUE))
      begin
        demand_txn[key].push_back(addr_t'(req_addr[c*LINE_W+:LINE_W]));
        count_open(demand_lines, demand_txn[key][$]);
      end
      if (snp_valid[c] && snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_STASH) begin
        offer = (longint'(c) << 32) | longint'(snp_home[c*HOME_W+:HOME_W]);
        offer_line[offer] = addr_t'(snp_addr[c*LINE_W+:LINE_W]);
      end
      offer = (longint'(c) << 32) | longint'(srsp_home[c*HOME_W+:HOME_W]);
      if (srsp_valid[c] && srsp_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT
          && offer_line.exists(offer)) begin
        key = c * 16 + int'(srsp_txid[c*TXID_W+:TXID_W]);
        demand_txn[key].push_back(offer_line[offer]);
        count_open(demand_lines, offer_line[offer]);
      end

      // Close the oldest read of the ID at its last response
      op = int'(rdat_op[c*RSP_OP_W+:RSP_OP_W]);
      key = c * 16 + int'(rdat_txid[c*TXID_W+:TXID_W]);
      if (rdat_valid[c] && rdat_last[c] && (op == RSP_DATA || op == RSP_GRANT || op == RSP_ERROR)
          && demand_txn[key].size() != 0)
        count_close(demand_lines, demand_txn[key].pop_front());
    end
  endfunction

  // Follow the prefetch settings through every APB write that the block takes
  function automatic void apb_watch();
    if (!(psel && penable && pready && pwrite) || pslverr) return;
    if (paddr >= REG_SHADOW_PF0_BASE && paddr <= REG_SHADOW_PF_CTRL)
      pf_shadow_write(int'(paddr - REG_SHADOW_PF0_BASE) / 4, pwdata, pstrb);
    if (paddr == REG_PF_READS) pf_reads_seen = 0;
    if (paddr == REG_COMMIT && pstrb[0] && pwdata[0]) begin
      check(!pf_illegal(pf_shadow), $sformatf(
            "COMMIT accepted with prefetch settings %h %h %h %h, PF_CTRL %h", pf_shadow[0],
            pf_shadow[1], pf_shadow[2], pf_shadow[3], pf_shadow[PF_CTRL_INDEX]));
      pf_commit();
    end
  endfunction

  // Count and log the address handshakes, and check every read against the open demand reads
  // and the enabled prefetch regions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_port_beats = 0;
      demand_lines.delete();
      foreach (demand_txn[k]) demand_txn[k].delete();
      offer_line.delete();
      pf_reset_settings();
    end else begin
      apb_watch();
      demand_watch();
      for (int s = 0; s < S; s++) begin
        mem_addr_t a;
        if (m_arvalid[s] && m_arready[s]) begin
          mem_port_beats += 2;
          mem_port_ars[s]++;
          a = '{at: cycle, slice: s, write: 1'b0, line: addr_t'(m_araddr[s*P_PA+:P_PA]) >> 6};
          if (mem_addr_log_on) mem_addr_log.push_back(a);
          pf_check_read(s, a.line, m_araddr[s*P_PA+5]);
        end
        if (m_awvalid[s] && m_awready[s]) begin
          mem_port_beats += 2;
          mem_port_aws[s]++;
          a = '{at: cycle, slice: s, write: 1'b1, line: addr_t'(m_awaddr[s*P_PA+:P_PA]) >> 6};
          if (mem_addr_log_on) mem_addr_log.push_back(a);
        end
      end
    end
  end

  // Memory models
  genvar gs;
  generate
    for (gs = 0; gs < S; gs++) begin : g_mem
      isl_tb_mem #(
          .SLICE(gs),
          .PA(P_PA)
      ) u_mem (
          .clk(clk),
          .rst_n(rst_n),
          .arvalid(m_arvalid[gs] && !mem_addr_hold),
          .arready(mem_arready[gs]),
          .arid(m_arid[gs*MEM_ID_W+:MEM_ID_W]),
          .araddr(m_araddr[gs*P_PA+:P_PA]),
          .arlen(m_arlen[gs*8+:8]),
          .arsize(m_arsize[gs*3+:3]),
          .arburst(m_arburst[gs*2+:2]),
          .rvalid(m_rvalid[gs]),
          .rready(m_rready[gs]),
          .rid(m_rid[gs*MEM_ID_W+:MEM_ID_W]),
          .rdata(m_rdata[gs*MEM_DATA_W+:MEM_DATA_W]),
          .rresp(m_rresp[gs*2+:2]),
          .rlast(m_rlast[gs]),
          .ruser(m_ruser[gs]),
          .awvalid(m_awvalid[gs] && !mem_addr_hold && !mem_aw_hold),
          .awready(mem_awready[gs]),
          .awid(m_awid[gs*MEM_ID_W+:MEM_ID_W]),
          .awaddr(m_awaddr[gs*P_PA+:P_PA]),
          .awlen(m_awlen[gs*8+:8]),
          .awsize(m_awsize[gs*3+:3]),
          .awburst(m_awburst[gs*2+:2]),
          .wvalid(m_wvalid[gs]),
          .wready(m_wready[gs]),
          .wdata(m_wdata[gs*MEM_DATA_W+:MEM_DATA_W]),
          .wstrb(m_wstrb[gs*32+:32]),
          .wlast(m_wlast[gs]),
          .wuser(m_wuser[gs]),
          .bvalid(m_bvalid[gs]),
          .bready(m_bready[gs]),
          .bid(m_bid[gs*MEM_ID_W+:MEM_ID_W]),
          .bresp(m_bresp[gs*2+:2])
      );
    end
  endgenerate

  // Packet engine model
  isl_tb_stash #(
      .PA(P_PA)
  ) u_stash (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp)
  );

  // Count cycles between edges
  always @(negedge clk) cycle++;

`ifdef ISL_GATE_LEVEL
  // Check every valid, ready, credit and interrupt output is known out of reset
  int gate_unknown;

  isl_tb_known #(
      .W(C * 3 + S * 5 + 5)
  ) u_known (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .known_sig({
        req_credit, rdat_valid, snp_valid, s_awready, s_wready, s_bvalid, m_arvalid, m_rready,
        m_awvalid, m_wvalid, m_bready, pready, irq
      }),
      .known_errors(gate_unknown)
  );
`endif

  // Tests
  isl_llc_tests #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_PA    (P_PA),
      .P_OFFERS(P_OFFERS),
      .TEST    (TEST),
      .CYCLES  (CYCLES)
  ) u_tests (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

endmodule
