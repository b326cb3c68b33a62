// Single-port RAM checker instance

module isl_ram_sp_check #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter OPS   = 4000
) (
    input wire clk,
    output reg done,
    output integer passed,
    output integer failed
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg                  ram_en;
  reg                  ram_we;
  reg     [ADDR_W-1:0] ram_addr;
  reg     [ WIDTH-1:0] ram_wdata;
  wire    [ WIDTH-1:0] ram_rdata;

  reg     [ WIDTH-1:0] model        [0:DEPTH-1];
  reg     [ DEPTH-1:0] written;
  reg                  expect_valid;
  reg     [ WIDTH-1:0] expect_data;
  integer              op;
  integer              k;

  isl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  function automatic [WIDTH-1:0] random_word;
    input integer unused;
    integer w;
    begin
      random_word = {WIDTH{1'b0}};
      for (w = 0; w < WIDTH; w = w + 32) random_word = (random_word << 32) | $urandom;
    end
  endfunction

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    written = {DEPTH{1'b0}};
    expect_valid = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {ADDR_W{1'b0}};
    ram_wdata = {WIDTH{1'b0}};

    for (op = 0; op < OPS; op = op + 1) begin
      // Drive one random access, reads only of written words
      @(negedge clk);
      ram_en = ($urandom % 4) != 0;
      k = (op < DEPTH) ? op : $urandom % DEPTH;
      ram_addr = k[ADDR_W-1:0];
      ram_we = !written[k] || (($urandom % 2) == 0);
      ram_wdata = random_word(0);

      @(posedge clk);
      if (ram_en && ram_we) begin
        model[k]   = ram_wdata;
        written[k] = 1'b1;
      end
      expect_valid = ram_en && !ram_we;
      expect_data  = model[k];

      // Compare one cycle after the read
      #1;
      if (expect_valid) begin
        if (ram_rdata === expect_data) passed = passed + 1;
        else begin
          failed = failed + 1;
          if (failed < 10)
            $error(
                "isl_ram_sp %0dx%0d: address %0d read %h, expected %h",
                DEPTH,
                WIDTH,
                k,
                ram_rdata,
                expect_data
            );
        end
      end
    end
    $display("isl_ram_sp %0dx%0d: %0d reads checked, %0d failed", DEPTH, WIDTH, passed + failed,
             failed);
    done = 1'b1;
  end

endmodule
