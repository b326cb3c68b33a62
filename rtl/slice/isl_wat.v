// Write-address table

module isl_wat (
    clk,
    rst_n,
    wb_wat_alloc,
    wb_wat_alloc_addr,
    wat_free_any,
    wat_free_idx,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    tp_lk_addr_p1,
    wat_lk_hit_p2,
    wb_arq_addr,
    wat_ar_hit,
    wb_wc_addr,
    wat_wc_hit,
    wat_rel_valid,
    wat_rel_addr,
    wat_err_valid,
    wat_err_kind,
    wat_err_addr,
    wat_err_info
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

  input wire clk;
  input wire rst_n;
  input wire wb_wat_alloc;
  input wire [LINE_W-1:0] wb_wat_alloc_addr;
  output wire wat_free_any;
  output wire [WAT_W-1:0] wat_free_idx;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  output reg wat_lk_hit_p2;
  input wire [LINE_W-1:0] wb_arq_addr;
  output wire wat_ar_hit;
  input wire [LINE_W-1:0] wb_wc_addr;
  output wire wat_wc_hit;
  output reg wat_rel_valid;
  output reg [LINE_W-1:0] wat_rel_addr;
  output reg wat_err_valid;
  output reg [2:0] wat_err_kind;
  output reg [LINE_W-1:0] wat_err_addr;
  output reg [15:0] wat_err_info;

  reg wat_run;
  reg [P_WATS-1:0] wat_valid;
  reg [LINE_W-1:0] wat_addr[0:P_WATS-1];

  wire [P_WATS-1:0] wat_lk_match;
  wire [P_WATS-1:0] wat_ar_match;
  wire [P_WATS-1:0] wat_wc_match;
  wire [P_WATS-1:0] wat_free_onehot;
  wire [P_WATS-1:0] wat_b_onehot;
  wire [WAT_W-1:0] wat_b_idx;
  reg [LINE_W-1:0] wat_b_addr;
  wire wat_b_error;

  genvar e;
  integer i;

  // Answer every B at once, from the cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wat_run <= 1'b0;
    end else begin
      wat_run <= 1'b1;
    end
  end

  assign m_bready = wat_run;
  assign wat_b_idx = m_bid[WAT_W-1:0];
  assign wat_b_error = (m_bresp == AXI_RESP_SLVERR) || (m_bresp == AXI_RESP_DECERR);

  // Pick free entry
  isl_prio_enc #(
      .N(P_WATS)
  ) u_free (
      .pe_vec   (~wat_valid),
      .pe_any   (wat_free_any),
      .pe_idx   (wat_free_idx),
      .pe_onehot(wat_free_onehot)
  );

  // Compare lines
  generate
    for (e = 0; e < P_WATS; e = e + 1) begin : g_entry
      assign wat_lk_match[e] = wat_valid[e] && (wat_addr[e] == tp_lk_addr_p1);
      assign wat_ar_match[e] = wat_valid[e] && (wat_addr[e] == wb_arq_addr);
      assign wat_wc_match[e] = wat_valid[e] && (wat_addr[e] == wb_wc_addr);
      assign wat_b_onehot[e] = m_bvalid && wat_run && (wat_b_idx == e);

      // Set at AW issue, clear at B
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wat_valid[e] <= 1'b0;
        end else if (wb_wat_alloc && wat_free_onehot[e]) begin
          wat_valid[e] <= 1'b1;
        end else if (wat_b_onehot[e]) begin
          wat_valid[e] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (wb_wat_alloc && wat_free_onehot[e]) wat_addr[e] <= wb_wat_alloc_addr;
      end
    end
  endgenerate

  // Read the answered entry through its select, so a stray ID reads zero
  always @* begin
    wat_b_addr = {LINE_W{1'b0}};
    for (i = 0; i < P_WATS; i = i + 1) begin
      if (wat_b_onehot[i]) wat_b_addr = wat_b_addr | wat_addr[i];
    end
  end

  assign wat_ar_hit = |wat_ar_match;
  assign wat_wc_hit = |wat_wc_match;

  // Answer lookups at P2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wat_lk_hit_p2 <= 1'b0;
    end else begin
      wat_lk_hit_p2 <= |wat_lk_match;
    end
  end

  // Release the line the cycle after its B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wat_rel_valid <= 1'b0;
      wat_err_valid <= 1'b0;
      wat_err_kind  <= 3'd0;
    end else begin
      wat_rel_valid <= m_bvalid && wat_run;
      wat_err_valid <= m_bvalid && wat_run && wat_b_error;
      wat_err_kind  <= ERR_MEM_WRITE[2:0];
    end
  end

  // Info holds BRESP in bits 9:8 and BID in bits 7:0
  always @(posedge clk) begin
    wat_rel_addr <= wat_b_addr;
    wat_err_addr <= wat_b_addr;
    wat_err_info <= {6'd0, m_bresp, {(8 - MEM_ID_W) {1'b0}}, m_bid};
  end

endmodule
