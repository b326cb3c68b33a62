// FIFO unit test

module tb_isl_fifo;

  localparam WIDTH = 16;
  localparam DEPTH = 5;
  localparam CYCLES = 20000;

  reg                        clk;
  reg                        rst_n;
  reg                        fifo_push;
  reg  [          WIDTH-1:0] fifo_push_data;
  reg                        fifo_pop;
  wire [          WIDTH-1:0] fifo_pop_data;
  wire                       fifo_full;
  wire                       fifo_empty;
  wire [$clog2(DEPTH+1)-1:0] fifo_count;

  isl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (fifo_push),
      .fifo_push_data(fifo_push_data),
      .fifo_pop      (fifo_pop),
      .fifo_pop_data (fifo_pop_data),
      .fifo_full     (fifo_full),
      .fifo_empty    (fifo_empty),
      .fifo_count    (fifo_count)
  );

  // Reference queue
  reg [WIDTH-1:0] model[0:DEPTH-1];
  integer model_head;
  integer model_count;
  integer errors;
  integer checks;
  integer pushes;
  integer full_pushes;
  integer cycle;
  integer push_bias;
  integer pop_bias;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check_outputs;
    begin
      checks = checks + 1;
      if (fifo_count !== model_count[$clog2(
              DEPTH+1
          )-1:0] || fifo_full !== (model_count == DEPTH) || fifo_empty !== (model_count == 0)) begin
        errors = errors + 1;
        $error("cycle %0d: count %0d full %b empty %b, expected count %0d", cycle, fifo_count,
               fifo_full, fifo_empty, model_count);
      end else if (model_count > 0 && fifo_pop_data !== model[model_head]) begin
        errors = errors + 1;
        $error("cycle %0d: head %h, expected %h", cycle, fifo_pop_data, model[model_head]);
      end
    end
  endtask

  // Drive random traffic in phases of changing fill bias
  initial begin
    errors = 0;
    checks = 0;
    pushes = 0;
    full_pushes = 0;
    model_head = 0;
    model_count = 0;
    fifo_push = 1'b0;
    fifo_pop = 1'b0;
    fifo_push_data = {WIDTH{1'b0}};
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("tb_isl_fifo: %0d cycles, DEPTH %0d", CYCLES, DEPTH);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      push_bias = ((cycle / 500) % 3 == 0) ? 80 : ((cycle / 500) % 3 == 1) ? 50 : 20;
      pop_bias  = 100 - push_bias;

      // Choose legal stimulus from the model
      #1;
      check_outputs();
      fifo_pop = (model_count > 0) && (($urandom % 100) < pop_bias + 10);
      fifo_push = (($urandom % 100) < push_bias + 10) && (model_count < DEPTH || fifo_pop);
      fifo_push_data = $urandom;

      // Update the model at the edge
      @(posedge clk);
      if (fifo_push && model_count == DEPTH) full_pushes = full_pushes + 1;
      if (fifo_pop) begin
        model_head  = (model_head + 1) % DEPTH;
        model_count = model_count - 1;
      end
      if (fifo_push) begin
        model[(model_head+model_count)%DEPTH] = fifo_push_data;
        model_count = model_count + 1;
        pushes = pushes + 1;
      end

      // Reset in mid-traffic once
      if (cycle == CYCLES / 2) begin
        #1 rst_n = 1'b0;
        fifo_push = 1'b0;
        fifo_pop = 1'b0;
        model_head = 0;
        model_count = 0;
        @(posedge clk);
        #1 check_outputs();
        rst_n = 1'b1;
        $display("tb_isl_fifo: reset in mid-traffic at cycle %0d", cycle);
      end
      if (cycle % 5000 == 0)
        $display("tb_isl_fifo: cycle %0d, %0d pushes, %0d errors", cycle, pushes, errors);
    end

    if (full_pushes == 0) begin
      errors = errors + 1;
      $error("push while full and popping was never exercised");
    end
    $display("tb_isl_fifo: %0d pushes, %0d pushes on a full FIFO", pushes, full_pushes);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_fifo: FAIL");
    $display("tb_isl_fifo: PASS");
    $finish;
  end

endmodule
