// Snoop engine reset equivalence

module isl_snoop_equiv (
    clk,
    rst_n,
    tp_sn_alloc_valid,
    tp_sn_alloc_idx,
    tp_sn_alloc_op,
    tp_sn_alloc_tgt,
    tp_sn_alloc_addr,
    tp_sn_alloc_way,
    tp_sn_alloc_victim,
    tp_sn_alloc_wb_valid,
    tp_sn_alloc_wb_idx,
    tp_sn_alloc_stash,
    tp_sn_alloc_stag,
    sn_sa_ready,
    tp_lk_addr_p1,
    xb_snp_acc,
    of_snp_sel,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    xb_wd_home,
    xb_wd_last,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_beat,
    xb_wd_poison,
    xb_wd_data,
    wc_rs_valid,
    wc_rs_op,
    wc_rs_win,
    wc_rs_base,
    wc_rs_limit,
    fe_cp_ready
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

  localparam ERR_KIND_W = 3;
  localparam ERR_INFO_W = 16;
  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  input wire clk;
  input wire rst_n;
  input wire tp_sn_alloc_valid;
  input wire [SNP_W-1:0] tp_sn_alloc_idx;
  input wire [SNP_OP_W-1:0] tp_sn_alloc_op;
  input wire [P_CORES-1:0] tp_sn_alloc_tgt;
  input wire [LINE_W-1:0] tp_sn_alloc_addr;
  input wire [WAY_W-1:0] tp_sn_alloc_way;
  input wire tp_sn_alloc_victim;
  input wire tp_sn_alloc_wb_valid;
  input wire [WB_W-1:0] tp_sn_alloc_wb_idx;
  input wire tp_sn_alloc_stash;
  input wire [STASH_TAG_W-1:0] tp_sn_alloc_stag;
  input wire sn_sa_ready;
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  input wire [P_CORES-1:0] xb_snp_acc;
  input wire of_snp_sel;
  input wire [P_CORES-1:0] xb_sr_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  input wire [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  input wire [HOME_LOCAL_W-1:0] xb_wd_home;
  input wire xb_wd_last;
  input wire xb_wd_valid;
  input wire [CORE_W-1:0] xb_wd_core;
  input wire xb_wd_beat;
  input wire xb_wd_poison;
  input wire [BEAT_BITS-1:0] xb_wd_data;
  input wire wc_rs_valid;
  input wire [SNP_OP_W-1:0] wc_rs_op;
  input wire [WIN_IDX_W-1:0] wc_rs_win;
  input wire [PAGE_W-1:0] wc_rs_base;
  input wire [PAGE_W-1:0] wc_rs_limit;
  input wire fe_cp_ready;

  // Collect the outputs of each copy
  wire [P_SNPS-1:0] original_sn_free;
  wire original_sn_lk_hit_p2;
  wire [P_WAYS-1:0] original_sn_lk_wmask_p2;
  wire original_sn_rel_valid;
  wire [LINE_W-1:0] original_sn_rel_addr;
  wire [P_CORES-1:0] original_sn_snp_tgt;
  wire [SNP_OP_W-1:0] original_sn_snp_op;
  wire [LINE_W-1:0] original_sn_snp_addr;
  wire [LINE_W-1:0] original_sn_snp_limit;
  wire [HOME_LOCAL_W-1:0] original_sn_snp_home;
  wire original_sn_rs_ready;
  wire original_sn_rs_done;
  wire [WIN_IDX_W-1:0] original_sn_rs_win;
  wire original_sn_cp_valid;
  wire [LINE_W-1:0] original_sn_cp_addr;
  wire [SNP_OP_W-1:0] original_sn_cp_op;
  wire [P_CORES-1:0] original_sn_cp_tgt;
  wire original_sn_cp_hasdata;
  wire [LINE_BITS-1:0] original_sn_cp_data;
  wire [1:0] original_sn_cp_poison;
  wire original_sn_wb_valid;
  wire [WB_W-1:0] original_sn_wb_idx;
  wire original_sn_wb_hasdata;
  wire [LINE_BITS-1:0] original_sn_wb_data;
  wire [1:0] original_sn_wb_poison;
  wire original_sn_sa_valid;
  wire [STASH_TAG_W-1:0] original_sn_sa_tag;
  wire [LINE_W-1:0] original_sn_sa_addr;
  wire original_sn_snp_wait;
  wire original_sn_err_valid;
  wire [ERR_KIND_W-1:0] original_sn_err_kind;
  wire [LINE_W-1:0] original_sn_err_addr;
  wire [ERR_INFO_W-1:0] original_sn_err_info;
  wire original_sn_err_more;

  wire [P_SNPS-1:0] mutant_sn_free;
  wire mutant_sn_lk_hit_p2;
  wire [P_WAYS-1:0] mutant_sn_lk_wmask_p2;
  wire mutant_sn_rel_valid;
  wire [LINE_W-1:0] mutant_sn_rel_addr;
  wire [P_CORES-1:0] mutant_sn_snp_tgt;
  wire [SNP_OP_W-1:0] mutant_sn_snp_op;
  wire [LINE_W-1:0] mutant_sn_snp_addr;
  wire [LINE_W-1:0] mutant_sn_snp_limit;
  wire [HOME_LOCAL_W-1:0] mutant_sn_snp_home;
  wire mutant_sn_rs_ready;
  wire mutant_sn_rs_done;
  wire [WIN_IDX_W-1:0] mutant_sn_rs_win;
  wire mutant_sn_cp_valid;
  wire [LINE_W-1:0] mutant_sn_cp_addr;
  wire [SNP_OP_W-1:0] mutant_sn_cp_op;
  wire [P_CORES-1:0] mutant_sn_cp_tgt;
  wire mutant_sn_cp_hasdata;
  wire [LINE_BITS-1:0] mutant_sn_cp_data;
  wire [1:0] mutant_sn_cp_poison;
  wire mutant_sn_wb_valid;
  wire [WB_W-1:0] mutant_sn_wb_idx;
  wire mutant_sn_wb_hasdata;
  wire [LINE_BITS-1:0] mutant_sn_wb_data;
  wire [1:0] mutant_sn_wb_poison;
  wire mutant_sn_sa_valid;
  wire [STASH_TAG_W-1:0] mutant_sn_sa_tag;
  wire [LINE_W-1:0] mutant_sn_sa_addr;
  wire mutant_sn_snp_wait;
  wire mutant_sn_err_valid;
  wire [ERR_KIND_W-1:0] mutant_sn_err_kind;
  wire [LINE_W-1:0] mutant_sn_err_addr;
  wire [ERR_INFO_W-1:0] mutant_sn_err_info;
  wire mutant_sn_err_more;

  isl_snoop #(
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
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .tp_sn_alloc_valid(tp_sn_alloc_valid),
      .tp_sn_alloc_idx(tp_sn_alloc_idx),
      .tp_sn_alloc_op(tp_sn_alloc_op),
      .tp_sn_alloc_tgt(tp_sn_alloc_tgt),
      .tp_sn_alloc_addr(tp_sn_alloc_addr),
      .tp_sn_alloc_way(tp_sn_alloc_way),
      .tp_sn_alloc_victim(tp_sn_alloc_victim),
      .tp_sn_alloc_wb_valid(tp_sn_alloc_wb_valid),
      .tp_sn_alloc_wb_idx(tp_sn_alloc_wb_idx),
      .tp_sn_alloc_stash(tp_sn_alloc_stash),
      .tp_sn_alloc_stag(tp_sn_alloc_stag),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .xb_snp_acc(xb_snp_acc),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .xb_wd_home(xb_wd_home),
      .xb_wd_last(xb_wd_last),
      .xb_wd_valid(xb_wd_valid),
      .xb_wd_core(xb_wd_core),
      .xb_wd_beat(xb_wd_beat),
      .xb_wd_poison(xb_wd_poison),
      .xb_wd_data(xb_wd_data),
      .wc_rs_valid(wc_rs_valid),
      .wc_rs_op(wc_rs_op),
      .wc_rs_win(wc_rs_win),
      .wc_rs_base(wc_rs_base),
      .wc_rs_limit(wc_rs_limit),
      .fe_cp_ready(fe_cp_ready),
      .sn_free(original_sn_free),
      .sn_lk_hit_p2(original_sn_lk_hit_p2),
      .sn_lk_wmask_p2(original_sn_lk_wmask_p2),
      .sn_rel_valid(original_sn_rel_valid),
      .sn_rel_addr(original_sn_rel_addr),
      .sn_snp_tgt(original_sn_snp_tgt),
      .sn_snp_op(original_sn_snp_op),
      .sn_snp_addr(original_sn_snp_addr),
      .sn_snp_limit(original_sn_snp_limit),
      .sn_snp_home(original_sn_snp_home),
      .sn_snp_wait(original_sn_snp_wait),
      .of_snp_sel(of_snp_sel),
      .sn_rs_ready(original_sn_rs_ready),
      .sn_rs_done(original_sn_rs_done),
      .sn_rs_win(original_sn_rs_win),
      .sn_cp_valid(original_sn_cp_valid),
      .sn_cp_addr(original_sn_cp_addr),
      .sn_cp_op(original_sn_cp_op),
      .sn_cp_tgt(original_sn_cp_tgt),
      .sn_cp_hasdata(original_sn_cp_hasdata),
      .sn_cp_data(original_sn_cp_data),
      .sn_cp_poison(original_sn_cp_poison),
      .sn_wb_valid(original_sn_wb_valid),
      .sn_wb_idx(original_sn_wb_idx),
      .sn_wb_hasdata(original_sn_wb_hasdata),
      .sn_wb_data(original_sn_wb_data),
      .sn_wb_poison(original_sn_wb_poison),
      .sn_sa_valid(original_sn_sa_valid),
      .sn_sa_ready(sn_sa_ready),
      .sn_sa_tag(original_sn_sa_tag),
      .sn_sa_addr(original_sn_sa_addr),
      .sn_err_valid(original_sn_err_valid),
      .sn_err_kind(original_sn_err_kind),
      .sn_err_addr(original_sn_err_addr),
      .sn_err_info(original_sn_err_info),
      .sn_err_more(original_sn_err_more)
  );

  isl_snoop_mutant #(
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
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .tp_sn_alloc_valid(tp_sn_alloc_valid),
      .tp_sn_alloc_idx(tp_sn_alloc_idx),
      .tp_sn_alloc_op(tp_sn_alloc_op),
      .tp_sn_alloc_tgt(tp_sn_alloc_tgt),
      .tp_sn_alloc_addr(tp_sn_alloc_addr),
      .tp_sn_alloc_way(tp_sn_alloc_way),
      .tp_sn_alloc_victim(tp_sn_alloc_victim),
      .tp_sn_alloc_wb_valid(tp_sn_alloc_wb_valid),
      .tp_sn_alloc_wb_idx(tp_sn_alloc_wb_idx),
      .tp_sn_alloc_stash(tp_sn_alloc_stash),
      .tp_sn_alloc_stag(tp_sn_alloc_stag),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .xb_snp_acc(xb_snp_acc),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .xb_wd_home(xb_wd_home),
      .xb_wd_last(xb_wd_last),
      .xb_wd_valid(xb_wd_valid),
      .xb_wd_core(xb_wd_core),
      .xb_wd_beat(xb_wd_beat),
      .xb_wd_poison(xb_wd_poison),
      .xb_wd_data(xb_wd_data),
      .wc_rs_valid(wc_rs_valid),
      .wc_rs_op(wc_rs_op),
      .wc_rs_win(wc_rs_win),
      .wc_rs_base(wc_rs_base),
      .wc_rs_limit(wc_rs_limit),
      .fe_cp_ready(fe_cp_ready),
      .sn_free(mutant_sn_free),
      .sn_lk_hit_p2(mutant_sn_lk_hit_p2),
      .sn_lk_wmask_p2(mutant_sn_lk_wmask_p2),
      .sn_rel_valid(mutant_sn_rel_valid),
      .sn_rel_addr(mutant_sn_rel_addr),
      .sn_snp_tgt(mutant_sn_snp_tgt),
      .sn_snp_op(mutant_sn_snp_op),
      .sn_snp_addr(mutant_sn_snp_addr),
      .sn_snp_limit(mutant_sn_snp_limit),
      .sn_snp_home(mutant_sn_snp_home),
      .sn_snp_wait(mutant_sn_snp_wait),
      .of_snp_sel(of_snp_sel),
      .sn_rs_ready(mutant_sn_rs_ready),
      .sn_rs_done(mutant_sn_rs_done),
      .sn_rs_win(mutant_sn_rs_win),
      .sn_cp_valid(mutant_sn_cp_valid),
      .sn_cp_addr(mutant_sn_cp_addr),
      .sn_cp_op(mutant_sn_cp_op),
      .sn_cp_tgt(mutant_sn_cp_tgt),
      .sn_cp_hasdata(mutant_sn_cp_hasdata),
      .sn_cp_data(mutant_sn_cp_data),
      .sn_cp_poison(mutant_sn_cp_poison),
      .sn_wb_valid(mutant_sn_wb_valid),
      .sn_wb_idx(mutant_sn_wb_idx),
      .sn_wb_hasdata(mutant_sn_wb_hasdata),
      .sn_wb_data(mutant_sn_wb_data),
      .sn_wb_poison(mutant_sn_wb_poison),
      .sn_sa_valid(mutant_sn_sa_valid),
      .sn_sa_ready(sn_sa_ready),
      .sn_sa_tag(mutant_sn_sa_tag),
      .sn_sa_addr(mutant_sn_sa_addr),
      .sn_err_valid(mutant_sn_err_valid),
      .sn_err_kind(mutant_sn_err_kind),
      .sn_err_addr(mutant_sn_err_addr),
      .sn_err_info(mutant_sn_err_info),
      .sn_err_more(mutant_sn_err_more)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Note the cycles that follow a cycle out of reset
  reg equiv_loaded = 1'b0;

  always @(posedge clk) equiv_loaded <= rst_n;

  // Compare outputs
  // The P2 way mask reloads at every edge, so its reset value is seen only in reset and in the
  // first cycle after it, when no op can be at P2 because the P2 valid is still reset.
  always @* begin
    assert (original_sn_free == mutant_sn_free);
    assert (original_sn_lk_hit_p2 == mutant_sn_lk_hit_p2);
    if (rst_n && equiv_loaded) assert (original_sn_lk_wmask_p2 == mutant_sn_lk_wmask_p2);
    assert (original_sn_rel_valid == mutant_sn_rel_valid);
    assert (original_sn_rel_addr == mutant_sn_rel_addr);
    assert (original_sn_snp_tgt == mutant_sn_snp_tgt);
    assert (original_sn_snp_op == mutant_sn_snp_op);
    assert (original_sn_snp_addr == mutant_sn_snp_addr);
    assert (original_sn_snp_limit == mutant_sn_snp_limit);
    assert (original_sn_snp_home == mutant_sn_snp_home);
    assert (original_sn_snp_wait == mutant_sn_snp_wait);
    assert (original_sn_rs_ready == mutant_sn_rs_ready);
    assert (original_sn_rs_done == mutant_sn_rs_done);
    assert (original_sn_rs_win == mutant_sn_rs_win);
    assert (original_sn_cp_valid == mutant_sn_cp_valid);
    assert (original_sn_cp_addr == mutant_sn_cp_addr);
    assert (original_sn_cp_op == mutant_sn_cp_op);
    assert (original_sn_cp_tgt == mutant_sn_cp_tgt);
    assert (original_sn_cp_hasdata == mutant_sn_cp_hasdata);
    assert (original_sn_cp_data == mutant_sn_cp_data);
    assert (original_sn_cp_poison == mutant_sn_cp_poison);
    assert (original_sn_wb_valid == mutant_sn_wb_valid);
    assert (original_sn_wb_idx == mutant_sn_wb_idx);
    assert (original_sn_wb_hasdata == mutant_sn_wb_hasdata);
    assert (original_sn_wb_data == mutant_sn_wb_data);
    assert (original_sn_wb_poison == mutant_sn_wb_poison);
    assert (original_sn_sa_valid == mutant_sn_sa_valid);
    assert (original_sn_sa_tag == mutant_sn_sa_tag);
    assert (original_sn_sa_addr == mutant_sn_sa_addr);
    assert (original_sn_err_valid == mutant_sn_err_valid);
    assert (original_sn_err_kind == mutant_sn_err_kind);
    assert (original_sn_err_addr == mutant_sn_err_addr);
    assert (original_sn_err_info == mutant_sn_err_info);
    assert (original_sn_err_more == mutant_sn_err_more);
  end

endmodule
