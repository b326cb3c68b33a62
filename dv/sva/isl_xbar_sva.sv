// Crossbar checkers

module isl_xbar_req_sva #(
    parameter P_CORES  = 8,
    parameter P_SLICES = 4,
    parameter CORE_W   = 3,
    parameter REQ_W    = 45,
    parameter CREDIT_W = 5,
    parameter CREDITS  = 16,
    parameter OP_W     = 3,
    parameter LINE_W   = 34,
    parameter PART_W   = 3,
    parameter OP_LSB   = 42,
    parameter ADDR_LSB = 8,
    parameter PART_LSB = 0
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [         P_CORES-1:0] req_valid,
    input wire [         P_CORES-1:0] req_credit,
    input wire [        P_SLICES-1:0] xb_rq_valid,
    input wire [        P_SLICES-1:0] xb_rq_ready,
    input wire [ P_SLICES*CORE_W-1:0] xb_rq_core,
    input wire [  P_SLICES*REQ_W-1:0] xb_rq_req,
    input wire [P_CORES*CREDIT_W-1:0] xb_credit_owed,
    input wire [         P_CORES-1:0] xb_slot_lost,
    input wire [         P_CORES-1:0] xq_bad,
    input wire [    P_CORES*OP_W-1:0] req_op,
    input wire [  P_CORES*LINE_W-1:0] req_addr,
    input wire [  P_CORES*PART_W-1:0] req_part,
    input wire [         P_CORES-1:0] xb_in_valid,
    input wire [   P_CORES*REQ_W-1:0] xb_in_req,
    input wire [         P_CORES-1:0] xb_tr_valid,
    input wire [    P_CORES*OP_W-1:0] xb_tr_op,
    input wire [  P_CORES*LINE_W-1:0] xb_tr_addr,
    input wire [  P_CORES*PART_W-1:0] xb_tr_part
);

  genvar core;
  genvar slice;

  // Check slice handshakes
  for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
    a_rq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_rq_valid[slice] && !xb_rq_ready[slice] |=> xb_rq_valid[slice] &&
        $stable(
        xb_rq_req[slice*REQ_W+:REQ_W]
    ) && $stable(
        xb_rq_core[slice*CORE_W+:CORE_W]
    ))
    else $error("isl_xbar_req: slice %0d request changed before it was taken", slice);

    a_rq_core :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_rq_valid[slice] |-> xb_rq_core[slice*CORE_W+:CORE_W] < P_CORES)
    else $error("isl_xbar_req: slice %0d request names core out of range", slice);
  end

  // Check credits per core
  for (core = 0; core < P_CORES; core = core + 1) begin : g_core
    integer l2_credits;

    // A request sent with no credit is dropped and spends nothing
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) l2_credits <= 0;
      else l2_credits <= l2_credits + req_credit[core] - (req_valid[core] && (l2_credits > 0));
    end

    // Keep last cycle's request without a credit
    // The copy stands in for $past and for |=>, which Verilator mixes up between the copies of
    // a generate loop when the expression reads a variable declared inside the loop.
    logic no_credit_q;

    always @(posedge clk) no_credit_q <= req_valid[core] && (l2_credits == 0);

    a_no_credit_logged :
    assert property (@(posedge clk) disable iff (!rst_n) no_credit_q |-> xq_bad[core])
    else $error("isl_xbar_req: core %0d request without a credit not reported", core);

    a_bad_only_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n) xq_bad[core] |-> no_credit_q)
    else $error("isl_xbar_req: core %0d request reported without credit while it had one", core);

    a_owed_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_credit_owed[core*CREDIT_W+:CREDIT_W] <= CREDITS)
    else $error("isl_xbar_req: core %0d owed credits above maximum", core);

    a_l2_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (l2_credits >= 0) && (l2_credits <= CREDITS))
    else $error("isl_xbar_req: core %0d holds %0d REQ credits", core, l2_credits);

    a_slot_lost :
    assert property (@(posedge clk) disable iff (!rst_n) !xb_slot_lost[core])
    else $error("isl_xbar_req: core %0d request found no free slot", core);

    // Keep last cycle's credited request as the port saw it
    logic sent_q;
    logic [OP_W-1:0] sent_op_q;
    logic [LINE_W-1:0] sent_addr_q;
    logic [PART_W-1:0] sent_part_q;

    always @(posedge clk) begin
      sent_q <= req_valid[core] && (l2_credits > 0);
      sent_op_q <= req_op[core*OP_W+:OP_W];
      sent_addr_q <= req_addr[core*LINE_W+:LINE_W];
      sent_part_q <= req_part[core*PART_W+:PART_W];
    end

    // Check the training tap against the port and its register
    a_tr_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_tr_valid[core] == (sent_q && !xq_bad[core]))
    else $error("isl_xbar_req: core %0d training valid differs from the credited request", core);

    a_tr_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_tr_valid[core] |-> (xb_tr_op[core*OP_W+:OP_W] == sent_op_q) &&
        (xb_tr_addr[core*LINE_W+:LINE_W] == sent_addr_q) &&
        (xb_tr_part[core*PART_W+:PART_W] == sent_part_q))
    else $error("isl_xbar_req: core %0d training fields differ from the request sent", core);

    a_tr_register :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_tr_valid[core] |-> xb_in_valid[core] && !xq_bad[core] &&
        (xb_tr_op[core*OP_W+:OP_W] == xb_in_req[core*REQ_W+OP_LSB+:OP_W]) &&
        (xb_tr_addr[core*LINE_W+:LINE_W] == xb_in_req[core*REQ_W+ADDR_LSB+:LINE_W]) &&
        (xb_tr_part[core*PART_W+:PART_W] == xb_in_req[core*REQ_W+PART_LSB+:PART_W]))
    else $error("isl_xbar_req: core %0d training tap differs from the port register", core);
  end

  c_all_slices_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &(xb_rq_valid & xb_rq_ready));

