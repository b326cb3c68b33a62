// Writeback unit and memory master testbench

`timescale 1ns / 1ps

module tb_isl_wb #(
    parameter P_MSHRS = 8,
    parameter P_WBS   = 8,
    parameter P_WATS  = 6,
    parameter P_PA    = 20
);

  localparam P_CORES = 4;
  localparam P_SLICES = 1;
  localparam P_SETS = 16;
  localparam P_WAYS = 4;
  localparam P_SNPS = 4;
  localparam P_WAITS = 4;
  localparam P_GRANTS = 4;

  localparam LINE_W = P_PA - 6;
  localparam WB_W = (P_WBS > 1) ? $clog2(P_WBS) : 1;
  localparam MSHR_W = (P_MSHRS > 1) ? $clog2(P_MSHRS) : 1;
  localparam CORE_W = 2;
  localparam WAY_W = 2;
  localparam PART_W = 3;
  localparam HOME_LOCAL_W = 8;
  localparam [1:0] HOME_SNOOP = 2'd1;
  localparam [1:0] HOME_WBUF = 2'd2;
  localparam VICTIM_LINES = 12;
  localparam WRITEGO_BASE = 64;

  logic clk;
  logic rst_n;

  // Tag pipeline side
  logic [P_WBS-1:0] wb_free;
  logic tp_wb_alloc_valid;
  logic [WB_W-1:0] tp_wb_alloc_idx;
  logic tp_wb_alloc_kind;
  logic [LINE_W-1:0] tp_wb_alloc_addr;
  logic [WAY_W-1:0] tp_wb_alloc_way;
  logic [CORE_W-1:0] tp_wb_alloc_core;
  logic tp_wb_alloc_need_data;
  logic tp_wb_alloc_need_snoop;
  logic [PART_W-1:0] tp_wb_alloc_part;
  logic tp_wb_alloc_none;
  logic tp_wb_alloc_debit;
  logic [LINE_W-1:0] tp_lk_addr_p1;
  logic wb_lk_block_p2;
  logic wb_lk_fwd_p2;
  logic [P_WAYS-1:0] wb_lk_wmask_p2;
  logic wb_rel_valid;
  logic [LINE_W-1:0] wb_rel_addr;
  logic wat_rel_valid;
  logic [LINE_W-1:0] wat_rel_addr;

  // Data array, snoop engine and WDAT
  logic dc_wb_valid;
  logic [WB_W-1:0] dc_wb_idx;
  logic [511:0] dc_wb_data;
  logic [1:0] dc_wb_poison;
  logic sn_wb_valid;
  logic [WB_W-1:0] sn_wb_idx;
  logic sn_wb_hasdata;
  logic [511:0] sn_wb_data;
  logic [1:0] sn_wb_poison;
  logic xb_wd_valid;
  logic [CORE_W-1:0] xb_wd_core;
  logic [HOME_LOCAL_W-1:0] xb_wd_home;
  logic xb_wd_beat;
  logic xb_wd_last;
  logic xb_wd_poison;
  logic [255:0] xb_wd_data;
  logic wb_wd_valid;
  logic fe_wd_ready;
  logic [LINE_W-1:0] wb_wd_addr;
  logic [CORE_W-1:0] wb_wd_core;
  logic [511:0] wb_wd_data;
  logic [1:0] wb_wd_poison;

  // MSHR side
  logic ms_ar_valid;
  logic wb_ar_ready;
  logic [MSHR_W-1:0] ms_ar_idx;
  logic [LINE_W-1:0] ms_ar_addr;
  logic ms_ar_beat;
  logic [PART_W-1:0] ms_ar_part;
  logic ms_ar_none;
  logic ms_ar_debit;
  logic ms_ar_pf;
  logic wb_fb_valid;
  logic ms_fb_ready;
  logic [MSHR_W-1:0] wb_fb_id;
  logic [255:0] wb_fb_data;
  logic [1:0] wb_fb_resp;
  logic wb_fb_last;
  logic wb_fb_poison;
  logic wb_rin_valid;
  logic [MSHR_W-1:0] wb_rin_id;

  // AXI
  logic m_arvalid;
  logic m_arready;
  logic [5:0] m_arid;
  logic [P_PA-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_rvalid;
  logic m_rready;
  logic [5:0] m_rid;
  logic [255:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_ruser;
  logic m_awvalid;
  logic m_awready;
  logic [5:0] m_awid;
  logic [P_PA-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_wvalid;
  logic m_wready;
  logic [255:0] m_wdata;
  logic [31:0] m_wstrb;
  logic m_wlast;
  logic m_wuser;
  logic m_bvalid;
  logic m_bready;
  logic [5:0] m_bid;
  logic [1:0] m_bresp;
  logic wb_err_valid;
  logic [2:0] wb_err_kind;
  logic [LINE_W-1:0] wb_err_addr;
  logic [15:0] wb_err_info;
  logic mm_ar_charge;
  logic [PART_W-1:0] mm_ar_part;
  logic mm_ar_none;
  logic mm_ar_debit;
  logic wb_pf_read;
  logic mm_aw_charge;
  logic [PART_W-1:0] mm_aw_part;
  logic mm_aw_none;
  logic mm_aw_debit;

  isl_wb #(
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
  ) u_wb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wb_free               (wb_free),
      .tp_wb_alloc_valid     (tp_wb_alloc_valid),
      .tp_wb_alloc_idx       (tp_wb_alloc_idx),
      .tp_wb_alloc_kind      (tp_wb_alloc_kind),
      .tp_wb_alloc_addr      (tp_wb_alloc_addr),
      .tp_wb_alloc_way       (tp_wb_alloc_way),
      .tp_wb_alloc_core      (tp_wb_alloc_core),
      .tp_wb_alloc_need_data (tp_wb_alloc_need_data),
      .tp_wb_alloc_need_snoop(tp_wb_alloc_need_snoop),
      .tp_wb_alloc_part      (tp_wb_alloc_part),
      .tp_wb_alloc_none      (tp_wb_alloc_none),
      .tp_wb_alloc_debit     (tp_wb_alloc_debit),
      .tp_lk_addr_p1         (tp_lk_addr_p1),
      .wb_lk_block_p2        (wb_lk_block_p2),
      .wb_lk_fwd_p2          (wb_lk_fwd_p2),
      .wb_lk_wmask_p2        (wb_lk_wmask_p2),
      .wb_rel_valid          (wb_rel_valid),
      .wb_rel_addr           (wb_rel_addr),
      .wat_rel_valid         (wat_rel_valid),
      .wat_rel_addr          (wat_rel_addr),
      .dc_wb_valid           (dc_wb_valid),
      .dc_wb_idx             (dc_wb_idx),
      .dc_wb_data            (dc_wb_data),
      .dc_wb_poison          (dc_wb_poison),
      .dc_lk_block_p2        (1'b0),
      .dc_lk_wmask_p2        ({P_WAYS{1'b0}}),
      .dc_rel_valid          (1'b0),
      .dc_rel_addr           ({LINE_W{1'b0}}),
      .sn_wb_valid           (sn_wb_valid),
      .sn_wb_idx             (sn_wb_idx),
      .sn_wb_hasdata         (sn_wb_hasdata),
      .sn_wb_data            (sn_wb_data),
      .sn_wb_poison          (sn_wb_poison),
      .xb_wd_valid           (xb_wd_valid),
      .xb_wd_core            (xb_wd_core),
      .xb_wd_home            (xb_wd_home),
      .xb_wd_beat            (xb_wd_beat),
      .xb_wd_last            (xb_wd_last),
      .xb_wd_poison          (xb_wd_poison),
      .xb_wd_data            (xb_wd_data),
      .wb_wd_valid           (wb_wd_valid),
      .fe_wd_ready           (fe_wd_ready),
      .wb_wd_addr            (wb_wd_addr),
      .wb_wd_core            (wb_wd_core),
      .wb_wd_data            (wb_wd_data),
      .wb_wd_poison          (wb_wd_poison),
      .ms_ar_valid           (ms_ar_valid),
      .wb_ar_ready           (wb_ar_ready),
      .ms_ar_idx             (ms_ar_idx),
      .ms_ar_addr            (ms_ar_addr),
      .ms_ar_beat            (ms_ar_beat),
      .ms_ar_part            (ms_ar_part),
      .ms_ar_none            (ms_ar_none),
      .ms_ar_debit           (ms_ar_debit),
      .ms_ar_pf              (ms_ar_pf),
      .wb_fb_valid           (wb_fb_valid),
      .ms_fb_ready           (ms_fb_ready),
      .wb_fb_id              (wb_fb_id),
      .wb_fb_data            (wb_fb_data),
      .wb_fb_resp            (wb_fb_resp),
      .wb_fb_last            (wb_fb_last),
      .wb_fb_poison          (wb_fb_poison),
      .wb_rin_valid          (wb_rin_valid),
      .wb_rin_id             (wb_rin_id),
      .m_arvalid             (m_arvalid),
      .m_arready             (m_arready),
      .m_arid                (m_arid),
      .m_araddr              (m_araddr),
      .m_arlen               (m_arlen),
      .m_arsize              (m_arsize),
      .m_arburst             (m_arburst),
      .m_rvalid              (m_rvalid),
      .m_rready              (m_rready),
      .m_rid                 (m_rid),
      .m_rdata               (m_rdata),
      .m_rresp               (m_rresp),
      .m_rlast               (m_rlast),
      .m_ruser               (m_ruser),
      .m_awvalid             (m_awvalid),
      .m_awready             (m_awready),
      .m_awid                (m_awid),
      .m_awaddr              (m_awaddr),
      .m_awlen               (m_awlen),
      .m_awsize              (m_awsize),
      .m_awburst             (m_awburst),
      .m_wvalid              (m_wvalid),
      .m_wready              (m_wready),
      .m_wdata               (m_wdata),
      .m_wstrb               (m_wstrb),
      .m_wlast               (m_wlast),
      .m_wuser               (m_wuser),
      .m_bvalid              (m_bvalid),
      .m_bready              (m_bready),
      .m_bid                 (m_bid),
      .m_bresp               (m_bresp),
      .mm_ar_charge          (mm_ar_charge),
      .mm_ar_part            (mm_ar_part),
      .mm_ar_none            (mm_ar_none),
      .mm_ar_debit           (mm_ar_debit),
      .wb_pf_read            (wb_pf_read),
      .mm_aw_charge          (mm_aw_charge),
      .mm_aw_part            (mm_aw_part),
      .mm_aw_none            (mm_aw_none),
      .mm_aw_debit           (mm_aw_debit),
      .wb_err_valid          (wb_err_valid),
      .wb_err_kind           (wb_err_kind),
      .wb_err_addr           (wb_err_addr),
      .wb_err_info           (wb_err_info)
  );

  int passed;
  int failed;
  int cycle;
  int ar_charges;
  int pf_reads;
  logic mshr_pf[P_MSHRS];
  logic ar_fire_q;
  logic ar_pf_q;
  logic [5:0] ar_id_q;
  int aw_charges;
  logic [4:0] mshr_charge[P_MSHRS];
  bit ar_taken;
  bit line_reading[logic [LINE_W-1:0]];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s (cycle %0d)", what, cycle);
    end
  endtask

  // Charge fields as the tag pipeline gives them: a debit only with a partition
  function automatic logic [4:0] victim_charge();
    logic none;
    none = ($urandom % 4 == 0);
    return {PART_W'($urandom), none, !none && ($urandom % 2 == 0)};
  endfunction

  // Give a read request the charge fields of the op that opened its MSHR
  // A prefetch fill is charged to its stream's partition and debited as a core read.
  task automatic read_charge(input int idx);
    mshr_pf[idx] = ($urandom % 4 == 0);
    mshr_charge[idx] = mshr_pf[idx] ? {PART_W'($urandom), 2'b01} :
        {PART_W'($urandom), 2'($urandom % 3)};
    {ms_ar_part, ms_ar_none, ms_ar_debit} = mshr_charge[idx];
    ms_ar_pf = mshr_pf[idx];
  endtask

  function automatic logic [511:0] random_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [LINE_W-1:0] victim_line(input int k);
    return LINE_W'(k * 37 + 5);
  endfunction

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  // Memory model contents
  logic [511:0] mem_data  [logic [LINE_W-1:0]];
  logic [  1:0] mem_poison[logic [LINE_W-1:0]];

  function automatic logic [511:0] mem_read(input logic [LINE_W-1:0] line);
    if (mem_data.exists(line)) return mem_data[line];
    return {16{line, 18'h2a5a5}};
  endfunction

  function automatic logic [1:0] mem_read_poison(input logic [LINE_W-1:0] line);
    if (mem_poison.exists(line)) return mem_poison[line];
    return 2'b00;
  endfunction

  // Latest value of each line, as the cache would hand it to memory
  logic [511:0] latest_data  [logic [LINE_W-1:0]];
  logic [  1:0] latest_poison[logic [LINE_W-1:0]];
  typedef struct {
    logic [511:0] data;
    logic [1:0]   poison;
    logic [4:0]   charge;
  } line_t;
  line_t exp_writes[logic [LINE_W-1:0]][$];

  // Memory slave knobs
  int ready_pct;
  int w_ready_pct;
  int r_gap_pct;
  int lat_max;
  bit b_error_next;
  bit b_hold;
  logic [LINE_W-1:0] b_error_line;
  bit b_error_seen;

  // Memory slave: reads
  typedef struct {
    int id;
    logic [LINE_W-1:0] line;
    logic beat;
    int due;
  } rd_t;
  rd_t rd_list[$];
  bit r_busy;
  rd_t r_cur;
  bit r_second;
  int writes_pending[logic [LINE_W-1:0]];

  // Memory slave: writes
  typedef struct {
    int id;
    logic [LINE_W-1:0] line;
  } aw_t;
  aw_t aw_list[$];
  logic [255:0] w_beat0;
  logic w_poison0;
  bit w_have0;
  typedef struct {
    int id;
    logic [LINE_W-1:0] line;
    int due;
    logic [1:0] resp;
  } b_t;
  b_t b_list[$];
  int writes_done;

  // W beats expected in AW order
  typedef struct {
    logic [255:0] data;
    logic poison;
    logic last;
  } w_beat_t;
  w_beat_t w_expect[$];
  int w_beats;
  int w_first_cycle;
  int w_last_cycle;
  int reads_done;

  // Drive slave outputs between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      m_arready = 1'b0;
      m_awready = 1'b0;
      m_wready  = 1'b0;
      m_rvalid  = 1'b0;
      m_bvalid  = 1'b0;
    end else begin
      m_arready = ($urandom % 100) < ready_pct;
      m_awready = ($urandom % 100) < ready_pct;
      m_wready  = ($urandom % 100) < w_ready_pct;

      // Offer R beats, one burst at a time
      if (!m_rvalid) begin
        if (!r_busy) begin
          for (int k = 0; k < rd_list.size(); k++) begin
            if (rd_list[k].due <= cycle) begin
              r_cur = rd_list[k];
              rd_list.delete(k);
              r_busy   = 1'b1;
              r_second = 1'b0;
              break;
            end
          end
        end
        if (r_busy && (($urandom % 100) >= r_gap_pct)) begin
          logic beat;
          beat = r_second ? !r_cur.beat : r_cur.beat;
          m_rvalid = 1'b1;
          m_rid = 6'(r_cur.id);
          m_rdata = mem_read(r_cur.line) [beat*256+:256];
          m_ruser = mem_read_poison(r_cur.line) [beat];
          m_rresp = 2'b00;
          m_rlast = r_second;
        end
      end

      // Offer B once due
      if (!m_bvalid && !b_hold && (b_list.size() != 0) && (b_list[0].due <= cycle)) begin
        m_bvalid = 1'b1;
        m_bid = 6'(b_list[0].id);
        m_bresp = b_list[0].resp;
      end
    end
  end

  // Keep the AR handshake of the last cycle for its registered prefetch read pulse
  always @(posedge clk) begin
    ar_fire_q <= rst_n && m_arvalid && m_arready;
    ar_pf_q   <= mshr_pf[m_arid];
    ar_id_q   <= m_arid;
  end

  // Take slave handshakes at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (mm_ar_charge != (m_arvalid && m_arready)) check(0, "AR charge without its handshake");
      if (mm_aw_charge != (m_awvalid && m_awready)) check(0, "AW charge without its handshake");
      if (wb_pf_read && !ar_fire_q) check(0, "prefetch read pulse without an AR");
      if (ar_fire_q) begin
        check(wb_pf_read == ar_pf_q, $sformatf(
              "prefetch read pulse %b after the AR of MSHR %0d, opened as prefetch %b",
              wb_pf_read,
              ar_id_q,
              ar_pf_q
              ));
        if (ar_pf_q) pf_reads++;
      end
      if (m_arvalid && m_arready) begin
        rd_t r;
        logic [LINE_W-1:0] line;
        line = m_araddr[P_PA-1:6];
        check(!writes_pending.exists(line) || (writes_pending[line] == 0),
              "no AR while a write to the line awaits B");
        check(mm_ar_charge && ({mm_ar_part, mm_ar_none, mm_ar_debit} == mshr_charge[m_arid]),
              $sformatf(
              "AR of MSHR %0d charged %b, requested with %b",
              m_arid,
              {
                mm_ar_charge, mm_ar_part, mm_ar_none, mm_ar_debit
              },
              mshr_charge[m_arid]
              ));
        ar_charges++;
        r.id   = m_arid;
        r.line = line;
        r.beat = m_araddr[5];
        r.due  = cycle + 3 + ($urandom % lat_max);
        rd_list.push_back(r);
      end
      if (m_rvalid && m_rready) begin
        if (r_second) begin
          r_busy = 1'b0;
          reads_done++;
        end
        r_second = !r_second;
        m_rvalid <= 1'b0;
      end
      if (m_awvalid && m_awready) begin
        aw_t a;
        a.id   = m_awid;
        a.line = m_awaddr[P_PA-1:6];
        check(!writes_pending.exists(a.line) || (writes_pending[a.line] == 0),
              "second write to a line waits for the first B");
        if (!writes_pending.exists(a.line)) writes_pending[a.line] = 0;
        writes_pending[a.line]++;
        aw_list.push_back(a);

        // Queue the two beats this AW must carry
        if (!exp_writes.exists(a.line) || (exp_writes[a.line].size() == 0)) begin
          check(0, $sformatf("AW of line %h with no write expected", a.line));
        end else begin
          w_beat_t beat;
          check(
              mm_aw_charge && ({mm_aw_part, mm_aw_none, mm_aw_debit} ==
                                 exp_writes[a.line][0].charge),
              $sformatf(
              "AW of line %h charged %b, entry allocated with %b",
              a.line,
              {
                mm_aw_charge, mm_aw_part, mm_aw_none, mm_aw_debit
              },
              exp_writes[a.line][0].charge
              ));
          aw_charges++;
          for (int k = 0; k < 2; k++) begin
            beat.data   = exp_writes[a.line][0].data[k*256+:256];
            beat.poison = exp_writes[a.line][0].poison[k];
            beat.last   = (k == 1);
            w_expect.push_back(beat);
          end
        end
      end
      if (m_wvalid && m_wready) begin
        check(aw_list.size() != 0, "W beat follows its AW");

        // Check each beat against the next one expected in AW order
        if (w_expect.size() == 0) begin
          check(0, "W beat with none expected");
        end else begin
          w_beat_t beat;
          beat = w_expect.pop_front();
          check(m_wdata == beat.data, $sformatf("W beat data in AW order (beat %0d)", w_beats));
          check(m_wuser == beat.poison, "W beat poison in AW order");
          check(m_wlast == beat.last, "W beat last in AW order");
          check(m_wstrb == '1, "W beat strobes");
        end
        if (w_first_cycle < 0) w_first_cycle = cycle;
        w_last_cycle = cycle;
        w_beats++;
        if (!w_have0) begin
          check(!m_wlast, "first W beat is not last");
          w_beat0   = m_wdata;
          w_poison0 = m_wuser;
          w_have0   = 1'b1;
        end else if (aw_list.size() != 0) begin
          aw_t a;
          b_t b;
          line_t e;
          a = aw_list.pop_front();
          check(m_wlast, "second W beat is last");
          mem_data[a.line] = {m_wdata, w_beat0};
          mem_poison[a.line] = {m_wuser, w_poison0};
          w_have0 = 1'b0;
          writes_done++;
          if (!exp_writes.exists(a.line) || (exp_writes[a.line].size() == 0)) begin
            check(0, $sformatf("unexpected write of line %h", a.line));
          end else begin
            e = exp_writes[a.line].pop_front();
            check(mem_data[a.line] == e.data, $sformatf("written data of line %h", a.line));
            check(mem_poison[a.line] == e.poison, "written poison");
          end
          b.id   = a.id;
          b.line = a.line;
          b.due  = cycle + 2 + ($urandom % lat_max);
          b.resp = (b_error_next && (a.line == b_error_line)) ? 2'b10 : 2'b00;
          b_list.push_back(b);
        end
      end
      if (m_bvalid && m_bready) begin
        b_t b;
        b = b_list.pop_front();
        writes_pending[b.line]--;
        m_bvalid <= 1'b0;
      end
      if (wb_err_valid) begin
        check(wb_err_kind == 3'd3, "write error kind");
        check(wb_err_addr == b_error_line, "write error address");
        b_error_seen = 1'b1;
      end
    end
  end

  // MSHR model: reads outstanding per index
  bit mshr_busy[P_MSHRS];
  logic [LINE_W-1:0] mshr_line[P_MSHRS];
  logic mshr_beat[P_MSHRS];
  logic [511:0] mshr_data[P_MSHRS];
  logic [1:0] mshr_poison[P_MSHRS];
  int mshr_beats[P_MSHRS];
  int fb_ready_pct;

  always @(negedge clk) begin
    ms_fb_ready = rst_n && (($urandom % 100) < fb_ready_pct);
  end

  // Check fill beats as the MSHR unit takes them
  always @(posedge clk) begin
    if (rst_n && wb_fb_valid && ms_fb_ready) begin
      int   id;
      logic beat;
      id = wb_fb_id;
      if (!mshr_busy[id]) begin
        check(0, $sformatf("fill beat for idle MSHR %0d", id));
      end else begin
        beat = (mshr_beats[id] == 0) ? mshr_beat[id] : !mshr_beat[id];
        check(wb_fb_data == mshr_data[id][beat*256+:256], $sformatf(
              "fill data of line %h beat %0d", mshr_line[id], beat));
        check(wb_fb_poison == mshr_poison[id][beat], "fill poison");
        check(wb_fb_resp == 2'b00, "fill response");
        check(wb_fb_last == (mshr_beats[id] == 1), "fill last");
        mshr_beats[id]++;
        if (mshr_beats[id] == 2) begin
          mshr_busy[id] = 1'b0;
          line_reading[mshr_line[id]] = 1'b0;
        end
      end
    end
  end

  // Tag pipeline model: entries and lines
  typedef struct {
    bit used;
    bit writego;
    logic [LINE_W-1:0] line;
    int settle_by;
  } ent_t;
  ent_t ents[P_WBS];
  bit line_unsettled[logic [LINE_W-1:0]];

  // Pending victim inputs
  typedef struct {
    int due;
    int idx;
    logic snoop;
    logic hasdata;
    logic [511:0] data;
    logic [1:0] poison;
    logic [LINE_W-1:0] line;
  } arrival_t;
  arrival_t arrivals[$];

  // WriteGo beats to send
  typedef struct {
    int due;
    int idx;
    int core;
    logic [LINE_W-1:0] line;
    logic [511:0] data;
    logic [1:0] poison;
    int beat;
  } wgo_t;
  wgo_t wgo_list[$];
  wgo_t wgo_expect[int];
  int wgo_done;
  int wd_ready_pct;

  always @(negedge clk) fe_wd_ready = rst_n && (($urandom % 100) < wd_ready_pct);

  // Check WriteBack data ops
  always @(posedge clk) begin
    if (rst_n && wb_wd_valid && fe_wd_ready) begin
      bit found;
      found = 1'b0;
      foreach (wgo_expect[k]) begin
        if (!found && (wgo_expect[k].line == wb_wd_addr)) begin
          check(wb_wd_data == wgo_expect[k].data, "WriteBack data");
          check(wb_wd_poison == wgo_expect[k].poison, "WriteBack poison");
          check(wb_wd_core == CORE_W'(wgo_expect[k].core), "WriteBack core");
          wgo_expect.delete(k);
          found = 1'b1;
        end
      end
      check(found, "WriteBack data op expected");
      wgo_done++;
    end
  end

  // Count releases
  int rel_count;
  always @(posedge clk) if (rst_n && wb_rel_valid) rel_count++;

  // Allocate a victim entry and plan its data
  task automatic alloc_victim(input int idx, input logic [LINE_W-1:0] line, input bit need_data,
                              input bit need_snoop, input bit hasdata);
    arrival_t a;
    line_t final_line;
    bit has_final;
    tp_wb_alloc_valid = 1'b1;
    tp_wb_alloc_idx = WB_W'(idx);
    tp_wb_alloc_kind = 1'b0;
    tp_wb_alloc_addr = line;
    tp_wb_alloc_way = WAY_W'($urandom);
    tp_wb_alloc_core = '0;
    tp_wb_alloc_need_data = need_data;
    tp_wb_alloc_need_snoop = need_snoop;
    final_line.charge = victim_charge();
    {tp_wb_alloc_part, tp_wb_alloc_none, tp_wb_alloc_debit} = final_line.charge;
    ents[idx].used = 1'b1;
    ents[idx].writego = 1'b0;
    ents[idx].line = line;
    line_unsettled[line] = 1'b1;
    has_final = 1'b0;
    if (need_data) begin
      a.due = cycle + 3;
      a.idx = idx;
      a.snoop = 1'b0;
      a.hasdata = 1'b1;
      a.data = random_line();
      a.poison = 2'($urandom % 4 == 0);
      a.line = line;
      arrivals.push_back(a);
      final_line.data = a.data;
      final_line.poison = a.poison;
      has_final = 1'b1;
    end
    if (need_snoop) begin
      a.due = cycle + 2 + ($urandom % 25);
      a.idx = idx;
      a.snoop = 1'b1;
      a.hasdata = hasdata;
      a.data = random_line();
      a.poison = 2'($urandom % 4 == 0);
      a.line = line;
      arrivals.push_back(a);
      if (hasdata) begin
        final_line.data = a.data;
        final_line.poison = a.poison;
        has_final = 1'b1;
      end
    end
    if (has_final) begin
      exp_writes[line].push_back(final_line);
      latest_data[line]   = final_line.data;
      latest_poison[line] = final_line.poison;
    end
  endtask

  // Deliver array data and snoop results when due
  task automatic deliver_arrivals();
    dc_wb_valid = 1'b0;
    sn_wb_valid = 1'b0;
    for (int k = 0; k < arrivals.size(); k++) begin
      if ((arrivals[k].due <= cycle) && !arrivals[k].snoop && !dc_wb_valid) begin
        dc_wb_valid = 1'b1;
        dc_wb_idx = WB_W'(arrivals[k].idx);
        dc_wb_data = arrivals[k].data;
        dc_wb_poison = arrivals[k].poison;
        arrivals.delete(k);
        break;
      end
    end
    for (int k = 0; k < arrivals.size(); k++) begin
      if ((arrivals[k].due <= cycle) && arrivals[k].snoop && !sn_wb_valid) begin
        sn_wb_valid = 1'b1;
        sn_wb_idx = WB_W'(arrivals[k].idx);
        sn_wb_hasdata = arrivals[k].hasdata;
        sn_wb_data = arrivals[k].data;
        sn_wb_poison = arrivals[k].poison;
        arrivals.delete(k);
        break;
      end
    end
  endtask

  // Send one WDAT beat when due, beat 0 then beat 1
  task automatic deliver_wdat();
    xb_wd_valid = 1'b0;
    if ((wgo_list.size() != 0) && (wgo_list[0].due <= cycle)) begin
      xb_wd_valid  = 1'b1;
      xb_wd_core   = CORE_W'(wgo_list[0].core);
      xb_wd_home   = {HOME_WBUF, 6'(wgo_list[0].idx)};
      xb_wd_beat   = wgo_list[0].beat[0];
      xb_wd_last   = (wgo_list[0].beat == 1);
      xb_wd_poison = wgo_list[0].poison[wgo_list[0].beat];
      xb_wd_data   = wgo_list[0].data[wgo_list[0].beat*256+:256];
      if (wgo_list[0].beat == 1) begin
        void'(wgo_list.pop_front());
      end else begin
        wgo_list[0].beat = 1;
        wgo_list[0].due  = cycle + ($urandom % 3);
      end
    end else if ($urandom % 4 == 0) begin
      xb_wd_valid = 1'b1;
      xb_wd_home  = {HOME_SNOOP, 6'd1};
      xb_wd_data  = '1;
    end
  endtask

  // Track settles and frees seen through wb_free
  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < P_WBS; k++) begin
        if (ents[k].used && wb_free[k] && !(tp_wb_alloc_valid && (tp_wb_alloc_idx == k))) begin
          ents[k].used = 1'b0;
        end
      end
    end
  end

  // A victim line counts as settled once no arrival for it is left and two cycles passed
  function automatic bit line_has_arrivals(input logic [LINE_W-1:0] line);
    foreach (arrivals[k]) if (arrivals[k].line == line) return 1'b1;
    return 1'b0;
  endfunction

  int settle_wait[logic [LINE_W-1:0]];
  int reads_issued;
  int victims_issued;
  int writegos_issued;
  bit traffic_on;
  int alloc_pct;
  int read_pct;

  // Tag pipeline and MSHR stimulus between edges
  always @(negedge clk) begin
    if (traffic_on) tp_wb_alloc_valid = 1'b0;
    if (!rst_n) begin
      ms_ar_valid = 1'b0;
      dc_wb_valid = 1'b0;
      sn_wb_valid = 1'b0;
      xb_wd_valid = 1'b0;
    end else begin
      deliver_arrivals();
      deliver_wdat();

      // Lines settle two cycles after their last input
      foreach (line_unsettled[l]) begin
        if (line_unsettled[l] && !line_has_arrivals(l)) begin
          if (!settle_wait.exists(l)) settle_wait[l] = cycle + 2;
          if (settle_wait[l] <= cycle) begin
            line_unsettled[l] = 1'b0;
            settle_wait.delete(l);
          end
        end
      end

      // Hold a read request until it is taken
      if (ms_ar_valid && !ar_taken) begin
      end else begin
        ms_ar_valid = 1'b0;
        if (traffic_on && (($urandom % 100) < read_pct)) begin
          int idx;
          logic [LINE_W-1:0] line;
          idx  = $urandom % P_MSHRS;
          line = victim_line($urandom % VICTIM_LINES);
          if (!mshr_busy[idx] && !(line_unsettled.exists(
                  line
              ) && line_unsettled[line]) && !(line_reading.exists(
                  line
              ) && line_reading[line])) begin
            mshr_busy[idx] = 1'b1;
            mshr_line[idx] = line;
            mshr_beat[idx] = $urandom;
            mshr_beats[idx] = 0;
            mshr_data[idx] = latest_data.exists(line) ? latest_data[line] : mem_read(line);
            mshr_poison[idx] = latest_poison.exists(line) ? latest_poison[line] :
                mem_read_poison(line);
            line_reading[line] = 1'b1;
            ms_ar_valid = 1'b1;
            ms_ar_idx = MSHR_W'(idx);
            ms_ar_addr = line;
            ms_ar_beat = mshr_beat[idx];
            read_charge(idx);
            reads_issued++;
          end
        end
      end

      // Allocate victims and WriteGo entries into free entries
      if (traffic_on && (($urandom % 100) < alloc_pct)) begin
        int idx;
        idx = $urandom % P_WBS;
        if (wb_free[idx] && !ents[idx].used) begin
          if ($urandom % 4 == 0) begin
            wgo_t g;
            g.idx = idx;
            g.core = $urandom % P_CORES;
            g.line = LINE_W'(WRITEGO_BASE + idx);
            g.data = random_line();
            g.poison = 2'($urandom % 4 == 0);
            g.beat = 0;
            g.due = cycle + 2 + ($urandom % 10);
            tp_wb_alloc_valid = 1'b1;
            tp_wb_alloc_idx = WB_W'(idx);
            tp_wb_alloc_kind = 1'b1;
            tp_wb_alloc_addr = g.line;
            tp_wb_alloc_way = WAY_W'($urandom);
            tp_wb_alloc_core = CORE_W'(g.core);
            tp_wb_alloc_need_data = 1'b0;
            tp_wb_alloc_need_snoop = 1'b0;
            {tp_wb_alloc_part, tp_wb_alloc_none, tp_wb_alloc_debit} = {PART_W'($urandom), 2'b10};
            ents[idx].used = 1'b1;
            ents[idx].writego = 1'b1;
            wgo_list.push_back(g);
            wgo_expect[idx] = g;
            writegos_issued++;
          end else begin
            logic [LINE_W-1:0] line;
            int kind;
            line = victim_line($urandom % VICTIM_LINES);
            kind = $urandom % 5;
            if (!(line_unsettled.exists(
                    line
                ) && line_unsettled[line]) && !(line_reading.exists(
                    line
                ) && line_reading[line]) && !(ms_ar_valid && (ms_ar_addr == line))) begin
              alloc_victim(idx, line, kind != 0, kind < 3, kind == 1);
              victims_issued++;
            end
          end
        end
      end
    end
  end

  // Note read requests taken and reads finished
  always @(posedge clk) begin
    ar_taken <= 1'b0;
    if (rst_n && ms_ar_valid && wb_ar_ready) ar_taken <= 1'b1;
  end

  task automatic wait_quiet(input int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (arrivals.size() != 0) || (wgo_list.size() != 0) || (rd_list.size() != 0) ||
          r_busy || (b_list.size() != 0) || (aw_list.size() != 0) || ms_ar_valid;
      for (int k = 0; k < P_MSHRS; k++) busy |= mshr_busy[k];
      busy |= (wb_free != '1);
    end while (busy && (waited < limit));
    check(!busy, "unit drains");
  endtask

  // Present one read request until it is taken
  task automatic start_read(input int idx, input logic [LINE_W-1:0] line, input logic beat);
    mshr_busy[idx] = 1'b1;
    mshr_line[idx] = line;
    mshr_beat[idx] = beat;
    mshr_beats[idx] = 0;
    mshr_data[idx] = latest_data.exists(line) ? latest_data[line] : mem_read(line);
    mshr_poison[idx] = latest_poison.exists(line) ? latest_poison[line] : mem_read_poison(line);
    line_reading[line] = 1'b1;
    ms_ar_valid = 1'b1;
    ms_ar_idx = MSHR_W'(idx);
    ms_ar_addr = line;
    ms_ar_beat = beat;
    read_charge(idx);
    do @(posedge clk); while (!wb_ar_ready);
    @(negedge clk);
    ms_ar_valid = 1'b0;
  endtask

  // Look up a line and return the registered answers
  task automatic look_up(input logic [LINE_W-1:0] line, output bit block, output bit fwd);
    tp_lk_addr_p1 = line;
    @(posedge clk);
    @(negedge clk);
    block = wb_lk_block_p2;
    fwd   = wb_lk_fwd_p2;
  endtask

  // Reset the unit and the models together in the middle of traffic
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    arrivals.delete();
    wgo_list.delete();
    wgo_expect.delete();
    exp_writes.delete();
    latest_data.delete();
    latest_poison.delete();
    rd_list.delete();
    aw_list.delete();
    w_expect.delete();
    b_list.delete();
    writes_pending.delete();
    line_unsettled.delete();
    line_reading.delete();
    settle_wait.delete();
    r_busy  = 1'b0;
    w_have0 = 1'b0;
    for (int k = 0; k < P_MSHRS; k++) mshr_busy[k] = 1'b0;
    for (int k = 0; k < P_WBS; k++) ents[k].used = 1'b0;
    repeat (3) @(negedge clk);
    check(wb_free == '1, "every entry free in reset");
    check(!m_arvalid && !m_awvalid && !m_wvalid && !wb_fb_valid && !wb_wd_valid,
          "no valid output in reset");
    check(!m_rready && !m_bready && !wb_ar_ready, "no transfer taken in reset");

    // Offer a read in the first cycle after reset
    rst_n = 1'b1;
    mshr_busy[1] = 1'b1;
    mshr_line[1] = victim_line(7);
    mshr_beat[1] = 1'b0;
    mshr_beats[1] = 0;
    mshr_data[1] = mem_read(victim_line(7));
    mshr_poison[1] = mem_read_poison(victim_line(7));
    line_reading[victim_line(7)] = 1'b1;
    ms_ar_valid = 1'b1;
    ms_ar_idx = MSHR_W'(1);
    ms_ar_addr = victim_line(7);
    ms_ar_beat = 1'b0;
    read_charge(1);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    ready_pct = 100;
    w_ready_pct = 100;
    w_beats = 0;
    w_first_cycle = -1;
    r_gap_pct = 0;
    lat_max = 10;
    fb_ready_pct = 100;
    wd_ready_pct = 100;
    b_error_next = 1'b0;
    b_hold = 1'b0;
    b_error_seen = 1'b0;
    traffic_on = 1'b0;
    alloc_pct = 0;
    read_pct = 0;
    r_busy = 1'b0;
    w_have0 = 1'b0;
    writes_done = 0;
    reads_done = 0;
    ar_charges = 0;
    pf_reads = 0;
    aw_charges = 0;
    reads_issued = 0;
    victims_issued = 0;
    writegos_issued = 0;
    wgo_done = 0;
    rel_count = 0;
    for (int k = 0; k < P_MSHRS; k++) mshr_busy[k] = 1'b0;
    for (int k = 0; k < P_WBS; k++) ents[k].used = 1'b0;
    rst_n = 1'b0;
    tp_wb_alloc_valid = 1'b0;
    tp_lk_addr_p1 = '0;
    ms_ar_valid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(wb_free == '1, "every entry free after reset");

    // Directed cases need eight entries and eight MSHRs
    if ((P_WBS >= 8) && (P_MSHRS >= 8)) begin
      // Dirty victim with an owner that returns data: snoop data goes to memory
      $display("wb: victim settles on array data and snoop data");
      begin
        bit block;
        bit fwd;
        int rel_before;
        @(negedge clk);
        alloc_victim(0, victim_line(0), 1'b1, 1'b1, 1'b1);
        arrivals[$].due = cycle + 30;
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        repeat (5) @(negedge clk);
        look_up(victim_line(0), block, fwd);
        check(block && !fwd, "unsettled victim blocks its line");
        rel_before = rel_count;
        wait_quiet(300);
        check(rel_count > rel_before, "settle releases the line");
        check(mem_read(victim_line(0)) == latest_data[victim_line(0)], "memory holds snoop data");
        look_up(victim_line(0), block, fwd);
        check(!block && !fwd, "nothing holds the line after B");
      end

      // Clean victim whose owner returns no data frees without a write
      $display("wb: clean victim frees without a write");
      begin
        int writes_before;
        writes_before = writes_done;
        @(negedge clk);
        alloc_victim(1, victim_line(1), 1'b0, 1'b1, 1'b0);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        wait_quiet(300);
        check(writes_done == writes_before, "no write for a clean victim");
      end

      // Write error on B is reported with the line
      $display("wb: write error");
      begin
        b_error_next = 1'b1;
        b_error_line = victim_line(2);
        @(negedge clk);
        alloc_victim(2, victim_line(2), 1'b1, 1'b0, 1'b0);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        wait_quiet(300);
        repeat (3) @(posedge clk);
        check(b_error_seen, "write error reported");
        b_error_next = 1'b0;
      end

      // Read served from a settled entry while memory is slow to take the write
      $display("wb: read forwarded from a writeback entry");
      begin
        int reads_before;
        reads_before = reads_done;
        ready_pct = 0;
        w_ready_pct = 0;
        @(negedge clk);
        alloc_victim(3, victim_line(3), 1'b1, 1'b0, 1'b0);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        repeat (8) @(negedge clk);
        begin
          bit block;
          bit fwd;
          look_up(victim_line(3), block, fwd);
          check(!block && fwd, "settled entry held back from memory forwards its line");
        end

        // A second generation of the line in a higher entry must be the one forwarded
        alloc_victim(5, victim_line(3), 1'b1, 1'b0, 1'b0);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        repeat (8) @(negedge clk);
        mshr_busy[2] = 1'b1;
        mshr_line[2] = victim_line(3);
        mshr_beat[2] = 1'b1;
        mshr_beats[2] = 0;
        mshr_data[2] = latest_data[victim_line(3)];
        mshr_poison[2] = latest_poison[victim_line(3)];
        ms_ar_valid = 1'b1;
        ms_ar_idx = MSHR_W'(2);
        ms_ar_addr = victim_line(3);
        ms_ar_beat = 1'b1;
        read_charge(2);
        @(posedge clk);
        check(wb_ar_ready, "read request taken");
        @(negedge clk);
        ms_ar_valid = 1'b0;
        repeat (10) @(negedge clk);
        check(!mshr_busy[2], "forwarded read finished while memory held AW");
        ready_pct   = 100;
        w_ready_pct = 100;
        wait_quiet(300);
        check(reads_done == reads_before, "forwarded read issued no AR");
      end

      // Lookup way mask names the way of each WriteGo entry in the set
      $display("wb: lookup way mask of WriteGo entries");
      begin
        wgo_t g;
        int   way;
        g.idx = 6;
        g.core = 1 % P_CORES;
        g.line = LINE_W'(WRITEGO_BASE + 6);
        g.data = random_line();
        g.poison = 2'b00;
        g.beat = 0;
        g.due = cycle + 12;
        way = $urandom_range(P_WAYS - 1);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b1;
        tp_wb_alloc_idx = WB_W'(6);
        tp_wb_alloc_kind = 1'b1;
        tp_wb_alloc_addr = g.line;
        tp_wb_alloc_way = WAY_W'(way);
        tp_wb_alloc_core = CORE_W'(g.core);
        tp_wb_alloc_need_data = 1'b0;
        tp_wb_alloc_need_snoop = 1'b0;
        {tp_wb_alloc_part, tp_wb_alloc_none, tp_wb_alloc_debit} = {PART_W'($urandom), 2'b10};
        ents[6].used = 1'b1;
        ents[6].writego = 1'b1;
        wgo_list.push_back(g);
        wgo_expect[6] = g;
        writegos_issued++;
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        tp_lk_addr_p1 = g.line + (LINE_W'(1) << $clog2(P_SETS));
        @(posedge clk);
        @(negedge clk);
        check(wb_lk_wmask_p2 == (P_WAYS'(1) << way), $sformatf(
              "WriteGo entry of way %0d: lookup way mask %b", way, wb_lk_wmask_p2));
        tp_lk_addr_p1 = g.line ^ LINE_W'(1);
        @(posedge clk);
        @(negedge clk);
        check(wb_lk_wmask_p2 == '0, "lookup in another set: empty way mask");
        tp_lk_addr_p1 = '0;
        wait_quiet(300);
      end

      // A read held behind a write's B lets a read of another line pass
      $display("wb: read waiting for B does not block other reads");
      begin
        b_hold = 1'b1;
        @(negedge clk);
        alloc_victim(4, victim_line(4), 1'b1, 1'b0, 1'b0);
        @(negedge clk);
        tp_wb_alloc_valid = 1'b0;
        repeat (20) @(negedge clk);
        begin
          bit block;
          bit fwd;
          look_up(victim_line(4), block, fwd);
          check(fwd, "line written and awaiting B is forwarded");
        end
        start_read(4, victim_line(4), 1'b0);
        repeat (3) @(negedge clk);
        start_read(5, victim_line(5), 1'b1);
        repeat (60) @(negedge clk);
        check(mshr_busy[4], "read of a line awaiting B waits");
        check(!mshr_busy[5], "read of another line passes it");
        b_hold = 1'b0;
        wait_quiet(300);
      end

      // Six dirty victims at once with WREADY always high must stream one beat per cycle
      $display("wb: W throughput with WREADY always high");
      begin
        int beats_before;
        int beats;
        int span;
        beats_before  = w_beats;
        w_first_cycle = -1;
        @(negedge clk);
        for (int k = 0; k < 6; k++) begin
          alloc_victim(k, victim_line(6 + k), 1'b1, 1'b0, 1'b0);
          @(negedge clk);
        end
        tp_wb_alloc_valid = 1'b0;
        wait_quiet(300);
        beats = w_beats - beats_before;
        span  = w_last_cycle - w_first_cycle + 1;
        $display("wb: %0d W beats in %0d cycles", beats, span);
        check(beats == 12, "six lines give twelve W beats");
        check(span == beats, $sformatf(
              "W takes one beat per cycle (%0d beats in %0d cycles)", beats, span));
      end

      // Random WREADY alone, every beat checked against the AW order
      $display("wb: random WREADY backpressure");
      begin
        int writes_before;
        writes_before = writes_done;
        for (int round = 0; round < 4; round++) begin
          w_ready_pct = 20 + 20 * round;
          @(negedge clk);
          for (int k = 0; k < 6; k++) begin
            alloc_victim(k, victim_line((k + 2 * round) % VICTIM_LINES), 1'b1, 1'b0, 1'b0);
            arrivals[$].due = cycle + 3 + ($urandom % 4);
            @(negedge clk);
          end
          tp_wb_alloc_valid = 1'b0;
          wait_quiet(600);
        end
        w_ready_pct = 100;
        check(writes_done - writes_before == 24, "every line written under WREADY backpressure");
        check(w_expect.size() == 0, "every expected W beat sent");
      end

    end

    // Random traffic with backpressure everywhere
    $display("wb: random traffic");
    ready_pct = 60;
    w_ready_pct = 60;
    r_gap_pct = 30;
    lat_max = 40;
    fb_ready_pct = 70;
    wd_ready_pct = 60;
    alloc_pct = 40;
    read_pct = 30;
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    $display("wb: reset in the middle of traffic");
    reset_mid_traffic();
    repeat (3000) @(posedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    tp_wb_alloc_valid = 1'b0;
    wait_quiet(3000);
    foreach (exp_writes[l]) check(exp_writes[l].size() == 0, "every dirty victim written");
    check(wgo_expect.size() == 0, "every WriteBack data op sent");
    $display("wb: %0d victims, %0d WriteGo entries, %0d reads, %0d memory reads, %0d writes",
             victims_issued, writegos_issued, reads_issued, reads_done, writes_done);
    $display("wb: %0d AR and %0d AW handshakes checked for their charge fields", ar_charges,
             aw_charges);
    check(pf_reads > 0, "no prefetch read reached AR");
    $display("wb: %0d prefetch reads counted at their AR handshake", pf_reads);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL");
    $finish;
  end

  // Stop a hung run
  initial begin
    #100000;
    $fatal(1, "FAIL: timeout");
  end

endmodule
