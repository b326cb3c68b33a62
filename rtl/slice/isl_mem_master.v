// Memory master

module isl_mem_master (
    clk,
    rst_n,
    ms_ar_valid,
    wb_ar_ready,
    ms_ar_idx,
    ms_ar_addr,
    ms_ar_beat,
    ms_ar_part,
    ms_ar_none,
    ms_ar_debit,
    ms_ar_pf,
    wb_arq_addr,
    wb_ar_fwd,
    wb_ar_fwd_idx,
    wb_ar_busy,
    wat_ar_hit,
    wb_fwd_valid,
    wb_fwd_idx,
    wb_fwd_data,
    wb_fwd_poison,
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
    wb_fb_valid,
    ms_fb_ready,
    wb_fb_id,
    wb_fb_data,
    wb_fb_resp,
    wb_fb_last,
    wb_fb_poison,
    wb_rin_valid,
    wb_rin_id,
    wb_wc_valid,
    wb_wc_idx,
    wb_wc_addr,
    wb_wc_part,
    wb_wc_none,
    wb_wc_debit,
    wat_wc_hit,
    wat_free_any,
    wat_free_idx,
    wb_wc_take,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    wb_wq_idx,
    wb_w_data,
    wb_w_poison,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_wuser,
    wb_w_done,
    wb_w_done_idx,
    mm_ar_charge,
    mm_ar_part,
    mm_ar_none,
    mm_ar_debit,
    mm_pf_read,
    mm_aw_charge,
    mm_aw_part,
    mm_aw_none,
    mm_aw_debit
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

  localparam ARQ_SLOTS = 4;
  localparam ARQ_SLOT_W = 2;
  localparam WQ_DEPTH = 4;
  localparam WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam AHEAD_W = 3;
  localparam WBUF_SLOTS = 2;
  localparam WBUF_COUNT_W = 2;
  localparam [WBUF_COUNT_W-1:0] WBUF_FULL = 2'd2;
  localparam BEAT_OFS_W = 5;
  localparam [MEM_LEN_W-1:0] BURST_LEN = 8'd1;
  localparam [2:0] BURST_SIZE = 3'd5;
  localparam [AHEAD_W-1:0] AHEAD_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire ms_ar_valid;
  output wire wb_ar_ready;
  input wire [MSHR_W-1:0] ms_ar_idx;
  input wire [LINE_W-1:0] ms_ar_addr;
  input wire ms_ar_beat;
  input wire [PART_W-1:0] ms_ar_part;
  input wire ms_ar_none;
  input wire ms_ar_debit;
  input wire ms_ar_pf;
  output wire [LINE_W-1:0] wb_arq_addr;
  input wire wb_ar_fwd;
  input wire [WB_W-1:0] wb_ar_fwd_idx;
  input wire wb_ar_busy;
  input wire wat_ar_hit;
  output reg wb_fwd_valid;
  output reg [WB_W-1:0] wb_fwd_idx;
  input wire [LINE_BITS-1:0] wb_fwd_data;
  input wire [1:0] wb_fwd_poison;
  output reg m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [P_PA-1:0] m_araddr;
  output wire [MEM_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output reg m_rready;
  // Read IDs above the MSHR range are never issued.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MEM_ID_W-1:0] m_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MEM_DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;
  input wire m_ruser;
  output reg wb_fb_valid;
  input wire ms_fb_ready;
  output reg [MSHR_W-1:0] wb_fb_id;
  output reg [BEAT_BITS-1:0] wb_fb_data;
  output reg [1:0] wb_fb_resp;
  output reg wb_fb_last;
  output reg wb_fb_poison;
  output wire wb_rin_valid;
  output wire [MSHR_W-1:0] wb_rin_id;
  input wire wb_wc_valid;
  input wire [WB_W-1:0] wb_wc_idx;
  input wire [LINE_W-1:0] wb_wc_addr;
  input wire [PART_W-1:0] wb_wc_part;
  input wire wb_wc_none;
  input wire wb_wc_debit;
  input wire wat_wc_hit;
  input wire wat_free_any;
  input wire [WAT_W-1:0] wat_free_idx;
  output wire wb_wc_take;
  output reg m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [P_PA-1:0] m_awaddr;
  output wire [MEM_LEN_W-1:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire [WB_W-1:0] wb_wq_idx;
  input wire [LINE_BITS-1:0] wb_w_data;
  input wire [1:0] wb_w_poison;
  output reg m_wvalid;
  input wire m_wready;
  output wire [MEM_DATA_W-1:0] m_wdata;
  output wire [MEM_DATA_W/8-1:0] m_wstrb;
  output wire m_wlast;
  output wire m_wuser;
  output wire wb_w_done;
  output wire [WB_W-1:0] wb_w_done_idx;
  output wire mm_ar_charge;
  output wire [PART_W-1:0] mm_ar_part;
  output wire mm_ar_none;
  output wire mm_ar_debit;
  output reg mm_pf_read;
  output wire mm_aw_charge;
  output wire [PART_W-1:0] mm_aw_part;
  output wire mm_aw_none;
  output wire mm_aw_debit;

  integer i;

  // Run flag, low in reset
  reg wb_run;

  // Read request slots, examined one per cycle in turn
  reg [ARQ_SLOTS-1:0] arq_valid;
  reg [MSHR_W-1:0] arq_idx_mem[0:ARQ_SLOTS-1];
  reg [LINE_W-1:0] arq_addr_mem[0:ARQ_SLOTS-1];
  reg [ARQ_SLOTS-1:0] arq_beat_mem;
  reg [PART_W-1:0] arq_part_mem[0:ARQ_SLOTS-1];
  reg [ARQ_SLOTS-1:0] arq_none_mem;
  reg [ARQ_SLOTS-1:0] arq_debit_mem;
  reg [ARQ_SLOTS-1:0] arq_pf_mem;
  wire arq_push;
  wire arq_free_any;
  wire [ARQ_SLOT_W-1:0] arq_free_slot;
  wire [ARQ_SLOTS-1:0] arq_free_onehot;
  wire [ARQ_SLOTS-1:0] arq_look;
  reg [ARQ_SLOT_W-1:0] arq_slot;
  wire arq_any;
  wire [MSHR_W-1:0] arq_idx;
  wire arq_beat;
  wire arq_fwd_start;
  wire arq_issue;
  wire arq_direct;
  wire ar_load;
  wire arq_pop;

  // AR register
  reg [MSHR_W-1:0] ar_idx;
  reg [LINE_W-1:0] ar_addr;
  reg ar_beat;
  reg [PART_W-1:0] ar_part;
  reg ar_none;
  reg ar_debit;
  reg ar_pf;
  reg [MEM_ID_W-1:0] ar_id_wide;

  // Forward engine
  reg [MSHR_W-1:0] fwd_id;
  reg fwd_beat;
  reg fwd_second;
  wire fwd_load;

  // R input register and skid
  wire r_room;
  wire r_take;
  wire r_port;
  wire r_skid_load;
  wire r_head_load;
  wire fwd_busy_next;
  reg r_skid_valid;
  reg [MSHR_W-1:0] r_skid_id;
  reg [BEAT_BITS-1:0] r_skid_data;
  reg [1:0] r_skid_resp;
  reg r_skid_last;
  reg r_skid_user;

  // AW register and W queue
  reg [WAT_W-1:0] aw_id;
  reg [LINE_W-1:0] aw_addr;
  reg [PART_W-1:0] aw_part;
  reg aw_none;
  reg aw_debit;
  reg [MEM_ID_W-1:0] aw_id_wide;
  reg [AHEAD_W-1:0] aw_ahead;
  wire aw_done;
  wire wq_push;
  wire wq_pop;
  wire wq_full;
  wire wq_empty;
  // The W queue level is read through its full and empty flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WQ_COUNT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg wq_second;
  wire w_room;
  wire w_start;
  wire w_load;
  wire w_fire;

  // W output buffer
  reg [WBUF_COUNT_W-1:0] wbuf_count;
  reg wbuf_full;
  reg wbuf_write_ptr;
  reg wbuf_read_ptr;
  reg [MEM_DATA_W-1:0] wbuf_data[0:WBUF_SLOTS-1];
  reg [WBUF_SLOTS-1:0] wbuf_last;
  reg [WBUF_SLOTS-1:0] wbuf_user;
  reg [WB_W-1:0] wbuf_idx[0:WBUF_SLOTS-1];
  wire [WBUF_COUNT_W-1:0] wbuf_count_next;

  // Take nothing until the cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_run <= 1'b0;
    end else begin
      wb_run <= 1'b1;
    end
  end

  // Hold read requests in free slots
  assign wb_ar_ready = wb_run && arq_free_any;
  assign arq_push = ms_ar_valid && wb_ar_ready && !arq_direct;

  isl_prio_enc #(
      .N(ARQ_SLOTS)
  ) u_arq_free (
      .pe_vec   (~arq_valid),
      .pe_any   (arq_free_any),
      .pe_idx   (arq_free_slot),
      .pe_onehot(arq_free_onehot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arq_valid <= {ARQ_SLOTS{1'b0}};
    end else begin
      arq_valid <= (arq_valid & ~(arq_pop ? arq_look : {ARQ_SLOTS{1'b0}})) |
          (arq_push ? arq_free_onehot : {ARQ_SLOTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (arq_push) begin
      arq_idx_mem[arq_free_slot]   <= ms_ar_idx;
      arq_addr_mem[arq_free_slot]  <= ms_ar_addr;
      arq_beat_mem[arq_free_slot]  <= ms_ar_beat;
      arq_part_mem[arq_free_slot]  <= ms_ar_part;
      arq_none_mem[arq_free_slot]  <= ms_ar_none;
      arq_debit_mem[arq_free_slot] <= ms_ar_debit;
      arq_pf_mem[arq_free_slot]    <= ms_ar_pf;
    end
  end

  // Examine one waiting slot per cycle in turn, to keep a read held behind a write from
  // stalling the others
  isl_rr_arb #(
      .N(ARQ_SLOTS)
  ) u_arq_turn (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (arq_valid),
      .arb_gnt    (arq_look),
      .arb_advance(arq_any)
  );

  always @* begin
    arq_slot = {ARQ_SLOT_W{1'b0}};
    for (i = 0; i < ARQ_SLOTS; i = i + 1) begin
      if (arq_look[i]) arq_slot = arq_slot | i[ARQ_SLOT_W-1:0];
    end
  end

  assign arq_any = |arq_valid;
  assign arq_idx = arq_idx_mem[arq_slot];
  assign wb_arq_addr = arq_any ? arq_addr_mem[arq_slot] : ms_ar_addr;
  assign arq_beat = arq_beat_mem[arq_slot];

  // Serve from a settled writeback entry, or issue once no write holds the line
  assign arq_fwd_start = arq_any && wb_ar_fwd && !wb_fwd_valid;
  assign arq_issue = arq_any && !wb_ar_busy && !wat_ar_hit && (!m_arvalid || m_arready);

  // Send a new read straight to AR when no slot waits and no write holds its line
  // The line check is the same as for a queued read, so no AR overtakes a write.
  assign arq_direct = !arq_any && ms_ar_valid && wb_ar_ready && !wb_ar_busy && !wat_ar_hit &&
      (!m_arvalid || m_arready);
  assign ar_load = arq_issue || arq_direct;
  assign arq_pop = arq_fwd_start || arq_issue;

  // Drive AR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_arvalid <= 1'b1;
    end else if (m_arready) begin
      m_arvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_idx   <= arq_any ? arq_idx : ms_ar_idx;
      ar_addr  <= wb_arq_addr;
      ar_beat  <= arq_any ? arq_beat : ms_ar_beat;
      ar_part  <= arq_any ? arq_part_mem[arq_slot] : ms_ar_part;
      ar_none  <= arq_any ? arq_none_mem[arq_slot] : ms_ar_none;
      ar_debit <= arq_any ? arq_debit_mem[arq_slot] : ms_ar_debit;
      ar_pf    <= arq_any ? arq_pf_mem[arq_slot] : ms_ar_pf;
    end
  end

  always @* begin
    ar_id_wide = {MEM_ID_W{1'b0}};
    ar_id_wide[MSHR_W-1:0] = ar_idx;
  end

  assign m_arid = ar_id_wide;
  assign m_araddr = {ar_addr, ar_beat, {BEAT_OFS_W{1'b0}}};
  assign m_arlen = BURST_LEN;
  assign m_arsize = BURST_SIZE;
  assign m_arburst = AXI_BURST_WRAP;

  // Charge each AR handshake
  assign mm_ar_charge = m_arvalid && m_arready;
  assign mm_ar_part = ar_part;
  assign mm_ar_none = ar_none;
  assign mm_ar_debit = ar_debit;

  // Count the AR handshakes of prefetch fills
  // The pulse is registered, so the memory port's ready reaches no counter in its own cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_pf_read <= 1'b0;
    end else begin
      mm_pf_read <= m_arvalid && m_arready && ar_pf;
    end
  end

  // Step forwarded beats, critical first
  // The port is closed while a forward runs, so a forwarded beat loads the R register only
  // when no skid beat waits and the port was closed in this cycle.
  assign r_room   = !wb_fb_valid || ms_fb_ready;
  assign fwd_load = wb_fwd_valid && r_room && !r_skid_valid && !m_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_fwd_valid <= 1'b0;
      fwd_second   <= 1'b0;
    end else if (arq_fwd_start) begin
      wb_fwd_valid <= 1'b1;
      fwd_second   <= 1'b0;
    end else if (fwd_load) begin
      wb_fwd_valid <= !fwd_second;
      fwd_second   <= !fwd_second;
    end
  end

  always @(posedge clk) begin
    if (arq_fwd_start) begin
      wb_fwd_idx <= wb_ar_fwd_idx;
      fwd_id <= arq_idx;
      fwd_beat <= arq_beat;
    end else if (fwd_load) begin
      fwd_beat <= !fwd_beat;
    end
  end

  // Take R beats from a registered ready
  // m_rready promises room for one beat, so a beat that meets a held R register waits in the
  // skid, and the port closes until the skid is empty. m_rvalid only reaches valid flops:
  // every data register loads on enables that do not depend on it.
  assign r_take = m_rvalid && m_rready;
  assign r_port = m_rready && !r_skid_valid;
  assign r_head_load = r_room && (r_skid_valid || r_port);
  assign r_skid_load = m_rready && !r_room;
  assign fwd_busy_next = arq_fwd_start || (wb_fwd_valid && !(fwd_load && fwd_second));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_skid_valid <= 1'b0;
      m_rready <= 1'b0;
    end else begin
      r_skid_valid <= r_skid_valid ? !r_room : (r_take && !r_room);
      m_rready <= !(r_skid_valid ? !r_room : (r_take && !r_room)) && !fwd_busy_next;
    end
  end

  always @(posedge clk) begin
    if (r_skid_load) begin
      r_skid_id   <= m_rid[MSHR_W-1:0];
      r_skid_data <= m_rdata;
      r_skid_resp <= m_rresp;
      r_skid_last <= m_rlast;
      r_skid_user <= m_ruser;
    end
  end

  // Load the R register from the skid, the port or the forward engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_fb_valid <= 1'b0;
    end else if (r_room) begin
      wb_fb_valid <= r_skid_valid || r_take || fwd_load;
    end
  end

  always @(posedge clk) begin
    if (r_head_load) begin
      wb_fb_id <= r_skid_valid ? r_skid_id : m_rid[MSHR_W-1:0];
      wb_fb_data <= r_skid_valid ? r_skid_data : m_rdata;
      wb_fb_resp <= r_skid_valid ? r_skid_resp : m_rresp;
      wb_fb_last <= r_skid_valid ? r_skid_last : m_rlast;
      wb_fb_poison <= r_skid_valid ? r_skid_user : m_ruser;
    end else if (fwd_load) begin
      wb_fb_id <= fwd_id;
      wb_fb_data <= fwd_beat ? wb_fwd_data[BEAT_BITS+:BEAT_BITS] : wb_fwd_data[0+:BEAT_BITS];
      wb_fb_resp <= AXI_RESP_OKAY;
      wb_fb_last <= fwd_second;
      wb_fb_poison <= fwd_beat ? wb_fwd_poison[1] : wb_fwd_poison[0];
    end
  end

  // Tell the MSHR unit which beat enters R
  // Flops alone choose where the ID comes from, so the MSHR copy can follow it without
  // m_rvalid.
  assign wb_rin_valid = r_room && (r_skid_valid || r_take || fwd_load);
  assign wb_rin_id = r_skid_valid ? r_skid_id : (m_rready ? m_rid[MSHR_W-1:0] : fwd_id);

  // Take a write candidate once the table has room and holds no write to its line
  assign wb_wc_take = wb_wc_valid && !wat_wc_hit && wat_free_any && !wq_full &&
      (!m_awvalid || m_awready);
  assign wq_push = wb_wc_take;

  // Drive AW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
    end else if (wb_wc_take) begin
      m_awvalid <= 1'b1;
    end else if (m_awready) begin
      m_awvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_wc_take) begin
      aw_id    <= wat_free_idx;
      aw_addr  <= wb_wc_addr;
      aw_part  <= wb_wc_part;
      aw_none  <= wb_wc_none;
      aw_debit <= wb_wc_debit;
    end
  end

  always @* begin
    aw_id_wide = {MEM_ID_W{1'b0}};
    aw_id_wide[WAT_W-1:0] = aw_id;
  end

  assign m_awid = aw_id_wide;
  assign m_awaddr = {aw_addr, {LINE_OFS_W{1'b0}}};
  assign m_awlen = BURST_LEN;
  assign m_awsize = BURST_SIZE;
  assign m_awburst = AXI_BURST_INCR;

  // Charge each AW handshake
  assign mm_aw_charge = m_awvalid && m_awready;
  assign mm_aw_part = aw_part;
  assign mm_aw_none = aw_none;
  assign mm_aw_debit = aw_debit;

  // Queue entries for W
  isl_fifo #(
      .WIDTH(WB_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (wq_push),
      .fifo_push_data(wb_wc_idx),
      .fifo_pop      (wq_pop),
      .fifo_pop_data (wb_wq_idx),
      .fifo_full     (wq_full),
      .fifo_empty    (wq_empty),
      .fifo_count    (wq_count)
  );

  // Count AWs taken ahead of their data, to keep W behind its AW
  assign aw_done = m_awvalid && m_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= {AHEAD_W{1'b0}};
    end else if (aw_done && !w_start) begin
      aw_ahead <= aw_ahead + AHEAD_ONE;
    end else if (w_start && !aw_done) begin
      aw_ahead <= aw_ahead - AHEAD_ONE;
    end
  end

  // Load W beats from the head entry into the buffer
  // The buffer takes a beat whenever it was not full at the clock, so no load enable here
  // depends on m_wready. Two slots keep one beat per cycle while m_wready stays high.
  assign w_room  = !wbuf_full;
  assign w_start = w_room && !wq_empty && !wq_second && (aw_ahead != {AHEAD_W{1'b0}});
  assign w_load  = w_start || (w_room && wq_second);
  assign wq_pop  = w_room && wq_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_second <= 1'b0;
    end else if (w_start) begin
      wq_second <= 1'b1;
    end else if (wq_pop) begin
      wq_second <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      wbuf_data[wbuf_write_ptr] <= wq_second ? wb_w_data[BEAT_BITS+:BEAT_BITS] :
          wb_w_data[0+:BEAT_BITS];
      wbuf_user[wbuf_write_ptr] <= wq_second ? wb_w_poison[1] : wb_w_poison[0];
      wbuf_last[wbuf_write_ptr] <= wq_second;
      wbuf_idx[wbuf_write_ptr] <= wb_wq_idx;
    end
  end

  // Step the buffer pointers and level
  // m_wready reaches only these flops and m_wvalid.
  assign w_fire = m_wvalid && m_wready;
  assign wbuf_count_next = wbuf_count + {{(WBUF_COUNT_W - 1) {1'b0}}, w_load} -
      {{(WBUF_COUNT_W - 1) {1'b0}}, w_fire};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_count <= {WBUF_COUNT_W{1'b0}};
      wbuf_full <= 1'b0;
      wbuf_write_ptr <= 1'b0;
      wbuf_read_ptr <= 1'b0;
      m_wvalid <= 1'b0;
    end else begin
      wbuf_count <= wbuf_count_next;
      wbuf_full  <= wbuf_count_next == WBUF_FULL;
      m_wvalid   <= wbuf_count_next != {WBUF_COUNT_W{1'b0}};
      if (w_load) begin
        wbuf_write_ptr <= !wbuf_write_ptr;
      end
      if (w_fire) begin
        wbuf_read_ptr <= !wbuf_read_ptr;
      end
    end
  end

  // Drive W from the oldest slot
  assign m_wdata = wbuf_data[wbuf_read_ptr];
  assign m_wlast = wbuf_last[wbuf_read_ptr];
  assign m_wuser = wbuf_user[wbuf_read_ptr];
  assign m_wstrb = {(MEM_DATA_W / 8) {1'b1}};

  // Free the entry at its last accepted beat
  assign wb_w_done = w_fire && m_wlast;
  assign wb_w_done_idx = wbuf_idx[wbuf_read_ptr];

endmodule
