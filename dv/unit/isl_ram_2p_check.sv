// Two-port RAM checker instance

module isl_ram_2p_check #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter OPS   = 4000
) (
    input wire clk,
    output reg done,
    output integer passed,
    output integer failed
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg                  wr_en;
  reg     [ADDR_W-1:0] wr_addr;
  reg     [ WIDTH-1:0] wr_data;
  reg                  rd_en;
  reg     [ADDR_W-1:0] rd_addr;
  wire    [ WIDTH-1:0] rd_data;

  reg     [ WIDTH-1:0] model        [0:DEPTH-1];
  reg     [ DEPTH-1:0] written;
  reg                  expect_valid;
  reg     [ WIDTH-1:0] expect_data;
  integer              op;
  integer              wk;
  integer              rk;

  isl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = {ADDR_W{1'b0}};
    rd_addr = {ADDR_W{1'b0}};
    wr_data = {WIDTH{1'b0}};

    for (op = 0; op < OPS; op = op + 1) begin
      // Write and read at random, the read sees old data on a collision
      @(negedge clk);
      wk = (op < DEPTH) ? op : $urandom % DEPTH;
      rk = $urandom % DEPTH;
      wr_en = (op < DEPTH) || (($urandom % 3) != 0);
      wr_addr = wk[ADDR_W-1:0];
      wr_data = random_word(0);
      rd_en = written[rk] && (($urandom % 3) != 0);
      rd_addr = rk[ADDR_W-1:0];

      @(posedge clk);
      expect_valid = rd_en;
      expect_data  = model[rk];
      if (wr_en) begin
        model[wk]   = wr_data;
        written[wk] = 1'b1;
      end

      #1;
      if (expect_valid) begin
        if (rd_data === expect_data) passed = passed + 1;
        else begin
          failed = failed + 1;
          if (failed < 10)
            $error(
                "isl_ram_2p %0dx%0d: address %0d read %h, expected %h",
                DEPTH,
                WIDTH,
                rk,
                rd_data,
                expect_data
            );
        end
      end
    end
    $display("isl_ram_2p %0dx%0d: %0d reads checked, %0d failed", DEPTH, WIDTH, passed + failed,
             failed);
    done = 1'b1;
  end

endmodule
