// Stash port checker

module isl_stash_sva #(
    parameter P_CORES  = 8,
    parameter P_SLICES = 4,
    parameter P_PA     = 40,
    parameter TAG_W    = 12,
    parameter L2_BIT   = 5,
    parameter CORE_LSB = 6,
    parameter PART_LSB = 9,
    parameter CORE_W   = 3,
    parameter PART_W   = 3
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_awvalid,
    input wire                         s_awready,
    input wire [                  3:0] s_awid,
    input wire [             P_PA-1:0] s_awaddr,
    input wire [                  7:0] s_awlen,
    input wire [                  2:0] s_awsize,
    input wire [                  1:0] s_awburst,
    input wire [                  7:0] s_awuser,
    input wire                         s_wvalid,
    input wire                         s_wready,
    input wire [                511:0] s_wdata,
    input wire [                 63:0] s_wstrb,
    input wire                         s_wlast,
    input wire                         s_bvalid,
    input wire                         s_bready,
    input wire [                  3:0] s_bid,
    input wire [                  1:0] s_bresp,
    input wire [         P_SLICES-1:0] st_sw_valid,
    input wire [         P_SLICES-1:0] st_sw_ready,
    input wire [P_SLICES*(P_PA-6)-1:0] st_sw_addr,
    input wire [     P_SLICES*512-1:0] st_sw_data,
    input wire [      P_SLICES*64-1:0] st_sw_mask,
    input wire [  P_SLICES*PART_W-1:0] st_sw_part,
    input wire [   P_SLICES*TAG_W-1:0] st_sw_tag,
    input wire                         ag_active,
    input wire                         ag_last
);

  genvar s;

  // Skip the first sampled edge
  // Flops whose reset was already low at power-up take it only at the first clock edge in
  // simulation, so their values before that edge are not the design's.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Check ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> !s_awready && !s_wready && !s_bvalid &&
      (st_sw_valid == '0))
  else $error("isl_stash: transfer offered during reset");

  // Check AW from the master
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_awvalid && !s_awready |=> s_awvalid &&
      $stable(
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser}
  ))
  else $error("isl_stash: AW changed before AWREADY");

  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_awvalid |-> s_awsize <= 3'd6 &&
      s_awburst != 2'd3 && (s_awburst != 2'd2 ||
      ((s_awlen == 8'd1 || s_awlen == 8'd3 || s_awlen == 8'd7 || s_awlen == 8'd15) &&
      ((s_awaddr & ((40'd1 << s_awsize) - 40'd1)) == 0))))
  else $error("isl_stash: illegal AW burst");

  // Check W from the master
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_wvalid && !s_wready |=> s_wvalid &&
      $stable(
      {s_wdata, s_wstrb, s_wlast}
  ))
  else $error("isl_stash: W changed before WREADY");

  a_wlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s_wvalid && s_wready |-> s_wlast == ag_last)
  else $error("isl_stash: WLAST disagrees with AWLEN");

  a_wready_needs_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_wready |-> ag_active)
  else $error("isl_stash: WREADY without a burst");

  // Check B to the master
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid && !s_bready |=> s_bvalid &&
      $stable(
      {s_bid, s_bresp}
  ))
  else $error("isl_stash: B changed before BREADY");

  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid |-> s_bresp == 2'b00 ||
      s_bresp == 2'b10)
  else $error("isl_stash: B response other than OKAY or SLVERR");

  // Check line writes to the slices
  generate
    for (s = 0; s < P_SLICES; s = s + 1) begin : g_slice
      a_sw_hold :
      assert property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] && !st_sw_ready[s] |=>
          st_sw_valid[s] && $stable(
          {st_sw_addr[s*(P_PA-6)+:(P_PA-6)], st_sw_data[s*512+:512],
          st_sw_mask[s*64+:64], st_sw_tag[s*TAG_W+:TAG_W]}
      ))
      else $error("isl_stash: line write changed before ready");

      a_sw_mask :
      assert property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] |->
          st_sw_mask[s*64+:64] != 64'd0)
      else $error("isl_stash: line write with an empty mask");

      // Check the stash hint in the line tag
      a_sw_hint_core :
      assert property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] &&
          st_sw_tag[s*TAG_W+L2_BIT] |-> st_sw_tag[s*TAG_W+CORE_LSB+:CORE_W] < P_CORES)
      else $error("isl_stash: L2 stash hint names a core beyond the block");

      a_sw_no_hint_core :
      assert property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] &&
          !st_sw_tag[s*TAG_W+L2_BIT] |-> st_sw_tag[s*TAG_W+CORE_LSB+:CORE_W] == '0)
      else $error("isl_stash: core field set in a line tag without the L2 stash hint");

      a_sw_tag_part :
      assert property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] |->
          st_sw_tag[s*TAG_W+PART_LSB+:PART_W] == st_sw_part[s*PART_W+:PART_W])
      else $error("isl_stash: partition of the line tag differs from the line write");

      c_sw_stall :
      cover property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] && !st_sw_ready[s]);

      c_sw_hint :
      cover property (@(posedge clk) disable iff (!rst_n) st_sw_valid[s] &&
          st_sw_tag[s*TAG_W+L2_BIT]);
    end
  endgenerate

  c_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_bvalid && !s_bready);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) s_wvalid && s_wready ##1 s_wvalid && s_wready);

endmodule

bind isl_stash isl_stash_sva #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_PA    (P_PA),
    .TAG_W   (STASH_TAG_W),
    .L2_BIT  (STAG_L2),
    .CORE_LSB(STAG_CORE_LSB),
    .PART_LSB(STAG_PART_LSB),
    .CORE_W  (STASH_CORE_W),
    .PART_W  (PART_W)
) u_isl_stash_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_awvalid  (s_awvalid),
    .s_awready  (s_awready),
    .s_awid     (s_awid),
    .s_awaddr   (s_awaddr),
    .s_awlen    (s_awlen),
    .s_awsize   (s_awsize),
    .s_awburst  (s_awburst),
    .s_awuser   (s_awuser),
    .s_wvalid   (s_wvalid),
    .s_wready   (s_wready),
    .s_wdata    (s_wdata),
    .s_wstrb    (s_wstrb),
    .s_wlast    (s_wlast),
    .s_bvalid   (s_bvalid),
    .s_bready   (s_bready),
    .s_bid      (s_bid),
    .s_bresp    (s_bresp),
    .st_sw_valid(st_sw_valid),
    .st_sw_ready(st_sw_ready),
    .st_sw_addr (st_sw_addr),
    .st_sw_data (st_sw_data),
    .st_sw_mask (st_sw_mask),
    .st_sw_part (st_sw_part),
    .st_sw_tag  (st_sw_tag),
    .ag_active  (ag_active),
    .ag_last    (ag_last)
);
