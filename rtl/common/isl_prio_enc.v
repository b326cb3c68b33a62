// Priority encoder, lowest index first

module isl_prio_enc #(
    parameter N = 8
) (
    input  wire [                        N-1:0] pe_vec,
    output wire                                 pe_any,
    output reg  [((N > 1) ? $clog2(N) : 1)-1:0] pe_idx,
    output wire [                        N-1:0] pe_onehot
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam [N-1:0] ONE = 1;

  integer i;

  // Isolate lowest set bit
  assign pe_onehot = pe_vec & (~pe_vec + ONE);
  assign pe_any = |pe_vec;

  // Encode one-hot as an OR tree
  always @* begin
    pe_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (pe_onehot[i]) pe_idx = pe_idx | i[IDX_W-1:0];
    end
  end

endmodule
