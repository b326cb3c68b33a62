// Data array controller reset equivalence

module isl_data_ctl_equiv (
    clk,
    rst_n,
    tp_dc_valid,
    tp_dc_op,
    tp_dc_set,
    tp_dc_way,
    tp_dc_addr,
    tp_dc_wdata,
    tp_dc_wpoison,
    tp_dc_wmask,
    tp_dc_wb_idx,
    tp_dc_core,
    tp_dc_txid,
    tp_dc_grant,
    tp_dc_home,
    tp_dc_beat,
    fe_sc_ready,
    tp_lk_addr_p1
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

  input wire clk;
  input wire rst_n;
  input wire tp_dc_valid;
  input wire [DC_OP_W-1:0] tp_dc_op;
  input wire [SET_W-1:0] tp_dc_set;
  input wire [WAY_W-1:0] tp_dc_way;
  input wire [LINE_W-1:0] tp_dc_addr;
  input wire [LINE_BITS-1:0] tp_dc_wdata;
  input wire [1:0] tp_dc_wpoison;
  input wire [LINE_BYTES-1:0] tp_dc_wmask;
  input wire [WB_W-1:0] tp_dc_wb_idx;
  input wire [CORE_W-1:0] tp_dc_core;
  input wire [TXID_W-1:0] tp_dc_txid;
  input wire [GNT_W-1:0] tp_dc_grant;
  input wire [HOME_LOCAL_W-1:0] tp_dc_home;
  input wire tp_dc_beat;
  input wire fe_sc_ready;
  input wire [LINE_W-1:0] tp_lk_addr_p1;

  // Collect the outputs of each copy
  wire original_dc_rs_valid;
  wire [CORE_W-1:0] original_dc_rs_core;
  wire [TXID_W-1:0] original_dc_rs_txid;
  wire [GNT_W-1:0] original_dc_rs_grant;
  wire [HOME_LOCAL_W-1:0] original_dc_rs_home;
  wire original_dc_rs_beat;
  wire [LINE_BITS-1:0] original_dc_rs_data;
  wire [1:0] original_dc_rs_poison;
  wire original_dc_wb_valid;
  wire [WB_W-1:0] original_dc_wb_idx;
  wire [LINE_BITS-1:0] original_dc_wb_data;
  wire [1:0] original_dc_wb_poison;
  wire original_dc_sc_valid;
  wire [LINE_W-1:0] original_dc_sc_addr;
  wire [LINE_BITS-1:0] original_dc_sc_data;
  wire [1:0] original_dc_sc_poison;
  wire original_dc_lk_block_p2;
  wire [P_WAYS-1:0] original_dc_lk_wmask_p2;
  wire original_dc_rel_valid;
  wire [LINE_W-1:0] original_dc_rel_addr;
  wire original_dc_err_valid;
  wire [2:0] original_dc_err_kind;
  wire [LINE_W-1:0] original_dc_err_addr;
  wire [15:0] original_dc_err_info;

  wire mutant_dc_rs_valid;
  wire [CORE_W-1:0] mutant_dc_rs_core;
  wire [TXID_W-1:0] mutant_dc_rs_txid;
  wire [GNT_W-1:0] mutant_dc_rs_grant;
  wire [HOME_LOCAL_W-1:0] mutant_dc_rs_home;
  wire mutant_dc_rs_beat;
  wire [LINE_BITS-1:0] mutant_dc_rs_data;
  wire [1:0] mutant_dc_rs_poison;
  wire mutant_dc_wb_valid;
  wire [WB_W-1:0] mutant_dc_wb_idx;
  wire [LINE_BITS-1:0] mutant_dc_wb_data;
  wire [1:0] mutant_dc_wb_poison;
  wire mutant_dc_sc_valid;
  wire [LINE_W-1:0] mutant_dc_sc_addr;
  wire [LINE_BITS-1:0] mutant_dc_sc_data;
  wire [1:0] mutant_dc_sc_poison;
  wire mutant_dc_lk_block_p2;
  wire [P_WAYS-1:0] mutant_dc_lk_wmask_p2;
  wire mutant_dc_rel_valid;
  wire [LINE_W-1:0] mutant_dc_rel_addr;
  wire mutant_dc_err_valid;
  wire [2:0] mutant_dc_err_kind;
  wire [LINE_W-1:0] mutant_dc_err_addr;
  wire [15:0] mutant_dc_err_info;

  isl_data_ctl #(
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
      .tp_dc_valid(tp_dc_valid),
      .tp_dc_op(tp_dc_op),
      .tp_dc_set(tp_dc_set),
      .tp_dc_way(tp_dc_way),
      .tp_dc_addr(tp_dc_addr),
      .tp_dc_wdata(tp_dc_wdata),
      .tp_dc_wpoison(tp_dc_wpoison),
      .tp_dc_wmask(tp_dc_wmask),
      .tp_dc_wb_idx(tp_dc_wb_idx),
      .tp_dc_core(tp_dc_core),
      .tp_dc_txid(tp_dc_txid),
      .tp_dc_grant(tp_dc_grant),
      .tp_dc_home(tp_dc_home),
      .tp_dc_beat(tp_dc_beat),
      .fe_sc_ready(fe_sc_ready),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .dc_rs_valid(original_dc_rs_valid),
      .dc_rs_core(original_dc_rs_core),
      .dc_rs_txid(original_dc_rs_txid),
      .dc_rs_grant(original_dc_rs_grant),
      .dc_rs_home(original_dc_rs_home),
      .dc_rs_beat(original_dc_rs_beat),
      .dc_rs_data(original_dc_rs_data),
      .dc_rs_poison(original_dc_rs_poison),
      .dc_wb_valid(original_dc_wb_valid),
      .dc_wb_idx(original_dc_wb_idx),
      .dc_wb_data(original_dc_wb_data),
      .dc_wb_poison(original_dc_wb_poison),
      .dc_sc_valid(original_dc_sc_valid),
      .dc_sc_addr(original_dc_sc_addr),
      .dc_sc_data(original_dc_sc_data),
      .dc_sc_poison(original_dc_sc_poison),
      .dc_lk_block_p2(original_dc_lk_block_p2),
      .dc_lk_wmask_p2(original_dc_lk_wmask_p2),
      .dc_rel_valid(original_dc_rel_valid),
      .dc_rel_addr(original_dc_rel_addr),
      .dc_err_valid(original_dc_err_valid),
      .dc_err_kind(original_dc_err_kind),
      .dc_err_addr(original_dc_err_addr),
      .dc_err_info(original_dc_err_info)
  );

  isl_data_ctl_mutant #(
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
      .tp_dc_valid(tp_dc_valid),
      .tp_dc_op(tp_dc_op),
      .tp_dc_set(tp_dc_set),
      .tp_dc_way(tp_dc_way),
      .tp_dc_addr(tp_dc_addr),
      .tp_dc_wdata(tp_dc_wdata),
      .tp_dc_wpoison(tp_dc_wpoison),
      .tp_dc_wmask(tp_dc_wmask),
      .tp_dc_wb_idx(tp_dc_wb_idx),
      .tp_dc_core(tp_dc_core),
      .tp_dc_txid(tp_dc_txid),
      .tp_dc_grant(tp_dc_grant),
      .tp_dc_home(tp_dc_home),
      .tp_dc_beat(tp_dc_beat),
      .fe_sc_ready(fe_sc_ready),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .dc_rs_valid(mutant_dc_rs_valid),
      .dc_rs_core(mutant_dc_rs_core),
      .dc_rs_txid(mutant_dc_rs_txid),
      .dc_rs_grant(mutant_dc_rs_grant),
      .dc_rs_home(mutant_dc_rs_home),
      .dc_rs_beat(mutant_dc_rs_beat),
      .dc_rs_data(mutant_dc_rs_data),
      .dc_rs_poison(mutant_dc_rs_poison),
      .dc_wb_valid(mutant_dc_wb_valid),
      .dc_wb_idx(mutant_dc_wb_idx),
      .dc_wb_data(mutant_dc_wb_data),
      .dc_wb_poison(mutant_dc_wb_poison),
      .dc_sc_valid(mutant_dc_sc_valid),
      .dc_sc_addr(mutant_dc_sc_addr),
      .dc_sc_data(mutant_dc_sc_data),
      .dc_sc_poison(mutant_dc_sc_poison),
      .dc_lk_block_p2(mutant_dc_lk_block_p2),
      .dc_lk_wmask_p2(mutant_dc_lk_wmask_p2),
      .dc_rel_valid(mutant_dc_rel_valid),
      .dc_rel_addr(mutant_dc_rel_addr),
      .dc_err_valid(mutant_dc_err_valid),
      .dc_err_kind(mutant_dc_err_kind),
      .dc_err_addr(mutant_dc_err_addr),
      .dc_err_info(mutant_dc_err_info)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Strengthen the induction with the state of both copies
  // The copies hold the same value in every register but the stale flag of the first scrub
  // slot, which they share only while the slot is valid.
  always @* begin
    if (u_original.sc_a_valid) assert (u_original.sc_a_stale == u_mutant.sc_a_stale);
    assert (u_original.dc_valid_d1 == u_mutant.dc_valid_d1);
    assert (u_original.dc_op_d1 == u_mutant.dc_op_d1);
    assert (u_original.dc_bank_d1 == u_mutant.dc_bank_d1);
    assert (u_original.dc_row_d1 == u_mutant.dc_row_d1);
    assert (u_original.dc_way_d1 == u_mutant.dc_way_d1);
    assert (u_original.dc_addr_d1 == u_mutant.dc_addr_d1);
    assert (u_original.dc_wdata_d1 == u_mutant.dc_wdata_d1);
    assert (u_original.dc_wpoison_d1 == u_mutant.dc_wpoison_d1);
    assert (u_original.dc_wmask_d1 == u_mutant.dc_wmask_d1);
    assert (u_original.dc_wb_idx_d1 == u_mutant.dc_wb_idx_d1);
    assert (u_original.dc_core_d1 == u_mutant.dc_core_d1);
    assert (u_original.dc_txid_d1 == u_mutant.dc_txid_d1);
    assert (u_original.dc_grant_d1 == u_mutant.dc_grant_d1);
    assert (u_original.dc_home_d1 == u_mutant.dc_home_d1);
    assert (u_original.dc_beat_d1 == u_mutant.dc_beat_d1);
    assert (u_original.dc_valid_d2 == u_mutant.dc_valid_d2);
    assert (u_original.dc_op_d2 == u_mutant.dc_op_d2);
    assert (u_original.dc_bank_d2 == u_mutant.dc_bank_d2);
    assert (u_original.dc_row_d2 == u_mutant.dc_row_d2);
    assert (u_original.dc_way_d2 == u_mutant.dc_way_d2);
    assert (u_original.dc_addr_d2 == u_mutant.dc_addr_d2);
    assert (u_original.dc_wdata_d2 == u_mutant.dc_wdata_d2);
    assert (u_original.dc_wcheck_d2 == u_mutant.dc_wcheck_d2);
    assert (u_original.dc_wpoison_d2 == u_mutant.dc_wpoison_d2);
    assert (u_original.dc_wmask_d2 == u_mutant.dc_wmask_d2);
    assert (u_original.dc_wb_idx_d2 == u_mutant.dc_wb_idx_d2);
    assert (u_original.dc_core_d2 == u_mutant.dc_core_d2);
    assert (u_original.dc_txid_d2 == u_mutant.dc_txid_d2);
    assert (u_original.dc_grant_d2 == u_mutant.dc_grant_d2);
    assert (u_original.dc_home_d2 == u_mutant.dc_home_d2);
    assert (u_original.dc_beat_d2 == u_mutant.dc_beat_d2);
    assert (u_original.dc_valid_d3 == u_mutant.dc_valid_d3);
    assert (u_original.dc_op_d3 == u_mutant.dc_op_d3);
    assert (u_original.dc_bank_d3 == u_mutant.dc_bank_d3);
    assert (u_original.dc_row_d3 == u_mutant.dc_row_d3);
    assert (u_original.dc_way_d3 == u_mutant.dc_way_d3);
    assert (u_original.dc_addr_d3 == u_mutant.dc_addr_d3);
    assert (u_original.dc_wdata_d3 == u_mutant.dc_wdata_d3);
    assert (u_original.dc_wcheck_d3 == u_mutant.dc_wcheck_d3);
    assert (u_original.dc_wpoison_d3 == u_mutant.dc_wpoison_d3);
    assert (u_original.dc_wmask_d3 == u_mutant.dc_wmask_d3);
    assert (u_original.dc_wb_idx_d3 == u_mutant.dc_wb_idx_d3);
    assert (u_original.dc_core_d3 == u_mutant.dc_core_d3);
    assert (u_original.dc_txid_d3 == u_mutant.dc_txid_d3);
    assert (u_original.dc_grant_d3 == u_mutant.dc_grant_d3);
    assert (u_original.dc_home_d3 == u_mutant.dc_home_d3);
    assert (u_original.dc_beat_d3 == u_mutant.dc_beat_d3);
    assert (u_original.dc_word_d3 == u_mutant.dc_word_d3);
    assert (u_original.dc_row_d4 == u_mutant.dc_row_d4);
    assert (u_original.dc_data_d4 == u_mutant.dc_data_d4);
    assert (u_original.dc_poison_d4 == u_mutant.dc_poison_d4);
    assert (u_original.dc_port_d1 == u_mutant.dc_port_d1);
    assert (u_original.dc_port_d3 == u_mutant.dc_port_d3);
    assert (u_original.dc_port_d4 == u_mutant.dc_port_d4);
    assert (u_original.dc_ram_en == u_mutant.dc_ram_en);
    assert (u_original.dc_ram_we == u_mutant.dc_ram_we);
    assert (u_original.dc_ram_addr == u_mutant.dc_ram_addr);
    assert (u_original.dc_ram_wdata == u_mutant.dc_ram_wdata);
    assert (u_original.sc_a_valid == u_mutant.sc_a_valid);
    assert (u_original.sc_a_addr == u_mutant.sc_a_addr);
    assert (u_original.sc_a_bank == u_mutant.sc_a_bank);
    assert (u_original.sc_a_row == u_mutant.sc_a_row);
    assert (u_original.sc_a_way == u_mutant.sc_a_way);
    assert (u_original.sc_a_data == u_mutant.sc_a_data);
    assert (u_original.sc_a_poison == u_mutant.sc_a_poison);
    assert (u_original.sc_b_valid == u_mutant.sc_b_valid);
    assert (u_original.sc_b_stale == u_mutant.sc_b_stale);
    assert (u_original.sc_b_addr == u_mutant.sc_b_addr);
    assert (u_original.sc_b_bank == u_mutant.sc_b_bank);
    assert (u_original.sc_b_row == u_mutant.sc_b_row);
    assert (u_original.sc_b_way == u_mutant.sc_b_way);
    assert (u_original.sc_b_data == u_mutant.sc_b_data);
    assert (u_original.sc_b_poison == u_mutant.sc_b_poison);
    assert (u_original.sup_valid == u_mutant.sup_valid);
    assert (u_original.sup_bank == u_mutant.sup_bank);
    assert (u_original.sup_row == u_mutant.sup_row);
    assert (u_original.gen_bank[0].u_ram.ram_mem[0] == u_mutant.gen_bank[0].u_ram.ram_mem[0]);
    assert (u_original.gen_bank[0].u_ram.ram_mem[1] == u_mutant.gen_bank[0].u_ram.ram_mem[1]);
    assert (u_original.gen_bank[0].u_ram.ram_mem[2] == u_mutant.gen_bank[0].u_ram.ram_mem[2]);
    assert (u_original.gen_bank[0].u_ram.ram_mem[3] == u_mutant.gen_bank[0].u_ram.ram_mem[3]);
    assert (u_original.gen_bank[0].u_ram.ram_rdata_q == u_mutant.gen_bank[0].u_ram.ram_rdata_q);
    assert (u_original.gen_bank[1].u_ram.ram_mem[0] == u_mutant.gen_bank[1].u_ram.ram_mem[0]);
    assert (u_original.gen_bank[1].u_ram.ram_mem[1] == u_mutant.gen_bank[1].u_ram.ram_mem[1]);
    assert (u_original.gen_bank[1].u_ram.ram_mem[2] == u_mutant.gen_bank[1].u_ram.ram_mem[2]);
    assert (u_original.gen_bank[1].u_ram.ram_mem[3] == u_mutant.gen_bank[1].u_ram.ram_mem[3]);
    assert (u_original.gen_bank[1].u_ram.ram_rdata_q == u_mutant.gen_bank[1].u_ram.ram_rdata_q);
    assert (u_original.gen_bank[2].u_ram.ram_mem[0] == u_mutant.gen_bank[2].u_ram.ram_mem[0]);
    assert (u_original.gen_bank[2].u_ram.ram_mem[1] == u_mutant.gen_bank[2].u_ram.ram_mem[1]);
    assert (u_original.gen_bank[2].u_ram.ram_mem[2] == u_mutant.gen_bank[2].u_ram.ram_mem[2]);
    assert (u_original.gen_bank[2].u_ram.ram_mem[3] == u_mutant.gen_bank[2].u_ram.ram_mem[3]);
    assert (u_original.gen_bank[2].u_ram.ram_rdata_q == u_mutant.gen_bank[2].u_ram.ram_rdata_q);
    assert (u_original.gen_bank[3].u_ram.ram_mem[0] == u_mutant.gen_bank[3].u_ram.ram_mem[0]);
    assert (u_original.gen_bank[3].u_ram.ram_mem[1] == u_mutant.gen_bank[3].u_ram.ram_mem[1]);
    assert (u_original.gen_bank[3].u_ram.ram_mem[2] == u_mutant.gen_bank[3].u_ram.ram_mem[2]);
    assert (u_original.gen_bank[3].u_ram.ram_mem[3] == u_mutant.gen_bank[3].u_ram.ram_mem[3]);
    assert (u_original.gen_bank[3].u_ram.ram_rdata_q == u_mutant.gen_bank[3].u_ram.ram_rdata_q);
  end

  // Compare outputs
  always @* begin
    assert (original_dc_rs_valid == mutant_dc_rs_valid);
    assert (original_dc_rs_core == mutant_dc_rs_core);
    assert (original_dc_rs_txid == mutant_dc_rs_txid);
    assert (original_dc_rs_grant == mutant_dc_rs_grant);
    assert (original_dc_rs_home == mutant_dc_rs_home);
    assert (original_dc_rs_beat == mutant_dc_rs_beat);
    assert (original_dc_rs_data == mutant_dc_rs_data);
    assert (original_dc_rs_poison == mutant_dc_rs_poison);
    assert (original_dc_wb_valid == mutant_dc_wb_valid);
    assert (original_dc_wb_idx == mutant_dc_wb_idx);
    assert (original_dc_wb_data == mutant_dc_wb_data);
    assert (original_dc_wb_poison == mutant_dc_wb_poison);
    assert (original_dc_sc_valid == mutant_dc_sc_valid);
    assert (original_dc_sc_addr == mutant_dc_sc_addr);
    assert (original_dc_sc_data == mutant_dc_sc_data);
    assert (original_dc_sc_poison == mutant_dc_sc_poison);
    assert (original_dc_lk_block_p2 == mutant_dc_lk_block_p2);
    assert (original_dc_lk_wmask_p2 == mutant_dc_lk_wmask_p2);
    assert (original_dc_rel_valid == mutant_dc_rel_valid);
    assert (original_dc_rel_addr == mutant_dc_rel_addr);
    assert (original_dc_err_valid == mutant_dc_err_valid);
    assert (original_dc_err_kind == mutant_dc_err_kind);
    assert (original_dc_err_addr == mutant_dc_err_addr);
    assert (original_dc_err_info == mutant_dc_err_info);
  end

endmodule
