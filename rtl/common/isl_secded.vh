// SECDED code columns

// Data bit i takes the i-th weight-3 code, then weight-5 codes past 56.
// Check bit j is the unit column (1 << j), so every column has odd weight.
function [7:0] secded_col;
  input integer bit_index;
  integer value;
  integer ones;
  integer seen3;
  integer seen5;
  integer b;
  begin
    secded_col = 8'd0;
    seen3 = 0;
    seen5 = 0;
    for (value = 1; value < 256; value = value + 1) begin
      ones = 0;
      for (b = 0; b < 8; b = b + 1) ones = ones + ((value >> b) & 1);
      if (ones == 3) begin
        if (seen3 == bit_index) secded_col = value[7:0];
        seen3 = seen3 + 1;
      end
      if (ones == 5) begin
        if (seen5 + 56 == bit_index) secded_col = value[7:0];
        seen5 = seen5 + 1;
      end
    end
  end
endfunction

// Gather data bits covered by check bit j
function [63:0] secded_row;
  input [2:0] check_index;
  integer i;
  reg [7:0] col;
  begin
    secded_row = 64'd0;
    for (i = 0; i < 64; i = i + 1) begin
      col = secded_col(i);
      secded_row[i] = col[check_index];
    end
  end
endfunction

// Mark the syndromes of one flipped bit, data or check
function [255:0] secded_single_table;
  input integer unused;
  integer i;
  reg [7:0] col;
  begin
    secded_single_table = 256'd0;
    for (i = 0; i < 64; i = i + 1) begin
      col = secded_col(i);
      secded_single_table[col] = 1'b1;
    end
    for (i = 0; i < 8; i = i + 1) secded_single_table[1<<i] = 1'b1;
  end
endfunction
