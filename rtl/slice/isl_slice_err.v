// Slice error event merge

module isl_slice_err (
    clk,
    rst_n,
    tp_err_valid,
    tp_err_kind,
    tp_err_addr,
    tp_err_info,
    tp_err_more,
    ms_err_valid,
    ms_err_kind,
    ms_err_addr,
    ms_err_info,
    sn_err_valid,
    sn_err_kind,
    sn_err_addr,
    sn_err_info,
    sn_err_more,
    dc_err_valid,
    dc_err_kind,
    dc_err_addr,
    dc_err_info,
    wb_err_valid,
    wb_err_kind,
    wb_err_addr,
    wb_err_info,
    of_err_valid,
    of_err_kind,
    of_err_addr,
    of_err_info,
    of_err_more,
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info,
    sl_err_more,
    sl_err_drops
);

  parameter P_PA = 40;

  `include "isl_defs.vh"
  `include "isl_regs.vh"

  localparam LINE_W = P_PA - 6;
  localparam KIND_W = 3;
  localparam INFO_W = 16;
  localparam EVENT_W = KIND_W + LINE_W + INFO_W;
  localparam [KIND_W-1:0] KIND_CORR = ERR_CORR;
  localparam [KIND_W-1:0] KIND_PARITY = ERR_PARITY;
  localparam [ERR_MORE_W-1:0] MORE_ONE = 1;
  localparam KEY_W = INFO_W - PINFO_CORE_LSB + 1;

  // One holder per unit and kind: tag pipeline parity and protocol, MSHRs, snoop engine, data
  // array corrected and uncorrectable, writeback, offer table
  localparam HOLDERS = 8;

  input wire clk;
  input wire rst_n;

  // Error events of the units
  input wire tp_err_valid;
  input wire [KIND_W-1:0] tp_err_kind;
  input wire [LINE_W-1:0] tp_err_addr;
  input wire [INFO_W-1:0] tp_err_info;
  input wire tp_err_more;
  input wire ms_err_valid;
  input wire [KIND_W-1:0] ms_err_kind;
  input wire [LINE_W-1:0] ms_err_addr;
  input wire [INFO_W-1:0] ms_err_info;
  input wire sn_err_valid;
  input wire [KIND_W-1:0] sn_err_kind;
  input wire [LINE_W-1:0] sn_err_addr;
  input wire [INFO_W-1:0] sn_err_info;
  input wire sn_err_more;
  input wire dc_err_valid;
  input wire [KIND_W-1:0] dc_err_kind;
  input wire [LINE_W-1:0] dc_err_addr;
  input wire [INFO_W-1:0] dc_err_info;
  input wire wb_err_valid;
  input wire [KIND_W-1:0] wb_err_kind;
  input wire [LINE_W-1:0] wb_err_addr;
  input wire [INFO_W-1:0] wb_err_info;
  input wire of_err_valid;
  input wire [KIND_W-1:0] of_err_kind;
  input wire [LINE_W-1:0] of_err_addr;
  input wire [INFO_W-1:0] of_err_info;
  input wire of_err_more;

  // Merged event to the configuration block
  output reg sl_err_valid;
  output reg [KIND_W-1:0] sl_err_kind;
  output reg [LINE_W-1:0] sl_err_addr;
  output reg [INFO_W-1:0] sl_err_info;
  output reg [ERR_MORE_W-1:0] sl_err_more;
  output reg [ERR_MORE_W-1:0] sl_err_drops;

  wire [HOLDERS-1:0] err_in_valid;
  wire [HOLDERS*EVENT_W-1:0] err_in_event;
  wire [HOLDERS-1:0] err_in_more;
  wire [HOLDERS-1:0] err_in_drop;
  reg [HOLDERS-1:0] err_held;
  reg [EVENT_W-1:0] err_event[0:HOLDERS-1];
  reg [HOLDERS*ERR_MORE_W-1:0] err_more;
  reg [HOLDERS*ERR_MORE_W-1:0] err_drops;
  wire [HOLDERS-1:0] err_held_drop;
  wire [HOLDERS-1:0] err_force;
  wire [HOLDERS-1:0] err_turn;
  wire [HOLDERS-1:0] err_pick;
  reg [EVENT_W-1:0] err_out;
  reg [ERR_MORE_W-1:0] err_out_more;
  reg [ERR_MORE_W-1:0] err_out_drops;

  integer h;

  wire tp_parity;
  wire dc_corr;
  wire [EVENT_W-1:0] tp_event;
  wire [EVENT_W-1:0] dc_event;

  reg sn_late_valid;
  reg sn_late_more;
  reg [EVENT_W-1:0] sn_late_event;
  reg of_late_valid;
  reg of_late_more;
  reg [EVENT_W-1:0] of_late_event;
  wire tp_proto;
  wire [KEY_W-1:0] tp_key;
  wire [KEY_W-1:0] sn_key;
  wire [KEY_W-1:0] of_key;
  wire tp_first;
  wire sn_first;
  wire of_first;
  wire proto_several;

  // Delay the protocol events of the snoop engine and the offer table by one cycle
  // The grant table's events pass the tag pipeline's error register and arrive one cycle after
  // theirs. Aligned, the stray messages of one slice edge cycle meet here whichever unit found
  // them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_late_valid <= 1'b0;
      sn_late_more  <= 1'b0;
      of_late_valid <= 1'b0;
      of_late_more  <= 1'b0;
    end else begin
      sn_late_valid <= sn_err_valid;
      sn_late_more  <= sn_err_more;
      of_late_valid <= of_err_valid;
      of_late_more  <= of_err_more;
    end
  end

  always @(posedge clk) begin
    sn_late_event <= {sn_err_kind, sn_err_addr, sn_err_info};
    of_late_event <= {of_err_kind, of_err_addr, of_err_info};
  end

  // Pass on the protocol event of the lowest core, an SRSP message ahead of a WDAT beat
  // The others of the cycle join it as further events. Ties go to the tag pipeline, then the
  // snoop engine, which only happens for events of different slice edge cycles.
  assign tp_parity = tp_err_kind == KIND_PARITY;
  assign tp_proto = tp_err_valid && !tp_parity;
  assign tp_key = {tp_err_info[INFO_W-1:PINFO_CORE_LSB], tp_err_info[PINFO_WDAT]};
  assign sn_key = {sn_late_event[INFO_W-1:PINFO_CORE_LSB], sn_late_event[PINFO_WDAT]};
  assign of_key = {of_late_event[INFO_W-1:PINFO_CORE_LSB], of_late_event[PINFO_WDAT]};
  assign tp_first = tp_proto && (!sn_late_valid || (tp_key <= sn_key)) &&
      (!of_late_valid || (tp_key <= of_key));
  assign sn_first = sn_late_valid && !tp_first && (!of_late_valid || (sn_key <= of_key));
  assign of_first = of_late_valid && !tp_first && !sn_first;
  assign proto_several = (tp_proto && (sn_late_valid || of_late_valid)) ||
      (sn_late_valid && of_late_valid);

  // Steer each event to the holder of its unit and kind
  assign dc_corr = dc_err_kind == KIND_CORR;
  assign tp_event = {tp_err_kind, tp_err_addr, tp_err_info};
  assign dc_event = {dc_err_kind, dc_err_addr, dc_err_info};

  assign err_in_valid = {
    of_first,
    wb_err_valid,
    dc_err_valid && !dc_corr,
    dc_err_valid && dc_corr,
    sn_first,
    ms_err_valid,
    tp_first,
    tp_err_valid && tp_parity
  };
  assign err_in_event = {
    of_late_event,
    {wb_err_kind, wb_err_addr, wb_err_info},
    dc_event,
    dc_event,
    sn_late_event,
    {ms_err_kind, ms_err_addr, ms_err_info},
    tp_event,
    tp_event
  };

  // Mark protocol events that stand for messages of several cores
  assign err_in_more = {
    (of_late_more || proto_several),
    3'b000,
    (sn_late_more || proto_several),
    1'b0,
    (tp_err_more || proto_several),
    1'b0
  };

  // Mark data errors whose scrub was dropped
  assign err_in_drop = {2'b00, {2{dc_err_info[INFO_SCRUB_DROP]}}, 4'b0000};

  // Send a held data error at once when a dropped scrub would join it without one of its own
  // The dropped-scrub log takes its line from the event that carries it, so a drop may only be
  // counted behind an event that has its own drop.
  genvar g;
  generate
    for (g = 0; g < HOLDERS; g = g + 1) begin : g_force
      assign err_held_drop[g] = err_event[g][INFO_SCRUB_DROP];
      assign err_force[g] = err_held[g] && err_in_valid[g] && err_in_drop[g] && !err_held_drop[g];
    end
  endgenerate

  // Send held events in turn
  isl_rr_arb #(
      .N(HOLDERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (err_held),
      .arb_gnt    (err_turn),
      .arb_advance(~|err_force)
  );

  assign err_pick = (|err_force) ? err_force : err_turn;

  always @* begin
    err_out = {EVENT_W{1'b0}};
    err_out_more = {ERR_MORE_W{1'b0}};
    err_out_drops = {ERR_MORE_W{1'b0}};
    for (h = 0; h < HOLDERS; h = h + 1) begin
      if (err_pick[h]) begin
        err_out = err_out | err_event[h];
        err_out_more = err_out_more | err_more[h*ERR_MORE_W+:ERR_MORE_W];
        err_out_drops = err_out_drops | err_drops[h*ERR_MORE_W+:ERR_MORE_W];
      end
    end
  end

  // Hold the oldest event and count the rest
  // A unit that reports again while its held event waits has the new event counted and sent
  // with the held one, because the logs keep only the first event and count or flag the rest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_held  <= {HOLDERS{1'b0}};
      err_more  <= {HOLDERS * ERR_MORE_W{1'b0}};
      err_drops <= {HOLDERS * ERR_MORE_W{1'b0}};
      for (h = 0; h < HOLDERS; h = h + 1) err_event[h] <= {EVENT_W{1'b0}};
    end else begin
      for (h = 0; h < HOLDERS; h = h + 1) begin
        if (err_in_valid[h] && (!err_held[h] || err_pick[h])) begin
          err_held[h] <= 1'b1;
          err_event[h] <= err_in_event[h*EVENT_W+:EVENT_W];
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= {{(ERR_MORE_W - 1) {1'b0}}, err_in_more[h]};
          err_drops[h*ERR_MORE_W+:ERR_MORE_W] <= {ERR_MORE_W{1'b0}};
        end else if (err_in_valid[h]) begin
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= err_more[h*ERR_MORE_W+:ERR_MORE_W] + MORE_ONE +
              {{(ERR_MORE_W - 1) {1'b0}}, err_in_more[h]};
          err_drops[h*ERR_MORE_W+:ERR_MORE_W] <= err_drops[h*ERR_MORE_W+:ERR_MORE_W] +
              {{(ERR_MORE_W - 1) {1'b0}}, err_in_drop[h]};
        end else if (err_pick[h]) begin
          err_held[h] <= 1'b0;
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= {ERR_MORE_W{1'b0}};
          err_drops[h*ERR_MORE_W+:ERR_MORE_W] <= {ERR_MORE_W{1'b0}};
        end
      end
    end
  end

  // Register the merged event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_err_valid <= 1'b0;
      sl_err_kind  <= {KIND_W{1'b0}};
      sl_err_addr  <= {LINE_W{1'b0}};
      sl_err_info  <= {INFO_W{1'b0}};
      sl_err_more  <= {ERR_MORE_W{1'b0}};
      sl_err_drops <= {ERR_MORE_W{1'b0}};
    end else begin
      sl_err_valid <= |err_held;
      {sl_err_kind, sl_err_addr, sl_err_info} <= err_out;
      sl_err_more <= err_out_more;
      sl_err_drops <= err_out_drops;
    end
  end

endmodule
