// Slice error merge checker

module isl_slice_err_sva #(
    parameter HOLDERS = 7,
    parameter MORE_W  = 3,
    parameter WAIT    = 12,
    parameter KEY_W   = 4
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [       HOLDERS-1:0] err_in_valid,
    input wire [       HOLDERS-1:0] err_in_more,
    input wire [       HOLDERS-1:0] err_in_drop,
    input wire [       HOLDERS-1:0] err_held_drop,
    input wire [       HOLDERS-1:0] err_force,
    input wire                      tp_proto,
    input wire                      sn_late_valid,
    input wire                      of_late_valid,
    input wire                      tp_first,
    input wire                      sn_first,
    input wire                      of_first,
    input wire [         KEY_W-1:0] tp_key,
    input wire [         KEY_W-1:0] sn_key,
    input wire [         KEY_W-1:0] of_key,
    input wire [       HOLDERS-1:0] err_held,
    input wire [HOLDERS*MORE_W-1:0] err_more,
    input wire [       HOLDERS-1:0] err_pick,
    input wire                      sl_err_valid,
    input wire [        MORE_W-1:0] sl_err_more,
    input wire [        MORE_W-1:0] sl_err_drops,
    input wire [              15:0] sl_err_info
);

  // Check one event leaves per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_pick))
  else $error("isl_slice_err: more than one holder sent");

  a_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n) (err_pick & ~err_held) == 0)
  else $error("isl_slice_err: holder sent with nothing held");

  a_output_follows :
  assert property (@(posedge clk) disable iff (!rst_n) |err_held |=> sl_err_valid)
  else $error("isl_slice_err: held event not sent");

  // Count events in, sent from the holders and passed on
  longint in_count[HOLDERS];
  longint sent_count[HOLDERS];
  longint sent_total;
  longint out_total;
  longint out_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HOLDERS; h++) begin
        in_count[h]   <= 0;
        sent_count[h] <= 0;
      end
      sent_total <= 0;
      out_total  <= 0;
    end else begin
      longint sent_now;
      sent_now = 0;
      for (int h = 0; h < HOLDERS; h++) begin
        in_count[h] <= in_count[h] + longint'(err_in_valid[h]) +
            longint'(err_in_valid[h] && err_in_more[h]);
        if (err_pick[h]) begin
          sent_count[h] <= sent_count[h] + 1 + longint'(err_more[h*MORE_W+:MORE_W]);
          sent_now = sent_now + 1 + longint'(err_more[h*MORE_W+:MORE_W]);
        end
      end
      sent_total <= sent_total + sent_now;
      out_total  <= out_total + out_now;
    end
  end

  assign out_now = sl_err_valid ? 1 + longint'(sl_err_more) : 0;

  // Check the passed events and the event in the output register add up to those sent
  a_out_total :
  assert property (@(posedge clk) disable iff (!rst_n) out_total + out_now == sent_total)
  else $error("isl_slice_err: %0d events sent, %0d passed on", sent_total, out_total + out_now);

  // Check passed-on drops ride on an event that dropped its own scrub
  a_drops_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_err_valid && (sl_err_drops != 0) |-> sl_err_info[15])
  else $error("isl_slice_err: dropped scrubs passed on with an event that has none");

  // Check that protocol events meeting in one cycle leave one of the lowest core
  a_proto_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_proto || sn_late_valid || of_late_valid |-> $onehot(
      {tp_first, sn_first, of_first}
  ))
  else $error("isl_slice_err: protocol events met and none or several were taken");

  a_proto_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tp_first || ((!sn_late_valid || tp_key <= sn_key) && (!of_late_valid || tp_key <= of_key))) &&
      (!sn_first || ((!tp_proto || sn_key < tp_key) && (!of_late_valid || sn_key <= of_key))) &&
      (!of_first || ((!tp_proto || of_key < tp_key) && (!sn_late_valid || of_key < sn_key))))
  else $error("isl_slice_err: protocol event of a higher core taken");

  a_one_force :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_force))
  else $error("isl_slice_err: two holders forced out");

  genvar h;
  generate
    for (h = 0; h < HOLDERS; h = h + 1) begin : g_holder
      // Check a held event leaves within one round
      a_drain :
      assert property (@(posedge clk) disable iff (!rst_n) err_held[h] |-> ##[0:WAIT-1] err_pick[h])
      else $error("isl_slice_err: holder %0d waited too long", h);

      // Check a free holder takes a new event
      a_take :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_in_valid[h] && !err_held[h] |=> err_held[h])
      else $error("isl_slice_err: event of holder %0d not held", h);

      // Check the count of further events has room for two more
      a_more_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_in_valid[h] && err_held[h] && !err_pick[h] |->
              err_more[h*MORE_W+:MORE_W] < {MORE_W{1'b1}} - 1)
      else $error("isl_slice_err: count of holder %0d full", h);

      // Check a dropped scrub joins only an event that dropped its own
      a_drop_joins_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_in_valid[h] && err_in_drop[h] && err_held[h] && !err_pick[h] |-> err_held_drop[h])
      else $error("isl_slice_err: dropped scrub of holder %0d joins an event without one", h);

      // Check no event is lost: every event in is sent, held or counted
      a_no_loss :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_count[h] == sent_count[h] + longint'(err_held[h]) +
              longint'(err_more[h*MORE_W+:MORE_W]))
      else
        $error(
            "isl_slice_err: holder %0d lost events, %0d in, %0d sent, %0d held, %0d counted",
            h,
            in_count[h],
            sent_count[h],
            err_held[h],
            err_more[h*MORE_W+:MORE_W]
        );
    end
  endgenerate

endmodule

bind isl_slice_err isl_slice_err_sva #(
    .HOLDERS(HOLDERS),
    .MORE_W (ERR_MORE_W),
    .WAIT   (12),
    .KEY_W  (KEY_W)
) u_isl_slice_err_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .err_in_valid (err_in_valid),
    .err_in_more  (err_in_more),
    .err_in_drop  (err_in_drop),
    .err_held_drop(err_held_drop),
    .err_force    (err_force),
    .tp_proto     (tp_proto),
    .sn_late_valid(sn_late_valid),
    .of_late_valid(of_late_valid),
    .tp_first     (tp_first),
    .sn_first     (sn_first),
    .of_first     (of_first),
    .tp_key       (tp_key),
    .sn_key       (sn_key),
    .of_key       (of_key),
    .err_held     (err_held),
    .err_more     (err_more),
    .err_pick     (err_pick),
    .sl_err_valid (sl_err_valid),
    .sl_err_more  (sl_err_more),
    .sl_err_drops (sl_err_drops),
    .sl_err_info  (sl_err_info)
);
