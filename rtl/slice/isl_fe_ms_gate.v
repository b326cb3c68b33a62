// Front-end MSHR gate

module isl_fe_ms_gate (
    clk,
    rst_n,
    ms_free,
    fe_claim_hist,
    fe_claim_p1,
    fe_claim_wait,
    fe_ms_wake_due,
    fe_ms_open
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

  // Age at which an entry is expected to free within five cycles
  // An entry allocated at P5 in cycle 0 shows free in cycle 63 with the 60-cycle memory of the
  // requirements. It is due from cycle 58 on, so a read let in at P0 in cycle 59 reaches P4 as
  // it frees. A slower memory only makes a read park for an MSHR as it would without the gate.
  parameter DUE_AGE = 57;

  // Longest hold of a read at P0
  // The gate cannot tell a hit from a miss, so a held read issues anyway after this many
  // cycles and parks for an MSHR if it misses. Eight keeps a hit within its latency target.
  parameter HOLD_MAX = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam AGE_W = 6;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_DUE = DUE_AGE;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] AGE_WAKE = DUE_AGE - 1;
  localparam HOLD_W = 4;
  localparam [HOLD_W-1:0] HOLD_LAST = HOLD_MAX;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam COUNT_W = MSHR_W + 2;
  localparam STAGES = 5;

  input wire clk;
  input wire rst_n;
  input wire [P_MSHRS-1:0] ms_free;

  // Ops in P1 to P5 that may take an MSHR
  input wire [STAGES-1:0] fe_claim_hist;
  input wire fe_claim_p1;

  // A read waits at P0
  input wire fe_claim_wait;

  output wire [P_MSHRS-1:0] fe_ms_wake_due;
  output wire fe_ms_open;

  reg [AGE_W-1:0] fe_ms_age[0:P_MSHRS-1];
  wire [P_MSHRS-1:0] fe_ms_due;
  reg [COUNT_W-1:0] fe_ms_count;
  reg [COUNT_W-1:0] fe_claim_count;
  reg fe_ms_one_q;
  reg fe_ms_two_q;
  reg [HOLD_W-1:0] fe_ms_hold;
  wire fe_ms_room;
  integer entry;
  integer stage;
  genvar gi;

  // Age every entry in use
  generate
    for (gi = 0; gi < P_MSHRS; gi = gi + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_ms_age[gi] <= {AGE_W{1'b0}};
        end else if (ms_free[gi]) begin
          fe_ms_age[gi] <= {AGE_W{1'b0}};
        end else if (fe_ms_age[gi] != AGE_MAX) begin
          fe_ms_age[gi] <= fe_ms_age[gi] + AGE_ONE;
        end
      end

      assign fe_ms_due[gi] = !ms_free[gi] && (fe_ms_age[gi] >= AGE_DUE);

      // Wake parked reads a cycle before the gate counts the entry, because a replay leaves
      // the wait buffer a cycle later than a queued read
      assign fe_ms_wake_due[gi] = !ms_free[gi] && (fe_ms_age[gi] >= AGE_WAKE);
    end
  endgenerate

  // Count entries free or due against the ops that may still take one
  // An op in P5 allocates at the end of the cycle, so the free vector does not show it yet.
  always @* begin
    fe_ms_count = {COUNT_W{1'b0}};
    for (entry = 0; entry < P_MSHRS; entry = entry + 1) begin
      fe_ms_count = fe_ms_count + {{(COUNT_W - 1) {1'b0}}, ms_free[entry] || fe_ms_due[entry]};
    end
    fe_claim_count = {COUNT_W{1'b0}};
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      fe_claim_count = fe_claim_count + {{(COUNT_W - 1) {1'b0}}, fe_claim_hist[stage]};
    end
  end

  // Register the margin, then allow for the op issued in the last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ms_one_q <= 1'b0;
      fe_ms_two_q <= 1'b0;
    end else begin
      fe_ms_one_q <= (fe_ms_count > fe_claim_count);
      fe_ms_two_q <= (fe_ms_count > fe_claim_count + {{(COUNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  assign fe_ms_room = fe_claim_p1 ? fe_ms_two_q : fe_ms_one_q;
  assign fe_ms_open = fe_ms_room || (fe_ms_hold == HOLD_LAST);

  // Count the cycles a read has been held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ms_hold <= {HOLD_W{1'b0}};
    end else if (fe_ms_open || !fe_claim_wait) begin
      fe_ms_hold <= {HOLD_W{1'b0}};
    end else begin
      fe_ms_hold <= fe_ms_hold + HOLD_ONE;
    end
  end

endmodule
