// Wait buffer reset equivalence

module isl_wait_buf_equiv (
    clk,
    rst_n,
    fe_wt_alloc,
    fe_wt_alloc_park,
    fe_wt_alloc_ready,
    fe_wt_alloc_stash,
    fe_wt_alloc_addr,
    fe_wt_alloc_core,
    fe_wt_alloc_req,
    fe_wt_alloc_beat,
    fe_wt_alloc_txid,
    fe_wt_alloc_part,
    fe_wt_alloc_pin,
    fe_wt_alloc_stag,
    fe_wt_alloc_data,
    fe_wt_alloc_mask,
    fe_wt_core_addr,
    fe_wt_next_addr,
    fe_wt_stash_addr,
    fe_wt_rp_take,
    fe_hist_valid,
    fe_hist_set,
    fe_hist_stash,
    fe_room_ok,
    tp_pk_valid,
    tp_pk_slot,
    tp_pk_reason,
    tp_pk_wake,
    tp_dn_valid,
    tp_dn_slot,
    tp_rel_valid,
    tp_rel_addr,
    ms_rel_valid,
    ms_rel_addr,
    sn_rel_valid,
    sn_rel_addr,
    wb_rel_valid,
    wb_rel_addr,
    wat_rel_valid,
    wat_rel_addr,
    dc_rel_valid,
    dc_rel_addr,
    ms_free,
    sn_free,
    wb_free,
    tp_gt_free,
    fe_wt_issue,
    fe_wt_issue_bank,
    fe_ms_due,
    wc_win_wake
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

  input wire clk;
  input wire rst_n;
  input wire fe_wt_alloc;
  input wire fe_wt_alloc_park;
  input wire fe_wt_alloc_ready;
  input wire fe_wt_alloc_stash;
  input wire [LINE_W-1:0] fe_wt_alloc_addr;
  input wire [CORE_W-1:0] fe_wt_alloc_core;
  input wire [REQ_OP_W-1:0] fe_wt_alloc_req;
  input wire fe_wt_alloc_beat;
  input wire [TXID_W-1:0] fe_wt_alloc_txid;
  input wire [PART_W-1:0] fe_wt_alloc_part;
  input wire fe_wt_alloc_pin;
  input wire [STASH_TAG_W-1:0] fe_wt_alloc_stag;
  input wire [LINE_BITS-1:0] fe_wt_alloc_data;
  input wire [LINE_BYTES-1:0] fe_wt_alloc_mask;
  input wire [LINE_W-1:0] fe_wt_core_addr;
  input wire [LINE_W-1:0] fe_wt_next_addr;
  input wire [LINE_W-1:0] fe_wt_stash_addr;
  input wire fe_wt_rp_take;
  input wire [3:0] fe_hist_valid;
  input wire [4*SET_W-1:0] fe_hist_set;
  input wire [3:0] fe_hist_stash;
  input wire fe_room_ok;
  input wire tp_pk_valid;
  input wire [WAIT_W-1:0] tp_pk_slot;
  input wire [PK_W-1:0] tp_pk_reason;
  input wire tp_pk_wake;
  input wire tp_dn_valid;
  input wire [WAIT_W-1:0] tp_dn_slot;
  input wire tp_rel_valid;
  input wire [LINE_W-1:0] tp_rel_addr;
  input wire ms_rel_valid;
  input wire [LINE_W-1:0] ms_rel_addr;
  input wire sn_rel_valid;
  input wire [LINE_W-1:0] sn_rel_addr;
  input wire wb_rel_valid;
  input wire [LINE_W-1:0] wb_rel_addr;
  input wire wat_rel_valid;
  input wire [LINE_W-1:0] wat_rel_addr;
  input wire dc_rel_valid;
  input wire [LINE_W-1:0] dc_rel_addr;
  input wire [P_MSHRS-1:0] ms_free;
  input wire [P_SNPS-1:0] sn_free;
  input wire [P_WBS-1:0] wb_free;
  input wire [P_GRANTS-1:0] tp_gt_free;
  input wire fe_wt_issue;
  input wire [BANK_W-1:0] fe_wt_issue_bank;
  input wire [P_MSHRS-1:0] fe_ms_due;
  input wire wc_win_wake;

  // Collect the outputs of each copy
  wire original_fe_wt_free_any;
  wire [WAIT_W-1:0] original_fe_wt_free_slot;
  wire original_fe_wt_core_behind;
  wire original_fe_wt_next_behind;
  wire original_fe_wt_stash_behind;
  wire original_fe_wt_rp_valid;
  wire [WAIT_W-1:0] original_fe_wt_rp_slot;
  wire original_fe_wt_rp_stash;
  wire [LINE_W-1:0] original_fe_wt_rp_addr;
  wire [CORE_W-1:0] original_fe_wt_rp_core;
  wire [REQ_OP_W-1:0] original_fe_wt_rp_req;
  wire original_fe_wt_rp_beat;
  wire [TXID_W-1:0] original_fe_wt_rp_txid;
  wire [PART_W-1:0] original_fe_wt_rp_part;
  wire original_fe_wt_rp_pin;
  wire [STASH_TAG_W-1:0] original_fe_wt_rp_stag;
  wire [LINE_BITS-1:0] original_fe_wt_rd_data;
  wire [LINE_BYTES-1:0] original_fe_wt_rd_mask;

  wire mutant_fe_wt_free_any;
  wire [WAIT_W-1:0] mutant_fe_wt_free_slot;
  wire mutant_fe_wt_core_behind;
  wire mutant_fe_wt_next_behind;
  wire mutant_fe_wt_stash_behind;
  wire mutant_fe_wt_rp_valid;
  wire [WAIT_W-1:0] mutant_fe_wt_rp_slot;
  wire mutant_fe_wt_rp_stash;
  wire [LINE_W-1:0] mutant_fe_wt_rp_addr;
  wire [CORE_W-1:0] mutant_fe_wt_rp_core;
  wire [REQ_OP_W-1:0] mutant_fe_wt_rp_req;
  wire mutant_fe_wt_rp_beat;
  wire [TXID_W-1:0] mutant_fe_wt_rp_txid;
  wire [PART_W-1:0] mutant_fe_wt_rp_part;
  wire mutant_fe_wt_rp_pin;
  wire [STASH_TAG_W-1:0] mutant_fe_wt_rp_stag;
  wire [LINE_BITS-1:0] mutant_fe_wt_rd_data;
  wire [LINE_BYTES-1:0] mutant_fe_wt_rd_mask;

  // Instantiate the original and the mutant
  isl_wait_buf #(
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
      .fe_wt_alloc(fe_wt_alloc),
      .fe_wt_alloc_park(fe_wt_alloc_park),
      .fe_wt_alloc_ready(fe_wt_alloc_ready),
      .fe_wt_alloc_stash(fe_wt_alloc_stash),
      .fe_wt_alloc_addr(fe_wt_alloc_addr),
      .fe_wt_alloc_core(fe_wt_alloc_core),
      .fe_wt_alloc_req(fe_wt_alloc_req),
      .fe_wt_alloc_beat(fe_wt_alloc_beat),
      .fe_wt_alloc_txid(fe_wt_alloc_txid),
      .fe_wt_alloc_part(fe_wt_alloc_part),
      .fe_wt_alloc_pin(fe_wt_alloc_pin),
      .fe_wt_alloc_stag(fe_wt_alloc_stag),
      .fe_wt_alloc_data(fe_wt_alloc_data),
      .fe_wt_alloc_mask(fe_wt_alloc_mask),
      .fe_wt_core_addr(fe_wt_core_addr),
      .fe_wt_next_addr(fe_wt_next_addr),
      .fe_wt_stash_addr(fe_wt_stash_addr),
      .fe_wt_rp_take(fe_wt_rp_take),
      .fe_hist_valid(fe_hist_valid),
      .fe_hist_set(fe_hist_set),
      .fe_hist_stash(fe_hist_stash),
      .fe_room_ok(fe_room_ok),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
      .tp_gt_free(tp_gt_free),
      .fe_wt_issue(fe_wt_issue),
      .fe_wt_issue_bank(fe_wt_issue_bank),
      .fe_ms_due(fe_ms_due),
      .wc_win_wake(wc_win_wake),
      .fe_wt_free_any(original_fe_wt_free_any),
      .fe_wt_free_slot(original_fe_wt_free_slot),
      .fe_wt_core_behind(original_fe_wt_core_behind),
      .fe_wt_next_behind(original_fe_wt_next_behind),
      .fe_wt_stash_behind(original_fe_wt_stash_behind),
      .fe_wt_rp_valid(original_fe_wt_rp_valid),
      .fe_wt_rp_slot(original_fe_wt_rp_slot),
      .fe_wt_rp_stash(original_fe_wt_rp_stash),
      .fe_wt_rp_addr(original_fe_wt_rp_addr),
      .fe_wt_rp_core(original_fe_wt_rp_core),
      .fe_wt_rp_req(original_fe_wt_rp_req),
      .fe_wt_rp_beat(original_fe_wt_rp_beat),
      .fe_wt_rp_txid(original_fe_wt_rp_txid),
      .fe_wt_rp_part(original_fe_wt_rp_part),
      .fe_wt_rp_pin(original_fe_wt_rp_pin),
      .fe_wt_rp_stag(original_fe_wt_rp_stag),
      .fe_wt_rd_data(original_fe_wt_rd_data),
      .fe_wt_rd_mask(original_fe_wt_rd_mask)
  );

  isl_wait_buf_mutant #(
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
      .fe_wt_alloc(fe_wt_alloc),
      .fe_wt_alloc_park(fe_wt_alloc_park),
      .fe_wt_alloc_ready(fe_wt_alloc_ready),
      .fe_wt_alloc_stash(fe_wt_alloc_stash),
      .fe_wt_alloc_addr(fe_wt_alloc_addr),
      .fe_wt_alloc_core(fe_wt_alloc_core),
      .fe_wt_alloc_req(fe_wt_alloc_req),
      .fe_wt_alloc_beat(fe_wt_alloc_beat),
      .fe_wt_alloc_txid(fe_wt_alloc_txid),
      .fe_wt_alloc_part(fe_wt_alloc_part),
      .fe_wt_alloc_pin(fe_wt_alloc_pin),
      .fe_wt_alloc_stag(fe_wt_alloc_stag),
      .fe_wt_alloc_data(fe_wt_alloc_data),
      .fe_wt_alloc_mask(fe_wt_alloc_mask),
      .fe_wt_core_addr(fe_wt_core_addr),
      .fe_wt_next_addr(fe_wt_next_addr),
      .fe_wt_stash_addr(fe_wt_stash_addr),
      .fe_wt_rp_take(fe_wt_rp_take),
      .fe_hist_valid(fe_hist_valid),
      .fe_hist_set(fe_hist_set),
      .fe_hist_stash(fe_hist_stash),
      .fe_room_ok(fe_room_ok),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
      .tp_gt_free(tp_gt_free),
      .fe_wt_issue(fe_wt_issue),
      .fe_wt_issue_bank(fe_wt_issue_bank),
      .fe_ms_due(fe_ms_due),
      .wc_win_wake(wc_win_wake),
      .fe_wt_free_any(mutant_fe_wt_free_any),
      .fe_wt_free_slot(mutant_fe_wt_free_slot),
      .fe_wt_core_behind(mutant_fe_wt_core_behind),
      .fe_wt_next_behind(mutant_fe_wt_next_behind),
      .fe_wt_stash_behind(mutant_fe_wt_stash_behind),
      .fe_wt_rp_valid(mutant_fe_wt_rp_valid),
      .fe_wt_rp_slot(mutant_fe_wt_rp_slot),
      .fe_wt_rp_stash(mutant_fe_wt_rp_stash),
      .fe_wt_rp_addr(mutant_fe_wt_rp_addr),
      .fe_wt_rp_core(mutant_fe_wt_rp_core),
      .fe_wt_rp_req(mutant_fe_wt_rp_req),
      .fe_wt_rp_beat(mutant_fe_wt_rp_beat),
      .fe_wt_rp_txid(mutant_fe_wt_rp_txid),
      .fe_wt_rp_part(mutant_fe_wt_rp_part),
      .fe_wt_rp_pin(mutant_fe_wt_rp_pin),
      .fe_wt_rp_stag(mutant_fe_wt_rp_stag),
      .fe_wt_rd_data(mutant_fe_wt_rd_data),
      .fe_wt_rd_mask(mutant_fe_wt_rd_mask)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  always @* begin
    assert (original_fe_wt_free_any == mutant_fe_wt_free_any);
    assert (original_fe_wt_free_slot == mutant_fe_wt_free_slot);
    assert (original_fe_wt_core_behind == mutant_fe_wt_core_behind);
    assert (original_fe_wt_next_behind == mutant_fe_wt_next_behind);
    assert (original_fe_wt_stash_behind == mutant_fe_wt_stash_behind);
    assert (original_fe_wt_rp_valid == mutant_fe_wt_rp_valid);
    assert (original_fe_wt_rp_slot == mutant_fe_wt_rp_slot);
    assert (original_fe_wt_rp_stash == mutant_fe_wt_rp_stash);
    assert (original_fe_wt_rp_addr == mutant_fe_wt_rp_addr);
    assert (original_fe_wt_rp_core == mutant_fe_wt_rp_core);
    assert (original_fe_wt_rp_req == mutant_fe_wt_rp_req);
    assert (original_fe_wt_rp_beat == mutant_fe_wt_rp_beat);
    assert (original_fe_wt_rp_txid == mutant_fe_wt_rp_txid);
    assert (original_fe_wt_rp_part == mutant_fe_wt_rp_part);
    assert (original_fe_wt_rp_pin == mutant_fe_wt_rp_pin);
    assert (original_fe_wt_rp_stag == mutant_fe_wt_rp_stag);
    assert (original_fe_wt_rd_data == mutant_fe_wt_rd_data);
    assert (original_fe_wt_rd_mask == mutant_fe_wt_rd_mask);
  end

endmodule
