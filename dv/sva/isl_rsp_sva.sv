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
    input logic [        4:0] rs_count,
    input logic [        4:0] rs_push_count,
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
