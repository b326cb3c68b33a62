// Data array controller checkers

module isl_data_ctl_sva #(
    parameter P_PA   = 40,
    parameter LINE_W = P_PA - 6,
    parameter SET_W  = 11,
    parameter BANK_W = 2,
    parameter BANKS  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tp_dc_valid,
    input logic [       2:0] tp_dc_op,
    input logic [ SET_W-1:0] tp_dc_set,
    input logic [ BANKS-1:0] dc_ram_en,
    input logic [ BANKS-1:0] dc_ram_we,
    input logic              dc_valid_d1,
    input logic [BANK_W-1:0] dc_bank_d1,
    input logic              dc_valid_d3,
    input logic [       2:0] dc_op_d3,
    input logic [BANK_W-1:0] dc_bank_d3,
    input logic              dc_sc_valid,
    input logic              fe_sc_ready,
    input logic [LINE_W-1:0] dc_sc_addr,
    input logic [     511:0] dc_sc_data,
    input logic [       1:0] dc_sc_poison,
    input logic              sc_a_valid,
    input logic              sc_b_valid,
    input logic              dc_rs_valid,
    input logic              dc_wb_valid
);

  localparam [2:0] DC_RD = 3'd0;
  localparam [2:0] DC_RD_WB = 3'd1;
  localparam [2:0] DC_WR = 3'd2;
  localparam [2:0] DC_RD_WB_WR = 3'd3;
  localparam [2:0] DC_MERGE = 3'd4;

  // Cycles each bank stays busy, counted from the command
  logic [2:0] busy_left[BANKS];
  logic [2:0] cmd_cycles;
  logic [BANK_W-1:0] cmd_bank;

  assign cmd_bank = tp_dc_set[BANK_W-1:0];
  always_comb begin
    case (tp_dc_op)
      DC_RD_WB_WR: cmd_cycles = 3'd4;
      DC_MERGE: cmd_cycles = 3'd5;
      default: cmd_cycles = 3'd2;
    endcase
  end

  // Track bank occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) busy_left[b] <= 3'd0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (tp_dc_valid && (cmd_bank == b)) busy_left[b] <= cmd_cycles - 3'd1;
        else if (busy_left[b] != 3'd0) busy_left[b] <= busy_left[b] - 3'd1;
      end
    end
  end

  // Check commands
  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tp_dc_valid |-> tp_dc_op <= DC_MERGE)
  else $error("isl_data_ctl: unknown command %0d", tp_dc_op);

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_dc_valid |-> busy_left[cmd_bank] == 3'd0)
  else $error("isl_data_ctl: command to bank %0d while it is busy", cmd_bank);

  // Stage of the second pass of a merge
  logic merge_d4;
  logic [BANK_W-1:0] merge_bank_d4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_d4 <= 1'b0;
    else merge_d4 <= dc_valid_d3 && (dc_op_d3 == DC_MERGE);
  end

  always_ff @(posedge clk) merge_bank_d4 <= dc_bank_d3;

  // Check one access per bank and cycle
  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $countones(
          {dc_valid_d1 && (dc_bank_d1 == b),
                      dc_valid_d3 && (dc_op_d3 == DC_RD_WB_WR) && (dc_bank_d3 == b),
                      merge_d4 && (merge_bank_d4 == b)}
      ) <= 1)
      else $error("isl_data_ctl: two accesses to bank %0d in one cycle", b);
    end
  endgenerate

  // Check that each stage reaches its bank port, and nothing else does
  a_port_d1 :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid_d1 |-> dc_ram_en[dc_bank_d1])
  else $error("isl_data_ctl: D1 access missing at bank %0d", dc_bank_d1);

  a_port_d3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_valid_d3 && (dc_op_d3 == DC_RD_WB_WR) |-> dc_ram_en[dc_bank_d3] && dc_ram_we[dc_bank_d3])
  else $error("isl_data_ctl: D3 write missing at bank %0d", dc_bank_d3);

  a_port_d4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_d4 |-> dc_ram_en[merge_bank_d4] && dc_ram_we[merge_bank_d4])
  else $error("isl_data_ctl: merge write missing at bank %0d", merge_bank_d4);

  a_port_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      dc_ram_en
  ) == dc_valid_d1 + (dc_valid_d3 && (dc_op_d3 == DC_RD_WB_WR)) + merge_d4)
  else $error("isl_data_ctl: bank enables %b match no access", dc_ram_en);

  // Check scrub handshake and queue order
  a_scrub_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_sc_valid && !fe_sc_ready |=> dc_sc_valid &&
      $stable(
      {dc_sc_addr, dc_sc_data, dc_sc_poison}
  ))
  else $error("isl_data_ctl: scrub op changed before it was taken");

  a_scrub_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_b_valid |-> sc_a_valid)
  else $error("isl_data_ctl: second scrub slot used with the first empty");

  a_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n) !(dc_rs_valid && dc_wb_valid))
  else $error("isl_data_ctl: read data sent to two consumers");

  c_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) dc_sc_valid && fe_sc_ready);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merge_d4);

endmodule

bind isl_data_ctl isl_data_ctl_sva #(
    .P_PA  (P_PA),
    .SET_W (SET_W),
    .BANK_W(BANK_W),
    .BANKS (BANKS)
) u_data_ctl_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tp_dc_valid (tp_dc_valid),
    .tp_dc_op    (tp_dc_op),
    .tp_dc_set   (tp_dc_set),
    .dc_ram_en   (dc_ram_en),
    .dc_ram_we   (dc_ram_we),
    .dc_valid_d1 (dc_valid_d1),
    .dc_bank_d1  (dc_bank_d1),
    .dc_valid_d3 (dc_valid_d3),
    .dc_op_d3    (dc_op_d3),
    .dc_bank_d3  (dc_bank_d3),
    .dc_sc_valid (dc_sc_valid),
    .fe_sc_ready (fe_sc_ready),
    .dc_sc_addr  (dc_sc_addr),
    .dc_sc_data  (dc_sc_data),
    .dc_sc_poison(dc_sc_poison),
    .sc_a_valid  (sc_a_valid),
    .sc_b_valid  (sc_b_valid),
    .dc_rs_valid (dc_rs_valid),
    .dc_wb_valid (dc_wb_valid)
);
