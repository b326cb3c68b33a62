// Front end bank and set check

module isl_fe_bank_chk #(
    parameter SET_BITS = 11
) (
    input  wire [  SET_BITS-1:0] chk_set,
    input  wire [           3:0] chk_hist_valid,
    input  wire [4*SET_BITS-1:0] chk_hist_set,
    input  wire [           3:0] chk_hist_stash,
    output reg                   chk_block
);

  localparam BANK_BITS = 2;
  localparam DEPTH = 4;

  reg     [ SET_BITS-1:0] hist_set;
  reg     [BANK_BITS-1:0] hist_bank;
  reg                     same_set;
  reg                     same_bank;

  integer                 k;

  // Compare against the ops in P1 to P4
  // Entry k holds the op issued k+1 cycles earlier. The data bank of entry 0
  // and the tag bank of entry 3 are blocked, a stash op blocks its bank for
  // every entry, and a held set is blocked for every entry.
  always @* begin
    chk_block = 1'b0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      hist_set  = chk_hist_set[k*SET_BITS+:SET_BITS];
      hist_bank = hist_set[BANK_BITS-1:0];
      same_set  = (hist_set == chk_set);
      same_bank = (hist_bank == chk_set[BANK_BITS-1:0]);
      if (chk_hist_valid[k]) begin
        if (same_set) chk_block = 1'b1;
        if (same_bank && (k == 0 || k == DEPTH - 1 || chk_hist_stash[k])) chk_block = 1'b1;
      end
    end
  end

endmodule
