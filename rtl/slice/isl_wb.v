// Writeback unit

module isl_wb (
    clk,
    rst_n,
    wb_free,
    tp_wb_alloc_valid,
    tp_wb_alloc_idx,
    tp_wb_alloc_kind,
    tp_wb_alloc_addr,
    tp_wb_alloc_way,
    tp_wb_alloc_core,
    tp_wb_alloc_need_data,
    tp_wb_alloc_need_snoop,
    tp_wb_alloc_part,
    tp_wb_alloc_none,
    tp_wb_alloc_debit,
    tp_lk_addr_p1,
    wb_lk_block_p2,
    wb_lk_fwd_p2,
    wb_lk_wmask_p2,
    wb_rel_valid,
    wb_rel_addr,
    wat_rel_valid,
    wat_rel_addr,
    dc_wb_valid,
    dc_wb_idx,
    dc_wb_data,
    dc_wb_poison,
    dc_lk_block_p2,
    dc_lk_wmask_p2,
    dc_rel_valid,
    dc_rel_addr,
    sn_wb_valid,
    sn_wb_idx,
    sn_wb_hasdata,
    sn_wb_data,
    sn_wb_poison,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_home,
    xb_wd_beat,
    xb_wd_last,
    xb_wd_poison,
    xb_wd_data,
    wb_wd_valid,
    fe_wd_ready,
    wb_wd_addr,
    wb_wd_core,
    wb_wd_data,
    wb_wd_poison,
    ms_ar_valid,
    wb_ar_ready,
    ms_ar_idx,
    ms_ar_addr,
    ms_ar_beat,
    ms_ar_part,
    ms_ar_none,
    ms_ar_debit,
    ms_ar_pf,
    wb_fb_valid,
    ms_fb_ready,
    wb_fb_id,
    wb_fb_data,
    wb_fb_resp,
    wb_fb_last,
    wb_fb_poison,
    wb_rin_valid,
    wb_rin_id,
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
    mm_ar_charge,
    mm_ar_part,
    mm_ar_none,
    mm_ar_debit,
    wb_pf_read,
    mm_aw_charge,
    mm_aw_part,
    mm_aw_none,
    mm_aw_debit,
    wb_err_valid,
    wb_err_kind,
    wb_err_addr,
    wb_err_info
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

  // Entry states
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_VWAIT = 4'd1;
  localparam [ST_W-1:0] ST_READY = 4'd2;
  localparam [ST_W-1:0] ST_PICK = 4'd3;
  localparam [ST_W-1:0] ST_WRITE = 4'd4;
  localparam [ST_W-1:0] ST_DRAIN = 4'd5;
  localparam [ST_W-1:0] ST_GWAIT = 4'd6;
  localparam [ST_W-1:0] ST_GFULL = 4'd7;
  localparam [ST_W-1:0] ST_GSENT = 4'd8;

  input wire clk;
  input wire rst_n;
  output wire [P_WBS-1:0] wb_free;
  input wire tp_wb_alloc_valid;
  input wire [WB_W-1:0] tp_wb_alloc_idx;
  input wire [WBK_W-1:0] tp_wb_alloc_kind;
  input wire [LINE_W-1:0] tp_wb_alloc_addr;
  input wire [WAY_W-1:0] tp_wb_alloc_way;
  input wire [CORE_W-1:0] tp_wb_alloc_core;
  input wire tp_wb_alloc_need_data;
  input wire tp_wb_alloc_need_snoop;
  input wire [PART_W-1:0] tp_wb_alloc_part;
  input wire tp_wb_alloc_none;
  input wire tp_wb_alloc_debit;
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  output wire wb_lk_block_p2;
  output wire wb_lk_fwd_p2;
  output wire [P_WAYS-1:0] wb_lk_wmask_p2;
  output reg wb_rel_valid;
  output reg [LINE_W-1:0] wb_rel_addr;
  output wire wat_rel_valid;
  output wire [LINE_W-1:0] wat_rel_addr;
  input wire dc_wb_valid;
  input wire [WB_W-1:0] dc_wb_idx;
  input wire [LINE_BITS-1:0] dc_wb_data;
  input wire [1:0] dc_wb_poison;
  input wire dc_lk_block_p2;
  input wire [P_WAYS-1:0] dc_lk_wmask_p2;
  input wire dc_rel_valid;
  input wire [LINE_W-1:0] dc_rel_addr;
  input wire sn_wb_valid;
  input wire [WB_W-1:0] sn_wb_idx;
  input wire sn_wb_hasdata;
  input wire [LINE_BITS-1:0] sn_wb_data;
  input wire [1:0] sn_wb_poison;
  input wire xb_wd_valid;
  // The entry already holds the writer, and entry numbers never reach the top index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CORE_W-1:0] xb_wd_core;
  input wire [HOME_LOCAL_W-1:0] xb_wd_home;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire xb_wd_beat;
  input wire xb_wd_last;
  input wire xb_wd_poison;
  input wire [BEAT_BITS-1:0] xb_wd_data;
  output wire wb_wd_valid;
  input wire fe_wd_ready;
  output wire [LINE_W-1:0] wb_wd_addr;
  output wire [CORE_W-1:0] wb_wd_core;
  output wire [LINE_BITS-1:0] wb_wd_data;
  output wire [1:0] wb_wd_poison;
  input wire ms_ar_valid;
  output wire wb_ar_ready;
  input wire [MSHR_W-1:0] ms_ar_idx;
  input wire [LINE_W-1:0] ms_ar_addr;
  input wire ms_ar_beat;
  input wire [PART_W-1:0] ms_ar_part;
  input wire ms_ar_none;
  input wire ms_ar_debit;
  input wire ms_ar_pf;
  output wire wb_fb_valid;
  input wire ms_fb_ready;
  output wire [MSHR_W-1:0] wb_fb_id;
  output wire [BEAT_BITS-1:0] wb_fb_data;
  output wire [1:0] wb_fb_resp;
  output wire wb_fb_last;
  output wire wb_fb_poison;
  output wire wb_rin_valid;
  output wire [MSHR_W-1:0] wb_rin_id;
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [P_PA-1:0] m_araddr;
  output wire [MEM_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [MEM_DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;
  input wire m_ruser;
  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [P_PA-1:0] m_awaddr;
  output wire [MEM_LEN_W-1:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire m_wvalid;
  input wire m_wready;
  output wire [MEM_DATA_W-1:0] m_wdata;
  output wire [MEM_DATA_W/8-1:0] m_wstrb;
  output wire m_wlast;
  output wire m_wuser;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  output wire mm_ar_charge;
  output wire [PART_W-1:0] mm_ar_part;
  output wire mm_ar_none;
  output wire mm_ar_debit;
  output wire wb_pf_read;
  output wire mm_aw_charge;
  output wire [PART_W-1:0] mm_aw_part;
  output wire mm_aw_none;
  output wire mm_aw_debit;
  output wire wb_err_valid;
  output wire [2:0] wb_err_kind;
  output wire [LINE_W-1:0] wb_err_addr;
  output wire [15:0] wb_err_info;

  // Entry table
  reg [ST_W-1:0] ent_state[0:P_WBS-1];
  reg [LINE_W-1:0] ent_addr[0:P_WBS-1];
  reg [WAY_W-1:0] ent_way[0:P_WBS-1];
  reg [CORE_W-1:0] ent_core[0:P_WBS-1];
  reg [PART_W-1:0] ent_part[0:P_WBS-1];
  reg [P_WBS-1:0] ent_none;
  reg [P_WBS-1:0] ent_debit;
  reg [P_WBS-1:0] ent_wait[0:P_WBS-1];
  reg [LINE_BITS-1:0] ent_data[0:P_WBS-1];
  reg [1:0] ent_poison[0:P_WBS-1];
  reg [P_WBS-1:0] ent_need_data;
  reg [P_WBS-1:0] ent_need_snoop;
  reg [P_WBS-1:0] ent_has_data;
  reg [P_WBS-1:0] ent_snoop_in;
  reg [P_WBS-1:0] ent_superseded;
  reg [P_WBS-1:0] ent_rel_pend;

  // State classes
  reg [P_WBS-1:0] ent_busy;
  reg [P_WBS-1:0] ent_unsettled;
  reg [P_WBS-1:0] ent_blocks;
  reg [P_WBS-1:0] ent_holds_data;
  reg [P_WBS-1:0] ent_writego;
  reg [P_WBS-1:0] ent_writing;
  reg [P_WBS-1:0] ent_settled;
  reg [P_WBS-1:0] ent_ready;
  reg [P_WBS-1:0] ent_full;
  reg [P_WBS-1:0] ent_free_now;

  // Events per entry
  reg [P_WBS-1:0] ev_alloc;
  reg [P_WBS-1:0] ev_array;
  reg [P_WBS-1:0] ev_snoop;
  reg [P_WBS-1:0] ev_wdat;
  reg [P_WBS-1:0] ev_take;
  reg [P_WBS-1:0] ev_retry;
  reg [P_WBS-1:0] ev_w_done;
  reg [P_WBS-1:0] ev_sent;
  reg [P_WBS-1:0] ev_fwd;
  reg [P_WBS-1:0] ev_rel;

  // Matches
  reg [P_WBS-1:0] alloc_match;
  reg [P_WBS-1:0] lk_match;
  reg [P_WBS-1:0] lk_set_match;
  reg [P_WBS-1:0] ar_match;
  reg [P_WAYS-1:0] lk_wmask;
  wire [P_WBS-1:0] ar_fwd_onehot;

  // Forward read
  reg [P_WBS-1:0] fwd_sel;
  reg [LINE_BITS-1:0] fwd_data;
  reg [1:0] fwd_poison;

  // Lookup registers
  reg lk_block_q;
  reg lk_fwd_q;
  reg [P_WAYS-1:0] lk_wmask_q;
  wire wat_lk_hit_p2;

  // WDAT decode
  wire wd_beat_valid;
  wire [WB_W-1:0] wd_idx;

  // Write candidate
  reg wc_valid;
  reg [WB_W-1:0] wc_idx;
  reg [LINE_W-1:0] wc_addr;
  reg [PART_W-1:0] wc_part;
  reg wc_none;
  reg wc_debit;
  wire [P_WBS-1:0] wc_gnt;
  wire wc_pick;
  reg [WB_W-1:0] wc_gnt_idx;
  wire wb_wc_take;
  wire wat_wc_hit;
  wire wat_free_any;
  wire [WAT_W-1:0] wat_free_idx;

  // WriteBack data op
  reg wdo_valid;
  reg [WB_W-1:0] wdo_idx;
  wire wdo_pick_any;
  wire [WB_W-1:0] wdo_pick_idx;
  wire [P_WBS-1:0] wdo_pick_onehot;
  wire wdo_load;
  wire wdo_accept;

  // Release picker
  wire rel_any;
  wire [WB_W-1:0] rel_idx;
  wire [P_WBS-1:0] rel_onehot;

  // Memory master links
  wire [LINE_W-1:0] wb_arq_addr;
  wire wb_ar_fwd;
  wire [WB_W-1:0] wb_ar_fwd_idx;
  wire [P_WBS-1:0] ar_fwd_vec;
  wire wb_ar_busy;
  wire wat_ar_hit;
  wire wb_fwd_valid;
  wire [WB_W-1:0] wb_fwd_idx;
  wire [WB_W-1:0] wb_wq_idx;
  wire wb_w_done;
  wire [WB_W-1:0] wb_w_done_idx;

  integer i;

  // Decode WDAT beats meant for this unit
  assign wd_beat_valid = xb_wd_valid && (xb_wd_home[HOME_LOCAL_W-1-:HOME_KIND_W] == HOME_WBUF);
  assign wd_idx = xb_wd_home[WB_W-1:0];

  // Classify entries and decode events
  always @* begin
    for (i = 0; i < P_WBS; i = i + 1) begin
      ent_busy[i] = (ent_state[i] != ST_IDLE);
      ent_unsettled[i] = (ent_state[i] == ST_VWAIT);
      ent_blocks[i] = (ent_state[i] == ST_VWAIT) || (ent_state[i] == ST_GWAIT) ||
          (ent_state[i] == ST_GFULL) || (ent_state[i] == ST_GSENT);
      ent_holds_data[i] = (ent_state[i] == ST_READY) || (ent_state[i] == ST_PICK) ||
          (ent_state[i] == ST_WRITE);
      ent_writego[i] = (ent_state[i] == ST_GWAIT) || (ent_state[i] == ST_GFULL) ||
          (ent_state[i] == ST_GSENT);
      ent_writing[i] = ent_unsettled[i] || ent_holds_data[i];
      ent_settled[i] = (ent_state[i] == ST_VWAIT) && !ent_need_data[i] && !ent_need_snoop[i];
      ent_ready[i] = (ent_state[i] == ST_READY) && (ent_wait[i] == {P_WBS{1'b0}});
      ent_full[i] = (ent_state[i] == ST_GFULL);

      ev_alloc[i] = tp_wb_alloc_valid && (tp_wb_alloc_idx == i[WB_W-1:0]);
      ev_array[i] = dc_wb_valid && (dc_wb_idx == i[WB_W-1:0]);
      ev_snoop[i] = sn_wb_valid && (sn_wb_idx == i[WB_W-1:0]);
      ev_wdat[i] = wd_beat_valid && (wd_idx == i[WB_W-1:0]);
      ev_take[i] = wb_wc_take && (wc_idx == i[WB_W-1:0]);
      ev_retry[i] = wc_valid && wat_wc_hit && (wc_idx == i[WB_W-1:0]);
      ev_w_done[i] = wb_w_done && (wb_w_done_idx == i[WB_W-1:0]);
      ev_sent[i] = wdo_accept && (wdo_idx == i[WB_W-1:0]);
      ev_fwd[i] = wb_fwd_valid && (wb_fwd_idx == i[WB_W-1:0]);
      ev_rel[i] = rel_onehot[i] && !dc_rel_valid;
      ent_free_now[i] = (ent_state[i] == ST_DRAIN) && !ent_rel_pend[i] && !ev_fwd[i];

      alloc_match[i] = ent_busy[i] && !ent_writego[i] && (ent_addr[i] == tp_wb_alloc_addr);
      lk_match[i] = ent_busy[i] && (ent_addr[i] == tp_lk_addr_p1);
      lk_set_match[i] = ent_writego[i] && (ent_addr[i][SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0]);
      ar_match[i] = ent_busy[i] && (ent_addr[i] == wb_arq_addr);
    end
  end

  // Update entry control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < P_WBS; i = i + 1) begin
        ent_state[i] <= ST_IDLE;
      end
      ent_need_data  <= {P_WBS{1'b0}};
      ent_need_snoop <= {P_WBS{1'b0}};
      ent_has_data   <= {P_WBS{1'b0}};
      ent_snoop_in   <= {P_WBS{1'b0}};
      ent_superseded <= {P_WBS{1'b0}};
      ent_rel_pend   <= {P_WBS{1'b0}};
    end else begin
      for (i = 0; i < P_WBS; i = i + 1) begin
        if (ev_alloc[i]) begin
          ent_state[i] <= (tp_wb_alloc_kind == WBK_WRITEGO) ? ST_GWAIT : ST_VWAIT;
          ent_need_data[i] <= tp_wb_alloc_need_data && (tp_wb_alloc_kind == WBK_VICTIM);
          ent_need_snoop[i] <= tp_wb_alloc_need_snoop && (tp_wb_alloc_kind == WBK_VICTIM);
          ent_has_data[i] <= 1'b0;
          ent_snoop_in[i] <= 1'b0;
          ent_superseded[i] <= 1'b0;
          ent_rel_pend[i] <= 1'b0;
        end else begin
          // Collect victim data, snoop data replacing array data
          if (ev_array[i]) begin
            ent_need_data[i] <= 1'b0;
            ent_has_data[i]  <= 1'b1;
          end
          if (ev_snoop[i]) begin
            ent_need_snoop[i] <= 1'b0;
            if (sn_wb_hasdata) begin
              ent_has_data[i] <= 1'b1;
              ent_snoop_in[i] <= 1'b1;
            end
          end

          // Mark older entries once a newer one holds the line
          if (tp_wb_alloc_valid && (tp_wb_alloc_kind == WBK_VICTIM) && alloc_match[i]) begin
            ent_superseded[i] <= 1'b1;
          end

          // Settle, write and free
          case (ent_state[i])
            ST_VWAIT: begin
              if (ent_settled[i]) begin
                ent_state[i] <= ent_has_data[i] ? ST_READY : ST_DRAIN;
                ent_rel_pend[i] <= 1'b1;
              end
            end
            ST_READY: begin
              if (wc_pick && wc_gnt[i]) ent_state[i] <= ST_PICK;
            end
            ST_PICK: begin
              if (ev_take[i]) ent_state[i] <= ST_WRITE;
              else if (ev_retry[i]) ent_state[i] <= ST_READY;
            end
            ST_WRITE: begin
              if (ev_w_done[i]) ent_state[i] <= ST_DRAIN;
            end
            ST_DRAIN: begin
              if (ent_free_now[i]) ent_state[i] <= ST_IDLE;
            end
            ST_GWAIT: begin
              if (ev_wdat[i] && xb_wd_last) ent_state[i] <= ST_GFULL;
            end
            ST_GFULL: begin
              if (wdo_load && wdo_pick_onehot[i]) ent_state[i] <= ST_GSENT;
            end
            ST_GSENT: begin
              if (ev_sent[i]) begin
                ent_state[i] <= ST_DRAIN;
                ent_rel_pend[i] <= 1'b1;
              end
            end
            default: ;
          endcase
          if (ev_rel[i]) ent_rel_pend[i] <= 1'b0;
        end
      end
    end
  end

  // Order a victim behind every older entry that still has to write its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < P_WBS; i = i + 1) begin
        ent_wait[i] <= {P_WBS{1'b0}};
      end
    end else begin
      for (i = 0; i < P_WBS; i = i + 1) begin
        if (ev_alloc[i]) begin
          ent_wait[i] <= (tp_wb_alloc_kind == WBK_VICTIM) ? (alloc_match & ent_writing) :
              {P_WBS{1'b0}};
        end else begin
          ent_wait[i] <= ent_wait[i] & ent_writing;
        end
      end
    end
  end

  // Store line data
  always @(posedge clk) begin
    for (i = 0; i < P_WBS; i = i + 1) begin
      if (ev_snoop[i] && sn_wb_hasdata) begin
        ent_data[i]   <= sn_wb_data;
        ent_poison[i] <= sn_wb_poison;
      end else if (ev_array[i] && !ent_snoop_in[i]) begin
        ent_data[i]   <= dc_wb_data;
        ent_poison[i] <= dc_wb_poison;
      end else if (ev_wdat[i]) begin
        ent_data[i][xb_wd_beat*BEAT_BITS+:BEAT_BITS] <= xb_wd_data;
        ent_poison[i][xb_wd_beat] <= xb_wd_poison;
      end
      if (ev_alloc[i]) begin
        ent_addr[i]  <= tp_wb_alloc_addr;
        ent_way[i]   <= tp_wb_alloc_way;
        ent_core[i]  <= tp_wb_alloc_core;
        ent_part[i]  <= tp_wb_alloc_part;
        ent_none[i]  <= tp_wb_alloc_none;
        ent_debit[i] <= tp_wb_alloc_debit;
      end
    end
  end

  assign wb_free = ~ent_busy;

  // Look up the line and its set
  always @* begin
    lk_wmask = {P_WAYS{1'b0}};
    for (i = 0; i < P_WBS; i = i + 1) begin
      if (lk_set_match[i]) lk_wmask[ent_way[i]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_block_q <= 1'b0;
      lk_fwd_q   <= 1'b0;
      lk_wmask_q <= {P_WAYS{1'b0}};
    end else begin
      lk_block_q <= |(lk_match & ent_blocks);
      lk_fwd_q   <= |(lk_match & ent_holds_data);
      lk_wmask_q <= lk_wmask;
    end
  end

  assign wb_lk_block_p2 = lk_block_q || dc_lk_block_p2;
  assign wb_lk_fwd_p2   = lk_fwd_q || wat_lk_hit_p2;
  assign wb_lk_wmask_p2 = lk_wmask_q | dc_lk_wmask_p2;

  // Pick the next write
  isl_rr_arb #(
      .N(P_WBS)
  ) u_wc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (ent_ready),
      .arb_gnt    (wc_gnt),
      .arb_advance(wc_pick)
  );

  assign wc_pick = !wc_valid && (|ent_ready);

  always @* begin
    wc_gnt_idx = {WB_W{1'b0}};
    for (i = 0; i < P_WBS; i = i + 1) begin
      if (wc_gnt[i]) wc_gnt_idx = wc_gnt_idx | i[WB_W-1:0];
    end
  end

  // Send a candidate back while its line awaits B, to let other lines write first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_valid <= 1'b0;
    end else if (wc_pick) begin
      wc_valid <= 1'b1;
    end else if (wb_wc_take || wat_wc_hit) begin
      wc_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wc_pick) begin
      wc_idx   <= wc_gnt_idx;
      wc_addr  <= ent_addr[wc_gnt_idx];
      wc_part  <= ent_part[wc_gnt_idx];
      wc_none  <= ent_none[wc_gnt_idx];
      wc_debit <= ent_debit[wc_gnt_idx];
    end
  end

  // Offer complete WriteBack data to the front end
  isl_prio_enc #(
      .N(P_WBS)
  ) u_wdo_pick (
      .pe_vec   (ent_full),
      .pe_any   (wdo_pick_any),
      .pe_idx   (wdo_pick_idx),
      .pe_onehot(wdo_pick_onehot)
  );

  assign wdo_accept = wdo_valid && fe_wd_ready;
  assign wdo_load   = wdo_pick_any && (!wdo_valid || fe_wd_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdo_valid <= 1'b0;
    end else if (wdo_load) begin
      wdo_valid <= 1'b1;
    end else if (fe_wd_ready) begin
      wdo_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wdo_load) wdo_idx <= wdo_pick_idx;
  end

  assign wb_wd_valid  = wdo_valid;
  assign wb_wd_addr   = ent_addr[wdo_idx];
  assign wb_wd_core   = ent_core[wdo_idx];
  assign wb_wd_data   = ent_data[wdo_idx];
  assign wb_wd_poison = ent_poison[wdo_idx];

  // Release lines, scrubs first
  isl_prio_enc #(
      .N(P_WBS)
  ) u_rel_pick (
      .pe_vec   (ent_rel_pend),
      .pe_any   (rel_any),
      .pe_idx   (rel_idx),
      .pe_onehot(rel_onehot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rel_valid <= 1'b0;
    end else begin
      wb_rel_valid <= dc_rel_valid || rel_any;
    end
  end

  always @(posedge clk) begin
    wb_rel_addr <= dc_rel_valid ? dc_rel_addr : ent_addr[rel_idx];
  end

  // Answer the memory master about the queued read
  assign ar_fwd_vec = ar_match & ent_holds_data & ~ent_superseded;
  assign wb_ar_busy = |ar_match;

  isl_prio_enc #(
      .N(P_WBS)
  ) u_ar_fwd (
      .pe_vec   (ar_fwd_vec),
      .pe_any   (wb_ar_fwd),
      .pe_idx   (wb_ar_fwd_idx),
      .pe_onehot(ar_fwd_onehot)
  );

  // Keep the forward pick as a one-hot select
  // The memory master latches wb_ar_fwd_idx only while no forward runs and holds it until the
  // forward ends, so this copy names the same entry whenever wb_fwd_valid is set. It replaces
  // a binary read of 16 lines on the path into the R register by an AND-OR.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_sel <= {P_WBS{1'b0}};
    end else if (!wb_fwd_valid) begin
      fwd_sel <= ar_fwd_onehot;
    end
  end

  always @* begin
    fwd_data   = {LINE_BITS{1'b0}};
    fwd_poison = 2'b00;
    for (i = 0; i < P_WBS; i = i + 1) begin
      fwd_data   = fwd_data | (ent_data[i] & {LINE_BITS{fwd_sel[i]}});
      fwd_poison = fwd_poison | (ent_poison[i] & {2{fwd_sel[i]}});
    end
  end

  // Write-address table
  isl_wat #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) u_wat (
      .clk              (clk),
      .rst_n            (rst_n),
      .wb_wat_alloc     (wb_wc_take),
      .wb_wat_alloc_addr(wc_addr),
      .wat_free_any     (wat_free_any),
      .wat_free_idx     (wat_free_idx),
      .m_bvalid         (m_bvalid),
      .m_bready         (m_bready),
      .m_bid            (m_bid),
      .m_bresp          (m_bresp),
      .tp_lk_addr_p1    (tp_lk_addr_p1),
      .wat_lk_hit_p2    (wat_lk_hit_p2),
      .wb_arq_addr      (wb_arq_addr),
      .wat_ar_hit       (wat_ar_hit),
      .wb_wc_addr       (wc_addr),
      .wat_wc_hit       (wat_wc_hit),
      .wat_rel_valid    (wat_rel_valid),
      .wat_rel_addr     (wat_rel_addr),
      .wat_err_valid    (wb_err_valid),
      .wat_err_kind     (wb_err_kind),
      .wat_err_addr     (wb_err_addr),
      .wat_err_info     (wb_err_info)
  );

  // AXI master
  isl_mem_master #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) u_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .ms_ar_valid  (ms_ar_valid),
      .wb_ar_ready  (wb_ar_ready),
      .ms_ar_idx    (ms_ar_idx),
      .ms_ar_addr   (ms_ar_addr),
      .ms_ar_beat   (ms_ar_beat),
      .ms_ar_part   (ms_ar_part),
      .ms_ar_none   (ms_ar_none),
      .ms_ar_debit  (ms_ar_debit),
      .ms_ar_pf     (ms_ar_pf),
      .wb_arq_addr  (wb_arq_addr),
      .wb_ar_fwd    (wb_ar_fwd),
      .wb_ar_fwd_idx(wb_ar_fwd_idx),
      .wb_ar_busy   (wb_ar_busy),
      .wat_ar_hit   (wat_ar_hit),
      .wb_fwd_valid (wb_fwd_valid),
      .wb_fwd_idx   (wb_fwd_idx),
      .wb_fwd_data  (fwd_data),
      .wb_fwd_poison(fwd_poison),
      .m_arvalid    (m_arvalid),
      .m_arready    (m_arready),
      .m_arid       (m_arid),
      .m_araddr     (m_araddr),
      .m_arlen      (m_arlen),
      .m_arsize     (m_arsize),
      .m_arburst    (m_arburst),
      .m_rvalid     (m_rvalid),
      .m_rready     (m_rready),
      .m_rid        (m_rid),
      .m_rdata      (m_rdata),
      .m_rresp      (m_rresp),
      .m_rlast      (m_rlast),
      .m_ruser      (m_ruser),
      .wb_fb_valid  (wb_fb_valid),
      .ms_fb_ready  (ms_fb_ready),
      .wb_fb_id     (wb_fb_id),
      .wb_fb_data   (wb_fb_data),
      .wb_fb_resp   (wb_fb_resp),
      .wb_fb_last   (wb_fb_last),
      .wb_fb_poison (wb_fb_poison),
      .wb_rin_valid (wb_rin_valid),
      .wb_rin_id    (wb_rin_id),
      .wb_wc_valid  (wc_valid),
      .wb_wc_idx    (wc_idx),
      .wb_wc_addr   (wc_addr),
      .wb_wc_part   (wc_part),
      .wb_wc_none   (wc_none),
      .wb_wc_debit  (wc_debit),
      .wat_wc_hit   (wat_wc_hit),
      .wat_free_any (wat_free_any),
      .wat_free_idx (wat_free_idx),
      .wb_wc_take   (wb_wc_take),
      .m_awvalid    (m_awvalid),
      .m_awready    (m_awready),
      .m_awid       (m_awid),
      .m_awaddr     (m_awaddr),
      .m_awlen      (m_awlen),
      .m_awsize     (m_awsize),
      .m_awburst    (m_awburst),
      .wb_wq_idx    (wb_wq_idx),
      .wb_w_data    (ent_data[wb_wq_idx]),
      .wb_w_poison  (ent_poison[wb_wq_idx]),
      .m_wvalid     (m_wvalid),
      .m_wready     (m_wready),
      .m_wdata      (m_wdata),
      .m_wstrb      (m_wstrb),
      .m_wlast      (m_wlast),
      .m_wuser      (m_wuser),
      .wb_w_done    (wb_w_done),
      .wb_w_done_idx(wb_w_done_idx),
      .mm_ar_charge (mm_ar_charge),
      .mm_ar_part   (mm_ar_part),
      .mm_ar_none   (mm_ar_none),
      .mm_ar_debit  (mm_ar_debit),
      .mm_pf_read   (wb_pf_read),
      .mm_aw_charge (mm_aw_charge),
      .mm_aw_part   (mm_aw_part),
      .mm_aw_none   (mm_aw_none),
      .mm_aw_debit  (mm_aw_debit)
  );

endmodule
