// Slice wait buffer

module isl_wait_buf (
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
    fe_wt_free_any,
    fe_wt_free_slot,
    fe_wt_core_addr,
    fe_wt_core_behind,
    fe_wt_next_addr,
    fe_wt_next_behind,
    fe_wt_stash_addr,
    fe_wt_stash_behind,
    fe_wt_pf_addr,
    fe_wt_pf_behind,
    fe_wt_rp_valid,
    fe_wt_rp_slot,
    fe_wt_rp_stash,
    fe_wt_rp_addr,
    fe_wt_rp_core,
    fe_wt_rp_req,
    fe_wt_rp_beat,
    fe_wt_rp_txid,
    fe_wt_rp_part,
    fe_wt_rp_pin,
    fe_wt_rp_stag,
    fe_wt_rp_take,
    fe_wt_rd_data,
    fe_wt_rd_mask,
    fe_hist_valid,
    fe_hist_set,
    fe_hist_stash,
    fe_room_ok,
    fe_wt_issue,
    fe_wt_issue_bank,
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
    fe_ms_due,
    wc_win_wake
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

  input wire clk;
  input wire rst_n;

  // New op taking a slot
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
  output wire fe_wt_free_any;
  output wire [WAIT_W-1:0] fe_wt_free_slot;

  // Lines with parked ops
  input wire [LINE_W-1:0] fe_wt_core_addr;
  output wire fe_wt_core_behind;
  input wire [LINE_W-1:0] fe_wt_next_addr;
  output wire fe_wt_next_behind;
  input wire [LINE_W-1:0] fe_wt_stash_addr;
  output wire fe_wt_stash_behind;
  input wire [LINE_W-1:0] fe_wt_pf_addr;
  output wire fe_wt_pf_behind;

  // Oldest eligible replay
  output wire fe_wt_rp_valid;
  output reg [WAIT_W-1:0] fe_wt_rp_slot;
  output reg fe_wt_rp_stash;
  output reg [LINE_W-1:0] fe_wt_rp_addr;
  output reg [CORE_W-1:0] fe_wt_rp_core;
  output reg [REQ_OP_W-1:0] fe_wt_rp_req;
  output reg fe_wt_rp_beat;
  output reg [TXID_W-1:0] fe_wt_rp_txid;
  output reg [PART_W-1:0] fe_wt_rp_part;
  output reg fe_wt_rp_pin;
  output reg [STASH_TAG_W-1:0] fe_wt_rp_stag;
  input wire fe_wt_rp_take;
  output wire [LINE_BITS-1:0] fe_wt_rd_data;
  output wire [LINE_BYTES-1:0] fe_wt_rd_mask;

  // Ops in P1 to P4
  input wire [3:0] fe_hist_valid;
  input wire [4*SET_W-1:0] fe_hist_set;
  input wire [3:0] fe_hist_stash;
  input wire fe_room_ok;

  // Op issued in this cycle
  input wire fe_wt_issue;
  input wire [BANK_W-1:0] fe_wt_issue_bank;

  // Park and done at P5
  input wire tp_pk_valid;
  input wire [WAIT_W-1:0] tp_pk_slot;
  input wire [PK_W-1:0] tp_pk_reason;
  input wire tp_pk_wake;
  input wire tp_dn_valid;
  input wire [WAIT_W-1:0] tp_dn_slot;

  // Release events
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

  // Resource free vectors
  input wire [P_MSHRS-1:0] ms_free;
  input wire [P_SNPS-1:0] sn_free;
  input wire [P_WBS-1:0] wb_free;
  input wire [P_GRANTS-1:0] tp_gt_free;

  // MSHRs expected to free within six cycles
  input wire [P_MSHRS-1:0] fe_ms_due;

  // Window close
  input wire wc_win_wake;

  // Slot states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_FREE = 2'd0;
  localparam [ST_W-1:0] ST_FLIGHT = 2'd1;
  localparam [ST_W-1:0] ST_PARKED = 2'd2;
  localparam [ST_W-1:0] ST_READY = 2'd3;

  localparam RELS = 6;
  localparam [P_MSHRS-1:0] MSHR_MERGE_MASK = {P_MSHRS{1'b1}} >> (P_MSHRS - MSHR_MERGE);
  localparam [P_WBS-1:0] WB_USABLE = {P_WBS{1'b1}} >> WB_KEPT;
  localparam [P_SNPS-1:0] SNP_USABLE = {P_SNPS{1'b1}} >> SNP_KEPT;
  localparam SAVE_W = LINE_BITS + LINE_BYTES;
  localparam [P_WAITS-1:0] SLOT_ONE = 1;

  // Slot state and fields
  reg  [       ST_W-1:0] fe_wt_state         [0:P_WAITS-1];
  reg  [       PK_W-1:0] fe_wt_reason        [0:P_WAITS-1];
  reg  [    P_WAITS-1:0] fe_wt_behind;
  reg  [    P_WAITS-1:0] fe_wt_dep           [0:P_WAITS-1];
  reg  [    P_WAITS-1:0] fe_wt_older         [0:P_WAITS-1];
  reg  [    P_WAITS-1:0] fe_wt_stash;
  reg  [    P_WAITS-1:0] fe_wt_partial;
  reg  [     LINE_W-1:0] fe_wt_addr          [0:P_WAITS-1];
  reg  [     CORE_W-1:0] fe_wt_core          [0:P_WAITS-1];
  reg  [   REQ_OP_W-1:0] fe_wt_req           [0:P_WAITS-1];
  reg  [    P_WAITS-1:0] fe_wt_beat;
  reg  [     TXID_W-1:0] fe_wt_txid          [0:P_WAITS-1];
  reg  [     PART_W-1:0] fe_wt_part          [0:P_WAITS-1];
  reg  [    P_WAITS-1:0] fe_wt_pin;
  reg  [STASH_TAG_W-1:0] fe_wt_stag          [0:P_WAITS-1];
  reg  [   P_GRANTS-1:0] fe_gt_free_q;
  reg  [    P_MSHRS-1:0] fe_ms_free_q;
  reg  [    P_MSHRS-1:0] fe_ms_due_q;
  wire [    P_MSHRS-1:0] fe_ms_new;
  reg  [      P_WBS-1:0] fe_wb_free_q;
  reg  [     P_SNPS-1:0] fe_sn_free_q;

  // Slot summaries
  wire [    P_WAITS-1:0] fe_wt_used;
  wire [    P_WAITS-1:0] fe_wt_free_vec;
  wire [    P_WAITS-1:0] fe_wt_waiting;
  wire [    P_WAITS-1:0] fe_wt_alloc_hot;
  wire [    P_WAITS-1:0] fe_wt_take_hot;
  wire [    P_WAITS-1:0] fe_wt_pk_hot;
  wire [    P_WAITS-1:0] fe_wt_dn_hot;
  wire [    P_WAITS-1:0] fe_wt_dep_clear;
  wire [    P_WAITS-1:0] fe_wt_core_same;
  wire [    P_WAITS-1:0] fe_wt_next_same;
  wire [    P_WAITS-1:0] fe_wt_stash_same;
  wire [    P_WAITS-1:0] fe_wt_pf_same;
  wire [    P_WAITS-1:0] fe_wt_core_match;
  wire [    P_WAITS-1:0] fe_wt_stash_match;
  wire [    P_WAITS-1:0] fe_wt_line_rel;
  wire [    P_WAITS-1:0] fe_wt_set_rel;
  wire [    P_WAITS-1:0] fe_wt_block;
  wire [    P_WAITS-1:0] fe_wt_ready_vec;
  wire [    P_WAITS-1:0] fe_wt_elig;
  wire [    P_WAITS-1:0] fe_wt_wake;

  // Release bundle
  wire [       RELS-1:0] fe_rel_valid;
  wire [RELS*LINE_W-1:0] fe_rel_addr;

  // Resource availability
  wire                   fe_mshr_freed;
  wire                   fe_mshr_merge_freed;
  wire                   fe_wb_freed;
  wire                   fe_snp_freed;
  wire                   fe_gt_freed;

  // Next cycle's ops in P2 to P4
  wire [            3:0] fe_next_valid;
  wire [    4*SET_W-1:0] fe_next_set;
  wire [            3:0] fe_next_stash;

  // Replay candidates for the next cycle, one per bank of the op issued now
  localparam PICKS = BANKS + 2;
  localparam PICK_REST = BANKS + 1;
  localparam PICK_W = WAIT_W + 1 + LINE_W + CORE_W + REQ_OP_W + 1 + TXID_W + PART_W + 1 +
      STASH_TAG_W;
  reg     [P_WAITS-1:0] fe_wt_rp_hot;
  wire                  fe_wt_rp_pick;
  wire                  fe_wt_rp_block;
  wire    [ PICK_W-1:0] fe_wt_fields    [0:P_WAITS-1];
  wire    [P_WAITS-1:0] fe_wt_cand      [  0:PICKS-1];
  wire    [P_WAITS-1:0] fe_wt_win       [  0:PICKS-1];
  reg     [ PICK_W-1:0] fe_wt_pick      [  0:PICKS-1];
  reg     [  BANKS-1:0] fe_wt_bank_hot  [0:P_WAITS-1];
  wire    [  PICKS-1:0] fe_wt_case_next;
  reg     [  PICKS-1:0] fe_wt_case_q;
  reg     [  PICKS-1:0] fe_wt_any_q;
  reg     [P_WAITS-1:0] fe_wt_win_q     [  0:PICKS-1];
  reg     [ PICK_W-1:0] fe_wt_pick_q    [  0:PICKS-1];
  reg     [ PICK_W-1:0] fe_wt_offer;

  integer               j;
  integer               k;

  assign fe_rel_valid = {
    tp_rel_valid, ms_rel_valid, sn_rel_valid, wb_rel_valid, wat_rel_valid, dc_rel_valid
  };
  assign fe_rel_addr = {
    tp_rel_addr, ms_rel_addr, sn_rel_addr, wb_rel_addr, wat_rel_addr, dc_rel_addr
  };

  // Detect entries freed since the last cycle
  // Only a newly freed entry wakes a slot. The tag pipeline already sets the
  // wake flag when an entry is free at the park, and a level test would replay
  // ops that wait on their line for as long as any entry stays free. Entries
  // kept for maintenance never wake a core or stash op.
  // An MSHR also wakes its waiters when it becomes due, so the replay meets the free at P4.
  // Free and due are followed apart, so an entry that was due wakes them again as it frees.
  assign fe_ms_new = (ms_free & ~fe_ms_free_q) | (fe_ms_due & ~fe_ms_due_q);
  assign fe_mshr_freed = |fe_ms_new;
  assign fe_mshr_merge_freed = |(fe_ms_new & MSHR_MERGE_MASK);
  assign fe_wb_freed = |(wb_free & ~fe_wb_free_q & WB_USABLE);
  assign fe_snp_freed = |(sn_free & ~fe_sn_free_q & SNP_USABLE);
  assign fe_gt_freed = |(tp_gt_free & ~fe_gt_free_q);

  // Decode slot events
  assign fe_wt_alloc_hot = fe_wt_alloc ? (SLOT_ONE << fe_wt_free_slot) : {P_WAITS{1'b0}};
  assign fe_wt_take_hot = fe_wt_rp_take ? fe_wt_rp_hot : {P_WAITS{1'b0}};
  assign fe_wt_pk_hot = tp_pk_valid ? (SLOT_ONE << tp_pk_slot) : {P_WAITS{1'b0}};
  assign fe_wt_dn_hot = tp_dn_valid ? (SLOT_ONE << tp_dn_slot) : {P_WAITS{1'b0}};
  // Release queued-behind slots only when the op ahead finishes
  // Clearing on its replay would let a younger op overtake it if it parks again.
  assign fe_wt_dep_clear = fe_wt_dn_hot;

  // Shift the ops in P1 to P3 one stage on
  // The replay is chosen a cycle ahead against the stages these ops will hold.
  // The op issued in this cycle is checked against the chosen slot alone, in
  // the cycle it is offered.
  assign fe_next_valid = {fe_hist_valid[2:0], 1'b0};
  assign fe_next_set = {fe_hist_set[3*SET_W-1:0], {SET_W{1'b0}}};
  assign fe_next_stash = {fe_hist_stash[2:0], 1'b0};

  genvar i;
  genvar r;
  generate
    for (i = 0; i < P_WAITS; i = i + 1) begin : g_slot
      wire [RELS-1:0] line_hit;
      wire [RELS-1:0] set_hit;
      wire [PK_W-1:0] reason_now;
      reg             wake_reason;

      assign fe_wt_used[i] = (fe_wt_state[i] != ST_FREE);
      assign fe_wt_free_vec[i] = (fe_wt_state[i] == ST_FREE);
      assign fe_wt_waiting[i] = (fe_wt_state[i] == ST_PARKED) || (fe_wt_state[i] == ST_READY);
      assign fe_wt_ready_vec[i] = (fe_wt_state[i] == ST_READY);

      // Match new requests against waiting slots
      // The slot parking in this cycle counts as waiting, so a request that
      // meets its park still queues behind it.
      assign fe_wt_core_same[i] = (fe_wt_addr[i] == fe_wt_core_addr);
      assign fe_wt_stash_same[i] = (fe_wt_addr[i] == fe_wt_stash_addr);
      assign fe_wt_pf_same[i] = (fe_wt_addr[i] == fe_wt_pf_addr);
      assign fe_wt_next_same[i] = (fe_wt_addr[i] == fe_wt_next_addr);
      assign fe_wt_core_match[i] = (fe_wt_waiting[i] || fe_wt_pk_hot[i]) && fe_wt_core_same[i];
      assign fe_wt_stash_match[i] = (fe_wt_waiting[i] || fe_wt_pk_hot[i]) && fe_wt_stash_same[i];

      // Match release events
      for (r = 0; r < RELS; r = r + 1) begin : g_rel
        assign set_hit[r] = fe_rel_valid[r] &&
            (fe_rel_addr[r*LINE_W+:SET_W] == fe_wt_addr[i][SET_W-1:0]);
        assign line_hit[r] = set_hit[r] && (fe_rel_addr[r*LINE_W+:LINE_W] == fe_wt_addr[i]);
      end
      assign fe_wt_line_rel[i] = |line_hit;
      assign fe_wt_set_rel[i]  = |set_hit;

      // Check bank and set rules for the next cycle
      isl_fe_bank_chk #(
          .SET_BITS(SET_W)
      ) u_bank_chk (
          .chk_set       (fe_wt_addr[i][SET_W-1:0]),
          .chk_hist_valid(fe_next_valid),
          .chk_hist_set  (fe_next_set),
          .chk_hist_stash(fe_next_stash),
          .chk_block     (fe_wt_block[i])
      );

      assign fe_wt_elig[i] = fe_wt_ready_vec[i] && !fe_wt_block[i] &&
          (fe_wt_stash[i] || fe_room_ok);

      // Pack the fields offered for replay
      assign fe_wt_fields[i] = {
        i[WAIT_W-1:0],
        fe_wt_stash[i],
        fe_wt_addr[i],
        fe_wt_core[i],
        fe_wt_req[i],
        fe_wt_beat[i],
        fe_wt_txid[i],
        fe_wt_part[i],
        fe_wt_pin[i],
        fe_wt_stag[i]
      };

      always @* begin
        fe_wt_bank_hot[i] = {BANKS{1'b0}};
        fe_wt_bank_hot[i][fe_wt_addr[i][BANK_W-1:0]] = 1'b1;
      end

      // Evaluate the wake condition of a reason
      // A line release wakes every reason, because the op may have been
      // refused on account of that line as well.
      assign reason_now = fe_wt_pk_hot[i] ? tp_pk_reason : fe_wt_reason[i];

      always @* begin
        case (reason_now)
          PK_LINE:  wake_reason = 1'b0;
          PK_MSHR:  wake_reason = fe_wt_partial[i] ? fe_mshr_merge_freed : fe_mshr_freed;
          PK_WB:    wake_reason = fe_wb_freed;
          PK_SNP:   wake_reason = fe_snp_freed;
          PK_GRANT: wake_reason = fe_gt_freed;
          PK_WAY:   wake_reason = fe_wt_set_rel[i] || fe_gt_freed;
          PK_RSP:   wake_reason = fe_room_ok;
          PK_WIN:   wake_reason = wc_win_wake;
          default:  wake_reason = 1'b1;
        endcase
      end

      assign fe_wt_wake[i] = wake_reason || fe_wt_line_rel[i];

      // Advance slot state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_wt_state[i]  <= ST_FREE;
          fe_wt_reason[i] <= PK_LINE;
          fe_wt_behind[i] <= 1'b0;
          fe_wt_dep[i]    <= {P_WAITS{1'b0}};
        end else begin
          fe_wt_dep[i] <= fe_wt_dep[i] & ~fe_wt_dep_clear;
          case (fe_wt_state[i])
            ST_FREE: begin
              if (fe_wt_alloc_hot[i]) begin
                fe_wt_state[i] <= fe_wt_alloc_park ? ST_PARKED :
                    (fe_wt_alloc_ready ? ST_READY : ST_FLIGHT);
                fe_wt_behind[i] <= fe_wt_alloc_park;
                fe_wt_dep[i] <= (fe_wt_alloc_stash ? fe_wt_stash_match : fe_wt_core_match) &
                    ~fe_wt_dep_clear;
              end
            end
            ST_FLIGHT: begin
              if (fe_wt_dn_hot[i]) begin
                fe_wt_state[i] <= ST_FREE;
              end else if (fe_wt_pk_hot[i]) begin
                fe_wt_state[i]  <= (tp_pk_wake || fe_wt_wake[i]) ? ST_READY : ST_PARKED;
                fe_wt_reason[i] <= tp_pk_reason;
                fe_wt_behind[i] <= 1'b0;
              end
            end
            ST_PARKED: begin
              if (fe_wt_behind[i]) begin
                if (fe_wt_dep[i] == {P_WAITS{1'b0}}) fe_wt_state[i] <= ST_READY;
              end else if (fe_wt_wake[i]) begin
                fe_wt_state[i] <= ST_READY;
              end
            end
            default: begin
              if (fe_wt_take_hot[i]) fe_wt_state[i] <= ST_FLIGHT;
            end
          endcase
        end
      end

      // Order slots by age
      // A new slot is younger than every slot in use, and older than none.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_wt_older[i] <= {P_WAITS{1'b0}};
        end else if (fe_wt_alloc_hot[i]) begin
          fe_wt_older[i] <= fe_wt_used & ~fe_wt_alloc_hot;
        end else begin
          fe_wt_older[i] <= fe_wt_older[i] & ~fe_wt_alloc_hot;
        end
      end

      // Keep the op fields
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_wt_stash[i]   <= 1'b0;
          fe_wt_partial[i] <= 1'b0;
          fe_wt_addr[i]    <= {LINE_W{1'b0}};
          fe_wt_core[i]    <= {CORE_W{1'b0}};
          fe_wt_req[i]     <= {REQ_OP_W{1'b0}};
          fe_wt_beat[i]    <= 1'b0;
          fe_wt_txid[i]    <= {TXID_W{1'b0}};
          fe_wt_part[i]    <= {PART_W{1'b0}};
          fe_wt_pin[i]     <= 1'b0;
          fe_wt_stag[i]    <= {STASH_TAG_W{1'b0}};
        end else if (fe_wt_alloc_hot[i]) begin
          fe_wt_stash[i]   <= fe_wt_alloc_stash;
          fe_wt_partial[i] <= fe_wt_alloc_stash && !(&fe_wt_alloc_mask);
          fe_wt_addr[i]    <= fe_wt_alloc_addr;
          fe_wt_core[i]    <= fe_wt_alloc_core;
          fe_wt_req[i]     <= fe_wt_alloc_req;
          fe_wt_beat[i]    <= fe_wt_alloc_beat;
          fe_wt_txid[i]    <= fe_wt_alloc_txid;
          fe_wt_part[i]    <= fe_wt_alloc_part;
          fe_wt_pin[i]     <= fe_wt_alloc_pin;
          fe_wt_stag[i]    <= fe_wt_alloc_stag;
        end
      end
    end
  endgenerate

  // Remember the free vectors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gt_free_q <= {P_GRANTS{1'b0}};
      fe_ms_free_q <= {P_MSHRS{1'b0}};
      fe_ms_due_q  <= {P_MSHRS{1'b0}};
      fe_wb_free_q <= {P_WBS{1'b0}};
      fe_sn_free_q <= {P_SNPS{1'b0}};
    end else begin
      fe_gt_free_q <= tp_gt_free;
      fe_ms_free_q <= ms_free;
      fe_ms_due_q  <= fe_ms_due;
      fe_wb_free_q <= wb_free;
      fe_sn_free_q <= sn_free;
    end
  end

  // Pick a free slot
  isl_prio_enc #(
      .N(P_WAITS)
  ) u_free_enc (
      .pe_vec   (fe_wt_free_vec),
      .pe_any   (fe_wt_free_any),
      .pe_idx   (fe_wt_free_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index alone addresses the slot
      .pe_onehot()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Find lines with parked ops
  // The park of this cycle comes late from P5, so it enters last, through a compare picked by
  // its slot number.
  assign fe_wt_core_behind = (|(fe_wt_waiting & fe_wt_core_same)) ||
      (tp_pk_valid && fe_wt_core_same[tp_pk_slot]);
  assign fe_wt_next_behind = (|(fe_wt_waiting & fe_wt_next_same)) ||
      (tp_pk_valid && fe_wt_next_same[tp_pk_slot]);
  assign fe_wt_stash_behind = (|(fe_wt_waiting & fe_wt_stash_same)) ||
      (tp_pk_valid && fe_wt_stash_same[tp_pk_slot]);
  assign fe_wt_pf_behind = (|(fe_wt_waiting & fe_wt_pf_same)) ||
      (tp_pk_valid && fe_wt_pf_same[tp_pk_slot]);

  // Pick the oldest eligible slot once per case of the op issued now
  // An op issued now holds its data bank in the cycle of the offer, so each bank gets a pick
  // that leaves that bank out. A replay taken now is that op, and its pick also leaves out
  // the taken slot. The issued op arrives late and only steers the last multiplexer.
  genvar b;
  generate
    for (b = 0; b < PICKS; b = b + 1) begin : g_pick
      for (i = 0; i < P_WAITS; i = i + 1) begin : g_cand
        if (b == 0) begin : g_any
          assign fe_wt_cand[b][i] = fe_wt_elig[i];
        end else if (b == PICK_REST) begin : g_rest
          assign fe_wt_cand[b][i] = fe_wt_elig[i] && !fe_wt_rp_hot[i] &&
              (fe_wt_addr[i][BANK_W-1:0] != fe_wt_rp_addr[BANK_W-1:0]);
        end else begin : g_bank
          assign fe_wt_cand[b][i] = fe_wt_elig[i] && !fe_wt_bank_hot[i][b-1];
        end
        assign fe_wt_win[b][i] = fe_wt_cand[b][i] && !(|(fe_wt_older[i] & fe_wt_cand[b]));
      end

      always @* begin
        fe_wt_pick[b] = {PICK_W{1'b0}};
        for (j = 0; j < P_WAITS; j = j + 1) begin
          if (fe_wt_win[b][j]) fe_wt_pick[b] = fe_wt_pick[b] | fe_wt_fields[j];
        end
      end
    end
  endgenerate

  // Register every pick with the case of the op issued now
  // The case arrives late from the arbiter, so it is registered as a one-hot select and the
  // multiplexer runs in the cycle of the offer. The offer is the same as a pick selected
  // before the register.
  assign fe_wt_case_next[0] = !fe_wt_rp_take && !fe_wt_issue;
  assign fe_wt_case_next[1] = !fe_wt_rp_take && fe_wt_issue && (fe_wt_issue_bank == 2'd0);
  assign fe_wt_case_next[2] = !fe_wt_rp_take && fe_wt_issue && (fe_wt_issue_bank == 2'd1);
  assign fe_wt_case_next[3] = !fe_wt_rp_take && fe_wt_issue && (fe_wt_issue_bank == 2'd2);
  assign fe_wt_case_next[4] = !fe_wt_rp_take && fe_wt_issue && (fe_wt_issue_bank == 2'd3);
  assign fe_wt_case_next[PICK_REST] = fe_wt_rp_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_wt_case_q <= {PICKS{1'b0}};
    end else begin
      fe_wt_case_q <= fe_wt_case_next;
    end
  end

  generate
    for (b = 0; b < PICKS; b = b + 1) begin : g_pick_q
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_wt_any_q[b]  <= 1'b0;
          fe_wt_win_q[b]  <= {P_WAITS{1'b0}};
          fe_wt_pick_q[b] <= {PICK_W{1'b0}};
        end else begin
          fe_wt_any_q[b]  <= |fe_wt_cand[b];
          fe_wt_win_q[b]  <= fe_wt_win[b];
          fe_wt_pick_q[b] <= fe_wt_pick[b];
        end
      end
    end
  endgenerate

  // Select the offered replay
  always @* begin
    fe_wt_rp_hot = {P_WAITS{1'b0}};
    fe_wt_offer  = {PICK_W{1'b0}};
    for (k = 0; k < PICKS; k = k + 1) begin
      if (fe_wt_case_q[k]) begin
        fe_wt_rp_hot = fe_wt_rp_hot | fe_wt_win_q[k];
        fe_wt_offer  = fe_wt_offer | fe_wt_pick_q[k];
      end
    end
    {fe_wt_rp_slot, fe_wt_rp_stash, fe_wt_rp_addr, fe_wt_rp_core, fe_wt_rp_req, fe_wt_rp_beat,
     fe_wt_rp_txid, fe_wt_rp_part, fe_wt_rp_pin, fe_wt_rp_stag} = fe_wt_offer;
  end

  assign fe_wt_rp_pick = |(fe_wt_case_q & fe_wt_any_q);

  // Check the offered slot against the op issued last cycle
  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_rp_chk (
      .chk_set       (fe_wt_rp_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_wt_rp_block)
  );

  assign fe_wt_rp_valid = fe_wt_rp_pick && !fe_wt_rp_block && (fe_wt_rp_stash || fe_room_ok);

  // Store stash data by slot
  // Only the stash payload lives in the RAM. The offered stash slot is read
  // from its registered index whether or not it wins, so the payload reaches
  // the tag pipeline with the op in P1.
  isl_ram_2p #(
      .DEPTH(P_WAITS),
      .WIDTH(SAVE_W)
  ) u_stash_ram (
      .clk    (clk),
      .wr_en  (fe_wt_alloc && fe_wt_alloc_stash),
      .wr_addr(fe_wt_free_slot),
      .wr_data({fe_wt_alloc_mask, fe_wt_alloc_data}),
      .rd_en  (fe_wt_rp_pick && fe_wt_rp_stash),
      .rd_addr(fe_wt_rp_slot),
      .rd_data({fe_wt_rd_mask, fe_wt_rd_data})
  );

endmodule