endmodule

module isl_xbar_hold_sva (
    clk,
    rst_n,
    bw_hold,
    xb_rq_valid,
    xb_rq_ready,
    xb_in_valid,
    xb_in_slice,
    xb_in_req,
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
  localparam HEADS = P_CORES * QUEUES;
  localparam DEPTH = REQ_CREDITS;

  input logic clk;
  input logic rst_n;
  input logic [P_SLICES*PARTS-1:0] bw_hold;
  input logic [P_SLICES-1:0] xb_rq_valid;
  input logic [P_SLICES-1:0] xb_rq_ready;
  input logic [P_CORES-1:0] xb_in_valid;
  input logic [P_CORES*SLICE_W-1:0] xb_in_slice;
  input logic [P_CORES*REQ_W-1:0] xb_in_req;
  input logic [P_CORES*P_SLICES*QUEUES-1:0] xb_head_valid;
  input logic [P_CORES*P_SLICES*QUEUES*REQ_W-1:0] xb_head_req;
  input logic [P_CORES*P_SLICES*QUEUES-1:0] xb_head_pop;

  genvar core;
  genvar slice;
  genvar queue;

  for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
    wire [P_CORES*QUEUES-1:0] pops;
    wire [P_CORES*QUEUES-1:0] waits;

    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      wire [QUEUES-1:0] held;
      wire [QUEUES-1:0] left;

      for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
        localparam HEAD = (core * P_SLICES + slice) * QUEUES + queue;

        wire [REQ_W-1:0] head_req = xb_head_req[HEAD*REQ_W+:REQ_W];
        wire [REQ_W-1:0] in_req = xb_in_req[core*REQ_W+:REQ_W];
        wire [REQ_OP_W-1:0] head_op = head_req[OP_LSB+:REQ_OP_W];
        wire [REQ_OP_W-1:0] in_op = in_req[OP_LSB+:REQ_OP_W];
        wire head_read = (head_op == REQ_READ_SHARED) || (head_op == REQ_READ_UNIQUE);
        wire in_read = (in_op == REQ_READ_SHARED) || (in_op == REQ_READ_UNIQUE);
        wire head_held = head_read && bw_hold[slice*PARTS+head_req[PART_LSB+:PART_W]];
        wire leave = xb_head_pop[HEAD];
        wire waiting = xb_head_valid[HEAD] && !head_held;
        wire enter = xb_in_valid[core] && (xb_in_slice[core*SLICE_W+:SLICE_W] == slice) &&
            (in_read == (queue == READS));

        assign pops[core*QUEUES+queue] = leave;
        assign waits[core*QUEUES+queue] = waiting;
        assign held[queue] = xb_head_valid[HEAD] && head_held;
        assign left[queue] = leave;

        // Keep the requests of this queue in the order they reached the port register
        logic [REQ_W-1:0] order_req[DEPTH];
        integer order_rd;
        integer order_count;
        wire [REQ_W-1:0] order_front = (order_count != 0) ? order_req[order_rd] : in_req;
        wire order_any = (order_count != 0) || enter;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            order_rd <= 0;
            order_count <= 0;
          end else begin
            if (enter) order_req[(order_rd+order_count)%DEPTH] <= in_req;
            if (leave && order_any) order_rd <= (order_rd + 1) % DEPTH;
            order_count <= order_count + (enter ? 1 : 0) - ((leave && order_any) ? 1 : 0);
          end
        end

        a_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            leave |-> order_any && (head_req == order_front))
        else
          $error(
              "isl_xbar_req: core %0d slice %0d queue %0d request left out of order",
              core,
              slice,
              queue
          );

        a_depth :
        assert property (@(posedge clk) disable iff (!rst_n) order_count <= DEPTH)
        else
          $error(
              "isl_xbar_req: core %0d slice %0d queue %0d holds more than %0d requests",
              core,
              slice,
              queue,
              DEPTH
          );

        a_kind :
        assert property (@(posedge clk) disable iff (!rst_n)
            xb_head_valid[HEAD] |-> head_read == (queue == READS))
        else
          $error(
              "isl_xbar_req: core %0d slice %0d queue %0d holds the wrong kind of request",
              core,
              slice,
              queue
          );

        // A read of a held partition never leaves its queue
        a_held_stays :
        assert property (@(posedge clk) disable iff (!rst_n) leave |-> !head_held)
        else
          $error(
              "isl_xbar_req: core %0d read of held partition %0d taken for slice %0d",
              core,
              head_req[PART_LSB+:PART_W],
              slice
          );

        // Count the requests taken ahead of a waiting head that is not held
        integer passed_over;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) passed_over <= 0;
          else if (!waiting || leave) passed_over <= 0;
          else if (|pops) passed_over <= passed_over + 1;
        end

        a_not_starved :
        assert property (@(posedge clk) disable iff (!rst_n)
            waiting && (|pops) && !leave |-> passed_over < HEADS - 1)
        else
          $error(
              "isl_xbar_req: core %0d slice %0d queue %0d passed over %0d times",
              core,
              slice,
              queue,
              passed_over + 1
          );
      end

      // Cover a held read passed by its own core, and a held read taken once released
      logic read_held_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) read_held_q <= 1'b0;
        else read_held_q <= held[READS];
      end

      c_held_passed :
      cover property (@(posedge clk) disable iff (!rst_n) held[READS] && left[1-READS]);

      c_held_released :
      cover property (@(posedge clk) disable iff (!rst_n) read_held_q && left[READS]);
    end

    // Check one request per slice and cycle
    a_one_pop :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pops))
    else $error("isl_xbar_req: slice %0d took two requests in one cycle", slice);

    // A request that is not held, such as a WriteBack behind a held read, leaves whenever the
    // slice register is free
    a_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|waits) && (!xb_rq_valid[slice] || xb_rq_ready[slice]) |-> |pops)
    else $error("isl_xbar_req: slice %0d left a request waiting while free", slice);
  end

