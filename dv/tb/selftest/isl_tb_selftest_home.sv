// Behavioural home for the testbench self-test

module isl_tb_selftest_home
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
    localparam int C = P_CORES,
    localparam int S = P_SLICES,
    localparam int LW = P_PA - 6,
    localparam int SW = (P_SLICES > 1) ? $clog2(P_SLICES) : 1,
    localparam int HW = SW + HOME_KIND_W + 6
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [           C-1:0] req_valid,
    input  logic [  C*REQ_OP_W-1:0] req_op,
    input  logic [        C*LW-1:0] req_addr,
    input  logic [           C-1:0] req_beat,
    input  logic [    C*TXID_W-1:0] req_txid,
    input  logic [    C*PART_W-1:0] req_part,
    output logic [           C-1:0] req_credit,
    output logic [           C-1:0] rdat_valid,
    output logic [  C*RSP_OP_W-1:0] rdat_op,
    output logic [    C*TXID_W-1:0] rdat_txid,
    output logic [     C*GNT_W-1:0] rdat_grant,
    output logic [           C-1:0] rdat_beat,
    output logic [           C-1:0] rdat_last,
    output logic [           C-1:0] rdat_poison,
    output logic [        C*HW-1:0] rdat_home,
    output logic [ C*BEAT_BITS-1:0] rdat_data,
    output logic [           C-1:0] snp_valid,
    output logic [  C*SNP_OP_W-1:0] snp_op,
    output logic [        C*LW-1:0] snp_addr,
    output logic [        C*LW-1:0] snp_limit,
    output logic [        C*HW-1:0] snp_home,
    input  logic [           C-1:0] snp_credit,
    input  logic [           C-1:0] srsp_valid,
    input  logic [ C*SRSP_OP_W-1:0] srsp_op,
    input  logic [        C*HW-1:0] srsp_home,
    input  logic [    C*TXID_W-1:0] srsp_txid,
    input  logic [           C-1:0] wdat_valid,
    input  logic [        C*HW-1:0] wdat_home,
    input  logic [           C-1:0] wdat_beat,
    input  logic [           C-1:0] wdat_last,
    input  logic [           C-1:0] wdat_poison,
    input  logic [ C*BEAT_BITS-1:0] wdat_data,
    input  logic                    s_awvalid,
    output logic                    s_awready,
    input  logic [  STASH_ID_W-1:0] s_awid,
    input  logic [        P_PA-1:0] s_awaddr,
    input  logic [             7:0] s_awlen,
    input  logic [             2:0] s_awsize,
    input  logic [             1:0] s_awburst,
    input  logic [STASH_USER_W-1:0] s_awuser,
    input  logic                    s_wvalid,
    output logic                    s_wready,
    input  logic [STASH_DATA_W-1:0] s_wdata,
    input  logic [STASH_STRB_W-1:0] s_wstrb,
    input  logic                    s_wlast,
    output logic                    s_bvalid,
    input  logic                    s_bready,
    output logic [  STASH_ID_W-1:0] s_bid,
    output logic [             1:0] s_bresp,
    output logic [           S-1:0] m_arvalid,
    input  logic [           S-1:0] m_arready,
    output logic [  S*MEM_ID_W-1:0] m_arid,
    output logic [      S*P_PA-1:0] m_araddr,
    output logic [         S*8-1:0] m_arlen,
    output logic [         S*3-1:0] m_arsize,
    output logic [         S*2-1:0] m_arburst,
    input  logic [           S-1:0] m_rvalid,
    output logic [           S-1:0] m_rready,
    input  logic [  S*MEM_ID_W-1:0] m_rid,
    input  logic [S*MEM_DATA_W-1:0] m_rdata,
    input  logic [         S*2-1:0] m_rresp,
    input  logic [           S-1:0] m_rlast,
    input  logic [           S-1:0] m_ruser,
    output logic [           S-1:0] m_awvalid,
    input  logic [           S-1:0] m_awready,
    output logic [  S*MEM_ID_W-1:0] m_awid,
    output logic [      S*P_PA-1:0] m_awaddr,
    output logic [         S*8-1:0] m_awlen,
    output logic [         S*3-1:0] m_awsize,
    output logic [         S*2-1:0] m_awburst,
    output logic [           S-1:0] m_wvalid,
    input  logic [           S-1:0] m_wready,
    output logic [S*MEM_DATA_W-1:0] m_wdata,
    output logic [        S*32-1:0] m_wstrb,
    output logic [           S-1:0] m_wlast,
    output logic [           S-1:0] m_wuser,
    input  logic [           S-1:0] m_bvalid,
    output logic [           S-1:0] m_bready,
    input  logic [  S*MEM_ID_W-1:0] m_bid,
    input  logic [         S*2-1:0] m_bresp,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            11:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq
);

  `include "isl_regs.vh"

  typedef struct {
    int core;
    int op;
    addr_t line;
    int beat;
    int txid;
    bit pull;
    bit late;
  } req_t;

  typedef bit [HW-1:0] home_t;
  typedef bit [HW+7:0] key_t;

  req_t req_q[$];
  isl_stash_txn aw_q[$];
  bit [511:0] w_data_q[$];
  bit [63:0] w_strb_q[$];
  int acks[key_t];
  line_t wdat_buf[key_t];
  int wdat_cnt[key_t];
  int compacks[key_t];
  int credit_owed[C];
  int credit_sent[C];
  int snp_in[C];
  int snp_used[C];
  int seq[C];
  int since_reset;
  bit [C-1:0] pres[addr_t];
  int owner[addr_t];
  line_t data[addr_t];
  bit line_lock[addr_t];
  bit rd_lock[S];
  bit wr_lock[S];
  bit rdat_lock[C];
  bit snp_lock[C];

  // Windows and maintenance, one state for every slice
  bit [31:0] sh_base[2];
  bit [31:0] sh_limit[2];
  bit [1:0] sh_en;
  bit [31:0] win_base[2];
  bit [31:0] win_limit[2];
  bit [1:0] win_en;
  int win_st[2];
  bit win_recalled[2];
  bit [7:0] gen;
  bit [31:0] mnt_set_reg;
  bit [31:0] mnt_base_reg;
  bit [31:0] mnt_limit_reg;
  bit mnt_busy;
  bit mnt_done;
  int range_acks[key_t];
  int epoch;

  // Offer entries of every slice and the three offer counters
  bit offer_used[S][64];
  int accept_txid[key_t];
  int offer_acks[key_t];
  bit [31:0] l2s_count[3];

  // Prefetch settings, shadow and committed, and two streams per core. The home issues a
  // prefetch as a memory read into a line that is neither present nor locked, and never merges
  // a request into it: the request waits for the line and is then served as a hit.
  typedef struct {
    bit valid;
    bit live;
    int region;
    addr_t next_line;
    addr_t fetch;
    int ahead;
    longint unsigned used;
  } stream_t;

  bit [31:0] pf_sh[PF_SETTINGS];
  bit [31:0] pf_set[PF_SETTINGS];
  stream_t streams[C][2];
  longint unsigned stream_stamp;
  int stream_turn;
  bit [31:0] pf_count[4];
  bit pf_open[addr_t];

  function automatic int pf_region_of(addr_t line);
    for (int r = 0; r < 2; r++)
    if (pf_enabled(pf_set, r) && 32'(line >> 6) >= pf_set[2*r] && 32'(line >> 6) <= pf_set[2*r+1])
      return r;
    return -1;
  endfunction

  function automatic addr_t pf_after(int r, addr_t line);
    if (32'((line + 1) >> 6) > pf_set[2*r+1]) return addr_t'(pf_set[2*r]) << 6;
    return line + 1;
  endfunction

  // Train the streams of a core on one of its reads
  function automatic void pf_train(int c, addr_t line);
    int r;
    int k;
    r = pf_region_of(line);
    if (r < 0) return;
    stream_stamp++;
    for (int i = 0; i < 2; i++)
    if (streams[c][i].valid && streams[c][i].next_line == line) begin
      streams[c][i].live = 1;
      if (streams[c][i].ahead > 0) streams[c][i].ahead--;
      else streams[c][i].fetch = pf_after(streams[c][i].region, line);
      streams[c][i].next_line = pf_after(streams[c][i].region, line);
      streams[c][i].used = stream_stamp;
      return;
    end
    k = (!streams[c][0].valid || streams[c][0].used < streams[c][1].used) ? 0 : 1;
    streams[c][k] = '{valid: 1, live: 0, region: r, next_line: pf_after(r, line), fetch: 0, ahead: 0,
                      used: stream_stamp};
  endfunction

  // Fetch one line ahead of a stream, or drop it
  task automatic pf_fetch(addr_t line);
    if (line_lock.exists(line) || data.exists(line) || win_of(line) >= 0 || any_busy()) begin
      pf_count[1]++;
      return;
    end
    line_lock[line] = 1'b1;
    pf_open[line] = 1'b1;
    pf_count[2]++;
    mem_fetch(line);
    if (!pres.exists(line)) begin
      pres[line]  = '0;
      owner[line] = -1;
    end
    pf_open.delete(line);
    line_lock.delete(line);
  endtask

  // Issue at most one prefetch a cycle, taking the streams in turn
  task automatic pf_loop();
    forever begin
      @(posedge clk);
      for (int n = 0; n < 2 * C; n++) begin
        int c;
        int i;
        addr_t x;
        c = (stream_turn + n) / 2 % C;
        i = (stream_turn + n) % 2;
        if (!streams[c][i].valid || !streams[c][i].live) continue;
        if (streams[c][i].ahead >= pf_distance(pf_set)) continue;
        x = streams[c][i].fetch;
        streams[c][i].fetch = pf_after(streams[c][i].region, x);
        streams[c][i].ahead++;
        pf_count[0]++;
        stream_turn = (stream_turn + n + 1) % (2 * C);
        fork
          automatic addr_t job = x;
          pf_fetch(job);
        join_none
        break;
      end
    end
  endtask

  function automatic bit in_win(int w, addr_t line);
    return win_st[w] != WIN_CLOSED && line >= (addr_t'(win_base[w]) << 6)
        && line <= (addr_t'(win_limit[w]) << 6) + 63;
  endfunction

  // Window whose state decides a line, -1 when none
  function automatic int win_of(addr_t line);
    for (int w = 0; w < 2; w++) if (in_win(w, line)) return w;
    return -1;
  endfunction

  function automatic bit any_busy();
    return mnt_busy || win_st[0] == WIN_OPENING || win_st[0] == WIN_CLOSING
        || win_st[1] == WIN_OPENING || win_st[1] == WIN_CLOSING;
  endfunction

  function automatic bit [31:0] reg_read(bit [11:0] a);
    bit [31:0] v;
    v = 0;
    case (a)
      REG_ID: v = TB_ID_VALUE;
      REG_COMMIT: v = {24'h0, gen};
      REG_WIN_STATE: for (int sl = 0; sl < S; sl++) v[sl*4+:4] = {2'(win_st[1]), 2'(win_st[0])};
      REG_SHADOW_WIN0_BASE: v = sh_base[0];
      REG_SHADOW_WIN0_LIMIT: v = sh_limit[0];
      REG_SHADOW_WIN1_BASE: v = sh_base[1];
      REG_SHADOW_WIN1_LIMIT: v = sh_limit[1];
      REG_SHADOW_WIN_EN: v = {30'h0, sh_en};
      REG_WIN_EN: v = {30'h0, win_en};
      REG_MNT_SET: v = mnt_set_reg;
      REG_MNT_BASE: v = mnt_base_reg;
      REG_MNT_LIMIT: v = mnt_limit_reg;
      REG_MNT_STATUS: v = {30'h0, mnt_done, any_busy()};
      REG_L2S_OFFERED: v = l2s_count[0];
      REG_L2S_ACCEPTED: v = l2s_count[1];
      REG_L2S_SKIPPED: v = l2s_count[2];
      default: begin
        if (a >= REG_SHADOW_PF0_BASE && a <= REG_SHADOW_PF_CTRL) v = pf_sh[(a-REG_SHADOW_PF0_BASE)/4];
        if (a >= REG_PF0_BASE && a <= REG_PF_CTRL) v = pf_set[(a-REG_PF0_BASE)/4];
        if (a >= REG_PF_ISSUED && a <= REG_PF_LATE) v = pf_count[(a-REG_PF_ISSUED)/4];
      end
    endcase
    return v;
  endfunction

  // Refuse what the block refuses
  function automatic bit reg_refused(bit [11:0] a, bit [31:0] d);
    if (a == REG_COMMIT && d[0]) begin
      if (any_busy()) return 1;
      for (int w = 0; w < 2; w++)
      if (win_en[w] && sh_en[w] && (sh_base[w] != win_base[w] || sh_limit[w] != win_limit[w]))
        return 1;
      if (pf_illegal(pf_sh)) return 1;
    end
    if (a == REG_MNT_CTRL && d[0]) begin
      if (any_busy() || d[3:1] == 0 || d[3:1] > MNT_INVALIDATE) return 1;
      if (!d[4] && d[9:8] >= S) return 1;
    end
    return 0;
  endfunction

  function automatic home_t home(addr_t line, int kind, int idx);
    return {SW'(slice_of(line)), HOME_KIND_W'(kind), 6'(idx)};
  endfunction

  // Give every open transaction of a core its own home index
  function automatic int next_index(int c);
    seq[c] = (seq[c] + 1) % 64;
    return seq[c];
  endfunction

  // Collect requests, responses and stash beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q.delete();
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      wdat_buf.delete();
      wdat_cnt.delete();
      compacks.delete();
      acks.delete();
      for (int c = 0; c < C; c++) begin
        snp_in[c] = 0;
        credit_sent[c] = 0;
      end
      since_reset = 0;
      foreach (pf_sh[k]) pf_sh[k] = (k == PF_CTRL_INDEX) ? PF_CTRL_RESET : 0;
      pf_set = pf_sh;
      req_credit <= '0;
      s_awready <= 1'b0;
      s_wready <= 1'b0;
      pready <= 1'b0;
      prdata <= '0;
      pslverr <= 1'b0;
      irq <= 1'b0;
    end else begin
      for (int c = 0; c < C; c++) begin
        if (req_valid[c]) begin
          req_t r;
          r.core = c;
          r.op   = int'(req_op[c*REQ_OP_W+:REQ_OP_W]);
          r.line = addr_t'(req_addr[c*LW+:LW]);
          r.beat = int'(req_beat[c]);
          r.txid = int'(req_txid[c*TXID_W+:TXID_W]);
          r.pull = 0;
          r.late = 0;
          req_q.push_back(r);
          if (r.op == REQ_READ_SHARED || r.op == REQ_READ_UNIQUE) pf_train(c, r.line);
        end
        if (srsp_valid[c]) begin
          key_t h;
          h = {8'(c), srsp_home[c*HW+:HW]};
          if (srsp_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT)
            accept_txid[h] = int'(srsp_txid[c*TXID_W+:TXID_W]);
          case (srsp_op[c*SRSP_OP_W+:SRSP_OP_W])
            SRSP_STASH_ACCEPT, SRSP_STASH_DECLINE:
            offer_acks[h] = int'(srsp_op[c*SRSP_OP_W+:SRSP_OP_W]);
            SRSP_COMP_ACK: compacks[h] = compacks.exists(h) ? compacks[h] + 1 : 1;
            SRSP_RANGE_ACK: range_acks[h] = range_acks.exists(h) ? range_acks[h] + 1 : 1;
            default: acks[h] = int'(srsp_op[c*SRSP_OP_W+:SRSP_OP_W]);
          endcase
        end
        if (wdat_valid[c]) begin
          key_t h;
          h = {8'(c), wdat_home[c*HW+:HW]};
          if (!wdat_buf.exists(h)) wdat_buf[h] = '0;
          if (wdat_beat[c]) wdat_buf[h][LINE_BITS-1:BEAT_BITS] = wdat_data[c*BEAT_BITS+:BEAT_BITS];
          else wdat_buf[h][BEAT_BITS-1:0] = wdat_data[c*BEAT_BITS+:BEAT_BITS];
          wdat_cnt[h] = wdat_cnt.exists(h) ? wdat_cnt[h] + 1 : 1;
        end
        if (snp_credit[c]) snp_in[c]++;
        req_credit[c] <= 1'b0;
        if (since_reset >= 3 && credit_sent[c] < credit_owed[c]) begin
          req_credit[c] <= 1'b1;
          credit_sent[c]++;
        end
      end
      if (s_awvalid && s_awready) begin
        isl_stash_txn t;
        t = new();
        t.id = int'(s_awid);
        t.addr = 64'(s_awaddr);
        t.len = int'(s_awlen);
        t.size = int'(s_awsize);
        t.burst = int'(s_awburst);
        t.user = s_awuser;
        aw_q.push_back(t);
      end
      if (s_wvalid && s_wready) begin
        w_data_q.push_back(s_wdata);
        w_strb_q.push_back(s_wstrb);
      end
      // Stay quiet for three cycles as the block does, then take W beats only for known addresses
      if (since_reset < 3) since_reset++;
      s_awready <= (since_reset >= 3);
      begin
        int needed;
        needed = 0;
        foreach (aw_q[i]) needed += aw_q[i].len + 1;
        s_wready <= (since_reset >= 3) && (w_data_q.size() < needed);
      end

      // Answer APB with the identification value only
      // Answer APB from a small register file, with no wait states
      pready  <= psel && !penable;
      prdata  <= reg_read(paddr);
      pslverr <= psel && !penable && pwrite && reg_refused(paddr, pwdata);
      if (psel && penable && pready && pwrite && !pslverr) reg_write(paddr, pwdata);
    end
  end

  // Take the two WDAT beats sent to one home
  task automatic take_wdat(key_t h, addr_t line);
    while (!wdat_cnt.exists(h) || wdat_cnt[h] < 2) @(posedge clk);
    data[line] = wdat_buf[h];
    wdat_cnt.delete(h);
    wdat_buf.delete(h);
  endtask

  // Send one RDAT message
  task automatic rdat(int c, int op, int txid, int gnt, int beat, bit last, home_t h, beat_t d);
    @(posedge clk);
    rdat_valid[c] <= 1'b1;
    rdat_op[c*RSP_OP_W+:RSP_OP_W] <= RSP_OP_W'(op);
    rdat_txid[c*TXID_W+:TXID_W] <= TXID_W'(txid);
    rdat_grant[c*GNT_W+:GNT_W] <= GNT_W'(gnt);
    rdat_beat[c] <= beat[0];
    rdat_last[c] <= last;
    rdat_poison[c] <= 1'b0;
    rdat_home[c*HW+:HW] <= h;
    rdat_data[c*BEAT_BITS+:BEAT_BITS] <= d;
    @(posedge clk);
    rdat_valid[c] <= 1'b0;
  endtask

  // Snoop one core and merge any data it returns
  task automatic snoop(int c, int op, addr_t line);
    int a;
    home_t h;
    while (snp_lock[c]) @(posedge clk);
    snp_lock[c] = 1'b1;
    while (snp_in[c] == snp_used[c]) @(posedge clk);
    snp_used[c]++;
    h = home(line, HOME_SNOOP, next_index(c));
    @(posedge clk);
    snp_valid[c] <= 1'b1;
    snp_op[c*SNP_OP_W+:SNP_OP_W] <= SNP_OP_W'(op);
    snp_addr[c*LW+:LW] <= LW'(line);
    snp_limit[c*LW+:LW] <= '0;
    snp_home[c*HW+:HW] <= h;
    @(posedge clk);
    snp_valid[c] <= 1'b0;
    snp_lock[c] = 1'b0;

    while (!acks.exists({8'(c), h})) @(posedge clk);
    a = acks[{8'(c), h}];
    acks.delete({8'(c), h});
    if (a == SRSP_ACK_DATA) begin
      take_wdat({8'(c), h}, line);
      mem_write(line);
    end
  endtask

  // Read a line from memory, critical beat first
  task automatic mem_fetch(addr_t line);
    int s;
    int got;
    if (data.exists(line)) return;
    s = slice_of(line);
    while (rd_lock[s]) @(posedge clk);
    rd_lock[s] = 1'b1;
    @(posedge clk);
    m_arvalid[s] <= 1'b1;
    m_arid[s*MEM_ID_W+:MEM_ID_W] <= '0;
    m_araddr[s*P_PA+:P_PA] <= P_PA'(line << 6);
    m_arlen[s*8+:8] <= 8'd1;
    m_arsize[s*3+:3] <= 3'd5;
    m_arburst[s*2+:2] <= AXI_BURST_WRAP;
    do @(posedge clk); while (!m_arready[s]);
    m_arvalid[s] <= 1'b0;
    data[line] = '0;
    got = 0;
    while (got < 2) begin
      @(posedge clk);
      if (m_rvalid[s]) begin
        data[line][got*BEAT_BITS+:BEAT_BITS] = m_rdata[s*MEM_DATA_W+:MEM_DATA_W];
        got++;
      end
    end
    rd_lock[s] = 1'b0;
  endtask

  // Write a line through to memory and wait for B
  task automatic mem_write(addr_t line);
    int s;
    s = slice_of(line);
    while (wr_lock[s]) @(posedge clk);
    wr_lock[s] = 1'b1;
    @(posedge clk);
    m_awvalid[s] <= 1'b1;
    m_awid[s*MEM_ID_W+:MEM_ID_W] <= '0;
    m_awaddr[s*P_PA+:P_PA] <= P_PA'(line << 6);
    m_awlen[s*8+:8] <= 8'd1;
    m_awsize[s*3+:3] <= 3'd5;
    m_awburst[s*2+:2] <= AXI_BURST_INCR;
    do @(posedge clk); while (!m_awready[s]);
    m_awvalid[s] <= 1'b0;
    for (int b = 0; b < 2; b++) begin
      m_wvalid[s] <= 1'b1;
      m_wdata[s*MEM_DATA_W+:MEM_DATA_W] <= data[line][b*BEAT_BITS+:BEAT_BITS];
      m_wstrb[s*32+:32] <= '1;
      m_wlast[s] <= b[0];
      m_wuser[s] <= 1'b0;
      do @(posedge clk); while (!m_wready[s]);
    end
    m_wvalid[s] <= 1'b0;
    do @(posedge clk); while (!m_bvalid[s]);
    wr_lock[s] = 1'b0;
  endtask

  // Invalidate or downgrade every holder except one core
  task automatic recall(addr_t line, int keep, bit shared);
    for (int h = 0; h < C; h++) begin
      if (h == keep || !pres[line][h]) continue;
      if (shared && owner[line] != h) continue;
      snoop(h, shared ? SNP_SHARED : SNP_INV, line);
      if (!shared) pres[line][h] = 1'b0;
    end
    owner[line] = -1;
  endtask

  // Send a response on one core port
  task automatic respond(int c, int op, int txid, int gnt, int beat, home_t h, line_t d);
    while (rdat_lock[c]) @(posedge clk);
    rdat_lock[c] = 1'b1;
    if (op == RSP_DATA) begin
      rdat(c, RSP_DATA, txid, gnt, beat, 0, h, d[beat*BEAT_BITS+:BEAT_BITS]);
      rdat(c, RSP_DATA, txid, gnt, beat ^ 1, 1, h, d[(beat^1)*BEAT_BITS+:BEAT_BITS]);
    end else begin
      rdat(c, op, txid, gnt, 0, 1, h, '0);
    end
    rdat_lock[c] = 1'b0;
  endtask

  // Serve one core request with its line locked
  task automatic serve(req_t r);
    int c;
    int gnt;
    int others;
    addr_t l;
    home_t h;
    c = r.core;
    l = r.line;
    if (!pres.exists(l)) begin
      pres[l]  = '0;
      owner[l] = -1;
    end

    // Read-only windows: RO reads, refused writes, and writes held while closing
    if (r.op == REQ_READ_UNIQUE || r.op == REQ_CLEAN_UNIQUE) begin
      while (win_of(l) >= 0 && win_st[win_of(l)] == WIN_CLOSING) @(posedge clk);
      if (win_of(l) >= 0) begin
        respond(c, RSP_ERROR, r.txid, GNT_NONE, 0, '0, '0);
        line_lock.delete(l);
        return;
      end
    end
    if (r.op == REQ_READ_SHARED && win_of(l) >= 0 && win_st[win_of(l)] != WIN_CLOSING) begin
      mem_fetch(l);
      if (win_recalled[win_of(l)]) begin
        pres[l]  = '0;
        owner[l] = -1;
      end else begin
        recall(l, -1, 0);
      end
      respond(c, RSP_DATA, r.txid, GNT_RO, r.beat, '0, data[l]);
      line_lock.delete(l);
      return;
    end
    case (r.op)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        mem_fetch(l);
        if (r.op == REQ_READ_SHARED) begin
          if (owner[l] >= 0 && owner[l] != c) recall(l, c, 1);
          others = 0;
          for (int k = 0; k < C; k++) if (k != c && pres[l][k]) others++;
          gnt = (others == 0 && win_of(l) < 0) ? GNT_E : GNT_S;
        end else begin
          recall(l, c, 0);
          gnt = GNT_E;
        end
        h = home(l, HOME_GRANT, next_index(c));
        if (r.op == REQ_CLEAN_UNIQUE && pres[l][c]) respond(c, RSP_GRANT, r.txid, GNT_E, 0, h, '0);
        else respond(c, RSP_DATA, r.txid, gnt, r.beat, h, data[l]);
        pres[l][c] = 1'b1;
        owner[l]   = (gnt == GNT_E) ? c : -1;
        while (!compacks.exists({8'(c), h})) @(posedge clk);
        compacks.delete({8'(c), h});
      end
      REQ_WRITE_BACK: begin
        if (owner[l] == c) begin
          h = home(l, HOME_WBUF, next_index(c));
          respond(c, RSP_WRITE_GO, r.txid, GNT_NONE, 0, h, '0);
          take_wdat({8'(c), h}, l);
          mem_write(l);
          owner[l] = -1;
        end else begin
          respond(c, RSP_WRITE_STALE, r.txid, GNT_NONE, 0, '0, '0);
        end
        pres[l][c] = 1'b0;
      end
      default: begin
        pres[l][c] = 1'b0;
        if (owner[l] == c) owner[l] = -1;
        respond(c, RSP_EVICT_ACK, r.txid, GNT_NONE, 0, '0, '0);
      end
    endcase
    line_lock.delete(l);
  endtask

  // Offer one stashed line to a core and queue the pull on accept
  task automatic offer(int c, addr_t line, int part);
    int sl;
    int a;
    home_t h;
    key_t k;
    int e;
    int idx;
    e   = epoch;
    sl  = slice_of(line);
    idx = -1;
    for (int i = 0; i < P_OFFERS; i++)
      if (!offer_used[sl][i]) begin
        idx = i;
        break;
      end
    if (idx < 0) begin
      l2s_count[2]++;
      return;
    end
    offer_used[sl][idx] = 1'b1;
    l2s_count[0]++;
    h = {SW'(sl), HOME_KIND_W'(HOME_SNOOP), 6'(idx)};
    k = {8'(c), h};

    // Send only while two SNP credits are held, and leave the output free for snoops meanwhile
    while ((snp_lock[c] || snp_in[c] - snp_used[c] < 2) && e == epoch) @(posedge clk);
    if (e != epoch) return;
    snp_lock[c] = 1'b1;
    snp_used[c]++;
    @(posedge clk);
    snp_valid[c] <= 1'b1;
    snp_op[c*SNP_OP_W+:SNP_OP_W] <= SNP_STASH;
    snp_addr[c*LW+:LW] <= LW'(line);
    snp_limit[c*LW+:LW] <= '0;
    snp_home[c*HW+:HW] <= h;
    @(posedge clk);
    snp_valid[c] <= 1'b0;
    snp_lock[c] = 1'b0;
    while (!offer_acks.exists(k) && e == epoch) @(posedge clk);
    if (e != epoch) return;
    a = offer_acks[k];
    offer_acks.delete(k);
    if (a == SRSP_STASH_ACCEPT) begin
      req_t r;
      r.core = c;
      r.op   = REQ_READ_SHARED;
      r.line = line;
      r.beat = 0;
      r.txid = accept_txid[k];
      r.pull = 1;
      req_q.push_front(r);
      l2s_count[1]++;
    end
    offer_used[sl][idx] = 1'b0;
  endtask

  // Write one stash transaction line by line
  task automatic serve_stash(isl_stash_txn t);
    bit refused;
    refused = 0;
    for (int i = 0; i <= t.len; i++) begin
      t.data.push_back(w_data_q.pop_front());
      t.strb.push_back(w_strb_q.pop_front());
    end
    t.build();
    foreach (t.lines[i]) begin
      addr_t l;
      l = t.lines[i];
      while (win_of(l) >= 0 && win_st[win_of(l)] == WIN_CLOSING) @(posedge clk);
      if (win_of(l) >= 0) begin
        refused = 1;
        continue;
      end
      while (line_lock.exists(l)) @(posedge clk);
      line_lock[l] = 1'b1;
      if (!pres.exists(l)) begin
        pres[l]  = '0;
        owner[l] = -1;
      end
      mem_fetch(l);
      recall(l, -1, 0);
      for (int b = 0; b < 64; b++) if (t.line_mask[l][b]) data[l][b*8+:8] = t.line_bytes[l][b*8+:8];
      mem_write(l);
      line_lock.delete(l);
      if (t.user[AWUSER_L2] && t.user[AWUSER_CORE_LSB+:STASH_CORE_W] < C) begin
        fork
          automatic int cc = int'(t.user[AWUSER_CORE_LSB+:STASH_CORE_W]);
          automatic addr_t ll = l;
          automatic int pp = int'(t.user[AWUSER_PART_LSB+:PART_W]);
          offer(cc, ll, pp);
        join_none
      end
    end
    @(posedge clk);
    s_bvalid <= 1'b1;
    s_bid <= STASH_ID_W'(t.id);
    s_bresp <= refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    do @(posedge clk); while (!s_bready);
    s_bvalid <= 1'b0;
  endtask

  // Send one range snoop to a core and wait for its acknowledgment
  task automatic range_snoop(int c, int op, int w, int sl);
    home_t h;
    key_t k;
    int e;
    e = epoch;
    while (snp_lock[c] && e == epoch) @(posedge clk);
    if (e != epoch) return;
    snp_lock[c] = 1'b1;
    while (snp_in[c] == snp_used[c] && e == epoch) @(posedge clk);
    if (e != epoch) return;
    snp_used[c]++;
    h = {SW'(sl), HOME_KIND_W'(HOME_RANGE), 6'(w)};
    k = {8'(c), h};
    @(posedge clk);
    snp_valid[c] <= 1'b1;
    snp_op[c*SNP_OP_W+:SNP_OP_W] <= SNP_OP_W'(op);
    snp_addr[c*LW+:LW] <= LW'(addr_t'(win_base[w]) << 6);
    snp_limit[c*LW+:LW] <= LW'((addr_t'(win_limit[w]) << 6) + 63);
    snp_home[c*HW+:HW] <= h;
    @(posedge clk);
    snp_valid[c] <= 1'b0;
    snp_lock[c] = 1'b0;
    while (!range_acks.exists(k) && e == epoch) @(posedge clk);
    if (e != epoch) return;
    if (range_acks[k] == 1) range_acks.delete(k);
    else range_acks[k]--;
  endtask

  // Every slice broadcasts its own range snoop
  task automatic range_snoop_all(int op, int w);
    for (int c = 0; c < C; c++) begin
      for (int sl = 0; sl < S; sl++) begin
        fork
          automatic int cc = c;
          automatic int ss = sl;
          range_snoop(cc, op, w, ss);
        join_none
      end
    end
    wait fork;
  endtask

  // Open a window: wait for work started before OPENING, recall the range, clear presence
  task automatic open_window(int w);
    addr_t open_lines[$];
    int e;
    e = epoch;
    win_st[w] = WIN_OPENING;
    foreach (line_lock[l]) if (in_win(w, l)) open_lines.push_back(l);
    while (open_lines.size() != 0) begin
      @(posedge clk);
      for (int i = open_lines.size() - 1; i >= 0; i--)
      if (!line_lock.exists(open_lines[i])) open_lines.delete(i);
    end
    range_snoop_all(SNP_RANGE_RECALL, w);
    if (e != epoch) return;
    win_recalled[w] = 1;

    // Stand in for the sweep, which takes a while in the block
    repeat (200) @(posedge clk);
    if (e != epoch) return;
    foreach (pres[l])
      if (in_win(w, l)) begin
        pres[l]  = '0;
        owner[l] = -1;
      end
    win_st[w] = WIN_OPEN;
  endtask

  task automatic close_window(int w);
    int e;
    e = epoch;
    win_recalled[w] = 0;
    win_st[w] = WIN_CLOSING;
    range_snoop_all(SNP_RANGE_INV, w);
    if (e == epoch) win_st[w] = WIN_CLOSED;
  endtask

  // Range maintenance over the lines the home has seen; memory is written through already
  task automatic maint(bit [31:0] ctrl);
    addr_t todo[$];
    int op;
    int e;
    e  = epoch;
    op = int'(ctrl[3:1]);
    if (ctrl[4] && op != MNT_CLEAN) begin
      foreach (pres[l])
      if (l >= (addr_t'(mnt_base_reg) << 6) && l <= (addr_t'(mnt_limit_reg) << 6) + 63)
        todo.push_back(l);
      foreach (todo[i]) begin
        addr_t l;
        l = todo[i];
        while (line_lock.exists(l) && e == epoch) @(posedge clk);
        if (e != epoch) return;
        line_lock[l] = 1'b1;
        recall(l, -1, 0);
        if (op == MNT_INVALIDATE) data.delete(l);
        line_lock.delete(l);
      end
    end
    // Stand in for the sweep over every set
    repeat (ctrl[4] ? P_SETS : 4) @(posedge clk);
    if (e == epoch) begin
      mnt_busy = 0;
      mnt_done = 1;
    end
  endtask

  function automatic void reg_write(bit [11:0] a, bit [31:0] d);
    case (a)
      REG_SHADOW_WIN0_BASE: sh_base[0] = d;
      REG_SHADOW_WIN0_LIMIT: sh_limit[0] = d;
      REG_SHADOW_WIN1_BASE: sh_base[1] = d;
      REG_SHADOW_WIN1_LIMIT: sh_limit[1] = d;
      REG_SHADOW_WIN_EN: sh_en = d[1:0];
      REG_MNT_SET: mnt_set_reg = d;
      REG_MNT_BASE: mnt_base_reg = d;
      REG_MNT_LIMIT: mnt_limit_reg = d;
      REG_MNT_STATUS: if (d[1]) mnt_done = 0;
      REG_SHADOW_PF0_BASE, REG_SHADOW_PF0_LIMIT, REG_SHADOW_PF1_BASE, REG_SHADOW_PF1_LIMIT,
      REG_SHADOW_PF_CTRL:
      pf_sh[(a-REG_SHADOW_PF0_BASE)/4] = d & pf_field_mask((a - REG_SHADOW_PF0_BASE) / 4);
      REG_PF_ISSUED, REG_PF_DROPPED, REG_PF_READS, REG_PF_LATE: pf_count[(a-REG_PF_ISSUED)/4] = 0;
      REG_L2S_OFFERED: l2s_count[0] = 0;
      REG_L2S_ACCEPTED: l2s_count[1] = 0;
      REG_L2S_SKIPPED: l2s_count[2] = 0;
      REG_COMMIT:
      if (d[0]) begin
        bit [1:0] was;
        was = win_en;
        gen++;
        pf_set = pf_sh;
        foreach (streams[c, i]) streams[c][i].valid = 0;
        win_base = sh_base;
        win_limit = sh_limit;
        win_en = sh_en;
        for (int w = 0; w < 2; w++) begin
          if (!was[w] && win_en[w]) begin
            fork
              automatic int ww = w;
              open_window(ww);
            join_none
          end else if (was[w] && !win_en[w]) begin
            fork
              automatic int ww = w;
              close_window(ww);
            join_none
          end
        end
      end
      REG_MNT_CTRL:
      if (d[0]) begin
        mnt_busy = 1;
        fork
          automatic bit [31:0] dd = d;
          maint(dd);
        join_none
      end
      default: ;
    endcase
  endfunction

  // Start every request whose line is free, in arrival order per line.
  // The home serves one transaction per line at a time, never evicts and writes every change
  // through to memory, which is enough to exercise the models.
  task automatic serve_loop();
    forever begin
      addr_t seen[addr_t];
      @(posedge clk);
      for (int i = 0; i < req_q.size(); i++) begin
        req_t r;
        r = req_q[i];
        if (seen.exists(r.line) || line_lock.exists(r.line)) begin
          if (pf_open.exists(r.line) && !r.late && !r.pull
              && (r.op == REQ_READ_SHARED || r.op == REQ_READ_UNIQUE)) begin
            req_q[i].late = 1;
            pf_count[3]++;
          end
          seen[r.line] = 1;
          continue;
        end
        seen[r.line] = 1;
        req_q.delete(i);
        i--;
        line_lock[r.line] = 1'b1;
        if (!r.pull) credit_owed[r.core]++;
        fork
          automatic req_t job = r;
          serve(job);
        join_none
      end
    end
  endtask

  task automatic stash_loop();
    forever begin
      @(posedge clk);
      if (aw_q.size() != 0 && w_data_q.size() > aw_q[0].len) serve_stash(aw_q.pop_front());
    end
  endtask

  // Restart from nothing on every reset
  initial begin
    forever begin
      rdat_valid <= '0;
      rdat_op <= '0;
      rdat_txid <= '0;
      rdat_grant <= '0;
      rdat_beat <= '0;
      rdat_last <= '0;
      rdat_poison <= '0;
      rdat_home <= '0;
      rdat_data <= '0;
      snp_valid <= '0;
      snp_op <= '0;
      snp_addr <= '0;
      snp_limit <= '0;
      snp_home <= '0;
      m_arvalid <= '0;
      m_arid <= '0;
      m_araddr <= '0;
      m_arlen <= '0;
      m_arsize <= '0;
      m_arburst <= '0;
      m_rready <= '0;
      m_awvalid <= '0;
      m_awid <= '0;
      m_awaddr <= '0;
      m_awlen <= '0;
      m_awsize <= '0;
      m_awburst <= '0;
      m_wvalid <= '0;
      m_wdata <= '0;
      m_wstrb <= '0;
      m_wlast <= '0;
      m_wuser <= '0;
      m_bready <= '0;
      s_bvalid <= 1'b0;
      s_bid <= '0;
      s_bresp <= '0;
      pres.delete();
      owner.delete();
      data.delete();
      line_lock.delete();
      pf_open.delete();
      foreach (streams[c, i]) streams[c][i] = '{default: 0};
      pf_count = '{0, 0, 0, 0};
      range_acks.delete();
      accept_txid.delete();
      offer_acks.delete();
      l2s_count = '{0, 0, 0};
      for (int s = 0; s < S; s++) for (int i = 0; i < 64; i++) offer_used[s][i] = 1'b0;
      epoch++;
      sh_base = '{0, 0};
      sh_limit = '{0, 0};
      win_base = '{0, 0};
      win_limit = '{0, 0};
      sh_en = 0;
      win_en = 0;
      win_st = '{0, 0};
      win_recalled = '{0, 0};
      gen = 0;
      mnt_busy = 0;
      mnt_done = 0;
      for (int s = 0; s < S; s++) begin
        rd_lock[s] = 1'b0;
        wr_lock[s] = 1'b0;
      end
      for (int c = 0; c < C; c++) begin
        credit_owed[c] = REQ_CREDITS;
        snp_used[c] = 0;
        seq[c] = 0;
        rdat_lock[c] = 1'b0;
        snp_lock[c] = 1'b0;
      end
      wait (rst_n === 1'b1);
      @(posedge clk);
      m_rready <= '1;
      m_bready <= '1;
      fork
        serve_loop();
        stash_loop();
        pf_loop();
        @(negedge rst_n);
      join_any
      disable fork;
    end
  end

endmodule

bind isl_tb_selftest_home isl_llc_ports_sva #(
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
) u_isl_llc_ports_sva (
    .*,
    .win_state('0),
    .slice_gen('0),
    .cf_gen('0),
    .cf_win_base('0),
    .cf_win_limit('0)
);
