// Snoop engine

module isl_snoop (
    clk,
    rst_n,
    sn_free,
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
    tp_lk_addr_p1,
    sn_lk_hit_p2,
    sn_lk_wmask_p2,
    sn_rel_valid,
    sn_rel_addr,
    sn_snp_tgt,
    xb_snp_acc,
    sn_snp_op,
    sn_snp_addr,
    sn_snp_limit,
    sn_snp_home,
    sn_snp_wait,
    of_snp_sel,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_home,
    xb_wd_beat,
    xb_wd_last,
    xb_wd_poison,
    xb_wd_data,
    wc_rs_valid,
    sn_rs_ready,
    wc_rs_op,
    wc_rs_win,
    wc_rs_base,
    wc_rs_limit,
    sn_rs_done,
    sn_rs_win,
    sn_cp_valid,
    fe_cp_ready,
    sn_cp_addr,
    sn_cp_op,
    sn_cp_tgt,
    sn_cp_hasdata,
    sn_cp_data,
    sn_cp_poison,
    sn_wb_valid,
    sn_wb_idx,
    sn_wb_hasdata,
    sn_wb_data,
    sn_wb_poison,
    sn_sa_valid,
    sn_sa_ready,
    sn_sa_tag,
    sn_sa_addr,
    sn_err_valid,
    sn_err_kind,
    sn_err_addr,
    sn_err_info,
    sn_err_more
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
  `include "isl_regs.vh"

  localparam ERR_KIND_W = 3;
  localparam ERR_INFO_W = 16;
  localparam [ERR_KIND_W-1:0] ERR_KIND_PROTO = ERR_PROTO;
  localparam INFO_CORE_W = ERR_INFO_W - PINFO_CORE_LSB;
  localparam QUEUE_COUNT_W = $clog2(P_SNPS + 1);
  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  input wire clk;
  input wire rst_n;

  // Allocation
  output wire [P_SNPS-1:0] sn_free;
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

  // Hazard lookup and release
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  output reg sn_lk_hit_p2;
  output reg [P_WAYS-1:0] sn_lk_wmask_p2;
  output reg sn_rel_valid;
  output reg [LINE_W-1:0] sn_rel_addr;

  // Snoop multicast
  output wire [P_CORES-1:0] sn_snp_tgt;
  input wire [P_CORES-1:0] xb_snp_acc;
  output wire [SNP_OP_W-1:0] sn_snp_op;
  output wire [LINE_W-1:0] sn_snp_addr;
  output wire [LINE_W-1:0] sn_snp_limit;
  output reg [HOME_LOCAL_W-1:0] sn_snp_home;
  output wire sn_snp_wait;
  input wire of_snp_sel;

  // Snoop responses and data
  input wire [P_CORES-1:0] xb_sr_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  // verilator lint_off UNUSEDSIGNAL
  // Index bits above the entry width are zero in every snoop home tag.
  input wire [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  input wire [HOME_LOCAL_W-1:0] xb_wd_home;
  // The entry tracks beats by index, so the last flag adds nothing.
  input wire xb_wd_last;
  // verilator lint_on UNUSEDSIGNAL
  input wire xb_wd_valid;
  input wire [CORE_W-1:0] xb_wd_core;
  input wire xb_wd_beat;
  input wire xb_wd_poison;
  input wire [BEAT_BITS-1:0] xb_wd_data;

  // Range snoops
  input wire wc_rs_valid;
  output wire sn_rs_ready;
  input wire [SNP_OP_W-1:0] wc_rs_op;
  input wire [WIN_IDX_W-1:0] wc_rs_win;
  input wire [PAGE_W-1:0] wc_rs_base;
  input wire [PAGE_W-1:0] wc_rs_limit;
  output reg sn_rs_done;
  output reg [WIN_IDX_W-1:0] sn_rs_win;

  // Completion op and victim result
  output wire sn_cp_valid;
  input wire fe_cp_ready;
  output wire [LINE_W-1:0] sn_cp_addr;
  output wire [SNP_OP_W-1:0] sn_cp_op;
  output wire [P_CORES-1:0] sn_cp_tgt;
  output wire sn_cp_hasdata;
  output wire [LINE_BITS-1:0] sn_cp_data;
  output wire [1:0] sn_cp_poison;
  output wire sn_wb_valid;
  output wire [WB_W-1:0] sn_wb_idx;
  output wire sn_wb_hasdata;
  output wire [LINE_BITS-1:0] sn_wb_data;
  output wire [1:0] sn_wb_poison;

  // Stash acknowledgment
  output wire sn_sa_valid;
  input wire sn_sa_ready;
  output wire [STASH_TAG_W-1:0] sn_sa_tag;
  output wire [LINE_W-1:0] sn_sa_addr;

  // Protocol error events
  output reg sn_err_valid;
  output wire [ERR_KIND_W-1:0] sn_err_kind;
  output reg [LINE_W-1:0] sn_err_addr;
  output reg [ERR_INFO_W-1:0] sn_err_info;
  output reg sn_err_more;

  // Entry table
  reg [P_SNPS-1:0] sn_valid;
  reg [P_SNPS-1:0] sn_busy;
  reg [P_SNPS-1:0] sn_victim;
  reg [P_SNPS-1:0] sn_to_wb;
  reg [P_SNPS-1:0] sn_stash;
  reg [P_SNPS-1:0] sn_has_data;
  reg [P_SNPS-1:0] sn_beat0_in;
  reg [P_SNPS-1:0] sn_beat1_in;
  reg [P_SNPS-1:0] sn_poison0;
  reg [P_SNPS-1:0] sn_poison1;
  reg [SNP_OP_W-1:0] sn_op[0:P_SNPS-1];
  reg [LINE_W-1:0] sn_addr[0:P_SNPS-1];
  reg [WAY_W-1:0] sn_way[0:P_SNPS-1];
  reg [WB_W-1:0] sn_wb_slot[0:P_SNPS-1];
  reg [STASH_TAG_W-1:0] sn_stag[0:P_SNPS-1];
  reg [P_CORES-1:0] sn_tgt[0:P_SNPS-1];
  reg [P_CORES-1:0] sn_send_left[0:P_SNPS-1];
  reg [P_CORES-1:0] sn_ack_wait[0:P_SNPS-1];

  // Snoop response decode
  wire [P_CORES-1:0] sn_sr_ack;
  wire [P_CORES-1:0] sn_sr_data;
  wire [P_CORES-1:0] sn_sr_bad;
  wire [P_CORES*SNP_W-1:0] sn_sr_idx;
  wire [P_SNPS*P_CORES-1:0] sn_ack_hit;
  wire [P_SNPS-1:0] sn_data_hit;
  wire [P_SNPS-1:0] sn_data_again;
  wire [P_CORES-1:0] sn_sr_range;
  wire [P_CORES-1:0] sn_sr_rack;
  wire [P_CORES-1:0] sn_sr_rbad;

  // Snoop data decode
  wire sn_wd_snoop;
  wire [SNP_W-1:0] sn_wd_idx;
  wire sn_wd_bad;
  wire sn_wd_stray;
  wire sn_wd_take;

  // Send queue
  wire [SNP_W-1:0] sn_queue_head;
  wire sn_queue_empty;
  wire sn_queue_pop;
  wire sn_queue_push;
  wire sn_alloc_sends;
  wire sn_out_bypass;
  wire sn_out_done;
  wire sn_out_free;
  reg sn_out_valid;
  reg [SNP_W-1:0] sn_out_idx;
  reg [P_CORES-1:0] sn_out_tgt;
  reg [SNP_OP_W-1:0] sn_out_op;
  reg [LINE_W-1:0] sn_out_addr;
  wire [P_CORES-1:0] sn_line_acc;

  // Range snoop in progress
  reg sn_rs_busy;
  reg [SNP_OP_W-1:0] sn_rs_op;
  reg [WIN_IDX_W-1:0] sn_rs_idx;
  reg [LINE_W-1:0] sn_rs_first;
  reg [LINE_W-1:0] sn_rs_last;
  reg [P_CORES-1:0] sn_rs_send_left;
  reg [P_CORES-1:0] sn_rs_ack_wait;
  reg sn_sel_range;
  wire sn_rs_take;
  wire sn_rs_finish;
  wire [P_CORES-1:0] sn_range_acc;
  reg [HOME_LOCAL_W-1:0] sn_rs_home;
  reg [HOME_LOCAL_W-1:0] sn_line_home;
  // verilator lint_off UNUSEDSIGNAL
  // The queue holds at most one index per entry, so a push never meets a full queue.
  wire sn_queue_full;
  wire [QUEUE_COUNT_W-1:0] sn_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // Completion stages
  wire [P_SNPS-1:0] sn_complete;
  wire sn_pick_any;
  wire [SNP_W-1:0] sn_pick_idx;
  wire [P_SNPS-1:0] sn_pick_onehot;
  wire sn_s1_load;
  wire sn_s1_move;
  reg sn_s1_valid;
  reg [SNP_W-1:0] sn_s1_idx;
  reg sn_s2_valid;
  reg [SNP_W-1:0] sn_s2_idx;
  reg sn_s2_victim;
  reg sn_s2_to_wb;
  reg sn_s2_stash;
  reg [STASH_TAG_W-1:0] sn_s2_stag;
  reg sn_s2_has_data;
  reg [1:0] sn_s2_poison;
  reg [LINE_W-1:0] sn_s2_addr;
  reg [SNP_OP_W-1:0] sn_s2_op;
  reg [P_CORES-1:0] sn_s2_tgt;
  reg [WB_W-1:0] sn_s2_wb_idx;
  reg [LINE_BITS-1:0] sn_s2_data;
  wire [BEAT_BITS-1:0] sn_rd_beat0;
  wire [BEAT_BITS-1:0] sn_rd_beat1;
  wire sn_s2_done;

  // Lookup and errors
  reg sn_lk_hit;
  reg [P_WAYS-1:0] sn_lk_wmask;
  reg sn_err_any;
  reg [CORE_W-1:0] sn_err_core;
  reg [SRSP_OP_W-1:0] sn_err_op;
  reg [SNP_W-1:0] sn_err_idx;
  reg [INFO_CORE_W-1:0] sn_err_core_ext;
  reg [HOME_IDX_W-1:0] sn_err_idx_ext;
  reg sn_err_wdat;
  reg [HOME_KIND_W-1:0] sn_err_kind_home;
  reg [P_CORES-1:0] sn_err_lanes;
  reg sn_err_several;
  reg [ERR_INFO_W-1:0] sn_err_word;
  reg [P_CORES-1:0] sn_sr_bad_d1;
  reg [P_CORES-1:0] sn_sr_rbad_d1;
  reg [P_CORES*HOME_IDX_W-1:0] sn_sr_ridx_d1;
  reg sn_err_range;
  reg [P_CORES-1:0] sn_sr_data_d1;
  reg [P_CORES*SNP_W-1:0] sn_sr_idx_d1;
  reg [P_CORES*SRSP_OP_W-1:0] sn_sr_op_d1;
  reg [P_SNPS-1:0] sn_data_again_d1;
  reg sn_wd_bad_d1;
  reg [HOME_KIND_W-1:0] sn_wd_kind_d1;
  reg [CORE_W-1:0] sn_wd_core_d1;
  reg [SNP_W-1:0] sn_wd_idx_d1;
  reg [HOME_IDX_W-1:0] sn_wd_ridx_d1;

  integer lk_entry;
  integer err_core;
  genvar gi;
  genvar gc;

  assign sn_free = ~sn_valid;
  assign sn_err_kind = ERR_KIND_PROTO;

  // Decode acknowledgments per core lane
  generate
    for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_sr
      wire [HOME_KIND_W-1:0] sn_sr_kind = xb_sr_home[gc*HOME_LOCAL_W+HOME_IDX_W+:HOME_KIND_W];
      wire [SRSP_OP_W-1:0] sn_sr_code = xb_sr_op[gc*SRSP_OP_W+:SRSP_OP_W];
      wire sn_sr_mine = xb_sr_valid[gc] && (sn_sr_kind == HOME_SNOOP) &&
          ((sn_sr_code == SRSP_ACK) || (sn_sr_code == SRSP_ACK_DATA));
      wire [SNP_W-1:0] sn_sr_entry = xb_sr_home[gc*HOME_LOCAL_W+:SNP_W];

      // Drop an acknowledgment that no open snoop to this core is owed
      assign sn_sr_bad[gc] = sn_sr_mine &&
          (!sn_valid[sn_sr_entry] || !sn_ack_wait[sn_sr_entry][gc]);
      assign sn_sr_ack[gc] = sn_sr_mine && !sn_sr_bad[gc];
      assign sn_sr_data[gc] = sn_sr_ack[gc] && (sn_sr_code == SRSP_ACK_DATA);
      assign sn_sr_idx[gc*SNP_W+:SNP_W] = sn_sr_entry;

      // Count a range acknowledgment only from a core that was sent the range snoop
      assign sn_sr_range[gc] = xb_sr_valid[gc] && (sn_sr_kind == HOME_RANGE);
      assign sn_sr_rack[gc] = sn_sr_range[gc] && (sn_sr_code == SRSP_RANGE_ACK) && sn_rs_busy &&
          (xb_sr_home[gc*HOME_LOCAL_W+:HOME_IDX_W] == sn_rs_home[HOME_IDX_W-1:0]) &&
          sn_rs_ack_wait[gc] && !sn_rs_send_left[gc];
      assign sn_sr_rbad[gc] = sn_sr_range[gc] && !sn_sr_rack[gc];
    end
  endgenerate

  // Decode the snoop data beat
  assign sn_wd_snoop = xb_wd_valid && (xb_wd_home[HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP);
  assign sn_wd_idx = xb_wd_home[SNP_W-1:0];
  assign sn_wd_bad = sn_wd_snoop && (!sn_valid[sn_wd_idx] || sn_busy[sn_wd_idx] ||
      (xb_wd_beat ? sn_beat1_in[sn_wd_idx] : sn_beat0_in[sn_wd_idx]));
  assign sn_wd_take = sn_wd_snoop && !sn_wd_bad;

  // Drop a beat with a grant or range home, which nothing is owed
  assign sn_wd_stray = xb_wd_valid && ((xb_wd_home[HOME_IDX_W+:HOME_KIND_W] == HOME_GRANT) ||
      (xb_wd_home[HOME_IDX_W+:HOME_KIND_W] == HOME_RANGE));

  // Update entries
  generate
    for (gi = 0; gi < P_SNPS; gi = gi + 1) begin : g_entry
      wire sn_alloc_here = tp_sn_alloc_valid && (tp_sn_alloc_idx == gi[SNP_W-1:0]);
      wire sn_out_here = sn_out_valid && (sn_out_idx == gi[SNP_W-1:0]);
      wire sn_wd_here = sn_wd_take && (sn_wd_idx == gi[SNP_W-1:0]);
      wire sn_free_here = sn_s2_done && (sn_s2_idx == gi[SNP_W-1:0]);
      wire sn_pick_here = sn_s1_load && sn_pick_onehot[gi];
      wire [P_CORES-1:0] sn_acks = sn_ack_hit[gi*P_CORES+:P_CORES];
      wire [P_CORES-1:0] sn_datas;

      for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_core
        assign sn_ack_hit[gi*P_CORES+gc] = sn_sr_ack[gc] &&
            (sn_sr_idx[gc*SNP_W+:SNP_W] == gi[SNP_W-1:0]);
        assign sn_datas[gc] = sn_acks[gc] && sn_sr_data[gc];
      end

      // Only one core can hold dirty data, so a second announcement is an error.
      assign sn_data_hit[gi] = (sn_datas != {P_CORES{1'b0}});
      assign sn_data_again[gi] = sn_data_hit[gi] &&
          (sn_has_data[gi] || ((sn_datas & (sn_datas - 1'b1)) != {P_CORES{1'b0}}));

      assign sn_complete[gi] = sn_valid[gi] && !sn_busy[gi] &&
          (sn_send_left[gi] == {P_CORES{1'b0}}) && (sn_ack_wait[gi] == {P_CORES{1'b0}}) &&
          (!sn_has_data[gi] || (sn_beat0_in[gi] && sn_beat1_in[gi]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sn_valid[gi] <= 1'b0;
          sn_busy[gi] <= 1'b0;
          sn_victim[gi] <= 1'b0;
          sn_to_wb[gi] <= 1'b0;
          sn_stash[gi] <= 1'b0;
          sn_has_data[gi] <= 1'b0;
          sn_beat0_in[gi] <= 1'b0;
          sn_beat1_in[gi] <= 1'b0;
          sn_poison0[gi] <= 1'b0;
          sn_poison1[gi] <= 1'b0;
          sn_send_left[gi] <= {P_CORES{1'b0}};
          sn_ack_wait[gi] <= {P_CORES{1'b0}};
        end else if (sn_alloc_here) begin
          sn_valid[gi] <= 1'b1;
          sn_busy[gi] <= 1'b0;
          sn_victim[gi] <= tp_sn_alloc_victim;
          sn_to_wb[gi] <= tp_sn_alloc_victim && tp_sn_alloc_wb_valid;
          sn_stash[gi] <= tp_sn_alloc_stash;
          sn_has_data[gi] <= 1'b0;
          sn_beat0_in[gi] <= 1'b0;
          sn_beat1_in[gi] <= 1'b0;
          sn_poison0[gi] <= 1'b0;
          sn_poison1[gi] <= 1'b0;
          sn_send_left[gi] <= tp_sn_alloc_tgt;
          sn_ack_wait[gi] <= tp_sn_alloc_tgt;
        end else begin
          if (sn_out_here) begin
            sn_send_left[gi] <= sn_send_left[gi] & ~sn_line_acc;
          end
          sn_ack_wait[gi] <= sn_ack_wait[gi] & ~sn_acks;
          if (sn_data_hit[gi]) begin
            sn_has_data[gi] <= 1'b1;
          end
          if (sn_wd_here && !xb_wd_beat) begin
            sn_beat0_in[gi] <= 1'b1;
            sn_poison0[gi]  <= xb_wd_poison;
          end
          if (sn_wd_here && xb_wd_beat) begin
            sn_beat1_in[gi] <= 1'b1;
            sn_poison1[gi]  <= xb_wd_poison;
          end
          if (sn_pick_here) begin
            sn_busy[gi] <= 1'b1;
          end
          if (sn_free_here) begin
            sn_valid[gi] <= 1'b0;
            sn_busy[gi]  <= 1'b0;
          end
        end
      end

      // Keep request fields
      always @(posedge clk) begin
        if (sn_alloc_here) begin
          sn_op[gi] <= tp_sn_alloc_op;
          sn_addr[gi] <= tp_sn_alloc_addr;
          sn_way[gi] <= tp_sn_alloc_way;
          sn_wb_slot[gi] <= tp_sn_alloc_wb_idx;
          sn_stag[gi] <= tp_sn_alloc_stag;
          sn_tgt[gi] <= tp_sn_alloc_tgt;
        end
      end
    end
  endgenerate

  // Queue snoops for the multicast output
  // An entry with no targets stays out of the queue, because it can finish and be allocated again
  // before its turn would come.
  assign sn_out_done = sn_out_valid && ((sn_out_tgt & ~sn_line_acc) == {P_CORES{1'b0}});
  assign sn_out_free = !sn_out_valid || sn_out_done;
  assign sn_alloc_sends = tp_sn_alloc_valid && (tp_sn_alloc_tgt != {P_CORES{1'b0}});
  assign sn_out_bypass = sn_alloc_sends && sn_queue_empty && sn_out_free;
  assign sn_queue_push = sn_alloc_sends && !sn_out_bypass;
  assign sn_queue_pop = !sn_queue_empty && sn_out_free;

  isl_fifo #(
      .WIDTH(SNP_W),
      .DEPTH(P_SNPS)
  ) u_send_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (sn_queue_push),
      .fifo_push_data(tp_sn_alloc_idx),
      .fifo_pop      (sn_queue_pop),
      .fifo_pop_data (sn_queue_head),
      .fifo_full     (sn_queue_full),
      .fifo_empty    (sn_queue_empty),
      .fifo_count    (sn_queue_count)
  );

  // Hold the snoop on offer in registers, taking a new allocation directly when nothing waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_out_valid <= 1'b0;
      sn_out_idx   <= {SNP_W{1'b0}};
      sn_out_tgt   <= {P_CORES{1'b0}};
      sn_out_op    <= {SNP_OP_W{1'b0}};
      sn_out_addr  <= {LINE_W{1'b0}};
    end else if (sn_queue_pop) begin
      sn_out_valid <= 1'b1;
      sn_out_idx   <= sn_queue_head;
      sn_out_tgt   <= sn_send_left[sn_queue_head];
      sn_out_op    <= sn_op[sn_queue_head];
      sn_out_addr  <= sn_addr[sn_queue_head];
    end else if (sn_out_bypass) begin
      sn_out_valid <= 1'b1;
      sn_out_idx   <= tp_sn_alloc_idx;
      sn_out_tgt   <= tp_sn_alloc_tgt;
      sn_out_op    <= tp_sn_alloc_op;
      sn_out_addr  <= tp_sn_alloc_addr;
    end else if (sn_out_done) begin
      sn_out_valid <= 1'b0;
      sn_out_tgt   <= {P_CORES{1'b0}};
    end else begin
      sn_out_tgt <= sn_out_tgt & ~sn_line_acc;
    end
  end

  // Take a range snoop when none is in progress
  assign sn_rs_ready  = !sn_rs_busy;
  assign sn_rs_take   = wc_rs_valid && !sn_rs_busy;
  assign sn_rs_finish = sn_rs_busy && ((sn_rs_ack_wait & ~sn_sr_rack) == {P_CORES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_rs_busy <= 1'b0;
      sn_rs_op <= SNP_RANGE_RECALL;
      sn_rs_idx <= {WIN_IDX_W{1'b0}};
      sn_rs_first <= {LINE_W{1'b0}};
      sn_rs_last <= {LINE_W{1'b0}};
      sn_rs_send_left <= {P_CORES{1'b0}};
      sn_rs_ack_wait <= {P_CORES{1'b0}};
      sn_rs_done <= 1'b0;
      sn_rs_win <= {WIN_IDX_W{1'b0}};
    end else begin
      sn_rs_done <= sn_rs_finish;
      if (sn_rs_take) begin
        sn_rs_busy <= 1'b1;
        sn_rs_op <= wc_rs_op;
        sn_rs_idx <= wc_rs_win;
        sn_rs_first <= {wc_rs_base, {(PAGE_OFS_W - LINE_OFS_W) {1'b0}}};
        sn_rs_last <= {wc_rs_limit, {(PAGE_OFS_W - LINE_OFS_W) {1'b1}}};
        sn_rs_send_left <= {P_CORES{1'b1}};
        sn_rs_ack_wait <= {P_CORES{1'b1}};
      end else begin
        sn_rs_send_left <= sn_rs_send_left & ~sn_range_acc;
        sn_rs_ack_wait  <= sn_rs_ack_wait & ~sn_sr_rack;
        if (sn_rs_finish) begin
          sn_rs_busy <= 1'b0;
          sn_rs_win  <= sn_rs_idx;
        end
      end
    end
  end

  // Share the snoop output between line snoops and the range snoop
  // The two alternate while both wait, so a core short of credits for one never holds back
  // the other. The choice is registered to keep the path through the crossbar arbiters short,
  // so the range snoop may be shown once with no targets left. It moves only in cycles the
  // engine holds the slice output, because the offer table takes every other cycle too and the
  // two turns would otherwise lock one snoop out.
  assign sn_line_acc  = sn_sel_range ? {P_CORES{1'b0}} : xb_snp_acc;
  assign sn_range_acc = sn_sel_range ? xb_snp_acc : {P_CORES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_sel_range <= 1'b0;
    end else if (!of_snp_sel) begin
      sn_sel_range <= (sn_rs_take || (sn_rs_send_left != {P_CORES{1'b0}})) &&
          (!sn_out_valid || !sn_sel_range);
    end
  end

  always @* begin
    sn_line_home = {HOME_LOCAL_W{1'b0}};
    sn_line_home[HOME_IDX_W+:HOME_KIND_W] = HOME_SNOOP;
    sn_line_home[SNP_W-1:0] = sn_out_idx;
    sn_rs_home = {HOME_LOCAL_W{1'b0}};
    sn_rs_home[HOME_IDX_W+:HOME_KIND_W] = HOME_RANGE;
    sn_rs_home[WIN_IDX_W-1:0] = sn_rs_idx;
  end

  assign sn_snp_tgt = sn_sel_range ? sn_rs_send_left : sn_out_tgt;
  assign sn_snp_op = sn_sel_range ? sn_rs_op : sn_out_op;
  assign sn_snp_addr = sn_sel_range ? sn_rs_first : sn_out_addr;
  assign sn_snp_limit = sn_sel_range ? sn_rs_last : {LINE_W{1'b0}};

  always @* begin
    sn_snp_home = sn_sel_range ? sn_rs_home : sn_line_home;
  end

  // Report a snoop shown now or in the next cycle, which keeps offers behind it
  assign sn_snp_wait = sn_out_valid || sn_alloc_sends || (sn_rs_send_left != {P_CORES{1'b0}}) ||
      sn_rs_take;

  // Store snoop data beats
  isl_ram_2p #(
      .DEPTH(P_SNPS),
      .WIDTH(BEAT_BITS)
  ) u_beat0 (
      .clk    (clk),
      .wr_en  (sn_wd_take && !xb_wd_beat),
      .wr_addr(sn_wd_idx),
      .wr_data(xb_wd_data),
      .rd_en  (sn_s1_load || sn_s1_valid),
      .rd_addr(sn_s1_load ? sn_pick_idx : sn_s1_idx),
      .rd_data(sn_rd_beat0)
  );

  isl_ram_2p #(
      .DEPTH(P_SNPS),
      .WIDTH(BEAT_BITS)
  ) u_beat1 (
      .clk    (clk),
      .wr_en  (sn_wd_take && xb_wd_beat),
      .wr_addr(sn_wd_idx),
      .wr_data(xb_wd_data),
      .rd_en  (sn_s1_load || sn_s1_valid),
      .rd_addr(sn_s1_load ? sn_pick_idx : sn_s1_idx),
      .rd_data(sn_rd_beat1)
  );

  // Pick a finished entry
  isl_prio_enc #(
      .N(P_SNPS)
  ) u_pick (
      .pe_vec   (sn_complete),
      .pe_any   (sn_pick_any),
      .pe_idx   (sn_pick_idx),
      .pe_onehot(sn_pick_onehot)
  );

  // The data RAMs are read again every cycle an entry waits in the first stage, so the second
  // stage never relies on read data being held.
  assign sn_s1_move = sn_s1_valid && !sn_s2_valid;
  assign sn_s1_load = sn_pick_any && (!sn_s1_valid || sn_s1_move);
  // Victims and stash recalls leave no work for the pipeline, so they free here
  assign sn_s2_done = sn_s2_valid && (sn_s2_victim || (sn_s2_stash ? sn_sa_ready : fe_cp_ready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_s1_valid <= 1'b0;
      sn_s1_idx   <= {SNP_W{1'b0}};
      sn_s2_valid <= 1'b0;
    end else begin
      if (sn_s1_load) begin
        sn_s1_valid <= 1'b1;
        sn_s1_idx   <= sn_pick_idx;
      end else if (sn_s1_move) begin
        sn_s1_valid <= 1'b0;
      end
      if (sn_s1_move) begin
        sn_s2_valid <= 1'b1;
      end else if (sn_s2_done) begin
        sn_s2_valid <= 1'b0;
      end
    end
  end

  // Load the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_s2_idx <= {SNP_W{1'b0}};
      sn_s2_victim <= 1'b0;
      sn_s2_to_wb <= 1'b0;
      sn_s2_stash <= 1'b0;
      sn_s2_stag <= {STASH_TAG_W{1'b0}};
      sn_s2_has_data <= 1'b0;
      sn_s2_poison <= 2'b00;
      sn_s2_addr <= {LINE_W{1'b0}};
      sn_s2_op <= {SNP_OP_W{1'b0}};
      sn_s2_tgt <= {P_CORES{1'b0}};
      sn_s2_wb_idx <= {WB_W{1'b0}};
    end else if (sn_s1_move) begin
      sn_s2_idx <= sn_s1_idx;
      sn_s2_victim <= sn_victim[sn_s1_idx];
      sn_s2_to_wb <= sn_to_wb[sn_s1_idx];
      sn_s2_stash <= sn_stash[sn_s1_idx];
      sn_s2_stag <= sn_stag[sn_s1_idx];
      sn_s2_has_data <= sn_has_data[sn_s1_idx];
      sn_s2_poison <= {sn_poison1[sn_s1_idx], sn_poison0[sn_s1_idx]};
      sn_s2_addr <= sn_addr[sn_s1_idx];
      sn_s2_op <= sn_op[sn_s1_idx];
      sn_s2_tgt <= sn_tgt[sn_s1_idx];
      sn_s2_wb_idx <= sn_wb_slot[sn_s1_idx];
    end
  end

  always @(posedge clk) begin
    if (sn_s1_move) begin
      sn_s2_data <= {sn_rd_beat1, sn_rd_beat0};
    end
  end

  // Present the completion op or the victim result
  assign sn_cp_valid = sn_s2_valid && !sn_s2_victim && !sn_s2_stash;
  assign sn_cp_addr = sn_s2_addr;
  assign sn_cp_op = sn_s2_op;
  assign sn_cp_tgt = sn_s2_tgt;
  assign sn_cp_hasdata = sn_s2_has_data;
  assign sn_cp_data = sn_s2_data;
  assign sn_cp_poison = sn_s2_poison;
  assign sn_wb_valid = sn_s2_valid && sn_s2_victim && sn_s2_to_wb;
  assign sn_wb_idx = sn_s2_wb_idx;
  assign sn_wb_hasdata = sn_s2_has_data;
  assign sn_wb_data = sn_s2_data;
  assign sn_wb_poison = sn_s2_poison;

  // Acknowledge a recalled stash line, dropping any data the holder returned
  assign sn_sa_valid = sn_s2_valid && sn_s2_stash;
  assign sn_sa_tag = sn_s2_stag;
  assign sn_sa_addr = sn_s2_addr;

  // Release the line as the entry frees
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_rel_valid <= 1'b0;
      sn_rel_addr  <= {LINE_W{1'b0}};
    end else begin
      sn_rel_valid <= sn_s2_done;
      if (sn_s2_done) sn_rel_addr <= sn_s2_addr;
    end
  end

  // Compare the looked-up line with every entry
  always @* begin
    sn_lk_hit   = 1'b0;
    sn_lk_wmask = {P_WAYS{1'b0}};
    for (lk_entry = 0; lk_entry < P_SNPS; lk_entry = lk_entry + 1) begin
      if (sn_valid[lk_entry] && (sn_addr[lk_entry] == tp_lk_addr_p1)) begin
        sn_lk_hit = 1'b1;
      end
      if (sn_valid[lk_entry] && (sn_addr[lk_entry][SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0])) begin
        sn_lk_wmask[sn_way[lk_entry]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_lk_hit_p2   <= 1'b0;
      sn_lk_wmask_p2 <= {P_WAYS{1'b0}};
    end else begin
      sn_lk_hit_p2   <= sn_lk_hit;
      sn_lk_wmask_p2 <= sn_lk_wmask;
    end
  end

  // Register the error check inputs
  // The error pick runs a cycle after arrival, away from the response decode. The entry address
  // is read in that same cycle, so sn_err_valid keeps its timing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_sr_bad_d1 <= {P_CORES{1'b0}};
      sn_sr_rbad_d1 <= {P_CORES{1'b0}};
      sn_sr_data_d1 <= {P_CORES{1'b0}};
      sn_data_again_d1 <= {P_SNPS{1'b0}};
      sn_wd_bad_d1 <= 1'b0;
    end else begin
      sn_sr_bad_d1 <= sn_sr_bad;
      sn_sr_rbad_d1 <= sn_sr_rbad;
      sn_sr_data_d1 <= sn_sr_data;
      sn_data_again_d1 <= sn_data_again;
      sn_wd_bad_d1 <= sn_wd_bad || sn_wd_stray;
    end
  end

  always @(posedge clk) begin
    sn_sr_idx_d1 <= sn_sr_idx;
    for (err_core = 0; err_core < P_CORES; err_core = err_core + 1) begin
      sn_sr_ridx_d1[err_core*HOME_IDX_W+:HOME_IDX_W] <=
          xb_sr_home[err_core*HOME_LOCAL_W+:HOME_IDX_W];
    end
    sn_sr_op_d1   <= xb_sr_op;
    sn_wd_core_d1 <= xb_wd_core;
    sn_wd_idx_d1  <= sn_wd_idx;
    sn_wd_ridx_d1 <= xb_wd_home[HOME_IDX_W-1:0];
    sn_wd_kind_d1 <= xb_wd_home[HOME_IDX_W+:HOME_KIND_W];
  end

  // Pick the dropped message of the lowest core, an SRSP message ahead of a WDAT beat
  always @* begin
    for (err_core = 0; err_core < P_CORES; err_core = err_core + 1) begin
      sn_err_lanes[err_core] = sn_sr_bad_d1[err_core] || sn_sr_rbad_d1[err_core] ||
          (sn_sr_data_d1[err_core] && sn_data_again_d1[sn_sr_idx_d1[err_core*SNP_W+:SNP_W]]);
    end
    sn_err_any   = 1'b0;
    sn_err_range = 1'b0;
    sn_err_core  = {CORE_W{1'b0}};
    sn_err_op    = {SRSP_OP_W{1'b0}};
    sn_err_idx   = {SNP_W{1'b0}};
    for (err_core = P_CORES - 1; err_core >= 0; err_core = err_core - 1) begin
      if (sn_err_lanes[err_core]) begin
        sn_err_any   = 1'b1;
        sn_err_range = sn_sr_rbad_d1[err_core];
        sn_err_core  = err_core[CORE_W-1:0];
        sn_err_op    = sn_sr_op_d1[err_core*SRSP_OP_W+:SRSP_OP_W];
        sn_err_idx   = sn_sr_idx_d1[err_core*SNP_W+:SNP_W];
      end
    end
    sn_err_wdat = 1'b0;
    if (sn_wd_bad_d1 && (!sn_err_any || (sn_wd_core_d1 < sn_err_core))) begin
      sn_err_any   = 1'b1;
      sn_err_wdat  = 1'b1;
      sn_err_range = 1'b0;
      sn_err_core  = sn_wd_core_d1;
      sn_err_op    = {SRSP_OP_W{1'b0}};
      sn_err_idx   = sn_wd_idx_d1;
    end

    // Flag further messages dropped in the same cycle
    sn_err_several = ((sn_err_lanes & (sn_err_lanes - 1'b1)) != {P_CORES{1'b0}}) ||
        (sn_wd_bad_d1 && (sn_err_lanes != {P_CORES{1'b0}}));

    // Log the home tag as the core sent it, without the slice field
    sn_err_core_ext = {INFO_CORE_W{1'b0}};
    sn_err_core_ext[CORE_W-1:0] = sn_err_core;
    sn_err_kind_home = sn_err_wdat ? sn_wd_kind_d1 : (sn_err_range ? HOME_RANGE : HOME_SNOOP);
    sn_err_idx_ext = sn_err_wdat ? sn_wd_ridx_d1 :
        sn_sr_ridx_d1[sn_err_core*HOME_IDX_W+:HOME_IDX_W];
    sn_err_word = {ERR_INFO_W{1'b0}};
    sn_err_word[PINFO_CORE_LSB+:INFO_CORE_W] = sn_err_core_ext;
    sn_err_word[PINFO_OP_LSB+:SRSP_OP_W] = sn_err_op;
    sn_err_word[PINFO_WDAT] = sn_err_wdat;
    sn_err_word[PINFO_SRSP] = !sn_err_wdat;
    sn_err_word[HOME_IDX_W+:HOME_KIND_W] = sn_err_kind_home;
    sn_err_word[HOME_IDX_W-1:0] = sn_err_idx_ext;
  end

  // Log the error with its entry address, or the first line of the range snoop
  // A freed entry still holds its last address, which is the one logged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_err_valid <= 1'b0;
      sn_err_more  <= 1'b0;
      sn_err_addr  <= {LINE_W{1'b0}};
      sn_err_info  <= {ERR_INFO_W{1'b0}};
    end else begin
      sn_err_valid <= sn_err_any;
      sn_err_more  <= sn_err_several;
      if (sn_err_any) begin
        sn_err_addr <= sn_err_range ? sn_rs_first : sn_addr[sn_err_idx];
        sn_err_info <= sn_err_word;
      end
    end
  end

endmodule
