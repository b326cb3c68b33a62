// Front-end queue reset equivalence

module isl_fe_queue_equiv (
    clk,
    rst_n,
    rq_q_in_valid,
    rq_q_in_data,
    rq_q_pop,
    rq_q_take_next,
    mt_q_in_valid,
    mt_q_in_data,
    mt_q_pop,
    mt_q_take_next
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

  // Queues of the front end with a reset head, at their sizes there
  localparam RQ_DEPTH = 4;
  localparam MT_DEPTH = 2;
  localparam RQ_W = CORE_W + REQ_OP_W + LINE_W + 1 + TXID_W + PART_W;
  localparam MT_W = MNT_OP_W + SET_W + WAY_W + 1 + 2 * PAGE_W;

  input wire clk;
  input wire rst_n;
  input wire rq_q_in_valid;
  input wire [RQ_W-1:0] rq_q_in_data;
  input wire rq_q_pop;
  input wire rq_q_take_next;
  input wire mt_q_in_valid;
  input wire [MT_W-1:0] mt_q_in_data;
  input wire mt_q_pop;
  input wire mt_q_take_next;

  // Collect the outputs of each copy of the request queue
  wire original_rq_q_in_ready;
  wire original_rq_q_head_valid;
  wire [RQ_W-1:0] original_rq_q_head;
  wire [RQ_W-1:0] original_rq_q_next;
  wire original_rq_q_next_valid;
  wire original_rq_q_full;
  wire original_rq_q_fifo_empty;
  wire original_rq_q_bypass;

  wire mutant_rq_q_in_ready;
  wire mutant_rq_q_head_valid;
  wire [RQ_W-1:0] mutant_rq_q_head;
  wire [RQ_W-1:0] mutant_rq_q_next;
  wire mutant_rq_q_next_valid;
  wire mutant_rq_q_full;
  wire mutant_rq_q_fifo_empty;
  wire mutant_rq_q_bypass;

  isl_fe_queue #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_original_rq (
      .clk(clk),
      .rst_n(rst_n),
      .q_in_valid(rq_q_in_valid),
      .q_in_data(rq_q_in_data),
      .q_pop(rq_q_pop),
      .q_take_next(rq_q_take_next),
      .q_in_ready(original_rq_q_in_ready),
      .q_head_valid(original_rq_q_head_valid),
      .q_head(original_rq_q_head),
      .q_next(original_rq_q_next),
      .q_next_valid(original_rq_q_next_valid),
      .q_full(original_rq_q_full),
      .q_fifo_empty(original_rq_q_fifo_empty),
      .q_bypass(original_rq_q_bypass)
  );

  isl_fe_queue_mutant #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_mutant_rq (
      .clk(clk),
      .rst_n(rst_n),
      .q_in_valid(rq_q_in_valid),
      .q_in_data(rq_q_in_data),
      .q_pop(rq_q_pop),
      .q_take_next(rq_q_take_next),
      .q_in_ready(mutant_rq_q_in_ready),
      .q_head_valid(mutant_rq_q_head_valid),
      .q_head(mutant_rq_q_head),
      .q_next(mutant_rq_q_next),
      .q_next_valid(mutant_rq_q_next_valid),
      .q_full(mutant_rq_q_full),
      .q_fifo_empty(mutant_rq_q_fifo_empty),
      .q_bypass(mutant_rq_q_bypass)
  );

  // Collect the outputs of each copy of the maintenance queue
  wire original_mt_q_in_ready;
  wire original_mt_q_head_valid;
  wire [MT_W-1:0] original_mt_q_head;
  wire [MT_W-1:0] original_mt_q_next;
  wire original_mt_q_next_valid;
  wire original_mt_q_full;
  wire original_mt_q_fifo_empty;
  wire original_mt_q_bypass;

  wire mutant_mt_q_in_ready;
  wire mutant_mt_q_head_valid;
  wire [MT_W-1:0] mutant_mt_q_head;
  wire [MT_W-1:0] mutant_mt_q_next;
  wire mutant_mt_q_next_valid;
  wire mutant_mt_q_full;
  wire mutant_mt_q_fifo_empty;
  wire mutant_mt_q_bypass;

  isl_fe_queue #(
      .WIDTH(MT_W),
      .DEPTH(MT_DEPTH)
  ) u_original_mt (
      .clk(clk),
      .rst_n(rst_n),
      .q_in_valid(mt_q_in_valid),
      .q_in_data(mt_q_in_data),
      .q_pop(mt_q_pop),
      .q_take_next(mt_q_take_next),
      .q_in_ready(original_mt_q_in_ready),
      .q_head_valid(original_mt_q_head_valid),
      .q_head(original_mt_q_head),
      .q_next(original_mt_q_next),
      .q_next_valid(original_mt_q_next_valid),
      .q_full(original_mt_q_full),
      .q_fifo_empty(original_mt_q_fifo_empty),
      .q_bypass(original_mt_q_bypass)
  );

  isl_fe_queue_mutant #(
      .WIDTH(MT_W),
      .DEPTH(MT_DEPTH)
  ) u_mutant_mt (
      .clk(clk),
      .rst_n(rst_n),
      .q_in_valid(mt_q_in_valid),
      .q_in_data(mt_q_in_data),
      .q_pop(mt_q_pop),
      .q_take_next(mt_q_take_next),
      .q_in_ready(mutant_mt_q_in_ready),
      .q_head_valid(mutant_mt_q_head_valid),
      .q_head(mutant_mt_q_head),
      .q_next(mutant_mt_q_next),
      .q_next_valid(mutant_mt_q_next_valid),
      .q_full(mutant_mt_q_full),
      .q_fifo_empty(mutant_mt_q_fifo_empty),
      .q_bypass(mutant_mt_q_bypass)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // The head is read only with its valid.
  always @* begin
    assert (original_rq_q_in_ready == mutant_rq_q_in_ready);
    assert (original_rq_q_head_valid == mutant_rq_q_head_valid);
    if (original_rq_q_head_valid) assert (original_rq_q_head == mutant_rq_q_head);
    assert (original_rq_q_next == mutant_rq_q_next);
    assert (original_rq_q_next_valid == mutant_rq_q_next_valid);
    assert (original_rq_q_full == mutant_rq_q_full);
    assert (original_rq_q_fifo_empty == mutant_rq_q_fifo_empty);
    assert (original_rq_q_bypass == mutant_rq_q_bypass);
    assert (original_mt_q_in_ready == mutant_mt_q_in_ready);
    assert (original_mt_q_head_valid == mutant_mt_q_head_valid);
    if (original_mt_q_head_valid) assert (original_mt_q_head == mutant_mt_q_head);
    assert (original_mt_q_next == mutant_mt_q_next);
    assert (original_mt_q_next_valid == mutant_mt_q_next_valid);
    assert (original_mt_q_full == mutant_mt_q_full);
    assert (original_mt_q_fifo_empty == mutant_mt_q_fifo_empty);
    assert (original_mt_q_bypass == mutant_mt_q_bypass);
  end

endmodule
