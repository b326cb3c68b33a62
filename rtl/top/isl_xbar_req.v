// Crossbar request path

module isl_xbar_req (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_beat,
    req_txid,
    req_part,
    req_credit,
    bw_hold,
    xb_rq_valid,
    xb_rq_ready,
    xb_rq_core,
    xb_rq_op,
    xb_rq_addr,
    xb_rq_beat,
    xb_rq_txid,
    xb_rq_part,
    xq_bad,
    xq_bad_op,
    xq_bad_txid,
    xq_bad_slice,
    xb_tr_valid,
    xb_tr_op,
    xb_tr_addr,
    xb_tr_part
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

  // Ingress slots, one per REQ credit
  localparam SLOTS = REQ_CREDITS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam CREDIT_W = $clog2(REQ_CREDITS + 1);
  localparam ACCEPT_W = $clog2(P_SLICES + 1);
  localparam [CREDIT_W-1:0] CREDITS_AFTER_RESET = REQ_CREDITS;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  // Two queues per core and slice: reads, which a bandwidth limit can hold, and the rest
  localparam QUEUES = 2;
  localparam READS = 0;
  localparam HEADS = P_CORES * QUEUES;

  // Request fields as stored
  localparam REQ_W = REQ_OP_W + LINE_W + 1 + TXID_W + PART_W;
  localparam PART_LSB = 0;
  localparam TXID_LSB = PART_LSB + PART_W;
  localparam BEAT_LSB = TXID_LSB + TXID_W;
  localparam ADDR_LSB = BEAT_LSB + 1;
  localparam OP_LSB = ADDR_LSB + LINE_W;

  input wire clk;
  input wire rst_n;

  // Core request ports
  input wire [P_CORES-1:0] req_valid;
  input wire [P_CORES*REQ_OP_W-1:0] req_op;
  input wire [P_CORES*LINE_W-1:0] req_addr;
  input wire [P_CORES-1:0] req_beat;
  input wire [P_CORES*TXID_W-1:0] req_txid;
  input wire [P_CORES*PART_W-1:0] req_part;
  output reg [P_CORES-1:0] req_credit;

  // Partitions held per slice, element slice*PARTS+part
  input wire [P_SLICES*PARTS-1:0] bw_hold;

  // Slice request ports
  output reg [P_SLICES-1:0] xb_rq_valid;
  input wire [P_SLICES-1:0] xb_rq_ready;
  output reg [P_SLICES*CORE_W-1:0] xb_rq_core;
  output wire [P_SLICES*REQ_OP_W-1:0] xb_rq_op;
  output wire [P_SLICES*LINE_W-1:0] xb_rq_addr;
  output wire [P_SLICES-1:0] xb_rq_beat;
  output wire [P_SLICES*TXID_W-1:0] xb_rq_txid;
  output wire [P_SLICES*PART_W-1:0] xb_rq_part;

  // Requests dropped because the core held no credit
  output wire [P_CORES-1:0] xq_bad;
  output wire [P_CORES*REQ_OP_W-1:0] xq_bad_op;
  output wire [P_CORES*TXID_W-1:0] xq_bad_txid;
  output wire [P_CORES*SLICE_W-1:0] xq_bad_slice;

  // Requests in the port registers, for prefetch training
  output wire [P_CORES-1:0] xb_tr_valid;
  output wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  output wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  output wire [P_CORES*PART_W-1:0] xb_tr_part;

  // Heads of the queues, indexed (core*P_SLICES+slice)*QUEUES+queue
  wire [P_CORES*P_SLICES*QUEUES-1:0] xb_head_valid;
  wire [P_CORES*P_SLICES*QUEUES*REQ_W-1:0] xb_head_req;
  wire [P_CORES*P_SLICES*QUEUES-1:0] xb_head_pop;

  // Credit, slot and port state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_CORES*CREDIT_W-1:0] xb_credit_owed;
  wire [P_CORES-1:0] xb_slot_lost;
  wire [P_CORES-1:0] xb_in_valid;
  wire [P_CORES*SLICE_W-1:0] xb_in_slice;
  wire [P_CORES*REQ_W-1:0] xb_in_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests taken by the slices this cycle
  wire [P_SLICES-1:0] xb_rq_accept = xb_rq_valid & xb_rq_ready;

  genvar core;
  genvar slice;
  genvar queue;

  generate
    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      reg                                  in_valid_d1;
      reg                                  in_bad_d1;
      reg     [              CREDIT_W-1:0] credit_held;
      reg     [                 REQ_W-1:0] in_req_d1;
      reg     [               SLICE_W-1:0] in_slice_d1;
      wire    [               SLICE_W-1:0] in_slice;
      wire                                 in_read;
      wire    [       P_SLICES*QUEUES-1:0] in_tail;
      reg     [                 SLOTS-1:0] slot_free;
      reg     [                 REQ_W-1:0] slot_req       [0:SLOTS-1];
      wire                                 slot_any;
      wire    [                SLOT_W-1:0] slot_idx;
      wire    [                 SLOTS-1:0] slot_onehot;
      wire    [P_SLICES*QUEUES*SLOT_W-1:0] tail_slot;
      wire    [       P_SLICES*QUEUES-1:0] tail_pop;
      reg     [              CREDIT_W-1:0] credit_owed;
      reg     [              ACCEPT_W-1:0] credit_accepts;
      integer                              accept_slice;

      assign xb_credit_owed[core*CREDIT_W+:CREDIT_W] = credit_owed;
      assign xb_slot_lost[core] = in_valid_d1 && !slot_any;
      assign xb_in_valid[core] = in_valid_d1;
      assign xb_in_slice[core*SLICE_W+:SLICE_W] = in_slice_d1;
      assign xb_in_req[core*REQ_W+:REQ_W] = in_req_d1;
      assign xq_bad[core] = in_bad_d1;
      assign xq_bad_op[core*REQ_OP_W+:REQ_OP_W] = in_req_d1[OP_LSB+:REQ_OP_W];
      assign xq_bad_txid[core*TXID_W+:TXID_W] = in_req_d1[TXID_LSB+:TXID_W];
      assign xq_bad_slice[core*SLICE_W+:SLICE_W] = in_slice_d1;
      assign xb_tr_valid[core] = in_valid_d1 && !in_bad_d1;
      assign xb_tr_op[core*REQ_OP_W+:REQ_OP_W] = in_req_d1[OP_LSB+:REQ_OP_W];
      assign xb_tr_addr[core*LINE_W+:LINE_W] = in_req_d1[ADDR_LSB+:LINE_W];
      assign xb_tr_part[core*PART_W+:PART_W] = in_req_d1[PART_LSB+:PART_W];

      // Count the credits the core holds; a request sent with none is dropped
      wire in_credit_ok = (credit_held != {CREDIT_W{1'b0}});
      wire in_spend = req_valid[core] && in_credit_ok;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_held <= {CREDIT_W{1'b0}};
        end else begin
          credit_held <= credit_held + (req_credit[core] ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
              (in_spend ? CREDIT_ONE : {CREDIT_W{1'b0}});
        end
      end

      // Find the home slice before the port register
      isl_slice_hash #(
          .P_SLICES(P_SLICES),
          .P_PA    (P_PA)
      ) u_hash (
          .hash_line (req_addr[core*LINE_W+:LINE_W]),
          .hash_slice(in_slice)
      );

      // Register the port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_valid_d1 <= 1'b0;
          in_bad_d1   <= 1'b0;
          in_req_d1   <= {REQ_W{1'b0}};
          in_slice_d1 <= {SLICE_W{1'b0}};
        end else begin
          in_valid_d1 <= in_spend;
          in_bad_d1 <= req_valid[core] && !in_credit_ok;
          in_slice_d1 <= in_slice;
          in_req_d1 <= {
            req_op[core*REQ_OP_W+:REQ_OP_W],
            req_addr[core*LINE_W+:LINE_W],
            req_beat[core],
            req_txid[core*TXID_W+:TXID_W],
            req_part[core*PART_W+:PART_W]
          };
        end
      end

      // Sort reads from the rest
      assign in_read = (in_req_d1[OP_LSB+:REQ_OP_W] == REQ_READ_SHARED) ||
          (in_req_d1[OP_LSB+:REQ_OP_W] == REQ_READ_UNIQUE);

      // Pick a free slot
      isl_prio_enc #(
          .N(SLOTS)
      ) u_slot_pick (
          .pe_vec   (slot_free),
          .pe_any   (slot_any),
          .pe_idx   (slot_idx),
          .pe_onehot(slot_onehot)
      );

      // Write each request into a free slot, and keep the slot only when the request queues
      // behind another. The write does not wait for the arbiter's grant, which arrives late.
      wire in_stored = slot_any && (|in_tail);

      always @(posedge clk) begin
        if (in_valid_d1 && slot_any) slot_req[slot_idx] <= in_req_d1;
      end

      // Queue per slice and kind: the oldest request in a front register, the rest as slot
      // indices. The arbiter reads the front's opcode and partition straight from flops.
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
        for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
          localparam HEAD = (core * P_SLICES + slice) * QUEUES + queue;

          reg front_valid;
          reg [REQ_W-1:0] front_req;
          wire tail_empty;
          wire [SLOT_W-1:0] tail_head;
          wire pop = xb_head_pop[HEAD];
          wire in_here = in_valid_d1 && (in_slice_d1 == slice) && (in_read == (queue == READS));

          // The tail can hold every slot of its core, so it never fills and its count is not
          // needed.
          /* verilator lint_off UNUSEDSIGNAL */
          wire tail_full;
          wire [$clog2(SLOTS+1)-1:0] tail_count;
          /* verilator lint_on UNUSEDSIGNAL */

          // Queue behind the front, and refill the front from the tail or the port
          assign in_tail[slice*QUEUES+queue] = in_here && front_valid && !(pop && tail_empty);
          assign tail_pop[slice*QUEUES+queue] = front_valid && pop && !tail_empty;
          assign tail_slot[(slice*QUEUES+queue)*SLOT_W+:SLOT_W] = tail_head;
          wire front_from_port = in_here && (front_valid ? (pop && tail_empty) : !pop);

          isl_fifo #(
              .WIDTH(SLOT_W),
              .DEPTH(SLOTS)
          ) u_queue (
              .clk           (clk),
              .rst_n         (rst_n),
              .fifo_push     (in_tail[slice*QUEUES+queue] && slot_any),
              .fifo_push_data(slot_idx),
              .fifo_pop      (tail_pop[slice*QUEUES+queue]),
              .fifo_pop_data (tail_head),
              .fifo_full     (tail_full),
              .fifo_empty    (tail_empty),
              .fifo_count    (tail_count)
          );

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              front_valid <= 1'b0;
              front_req   <= {REQ_W{1'b0}};
            end else if (tail_pop[slice*QUEUES+queue]) begin
              front_req <= slot_req[tail_head];
            end else if (front_from_port) begin
              front_valid <= 1'b1;
              front_req   <= in_req_d1;
            end else if (pop) begin
              front_valid <= 1'b0;
            end
          end

          // A request for an empty queue is offered from the port register in the same cycle
          assign xb_head_valid[HEAD] = front_valid || in_here;
          assign xb_head_req[HEAD*REQ_W+:REQ_W] = front_valid ? front_req : in_req_d1;
        end
      end

      // Free slots whose request moved to the front
      reg [SLOTS-1:0] slot_freed;
      integer free_queue;

      always @* begin
        slot_freed = {SLOTS{1'b0}};
        for (free_queue = 0; free_queue < P_SLICES * QUEUES; free_queue = free_queue + 1) begin
          if (tail_pop[free_queue]) slot_freed[tail_slot[free_queue*SLOT_W+:SLOT_W]] = 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_free <= {SLOTS{1'b1}};
        end else begin
          slot_free <= (slot_free & ~(in_stored ? slot_onehot : {SLOTS{1'b0}})) | slot_freed;
        end
      end

      // Count requests the slices accepted from this core
      always @* begin
        credit_accepts = {ACCEPT_W{1'b0}};
        for (accept_slice = 0; accept_slice < P_SLICES; accept_slice = accept_slice + 1) begin
          if (xb_rq_accept[accept_slice] && (xb_rq_core[accept_slice*CORE_W+:CORE_W] == core))
            credit_accepts = credit_accepts + 1'b1;
        end
      end

      // Return owed credits one per cycle, starting with a full set after reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_owed <= CREDITS_AFTER_RESET;
          req_credit[core] <= 1'b0;
        end else begin
          req_credit[core] <= (credit_owed != {CREDIT_W{1'b0}});
          credit_owed <= credit_owed - ((credit_owed != {CREDIT_W{1'b0}}) ? CREDIT_ONE : {CREDIT_W{1'b0}}) +
              {{(CREDIT_W - ACCEPT_W) {1'b0}}, credit_accepts};
        end
      end
    end
  endgenerate

  // Arbitrate per slice over both queues of every core
  reg [P_SLICES*REQ_W-1:0] xb_rq_req;

  generate
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
      wire    [ HEADS-1:0] arb_req;
      wire    [ HEADS-1:0] arb_gnt;
      wire                 load;
      reg     [ REQ_W-1:0] pick_req;
      reg     [CORE_W-1:0] pick_core;
      integer              pick;
      integer              pick_queue;

      for (core = 0; core < P_CORES; core = core + 1) begin : g_core
        for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
          localparam HEAD = (core * P_SLICES + slice) * QUEUES + queue;

          wire [REQ_OP_W-1:0] head_op = xb_head_req[HEAD*REQ_W+OP_LSB+:REQ_OP_W];
          wire [PART_W-1:0] head_part = xb_head_req[HEAD*REQ_W+PART_LSB+:PART_W];

          // Skip a read of a partition this slice holds. The opcode is tested in both queues, so
          // the rule does not rest on how the port sorted the request. The partition is decoded
          // from flops, so the late held vector passes only an AND-OR.
          wire [PARTS-1:0] head_part_dec = {{(PARTS - 1) {1'b0}}, 1'b1} << head_part;
          wire head_held = ((head_op == REQ_READ_SHARED) || (head_op == REQ_READ_UNIQUE)) &&
              (|(bw_hold[slice*PARTS+:PARTS] & head_part_dec));

          assign arb_req[core*QUEUES+queue] = xb_head_valid[HEAD] && !head_held;
          assign xb_head_pop[HEAD] = load && arb_gnt[core*QUEUES+queue];
        end
      end

      isl_rr_arb #(
          .N(HEADS)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (arb_req),
          .arb_gnt    (arb_gnt),
          .arb_advance(load)
      );

      assign load = (|arb_req) && (!xb_rq_valid[slice] || xb_rq_ready[slice]);

      // Select the granted head
      always @* begin
        pick_req  = {REQ_W{1'b0}};
        pick_core = {CORE_W{1'b0}};
        for (pick = 0; pick < P_CORES; pick = pick + 1) begin
          for (pick_queue = 0; pick_queue < QUEUES; pick_queue = pick_queue + 1) begin
            if (arb_gnt[pick*QUEUES+pick_queue]) begin
              pick_req = pick_req |
                  xb_head_req[((pick*P_SLICES+slice)*QUEUES+pick_queue)*REQ_W+:REQ_W];
              pick_core = pick_core | pick[CORE_W-1:0];
            end
          end
        end
      end

      // Load the slice output register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xb_rq_valid[slice] <= 1'b0;
          xb_rq_core[slice*CORE_W+:CORE_W] <= {CORE_W{1'b0}};
          xb_rq_req[slice*REQ_W+:REQ_W] <= {REQ_W{1'b0}};
        end else if (load) begin
          xb_rq_valid[slice] <= 1'b1;
          xb_rq_core[slice*CORE_W+:CORE_W] <= pick_core;
          xb_rq_req[slice*REQ_W+:REQ_W] <= pick_req;
        end else if (xb_rq_ready[slice]) begin
          xb_rq_valid[slice] <= 1'b0;
        end
      end

      assign xb_rq_op[slice*REQ_OP_W+:REQ_OP_W] = xb_rq_req[slice*REQ_W+OP_LSB+:REQ_OP_W];
      assign xb_rq_addr[slice*LINE_W+:LINE_W] = xb_rq_req[slice*REQ_W+ADDR_LSB+:LINE_W];
      assign xb_rq_beat[slice] = xb_rq_req[slice*REQ_W+BEAT_LSB];
      assign xb_rq_txid[slice*TXID_W+:TXID_W] = xb_rq_req[slice*REQ_W+TXID_LSB+:TXID_W];
      assign xb_rq_part[slice*PART_W+:PART_W] = xb_rq_req[slice*REQ_W+PART_LSB+:PART_W];
    end
  endgenerate

endmodule
