// RAM probes for error injection

package isl_tb_inject_pkg;

  localparam int PROBE_BITS = 2048;
  typedef bit [PROBE_BITS-1:0] ram_word_t;

  // One RAM instance of the design. The probe keeps a copy of the array, written from the RAM's
  // write port, and hands every poke to its bound module. Verilator resolves a hierarchical
  // reference in a class method to one instance for all, so no method reaches the RAM itself.
  class isl_ram_probe;
    string path;
    int unsigned depth;
    int unsigned width;
    ram_word_t mem[];
    int unsigned poke_index[$];
    event poked;

    function ram_word_t peek(int unsigned index);
      return mem[index];
    endfunction

    // Write a word now in the copy, and in the RAM before the next clock edge
    function void poke(int unsigned index, ram_word_t value);
      mem[index] = value;
      poke_index.push_back(index);
      ->poked;
    endfunction

    // Flip one bit of a word in place
    function void flip(int unsigned index, int unsigned bit_index);
      ram_word_t w;
      w = peek(index);
      w[bit_index] = ~w[bit_index];
      poke(index, w);
    endfunction
  endclass

  isl_ram_probe ram_probes[$];

  // Probes whose path contains every given word
  function automatic void find_probes(string words[$], output isl_ram_probe found[$]);
    found.delete();
    foreach (ram_probes[i]) begin
      bit all;
      all = 1;
      foreach (words[k]) if (!has_word(ram_probes[i].path, words[k])) all = 0;
      if (all) found.push_back(ram_probes[i]);
    end
  endfunction

  function automatic bit has_word(string text, string word);
    if (word.len() > text.len()) return 0;
    for (int i = 0; i + word.len() <= text.len(); i++)
    if (text.substr(i, i + word.len() - 1) == word) return 1;
    return 0;
  endfunction

endpackage

// Bound into every single-port RAM model
module isl_tb_ram_sp_probe
  import isl_tb_inject_pkg::*;
#(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [ WIDTH-1:0] ram_wdata
);

  isl_ram_probe probe;

  // Register, copy the array, then carry pokes into it
  initial begin
    probe = new();
    probe.path = $sformatf("%m");
    probe.depth = DEPTH;
    probe.width = WIDTH;
    probe.mem = new[DEPTH];
    for (int i = 0; i < DEPTH; i++) probe.mem[i] = ram_word_t'(isl_ram_sp.ram_mem[i]);
    ram_probes.push_back(probe);
    forever begin
      @(probe.poked);
      while (probe.poke_index.size() != 0) begin
        isl_ram_sp.ram_mem[probe.poke_index[0]] = probe.mem[probe.poke_index[0]][WIDTH-1:0];
        void'(probe.poke_index.pop_front());
      end
    end
  end

  // Follow writes
  always @(posedge clk) begin
    if (probe != null && ram_en && ram_we) probe.mem[ram_addr] = ram_word_t'(ram_wdata);
  end

endmodule

// Bound into every two-port RAM model
module isl_tb_ram_2p_probe
  import isl_tb_inject_pkg::*;
#(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data
);

  isl_ram_probe probe;

  // Register, copy the array, then carry pokes into it
  initial begin
    probe = new();
    probe.path = $sformatf("%m");
    probe.depth = DEPTH;
    probe.width = WIDTH;
    probe.mem = new[DEPTH];
    for (int i = 0; i < DEPTH; i++) probe.mem[i] = ram_word_t'(isl_ram_2p.ram_mem[i]);
    ram_probes.push_back(probe);
    forever begin
      @(probe.poked);
      while (probe.poke_index.size() != 0) begin
        isl_ram_2p.ram_mem[probe.poke_index[0]] = probe.mem[probe.poke_index[0]][WIDTH-1:0];
        void'(probe.poke_index.pop_front());
      end
    end
  end

  // Follow writes
  always @(posedge clk) begin
    if (probe != null && wr_en) probe.mem[wr_addr] = ram_word_t'(wr_data);
  end

endmodule

bind isl_ram_sp isl_tb_ram_sp_probe #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W((DEPTH > 1) ? $clog2(DEPTH) : 1)
) u_inject_probe (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata)
);

bind isl_ram_2p isl_tb_ram_2p_probe #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W((DEPTH > 1) ? $clog2(DEPTH) : 1)
) u_inject_probe (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
