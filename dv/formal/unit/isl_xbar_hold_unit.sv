// Crossbar hold unit proof

module isl_xbar_hold_unit (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_credit,
    bw_hold,
    xb_rq_valid,
    xb_rq_ready,
    xb_rq_op,
    xb_rq_part,
    xb_head_valid,
    xb_head_req,
    xb_head_pop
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
  parameter REQ_W = 45;
  parameter OP_LSB = 42;
  parameter PART_LSB = 0;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam QUEUES = 2;
  localparam READS = 0;
  localparam CREDIT_W = $clog2(REQ_CREDITS + 1);

  input clk;
  input rst_n;
  input [P_CORES-1:0] req_valid;
  input [P_CORES*REQ_OP_W-1:0] req_op;
  input [P_CORES-1:0] req_credit;
  input [P_SLICES*PARTS-1:0] bw_hold;
  input [P_SLICES-1:0] xb_rq_valid;
  input [P_SLICES-1:0] xb_rq_ready;
  input [P_SLICES*REQ_OP_W-1:0] xb_rq_op;
  input [P_SLICES*PART_W-1:0] xb_rq_part;
  input [P_CORES*P_SLICES*QUEUES-1:0] xb_head_valid;
  input [P_CORES*P_SLICES*QUEUES*REQ_W-1:0] xb_head_req;
  input [P_CORES*P_SLICES*QUEUES-1:0] xb_head_pop;

  integer core;
  integer slice;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  function automatic is_read(input [REQ_OP_W-1:0] op);
    is_read = (op == REQ_READ_SHARED) || (op == REQ_READ_UNIQUE);
  endfunction

  // Count the REQ credits each L2 holds
  reg [P_CORES*CREDIT_W-1:0] l2_credits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_credits <= {P_CORES * CREDIT_W{1'b0}};
    end else begin
      for (core = 0; core < P_CORES; core = core + 1) begin
        l2_credits[core*CREDIT_W+:CREDIT_W] <= l2_credits[core*CREDIT_W+:CREDIT_W] +
            (req_credit[core] ? 1'b1 : 1'b0) - (req_valid[core] ? 1'b1 : 1'b0);
      end
    end
  end

  // Send only against a credit, and keep the last one for WriteBack and Evict
  always @* begin
    if (rst_n) begin
      for (core = 0; core < P_CORES; core = core + 1) begin
        if (req_valid[core]) begin
          assume (l2_credits[core*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}});
          if ((req_op[core*REQ_OP_W+:REQ_OP_W] != REQ_WRITE_BACK) &&
              (req_op[core*REQ_OP_W+:REQ_OP_W] != REQ_EVICT))
            assume (l2_credits[core*CREDIT_W+:CREDIT_W] > 1);
        end
      end
    end
  end

  // Remember whether each slice register could load, and the holds it saw
  reg [P_SLICES-1:0] free_q;
  reg [P_SLICES*PARTS-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {P_SLICES{1'b0}};
      hold_q <= {P_SLICES * PARTS{1'b0}};
    end else begin
      free_q <= ~xb_rq_valid | xb_rq_ready;
      hold_q <= bw_hold;
    end
  end

  // A read offered anew to a slice was of a partition the slice did not hold when it was taken
  always @* begin
    if (rst_n) begin
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        if (free_q[slice] && xb_rq_valid[slice] && is_read(xb_rq_op[slice*REQ_OP_W+:REQ_OP_W]))
          assert (!hold_q[slice*PARTS+xb_rq_part[slice*PART_W+:PART_W]]);
      end
    end
  end

  // Cover a held read passed by a request of its own core, and a held read taken once released
  wire [REQ_W-1:0] read_head = xb_head_req[0+:REQ_W];
  wire read_held = xb_head_valid[READS] && is_read(read_head[OP_LSB+:REQ_OP_W]) &&
      bw_hold[read_head[PART_LSB+:PART_W]];
  reg read_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_held_q <= 1'b0;
    else read_held_q <= read_held;
  end

  always @* begin
    if (rst_n) begin
      cover (read_held && xb_head_pop[1-READS]);
      cover (read_held_q && xb_head_pop[READS]);
    end
  end

endmodule

bind isl_xbar_req isl_xbar_hold_unit #(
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
    .P_PA    (P_PA),
    .REQ_W   (REQ_W),
    .OP_LSB  (OP_LSB),
    .PART_LSB(PART_LSB)
) u_hold_unit (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_op       (req_op),
    .req_credit   (req_credit),
    .bw_hold      (bw_hold),
    .xb_rq_valid  (xb_rq_valid),
    .xb_rq_ready  (xb_rq_ready),
    .xb_rq_op     (xb_rq_op),
    .xb_rq_part   (xb_rq_part),
    .xb_head_valid(xb_head_valid),
    .xb_head_req  (xb_head_req),
    .xb_head_pop  (xb_head_pop)
);
