// Response buffer checkers

module isl_rsp_sva #(
    parameter P_CORES  = 8,
    parameter RS_DEPTH = 16,
    parameter DATA_OP  = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fe_rs_resv,
    input logic [        1:0] tp_rs_unresv,
    input logic               tp_rs_valid,
    input logic [        2:0] tp_rs_op,
    input logic [        5:0] rs_room,
    input logic [        5:0] rs_count,
    input logic [        5:0] rs_push_count,
    input logic [        1:0] rs_lane_pop,
    input logic [P_CORES-1:0] rs_ro_tgt,
    input logic [P_CORES-1:0] xb_ro_acc,
    input logic [        2:0] rs_ro_op,
    input logic               rs_ro_beat,
    input logic               rs_ro_last,
    input logic               rs_ro_poison,
    input logic [      255:0] rs_ro_data,
    input logic [P_CORES-1:0] rs_alt_tgt,
    input logic [P_CORES-1:0] xb_alt_acc,
    input logic [        2:0] rs_alt_op,
    input logic               rs_alt_beat,
    input logic               rs_alt_last,
    input logic               rs_alt_poison,
    input logic [      255:0] rs_alt_data
);

  // Cores served by the second lane
  logic [P_CORES-1:0] odd_cores;
  always_comb for (int c = 0; c < P_CORES; c++) odd_cores[c] = c[0];

  // Slots reserved at P0 and not yet returned or written
  logic [5:0] reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reserved <= 6'd0;
    else reserved <= reserved + (fe_rs_resv ? 6'd2 : 6'd0) - tp_rs_unresv - rs_push_count;
  end

  // Check room accounting
  a_resv_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) fe_rs_resv |-> rs_room >= 6'd2)
  else $error("isl_rsp: reservation without room");

  a_unresv_range :
  assert property (@(posedge clk) disable iff (!rst_n) tp_rs_unresv <= 2'd2)
  else $error("isl_rsp: more than two slots returned");

  a_room_balance :
  assert property (@(posedge clk) disable iff (!rst_n) rs_room + rs_count + reserved == RS_DEPTH)
  else
    $error(
        "isl_rsp: room %0d, used %0d and reserved %0d do not add up", rs_room, rs_count, reserved
    );

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rs_count <= RS_DEPTH)
  else $error("isl_rsp: buffer overflow");

  // Check both lanes
  a_single_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rs_ro_tgt) && $onehot0(rs_alt_tgt))
  else $error("isl_rsp: message offered to several cores");

  a_acc_in_tgt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xb_ro_acc & ~rs_ro_tgt) == '0 && (xb_alt_acc & ~rs_alt_tgt) == '0)
  else $error("isl_rsp: acceptance from a core that is not a target");

  a_lane_of_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rs_ro_tgt & odd_cores) == '0 && (rs_alt_tgt & ~odd_cores) == '0)
  else $error("isl_rsp: response on the lane of the other core parity");

  a_lane_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (|rs_ro_tgt) && !rs_lane_pop[0] |=> $stable(
      {rs_ro_tgt, rs_ro_op, rs_ro_beat, rs_ro_last, rs_ro_poison, rs_ro_data}
  ))
  else $error("isl_rsp: message changed before it was taken");

  a_alt_lane_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (|rs_alt_tgt) && !rs_lane_pop[1] |=> $stable(
      {rs_alt_tgt, rs_alt_op, rs_alt_beat, rs_alt_last, rs_alt_poison, rs_alt_data}
  ))
  else $error("isl_rsp: second lane message changed before it was taken");

  // Check that the dataless path carries no data opcode
  a_dataless_op :
  assert property (@(posedge clk) disable iff (!rst_n) tp_rs_valid |-> tp_rs_op != DATA_OP)
  else $error("isl_rsp: RSP_DATA on the dataless response port");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) rs_room == 6'd0);

endmodule

