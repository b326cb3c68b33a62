// Stash transaction table

module isl_stash_txn (
    clk,
    rst_n,
    tx_alloc,
    tx_alloc_id,
    tx_free_any,
    tx_free_idx,
    tx_inc,
    tx_inc_idx,
    tx_last,
    tx_last_idx,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp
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

  localparam TXNS = STASH_OUTSTANDING;
  localparam TXN_W = $clog2(STASH_OUTSTANDING);
  localparam IDS = 1 << STASH_ID_W;
  localparam CNT_W = 9;
  localparam ACK_W = $clog2(P_SLICES + 1);
  localparam [CNT_W-1:0] CNT_ONE = 1;

  input clk;
  input rst_n;
  input tx_alloc;
  input [STASH_ID_W-1:0] tx_alloc_id;
  output tx_free_any;
  output [TXN_W-1:0] tx_free_idx;
  input tx_inc;
  input [TXN_W-1:0] tx_inc_idx;
  input tx_last;
  input [TXN_W-1:0] tx_last_idx;
  input [P_SLICES-1:0] tp_sa_valid;
  // Acknowledgments match on the transaction bits, and the hint bits above them are the slice's.
  /* verilator lint_off UNUSEDSIGNAL */
  input [P_SLICES*STASH_TAG_W-1:0] tp_sa_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [P_SLICES-1:0] tp_sa_err;
  output reg s_bvalid;
  input s_bready;
  output reg [STASH_ID_W-1:0] s_bid;
  output reg [1:0] s_bresp;

  // Hold entry state
  reg [TXNS-1:0] tx_live;
  reg [TXNS-1:0] tx_blocked;
  reg [TXNS-1:0] tx_has_next;
  reg [TXNS-1:0] tx_issued;
  reg [TXNS-1:0] tx_err;
  reg [STASH_ID_W-1:0] tx_id[0:TXNS-1];
  reg [TXN_W-1:0] tx_next[0:TXNS-1];
  reg [CNT_W-1:0] tx_count[0:TXNS-1];

  // Point at the youngest live transaction per ID
  reg [IDS-1:0] tx_tail_valid;
  reg [TXN_W-1:0] tx_tail_idx[0:IDS-1];

  // Acknowledgments per entry, counted at the port and registered
  reg [ACK_W-1:0] tx_ack_hits_in[0:TXNS-1];
  reg [TXNS-1:0] tx_ack_err_in;
  reg [ACK_W-1:0] tx_ack_hits[0:TXNS-1];
  reg [TXNS-1:0] tx_ack_err_hit;
  wire [TXNS-1:0] tx_ready;
  wire [TXNS-1:0] tx_pick;
  reg [TXN_W-1:0] tx_pick_idx;
  reg [STASH_ID_W-1:0] tx_pick_id;
  reg tx_pick_err;
  wire tx_retire;
  wire [TXN_W-1:0] tx_tail_of_alloc;
  wire tx_chain;
  wire [STASH_ID_W-1:0] tx_retire_id;

  integer e;
  integer s;

  // Count acknowledgments per entry
  always @* begin
    for (e = 0; e < TXNS; e = e + 1) begin
      tx_ack_hits_in[e] = {ACK_W{1'b0}};
      tx_ack_err_in[e]  = 1'b0;
      for (s = 0; s < P_SLICES; s = s + 1) begin
        if (tp_sa_valid[s] &&
            (tp_sa_tag[s*STASH_TAG_W+STAG_TXN_LSB+:STASH_TXN_W] == e[TXN_W-1:0])) begin
          tx_ack_hits_in[e] = tx_ack_hits_in[e] + {{(ACK_W - 1) {1'b0}}, 1'b1};
          tx_ack_err_in[e]  = tx_ack_err_in[e] | tp_sa_err[s];
        end
      end
    end
  end

  // Register the counts at the port
  // The entry compares its line count with these counts, so a transaction whose last line is
  // acknowledged retires in the cycle after the acknowledgment, without waiting for the count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ack_err_hit <= {TXNS{1'b0}};
      for (e = 0; e < TXNS; e = e + 1) tx_ack_hits[e] <= {ACK_W{1'b0}};
    end else begin
      tx_ack_err_hit <= tx_ack_err_in;
      for (e = 0; e < TXNS; e = e + 1) tx_ack_hits[e] <= tx_ack_hits_in[e];
    end
  end

  // Pick the next B among finished heads of their ID
  genvar g;
  generate
    for (g = 0; g < TXNS; g = g + 1) begin : g_ready
      assign tx_ready[g] = tx_live[g] && tx_issued[g] && !tx_blocked[g] && (tx_count[g] == {{(CNT_W - ACK_W) {1'b0}}, tx_ack_hits[g]});
    end
  endgenerate

  assign tx_retire = (|tx_ready) && (!s_bvalid || s_bready);

  isl_rr_arb #(
      .N(TXNS)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (tx_ready),
      .arb_gnt    (tx_pick),
      .arb_advance(tx_retire)
  );

  always @* begin
    tx_pick_idx = {TXN_W{1'b0}};
    tx_pick_id  = {STASH_ID_W{1'b0}};
    tx_pick_err = 1'b0;
    for (e = 0; e < TXNS; e = e + 1) begin
      if (tx_pick[e]) begin
        tx_pick_idx = tx_pick_idx | e[TXN_W-1:0];
        tx_pick_id  = tx_pick_id | tx_id[e];
        tx_pick_err = tx_pick_err | tx_err[e] | tx_ack_err_hit[e];
      end
    end
  end

  assign tx_retire_id = tx_pick_id;

  // Find a free entry
  /* verilator lint_off PINCONNECTEMPTY */
  // Only the index of the free entry is used.
  isl_prio_enc #(
      .N(TXNS)
  ) u_free (
      .pe_vec   (~tx_live),
      .pe_any   (tx_free_any),
      .pe_idx   (tx_free_idx),
      .pe_onehot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A new transaction waits behind the youngest one of its ID, unless that one retires now.
  assign tx_tail_of_alloc = tx_tail_idx[tx_alloc_id];
  assign tx_chain = tx_alloc && tx_tail_valid[tx_alloc_id] &&
      !(tx_retire && (tx_pick_idx == tx_tail_of_alloc));

  // Drive B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_bvalid <= 1'b0;
      s_bid <= {STASH_ID_W{1'b0}};
      s_bresp <= AXI_RESP_OKAY;
    end else if (tx_retire) begin
      s_bvalid <= 1'b1;
      s_bid <= tx_pick_id;
      s_bresp <= tx_pick_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_bready) begin
      s_bvalid <= 1'b0;
    end
  end

  // Update entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_live <= {TXNS{1'b0}};
      tx_blocked <= {TXNS{1'b0}};
      tx_has_next <= {TXNS{1'b0}};
      tx_issued <= {TXNS{1'b0}};
      tx_err <= {TXNS{1'b0}};
      for (e = 0; e < TXNS; e = e + 1) begin
        tx_id[e] <= {STASH_ID_W{1'b0}};
        tx_next[e] <= {TXN_W{1'b0}};
        tx_count[e] <= {CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < TXNS; e = e + 1) begin
        tx_count[e] <= tx_count[e] + ((tx_inc && tx_inc_idx == e[TXN_W-1:0]) ? CNT_ONE : {CNT_W{1'b0}})
            - {{(CNT_W - ACK_W) {1'b0}}, tx_ack_hits[e]};
        if (tx_ack_err_hit[e]) tx_err[e] <= 1'b1;
        if (tx_last && tx_last_idx == e[TXN_W-1:0]) tx_issued[e] <= 1'b1;
      end

      // Retire the picked entry and release its successor
      if (tx_retire) begin
        tx_live[tx_pick_idx] <= 1'b0;
        tx_has_next[tx_pick_idx] <= 1'b0;
        if (tx_has_next[tx_pick_idx]) tx_blocked[tx_next[tx_pick_idx]] <= 1'b0;
      end

      // Link a new entry behind its ID
      if (tx_alloc) begin
        tx_live[tx_free_idx] <= 1'b1;
        tx_blocked[tx_free_idx] <= tx_chain;
        tx_has_next[tx_free_idx] <= 1'b0;
        tx_issued[tx_free_idx] <= 1'b0;
        tx_err[tx_free_idx] <= 1'b0;
        tx_id[tx_free_idx] <= tx_alloc_id;
        tx_count[tx_free_idx] <= {CNT_W{1'b0}};
        if (tx_chain) begin
          tx_has_next[tx_tail_of_alloc] <= 1'b1;
          tx_next[tx_tail_of_alloc] <= tx_free_idx;
        end
      end
    end
  end

  // Track the youngest entry per ID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tail_valid <= {IDS{1'b0}};
      for (e = 0; e < IDS; e = e + 1) tx_tail_idx[e] <= {TXN_W{1'b0}};
    end else begin
      if (tx_retire && tx_tail_valid[tx_retire_id] && (tx_tail_idx[tx_retire_id] == tx_pick_idx)) begin
        tx_tail_valid[tx_retire_id] <= 1'b0;
      end
      if (tx_alloc) begin
        tx_tail_valid[tx_alloc_id] <= 1'b1;
        tx_tail_idx[tx_alloc_id]   <= tx_free_idx;
      end
    end
  end

endmodule
