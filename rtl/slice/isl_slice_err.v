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
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info
);

  parameter P_PA = 40;

  localparam LINE_W = P_PA - 6;
  localparam KIND_W = 3;
  localparam INFO_W = 16;
  localparam EVENT_W = KIND_W + LINE_W + INFO_W;
  localparam SOURCES = 5;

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

  // Merged event to the configuration block
  output reg sl_err_valid;
  output reg [KIND_W-1:0] sl_err_kind;
  output reg [LINE_W-1:0] sl_err_addr;
  output reg [INFO_W-1:0] sl_err_info;

  wire    [        SOURCES-1:0] err_in_valid;
  wire    [SOURCES*EVENT_W-1:0] err_in_event;
  reg     [        SOURCES-1:0] err_held;
  reg     [        EVENT_W-1:0] err_event    [0:SOURCES-1];
  wire    [        SOURCES-1:0] err_pick;
  reg     [        EVENT_W-1:0] err_out;

  integer                       s;

  assign err_in_valid = {wb_err_valid, dc_err_valid, sn_err_valid, ms_err_valid, tp_err_valid};
  assign err_in_event = {
    {wb_err_kind, wb_err_addr, wb_err_info},
    {dc_err_kind, dc_err_addr, dc_err_info},
    {sn_err_kind, sn_err_addr, sn_err_info},
    {ms_err_kind, ms_err_addr, ms_err_info},
    {tp_err_kind, tp_err_addr, tp_err_info}
  };

  // Send held events in turn
  isl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (err_held),
      .arb_gnt    (err_pick),
      .arb_advance(1'b1)
  );

  always @* begin
    err_out = {EVENT_W{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (err_pick[s]) err_out = err_out | err_event[s];
    end
  end

  // Hold one event per source
  // A source that reports again before its last event is sent keeps the
  // older event, as the error logs keep the first one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_held <= {SOURCES{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) err_event[s] <= {EVENT_W{1'b0}};
    end else begin
      for (s = 0; s < SOURCES; s = s + 1) begin
        if (err_in_valid[s] && (!err_held[s] || err_pick[s])) begin
          err_held[s]  <= 1'b1;
          err_event[s] <= err_in_event[s*EVENT_W+:EVENT_W];
        end else if (err_pick[s]) begin
          err_held[s] <= 1'b0;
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
    end else begin
      sl_err_valid <= |err_held;
      {sl_err_kind, sl_err_addr, sl_err_info} <= err_out;
    end
  end

endmodule
