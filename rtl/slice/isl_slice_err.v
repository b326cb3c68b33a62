// Slice error event merge

module isl_slice_err (
    clk,
    rst_n,
    tp_err_valid,
    tp_err_kind,
    tp_err_addr,
    tp_err_info,
    ms_err_valid,
    ms_err_kind,
    ms_err_addr,
    ms_err_info,
    sn_err_valid,
    sn_err_kind,
    sn_err_addr,
    sn_err_info,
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
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info,
    sl_err_more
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
  input wire ms_err_valid;
  input wire [KIND_W-1:0] ms_err_kind;
  input wire [LINE_W-1:0] ms_err_addr;
  input wire [INFO_W-1:0] ms_err_info;
  input wire sn_err_valid;
  input wire [KIND_W-1:0] sn_err_kind;
  input wire [LINE_W-1:0] sn_err_addr;
  input wire [INFO_W-1:0] sn_err_info;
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

  // Merged event to the configuration block
  output reg sl_err_valid;
  output reg [KIND_W-1:0] sl_err_kind;
  output reg [LINE_W-1:0] sl_err_addr;
  output reg [INFO_W-1:0] sl_err_info;
  output reg [ERR_MORE_W-1:0] sl_err_more;

  wire    [           HOLDERS-1:0] err_in_valid;
  wire    [   HOLDERS*EVENT_W-1:0] err_in_event;
  reg     [           HOLDERS-1:0] err_held;
  reg     [           EVENT_W-1:0] err_event    [0:HOLDERS-1];
  reg     [HOLDERS*ERR_MORE_W-1:0] err_more;
  wire    [           HOLDERS-1:0] err_pick;
  reg     [           EVENT_W-1:0] err_out;
  reg     [        ERR_MORE_W-1:0] err_out_more;

  integer                          h;

  wire                             tp_parity;
  wire                             dc_corr;
  wire    [           EVENT_W-1:0] tp_event;
  wire    [           EVENT_W-1:0] dc_event;

  // Steer each event to the holder of its unit and kind
  assign tp_parity = tp_err_kind == KIND_PARITY;
  assign dc_corr = dc_err_kind == KIND_CORR;
  assign tp_event = {tp_err_kind, tp_err_addr, tp_err_info};
  assign dc_event = {dc_err_kind, dc_err_addr, dc_err_info};

  assign err_in_valid = {
    of_err_valid,
    wb_err_valid,
    dc_err_valid && !dc_corr,
    dc_err_valid && dc_corr,
    sn_err_valid,
    ms_err_valid,
    tp_err_valid && !tp_parity,
    tp_err_valid && tp_parity
  };
  assign err_in_event = {
    {of_err_kind, of_err_addr, of_err_info},
    {wb_err_kind, wb_err_addr, wb_err_info},
    dc_event,
    dc_event,
    {sn_err_kind, sn_err_addr, sn_err_info},
    {ms_err_kind, ms_err_addr, ms_err_info},
    tp_event,
    tp_event
  };

  // Send held events in turn
  isl_rr_arb #(
      .N(HOLDERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (err_held),
      .arb_gnt    (err_pick),
      .arb_advance(1'b1)
  );

  always @* begin
    err_out = {EVENT_W{1'b0}};
    err_out_more = {ERR_MORE_W{1'b0}};
    for (h = 0; h < HOLDERS; h = h + 1) begin
      if (err_pick[h]) begin
        err_out = err_out | err_event[h];
        err_out_more = err_out_more | err_more[h*ERR_MORE_W+:ERR_MORE_W];
      end
    end
  end

  // Hold the oldest event and count the rest
  // A unit that reports again while its held event waits has the new event counted and sent
  // with the held one, because the logs keep only the first event and count or flag the rest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_held <= {HOLDERS{1'b0}};
      err_more <= {HOLDERS * ERR_MORE_W{1'b0}};
      for (h = 0; h < HOLDERS; h = h + 1) err_event[h] <= {EVENT_W{1'b0}};
    end else begin
      for (h = 0; h < HOLDERS; h = h + 1) begin
        if (err_in_valid[h] && (!err_held[h] || err_pick[h])) begin
          err_held[h] <= 1'b1;
          err_event[h] <= err_in_event[h*EVENT_W+:EVENT_W];
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= {ERR_MORE_W{1'b0}};
        end else if (err_in_valid[h]) begin
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= err_more[h*ERR_MORE_W+:ERR_MORE_W] + MORE_ONE;
        end else if (err_pick[h]) begin
          err_held[h] <= 1'b0;
          err_more[h*ERR_MORE_W+:ERR_MORE_W] <= {ERR_MORE_W{1'b0}};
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
    end else begin
      sl_err_valid <= |err_held;
      {sl_err_kind, sl_err_addr, sl_err_info} <= err_out;
      sl_err_more <= err_out_more;
    end
  end

endmodule
