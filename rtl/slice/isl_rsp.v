// Response buffer

module isl_rsp (
    clk,
    rst_n,
    fe_rs_resv,
    tp_rs_unresv,
    rs_room,
    tp_rs_valid,
    tp_rs_core,
    tp_rs_op,
    tp_rs_txid,
    tp_rs_grant,
    tp_rs_home,
    dc_rs_valid,
    dc_rs_core,
    dc_rs_txid,
    dc_rs_grant,
    dc_rs_home,
    dc_rs_beat,
    dc_rs_data,
    dc_rs_poison,
    rs_ro_tgt,
    xb_ro_acc,
    rs_ro_op,
    rs_ro_txid,
    rs_ro_grant,
    rs_ro_beat,
    rs_ro_last,
    rs_ro_poison,
    rs_ro_home,
    rs_ro_data,
    rs_alt_tgt,
    xb_alt_acc,
    rs_alt_op,
    rs_alt_txid,
    rs_alt_grant,
    rs_alt_beat,
    rs_alt_last,
    rs_alt_poison,
    rs_alt_home,
    rs_alt_data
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

  localparam RS_DEPTH = 32;
  localparam RS_PTR_W = 5;
  localparam RS_COUNT_W = 6;
  localparam RS_ROOM_W = 6;
  localparam HALF_BITS = BEAT_BITS / 2;
  localparam [RS_PTR_W-1:0] PTR_ONE = 1;
  localparam [RS_ROOM_W-1:0] ROOM_FULL = RS_DEPTH;
  localparam [RS_ROOM_W-1:0] ROOM_TWO = 2;
  localparam ALIGN_STAGES = 3;
  localparam HDR_W = CORE_W + RSP_OP_W + TXID_W + GNT_W + HOME_LOCAL_W;
  localparam LANES = 2;
  localparam FIELD_W = HDR_W - CORE_W;
  localparam OUT_SLOTS = 2;
  localparam OUT_COUNT_W = 2;
  localparam [OUT_COUNT_W-1:0] OUT_ONE = 1;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = 2;

  input wire clk;
  input wire rst_n;
  input wire fe_rs_resv;
  input wire [1:0] tp_rs_unresv;
  output reg [RS_ROOM_W-1:0] rs_room;
  input wire tp_rs_valid;
  input wire [CORE_W-1:0] tp_rs_core;
  input wire [RSP_OP_W-1:0] tp_rs_op;
  input wire [TXID_W-1:0] tp_rs_txid;
  input wire [GNT_W-1:0] tp_rs_grant;
  input wire [HOME_LOCAL_W-1:0] tp_rs_home;
  input wire dc_rs_valid;
  input wire [CORE_W-1:0] dc_rs_core;
  input wire [TXID_W-1:0] dc_rs_txid;
  input wire [GNT_W-1:0] dc_rs_grant;
  input wire [HOME_LOCAL_W-1:0] dc_rs_home;
  input wire dc_rs_beat;
  input wire [LINE_BITS-1:0] dc_rs_data;
  input wire [1:0] dc_rs_poison;
  output wire [P_CORES-1:0] rs_ro_tgt;
  input wire [P_CORES-1:0] xb_ro_acc;
  output wire [RSP_OP_W-1:0] rs_ro_op;
  output wire [P_CORES*TXID_W-1:0] rs_ro_txid;
  output wire [GNT_W-1:0] rs_ro_grant;
  output wire rs_ro_beat;
  output wire rs_ro_last;
  output wire rs_ro_poison;
  output wire [HOME_LOCAL_W-1:0] rs_ro_home;
  output wire [BEAT_BITS-1:0] rs_ro_data;

  // Second lane, for odd cores
  output wire [P_CORES-1:0] rs_alt_tgt;
  input wire [P_CORES-1:0] xb_alt_acc;
  output wire [RSP_OP_W-1:0] rs_alt_op;
  output wire [P_CORES*TXID_W-1:0] rs_alt_txid;
  output wire [GNT_W-1:0] rs_alt_grant;
  output wire rs_alt_beat;
  output wire rs_alt_last;
  output wire rs_alt_poison;
  output wire [HOME_LOCAL_W-1:0] rs_alt_home;
  output wire [BEAT_BITS-1:0] rs_alt_data;

  // Dataless responses delayed to line up with D3
  reg [ALIGN_STAGES-1:0] rs_align_valid;
  reg [ALIGN_STAGES*HDR_W-1:0] rs_align_hdr;
  wire rs_late_valid;
  wire [HDR_W-1:0] rs_late_hdr;
  wire rs_late_odd;

  // Data beats in order, critical first
  wire [HDR_W-1:0] rs_data_hdr;
  wire [BEAT_BITS-1:0] rs_first_data;
  wire [BEAT_BITS-1:0] rs_second_data;
  wire rs_first_poison;
  wire rs_second_poison;

  // Lane outputs, lane 0 for even cores and lane 1 for odd cores
  wire [LANES*P_CORES-1:0] rs_lane_tgt;
  wire [LANES*P_CORES-1:0] rs_lane_acc;
  wire [LANES*FIELD_W-1:0] rs_lane_hdr;
  wire [LANES-1:0] rs_lane_beat;
  wire [LANES-1:0] rs_lane_last;
  wire [LANES-1:0] rs_lane_poison;
  wire [LANES*BEAT_BITS-1:0] rs_lane_data;
  wire [LANES*RS_COUNT_W-1:0] rs_lane_count;
  wire [LANES*RS_COUNT_W-1:0] rs_lane_push_count;
  wire [LANES-1:0] rs_lane_pop;

  // Output buffer state per lane, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] rs_lane_load;
  wire [LANES-1:0] rs_lane_full;
  wire [LANES*OUT_COUNT_W-1:0] rs_lane_level;
  wire [LANES-1:0] rs_lane_write;
  wire [LANES-1:0] rs_lane_read;
  /* verilator lint_on UNUSEDSIGNAL */

  // Totals for the room count and the checker
  /* verilator lint_off UNUSEDSIGNAL */
  // The bound checker reads the totals, the logic uses the counts per lane
  wire [RS_COUNT_W-1:0] rs_count;
  wire [RS_COUNT_W-1:0] rs_push_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rs_pop_count;

  // Room update
  wire [RS_ROOM_W-1:0] rs_room_take;
  wire [RS_ROOM_W-1:0] rs_room_give;

  // Align dataless responses with hit data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_align_valid <= {ALIGN_STAGES{1'b0}};
    end else begin
      rs_align_valid <= {rs_align_valid[ALIGN_STAGES-2:0], tp_rs_valid};
    end
  end

  always @(posedge clk) begin
    rs_align_hdr <= {
      rs_align_hdr[(ALIGN_STAGES-1)*HDR_W-1:0],
      tp_rs_core,
      tp_rs_op,
      tp_rs_txid,
      tp_rs_grant,
      tp_rs_home
    };
  end

  assign rs_late_valid = rs_align_valid[ALIGN_STAGES-1];
  assign rs_late_hdr = rs_align_hdr[(ALIGN_STAGES-1)*HDR_W+:HDR_W];
  assign rs_late_odd = rs_late_hdr[HDR_W-CORE_W];

  // Order data beats
  assign rs_data_hdr = {dc_rs_core, RSP_DATA, dc_rs_txid, dc_rs_grant, dc_rs_home};
  assign rs_first_data = dc_rs_beat ? dc_rs_data[BEAT_BITS+:BEAT_BITS] : dc_rs_data[0+:BEAT_BITS];
  assign rs_second_data = dc_rs_beat ? dc_rs_data[0+:BEAT_BITS] : dc_rs_data[BEAT_BITS+:BEAT_BITS];
  assign rs_first_poison = dc_rs_beat ? dc_rs_poison[1] : dc_rs_poison[0];
  assign rs_second_poison = dc_rs_beat ? dc_rs_poison[0] : dc_rs_poison[1];

  // Queue beats per lane
  // Each core always uses one lane, which keeps its responses in P5 order.
  genvar lane;
  genvar c;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [HDR_W-1:0] rs_hdr_mem[0:RS_DEPTH-1];
      reg rs_beat_mem[0:RS_DEPTH-1];
      reg rs_last_mem[0:RS_DEPTH-1];
      reg rs_poison_mem[0:RS_DEPTH-1];

      // Store the beat data in two halves, each within the synthesis limit on one memory
      reg [HALF_BITS-1:0] rs_data_lo_mem[0:RS_DEPTH-1];
      reg [HALF_BITS-1:0] rs_data_hi_mem[0:RS_DEPTH-1];

      reg [RS_PTR_W-1:0] rs_wr_ptr;
      reg [RS_PTR_W-1:0] rs_rd_ptr;
      reg [RS_COUNT_W-1:0] rs_lane_used;
      reg [RS_COUNT_W-1:0] rs_lane_queued;
      wire rs_late_here = rs_late_valid && (rs_late_odd == lane[0]);
      wire rs_data_here = dc_rs_valid && (dc_rs_core[0] == lane[0]);
      wire [RS_PTR_W-1:0] rs_data_ptr = rs_late_here ? rs_wr_ptr + PTR_ONE : rs_wr_ptr;
      wire [RS_COUNT_W-1:0] rs_here_count = {{(RS_COUNT_W - 1) {1'b0}}, rs_late_here} +
          {{(RS_COUNT_W - 2) {1'b0}}, rs_data_here, 1'b0};
      wire rs_from_mem = (rs_lane_queued != {RS_COUNT_W{1'b0}});

      // Output buffer of two slots
      reg [OUT_COUNT_W-1:0] rs_out_count;
      reg rs_out_full;
      reg rs_out_write;
      reg rs_out_read;
      reg [P_CORES-1:0] rs_out_tgt[0:OUT_SLOTS-1];
      reg [FIELD_W-1:0] rs_out_field[0:OUT_SLOTS-1];
      reg rs_out_beat[0:OUT_SLOTS-1];
      reg rs_out_last[0:OUT_SLOTS-1];
      reg rs_out_poison[0:OUT_SLOTS-1];
      reg [BEAT_BITS-1:0] rs_out_data[0:OUT_SLOTS-1];
      wire [P_CORES-1:0] rs_head_tgt = rs_out_tgt[rs_out_read];
      wire rs_here_pop = |(rs_head_tgt & rs_lane_acc[lane*P_CORES+:P_CORES]);
      wire rs_out_load = !rs_out_full && (rs_from_mem || rs_late_here || rs_data_here);
      wire [OUT_COUNT_W-1:0] rs_out_count_next = rs_out_count +
          (rs_out_load ? OUT_ONE : {OUT_COUNT_W{1'b0}}) -
          (rs_here_pop ? OUT_ONE : {OUT_COUNT_W{1'b0}});
      reg [CORE_W-1:0] rs_next_core;
      reg [FIELD_W-1:0] rs_next_field;
      reg rs_next_beat;
      reg rs_next_last;
      reg rs_next_poison;
      reg [BEAT_BITS-1:0] rs_next_data;
      wire [P_CORES-1:0] rs_next_tgt;

      // Put a dataless response of the same cycle first
      always @(posedge clk) begin
        if (rs_late_here) begin
          rs_hdr_mem[rs_wr_ptr] <= rs_late_hdr;
          rs_beat_mem[rs_wr_ptr] <= 1'b0;
          rs_last_mem[rs_wr_ptr] <= 1'b1;
          rs_poison_mem[rs_wr_ptr] <= 1'b0;
          rs_data_lo_mem[rs_wr_ptr] <= {HALF_BITS{1'b0}};
          rs_data_hi_mem[rs_wr_ptr] <= {HALF_BITS{1'b0}};
        end
        if (rs_data_here) begin
          rs_hdr_mem[rs_data_ptr] <= rs_data_hdr;
          rs_beat_mem[rs_data_ptr] <= dc_rs_beat;
          rs_last_mem[rs_data_ptr] <= 1'b0;
          rs_poison_mem[rs_data_ptr] <= rs_first_poison;
          rs_data_lo_mem[rs_data_ptr] <= rs_first_data[0+:HALF_BITS];
          rs_data_hi_mem[rs_data_ptr] <= rs_first_data[HALF_BITS+:HALF_BITS];
          rs_hdr_mem[rs_data_ptr+PTR_ONE] <= rs_data_hdr;
          rs_beat_mem[rs_data_ptr+PTR_ONE] <= !dc_rs_beat;
          rs_last_mem[rs_data_ptr+PTR_ONE] <= 1'b1;
          rs_poison_mem[rs_data_ptr+PTR_ONE] <= rs_second_poison;
          rs_data_lo_mem[rs_data_ptr+PTR_ONE] <= rs_second_data[0+:HALF_BITS];
          rs_data_hi_mem[rs_data_ptr+PTR_ONE] <= rs_second_data[HALF_BITS+:HALF_BITS];
        end
      end

      // Move pointers
      // The read pointer follows the entries moved into the output buffer, and the lane count
      // covers the queue and the buffer, which is what the room count gives back on a pop.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_wr_ptr <= {RS_PTR_W{1'b0}};
          rs_rd_ptr <= {RS_PTR_W{1'b0}};
          rs_lane_used <= {RS_COUNT_W{1'b0}};
          rs_lane_queued <= {RS_COUNT_W{1'b0}};
        end else begin
          rs_wr_ptr <= rs_wr_ptr + rs_here_count[RS_PTR_W-1:0];
          if (rs_out_load) rs_rd_ptr <= rs_rd_ptr + PTR_ONE;
          rs_lane_used <= rs_lane_used + rs_here_count - {{(RS_COUNT_W - 1) {1'b0}}, rs_here_pop};
          rs_lane_queued <= rs_lane_queued + rs_here_count -
              {{(RS_COUNT_W - 1) {1'b0}}, rs_out_load};
        end
      end

      // Pick the next entry for the buffer from the queue or from this cycle's writes
      always @* begin
        if (rs_from_mem) begin
          rs_next_core   = rs_hdr_mem[rs_rd_ptr][HDR_W-1-:CORE_W];
          rs_next_field  = rs_hdr_mem[rs_rd_ptr][FIELD_W-1:0];
          rs_next_beat   = rs_beat_mem[rs_rd_ptr];
          rs_next_last   = rs_last_mem[rs_rd_ptr];
          rs_next_poison = rs_poison_mem[rs_rd_ptr];
          rs_next_data   = {rs_data_hi_mem[rs_rd_ptr], rs_data_lo_mem[rs_rd_ptr]};
        end else if (rs_late_here) begin
          rs_next_core   = rs_late_hdr[HDR_W-1-:CORE_W];
          rs_next_field  = rs_late_hdr[FIELD_W-1:0];
          rs_next_beat   = 1'b0;
          rs_next_last   = 1'b1;
          rs_next_poison = 1'b0;
          rs_next_data   = {BEAT_BITS{1'b0}};
        end else begin
          rs_next_core   = dc_rs_core;
          rs_next_field  = rs_data_hdr[FIELD_W-1:0];
          rs_next_beat   = dc_rs_beat;
          rs_next_last   = 1'b0;
          rs_next_poison = rs_first_poison;
          rs_next_data   = rs_first_data;
        end
      end

      for (c = 0; c < P_CORES; c = c + 1) begin : g_tgt
        assign rs_next_tgt[c] = rs_out_load && (rs_next_core == c);
      end

      // Step the buffer pointers, level and targets
      // The accept moves only the read pointer, the level and the target of the offered slot.
      for (slot = 0; slot < OUT_SLOTS; slot = slot + 1) begin : g_slot
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rs_out_tgt[slot] <= {P_CORES{1'b0}};
          end else if (rs_here_pop && (rs_out_read == slot[0])) begin
            rs_out_tgt[slot] <= {P_CORES{1'b0}};
          end else if (!rs_out_full && (rs_out_write == slot[0])) begin
            rs_out_tgt[slot] <= rs_next_tgt;
          end
        end

        // Load the free slot whether or not an entry moves, so no data enable sees the accepts
        always @(posedge clk) begin
          if (!rs_out_full && (rs_out_write == slot[0])) begin
            rs_out_field[slot]  <= rs_next_field;
            rs_out_beat[slot]   <= rs_next_beat;
            rs_out_last[slot]   <= rs_next_last;
            rs_out_poison[slot] <= rs_next_poison;
            rs_out_data[slot]   <= rs_next_data;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_out_count <= {OUT_COUNT_W{1'b0}};
          rs_out_full  <= 1'b0;
          rs_out_write <= 1'b0;
          rs_out_read  <= 1'b0;
        end else begin
          rs_out_count <= rs_out_count_next;
          rs_out_full  <= rs_out_count_next == OUT_FULL;
          if (rs_out_load) rs_out_write <= !rs_out_write;
          if (rs_here_pop) rs_out_read <= !rs_out_read;
        end
      end

      // Present the head to its core
      assign rs_lane_tgt[lane*P_CORES+:P_CORES] = rs_head_tgt;
      assign rs_lane_hdr[lane*FIELD_W+:FIELD_W] = rs_out_field[rs_out_read];
      assign rs_lane_beat[lane] = rs_out_beat[rs_out_read];
      assign rs_lane_last[lane] = rs_out_last[rs_out_read];
      assign rs_lane_poison[lane] = rs_out_poison[rs_out_read];
      assign rs_lane_data[lane*BEAT_BITS+:BEAT_BITS] = rs_out_data[rs_out_read];
      assign rs_lane_count[lane*RS_COUNT_W+:RS_COUNT_W] = rs_lane_used;
      assign rs_lane_push_count[lane*RS_COUNT_W+:RS_COUNT_W] = rs_here_count;
      assign rs_lane_pop[lane] = rs_here_pop;
      assign rs_lane_load[lane] = rs_out_load;
      assign rs_lane_full[lane] = rs_out_full;
      assign rs_lane_level[lane*OUT_COUNT_W+:OUT_COUNT_W] = rs_out_count;
      assign rs_lane_write[lane] = rs_out_write;
      assign rs_lane_read[lane] = rs_out_read;
    end
  endgenerate

  // Drive the lanes
  assign rs_lane_acc = {xb_alt_acc, xb_ro_acc};

  assign rs_ro_tgt = rs_lane_tgt[0+:P_CORES];
  assign rs_ro_op = rs_lane_hdr[TXID_W+GNT_W+HOME_LOCAL_W+:RSP_OP_W];
  assign rs_ro_txid = {P_CORES{rs_lane_hdr[GNT_W+HOME_LOCAL_W+:TXID_W]}};
  assign rs_ro_grant = rs_lane_hdr[HOME_LOCAL_W+:GNT_W];
  assign rs_ro_home = rs_lane_hdr[0+:HOME_LOCAL_W];
  assign rs_ro_beat = rs_lane_beat[0];
  assign rs_ro_last = rs_lane_last[0];
  assign rs_ro_poison = rs_lane_poison[0];
  assign rs_ro_data = rs_lane_data[0+:BEAT_BITS];

  assign rs_alt_tgt = rs_lane_tgt[P_CORES+:P_CORES];
  assign rs_alt_op = rs_lane_hdr[FIELD_W+TXID_W+GNT_W+HOME_LOCAL_W+:RSP_OP_W];
  assign rs_alt_txid = {P_CORES{rs_lane_hdr[FIELD_W+GNT_W+HOME_LOCAL_W+:TXID_W]}};
  assign rs_alt_grant = rs_lane_hdr[FIELD_W+HOME_LOCAL_W+:GNT_W];
  assign rs_alt_home = rs_lane_hdr[FIELD_W+:HOME_LOCAL_W];
  assign rs_alt_beat = rs_lane_beat[1];
  assign rs_alt_last = rs_lane_last[1];
  assign rs_alt_poison = rs_lane_poison[1];
  assign rs_alt_data = rs_lane_data[BEAT_BITS+:BEAT_BITS];

  // Sum both lanes
  assign rs_count = rs_lane_count[0+:RS_COUNT_W] + rs_lane_count[RS_COUNT_W+:RS_COUNT_W];
  assign rs_push_count = rs_lane_push_count[0+:RS_COUNT_W] +
      rs_lane_push_count[RS_COUNT_W+:RS_COUNT_W];
  assign rs_pop_count = {1'b0, rs_lane_pop[0]} + {1'b0, rs_lane_pop[1]};

  // Count free unreserved slots
  // Both lanes share one pool of RS_DEPTH slots, and each lane can hold all of it.
  assign rs_room_take = fe_rs_resv ? ROOM_TWO : {RS_ROOM_W{1'b0}};
  assign rs_room_give = {{(RS_ROOM_W - 2) {1'b0}}, tp_rs_unresv} +
      {{(RS_ROOM_W - 2) {1'b0}}, rs_pop_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_room <= ROOM_FULL;
    end else begin
      rs_room <= rs_room - rs_room_take + rs_room_give;
    end
  end

endmodule