endmodule

module isl_xbar_snp_sva #(
    parameter P_CORES  = 8,
    parameter P_SLICES = 4,
    parameter CREDIT_W = 3,
    parameter CREDITS  = 4,
    parameter OP_W     = 3,
    parameter OP_MAX   = 4,
    parameter TXID_W   = 4
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [                P_CORES-1:0] snp_valid,
    input wire [           P_CORES*OP_W-1:0] snp_op,
    input wire [         P_CORES*TXID_W-1:0] srsp_txid,
    input wire [       P_SLICES*P_CORES-1:0] xb_sr_valid,
    input wire [P_SLICES*P_CORES*TXID_W-1:0] xb_sr_txid,
    input wire [                P_CORES-1:0] snp_credit,
    input wire [       P_SLICES*P_CORES-1:0] sn_snp_tgt,
    input wire [       P_SLICES*P_CORES-1:0] xb_snp_acc,
    input wire [          P_SLICES*OP_W-1:0] sn_snp_op,
    input wire [       P_CORES*CREDIT_W-1:0] xb_snp_credits
);

  genvar core;
  genvar slice;

  a_acc_in_tgt :
  assert property (@(posedge clk) disable iff (!rst_n) (xb_snp_acc & ~sn_snp_tgt) == 0)
  else $error("isl_xbar_snp: acceptance for a core that was not targeted");

  for (core = 0; core < P_CORES; core = core + 1) begin : g_core
    wire    [P_SLICES-1:0] acc;
    integer                llc_credits;
    reg                    taken_d1;

    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
      assign acc[slice] = xb_snp_acc[slice*P_CORES+core];
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        llc_credits <= 0;
        taken_d1 <= 1'b0;
      end else begin
        llc_credits <= llc_credits + snp_credit[core] - snp_valid[core];
        taken_d1 <= |acc;
      end
    end

    // Check the snoop opcode and the answer ID on every slice lane of the core
    a_snp_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_valid[core] |-> snp_op[core*OP_W+:OP_W] <= OP_MAX)
    else $error("isl_xbar_snp: core %0d snoop with an opcode that is never sent", core);

    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_lane
      a_sr_txid :
      assert property (@(posedge clk) disable iff (!rst_n)
          xb_sr_valid[slice*P_CORES+core] |-> xb_sr_txid[(slice*P_CORES+core)*TXID_W+:TXID_W] ==
          $past(
          srsp_txid[core*TXID_W+:TXID_W]
      ))
      else $error("isl_xbar_snp: core %0d answer ID changed on the lane of slice %0d", core, slice);
    end

    c_stash :
    cover property (@(posedge clk) disable iff (!rst_n)
        snp_valid[core] && snp_op[core*OP_W+:OP_W] == OP_MAX);

    // Check one snoop per core and cycle
    a_one_winner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acc))
    else $error("isl_xbar_snp: core %0d accepted from two slices", core);

    a_sent :
    assert property (@(posedge clk) disable iff (!rst_n) snp_valid[core] == taken_d1)
    else $error("isl_xbar_snp: core %0d snoop output does not follow acceptance", core);

    // Check credits
    a_held_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_snp_credits[core*CREDIT_W+:CREDIT_W] <= CREDITS)
    else $error("isl_xbar_snp: core %0d holds more SNP credits than exist", core);

    a_port_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (llc_credits >= 0) && (llc_credits <= CREDITS))
    else $error("isl_xbar_snp: core %0d snoop sent without a credit", core);

    // Check that the last credit is kept for line and range snoops
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_keep
      a_stash_two_credits :
      assert property (@(posedge clk) disable iff (!rst_n)
          xb_snp_acc[slice*P_CORES+core] && (sn_snp_op[slice*OP_W+:OP_W] == OP_MAX) |->
          xb_snp_credits[core*CREDIT_W+:CREDIT_W] >= 2)
      else $error("isl_xbar_snp: core %0d SnpStash taken below two credits", core);
    end

    a_stash_port_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_valid[core] && (snp_op[core*OP_W+:OP_W] == OP_MAX) |-> llc_credits >= 2)
    else $error("isl_xbar_snp: core %0d SnpStash sent with %0d credits", core, llc_credits);

    c_line_on_last_credit :
    cover property (@(posedge clk) disable iff (!rst_n)
        snp_valid[core] && (snp_op[core*OP_W+:OP_W] != OP_MAX) && (llc_credits == 1));
  end

