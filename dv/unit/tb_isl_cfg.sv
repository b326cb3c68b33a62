// Configuration block unit testbench

module tb_isl_cfg;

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

  reg clk;
  reg rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [REG_ADDR_W-1:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [GEN_W-1:0] cf_gen;
  wire [PARTS*P_WAYS-1:0] cf_masks;
  wire [P_WAYS-1:0] cf_pinned;
  wire [WINDOWS*PAGE_W-1:0] cf_win_base;
  wire [WINDOWS*PAGE_W-1:0] cf_win_limit;
  wire [WINDOWS-1:0] cf_win_en;
  wire [PARTS-1:0] cf_bw_en;
  wire [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  wire [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  wire [PF_REGIONS-1:0] cf_pf_en;
  wire [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  wire [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  wire [PF_DIST_W-1:0] cf_pf_dist;
  reg [P_SLICES*GEN_W-1:0] tp_gen;
  reg [P_SLICES*WINDOWS*WIN_ST_W-1:0] wc_win_state;
  reg [P_SLICES-1:0] sl_err_valid;
  reg [P_SLICES*3-1:0] sl_err_kind;
  reg [P_SLICES*LINE_W-1:0] sl_err_addr;
  reg [P_SLICES*16-1:0] sl_err_info;
  reg [P_SLICES*ERR_MORE_W-1:0] sl_err_more;
  reg [P_SLICES*ERR_MORE_W-1:0] sl_err_drops;
  reg [P_SLICES*PARTS-1:0] tp_occ_inc;
  reg [P_SLICES*PARTS-1:0] tp_occ_dec;
  reg [P_SLICES-1:0] of_cnt_offer;
  reg [P_SLICES-1:0] of_cnt_accept;
  reg [P_SLICES-1:0] of_cnt_skip;
  reg [P_SLICES*PARTS-1:0] bw_hold;
  reg [P_SLICES*PARTS*BW_MON_W-1:0] bw_mon_part;
  reg [P_SLICES*BW_MON_W-1:0] bw_mon_none;
  reg pf_cnt_issue;
  reg [P_SLICES*PF_DROP_W-1:0] sl_pf_drop;
  reg [P_SLICES-1:0] sl_pf_read;
  reg [P_SLICES-1:0] sl_pf_late;
  reg xb_err_valid;
  reg [2:0] xb_err_kind;
  reg [SLICE_W-1:0] xb_err_slice;
  reg [15:0] xb_err_info;
  reg xb_err_many;
  wire cf_mnt_start;
  wire [MNT_OP_W-1:0] cf_mnt_op;
  wire cf_mnt_range;
  wire [SLICE_W-1:0] cf_mnt_slice;
  wire [SET_W-1:0] cf_mnt_set;
  wire [WAY_W-1:0] cf_mnt_way;
  wire [PAGE_W-1:0] cf_mnt_base;
  wire [PAGE_W-1:0] cf_mnt_limit;
  reg mt_busy;
  reg mt_done;
  reg mt_err;

  // Second block with three slices, for a SLICE field beyond the slices
  localparam SMALL_SLICES = 3;
  reg psel_small;
  wire [31:0] prdata_small;
  wire pready_small;
  wire pslverr_small;
  wire cf_mnt_start_small;

  isl_cfg #(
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
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .cf_gen       (cf_gen),
      .cf_masks     (cf_masks),
      .cf_pinned    (cf_pinned),
      .cf_win_base  (cf_win_base),
      .cf_win_limit (cf_win_limit),
      .cf_win_en    (cf_win_en),
      .cf_bw_en     (cf_bw_en),
      .cf_bw_rate   (cf_bw_rate),
      .cf_bw_burst  (cf_bw_burst),
      .cf_pf_en     (cf_pf_en),
      .cf_pf_base   (cf_pf_base),
      .cf_pf_limit  (cf_pf_limit),
      .cf_pf_dist   (cf_pf_dist),
      .tp_gen       (tp_gen),
      .wc_win_state (wc_win_state),
      .sl_err_valid (sl_err_valid),
      .sl_err_kind  (sl_err_kind),
      .sl_err_addr  (sl_err_addr),
      .sl_err_info  (sl_err_info),
      .sl_err_more  (sl_err_more),
      .sl_err_drops (sl_err_drops),
      .tp_occ_inc   (tp_occ_inc),
      .tp_occ_dec   (tp_occ_dec),
      .of_cnt_offer (of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip  (of_cnt_skip),
      .bw_hold      (bw_hold),
      .bw_mon_part  (bw_mon_part),
      .bw_mon_none  (bw_mon_none),
      .pf_cnt_issue (pf_cnt_issue),
      .sl_pf_drop   (sl_pf_drop),
      .sl_pf_read   (sl_pf_read),
      .sl_pf_late   (sl_pf_late),
      .xb_err_valid (xb_err_valid),
      .xb_err_kind  (xb_err_kind),
      .xb_err_slice (xb_err_slice),
      .xb_err_info  (xb_err_info),
      .xb_err_many  (xb_err_many),
      .cf_mnt_start (cf_mnt_start),
      .cf_mnt_op    (cf_mnt_op),
      .cf_mnt_range (cf_mnt_range),
      .cf_mnt_slice (cf_mnt_slice),
      .cf_mnt_set   (cf_mnt_set),
      .cf_mnt_way   (cf_mnt_way),
      .cf_mnt_base  (cf_mnt_base),
      .cf_mnt_limit (cf_mnt_limit),
      .mt_busy      (mt_busy),
      .mt_done      (mt_done),
      .mt_err       (mt_err)
  );

  // Outputs of the second block that the tests do not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire small_irq;
  wire [GEN_W-1:0] small_gen;
  wire [PARTS*P_WAYS-1:0] small_masks;
  wire [P_WAYS-1:0] small_pinned;
  wire [WINDOWS*PAGE_W-1:0] small_win_base;
  wire [WINDOWS*PAGE_W-1:0] small_win_limit;
  wire [WINDOWS-1:0] small_win_en;
  wire [PARTS-1:0] small_bw_en;
  wire [PARTS*BW_RATE_W-1:0] small_bw_rate;
  wire [PARTS*BW_BURST_W-1:0] small_bw_burst;
  wire [PF_REGIONS-1:0] small_pf_en;
  wire [PF_REGIONS*PAGE_W-1:0] small_pf_base;
  wire [PF_REGIONS*PAGE_W-1:0] small_pf_limit;
  wire [PF_DIST_W-1:0] small_pf_dist;
  wire [MNT_OP_W-1:0] small_mnt_op;
  wire small_mnt_range;
  wire [1:0] small_mnt_slice;
  wire [SET_W-1:0] small_mnt_set;
  wire [WAY_W-1:0] small_mnt_way;
  wire [PAGE_W-1:0] small_mnt_base;
  wire [PAGE_W-1:0] small_mnt_limit;
  /* verilator lint_on UNUSEDSIGNAL */

  isl_cfg #(
      .P_CORES (P_CORES),
      .P_SLICES(SMALL_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) dut_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel_small),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata_small),
      .pready       (pready_small),
      .pslverr      (pslverr_small),
      .irq          (small_irq),
      .cf_gen       (small_gen),
      .cf_masks     (small_masks),
      .cf_pinned    (small_pinned),
      .cf_win_base  (small_win_base),
      .cf_win_limit (small_win_limit),
      .cf_win_en    (small_win_en),
      .cf_bw_en     (small_bw_en),
      .cf_bw_rate   (small_bw_rate),
      .cf_bw_burst  (small_bw_burst),
      .cf_pf_en     (small_pf_en),
      .cf_pf_base   (small_pf_base),
      .cf_pf_limit  (small_pf_limit),
      .cf_pf_dist   (small_pf_dist),
      .tp_gen       ('0),
      .wc_win_state ('0),
      .sl_err_valid ('0),
      .sl_err_kind  ('0),
      .sl_err_addr  ('0),
      .sl_err_info  ('0),
      .sl_err_more  ('0),
      .sl_err_drops ('0),
      .tp_occ_inc   ('0),
      .tp_occ_dec   ('0),
      .of_cnt_offer ('0),
      .of_cnt_accept('0),
      .of_cnt_skip  ('0),
      .bw_hold      ('0),
      .bw_mon_part  ('0),
      .bw_mon_none  ('0),
      .pf_cnt_issue (1'b0),
      .sl_pf_drop   ('0),
      .sl_pf_read   ('0),
      .sl_pf_late   ('0),
      .xb_err_valid (1'b0),
      .xb_err_kind  (3'd0),
      .xb_err_slice ('0),
      .xb_err_info  (16'd0),
      .xb_err_many  (1'b0),
      .cf_mnt_start (cf_mnt_start_small),
      .cf_mnt_op    (small_mnt_op),
      .cf_mnt_range (small_mnt_range),
      .cf_mnt_slice (small_mnt_slice),
      .cf_mnt_set   (small_mnt_set),
      .cf_mnt_way   (small_mnt_way),
      .cf_mnt_base  (small_mnt_base),
      .cf_mnt_limit (small_mnt_limit),
      .mt_busy      (1'b0),
      .mt_done      (1'b0),
      .mt_err       (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer passed;
  integer failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $error("tb_isl_cfg: %s", what);
    end
  endtask

  // APB transfers, to the small block while use_small is set
  bit use_small;

  task automatic apb(input bit write, input [REG_ADDR_W-1:0] addr, input [31:0] data,
                     input [3:0] strb, output [31:0] rdata, output bit err);
    @(negedge clk);
    psel = !use_small;
    psel_small = use_small;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!(use_small ? pready_small : pready)) @(posedge clk);
    rdata = use_small ? prdata_small : prdata;
    err   = use_small ? pslverr_small : pslverr;
    @(negedge clk);
    psel = 1'b0;
    psel_small = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input [REG_ADDR_W-1:0] addr, input [31:0] data, input bit want_err,
                           input string what);
    reg [31:0] unused;
    bit err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    check(err == want_err, $sformatf("%s: PSLVERR %0b, expected %0b", what, err, want_err));
  endtask

  task automatic read_reg(input [REG_ADDR_W-1:0] addr, input [31:0] want, input string what);
    reg [31:0] data;
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    check(!err, $sformatf("%s: unexpected PSLVERR", what));
    check(data == want, $sformatf("%s: read %08h, expected %08h", what, data, want));
  endtask

  task automatic read_err(input [REG_ADDR_W-1:0] addr, input string what);
    reg [31:0] data;
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    check(err, $sformatf("%s: PSLVERR expected", what));
  endtask

  // Slice error event, one cycle
  task automatic error_event(input [P_SLICES-1:0] slices, input [2:0] kind, input [LINE_W-1:0] addr,
                             input [15:0] info);
    integer slice;
    @(negedge clk);
    sl_err_valid = slices;
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      sl_err_kind[slice*3+:3] = kind;
      sl_err_addr[slice*LINE_W+:LINE_W] = addr + slice;
      sl_err_info[slice*16+:16] = info + slice;
    end
    @(negedge clk);
    sl_err_valid = '0;
    repeat (3) @(negedge clk);
  endtask

  // Expected log word from the register map
  function automatic [31:0] log_info(input [LINE_W-1:0] line, input integer slice, input [2:0] kind,
                                     input [15:0] info, input bit overflow);
    reg [35:0] line_ext;
    line_ext = 36'(line);
    return {1'b1, overflow, 3'b000, kind, 2'b00, 2'(slice), line_ext[35:32], info};
  endfunction

  // Crossbar protocol event, with a slice PROTO event in the same cycle when asked
  task automatic xbar_event(input [2:0] kind, input integer slice, input [15:0] info,
                            input bit many, input bit with_slice);
    @(negedge clk);
    xb_err_valid = 1'b1;
    xb_err_kind  = kind;
    xb_err_slice = SLICE_W'(slice);
    xb_err_info  = info;
    xb_err_many  = many;
    if (with_slice) begin
      sl_err_valid = '0;
      sl_err_valid[2] = 1'b1;
      sl_err_kind[2*3+:3] = ERR_PROTO[2:0];
      sl_err_info[2*16+:16] = 16'h2222;
    end
    @(negedge clk);
    xb_err_valid = 1'b0;
    xb_err_many  = 1'b0;
    sl_err_valid = '0;
    repeat (3) @(negedge clk);
  endtask

  // Merge partial writes into each page register and read it back
  task automatic page_strobes();
    reg [REG_ADDR_W-1:0] regs[6];
    reg [31:0] page_mask;
    reg [31:0] held;
    reg [31:0] data;
    reg [31:0] unused;
    reg [3:0] strb;
    bit err;
    regs = '{
        REG_SHADOW_WIN0_BASE,
        REG_SHADOW_WIN0_LIMIT,
        REG_SHADOW_WIN1_BASE,
        REG_SHADOW_WIN1_LIMIT,
        REG_MNT_BASE,
        REG_MNT_LIMIT
    };
    page_mask = 32'((64'd1 << PAGE_W) - 1);
    for (int r = 0; r < 6; r = r + 1) begin
      reg [31:0] prior;
      apb(1'b0, regs[r], 32'd0, 4'h0, prior, err);
      held = $urandom & page_mask;
      write_reg(regs[r], held, 1'b0, $sformatf("page register %03h", regs[r]));
      for (int i = 0; i < 4; i = i + 1) begin
        strb = (i == 0) ? 4'b0010 : (i == 1) ? 4'b1001 : 4'($urandom);
        data = $urandom;
        apb(1'b1, regs[r], data, strb, unused, err);
        check(!err, $sformatf("page register %03h strobes %b: PSLVERR", regs[r], strb));
        for (int b = 0; b < 4; b = b + 1) if (strb[b]) held[b*8+:8] = data[b*8+:8];
        held = held & page_mask;
        read_reg(regs[r], held, $sformatf("page register %03h after strobes %b", regs[r], strb));
      end
      write_reg(regs[r], prior, 1'b0, $sformatf("page register %03h restored", regs[r]));
    end
  endtask

  // Set every slice's state of window w
  task automatic set_win_state(input integer win, input [WIN_ST_W-1:0] state);
    integer slice;
    for (slice = 0; slice < P_SLICES; slice = slice + 1)
      wc_win_state[(slice*WINDOWS+win)*WIN_ST_W+:WIN_ST_W] = state;
  endtask

  task automatic window_commits();
    reg [31:0] busy_word;
    write_reg(REG_SHADOW_WIN0_BASE, 32'h0000_0100, 1'b0, "window 0 base");
    write_reg(REG_SHADOW_WIN0_LIMIT, 32'h0000_0103, 1'b0, "window 0 limit");
    write_reg(REG_SHADOW_WIN_EN, 32'd1, 1'b0, "enable window 0 in shadow");
    write_reg(REG_COMMIT, 32'd1, 1'b0, "commit enabling window 0");
    check(cf_win_en == 2'b01 && cf_win_base[0+:PAGE_W] == PAGE_W'(32'h100), "window 0 committed");
    read_reg(REG_WIN0_BASE, 32'h0000_0100, "committed window 0 base");
    read_reg(REG_WIN0_LIMIT, 32'h0000_0103, "committed window 0 limit");
    read_reg(REG_WIN1_LIMIT, 32'd0, "committed window 1 limit");
    read_reg(REG_WIN_EN, 32'd1, "committed window enables");
    read_reg(REG_SHADOW_WIN1_LIMIT, 32'd0, "shadow window 1 limit");
    write_reg(REG_WIN_EN, 32'd0, 1'b1, "write to committed window enables");
    read_reg(REG_MNT_STATUS, 32'd1, "busy until the slices reach the enable");
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit refused while no slice has started opening");
    set_win_state(0, WIN_OPENING);
    wc_win_state[0+:WIN_ST_W] = WIN_OPEN;
    read_reg(REG_MNT_STATUS, 32'd1, "busy while a slice is opening");
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit refused while a window opens");
    write_reg(REG_MNT_CTRL, 32'h0000_0013, 1'b1, "maintenance start refused while a window opens");
    set_win_state(0, WIN_OPEN);
    read_reg(REG_MNT_STATUS, 32'd0, "idle once every slice is open");

    // Moving an enabled window is refused, closing it is accepted
    write_reg(REG_SHADOW_WIN0_LIMIT, 32'h0000_0104, 1'b0, "window 0 limit moved in shadow");
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit moving an enabled window");
    write_reg(REG_SHADOW_WIN0_LIMIT, 32'h0000_0103, 1'b0, "window 0 limit back");
    write_reg(REG_SHADOW_WIN_EN, 32'd0, 1'b0, "disable window 0 in shadow");
    write_reg(REG_COMMIT, 32'd1, 1'b0, "commit closing window 0");
    check(cf_win_en == 2'b00, "window 0 disabled");
    read_reg(REG_MNT_STATUS, 32'd1, "busy until the slices close");
    set_win_state(0, WIN_CLOSING);
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit refused while a window closes");
    set_win_state(0, WIN_CLOSED);
    busy_word = 32'd0;
    read_reg(REG_MNT_STATUS, busy_word, "idle once every slice is closed");
    write_reg(REG_COMMIT, 32'd1, 1'b0, "commit after the close");
    tp_gen = {P_SLICES{cf_gen}};
  endtask

  // Engine model: BUSY for a few cycles after a start, then DONE with or without ERROR
  task automatic run_engine(input bit with_err);
    while (!cf_mnt_start) @(negedge clk);
    @(negedge clk);
    mt_busy = 1'b1;
    repeat (6) @(negedge clk);
    mt_busy = 1'b0;
    mt_done = 1'b1;
    mt_err  = with_err;
    @(negedge clk);
    mt_done = 1'b0;
    mt_err  = 1'b0;
  endtask

  task automatic maintenance();
    reg [31:0] data;
    bit err;
    bit seen_start;

    // Accepted start, fields to the engine
    write_reg(REG_MNT_SET, 32'h0005_0123, 1'b0, "maintenance set and way");
    write_reg(REG_MNT_BASE, 32'h0000_0040, 1'b0, "maintenance base");
    write_reg(REG_MNT_LIMIT, 32'h0000_0047, 1'b0, "maintenance limit");
    fork
      apb(1'b1, REG_MNT_CTRL, 32'h0000_0307, 4'hF, data, err);
      begin
        seen_start = 1'b0;
        repeat (4) begin
          @(posedge clk);
          #1;
          if (cf_mnt_start) begin
            seen_start = 1'b1;
            check(
                cf_mnt_op == MNT_INVALIDATE && !cf_mnt_range && cf_mnt_slice == SLICE_W'(3) &&
                  cf_mnt_set == SET_W'(32'h123) && cf_mnt_way == WAY_W'(5) &&
                  cf_mnt_base == PAGE_W'(32'h40) && cf_mnt_limit == PAGE_W'(32'h47),
                "maintenance fields with the start pulse");
          end
        end
      end
    join
    check(!err && seen_start, "set-way INVALIDATE on slice 3 started");
    read_reg(REG_MNT_CTRL, 32'h0000_0306, "START reads 0");
    mt_busy = 1'b1;
    read_reg(REG_MNT_STATUS, 32'd1, "BUSY while the engine runs");
    write_reg(REG_MNT_CTRL, 32'h0000_0013, 1'b1, "start refused while busy");
    read_reg(REG_MNT_CTRL, 32'h0000_0306, "fields unchanged after a refused start");
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit refused while maintenance runs");
    @(negedge clk);
    mt_busy = 1'b0;
    mt_done = 1'b1;
    @(negedge clk);
    mt_done = 1'b0;
    read_reg(REG_MNT_STATUS, 32'd2, "DONE after the operation");

    // Refused starts
    write_reg(REG_MNT_CTRL, 32'h0000_0011, 1'b1, "start with OP 0");
    write_reg(REG_MNT_CTRL, 32'h0000_0019, 1'b1, "start with the sweep OP");
    write_reg(REG_MNT_CTRL, 32'h0000_001F, 1'b1, "start with OP 7");
    read_reg(REG_MNT_CTRL, 32'h0000_0306, "fields unchanged after refused starts");

    // Interrupt on DONE only when enabled
    write_reg(REG_ERR_ENABLE, 32'h0000_0000, 1'b0, "error interrupts off");
    repeat (2) @(negedge clk);
    check(!irq, "no interrupt for DONE while its enable is clear");
    read_reg(REG_ERR_ENABLE, 32'd0, "DONE enable clear");
    apb(1'b1, REG_ERR_ENABLE, 32'h0000_0100, 4'b0001, data, err);
    read_reg(REG_ERR_ENABLE, 32'd0, "DONE enable needs byte 1");
    write_reg(REG_ERR_ENABLE, 32'h0000_0100, 1'b0, "DONE interrupt on");
    read_reg(REG_ERR_ENABLE, 32'h0000_0100, "DONE enable set");
    repeat (2) @(negedge clk);
    check(irq, "interrupt for DONE");
    write_reg(REG_MNT_STATUS, 32'd2, 1'b0, "clear DONE");
    read_reg(REG_MNT_STATUS, 32'd0, "DONE cleared");
    repeat (2) @(negedge clk);
    check(!irq, "interrupt cleared with DONE");

    // Range operation that ends with an error
    fork
      write_reg(REG_MNT_CTRL, 32'h0000_0013, 1'b0, "range CLEAN started");
      run_engine(1'b1);
    join
    read_reg(REG_MNT_STATUS, 32'd6, "DONE and ERROR");
    check(cf_mnt_range && cf_mnt_op == MNT_CLEAN, "range CLEAN fields");
    write_reg(REG_MNT_STATUS, 32'd4, 1'b0, "clear ERROR alone");
    read_reg(REG_MNT_STATUS, 32'd2, "DONE kept");
    write_reg(REG_MNT_STATUS, 32'd2, 1'b0, "clear DONE");
    write_reg(REG_ERR_ENABLE, 32'h0000_0000, 1'b0, "every interrupt off again");

    // A SLICE beyond the slices is refused, and ignored for a range operation
    use_small = 1'b1;
    write_reg(REG_MNT_CTRL, 32'h0000_0307, 1'b1, "start on slice 3 of three");
    check(!cf_mnt_start_small, "no start pulse for a refused start");
    write_reg(REG_MNT_CTRL, 32'h0000_0207, 1'b0, "start on slice 2 of three");
    repeat (2) @(negedge clk);
    write_reg(REG_MNT_CTRL, 32'h0000_0300, 1'b0, "SLICE 3 stored without START");
    apb(1'b1, REG_MNT_CTRL, 32'h0000_0007, 4'b0001, data, err);
    check(err, "start with the stored SLICE 3 refused");
    write_reg(REG_MNT_CTRL, 32'h0000_0017, 1'b0, "range start with SLICE 3 stored");
    use_small = 1'b0;
  endtask

  // An operation ends in the setup cycle of a write that clears DONE and ERROR (offset -1), in
  // its access cycle (0) or in the cycle after (1). From the access cycle on, the end wins.
  // Write a register a fixed number of cycles into a race, without wait states
  task automatic race_write(input integer lead, input [REG_ADDR_W-1:0] addr, input [31:0] data,
                            input [3:0] strb, input string what);
    @(negedge clk);
    repeat (lead) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, $sformatf("%s: write not accepted", what));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic done_clear_race(input integer offset);
    reg [31:0] status_word;
    bit read_error;
    string what;
    what = $sformatf("operation ending at offset %0d from the clear of DONE", offset);
    fork
      race_write(0, REG_MNT_STATUS, 32'h0000_0006, 4'hF, what);
      begin
        @(negedge clk);
        repeat (1 + offset) @(negedge clk);
        mt_done = 1'b1;
        mt_err  = 1'b1;
        @(negedge clk);
        mt_done = 1'b0;
        mt_err  = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    apb(1'b0, REG_MNT_STATUS, 32'd0, 4'h0, status_word, read_error);
    check(!read_error && status_word == ((offset >= 0) ? 32'd6 : 32'd0), $sformatf(
          "%s: MNT_STATUS %h", what, status_word));
    write_reg(REG_MNT_STATUS, 32'h0000_0006, 1'b0, "clear DONE and ERROR after the race");
  endtask

  // APB read set up in the current cycle, called just after a falling edge
  task automatic read_now(input [REG_ADDR_W-1:0] addr, output [31:0] rdata);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, $sformatf("read of %h has a wait state or an error", addr));
    rdata = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Log registers of each status bit
  function automatic [REG_ADDR_W-1:0] log_info_reg(input integer status_bit);
    case (status_bit)
      ERR_CORR: return REG_ERR_CORR_COUNT;
      ERR_UNCORR: return REG_ERR_UNCORR_INFO;
      ERR_MEM_READ, ERR_MEM_WRITE: return REG_ERR_MEM_INFO;
      ERR_PARITY: return REG_ERR_PARITY_INFO;
      default: return REG_ERR_PROTO_INFO;
    endcase
  endfunction

  function automatic [REG_ADDR_W-1:0] log_addr_reg(input integer status_bit);
    case (status_bit)
      ERR_CORR: return REG_ERR_CORR_ADDR;
      ERR_UNCORR: return REG_ERR_UNCORR_ADDR;
      ERR_MEM_READ, ERR_MEM_WRITE: return REG_ERR_MEM_ADDR;
      default: return REG_ERR_PARITY_ADDR;
    endcase
  endfunction

  // Log word of a first event, with the count for CORR and no line bits for PROTO
  function automatic [31:0] first_log(input integer status_bit, input [LINE_W-1:0] addr,
                                      input integer slice, input [15:0] info, input [15:0] count);
    reg [31:0] word;
    word = log_info(addr, slice, 3'(status_bit), status_bit == ERR_CORR ? count : info, 1'b0);
    if (status_bit == ERR_PROTO) word[19:16] = 4'd0;
    return word;
  endfunction

  // Drive one event from one slice in the current cycle
  task automatic slice_event_now(input integer slice, input integer status_bit,
                                 input [LINE_W-1:0] addr, input [15:0] info);
    sl_err_valid = '0;
    sl_err_valid[slice] = 1'b1;
    sl_err_kind[slice*3+:3] = 3'(status_bit);
    sl_err_addr[slice*LINE_W+:LINE_W] = addr;
    sl_err_info[slice*16+:16] = info;
    @(negedge clk);
    sl_err_valid = '0;
  endtask

  // One slice event against reads of ERR_STATUS and the log, and irq.
  // With the event in cycle 0, ERR_STATUS and the log hold it from cycle 2 and irq rises in
  // cycle 3. A read with its setup phase in cycle 0 must miss it and one set up in cycle 2 must
  // see it, whichever phase the read data is taken in.
  task automatic event_timing(input integer status_bit, input integer slice, input bit enabled,
                              input bit log_first);
    reg [LINE_W-1:0] addr;
    reg [15:0] info;
    reg [31:0] early;
    reg [31:0] late;
    reg [31:0] want;
    reg [31:0] mask;
    integer irq_cycle;
    string what;
    what = $sformatf("event %0d from slice %0d, irq %s", status_bit, slice, enabled ? "on" : "off");
    addr = LINE_W'(36'hA_5A00_0000) + LINE_W'(status_bit * 64 + slice);
    info = 16'hC100 + 16'(status_bit * 16 + slice);
    mask = 32'd1 << status_bit;
    write_reg(REG_ERR_ENABLE, enabled ? mask : (32'h3F & ~mask), 1'b0, "interrupt enables");
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    @(negedge clk);
    check(!irq, $sformatf("%s: irq high before the event", what));
    irq_cycle = -1;
    fork
      begin
        @(negedge clk);
        slice_event_now(slice, status_bit, addr, info);
      end
      begin
        @(negedge clk);
        read_now(log_first ? log_info_reg(status_bit) : REG_ERR_STATUS, early);
        read_now(log_first ? REG_ERR_STATUS : log_info_reg(status_bit), late);
      end
      begin
        @(negedge clk);
        for (int cyc = 1; cyc <= 12; cyc++) begin
          @(negedge clk);
          if (irq && irq_cycle < 0) irq_cycle = cyc;
        end
      end
    join
    want = first_log(status_bit, addr, slice, info, 16'd1);
    if (log_first) begin
      check(!early[31], $sformatf("%s: log valid in cycle 1 (%h)", what, early));
      check(late[5:0] == mask[5:0], $sformatf("%s: ERR_STATUS %h in cycle 3", what, late));
    end else begin
      check(early[5:0] == 6'd0, $sformatf("%s: ERR_STATUS %h in cycle 1", what, early));
      check(late == want, $sformatf("%s: log %h in cycle 3, expected %h", what, late, want));
    end
    if (enabled)
      check(irq_cycle == 3, $sformatf("%s: irq rose in cycle %0d, expected 3", what, irq_cycle));
    else check(irq_cycle < 0, $sformatf("%s: irq rose in cycle %0d", what, irq_cycle));
    read_reg(REG_ERR_STATUS, mask, $sformatf("%s: status kept", what));
    if (status_bit != ERR_PROTO)
      read_reg(log_addr_reg(status_bit), addr[31:0], $sformatf("%s: log address", what));
    check(irq == enabled, $sformatf("%s: irq level %0b with the status set", what, irq));
  endtask

  // A W1C clear of one status bit with its setup phase in cycle 4 and access phase in cycle 5,
  // and a new event from slice 1 in cycle 5 + offset. An event from cycle 4 on reaches the
  // status register at the edge that applies the clear or later, so it wins and is the first
  // event of the re-armed log. An event up to cycle 2 is in ERR_STATUS before the clear and is
  // cleared. Cycle 3 depends on the phase that applies the write, so the bit and the log must
  // only agree.
  task automatic clear_race(input integer status_bit, input integer offset);
    reg [LINE_W-1:0] old_addr;
    reg [LINE_W-1:0] new_addr;
    reg [31:0] status_word;
    reg [31:0] log_word;
    reg [31:0] old_log;
    reg [31:0] new_log;
    bit read_error;
    bit want_set;
    string what;
    what = $sformatf("event %0d at offset %0d from its clear", status_bit, offset);
    old_addr = LINE_W'(36'h7_1000_0040);
    new_addr = LINE_W'(36'h2_0777_0300) + LINE_W'(offset + 8);
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    error_event(4'b0001, 3'(status_bit), old_addr, 16'h0A0A);
    fork
      race_write(4, REG_ERR_STATUS, 32'd1 << status_bit, 4'hF, what);
      begin
        @(negedge clk);
        repeat (5 + offset) @(negedge clk);
        slice_event_now(1, status_bit, new_addr, 16'h5B5B);
      end
    join
    repeat (4) @(negedge clk);
    apb(1'b0, REG_ERR_STATUS, 32'd0, 4'h0, status_word, read_error);
    apb(1'b0, log_info_reg(status_bit), 32'd0, 4'h0, log_word, read_error);
    old_log  = first_log(status_bit, old_addr, 0, 16'h0A0A, 16'd0) & 32'h3FFF_FFFF;
    new_log  = first_log(status_bit, new_addr, 1, 16'h5B5B, 16'd1);
    want_set = (offset >= -1);
    if (offset == -2) begin
      want_set = status_word[status_bit];
      $display("tb_isl_cfg: %s: the clear %s", what, want_set ? "loses" : "wins");
    end
    check(status_word[5:0] == (want_set ? 6'(1 << status_bit) : 6'd0), $sformatf(
          "%s: ERR_STATUS %h", what, status_word));
    check(log_word == (want_set ? new_log : old_log), $sformatf(
          "%s: log %h, expected %h", what, log_word, want_set ? new_log : old_log));
    if (want_set && status_bit != ERR_PROTO)
      read_reg(log_addr_reg(status_bit), new_addr[31:0], $sformatf("%s: log address", what));
  endtask

  // Corrected events from a set of slices for a number of cycles
  task automatic corr_burst(input [P_SLICES-1:0] slices, input integer cycles);
    integer slice;
    @(negedge clk);
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      sl_err_kind[slice*3+:3] = ERR_CORR[2:0];
      sl_err_addr[slice*LINE_W+:LINE_W] = LINE_W'(36'h0_00C0_0000) + LINE_W'(slice);
      sl_err_info[slice*16+:16] = 16'd0;
    end
    sl_err_valid = slices;
    repeat (cycles) @(negedge clk);
    sl_err_valid = '0;
    repeat (3) @(negedge clk);
  endtask

  // One slice event that carries further events of its kind
  task automatic merged_event(input integer slice, input integer status_bit,
                              input [LINE_W-1:0] addr, input [15:0] info,
                              input [ERR_MORE_W-1:0] more);
    @(negedge clk);
    sl_err_valid = '0;
    sl_err_valid[slice] = 1'b1;
    sl_err_kind[slice*3+:3] = 3'(status_bit);
    sl_err_addr[slice*LINE_W+:LINE_W] = addr;
    sl_err_info[slice*16+:16] = info;
    sl_err_more[slice*ERR_MORE_W+:ERR_MORE_W] = more;
    @(negedge clk);
    sl_err_valid = '0;
    sl_err_more  = '0;
    repeat (3) @(negedge clk);
  endtask

  // Further events add to the count and set OVERFLOW, and the event they came with is logged
  task automatic merged_events();
    reg [LINE_W-1:0] addr;
    addr = LINE_W'(36'h3_0000_0140);
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    merged_event(2, ERR_CORR, addr, 16'd0, 3'd3);
    read_reg(REG_ERR_CORR_COUNT, log_info(addr, 2, ERR_CORR[2:0], 16'd4, 1'b1),
             "corrected event with three more counts four and sets overflow");
    read_reg(REG_ERR_CORR_ADDR, addr[31:0], "corrected address of the event itself");
    merged_event(0, ERR_CORR, addr + 1, 16'd0, 3'd6);
    read_reg(REG_ERR_CORR_COUNT, log_info(addr, 2, ERR_CORR[2:0], 16'd11, 1'b1),
             "second corrected event with six more adds seven");
    merged_event(1, ERR_UNCORR, addr + 2, 16'h0F11, 3'd1);
    read_reg(REG_ERR_UNCORR_INFO, log_info(addr + 2, 1, ERR_UNCORR[2:0], 16'h0F11, 1'b1),
             "uncorrectable event with one more sets overflow at once");
    merged_event(3, ERR_PARITY, addr + 3, 16'h0080, 3'd0);
    read_reg(REG_ERR_PARITY_INFO, log_info(addr + 3, 3, ERR_PARITY[2:0], 16'h0080, 1'b0),
             "parity event alone leaves overflow clear");
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit after merged events");
  endtask

  task automatic corr_count(input [15:0] count, input string what);
    read_reg(REG_ERR_CORR_COUNT, log_info(LINE_W'(36'h0_00C0_0000), 0, ERR_CORR[2:0], count, 1'b1),
             what);
  endtask

  // The count saturates at 16'hFFFF on an exact hit and on a step across it
  task automatic corr_saturation();
    reg [31:0] cleared;
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    corr_burst(4'b1111, 16383);
    corr_count(16'hFFFC, "count after 65532 corrected errors");
    corr_burst(4'b0100, 1);
    corr_count(16'hFFFD, "count after one more");
    corr_burst(4'b1111, 1);
    corr_count(16'hFFFF, "count saturated by four at once");
    corr_burst(4'b1111, 200);
    corr_count(16'hFFFF, "count stays saturated");
    read_reg(REG_ERR_STATUS, 32'd1, "CORR status while saturated");
    write_reg(REG_ERR_STATUS, 32'd1, 1'b0, "clear CORR");
    cleared = log_info(LINE_W'(36'h0_00C0_0000), 0, ERR_CORR[2:0], 16'd0, 1'b0) & 32'h7FFF_FFFF;
    read_reg(REG_ERR_CORR_COUNT, cleared, "count cleared with CORR");
    corr_burst(4'b1111, 16383);
    corr_burst(4'b1110, 1);
    corr_count(16'hFFFF, "count reaches 65535 exactly");
    corr_burst(4'b0001, 1);
    corr_count(16'hFFFF, "count holds at 65535");
    write_reg(REG_ERR_STATUS, 32'd1, 1'b0, "clear CORR again");
    corr_burst(4'b0010, 1);
    read_reg(REG_ERR_CORR_COUNT, log_info(LINE_W'(36'h0_00C0_0001), 1, ERR_CORR[2:0], 16'd1, 1'b0),
             "count restarts at one after the clear");
  endtask

  // Expected ERR_SCRUB_COUNT word
  function automatic [31:0] scrub_word(input [LINE_W-1:0] line, input integer slice,
                                       input [15:0] count, input bit overflow, input bit valid);
    reg [35:0] line_ext;
    line_ext = 36'(line);
    return {valid, overflow, 8'd0, 2'(slice), line_ext[35:32], count};
  endfunction

  // Data error events from a set of slices for a number of cycles, each with its own scrub
  // dropped and the given number of dropped scrubs passed on with it
  task automatic scrub_burst(input [P_SLICES-1:0] slices, input [2:0] kind, input [LINE_W-1:0] addr,
                             input [15:0] info, input [ERR_MORE_W-1:0] drops, input integer cycles);
    integer slice;
    @(negedge clk);
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      sl_err_kind[slice*3+:3] = kind;
      sl_err_addr[slice*LINE_W+:LINE_W] = addr + LINE_W'(slice);
      sl_err_info[slice*16+:16] = info;
      sl_err_drops[slice*ERR_MORE_W+:ERR_MORE_W] = drops;
    end
    sl_err_valid = slices;
    repeat (cycles) @(negedge clk);
    sl_err_valid = '0;
    sl_err_drops = '0;
    repeat (3) @(negedge clk);
  endtask

  // Dropped-scrub log: first drop, further drops, kinds that do not count, clear and re-arm
  task automatic scrub_log();
    reg [LINE_W-1:0] addr;
    reg [31:0] word;
    bit err;
    addr = LINE_W'(36'hB_4400_0100);
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    write_reg(REG_ERR_SCRUB_COUNT, 32'd0, 1'b1, "write to ERR_SCRUB_COUNT");
    write_reg(REG_ERR_SCRUB_ADDR, 32'd0, 1'b1, "write to ERR_SCRUB_ADDR");
    apb(1'b0, REG_ERR_SCRUB_COUNT, 32'd0, 4'h0, word, err);
    check((word & 32'hC000_FFFF) == 32'd0, $sformatf(
          "dropped-scrub log re-armed and empty: %h", word));
    scrub_burst(4'b0001, ERR_CORR[2:0], addr, 16'h0001, 5'd0, 1);
    apb(1'b0, REG_ERR_SCRUB_COUNT, 32'd0, 4'h0, word, err);
    check((word & 32'hC000_FFFF) == 32'd0, $sformatf(
          "corrected error without a dropped scrub: %h", word));
    scrub_burst(4'b0100, ERR_CORR[2:0], addr, 16'h8003, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd1, 1'b0, 1'b1),
             "first dropped scrub logged");
    read_reg(REG_ERR_SCRUB_ADDR, (addr + 2) & 32'hFFFF_FFFF, "first dropped scrub address");
    read_reg(REG_ERR_STATUS, 32'h0000_0001, "a dropped scrub sets no status bit of its own");
    scrub_burst(4'b1000, ERR_PROTO[2:0], addr + 16, 16'hE123, 5'd0, 1);
    scrub_burst(4'b1000, ERR_PARITY[2:0], addr + 16, 16'h8080, 5'd0, 1);
    scrub_burst(4'b1000, ERR_MEM_READ[2:0], addr + 16, 16'h8000, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd1, 1'b0, 1'b1),
             "bit 15 of other kinds counts no drop");
    scrub_burst(4'b0010, ERR_UNCORR[2:0], addr + 32, 16'h80FF, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd2, 1'b1, 1'b1),
             "uncorrectable error's drop counts and sets overflow");
    scrub_burst(4'b0001, ERR_CORR[2:0], addr + 48, 16'h8000, 5'd4, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd7, 1'b1, 1'b1),
             "drops passed on with an event add to the count");
    read_reg(REG_ERR_SCRUB_ADDR, (addr + 2) & 32'hFFFF_FFFF, "first address kept");
    write_reg(REG_ERR_STATUS, 32'h0000_003E, 1'b0, "clear every status bit but CORR");
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd7, 1'b1, 1'b1),
             "log kept while CORR stays set");
    write_reg(REG_ERR_STATUS, 32'h0000_0001, 1'b0, "clear CORR");
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd0, 1'b0, 1'b0),
             "count cleared and log re-armed by CORR");

    // Several slices in one cycle: the lowest is logged and every drop is counted
    scrub_burst(4'b1010, ERR_CORR[2:0], addr + 64, 16'h8000, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 65, 1, 16'd2, 1'b1, 1'b1),
             "two slices at once log the lower with overflow");
    read_reg(REG_ERR_SCRUB_ADDR, (addr + 65) & 32'hFFFF_FFFF, "lower slice's address");
    write_reg(REG_ERR_STATUS, 32'h0000_0001, 1'b0, "clear CORR after two slices");
    scrub_burst(4'b1100, ERR_UNCORR[2:0], addr + 80, 16'h8000, 5'd2, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 82, 2, 16'd6, 1'b1, 1'b1),
             "two slices with drops passed on count six");
    write_reg(REG_ERR_STATUS, 32'h0000_0001, 1'b0, "clear CORR");
    scrub_burst(4'b0001, ERR_CORR[2:0], addr + 96, 16'h8000, 5'd1, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 96, 0, 16'd2, 1'b1, 1'b1),
             "own drop and one passed on set overflow");
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit after the scrub log");
  endtask

  // A clear of CORR with its access phase in cycle 5 and a corrected error with a dropped scrub
  // from slice 1 in cycle 5 + offset. The dropped-scrub log follows the corrected log, so an
  // event from cycle 4 on wins and one up to cycle 2 is cleared.
  task automatic scrub_clear_race(input integer offset);
    reg [LINE_W-1:0] old_addr;
    reg [LINE_W-1:0] new_addr;
    reg [31:0] corr_word;
    reg [31:0] scrub_now;
    reg [31:0] scrub_addr;
    bit read_error;
    bit want_set;
    string what;
    what = $sformatf("dropped scrub at offset %0d from the CORR clear", offset);
    old_addr = LINE_W'(36'h5_0300_0040);
    new_addr = LINE_W'(36'h1_0600_0500) + LINE_W'(offset + 8);
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    scrub_burst(4'b0001, ERR_CORR[2:0], old_addr, 16'h8000, 5'd0, 1);
    fork
      race_write(4, REG_ERR_STATUS, 32'd1 << ERR_CORR, 4'hF, what);
      begin
        @(negedge clk);
        repeat (5 + offset) @(negedge clk);
        sl_err_valid = '0;
        sl_err_valid[1] = 1'b1;
        sl_err_kind[1*3+:3] = ERR_CORR[2:0];
        sl_err_addr[1*LINE_W+:LINE_W] = new_addr;
        sl_err_info[1*16+:16] = 16'h8000;
        @(negedge clk);
        sl_err_valid = '0;
      end
    join
    repeat (4) @(negedge clk);
    apb(1'b0, REG_ERR_CORR_COUNT, 32'd0, 4'h0, corr_word, read_error);
    apb(1'b0, REG_ERR_SCRUB_COUNT, 32'd0, 4'h0, scrub_now, read_error);
    apb(1'b0, REG_ERR_SCRUB_ADDR, 32'd0, 4'h0, scrub_addr, read_error);
    want_set = (offset >= -1);
    if (offset == -2) want_set = corr_word[31];
    check(scrub_now == (want_set ? scrub_word(new_addr, 1, 16'd1, 1'b0, 1'b1) : scrub_word(
          old_addr, 0, 16'd0, 1'b0, 1'b0)), $sformatf("%s: ERR_SCRUB_COUNT %h", what, scrub_now));
    check(scrub_addr == (want_set ? new_addr[31:0] : old_addr[31:0]), $sformatf(
          "%s: ERR_SCRUB_ADDR %h", what, scrub_addr));
    check(scrub_now[15:0] == corr_word[15:0] && scrub_now[31] == corr_word[31], $sformatf(
          "%s: scrub log %h and corrected log %h disagree", what, scrub_now, corr_word));
  endtask

  // The dropped-scrub count saturates at 16'hFFFF
  task automatic scrub_saturation();
    reg [LINE_W-1:0] addr;
    addr = LINE_W'(36'h0_0070_0000);
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit");
    scrub_burst(4'b1111, ERR_CORR[2:0], addr, 16'h8000, 5'd31, 511);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr, 0, 16'hFF80, 1'b1, 1'b1),
             "dropped-scrub count after 65408 drops");
    scrub_burst(4'b0010, ERR_UNCORR[2:0], addr, 16'h8000, 5'd30, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr, 0, 16'hFF9F, 1'b1, 1'b1),
             "dropped-scrub count after 31 more");
    scrub_burst(4'b1111, ERR_CORR[2:0], addr, 16'h8000, 5'd31, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr, 0, 16'hFFFF, 1'b1, 1'b1),
             "dropped-scrub count saturated");
    scrub_burst(4'b0001, ERR_CORR[2:0], addr, 16'h8000, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr, 0, 16'hFFFF, 1'b1, 1'b1),
             "dropped-scrub count stays saturated");
    write_reg(REG_ERR_STATUS, 32'd1, 1'b0, "clear CORR");
    scrub_burst(4'b0100, ERR_CORR[2:0], addr, 16'h8000, 5'd0, 1);
    read_reg(REG_ERR_SCRUB_COUNT, scrub_word(addr + 2, 2, 16'd1, 1'b0, 1'b1),
             "dropped-scrub count restarts at one");
    write_reg(REG_ERR_STATUS, 32'h3F, 1'b0, "clear every status bit after saturation");
  endtask

  // L2 stash offer counters: register, name and the events the model has counted
  integer counter;
  longint l2s_model[3];

  function automatic [REG_ADDR_W-1:0] l2s_reg(input integer which);
    case (which)
      0: return REG_L2S_OFFERED;
      1: return REG_L2S_ACCEPTED;
      default: return REG_L2S_SKIPPED;
    endcase
  endfunction

  function automatic string l2s_name(input integer which);
    case (which)
      0: return "L2S_OFFERED";
      1: return "L2S_ACCEPTED";
      default: return "L2S_SKIPPED";
    endcase
  endfunction

  // Drive one cycle of slice pulses and add them to the model, saturating at 32 bits
  task automatic l2s_pulse_now(input [P_SLICES-1:0] offer, input [P_SLICES-1:0] accept,
                               input [P_SLICES-1:0] skip);
    of_cnt_offer  = offer;
    of_cnt_accept = accept;
    of_cnt_skip   = skip;
    l2s_model[0]  = l2s_model[0] + $countones(offer);
    l2s_model[1]  = l2s_model[1] + $countones(accept);
    l2s_model[2]  = l2s_model[2] + $countones(skip);
    for (int c = 0; c < 3; c++) if (l2s_model[c] > 64'hFFFF_FFFF) l2s_model[c] = 64'hFFFF_FFFF;
    @(negedge clk);
    of_cnt_offer  = '0;
    of_cnt_accept = '0;
    of_cnt_skip   = '0;
  endtask

  task automatic l2s_check(input string what);
    repeat (3) @(negedge clk);
    for (int c = 0; c < 3; c++)
      read_reg(l2s_reg(c), 32'(l2s_model[c]), $sformatf("%s: %s", what, l2s_name(c)));
  endtask

  // Start one counter at a value near the top, as if that many offers had been counted
  task automatic l2s_preload(input integer which, input [31:0] value);
    @(negedge clk);
    case (which)
      0: dut.u_mon.g_l2s[0].u_count.cf_count = value;
      1: dut.u_mon.g_l2s[1].u_count.cf_count = value;
      default: dut.u_mon.g_l2s[2].u_count.cf_count = value;
    endcase
    l2s_model[which] = value;
  endtask

  // A write to one counter, with pulses on every counter at an offset from its access phase.
  // Pulses from the setup phase on are counted after the clear, earlier ones are cleared.
  task automatic l2s_clear_race(input integer which, input integer offset);
    string what;
    what = $sformatf("%s cleared with pulses at offset %0d", l2s_name(which), offset);
    fork
      race_write(4, l2s_reg(which), $urandom, 4'($urandom), what);
      begin
        @(negedge clk);
        repeat (5 + offset) @(negedge clk);
        l2s_pulse_now(4'b1011, 4'b0110, 4'b1111);
        if (offset < -1) l2s_model[which] = 0;
        else l2s_model[which] = $countones(which == 1 ? 4'b0110 : which == 2 ? 4'b1111 : 4'b1011);
      end
    join
    l2s_check(what);
  endtask

  task automatic l2s_counters();
    reg [31:0] unused;
    bit err;
    for (int c = 0; c < 3; c++) l2s_model[c] = 0;
    l2s_check("after reset");

    // Sum several slices in one cycle, in every combination
    for (int cyc = 0; cyc < 64; cyc++) begin
      l2s_pulse_now(P_SLICES'($urandom), P_SLICES'($urandom), P_SLICES'(cyc));
    end
    l2s_pulse_now('1, '1, '1);
    l2s_pulse_now('1, '0, '1);
    l2s_check("pulses from several slices");

    // Write of any value clears, and only its own counter
    for (int c = 0; c < 3; c++) begin
      apb(1'b1, l2s_reg(c), 32'hFFFF_FFFF, 4'hF, unused, err);
      check(!err, $sformatf("%s write refused", l2s_name(c)));
      l2s_model[c] = 0;
      l2s_check($sformatf("after %s cleared", l2s_name(c)));
      l2s_pulse_now(4'b0101, 4'b1000, 4'b0111);
    end
    apb(1'b1, REG_L2S_SKIPPED, 32'd0, 4'h0, unused, err);
    check(!err, "L2S_SKIPPED write without strobes refused");
    l2s_model[2] = 0;
    l2s_check("after a write without strobes");

    // Pulses meeting the clear
    for (int c = 0; c < 3; c++) begin
      for (int offset = -3; offset <= 1; offset++) l2s_clear_race(c, offset);
    end

    // Saturate on an exact hit and on a step across the top
    // The checker would see the preload as a counter step, so it is off while the values land.
    $assertoff(0, dut.u_isl_cfg_sva);
    l2s_preload(0, 32'hFFFF_FFFC);
    l2s_preload(1, 32'hFFFF_FFFD);
    l2s_preload(2, 32'hFFFF_FFF0);
    repeat (2) @(negedge clk);
    $asserton(0, dut.u_isl_cfg_sva);
    l2s_pulse_now(4'b0111, 4'b1111, 4'b0011);
    l2s_check("one cycle before the top");
    l2s_pulse_now(4'b1111, 4'b0001, 4'b0001);
    l2s_check("at the top");
    for (int cyc = 0; cyc < 8; cyc++) l2s_pulse_now('1, '1, '1);
    l2s_check("held at the top");
    check(l2s_model[0] == 64'hFFFF_FFFF && l2s_model[1] == 64'hFFFF_FFFF,
          "model did not reach the top");
    write_reg(REG_L2S_OFFERED, 32'd0, 1'b0, "clear a saturated L2S_OFFERED");
    l2s_model[0] = 0;
    l2s_pulse_now(4'b0010, 4'b0000, 4'b0000);
    l2s_check("count restarts after clearing a saturated counter");
  endtask

  // Prefetch registers
  localparam [31:0] PF_PAGE_BITS = (64'd1 << PAGE_W) - 1;
  localparam [31:0] PF_CTRL_BITS = 32'h0000_3F03;
  localparam [31:0] PF_CTRL_RESET = 32'h0000_1000;

  function automatic [REG_ADDR_W-1:0] pf_shadow_reg(input integer which);
    case (which)
      0: return REG_SHADOW_PF0_BASE;
      1: return REG_SHADOW_PF0_LIMIT;
      2: return REG_SHADOW_PF1_BASE;
      3: return REG_SHADOW_PF1_LIMIT;
      default: return REG_SHADOW_PF_CTRL;
    endcase
  endfunction

  function automatic [REG_ADDR_W-1:0] pf_committed_reg(input integer which);
    case (which)
      0: return REG_PF0_BASE;
      1: return REG_PF0_LIMIT;
      2: return REG_PF1_BASE;
      3: return REG_PF1_LIMIT;
      default: return REG_PF_CTRL;
    endcase
  endfunction

  function automatic [31:0] pf_ctrl(input bit en0, input bit en1, input [5:0] distance);
    return {18'd0, distance, 6'd0, en1, en0};
  endfunction

  // Shadow and committed images as the registers should read
  reg [31:0] pf_shadow_model[5];
  reg [31:0] pf_committed_model[5];
  reg [GEN_W-1:0] pf_gen;

  task automatic pf_write_shadow(input integer which, input [31:0] value, input [3:0] strb,
                                 input string what);
    reg [31:0] unused;
    reg [31:0] bits;
    reg [31:0] lanes;
    bit err;
    apb(1'b1, pf_shadow_reg(which), value, strb, unused, err);
    check(!err, $sformatf("%s: write refused", what));
    bits = (which == 4) ? PF_CTRL_BITS : PF_PAGE_BITS;
    lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & bits;
    pf_shadow_model[which] = (pf_shadow_model[which] & ~lanes) | (value & lanes);
  endtask

  task automatic pf_check(input string what);
    for (int r = 0; r < 5; r++) begin
      read_reg(pf_shadow_reg(r), pf_shadow_model[r], $sformatf("%s: shadow register %0d", what, r));
      read_reg(pf_committed_reg(r), pf_committed_model[r], $sformatf(
               "%s: committed register %0d", what, r));
    end
    check(
        cf_pf_base[0+:PAGE_W] == PAGE_W'(pf_committed_model[0]) &&
          cf_pf_limit[0+:PAGE_W] == PAGE_W'(pf_committed_model[1]) &&
          cf_pf_base[PAGE_W+:PAGE_W] == PAGE_W'(pf_committed_model[2]) &&
          cf_pf_limit[PAGE_W+:PAGE_W] == PAGE_W'(pf_committed_model[3]) &&
          cf_pf_en == pf_committed_model[4][1:0] && cf_pf_dist == pf_committed_model[4][13:8],
        $sformatf("%s: committed prefetch outputs", what));
    check(cf_gen == pf_gen, $sformatf("%s: generation %0d, expected %0d", what, cf_gen, pf_gen));
  endtask

  task automatic pf_check_reset(input string what);
    for (int r = 0; r < 4; r++) begin
      pf_shadow_model[r] = 32'd0;
      pf_committed_model[r] = 32'd0;
    end
    pf_shadow_model[4] = PF_CTRL_RESET;
    pf_committed_model[4] = PF_CTRL_RESET;
    pf_gen = cf_gen;
    pf_check(what);
    for (int c = 0; c < 4; c++)
      read_reg(pf_count_reg(c), 32'd0, $sformatf("%s: %s", what, pf_name(c)));
  endtask

  // A commit copies the shadow set when accepted and changes nothing when refused
  task automatic pf_commit(input bit want_refused, input string what);
    write_reg(REG_COMMIT, 32'd1, want_refused, what);
    if (!want_refused) begin
      pf_gen = pf_gen + 1'b1;
      for (int r = 0; r < 5; r++) pf_committed_model[r] = pf_shadow_model[r];
    end
    pf_check(what);
  endtask

  task automatic pf_registers();
    reg [31:0] unused;
    bit err;
    pf_check_reset("prefetch registers at the start");

    // Every stored bit, then byte strobes
    for (int r = 0; r < 5; r++) begin
      pf_write_shadow(r, 32'hFFFF_FFFF, 4'hF, $sformatf("shadow register %0d all ones", r));
    end
    pf_check("shadow registers all ones");
    for (int r = 0; r < 5; r++) begin
      pf_write_shadow(r, 32'h0000_0000, 4'hF, $sformatf("shadow register %0d cleared", r));
      pf_write_shadow(r, 32'h1234_5678, 4'b0101, $sformatf("shadow register %0d strobes 0101", r));
      pf_write_shadow(r, 32'h9ABC_DEF0, 4'b1010, $sformatf("shadow register %0d strobes 1010", r));
      pf_write_shadow(r, 32'hFFFF_FFFF, 4'b0000, $sformatf("shadow register %0d no strobes", r));
    end
    pf_check("shadow registers under strobes");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b1, 6'd5), 4'b0001, "SHADOW_PF_CTRL enables alone");
    pf_write_shadow(4, pf_ctrl(1'b1, 1'b1, 6'd9), 4'b0010, "SHADOW_PF_CTRL DISTANCE alone");
    pf_check("SHADOW_PF_CTRL fields under strobes");

    // Offsets between and after the prefetch registers are unknown
    for (int addr = REG_SHADOW_PF_CTRL + 4; addr <= 12'h4DC; addr += 4) begin
      if (addr >= REG_PF0_BASE && addr <= REG_PF_CTRL) continue;
      if (addr >= REG_PF_ISSUED && addr <= REG_PF_LATE) continue;
      read_err(REG_ADDR_W'(addr), $sformatf("read of unknown offset %03h", addr));
      write_reg(REG_ADDR_W'(addr), 32'd0, 1'b1, $sformatf("write to unknown offset %03h", addr));
    end

    // The committed copies are read only
    for (int r = 0; r < 5; r++) begin
      apb(1'b1, pf_committed_reg(r), 32'h0000_0101, 4'hF, unused, err);
      check(err, $sformatf("write to committed prefetch register %0d not refused", r));
    end
    pf_check("committed registers after refused writes");

    // A good set is copied by the commit
    pf_write_shadow(0, 32'h0000_0100, 4'hF, "region 0 base");
    pf_write_shadow(1, 32'h0000_01FF, 4'hF, "region 0 limit");
    pf_write_shadow(2, 32'h0ABC_D000, 4'hF, "region 1 base");
    pf_write_shadow(3, 32'h0ABC_D000, 4'hF, "region 1 limit equal to its base");
    pf_write_shadow(4, pf_ctrl(1'b1, 1'b1, 6'd8), 4'hF, "both regions, DISTANCE 8");
    pf_check("shadow before the commit");
    pf_commit(1'b0, "commit of two regions");
  endtask

  task automatic pf_refusals();
    reg [15:0] mask6;
    mask6 = cf_masks[6*P_WAYS+:P_WAYS];

    // A refused commit takes none of the other settings either
    write_reg(REG_SHADOW_MASK0 + 4 * 6, 32'h0000_0F00, 1'b0, "mask 6 beside a bad region");
    pf_write_shadow(0, 32'h0000_0200, 4'hF, "region 0 base above its limit");
    pf_commit(1'b1, "commit with enabled region 0 inverted");
    check(cf_masks[6*P_WAYS+:P_WAYS] == mask6, "mask 6 committed by a refused commit");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b1, 6'd8), 4'hF, "region 0 disabled");
    pf_commit(1'b0, "commit with disabled region 0 inverted");
    check(cf_masks[6*P_WAYS+:P_WAYS] == 16'h0F00, "mask 6 not committed with the prefetch set");
    write_reg(REG_SHADOW_MASK0 + 4 * 6, {16'd0, mask6}, 1'b0, "mask 6 restored");

    // Region 1 inverted by one page
    pf_write_shadow(3, 32'h0ABC_CFFF, 4'hF, "region 1 limit one below its base");
    pf_commit(1'b1, "commit with enabled region 1 inverted");
    pf_write_shadow(3, 32'h0FFF_FFFF, 4'hF, "region 1 limit at the top page");
    pf_commit(1'b0, "commit with region 1 up to the top page");

    // DISTANCE at and beyond both ends, with one region enabled
    for (int d = 0; d < 64; d++) begin
      if (d > 2 && d < 31 && d != 16) continue;
      pf_write_shadow(4, pf_ctrl(1'b0, 1'b1, 6'(d)), 4'hF, $sformatf("DISTANCE %0d", d));
      pf_commit(d < 1 || d > 32, $sformatf("commit of region 1 with DISTANCE %0d", d));
    end
    pf_write_shadow(4, pf_ctrl(1'b1, 1'b0, 6'd33), 4'hF, "region 0 with DISTANCE 33");
    pf_write_shadow(1, 32'h0000_0300, 4'hF, "region 0 limit above its base");
    pf_commit(1'b1, "commit of region 0 with DISTANCE 33");

    // With nothing enabled neither check applies
    pf_write_shadow(0, 32'h0FFF_FFFF, 4'hF, "region 0 base at the top page");
    pf_write_shadow(1, 32'h0000_0000, 4'hF, "region 0 limit at page 0");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b0, 6'd0), 4'hF, "nothing enabled, DISTANCE 0");
    pf_commit(1'b0, "commit of a disabled set with DISTANCE 0 and region 0 inverted");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b0, 6'd63), 4'hF, "nothing enabled, DISTANCE 63");
    pf_commit(1'b0, "commit of a disabled set with DISTANCE 63");

    // Both faults at once, then a good set and the reset distance
    pf_write_shadow(4, pf_ctrl(1'b1, 1'b1, 6'd40), 4'hF, "both regions, DISTANCE 40");
    pf_commit(1'b1, "commit with region 0 inverted and DISTANCE 40");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b0, 6'd16), 4'hF, "nothing enabled, DISTANCE 16");
    pf_commit(1'b0, "commit that disables prefetching");

    // Other refusals still apply while the prefetch set is good
    pf_write_shadow(0, 32'h0000_0010, 4'hF, "region 0 base");
    pf_write_shadow(1, 32'h0000_0020, 4'hF, "region 0 limit");
    pf_write_shadow(4, pf_ctrl(1'b1, 1'b0, 6'd16), 4'hF, "region 0, DISTANCE 16");
    mt_busy = 1'b1;
    pf_commit(1'b1, "commit of a good prefetch set while maintenance runs");
    mt_busy = 1'b0;
    pf_commit(1'b0, "commit of a good prefetch set when idle");
    pf_write_shadow(4, pf_ctrl(1'b0, 1'b0, 6'd16), 4'hF, "nothing enabled");
    pf_commit(1'b0, "commit that disables prefetching again");
  endtask

  // Prefetch counters
  longint pf_model[4];

  function automatic [REG_ADDR_W-1:0] pf_count_reg(input integer which);
    case (which)
      0: return REG_PF_ISSUED;
      1: return REG_PF_DROPPED;
      2: return REG_PF_READS;
      default: return REG_PF_LATE;
    endcase
  endfunction

  function automatic string pf_name(input integer which);
    case (which)
      0: return "PF_ISSUED";
      1: return "PF_DROPPED";
      2: return "PF_READS";
      default: return "PF_LATE";
    endcase
  endfunction

  // Drive one cycle of events and add them to the model, saturating at 32 bits
  task automatic pf_events_now(input bit issue, input [P_SLICES*PF_DROP_W-1:0] drop,
                               input [P_SLICES-1:0] read, input [P_SLICES-1:0] late);
    pf_cnt_issue = issue;
    sl_pf_drop   = drop;
    sl_pf_read   = read;
    sl_pf_late   = late;
    pf_model[0]  = pf_model[0] + issue;
    for (int s = 0; s < P_SLICES; s++) pf_model[1] = pf_model[1] + drop[s*PF_DROP_W+:PF_DROP_W];
    pf_model[2] = pf_model[2] + $countones(read);
    pf_model[3] = pf_model[3] + $countones(late);
    for (int c = 0; c < 4; c++) if (pf_model[c] > 64'hFFFF_FFFF) pf_model[c] = 64'hFFFF_FFFF;
    @(negedge clk);
    pf_cnt_issue = 1'b0;
    sl_pf_drop   = '0;
    sl_pf_read   = '0;
    sl_pf_late   = '0;
  endtask

  // Draw a drop count of 0 to 2 for each slice
  function automatic [P_SLICES*PF_DROP_W-1:0] pf_random_drops();
    reg [P_SLICES*PF_DROP_W-1:0] drops;
    for (int s = 0; s < P_SLICES; s++) drops[s*PF_DROP_W+:PF_DROP_W] = PF_DROP_W'($urandom % 3);
    return drops;
  endfunction

  task automatic pf_events_random();
    pf_events_now(1'($urandom), pf_random_drops(), P_SLICES'($urandom), P_SLICES'($urandom));
  endtask

  task automatic pf_check_counts(input string what);
    repeat (3) @(negedge clk);
    for (int c = 0; c < 4; c++)
      read_reg(pf_count_reg(c), 32'(pf_model[c]), $sformatf("%s: %s", what, pf_name(c)));
  endtask

  task automatic pf_preload(input integer which, input [31:0] value);
    case (which)
      0: dut.u_mon.g_pf[0].u_count.cf_count = value;
      1: dut.u_mon.g_pf[1].u_count.cf_count = value;
      2: dut.u_mon.g_pf[2].u_count.cf_count = value;
      default: dut.u_mon.g_pf[3].u_count.cf_count = value;
    endcase
    pf_model[which] = value;
  endtask

  // A write to one counter, with events on every counter at an offset from its access phase.
  // Events from the setup phase on are counted after the clear, earlier ones are cleared.
  task automatic pf_clear_race(input integer which, input integer offset);
    string what;
    reg [P_SLICES*PF_DROP_W-1:0] drops;
    reg [P_SLICES-1:0] reads;
    reg [P_SLICES-1:0] lates;
    longint events;
    drops  = pf_random_drops() | PF_DROP_W'(1);
    reads  = P_SLICES'($urandom) | 1'b1;
    lates  = P_SLICES'($urandom) | 1'b1;
    events = 0;
    case (which)
      0: events = 1;
      1: for (int s = 0; s < P_SLICES; s++) events = events + drops[s*PF_DROP_W+:PF_DROP_W];
      2: events = $countones(reads);
      default: events = $countones(lates);
    endcase
    what = $sformatf("%s cleared with events at offset %0d", pf_name(which), offset);
    fork
      race_write(4, pf_count_reg(which), $urandom, 4'($urandom), what);
      begin
        @(negedge clk);
        repeat (5 + offset) @(negedge clk);
        pf_events_now(1'b1, drops, reads, lates);
        pf_model[which] = (offset < -1) ? 0 : events;
      end
    join
    pf_check_counts(what);
  endtask

  task automatic pf_counters();
    reg [31:0] unused;
    bit err;
    for (int c = 0; c < 4; c++) pf_model[c] = 0;
    pf_check_counts("prefetch counters at the start");

    // Sum the slices, with two drops in every slice at once
    for (int cyc = 0; cyc < 64; cyc++) pf_events_random();
    pf_events_now(1'b1, {P_SLICES{2'd2}}, '1, '1);
    pf_events_now(1'b0, {P_SLICES{2'd1}}, '0, '1);
    pf_check_counts("events from several slices");

    // A write of any value clears, and only its own counter
    for (int c = 0; c < 4; c++) begin
      apb(1'b1, pf_count_reg(c), 32'hFFFF_FFFF, 4'hF, unused, err);
      check(!err, $sformatf("%s write refused", pf_name(c)));
      pf_model[c] = 0;
      pf_check_counts($sformatf("after %s cleared", pf_name(c)));
      pf_events_random();
    end
    apb(1'b1, REG_PF_LATE, 32'd0, 4'h0, unused, err);
    check(!err, "PF_LATE write without strobes refused");
    pf_model[3] = 0;
    pf_check_counts("after a write without strobes");

    // Events meeting the clear
    for (int c = 0; c < 4; c++) begin
      for (int offset = -3; offset <= 1; offset++) pf_clear_race(c, offset);
    end

    // Saturate on an exact hit and on a step across the top
    // The checker would see the preload as a counter step, so it is off while the values land.
    $assertoff(0, dut.u_isl_cfg_sva);
    @(negedge clk);
    pf_preload(0, 32'hFFFF_FFFE);
    pf_preload(1, 32'hFFFF_FFF9);
    pf_preload(2, 32'hFFFF_FFFC);
    pf_preload(3, 32'hFFFF_FF00);
    repeat (2) @(negedge clk);
    $asserton(0, dut.u_isl_cfg_sva);
    pf_events_now(1'b1, {P_SLICES{2'd1}}, 4'b0111, 4'b0011);
    pf_check_counts("one below the top");
    pf_events_now(1'b1, {P_SLICES{2'd2}}, 4'b1111, 4'b0001);
    pf_check_counts("at and across the top");
    for (int cyc = 0; cyc < 8; cyc++) pf_events_now(1'b1, {P_SLICES{2'd2}}, '1, '1);
    pf_check_counts("held at the top");
    check(
        pf_model[0] == 64'hFFFF_FFFF && pf_model[1] == 64'hFFFF_FFFF &&
          pf_model[2] == 64'hFFFF_FFFF,
        "model did not reach the top");
    write_reg(REG_PF_DROPPED, 32'd0, 1'b0, "clear a saturated PF_DROPPED");
    pf_model[1] = 0;
    pf_events_now(1'b0, {{(P_SLICES - 1) {2'd0}}, 2'd2}, '0, '0);
    pf_check_counts("count restarts after clearing a saturated counter");
    for (int c = 0; c < 4; c++) write_reg(pf_count_reg(c), 32'd0, 1'b0, "clear after saturation");
    for (int c = 0; c < 4; c++) pf_model[c] = 0;
    pf_check_counts("cleared after saturation");
  endtask

  // Bits of a limit register that are stored
  localparam [31:0] BW_LIMIT_BITS = 32'h80FF_0FFF;

  // Build a limit register from its fields
  function automatic [31:0] bw_limit(input bit en, input [7:0] burst, input [11:0] rate);
    return {en, 7'd0, burst, 4'd0, rate};
  endfunction

  // Limits the test has written and committed
  reg [31:0] bw_shadow_model[PARTS];
  reg [31:0] bw_commit_model[PARTS];
  reg [GEN_W-1:0] gen_model;

  task automatic bw_write_shadow(input integer part, input [31:0] value, input string what);
    write_reg(REG_SHADOW_BW0 + 4 * part, value, 1'b0, what);
    bw_shadow_model[part] = value & BW_LIMIT_BITS;
  endtask

  task automatic bw_check_shadow(input string what);
    for (int p = 0; p < PARTS; p++) begin
      read_reg(REG_SHADOW_BW0 + 4 * p, bw_shadow_model[p], $sformatf("%s: shadow %0d", what, p));
    end
  endtask

  // Check committed limits as registers and as outputs to the slices
  task automatic bw_check_committed(input string what);
    for (int p = 0; p < PARTS; p++) begin
      read_reg(REG_BW0 + 4 * p, bw_commit_model[p], $sformatf("%s: BW[%0d]", what, p));
      check(
          cf_bw_en[p] == bw_commit_model[p][31] &&
              cf_bw_rate[p*BW_RATE_W+:BW_RATE_W] == bw_commit_model[p][11:0] &&
              cf_bw_burst[p*BW_BURST_W+:BW_BURST_W] == bw_commit_model[p][23:16],
          $sformatf("%s: committed limit of partition %0d to the slices", what, p));
    end
  endtask

  // Commit, accepted or refused, and let the slices adopt the generation
  task automatic bw_commit(input bit want_refused, input string what);
    reg [31:0] word;
    bit err;
    write_reg(REG_COMMIT, 32'd1, want_refused, what);
    if (!want_refused) begin
      gen_model = gen_model + 1'b1;
      for (int p = 0; p < PARTS; p++) bw_commit_model[p] = bw_shadow_model[p];
    end
    apb(1'b0, REG_COMMIT, 32'd0, 4'h0, word, err);
    check(!err && word[GEN_W-1:0] == gen_model, $sformatf(
          "%s: generation %0d, expected %0d", what, word[GEN_W-1:0], gen_model));
    bw_check_committed(what);
    tp_gen = {P_SLICES{gen_model}};
  endtask

  // Check reset values, access rights, strobes and the committed copy
  task automatic bw_registers();
    reg [31:0] held;
    reg [31:0] data;
    reg [31:0] unused;
    reg [3:0] strb;
    bit err;
    for (int p = 0; p < PARTS; p++) begin
      bw_shadow_model[p] = 32'd0;
      bw_commit_model[p] = 32'd0;
    end
    bw_check_shadow("after reset");
    bw_check_committed("after reset");
    read_reg(REG_BW_HELD, 32'd0, "BW_HELD with no hold");

    // Write every shadow limit, committed limits unchanged until COMMIT
    for (int p = 0; p < PARTS; p++) begin
      bw_write_shadow(p, $urandom, $sformatf("SHADOW_BW[%0d]", p));
    end
    bw_check_shadow("after writes");
    bw_check_committed("before the commit");

    // Writes to the read-only registers are refused and change nothing
    for (int p = 0; p < PARTS; p++) begin
      write_reg(REG_BW0 + 4 * p, 32'h80FF_0FFF, 1'b1, $sformatf("write to BW[%0d]", p));
    end
    apb(1'b1, REG_BW0 + 4 * 2, 32'h8004_0001, 4'h0, unused, err);
    check(err, "write to BW[2] without strobes refused");
    write_reg(REG_BW_HELD, 32'hFFFF_FFFF, 1'b1, "write to BW_HELD");
    bw_check_committed("after refused writes");

    // Offsets beside the new registers are unknown
    for (int addr = 12'h468; addr < REG_SHADOW_PF0_BASE; addr += 4) begin
      read_err(REG_ADDR_W'(addr), $sformatf("read of unknown offset %03h", addr));
      write_reg(REG_ADDR_W'(addr), 32'd0, 1'b1, $sformatf("write to unknown offset %03h", addr));
    end
    read_err(REG_SHADOW_BW0 + 12'h1, "unaligned SHADOW_BW read");

    // Byte strobes merge into the shadow limit
    for (int p = 0; p < PARTS; p += 3) begin
      held = bw_shadow_model[p];
      for (int i = 0; i < 6; i++) begin
        strb = (i < 4) ? 4'(1 << i) : (i == 4) ? 4'b0000 : 4'($urandom);
        data = $urandom;
        apb(1'b1, REG_SHADOW_BW0 + 4 * p, data, strb, unused, err);
        check(!err, $sformatf("SHADOW_BW[%0d] strobes %b: PSLVERR", p, strb));
        for (int b = 0; b < 4; b++) if (strb[b]) held[b*8+:8] = data[b*8+:8];
        held = held & BW_LIMIT_BITS;
        bw_shadow_model[p] = held;
        read_reg(REG_SHADOW_BW0 + 4 * p, held, $sformatf("shadow %0d after strobes %b", p, strb));
      end
    end
    bw_check_shadow("after strobed writes");
  endtask

  // Refuse a commit of an enabled limit out of range, accept the same values disabled
  task automatic bw_refusals();
    reg [11:0] bad_rate[5];
    reg [7:0] bad_burst[5];
    reg [PARTS*P_WAYS-1:0] masks_before;
    integer p;
    string limit;
    bad_rate  = '{12'd0, 12'd2049, 12'd4095, 12'd100, 12'd100};
    bad_burst = '{8'd16, 8'd16, 8'd16, 8'd0, 8'd3};
    gen_model = cf_gen;
    for (p = 0; p < PARTS; p++) bw_write_shadow(p, 32'd0, "limit off");
    bw_commit(1'b0, "commit with every limit off");

    for (int c = 0; c < 5; c++) begin
      p = (3 * c + 1) % PARTS;
      limit = $sformatf("RATE %0d BURST %0d in partition %0d", bad_rate[c], bad_burst[c], p);
      bw_write_shadow(p, bw_limit(1'b1, bad_burst[c], bad_rate[c]), limit);
      bw_commit(1'b1, {"commit with EN set, ", limit});
      bw_write_shadow(p, bw_limit(1'b0, bad_burst[c], bad_rate[c]), limit);
      bw_commit(1'b0, {"commit with EN clear, ", limit});
    end

    // Edges of the range are accepted
    bw_write_shadow(0, bw_limit(1'b1, 8'd4, 12'd1), "RATE 1 BURST 4");
    bw_write_shadow(7, bw_limit(1'b1, 8'd255, 12'd2048), "RATE 2048 BURST 255");
    bw_write_shadow(4, bw_limit(1'b1, 8'd32, 12'd384), "RATE 384 BURST 32");
    bw_commit(1'b0, "commit with limits at the edges of the range");

    // A refused commit leaves the good limits and the masks uncommitted too
    bw_write_shadow(4, bw_limit(1'b1, 8'd64, 12'd128), "RATE 128 BURST 64");
    bw_write_shadow(2, bw_limit(1'b1, 8'd3, 12'd2048), "BURST 3 beside a good limit");
    write_reg(REG_SHADOW_MASK0 + 4 * 6, 32'h0000_0F00, 1'b0, "mask 6 in shadow");
    masks_before = cf_masks;
    bw_commit(1'b1, "commit with a good and a bad limit");
    check(cf_masks == masks_before, "masks unchanged by a refused commit");
    read_reg(REG_MASK0 + 4 * 6, 32'h0000_FFFF, "committed mask 6 unchanged");
    bw_write_shadow(2, bw_limit(1'b1, 8'd4, 12'd2048), "BURST 4");
    bw_commit(1'b0, "commit after the fix");
    read_reg(REG_MASK0 + 4 * 6, 32'h0000_0F00, "committed mask 6");
    write_reg(REG_SHADOW_MASK0 + 4 * 6, 32'h0000_FFFF, 1'b0, "mask 6 back in shadow");

    // The committed copy keeps its value while the shadow changes
    bw_write_shadow(7, bw_limit(1'b0, 8'd9, 12'd7), "shadow change after the commit");
    bw_check_committed("committed copy after a shadow write");
    bw_check_shadow("shadow after the commit");

    // Good limits are still refused for the other reasons
    mt_busy = 1'b1;
    bw_commit(1'b1, "commit of good limits while maintenance runs");
    mt_busy = 1'b0;

    // A commit is accepted while partitions are held
    bw_hold = '0;
    bw_hold[1*PARTS+4] = 1'b1;
    bw_hold[0*PARTS+7] = 1'b1;
    bw_commit(1'b0, "commit while partitions are held");
    bw_hold = '0;
  endtask

  // Check BW_HELD bit 8s+p for partition p held by slice s
  task automatic bw_held();
    reg [31:0] want;
    bit held[P_SLICES][PARTS];
    for (int round = 0; round < 40; round++) begin
      want = 32'd0;
      for (int s = 0; s < P_SLICES; s++) begin
        for (int p = 0; p < PARTS; p++) begin
          if (round < P_SLICES * PARTS) held[s][p] = (s * PARTS + p == round);
          else held[s][p] = 1'($urandom);
          bw_hold[s*PARTS+p] = held[s][p];
          if (held[s][p]) want = want | (32'd1 << (8 * s + p));
        end
      end
      read_reg(REG_BW_HELD, want, $sformatf("BW_HELD, round %0d", round));
    end
    bw_hold = '0;
    read_reg(REG_BW_HELD, 32'd0, "BW_HELD after the holds end");
  endtask

  // Beats the test has driven into each partition's monitor, then into that of no partition
  longint bw_model[PARTS+1];

  function automatic [REG_ADDR_W-1:0] bw_beats_reg(input integer which);
    return (which == PARTS) ? REG_BW_BEATS_NONE : REG_BW_BEATS0 + REG_ADDR_W'(4 * which);
  endfunction

  // Drive one cycle of slice beats and add them to the model, saturating at 32 bits
  task automatic bw_beats_now(input [P_SLICES*PARTS*BW_MON_W-1:0] part_beats,
                              input [P_SLICES*BW_MON_W-1:0] none_beats);
    bw_mon_part = part_beats;
    bw_mon_none = none_beats;
    for (int s = 0; s < P_SLICES; s++) begin
      for (int p = 0; p < PARTS; p++) bw_model[p] += part_beats[(s*PARTS+p)*BW_MON_W+:BW_MON_W];
      bw_model[PARTS] += none_beats[s*BW_MON_W+:BW_MON_W];
    end
    for (int m = 0; m <= PARTS; m++) if (bw_model[m] > 64'hFFFF_FFFF) bw_model[m] = 64'hFFFF_FFFF;
    @(negedge clk);
    bw_mon_part = '0;
    bw_mon_none = '0;
  endtask

  // Beats of one slice and partition in a cycle: none, one AR or AW, or both
  function automatic [BW_MON_W-1:0] bw_random_beats();
    case ($urandom % 4)
      0, 1: return BW_MON_W'(0);
      2: return BW_MON_W'(2);
      default: return BW_MON_W'(4);
    endcase
  endfunction

  task automatic bw_random_cycle();
    reg [P_SLICES*PARTS*BW_MON_W-1:0] part_beats;
    reg [P_SLICES*BW_MON_W-1:0] none_beats;
    for (int i = 0; i < P_SLICES * PARTS; i++) part_beats[i*BW_MON_W+:BW_MON_W] = bw_random_beats();
    for (int s = 0; s < P_SLICES; s++) none_beats[s*BW_MON_W+:BW_MON_W] = bw_random_beats();
    bw_beats_now(part_beats, none_beats);
  endtask

  task automatic bw_check_monitors(input string what);
    repeat (3) @(negedge clk);
    for (int m = 0; m <= PARTS; m++)
      read_reg(bw_beats_reg(m), 32'(bw_model[m]), $sformatf("%s: monitor %0d", what, m));
  endtask

  // A write to one monitor with beats on every monitor at an offset from its access phase.
  // A beat reaches the block two cycles after its handshake and must be counted within three,
  // so beats up to the cycle before the access phase are cleared and beats from two cycles after
  // it on (handshakes from the cycle of the write on) are counted after the clear. The two
  // cycles between may go either way.
  task automatic bw_clear_race(input integer which, input integer offset);
    reg [P_SLICES*PARTS*BW_MON_W-1:0] part_beats;
    reg [P_SLICES*BW_MON_W-1:0] none_beats;
    reg [31:0] word;
    longint beats;
    bit err;
    string what;
    what = $sformatf("monitor %0d cleared with beats at offset %0d", which, offset);
    for (int i = 0; i < P_SLICES * PARTS; i++)
      part_beats[i*BW_MON_W+:BW_MON_W] = BW_MON_W'(2 + 2 * (i % 2));
    for (int s = 0; s < P_SLICES; s++)
      none_beats[s*BW_MON_W+:BW_MON_W] = BW_MON_W'(4 - 2 * (s % 2));
    beats = 0;
    for (int s = 0; s < P_SLICES; s++) begin
      beats += (which == PARTS) ? none_beats[s*BW_MON_W+:BW_MON_W] :
          part_beats[(s*PARTS+which)*BW_MON_W+:BW_MON_W];
    end
    fork
      race_write(4, bw_beats_reg(which), $urandom, 4'($urandom), what);
      begin
        @(negedge clk);
        repeat (5 + offset) @(negedge clk);
        bw_beats_now(part_beats, none_beats);
      end
    join
    if (offset < 0) begin
      bw_model[which] = 0;
    end else if (offset >= 2) begin
      bw_model[which] = beats;
    end else begin
      repeat (3) @(negedge clk);
      apb(1'b0, bw_beats_reg(which), 32'd0, 4'h0, word, err);
      check(!err && (word == 32'd0 || word == 32'(beats)), $sformatf(
            "%s: %0d, expected 0 or %0d", what, word, beats));
      $display("tb_isl_cfg: %s: the beats are %s", what, word == 0 ? "cleared" : "kept");
      bw_model[which] = word;
    end
    bw_check_monitors(what);
  endtask

  // Start one monitor at a value near the top, as if that many beats had been counted
  task automatic bw_preload(input integer which, input [31:0] value);
    case (which)
      0: dut.u_mon.g_bw[0].u_count.cf_count = value;
      1: dut.u_mon.g_bw[1].u_count.cf_count = value;
      2: dut.u_mon.g_bw[2].u_count.cf_count = value;
      3: dut.u_mon.g_bw[3].u_count.cf_count = value;
      4: dut.u_mon.g_bw[4].u_count.cf_count = value;
      5: dut.u_mon.g_bw[5].u_count.cf_count = value;
      6: dut.u_mon.g_bw[6].u_count.cf_count = value;
      7: dut.u_mon.g_bw[7].u_count.cf_count = value;
      default: dut.u_mon.g_bw[8].u_count.cf_count = value;
    endcase
    bw_model[which] = value;
  endtask

  task automatic bw_monitors();
    reg [P_SLICES*PARTS*BW_MON_W-1:0] part_beats;
    reg [P_SLICES*BW_MON_W-1:0] none_beats;
    reg [31:0] unused;
    bit err;
    for (int m = 0; m <= PARTS; m++) bw_model[m] = 0;
    bw_check_monitors("after reset");

    // Sum the slices, several of them charging in one cycle
    for (int cyc = 0; cyc < 300; cyc++) bw_random_cycle();
    bw_check_monitors("random beats from every slice");
    part_beats = '0;
    none_beats = '0;
    for (int s = 0; s < P_SLICES; s++) begin
      part_beats[(s*PARTS+5)*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
      part_beats[(s*PARTS+s)*BW_MON_W+:BW_MON_W] = BW_MON_W'(2);
      none_beats[s*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
    end
    bw_beats_now(part_beats, none_beats);
    bw_check_monitors("every slice charging partition 5 and no partition in one cycle");
    for (int i = 0; i < P_SLICES * PARTS; i++) part_beats[i*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
    for (int cyc = 0; cyc < 5; cyc++) bw_beats_now(part_beats, none_beats);
    bw_check_monitors("sixteen beats on every monitor in each of five cycles");

    // A write of any value clears its own monitor alone
    for (int m = 0; m <= PARTS; m++) begin
      apb(1'b1, bw_beats_reg(m), $urandom, (m % 3 == 2) ? 4'h0 : 4'($urandom), unused, err);
      check(!err, $sformatf("write to monitor %0d refused", m));
      bw_model[m] = 0;
      bw_check_monitors($sformatf("after monitor %0d cleared", m));
      bw_random_cycle();
    end

    // Beats meeting the clear
    for (int m = 0; m <= PARTS; m++) begin
      for (int offset = -3; offset <= 3; offset++) bw_clear_race(m, offset);
    end

    // Saturate on an exact hit and on a step across the top
    // The checker would see the preload as a monitor step, so it is off while the values land.
    $assertoff(0, dut.u_isl_cfg_sva);
    @(negedge clk);
    bw_preload(0, 32'hFFFF_FFF0);
    bw_preload(3, 32'hFFFF_FFF2);
    bw_preload(5, 32'h0FFF_FFFC);
    bw_preload(PARTS, 32'hFFFF_FFE9);
    repeat (2) @(negedge clk);
    $asserton(0, dut.u_isl_cfg_sva);
    part_beats = '0;
    none_beats = '0;
    for (int s = 0; s < P_SLICES; s++) begin
      part_beats[(s*PARTS+0)*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
      part_beats[(s*PARTS+3)*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
      part_beats[(s*PARTS+5)*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
      none_beats[s*BW_MON_W+:BW_MON_W] = BW_MON_W'(4);
    end
    bw_beats_now(part_beats, none_beats);
    bw_check_monitors("sixteen beats onto the top, across it and across bit 28");
    check(
        bw_model[0] == 64'hFFFF_FFFF && bw_model[3] == 64'hFFFF_FFFF &&
            bw_model[5] == 64'h1000_000C && bw_model[PARTS] == 64'hFFFF_FFF9,
        "model did not reach the top");
    for (int cyc = 0; cyc < 4; cyc++) bw_beats_now(part_beats, none_beats);
    bw_check_monitors("held at the top");
    write_reg(REG_BW_BEATS0, 32'd0, 1'b0, "clear a saturated monitor");
    bw_model[0] = 0;
    bw_random_cycle();
    bw_check_monitors("count restarts after clearing a saturated monitor");
  endtask

  integer part;
  integer event_bit;
  integer race_offset;
  reg [LINE_W-1:0] line;
  reg [31:0] word;
  bit err;

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b1;
    use_small = 1'b0;
    psel_small = 1'b0;
    xb_err_valid = 1'b0;
    xb_err_kind = '0;
    xb_err_slice = '0;
    xb_err_info = '0;
    xb_err_many = 1'b0;
    mt_done = 1'b0;
    mt_err = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tp_gen = '0;
    wc_win_state = '0;
    sl_err_valid = '0;
    sl_err_kind = '0;
    sl_err_addr = '0;
    sl_err_info = '0;
    sl_err_more = '0;
    sl_err_drops = '0;
    tp_occ_inc = '0;
    tp_occ_dec = '0;
    of_cnt_offer = '0;
    of_cnt_accept = '0;
    of_cnt_skip = '0;
    bw_hold = '0;
    bw_mon_part = '0;
    bw_mon_none = '0;
    pf_cnt_issue = 1'b0;
    sl_pf_drop = '0;
    sl_pf_read = '0;
    sl_pf_late = '0;
    mt_busy = 1'b0;

    // Start high so a two-state start still sees a reset edge
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values
    $display("tb_isl_cfg: reset values");
    read_reg(REG_ID, 32'h4953_4C04, "ID");
    read_reg(REG_COMMIT, 32'd0, "COMMIT after reset");
    for (part = 0; part < PARTS; part = part + 1) begin
      read_reg(REG_SHADOW_MASK0 + 4 * part, 32'h0000_FFFF, "shadow mask after reset");
      read_reg(REG_MASK0 + 4 * part, 32'h0000_FFFF, "committed mask after reset");
    end
    read_reg(REG_SHADOW_PINNED, 32'd0, "shadow pinned after reset");
    read_reg(REG_ERR_STATUS, 32'd0, "error status after reset");
    read_reg(REG_ERR_ENABLE, 32'h0000_003F, "error enable after reset");
    read_reg(REG_ERR_SCRUB_COUNT, 32'd0, "dropped-scrub count after reset");
    read_reg(REG_ERR_SCRUB_ADDR, 32'd0, "dropped-scrub address after reset");
    write_reg(REG_ERR_ENABLE, 32'd0, 1'b0, "disable interrupts");
    check(cf_masks == '1 && cf_pinned == '0 && cf_gen == '0, "committed outputs after reset");

    // Byte strobes
    $display("tb_isl_cfg: byte strobes");
    apb(1'b1, REG_SHADOW_MASK0, 32'h0000_1234, 4'b0001, word, err);
    check(!err, "strobed write accepted");
    read_reg(REG_SHADOW_MASK0, 32'h0000_FF34, "mask 0 after low byte write");
    write_reg(REG_SHADOW_MASK0, 32'hFFFF_FFFF, 1'b0, "mask 0 restore");
    read_reg(REG_SHADOW_MASK0, 32'h0000_FFFF, "upper bits not stored");

    // Good commit
    $display("tb_isl_cfg: commit");
    write_reg(REG_SHADOW_MASK0 + 4 * 3, 32'h0000_00F0, 1'b0, "mask 3");
    write_reg(REG_SHADOW_PINNED, 32'h0000_000F, 1'b0, "pinned");
    read_reg(REG_MASK0 + 4 * 3, 32'h0000_FFFF, "committed mask 3 before commit");
    write_reg(REG_COMMIT, 32'd1, 1'b0, "commit");
    read_reg(REG_COMMIT, 32'h0000_0101, "generation 1, slices pending");
    read_reg(REG_MASK0 + 4 * 3, 32'h0000_00F0, "committed mask 3");
    read_reg(REG_PINNED, 32'h0000_000F, "committed pinned");
    check(cf_gen == 8'd1 && cf_masks[3*P_WAYS+:P_WAYS] == 16'h00F0 && cf_pinned == 16'h000F,
          "committed outputs after commit");

    // Adoption by the slices
    tp_gen = {P_SLICES{8'd1}};
    read_reg(REG_COMMIT, 32'h0000_0001, "generation 1 adopted");
    tp_gen = 32'h0401_0201;
    read_reg(REG_SLICE_GEN, 32'h0401_0201, "slice generations");
    tp_gen = {P_SLICES{8'd1}};

    // Refused commits
    $display("tb_isl_cfg: refused commits");
    write_reg(REG_SHADOW_MASK0 + 4 * 5, 32'h0000_0003, 1'b0, "mask 5 inside pinned ways");
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit leaving partition 5 without a way");
    read_reg(REG_COMMIT, 32'h0000_0001, "generation unchanged after refusal");
    check(cf_masks[5*P_WAYS+:P_WAYS] == 16'hFFFF, "committed mask 5 unchanged");
    write_reg(REG_SHADOW_MASK0 + 4 * 5, 32'h0000_0013, 1'b0, "mask 5 with one free way");
    mt_busy = 1'b1;
    write_reg(REG_COMMIT, 32'd1, 1'b1, "commit while maintenance runs");
    mt_busy = 1'b0;
    write_reg(REG_COMMIT, 32'd0, 1'b0, "COMMIT write without GO");
    read_reg(REG_COMMIT, 32'h0000_0001, "generation still 1");
    write_reg(REG_COMMIT, 32'd1, 1'b0, "commit after fixes");
    read_reg(REG_COMMIT, 32'h0000_0102, "generation 2");
    read_reg(REG_MASK0 + 4 * 5, 32'h0000_0013, "committed mask 5");
    tp_gen = {P_SLICES{8'd2}};

    // Window commits and the busy state of the transition
    $display("tb_isl_cfg: window commits");
    window_commits();

    // Window registers
    write_reg(REG_SHADOW_WIN1_BASE, 32'hFFFF_FFFF, 1'b0, "window 1 base");
    read_reg(REG_SHADOW_WIN1_BASE, 32'((64'd1 << PAGE_W) - 1), "window 1 base width");
    read_reg(REG_WIN1_BASE, 32'd0, "committed window 1 base before commit");

    // Byte strobes on the page registers
    $display("tb_isl_cfg: page register strobes");
    page_strobes();

    // Access errors
    $display("tb_isl_cfg: access errors");
    read_err(12'hFFC, "unknown offset");
    read_err(REG_ID + 12'h2, "unaligned offset");
    write_reg(REG_ID, 32'd0, 1'b1, "write to ID");
    write_reg(REG_MASK0, 32'd0, 1'b1, "write to committed mask");
    write_reg(REG_OCC0, 32'd0, 1'b1, "write to occupancy");
    write_reg(REG_MNT_STATUS, 32'd0, 1'b0, "MNT_STATUS write without a clear");
    write_reg(REG_MNT_CTRL, 32'h0000_0216, 1'b0, "maintenance fields");
    read_reg(REG_MNT_CTRL, 32'h0000_0216, "maintenance fields stored");
    write_reg(REG_MNT_SET, 32'h000F_07FF, 1'b0, "maintenance set and way");
    read_reg(REG_MNT_SET, 32'h000F_07FF, "maintenance set and way stored");

    // Window state readback
    wc_win_state = 16'h1B2E;
    read_reg(REG_WIN_STATE, 32'h0000_1B2E, "window states");
    wc_win_state = '0;

    // Maintenance starts, status and interrupt
    $display("tb_isl_cfg: maintenance");
    maintenance();
    $display("tb_isl_cfg: DONE meeting its clear");
    for (race_offset = -1; race_offset <= 1; race_offset = race_offset + 1) begin
      done_clear_race(race_offset);
    end

    // Error logs
    $display("tb_isl_cfg: error logs");
    line = LINE_W'(36'h9_1234_5678);
    error_event(4'b0010, ERR_UNCORR[2:0], line, 16'hBEE0);
    read_reg(REG_ERR_STATUS, 32'h0000_0002, "uncorrectable status");
    read_reg(REG_ERR_UNCORR_ADDR, (line + 1) & 32'hFFFF_FFFF, "uncorrectable address");
    read_reg(REG_ERR_UNCORR_INFO, log_info(line + 1, 1, ERR_UNCORR[2:0], 16'hBEE1, 1'b0),
             "uncorrectable info");
    check(!irq, "no interrupt while disabled");
    write_reg(REG_ERR_ENABLE, 32'h0000_003F, 1'b0, "enable interrupts");
    repeat (2) @(negedge clk);
    check(irq, "interrupt for enabled status");
    error_event(4'b0100, ERR_UNCORR[2:0], line, 16'h0001);
    read_reg(REG_ERR_UNCORR_INFO, log_info(line + 1, 1, ERR_UNCORR[2:0], 16'hBEE1, 1'b1),
             "second uncorrectable error only sets overflow");
    write_reg(REG_ERR_STATUS, 32'h0000_0002, 1'b0, "clear uncorrectable status");
    read_reg(REG_ERR_STATUS, 32'h0000_0000, "status cleared");
    word = log_info(line + 1, 1, ERR_UNCORR[2:0], 16'hBEE1, 1'b0) & 32'h7FFF_FFFF;
    read_reg(REG_ERR_UNCORR_INFO, word, "log re-armed, fields kept");
    repeat (2) @(negedge clk);
    check(!irq, "interrupt cleared");

    error_event(4'b0101, ERR_PARITY[2:0], line, 16'h00A0);
    read_reg(REG_ERR_PARITY_INFO, log_info(line, 0, ERR_PARITY[2:0], 16'h00A0, 1'b1),
             "two parity errors in one cycle log slice 0 with overflow");
    read_reg(REG_ERR_PARITY_ADDR, line & 32'hFFFF_FFFF, "parity address");

    error_event(4'b1001, ERR_MEM_WRITE[2:0], line, 16'h0055);
    read_reg(REG_ERR_STATUS, 32'h0000_0018, "parity and memory write status");
    read_reg(REG_ERR_MEM_INFO, log_info(line, 0, ERR_MEM_WRITE[2:0], 16'h0055, 1'b1),
             "memory log kind");
    error_event(4'b0100, ERR_MEM_READ[2:0], line, 16'h0066);
    read_reg(REG_ERR_STATUS, 32'h0000_001C, "memory read status");
    read_reg(REG_ERR_MEM_ADDR, line & 32'hFFFF_FFFF, "memory log keeps the first address");

    error_event(4'b0110, ERR_CORR[2:0], line, 16'h0000);
    error_event(4'b0001, ERR_CORR[2:0], line, 16'h0000);
    word = log_info(line + 1, 1, ERR_CORR[2:0], 16'd3, 1'b1);
    read_reg(REG_ERR_CORR_COUNT, word, "corrected count and first error");
    read_reg(REG_ERR_CORR_ADDR, (line + 1) & 32'hFFFF_FFFF, "corrected address");

    error_event(4'b1000, ERR_PROTO[2:0], line, 16'h7777);
    read_reg(REG_ERR_PROTO_INFO, {1'b1, 1'b0, 3'b000, ERR_PROTO[2:0], 2'b00, 2'd3, 4'd0, 16'h777A},
             "protocol log");

    // Crossbar protocol events
    $display("tb_isl_cfg: crossbar protocol events");
    write_reg(REG_ERR_STATUS, 32'h0000_0020, 1'b0, "clear protocol status");
    xbar_event(ERR_KIND_NO_CREDIT, 2, 16'h3105, 1'b0, 1'b0);
    read_reg(REG_ERR_STATUS, 32'h0000_003D, "protocol status from the crossbar");
    read_reg(REG_ERR_PROTO_INFO, {
             1'b1, 1'b0, 3'b000, ERR_KIND_NO_CREDIT, 2'b00, 2'd2, 4'd0, 16'h3105},
             "crossbar request without a credit logged");
    xbar_event(ERR_KIND_NO_SLICE, 1, 16'h5640, 1'b0, 1'b0);
    read_reg(REG_ERR_PROTO_INFO, {
             1'b1, 1'b1, 3'b000, ERR_KIND_NO_CREDIT, 2'b00, 2'd2, 4'd0, 16'h3105},
             "second crossbar event only sets overflow");
    write_reg(REG_ERR_STATUS, 32'h0000_0020, 1'b0, "clear protocol status again");
    xbar_event(ERR_KIND_NO_SLICE, 3, 16'h7241, 1'b1, 1'b0);
    read_reg(REG_ERR_PROTO_INFO, {1'b1, 1'b1, 3'b000, ERR_KIND_NO_SLICE, 2'b00, 2'd3, 4'd0, 16'h7241
             }, "crossbar event with several messages sets overflow");
    write_reg(REG_ERR_STATUS, 32'h0000_0020, 1'b0, "clear protocol status a third time");
    xbar_event(ERR_KIND_NO_SLICE, 0, 16'h1111, 1'b0, 1'b1);
    read_reg(REG_ERR_PROTO_INFO, {1'b1, 1'b1, 3'b000, ERR_PROTO[2:0], 2'b00, 2'd2, 4'd0, 16'h2222},
             "slice event wins over a crossbar event in the same cycle");

    write_reg(REG_ERR_STATUS, 32'h0000_003F, 1'b0, "clear all status");
    read_reg(REG_ERR_CORR_COUNT, log_info(line + 1, 1, ERR_CORR[2:0], 16'd0, 1'b0) & 32'h7FFF_FFFF,
             "corrected count cleared, log re-armed");

    // Event timing and interrupt enables
    $display("tb_isl_cfg: event timing");
    for (event_bit = 0; event_bit < ERR_BITS; event_bit = event_bit + 1) begin
      event_timing(event_bit, event_bit % P_SLICES, 1'b1, 1'b0);
      event_timing(event_bit, (event_bit + 1) % P_SLICES, 1'b1, 1'b1);
      event_timing(event_bit, (event_bit + 2) % P_SLICES, 1'b0, 1'b0);
    end

    // Events meeting the clear of their status bit
    $display("tb_isl_cfg: events meeting their clear");
    for (race_offset = -4; race_offset <= 2; race_offset = race_offset + 1) begin
      clear_race(ERR_CORR, race_offset);
      clear_race(ERR_UNCORR, race_offset);
      clear_race(ERR_MEM_READ, race_offset);
      clear_race(ERR_PROTO, race_offset);
    end

    // Corrected count saturation
    $display("tb_isl_cfg: corrected count saturation");
    corr_saturation();
    write_reg(REG_ERR_STATUS, 32'h0000_003F, 1'b0, "clear all status after the count");

    // Events passed on with further events of their kind
    $display("tb_isl_cfg: events with further events");
    merged_events();

    // Dropped-scrub log
    $display("tb_isl_cfg: dropped-scrub log");
    scrub_log();
    $display("tb_isl_cfg: dropped scrubs meeting the CORR clear");
    for (race_offset = -4; race_offset <= 2; race_offset = race_offset + 1) begin
      scrub_clear_race(race_offset);
    end
    $display("tb_isl_cfg: dropped-scrub count saturation");
    scrub_saturation();
    write_reg(REG_ERR_ENABLE, 32'h0000_0000, 1'b0, "interrupts off after the timing checks");

    // Occupancy
    $display("tb_isl_cfg: occupancy");
    @(negedge clk);
    tp_occ_inc = '0;
    tp_occ_inc[0*PARTS+2] = 1'b1;
    tp_occ_inc[1*PARTS+2] = 1'b1;
    tp_occ_inc[3*PARTS+2] = 1'b1;
    tp_occ_inc[2*PARTS+7] = 1'b1;
    repeat (5) @(negedge clk);
    tp_occ_inc = '0;
    tp_occ_dec[1*PARTS+2] = 1'b1;
    @(negedge clk);
    tp_occ_dec = '0;
    repeat (3) @(negedge clk);
    read_reg(REG_OCC0 + 4 * 2, 32'd14, "partition 2 occupancy");
    read_reg(REG_OCC0 + 4 * 7, 32'd5, "partition 7 occupancy");
    read_reg(REG_OCC0, 32'd0, "partition 0 occupancy");

    // L2 stash offer counters
    $display("tb_isl_cfg: L2 stash offer counters");
    l2s_counters();

    // Bandwidth limits and beat monitors
    $display("tb_isl_cfg: bandwidth limit registers");
    bw_registers();
    $display("tb_isl_cfg: bandwidth limit commits");
    bw_refusals();
    $display("tb_isl_cfg: BW_HELD");
    bw_held();
    $display("tb_isl_cfg: beat monitors");
    bw_monitors();

    // Prefetch settings and counters
    $display("tb_isl_cfg: prefetch registers");
    pf_registers();
    $display("tb_isl_cfg: prefetch commits");
    pf_refusals();
    $display("tb_isl_cfg: prefetch counters");
    pf_counters();

    // Reset in the middle of a transfer
    $display("tb_isl_cfg: reset");
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_SHADOW_PINNED;
    pwdata = 32'h0000_00FF;
    pstrb  = 4'hF;
    rst_n  = 1'b0;
    @(negedge clk);
    psel  = 1'b0;
    rst_n = 1'b1;
    read_reg(REG_SHADOW_PINNED, 32'd0, "pinned after reset");

    // Transfer whose setup phase meets the reset
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = REG_ID;
    pstrb  = 4'h0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    check(!pready, "wait state for a setup phase in reset");
    @(posedge clk);
    check(pready && !pslverr && (prdata == 32'h4953_4C04), "read completes after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_reg(REG_COMMIT, 32'h0000_0100, "generation after reset");
    read_reg(REG_OCC0 + 4 * 2, 32'd0, "occupancy after reset");
    for (counter = 0; counter < 3; counter = counter + 1)
    read_reg(l2s_reg(counter), 32'd0, $sformatf("%s after reset", l2s_name(counter)));
    for (int p = 0; p < PARTS; p++) begin
      read_reg(REG_SHADOW_BW0 + 4 * p, 32'd0, $sformatf("SHADOW_BW[%0d] after reset", p));
      read_reg(REG_BW0 + 4 * p, 32'd0, $sformatf("BW[%0d] after reset", p));
      read_reg(REG_BW_BEATS0 + 4 * p, 32'd0, $sformatf("BW_BEATS[%0d] after reset", p));
    end
    read_reg(REG_BW_BEATS_NONE, 32'd0, "BW_BEATS_NONE after reset");
    check(cf_bw_en == '0 && cf_bw_rate == '0 && cf_bw_burst == '0, "committed limits after reset");
    pf_check_reset("after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_cfg: FAILED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "tb_isl_cfg: watchdog expired");
  end

endmodule
