// Packet engine model

module isl_tb_stash
  import isl_tb_pkg::*;
#(
    parameter int PA = 40
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    s_awvalid,
    input  logic                    s_awready,
    output logic [  STASH_ID_W-1:0] s_awid,
    output logic [          PA-1:0] s_awaddr,
    output logic [             7:0] s_awlen,
    output logic [             2:0] s_awsize,
    output logic [             1:0] s_awburst,
    output logic [STASH_USER_W-1:0] s_awuser,
    output logic                    s_wvalid,
    input  logic                    s_wready,
    output logic [STASH_DATA_W-1:0] s_wdata,
    output logic [STASH_STRB_W-1:0] s_wstrb,
    output logic                    s_wlast,
    input  logic                    s_bvalid,
    output logic                    s_bready,
    input  logic [  STASH_ID_W-1:0] s_bid,
    input  logic [             1:0] s_bresp
);

  isl_stash_txn aw_cur;
  isl_stash_txn w_q[$];
  isl_stash_txn open_q[$];
  int w_beat;
  isl_rng rng;

  // A hint names an L2 only below the core count
  function automatic bit l2s_hint_valid(bit [STASH_USER_W-1:0] user);
    return user[AWUSER_L2] && user[AWUSER_CORE_LSB+:STASH_CORE_W] < tb_cores;
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    if (n == 0) return 0;
    return rng.below(n);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_cur = null;
      w_q.delete();
      open_q.delete();
      w_beat = 0;
      rng = new(rng_seed(300));
      stash_outstanding = 0;
      stash_lines.delete();
      l2s_hinted.delete();
      s_awvalid <= 1'b0;
      s_awid <= '0;
      s_awaddr <= '0;
      s_awlen <= '0;
      s_awsize <= '0;
      s_awburst <= '0;
      s_awuser <= '0;
      s_wvalid <= 1'b0;
      s_wdata <= '0;
      s_wstrb <= '0;
      s_wlast <= 1'b0;
      s_bready <= 1'b0;
    end else begin

      // Finish the address handshake
      if (s_awvalid && s_awready) begin
        aw_cur.t_aw = cycle;
        if (!stash_w_early) w_q.push_back(aw_cur);
        open_q.push_back(aw_cur);
        aw_cur = null;
        s_awvalid <= 1'b0;
      end

      // Offer the next address
      if (aw_cur == null && stash_q.size() != 0 && stash_outstanding < STASH_OUTSTANDING && rnd(
              100
          ) < stash_ready_pct) begin
        aw_cur = stash_q.pop_front();

        // Offer W ahead of AW when asked, which the slave must not take
        if (stash_w_early) w_q.push_back(aw_cur);
        foreach (aw_cur.lines[i]) begin
          stash_busy[aw_cur.lines[i]] = 1;
          count_open(stash_lines, aw_cur.lines[i]);
          if (l2s_hint_valid(aw_cur.user)) begin
            addr_t k;
            k = l2s_key(int'(aw_cur.user[AWUSER_CORE_LSB+:STASH_CORE_W]), aw_cur.lines[i]);
            l2s_hinted[k] = l2s_hinted.exists(k) ? l2s_hinted[k] + 1 : 1;
            l2s_hinted_lines++;
          end
          if (aw_cur.exp_resp == AXI_RESP_OKAY)
            ref_model.stash_begin(aw_cur.lines[i], aw_cur.line_bytes[aw_cur.lines[i]],
                                  aw_cur.line_mask[aw_cur.lines[i]]);
        end
        stash_outstanding++;
        s_awvalid <= 1'b1;
        s_awid <= STASH_ID_W'(aw_cur.id);
        s_awaddr <= PA'(aw_cur.addr);
        s_awlen <= 8'(aw_cur.len);
        s_awsize <= 3'(aw_cur.size);
        s_awburst <= 2'(aw_cur.burst);
        s_awuser <= aw_cur.user;
      end

      // Count beats held back by the port once a measured stream has started
      if (s_wvalid && !s_wready && stash_first_w != 0) stash_w_stalls++;

      // Send write data with gaps
      if (s_wvalid && s_wready) begin
        if (w_q[0].t_aw == 0) fail("stash: W beat accepted before its AW");
        stash_w_beats++;
        stash_last_w = cycle;
        w_q[0].beat_at.push_back(cycle);
        if (stash_first_w == 0) stash_first_w = cycle;
        if (w_beat == w_q[0].len) begin
          w_q[0].t_last_w = cycle;
          void'(w_q.pop_front());
          w_beat = 0;
        end else w_beat++;
        s_wvalid <= 1'b0;
      end
      if (!(s_wvalid && !s_wready) && w_q.size() != 0 && rnd(100) >= stash_w_gap_pct) begin
        s_wvalid <= 1'b1;
        s_wdata  <= w_q[0].data[w_beat];
        s_wstrb  <= w_q[0].strb[w_beat];
        s_wlast  <= (w_beat == w_q[0].len);
      end

      // Take write responses in order per ID
      if (s_bvalid && s_bready) begin
        int k;
        k = -1;
        foreach (open_q[i])
        if (open_q[i].id == int'(s_bid)) begin
          k = i;
          break;
        end
        if (k < 0) begin
          fail($sformatf("stash: B for ID %0d with nothing outstanding", s_bid));
        end else if (open_q[k].t_last_w == 0 || open_q[k].t_last_w >= cycle) begin
          fail($sformatf("stash: B for ID %0d before its last W beat", s_bid));
        end else begin
          isl_stash_txn t;
          t = open_q[k];
          open_q.delete(k);
          t.t_b  = cycle;
          t.resp = s_bresp;
          t.done = 1;
          check(s_bresp == t.exp_resp, $sformatf(
                "stash: ID %0d addr %h BRESP %0d expected %0d", s_bid, t.addr, s_bresp, t.exp_resp
                ));
          foreach (t.lines[i]) begin
            ref_model.stash_end(t.lines[i], t.exp_resp == AXI_RESP_OKAY);
            stash_busy.delete(t.lines[i]);
            count_close(stash_lines, t.lines[i]);
          end
          if (t.full_line) lat_stash_b.push_back(int'(t.t_b - t.t_last_w));
          if (l2s_hint_valid(t.user) && s_bresp == AXI_RESP_OKAY) l2s_hinted_ok += t.lines.size();
          stash_outstanding--;
          stash_done_count++;
          last_progress = cycle;
        end
      end
      s_bready <= (rnd(100) < stash_ready_pct);
    end
  end

endmodule