endmodule

module isl_xbar_wdat_sva #(
    parameter P_CORES = 8,
    parameter COUNT_W = 6,
    parameter BEATS   = 40
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [P_CORES*COUNT_W-1:0] xb_wd_stored
);

  genvar core;

  // Check queue bounds
  for (core = 0; core < P_CORES; core = core + 1) begin : g_core
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        xb_wd_stored[core*COUNT_W+:COUNT_W] <= BEATS)
    else $error("isl_xbar_wdat: core %0d write data queue overflow", core);

    c_deep :
    cover property (@(posedge clk) disable iff (!rst_n) xb_wd_stored[core*COUNT_W+:COUNT_W] >= 4);
  end

endmodule

module isl_xbar_rdat_sva #(
    parameter P_CORES  = 8,
    parameter P_SLICES = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [         P_CORES-1:0] rdat_valid,
    input wire [P_SLICES*P_CORES-1:0] ms_rc_tgt,
    input wire [P_SLICES*P_CORES-1:0] xb_rc_acc,
    input wire [P_SLICES*P_CORES-1:0] ms_rf_tgt,
    input wire [P_SLICES*P_CORES-1:0] xb_rf_acc,
    input wire [P_SLICES*P_CORES-1:0] rs_ro_tgt,
    input wire [P_SLICES*P_CORES-1:0] xb_ro_acc
);

  genvar core;
  genvar slice;

  a_acc_in_tgt :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((xb_rc_acc & ~ms_rc_tgt) | (xb_rf_acc & ~ms_rf_tgt) | (xb_ro_acc & ~rs_ro_tgt)) == 0)
  else $error("isl_xbar_rdat: acceptance for a core that was not targeted");

  for (core = 0; core < P_CORES; core = core + 1) begin : g_core
    wire [P_SLICES-1:0] crit_req;
    wire [P_SLICES-1:0] fill_req;
    wire [P_SLICES-1:0] other_req;
    wire [P_SLICES-1:0] crit_acc;
    wire [P_SLICES-1:0] fill_acc;
    wire [P_SLICES-1:0] other_acc;
    reg                 taken_d1;

    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
      assign crit_req[slice]  = ms_rc_tgt[slice*P_CORES+core];
      assign fill_req[slice]  = ms_rf_tgt[slice*P_CORES+core];
      assign other_req[slice] = rs_ro_tgt[slice*P_CORES+core];
      assign crit_acc[slice]  = xb_rc_acc[slice*P_CORES+core];
      assign fill_acc[slice]  = xb_rf_acc[slice*P_CORES+core];
      assign other_acc[slice] = xb_ro_acc[slice*P_CORES+core];
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) taken_d1 <= 1'b0;
      else taken_d1 <= |{crit_acc, fill_acc, other_acc};
    end

    // Check one winner per core
    a_one_winner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0({crit_acc, fill_acc, other_acc}))
    else $error("isl_xbar_rdat: core %0d took two lanes in one cycle", core);

    // Check that an offer is never left while the port is free
    a_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n)
        |{crit_req, fill_req, other_req} |-> |{crit_acc, fill_acc, other_acc})
    else $error("isl_xbar_rdat: core %0d left an offer waiting", core);

    // Check class order
    a_crit_first :
    assert property (@(posedge clk) disable iff (!rst_n) |crit_req |-> |crit_acc)
    else $error("isl_xbar_rdat: core %0d critical beat passed over", core);

    a_fill_next :
    assert property (@(posedge clk) disable iff (!rst_n) !(|crit_req) && |fill_req |-> |fill_acc)
    else $error("isl_xbar_rdat: core %0d fill beat passed over", core);

    // Check that every taken message reaches the port
    a_delivered :
    assert property (@(posedge clk) disable iff (!rst_n) rdat_valid[core] == taken_d1)
    else $error("isl_xbar_rdat: core %0d message lost or invented", core);

    c_crit_collision :
    cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(crit_req));
  end

