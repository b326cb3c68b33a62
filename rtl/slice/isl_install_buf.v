// Fill install buffer

module isl_install_buf (
    clk,
    rst_n,
    ms_ib_push,
    ms_ib_push_addr,
    ms_ib_push_way,
    ms_ib_push_tgt,
    ms_ib_push_grant,
    ms_ib_push_err,
    ms_ib_push_stash,
    ms_ib_push_stag,
    ms_ib_push_part,
    ms_ib_push_gdrop,
    ms_ib_push_pf,
    ms_ib_push_cancel,
    ms_ib_cancel,
    ms_ib_cancel_addr,
    ms_ib_fill,
    ms_ib_fill_data,
    ms_ib_fill_poison,
    ms_ib_room,
    ms_ib_lk_addr,
    ms_ib_lk_hit,
    ms_ib_lk_wmask,
    ms_ib_lk_pf,
    ms_in_valid,
    fe_in_ready,
    ms_in_addr,
    ms_in_data,
    ms_in_poison,
    ms_in_tgt,
    ms_in_grant,
    ms_in_dirty,
    ms_in_err,
    ms_in_sack,
    ms_in_stag,
    ms_in_part,
    ms_in_gdrop,
    ms_rel_valid,
    ms_rel_addr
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

  localparam IB_DEPTH = 4;
  localparam IB_W = 2;
  localparam IB_COUNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire ms_ib_push;
  input wire [LINE_W-1:0] ms_ib_push_addr;
  input wire [WAY_W-1:0] ms_ib_push_way;
  input wire [P_CORES-1:0] ms_ib_push_tgt;
  input wire [GNT_W-1:0] ms_ib_push_grant;
  input wire ms_ib_push_err;
  input wire ms_ib_push_stash;
  input wire [STASH_TAG_W-1:0] ms_ib_push_stag;
  input wire [PART_W-1:0] ms_ib_push_part;
  input wire [P_GRANTS-1:0] ms_ib_push_gdrop;
  input wire ms_ib_push_pf;
  input wire ms_ib_push_cancel;
  input wire ms_ib_cancel;
  input wire [LINE_W-1:0] ms_ib_cancel_addr;
  input wire ms_ib_fill;
  input wire [LINE_BITS-1:0] ms_ib_fill_data;
  input wire [1:0] ms_ib_fill_poison;
  output wire ms_ib_room;
  input wire [LINE_W-1:0] ms_ib_lk_addr;
  output reg ms_ib_lk_hit;
  output reg [P_WAYS-1:0] ms_ib_lk_wmask;
  output reg ms_ib_lk_pf;
  output wire ms_in_valid;
  input wire fe_in_ready;
  output wire [LINE_W-1:0] ms_in_addr;
  output wire [LINE_BITS-1:0] ms_in_data;
  output wire [1:0] ms_in_poison;
  output wire [P_CORES-1:0] ms_in_tgt;
  output wire [GNT_W-1:0] ms_in_grant;
  output wire ms_in_dirty;
  output wire ms_in_err;
  output wire ms_in_sack;
  output wire [STASH_TAG_W-1:0] ms_in_stag;
  output wire [PART_W-1:0] ms_in_part;
  output wire [P_GRANTS-1:0] ms_in_gdrop;
  output reg ms_rel_valid;
  output reg [LINE_W-1:0] ms_rel_addr;

  reg     [   IB_DEPTH-1:0] ms_ib_valid;
  reg     [   IB_DEPTH-1:0] ms_ib_filled;
  reg     [       IB_W-1:0] ms_ib_head;
  reg     [       IB_W-1:0] ms_ib_tail;
  reg     [       IB_W-1:0] ms_ib_fill_idx;
  reg     [ IB_COUNT_W-1:0] ms_ib_count;

  reg     [     LINE_W-1:0] ms_ib_addr       [0:IB_DEPTH-1];
  reg     [      WAY_W-1:0] ms_ib_way        [0:IB_DEPTH-1];
  reg     [    P_CORES-1:0] ms_ib_tgt        [0:IB_DEPTH-1];
  reg     [      GNT_W-1:0] ms_ib_grant      [0:IB_DEPTH-1];
  reg     [   IB_DEPTH-1:0] ms_ib_err;
  reg     [   IB_DEPTH-1:0] ms_ib_stash;
  reg     [   IB_DEPTH-1:0] ms_ib_pf;
  reg     [   IB_DEPTH-1:0] ms_ib_cancelled;
  reg     [   IB_DEPTH-1:0] ms_ib_cancel_hit;
  reg     [STASH_TAG_W-1:0] ms_ib_stag       [0:IB_DEPTH-1];
  reg     [     PART_W-1:0] ms_ib_part       [0:IB_DEPTH-1];
  reg     [   P_GRANTS-1:0] ms_ib_gdrop      [0:IB_DEPTH-1];
  reg     [  LINE_BITS-1:0] ms_ib_data       [0:IB_DEPTH-1];
  reg     [            1:0] ms_ib_poison     [0:IB_DEPTH-1];

  wire                      ms_ib_pop;
  wire                      ms_ib_head_ready;
  wire                      ms_ib_drop;
  integer                   entry;

  // Drop a cancelled fill at the head without an install op
  // Its line is still released, so requests parked behind the fill replay.
  assign ms_ib_room = (ms_ib_count != IB_DEPTH[IB_COUNT_W-1:0]);
  assign ms_ib_head_ready = ms_ib_valid[ms_ib_head] && ms_ib_filled[ms_ib_head];
  assign ms_ib_drop = ms_ib_head_ready && ms_ib_cancelled[ms_ib_head];
  assign ms_ib_pop = (ms_in_valid && fe_in_ready) || ms_ib_drop;

  // Match a cancel against every entry
  always @* begin
    for (entry = 0; entry < IB_DEPTH; entry = entry + 1) begin
      ms_ib_cancel_hit[entry] = ms_ib_cancel && ms_ib_valid[entry] &&
          (ms_ib_addr[entry] == ms_ib_cancel_addr);
    end
  end

  // Track order and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ib_valid <= {IB_DEPTH{1'b0}};
      ms_ib_filled <= {IB_DEPTH{1'b0}};
      ms_ib_head <= {IB_W{1'b0}};
      ms_ib_tail <= {IB_W{1'b0}};
      ms_ib_fill_idx <= {IB_W{1'b0}};
      ms_ib_count <= {IB_COUNT_W{1'b0}};
      ms_ib_err <= {IB_DEPTH{1'b0}};
      ms_ib_stash <= {IB_DEPTH{1'b0}};
      ms_ib_pf <= {IB_DEPTH{1'b0}};
      ms_ib_cancelled <= {IB_DEPTH{1'b0}};
    end else begin
      ms_ib_cancelled <= ms_ib_cancelled | ms_ib_cancel_hit;
      if (ms_ib_push) begin
        ms_ib_valid[ms_ib_tail] <= 1'b1;
        ms_ib_filled[ms_ib_tail] <= 1'b0;
        ms_ib_err[ms_ib_tail] <= ms_ib_push_err;
        ms_ib_stash[ms_ib_tail] <= ms_ib_push_stash;
        ms_ib_pf[ms_ib_tail] <= ms_ib_push_pf;
        ms_ib_cancelled[ms_ib_tail] <= ms_ib_push_cancel;
        ms_ib_fill_idx <= ms_ib_tail;
        ms_ib_tail <= ms_ib_tail + 1'b1;
      end
      if (ms_ib_fill) begin
        ms_ib_filled[ms_ib_fill_idx] <= 1'b1;
      end
      if (ms_ib_pop) begin
        ms_ib_valid[ms_ib_head] <= 1'b0;
        ms_ib_head <= ms_ib_head + 1'b1;
      end
      ms_ib_count <= ms_ib_count + {{(IB_COUNT_W - 1) {1'b0}}, ms_ib_push}
                     - {{(IB_COUNT_W - 1) {1'b0}}, ms_ib_pop};
    end
  end

  // Write entry fields
  always @(posedge clk) begin
    if (ms_ib_push) begin
      ms_ib_addr[ms_ib_tail]  <= ms_ib_push_addr;
      ms_ib_way[ms_ib_tail]   <= ms_ib_push_way;
      ms_ib_tgt[ms_ib_tail]   <= ms_ib_push_tgt;
      ms_ib_grant[ms_ib_tail] <= ms_ib_push_grant;
      ms_ib_stag[ms_ib_tail]  <= ms_ib_push_stag;
      ms_ib_part[ms_ib_tail]  <= ms_ib_push_part;
      ms_ib_gdrop[ms_ib_tail] <= ms_ib_push_gdrop;
    end
    if (ms_ib_fill) begin
      ms_ib_data[ms_ib_fill_idx]   <= ms_ib_fill_data;
      ms_ib_poison[ms_ib_fill_idx] <= ms_ib_fill_poison;
    end
  end

  // Present the oldest entry once its data is in
  assign ms_in_valid = ms_ib_head_ready && !ms_ib_cancelled[ms_ib_head];
  assign ms_in_addr = ms_ib_addr[ms_ib_head];
  assign ms_in_data = ms_ib_data[ms_ib_head];
  assign ms_in_poison = ms_ib_poison[ms_ib_head];
  assign ms_in_tgt = ms_ib_tgt[ms_ib_head];
  assign ms_in_grant = ms_ib_grant[ms_ib_head];
  assign ms_in_dirty = ms_ib_stash[ms_ib_head];
  assign ms_in_err = ms_ib_err[ms_ib_head];
  assign ms_in_sack = ms_ib_stash[ms_ib_head];
  assign ms_in_stag = ms_ib_stag[ms_ib_head];
  assign ms_in_part = ms_ib_part[ms_ib_head];
  assign ms_in_gdrop = ms_ib_gdrop[ms_ib_head];

  // Compare the looked-up line with every entry
  // A cancelled entry keeps its way busy but matches no line.
  always @* begin
    ms_ib_lk_hit   = 1'b0;
    ms_ib_lk_pf    = 1'b0;
    ms_ib_lk_wmask = {P_WAYS{1'b0}};
    for (entry = 0; entry < IB_DEPTH; entry = entry + 1) begin
      if (ms_ib_valid[entry] && !ms_ib_cancelled[entry] &&
          (ms_ib_addr[entry] == ms_ib_lk_addr)) begin
        ms_ib_lk_hit = 1'b1;
        ms_ib_lk_pf  = ms_ib_lk_pf | (ms_ib_pf[entry] && (ms_ib_tgt[entry] == {P_CORES{1'b0}}));
      end
      if (ms_ib_valid[entry] && (ms_ib_addr[entry][SET_W-1:0] == ms_ib_lk_addr[SET_W-1:0])) begin
        ms_ib_lk_wmask[ms_ib_way[entry]] = 1'b1;
      end
    end
  end

  // Release the line when the install op is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_rel_valid <= 1'b0;
      ms_rel_addr  <= {LINE_W{1'b0}};
    end else begin
      ms_rel_valid <= ms_ib_pop;
      if (ms_ib_pop) ms_rel_addr <= ms_ib_addr[ms_ib_head];
    end
  end

endmodule
