// Slice hash

module isl_slice_hash #(
    parameter P_SLICES = 4,
    parameter P_PA = 40
) (
    input wire [P_PA-7:0] hash_line,
    output reg [((P_SLICES > 1) ? $clog2(P_SLICES) : 1)-1:0] hash_slice
);

  localparam LINE_W = P_PA - 6;
  localparam SLICE_W = (P_SLICES > 1) ? $clog2(P_SLICES) : 1;
  localparam GROUPS = (LINE_W + SLICE_W - 1) / SLICE_W;
  localparam PAD_W = GROUPS * SLICE_W;

  reg [PAD_W-1:0] hash_padded;

  integer g;

  // Fold address groups by XOR
  always @* begin
    hash_padded = {PAD_W{1'b0}};
    hash_padded[LINE_W-1:0] = hash_line;
    hash_slice = {SLICE_W{1'b0}};
    if (P_SLICES > 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        hash_slice = hash_slice ^ hash_padded[g*SLICE_W+:SLICE_W];
      end
    end
  end

endmodule