// Response lane queue and output buffer checker
module isl_rsp_lane_sva #(
    parameter P_CORES   = 8,
    parameter CORE_W    = 3,
    parameter HDR_W     = 20,
    parameter FIELD_W   = 17,
    parameter BEAT_BITS = 256,
    parameter LANES     = 2,
    parameter COUNT_W   = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rs_late_valid,
    input logic [          HDR_W-1:0] rs_late_hdr,
    input logic                       dc_rs_valid,
    input logic [          HDR_W-1:0] rs_data_hdr,
    input logic                       dc_rs_beat,
    input logic [      BEAT_BITS-1:0] rs_first_data,
    input logic [      BEAT_BITS-1:0] rs_second_data,
    input logic                       rs_first_poison,
    input logic                       rs_second_poison,
    input logic [  LANES*P_CORES-1:0] rs_lane_tgt,
    input logic [  LANES*P_CORES-1:0] rs_lane_acc,
    input logic [  LANES*FIELD_W-1:0] rs_lane_hdr,
    input logic [          LANES-1:0] rs_lane_beat,
    input logic [          LANES-1:0] rs_lane_last,
    input logic [          LANES-1:0] rs_lane_poison,
    input logic [LANES*BEAT_BITS-1:0] rs_lane_data,
    input logic [  LANES*COUNT_W-1:0] rs_lane_count,
    input logic [          LANES-1:0] rs_lane_pop,
    input logic [          LANES-1:0] rs_lane_load,
    input logic [          LANES-1:0] rs_lane_full,
    input logic [        LANES*2-1:0] rs_lane_level,
    input logic [          LANES-1:0] rs_lane_write,
    input logic [          LANES-1:0] rs_lane_read
);

  typedef struct packed {
    logic [CORE_W-1:0]    core;
    logic [FIELD_W-1:0]   field;
    logic                 beat;
    logic                 last;
    logic                 poison;
    logic [BEAT_BITS-1:0] data;
  } rsp_msg_t;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rsp_msg_t               shadow      [$];
    rsp_msg_t               expect_head;
    logic                   late_here;
    logic                   data_here;
    logic     [P_CORES-1:0] expect_tgt;
    logic     [        1:0] level;
    int                     used;

    assign late_here = rs_late_valid && (rs_late_hdr[HDR_W-CORE_W] == lane[0]);
    assign data_here = dc_rs_valid && (rs_data_hdr[HDR_W-CORE_W] == lane[0]);
    assign expect_head = (shadow.size() != 0) ? shadow[0] : '0;
    assign expect_tgt = (shadow.size() != 0) ? (P_CORES'(1) << expect_head.core) : '0;
    assign level = rs_lane_level[lane*2+:2];
    assign used = int'(rs_lane_count[lane*COUNT_W+:COUNT_W]);

    // Keep every message of the lane in the order it was written
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow.delete();
      end else begin
        if (rs_lane_pop[lane] && (shadow.size() != 0)) void'(shadow.pop_front());
        if (late_here) shadow.push_back({rs_late_hdr, 1'b0, 1'b1, 1'b0, {BEAT_BITS{1'b0}}});
        if (data_here) begin
          shadow.push_back({rs_data_hdr, dc_rs_beat, 1'b0, rs_first_poison, rs_first_data});
          shadow.push_back({rs_data_hdr, !dc_rs_beat, 1'b1, rs_second_poison, rs_second_data});
        end
      end
    end

    // Check the output buffer level, flags and pointers
    a_out_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (level <= 2'd2) && (rs_lane_full[lane] == (level == 2'd2)) &&
        ((rs_lane_write[lane] ^ rs_lane_read[lane]) == (level == 2'd1)))
    else $error("isl_rsp: lane %0d buffer level %0d disagrees with its flags", lane, level);

    a_out_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) rs_lane_load[lane] |-> !rs_lane_full[lane])
    else $error("isl_rsp: lane %0d loaded a full output buffer", lane);

    a_out_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(level) <= used) && ((used == 0) == (level == 2'd0)))
    else $error("isl_rsp: lane %0d buffer holds %0d of %0d messages", lane, level, used);

    // Check that no message is lost, doubled or reordered
    a_lane_count :
    assert property (@(posedge clk) disable iff (!rst_n) shadow.size() == used)
    else $error("isl_rsp: lane %0d holds %0d messages, counts %0d", lane, shadow.size(), used);

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rs_lane_tgt[lane*P_CORES+:P_CORES] == expect_tgt) &&
        ((shadow.size() == 0) || ({rs_lane_hdr[lane*FIELD_W+:FIELD_W], rs_lane_beat[lane],
          rs_lane_last[lane], rs_lane_poison[lane], rs_lane_data[lane*BEAT_BITS+:BEAT_BITS]} ==
          {expect_head.field, expect_head.beat, expect_head.last, expect_head.poison,
           expect_head.data})))
    else $error("isl_rsp: lane %0d offers a message other than its oldest", lane);

    c_out_full :
    cover property (@(posedge clk) disable iff (!rst_n) rs_lane_full[lane] && !rs_lane_pop[lane]);
  end

endmodule

bind isl_rsp isl_rsp_sva #(
    .P_CORES (P_CORES),
    .RS_DEPTH(RS_DEPTH),
    .DATA_OP (RSP_DATA)
) u_rsp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_rs_resv   (fe_rs_resv),
    .tp_rs_unresv (tp_rs_unresv),
    .tp_rs_valid  (tp_rs_valid),
    .tp_rs_op     (tp_rs_op),
    .rs_room      (rs_room),
    .rs_count     (rs_count),
    .rs_push_count(rs_push_count),
    .rs_lane_pop  (rs_lane_pop),
    .rs_ro_tgt    (rs_ro_tgt),
    .xb_ro_acc    (xb_ro_acc),
    .rs_ro_op     (rs_ro_op),
    .rs_ro_beat   (rs_ro_beat),
    .rs_ro_last   (rs_ro_last),
    .rs_ro_poison (rs_ro_poison),
    .rs_ro_data   (rs_ro_data),
    .rs_alt_tgt   (rs_alt_tgt),
    .xb_alt_acc   (xb_alt_acc),
    .rs_alt_op    (rs_alt_op),
    .rs_alt_beat  (rs_alt_beat),
    .rs_alt_last  (rs_alt_last),
    .rs_alt_poison(rs_alt_poison),
    .rs_alt_data  (rs_alt_data)
);

