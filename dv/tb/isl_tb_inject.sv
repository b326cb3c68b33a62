// RAM probes for error injection

package isl_tb_inject_pkg;

  localparam int PROBE_BITS = 2048;
  typedef bit [PROBE_BITS-1:0] ram_word_t;

  // One RAM instance of the design, reached through its behavioural model
  virtual class isl_ram_probe;
    string path;
    int unsigned depth;
    int unsigned width;

    pure virtual function ram_word_t peek(int unsigned index);
    pure virtual function void poke(int unsigned index, ram_word_t value);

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
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) ();

  function automatic ram_word_t read_word(int unsigned index);
    ram_word_t w;
    w = '0;
    w[WIDTH-1:0] = isl_ram_sp.ram_mem[index];
    return w;
  endfunction

  function automatic void write_word(int unsigned index, ram_word_t value);
    isl_ram_sp.ram_mem[index] = value[WIDTH-1:0];
  endfunction

  class sp_probe extends isl_ram_probe;
    function ram_word_t peek(int unsigned index);
      return read_word(index);
    endfunction

    function void poke(int unsigned index, ram_word_t value);
      write_word(index, value);
    endfunction
  endclass

  initial begin
    sp_probe p;
    p = new();
    p.path = $sformatf("%m");
    p.depth = DEPTH;
    p.width = WIDTH;
    ram_probes.push_back(p);
  end

endmodule

// Bound into every two-port RAM model
module isl_tb_ram_2p_probe
  import isl_tb_inject_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) ();

  function automatic ram_word_t read_word(int unsigned index);
    ram_word_t w;
    w = '0;
    w[WIDTH-1:0] = isl_ram_2p.ram_mem[index];
    return w;
  endfunction

  function automatic void write_word(int unsigned index, ram_word_t value);
    isl_ram_2p.ram_mem[index] = value[WIDTH-1:0];
  endfunction

  class tp_probe extends isl_ram_probe;
    function ram_word_t peek(int unsigned index);
      return read_word(index);
    endfunction

    function void poke(int unsigned index, ram_word_t value);
      write_word(index, value);
    endfunction
  endclass

  initial begin
    tp_probe p;
    p = new();
    p.path = $sformatf("%m");
    p.depth = DEPTH;
    p.width = WIDTH;
    ram_probes.push_back(p);
  end

endmodule

bind isl_ram_sp isl_tb_ram_sp_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_inject_probe ();

bind isl_ram_2p isl_tb_ram_2p_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_inject_probe ();