endmodule

bind isl_xbar_req isl_xbar_req_sva #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .CORE_W  (CORE_W),
    .REQ_W   (REQ_W),
    .CREDIT_W(CREDIT_W),
    .CREDITS (REQ_CREDITS),
    .OP_W    (REQ_OP_W),
    .LINE_W  (LINE_W),
    .PART_W  (PART_W),
    .OP_LSB  (OP_LSB),
    .ADDR_LSB(ADDR_LSB),
    .PART_LSB(PART_LSB)
) u_isl_xbar_req_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (req_valid),
    .req_credit    (req_credit),
    .xb_rq_valid   (xb_rq_valid),
    .xb_rq_ready   (xb_rq_ready),
    .xb_rq_core    (xb_rq_core),
    .xb_rq_req     (xb_rq_req),
    .xb_credit_owed(xb_credit_owed),
    .xb_slot_lost  (xb_slot_lost),
    .xq_bad        (xq_bad),
    .req_op        (req_op),
    .req_addr      (req_addr),
    .req_part      (req_part),
    .xb_in_valid   (xb_in_valid),
    .xb_in_req     (xb_in_req),
    .xb_tr_valid   (xb_tr_valid),
    .xb_tr_op      (xb_tr_op),
    .xb_tr_addr    (xb_tr_addr),
    .xb_tr_part    (xb_tr_part)
);

