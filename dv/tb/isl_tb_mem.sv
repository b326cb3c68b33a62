// AXI4 memory model

// Shared service of the four ports
package isl_tb_mem_pkg;
  import isl_tb_pkg::*;

  // Settings of the shared mode, off after elaboration
  bit mem_shared;
  int unsigned mem_shared_rate = 2048;
  int unsigned mem_shared_fixed = 40;

  // End of the last service, in units of 1/mem_shared_rate of a cycle
  longint unsigned mem_shared_free;

  // Service statistics
  longint unsigned mem_shared_served;
  longint unsigned mem_shared_wait_sum;
  longint unsigned mem_shared_wait_max;

  // Serve a transfer of the given beats in arrival order and return the cycle its service ends.
  // Every beat costs 1,024 units of time, and a cycle is mem_shared_rate units.
  function automatic longint unsigned mem_shared_serve(longint unsigned now, int unsigned beats);
    longint unsigned start;
    longint unsigned wait_cycles;
    start = now * mem_shared_rate;
    if (mem_shared_free > start) start = mem_shared_free;
    mem_shared_free = start + 1024 * beats;
    wait_cycles = (start - now * mem_shared_rate) / mem_shared_rate;
    mem_shared_served++;
    mem_shared_wait_sum += wait_cycles;
    if (wait_cycles > mem_shared_wait_max) mem_shared_wait_max = wait_cycles;
    return (mem_shared_free + mem_shared_rate - 1) / mem_shared_rate;
  endfunction

  function automatic void mem_shared_clear_stats();
    mem_shared_served = 0;
    mem_shared_wait_sum = 0;
    mem_shared_wait_max = 0;
  endfunction

endpackage

module isl_tb_mem
  import isl_tb_pkg::*;
  import isl_tb_mem_pkg::*;