bind isl_rsp isl_rsp_lane_sva #(
    .P_CORES  (P_CORES),
    .CORE_W   (CORE_W),
    .HDR_W    (HDR_W),
    .FIELD_W  (FIELD_W),
    .BEAT_BITS(BEAT_BITS),
    .LANES    (LANES),
    .COUNT_W  (RS_COUNT_W)
) u_rsp_lane_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rs_late_valid   (rs_late_valid),
    .rs_late_hdr     (rs_late_hdr),
    .dc_rs_valid     (dc_rs_valid),
    .rs_data_hdr     (rs_data_hdr),
    .dc_rs_beat      (dc_rs_beat),
    .rs_first_data   (rs_first_data),
    .rs_second_data  (rs_second_data),
    .rs_first_poison (rs_first_poison),
    .rs_second_poison(rs_second_poison),
    .rs_lane_tgt     (rs_lane_tgt),
    .rs_lane_acc     (rs_lane_acc),
    .rs_lane_hdr     (rs_lane_hdr),
    .rs_lane_beat    (rs_lane_beat),
    .rs_lane_last    (rs_lane_last),
    .rs_lane_poison  (rs_lane_poison),
    .rs_lane_data    (rs_lane_data),
    .rs_lane_count   (rs_lane_count),
    .rs_lane_pop     (rs_lane_pop),
    .rs_lane_load    (rs_lane_load),
    .rs_lane_full    (rs_lane_full),
    .rs_lane_level   (rs_lane_level),
    .rs_lane_write   (rs_lane_write),
    .rs_lane_read    (rs_lane_read)
);