bind isl_xbar_req isl_xbar_hold_sva #(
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
) u_isl_xbar_hold_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .bw_hold      (bw_hold),
    .xb_rq_valid  (xb_rq_valid),
    .xb_rq_ready  (xb_rq_ready),
    .xb_in_valid  (xb_in_valid),
    .xb_in_slice  (xb_in_slice),
    .xb_in_req    (xb_in_req),
    .xb_head_valid(xb_head_valid),
    .xb_head_req  (xb_head_req),
    .xb_head_pop  (xb_head_pop)
);

bind isl_xbar_snp isl_xbar_snp_sva #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .CREDIT_W(CREDIT_W),
    .CREDITS (SNP_CREDITS),
    .OP_W    (SNP_OP_W),
    .OP_MAX  (SNP_STASH),
    .TXID_W  (TXID_W)
) u_isl_xbar_snp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .snp_valid     (snp_valid),
    .snp_op        (snp_op),
    .srsp_txid     (srsp_txid),
    .xb_sr_valid   (xb_sr_valid),
    .xb_sr_txid    (xb_sr_txid),
    .snp_credit    (snp_credit),
    .sn_snp_tgt    (sn_snp_tgt),
    .xb_snp_acc    (xb_snp_acc),
    .sn_snp_op     (sn_snp_op),
    .xb_snp_credits(xb_snp_credits)
);

bind isl_xbar_wdat isl_xbar_wdat_sva #(
    .P_CORES(P_CORES),
    .COUNT_W(COUNT_W),
    .BEATS  (BEATS)
) u_isl_xbar_wdat_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .xb_wd_stored(xb_wd_stored)
);

bind isl_xbar_rdat isl_xbar_rdat_sva #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES)
) u_isl_xbar_rdat_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rdat_valid(rdat_valid),
    .ms_rc_tgt (ms_rc_tgt),
    .xb_rc_acc (xb_rc_acc),
    .ms_rf_tgt (ms_rf_tgt),
    .xb_rf_acc (xb_rf_acc),
    .rs_ro_tgt (rs_ro_tgt),
    .xb_ro_acc (xb_ro_acc)
);