#(
    parameter int SLICE = 0,
    parameter int PA = 40
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  MEM_ID_W-1:0] arid,
    input  logic [        PA-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  MEM_ID_W-1:0] rid,
    output logic [MEM_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  ruser,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  MEM_ID_W-1:0] awid,
    input  logic [        PA-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [MEM_DATA_W-1:0] wdata,
    input  logic [          31:0] wstrb,
    input  logic                  wlast,
    input  logic                  wuser,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  MEM_ID_W-1:0] bid,
    output logic [           1:0] bresp
);

  typedef struct {
    longint t;
    int id;
    addr_t line;
    int first;
    int sent;
    int inj_beat;
    bit [1:0] inj_resp;
  } rd_t;

  typedef struct {
    int id;
    addr_t line;
  } aw_t;

  typedef struct {
    beat_t data;
    bit psn;
    bit last;
  } w_t;

  typedef struct {
    longint t;
    int id;
    addr_t line;
  } b_t;

  rd_t rd_q[$];
  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int wr_open[addr_t];
  int cur_rd;
  int cur_b;
  isl_rng rng;

  function automatic int unsigned rnd(int unsigned n);
    if (n == 0) return 0;
    return rng.below(n);
  endfunction

  // Count the latency from the AR handshake to the first R handshake
  // A read is put on R in the cycle after it is due, so it is due one cycle early.
  function automatic longint latency();
    if (mem_shared) return mem_shared_serve(cycle, 2) + mem_shared_fixed - 1;
    if (mem_lat_max <= mem_lat_min) return cycle + mem_lat_min - 1;
    return cycle + mem_lat_min - 1 + rnd(mem_lat_max - mem_lat_min + 1);
  endfunction

  // Choose the next read: oldest of its ID, ready, random among IDs
  function automatic int pick_read();
    int cand[$];
    for (int i = 0; i < rd_q.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older = 1;
      if (!older && rd_q[i].t <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return mem_reorder ? cand[rnd(cand.size())] : cand[0];
  endfunction

  function automatic int pick_b();
    int cand[$];
    for (int i = 0; i < b_q.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1;
      if (!older && b_q[i].t <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return mem_reorder ? cand[rnd(cand.size())] : cand[0];
  endfunction

  // Put one beat of the current read on R
  function automatic void drive_beat();
    rd_t r;
    int beat;
    addr_t ba;
    r = rd_q[cur_rd];
    beat = r.first ^ r.sent;
    ba = r.line * 2 + beat;
    rvalid <= 1'b1;
    rid <= MEM_ID_W'(r.id);
    rdata <= mem_read(ba);
    ruser <= mem_read_psn(ba);
    rresp <= (r.inj_beat == r.sent) ? r.inj_resp : AXI_RESP_OKAY;
    rlast <= (r.sent == 1);
  endfunction

  // Take a finished write
  function automatic void take_write();
    aw_t a;
    w_t w0;
    w_t w1;
    line_t v;
    b_t b;
    a  = aw_q.pop_front();
    w0 = w_q.pop_front();
    w1 = w_q.pop_front();
    check(!w0.last && w1.last, $sformatf(
          "memory %0d line %h: WLAST not on the second beat", SLICE, a.line));
    v = {w1.data, w0.data};
    ref_model.mem_write(a.line, v, {w1.psn, w0.psn});
    mem_img[a.line*2]   = w0.data;
    mem_img[a.line*2+1] = w1.data;
    mem_psn[a.line*2]   = w0.psn;
    mem_psn[a.line*2+1] = w1.psn;
    mem_writes[SLICE]++;
    mem_line_writes[a.line] = mem_line_writes.exists(a.line) ? mem_line_writes[a.line] + 1 : 1;
    b.t = (mem_shared ? mem_shared_serve(cycle, 2) : cycle) + mem_b_lat;
    b.id = a.id;
    b.line = a.line;
    b_q.push_back(b);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_open.delete();
      mem_shared_free = 0;
      cur_rd = -1;
      cur_b = -1;
      rng = new(rng_seed(200 + SLICE));
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ruser <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin

      // Accept read addresses
      if (arvalid && arready) begin
        rd_t   r;
        addr_t l;
        l = addr_t'(araddr) >> 6;
        check(arlen == 1 && arsize == 5 && arburst == AXI_BURST_WRAP && araddr[4:0] == 0, $sformatf(
              "memory %0d: AR len %0d size %0d burst %0d addr %h",
              SLICE,
              arlen,
              arsize,
              arburst,
              araddr
              ));
        check(slice_of(l) == SLICE, $sformatf(
              "memory %0d: read of line %h homed elsewhere", SLICE, l));
        check(!wr_open.exists(l), $sformatf(
              "memory %0d: read of line %h overtakes its write", SLICE, l));
        r.t = latency();
        r.id = int'(arid);
        r.line = l;
        r.first = int'(araddr[5]);
        r.sent = 0;
        r.inj_beat = -1;
        r.inj_resp = AXI_RESP_OKAY;
        for (int i = 0; i < mem_inj_q.size(); i++) begin
          if (mem_inj_q[i].line == l) begin
            r.inj_beat = mem_inj_q[i].r_beat;
            r.inj_resp = mem_inj_q[i].resp;
            mem_inj_q.delete(i);
            break;
          end
        end
        rd_q.push_back(r);
        mem_reads[SLICE]++;
        ar_cycle[l] = cycle;
      end

      // Retire R beats
      if (rvalid && rready) begin
        int beat;
        beat = rd_q[cur_rd].first ^ rd_q[cur_rd].sent;
        if (rd_q[cur_rd].sent == 0) r_first_cycle[rd_q[cur_rd].line] = cycle;
        r_beat_cycle[rd_q[cur_rd].line*2+beat] = cycle;
        ref_model.fill_beat(rd_q[cur_rd].line, beat, mem_read_psn(rd_q[cur_rd].line * 2 + beat
                            ) || (rd_q[cur_rd].inj_beat == rd_q[cur_rd].sent &&
                                  (rd_q[cur_rd].inj_resp == AXI_RESP_SLVERR ||
                                   rd_q[cur_rd].sent != 0)));
        mem_r_beats[SLICE]++;
        rd_q[cur_rd].sent++;
        if (rd_q[cur_rd].sent == 2) begin
          rd_q.delete(cur_rd);
          cur_rd = -1;
          rvalid <= 1'b0;
        end else if (mem_interleave && rnd(2) == 0) begin
          cur_rd = -1;
          rvalid <= 1'b0;
        end else if (mem_pause[SLICE]) begin
          rvalid <= 1'b0;
        end else begin
          drive_beat();
        end
      end

      // Start a read, or resume a burst stopped by a pause
      if (!rvalid || (rvalid && rready && cur_rd < 0)) begin
        if (cur_rd < 0 && !mem_hold && !mem_pause[SLICE]) begin
          cur_rd = pick_read();
          if (cur_rd >= 0) drive_beat();
        end else if (cur_rd >= 0 && !rvalid && !mem_pause[SLICE]) begin
          drive_beat();
        end
      end

      // Accept write addresses and data
      if (awvalid && awready) begin
        aw_t a;
        a.id   = int'(awid);
        a.line = addr_t'(awaddr) >> 6;
        check(awlen == 1 && awsize == 5 && awburst == AXI_BURST_INCR && awaddr[5:0] == 0, $sformatf(
              "memory %0d: AW len %0d size %0d burst %0d addr %h",
              SLICE,
              awlen,
              awsize,
              awburst,
              awaddr
              ));
        check(slice_of(a.line) == SLICE, $sformatf(
              "memory %0d: write of line %h homed elsewhere", SLICE, a.line));
        check(!wr_open.exists(a.line), $sformatf(
              "memory %0d: second write to line %h before B", SLICE, a.line));
        wr_open[a.line] = wr_open.exists(a.line) ? wr_open[a.line] + 1 : 1;
        aw_q.push_back(a);
      end
      if (wvalid && wready) begin
        w_t w;
        w.data = wdata;
        w.psn  = wuser;
        w.last = wlast;
        check(wstrb == '1, $sformatf("memory %0d: partial WSTRB %h", SLICE, wstrb));
        w_q.push_back(w);
      end
      if (aw_q.size() != 0 && w_q.size() >= 2) take_write();

      // Return write responses
      if (bvalid && bready) begin
        addr_t l;
        l = b_q[cur_b].line;
        if (wr_open[l] == 1) wr_open.delete(l);
        else wr_open[l]--;
        b_q.delete(cur_b);
        cur_b = -1;
        bvalid <= 1'b0;
      end
      if (cur_b < 0) begin
        cur_b = pick_b();
        if (cur_b >= 0) begin
          bvalid <= 1'b1;
          bid <= MEM_ID_W'(b_q[cur_b].id);
          bresp <= AXI_RESP_OKAY;
          if (mem_b_err != 0) begin
            bresp <= AXI_RESP_SLVERR;
            mem_b_err--;
          end
        end
      end

      // Count reads waiting at the memory
      mem_open_sum[SLICE] += rd_q.size();

      // Randomize the ready signals
      arready <= (rnd(100) < mem_ready_pct);
      awready <= (rnd(100) < mem_ready_pct);
      wready  <= (rnd(100) < mem_ready_pct);
    end
  end

endmodule
