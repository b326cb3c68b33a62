// Tag pipeline RO grant proof

module isl_tag_ro_unit (
    clk,
    rst_n,
    tp_valid_p2,
    tp_kind_p2,
    tp_addr_p2,
    tp_act_win_base,
    tp_act_win_limit,
    wc_win_state,
    tp_valid_p3,
    tp_valid_p4,
    tp_valid_p5,
    tp_dc_valid,
    tp_dc_grant,
    tp_rs_valid,
    tp_rs_grant,
    tp_ms_alloc_valid,
    tp_ms_alloc_grant,
    tp_tag_we_p5,
    tp_tag_set_p5,
    tp_way_p5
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
  `include "isl_tag_fields.vh"

  input clk;
  input rst_n;
  input tp_valid_p2;
  input [OPK_W-1:0] tp_kind_p2;
  input [LINE_W-1:0] tp_addr_p2;
  input [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  input [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  input [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  input tp_valid_p3;
  input tp_valid_p4;
  input tp_valid_p5;
  input tp_dc_valid;
  input [GNT_W-1:0] tp_dc_grant;
  input tp_rs_valid;
  input [GNT_W-1:0] tp_rs_grant;
  input tp_ms_alloc_valid;
  input [GNT_W-1:0] tp_ms_alloc_grant;
  input tp_tag_we_p5;
  input [TAG_SET_W-1:0] tp_tag_set_p5;
  input [WAY_W-1:0] tp_way_p5;

  integer w;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Find at P2 whether the line lies in a window that is opening or open
  wire [PAGE_W-1:0] page_p2 = tp_addr_p2[LINE_W-1:LINE_W-PAGE_W];
  reg in_window_p2;
  reg [WIN_ST_W-1:0] state;

  always @* begin
    in_window_p2 = 1'b0;
    for (w = 0; w < WINDOWS; w = w + 1) begin
      state = wc_win_state[w*WIN_ST_W+:WIN_ST_W];
      if ((page_p2 >= tp_act_win_base[w*PAGE_W+:PAGE_W]) &&
          (page_p2 <= tp_act_win_limit[w*PAGE_W+:PAGE_W]) &&
          ((state == WIN_OPENING) || (state == WIN_OPEN)))
        in_window_p2 = 1'b1;
    end
  end

  // Carry it and the op kind down to P5
  reg in_window_p3;
  reg in_window_p4;
  reg in_window_p5;
  reg core_p3;
  reg core_p4;
  reg core_p5;

  always @(posedge clk) begin
    if (tp_valid_p2) begin
      in_window_p3 <= in_window_p2;
      core_p3 <= tp_kind_p2 == OPK_CORE;
    end
    if (tp_valid_p3) begin
      in_window_p4 <= in_window_p3;
      core_p4 <= core_p3;
    end
    if (tp_valid_p4) begin
      in_window_p5 <= in_window_p4;
      core_p5 <= core_p4;
    end
  end

  wire ro_p5 = (tp_dc_valid && (tp_dc_grant == GNT_RO)) || (tp_rs_valid && (tp_rs_grant == GNT_RO)) ||
      (tp_ms_alloc_valid && (tp_ms_alloc_grant == GNT_RO));

  // Property 3, tag pipeline part: RO only for a core read in a window, and never tracked
  always @* begin
    if (rst_n && ro_p5) begin
      assert (tp_valid_p5 && in_window_p5 && core_p5);
      if (tp_tag_we_p5)
        assert (tp_tag_set_p5[tp_way_p5*WAY_CELL_W+WAY_PRES+:P_CORES] == {P_CORES{1'b0}});
    end
  end

endmodule
