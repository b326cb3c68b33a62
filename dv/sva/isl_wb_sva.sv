// Writeback unit checkers

module isl_wb_sva #(
    parameter P_WBS  = 16,
    parameter P_WAYS = 16,
    parameter P_PA   = 40,
    parameter LINE_W = P_PA - 6,
    parameter WB_W   = (P_WBS > 1) ? $clog2(P_WBS) : 1,
    parameter MSHR_W = 5,
    parameter CORE_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ P_WBS-1:0] wb_free,
    input logic              tp_wb_alloc_valid,
    input logic [  WB_W-1:0] tp_wb_alloc_idx,
    input logic              tp_wb_alloc_kind,
    input logic [       2:0] tp_wb_alloc_part,
    input logic              tp_wb_alloc_none,
    input logic              tp_wb_alloc_debit,
    input logic              dc_wb_valid,
    input logic [  WB_W-1:0] dc_wb_idx,
    input logic              sn_wb_valid,
    input logic [  WB_W-1:0] sn_wb_idx,
    input logic              wd_beat_valid,
    input logic [  WB_W-1:0] wd_idx,
    input logic              wb_wd_valid,
    input logic              fe_wd_ready,
    input logic [LINE_W-1:0] wb_wd_addr,
    input logic [CORE_W-1:0] wb_wd_core,
    input logic [     511:0] wb_wd_data,
    input logic [       1:0] wb_wd_poison,
    input logic              ms_ar_valid,
    input logic              wb_ar_ready,
    input logic [MSHR_W-1:0] ms_ar_idx,
    input logic [LINE_W-1:0] ms_ar_addr,
    input logic              ms_ar_beat,
    input logic              wb_fwd_valid,
    input logic [  WB_W-1:0] wb_fwd_idx,
    input logic [ P_WBS-1:0] fwd_sel,
    input logic              wb_w_done,
    input logic [  WB_W-1:0] wb_w_done_idx,
    input logic [       3:0] ent_state        [P_WBS],
    input logic [LINE_W-1:0] ent_addr         [P_WBS],
    input logic [ P_WBS-1:0] ent_need_data,
    input logic [ P_WBS-1:0] ent_need_snoop,
    input logic [ P_WBS-1:0] ent_has_data,
    input logic [ P_WBS-1:0] ent_superseded,
    input logic [ P_WBS-1:0] ent_holds_data,
    input logic [ P_WBS-1:0] ent_rel_pend,
    input logic [       2:0] ent_part         [P_WBS],
    input logic [ P_WBS-1:0] ent_none,
    input logic [ P_WBS-1:0] ent_debit,
    input logic              wc_valid,
    input logic [  WB_W-1:0] wc_idx,
    input logic [       2:0] wc_part,
    input logic              wc_none,
    input logic              wc_debit
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_VWAIT = 4'd1;
  localparam [3:0] ST_READY = 4'd2;
  localparam [3:0] ST_PICK = 4'd3;
  localparam [3:0] ST_WRITE = 4'd4;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_GWAIT = 4'd6;
  localparam [3:0] ST_GSENT = 4'd8;

  genvar i;
  genvar j;

  // Check allocation and arrivals
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid |-> wb_free[tp_wb_alloc_idx])
  else $error("isl_wb: allocation into a busy entry");

  // Debit only for the victim of a core read, and charge WriteGo entries to no partition
  a_alloc_debit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid && tp_wb_alloc_debit |-> !tp_wb_alloc_none && (tp_wb_alloc_kind == 1'b0))
  else $error("isl_wb: debiting entry allocated without a partition or for WriteBack data");

  a_alloc_writego_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid && (tp_wb_alloc_kind == 1'b1) |-> tp_wb_alloc_none)
  else $error("isl_wb: WriteGo entry charged to a partition");

  // Offer each write with the charge fields of the allocation that took its entry
  a_wc_charge_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      wc_valid |-> {wc_part, wc_none, wc_debit} ==
      {ent_part[wc_idx], ent_none[wc_idx], ent_debit[wc_idx]})
  else
    $error(
        "isl_wb: write candidate %0d charges %b, entry holds %b",
        wc_idx,
        {
          wc_part, wc_none, wc_debit
        },
        {
          ent_part[wc_idx], ent_none[wc_idx], ent_debit[wc_idx]
        }
    );

  a_array_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_wb_valid |-> (ent_state[dc_wb_idx] == ST_VWAIT) && ent_need_data[dc_wb_idx])
  else $error("isl_wb: array data for an entry that does not wait for it");

  a_snoop_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_wb_valid |-> (ent_state[sn_wb_idx] == ST_VWAIT) && ent_need_snoop[sn_wb_idx])
  else $error("isl_wb: snoop result for an entry that does not wait for it");

  a_wdat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_beat_valid |-> ent_state[wd_idx] == ST_GWAIT)
  else $error("isl_wb: WDAT beat for an entry that is not waiting for WriteBack data");

  // Check data ownership
  a_fwd_has_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fwd_valid |-> ent_has_data[wb_fwd_idx] &&
      ((ent_state[wb_fwd_idx] == ST_READY) || (ent_state[wb_fwd_idx] == ST_PICK) ||
       (ent_state[wb_fwd_idx] == ST_WRITE) || (ent_state[wb_fwd_idx] == ST_DRAIN)))
  else $error("isl_wb: forward from an entry without data");

  a_fwd_sel_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fwd_valid |-> fwd_sel == (P_WBS'(1) << wb_fwd_idx))
  else $error("isl_wb: forward select %b does not name entry %0d", fwd_sel, wb_fwd_idx);

  a_w_done_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_w_done |-> ent_state[wb_w_done_idx] == ST_WRITE)
  else $error("isl_wb: last W beat for an entry that is not writing");

  a_write_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) wb_w_done |-> ent_has_data[wb_w_done_idx])
  else $error("isl_wb: write of an entry without data");

  generate
    for (i = 0; i < P_WBS; i = i + 1) begin : g_entry
      a_idle_clean :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ent_state[i] == ST_IDLE) |-> !ent_rel_pend[i])
      else $error("isl_wb: free entry %0d with a release pending", i);

      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) ent_state[i] <= ST_GSENT)
      else $error("isl_wb: entry %0d in an unknown state", i);

      for (j = i + 1; j < P_WBS; j = j + 1) begin : g_pair
        a_one_current_copy :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(ent_holds_data[i] && ent_holds_data[j] && !ent_superseded[i] &&
              !ent_superseded[j] && (ent_addr[i] == ent_addr[j])))
        else $error("isl_wb: entries %0d and %0d both current for one line", i, j);
      end
    end
  endgenerate

  // Check handshakes
  a_wd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_wd_valid && !fe_wd_ready |=> wb_wd_valid &&
      $stable(
      {wb_wd_addr, wb_wd_core, wb_wd_data, wb_wd_poison}
  ))
  else $error("isl_wb: WriteBack data op changed before it was taken");

  a_ar_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ar_valid && !wb_ar_ready |=> ms_ar_valid && $stable(
      {ms_ar_idx, ms_ar_addr, ms_ar_beat}
  ))
  else $error("isl_wb: read request changed before it was taken");

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) wb_fwd_valid);

  c_snoop_replaces :
  cover property (@(posedge clk) disable iff (!rst_n)
      sn_wb_valid && dc_wb_valid && (sn_wb_idx == dc_wb_idx));

endmodule

// Memory master checkers

module isl_mem_master_sva #(
    parameter P_PA = 40,
    parameter MSHR_W = 5,
    parameter WQ_DEPTH = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m_arvalid,
    input logic              m_arready,
    input logic [       5:0] m_arid,
    input logic [  P_PA-1:0] m_araddr,
    input logic [       7:0] m_arlen,
    input logic [       2:0] m_arsize,
    input logic [       1:0] m_arburst,
    input logic              m_rvalid,
    input logic              m_rready,
    input logic [       5:0] m_rid,
    input logic [     255:0] m_rdata,
    input logic [       1:0] m_rresp,
    input logic              m_rlast,
    input logic              m_ruser,
    input logic              m_awvalid,
    input logic              m_awready,
    input logic [       5:0] m_awid,
    input logic [  P_PA-1:0] m_awaddr,
    input logic [       7:0] m_awlen,
    input logic [       2:0] m_awsize,
    input logic [       1:0] m_awburst,
    input logic              m_wvalid,
    input logic              m_wready,
    input logic [     255:0] m_wdata,
    input logic [      31:0] m_wstrb,
    input logic              m_wlast,
    input logic              m_wuser,
    input logic              wb_fb_valid,
    input logic              ms_fb_ready,
    input logic [MSHR_W-1:0] wb_fb_id,
    input logic [     255:0] wb_fb_data,
    input logic [       1:0] wb_fb_resp,
    input logic              wb_fb_last,
    input logic              wb_fb_poison,
    input logic              wb_rin_valid,
    input logic              wb_fwd_valid,
    input logic              fwd_load,
    input logic              r_take,
    input logic              r_skid_valid,
    input logic [       2:0] aw_ahead,
    input logic              w_load,
    input logic              w_fire,
    input logic              wq_second,
    input logic [     511:0] wb_w_data,
    input logic [       1:0] wb_w_poison,
    input logic [       1:0] wbuf_count,
    input logic              wbuf_full,
    input logic              wbuf_write_ptr,
    input logic              wbuf_read_ptr,
    input logic              ms_ar_valid,
    input logic              wb_ar_ready,
    input logic [MSHR_W-1:0] ms_ar_idx,
    input logic [       2:0] ms_ar_part,
    input logic              ms_ar_none,
    input logic              ms_ar_debit,
    input logic              wb_wc_take,
    input logic [       2:0] wb_wc_part,
    input logic              wb_wc_none,
    input logic              wb_wc_debit,
    input logic              mm_ar_charge,
    input logic [       2:0] mm_ar_part,
    input logic              mm_ar_none,
    input logic              mm_ar_debit,
    input logic              mm_aw_charge,
    input logic [       2:0] mm_aw_part,
    input logic              mm_aw_none,
    input logic              mm_aw_debit,
    input logic              ms_ar_pf,
    input logic              mm_pf_read
);

  // Shadow copy of the W buffer, in load order
  typedef struct packed {
    logic [255:0] data;
    logic         poison;
    logic         last;
  } w_beat_t;
  w_beat_t wbuf_shadow[$];
  w_beat_t wbuf_head;
  w_beat_t wbuf_loaded;
  logic    w_expect_last;

  assign wbuf_head = (wbuf_shadow.size() != 0) ? wbuf_shadow[0] : '0;
  assign wbuf_loaded = wq_second ? {wb_w_data[511:256], wb_w_poison[1], 1'b1} :
      {wb_w_data[255:0], wb_w_poison[0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_shadow.delete();
      w_expect_last <= 1'b0;
    end else begin
      if (w_fire && (wbuf_shadow.size() != 0)) void'(wbuf_shadow.pop_front());
      if (w_load) wbuf_shadow.push_back(wbuf_loaded);
      if (w_fire) w_expect_last <= !w_expect_last;
    end
  end

  // Charge fields taken with each read request, by MSHR, and with each write, in AW order
  logic [4:0] ar_req_charge[2**MSHR_W];
  logic [2**MSHR_W-1:0] ar_req_pf;
  logic [4:0] aw_req_charge[$];
  logic [4:0] aw_head_charge;

  assign aw_head_charge = (aw_req_charge.size() != 0) ? aw_req_charge[0] : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_req_charge.delete();
    end else begin
      if (ms_ar_valid && wb_ar_ready) begin
        ar_req_charge[ms_ar_idx] <= {ms_ar_part, ms_ar_none, ms_ar_debit};
        ar_req_pf[ms_ar_idx] <= ms_ar_pf;
      end
      if (m_awvalid && m_awready && (aw_req_charge.size() != 0)) void'(aw_req_charge.pop_front());
      if (wb_wc_take) aw_req_charge.push_back({wb_wc_part, wb_wc_none, wb_wc_debit});
    end
  end

  // Charge every address handshake once, with the fields its request carried
  a_ar_charge_once :
  assert property (@(posedge clk) disable iff (!rst_n) mm_ar_charge == (m_arvalid && m_arready))
  else
    $error(
        "isl_mem_master: AR charge %b with AR handshake %b", mm_ar_charge, m_arvalid && m_arready
    );

  a_aw_charge_once :
  assert property (@(posedge clk) disable iff (!rst_n) mm_aw_charge == (m_awvalid && m_awready))
  else
    $error(
        "isl_mem_master: AW charge %b with AW handshake %b", mm_aw_charge, m_awvalid && m_awready
    );

  // Pulse once for each AR handshake of a prefetch fill, in the next cycle
  logic [MSHR_W-1:0] ar_pf_idx;
  logic ar_pf_take;
  logic ar_pf_take_d1;

  assign ar_pf_idx  = m_arid[MSHR_W-1:0];
  assign ar_pf_take = m_arvalid && m_arready && ar_req_pf[ar_pf_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_pf_take_d1 <= 1'b0;
    else ar_pf_take_d1 <= ar_pf_take;
  end

  a_pf_read_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mm_pf_read == ar_pf_take_d1)
  else $error("isl_mem_master: prefetch read pulse %b disagrees with the last AR", mm_pf_read);

  // A prefetch fill is debited as a core read
  a_pf_read_debit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ar_valid && ms_ar_pf |-> !ms_ar_none && ms_ar_debit);

  c_pf_read :
  cover property (@(posedge clk) disable iff (!rst_n) mm_pf_read);

  a_ar_charge_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      mm_ar_charge |-> {mm_ar_part, mm_ar_none, mm_ar_debit} == ar_req_charge[m_arid[MSHR_W-1:0]])
  else
    $error(
        "isl_mem_master: AR of MSHR %0d charged %b, requested with %b",
        m_arid,
        {
          mm_ar_part, mm_ar_none, mm_ar_debit
        },
        ar_req_charge[m_arid[MSHR_W-1:0]]
    );

  a_aw_charge_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      mm_aw_charge |-> (aw_req_charge.size() != 0) &&
      ({mm_aw_part, mm_aw_none, mm_aw_debit} == aw_head_charge))
  else
    $error(
        "isl_mem_master: AW charged %b, write taken with %b",
        {
          mm_aw_part, mm_aw_none, mm_aw_debit
        },
        aw_head_charge
    );

  // Check AXI channel stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid && !m_arready |=> m_arvalid &&
      $stable(
      {m_arid, m_araddr, m_arlen, m_arsize, m_arburst}
  ))
  else $error("isl_mem_master: AR changed before it was taken");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid && !m_awready |=> m_awvalid &&
      $stable(
      {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst}
  ))
  else $error("isl_mem_master: AW changed before it was taken");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wvalid && !m_wready |=> m_wvalid && $stable(
      {m_wdata, m_wstrb, m_wlast, m_wuser}
  ))
  else $error("isl_mem_master: W changed before it was taken");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rvalid && !m_rready |=> m_rvalid && $stable(
      {m_rid, m_rdata, m_rresp, m_rlast, m_ruser}
  ))
  else $error("isl_mem_master: memory changed R before it was taken");

  // Check burst shapes
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid |-> (m_arlen == 8'd1) && (m_arsize == 3'd5) && (m_arburst == 2'd2) &&
      (m_araddr[4:0] == 5'd0))
  else $error("isl_mem_master: AR is not a two-beat WRAP burst");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid |-> (m_awlen == 8'd1) && (m_awsize == 3'd5) && (m_awburst == 2'd1) &&
      (m_awaddr[5:0] == 6'd0))
  else $error("isl_mem_master: AW is not a two-beat INCR burst of a line");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |-> &m_wstrb)
  else $error("isl_mem_master: partial write strobes");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_ahead <= WQ_DEPTH)
  else $error("isl_mem_master: AW and W counts disagree");

  // Check W buffer
  a_wbuf_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_load && wbuf_full) && (wbuf_count <= 2))
  else $error("isl_mem_master: W buffer loaded while full");

  a_wbuf_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wbuf_count != 0)
  else $error("isl_mem_master: W beat sent from an empty buffer");

  a_wbuf_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_wvalid == (wbuf_count != 0)) && (wbuf_full == (wbuf_count == 2)))
  else $error("isl_mem_master: W buffer flags disagree with its level");

  a_wbuf_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wbuf_write_ptr ^ wbuf_read_ptr) == (wbuf_count == 1))
  else $error("isl_mem_master: W buffer pointers disagree with its level");

  a_wbuf_count :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_shadow.size() == int'(wbuf_count))
  else $error("isl_mem_master: W beat lost or duplicated in the buffer");

  a_wbuf_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> {m_wdata, m_wuser, m_wlast} == wbuf_head)
  else $error("isl_mem_master: W beat sent out of load order");

  a_w_last_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> m_wlast == w_expect_last)
  else $error("isl_mem_master: W beats do not alternate first and last");

  c_wbuf_full :
  cover property (@(posedge clk) disable iff (!rst_n) wbuf_full && !m_wready);

  c_wbuf_stream :
  cover property (@(posedge clk) disable iff (!rst_n) w_load && w_fire && (wbuf_count == 1));

  // Check R register
  a_fb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && !ms_fb_ready |=> wb_fb_valid &&
      $stable(
      {wb_fb_id, wb_fb_data, wb_fb_resp, wb_fb_last, wb_fb_poison}
  ))
  else $error("isl_mem_master: R register changed before it was taken");

  a_rready_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_rready |-> !r_skid_valid)
  else $error("isl_mem_master: RREADY high while the R skid is full");

  a_skid_catch :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && wb_fb_valid && !ms_fb_ready |=> r_skid_valid)
  else $error("isl_mem_master: beat taken into a held R register without the skid");

  a_skid_first :
  assert property (@(posedge clk) disable iff (!rst_n) r_skid_valid |-> !fwd_load)
  else $error("isl_mem_master: forward beat passed a beat waiting in the skid");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_take && fwd_load))
  else $error("isl_mem_master: memory and forward beats in one cycle");

  a_rin_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_rin_valid == ((!wb_fb_valid || ms_fb_ready) && (r_skid_valid || r_take || fwd_load)))
  else $error("isl_mem_master: R entry notice disagrees with the load");

  c_forward_beat :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_load && wb_fb_valid && ms_fb_ready);

  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_rvalid && !m_rready);

  c_r_skid :
  cover property (@(posedge clk) disable iff (!rst_n) r_skid_valid);

endmodule

// Write-address table checkers

module isl_wat_sva #(
    parameter P_WATS = 40,
    parameter P_PA   = 40,
    parameter LINE_W = P_PA - 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic [P_WATS-1:0] wat_valid,
    input logic              wb_wat_alloc,
    input logic              wat_wc_hit,
    input logic              wat_free_any,
    input logic              m_bvalid,
    input logic [       5:0] m_bid
);

  // Check allocation and B
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_wat_alloc |-> wat_free_any)
  else $error("isl_wat: allocation with the table full");

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bvalid |-> (m_bid < P_WATS) && wat_valid[m_bid])
  else $error("isl_wat: B for an ID with no write outstanding");

  // Check one write per line, at the only time an entry is filled
  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) wb_wat_alloc |-> !wat_wc_hit)
  else $error("isl_wat: second write to a line before the first B");

endmodule

bind isl_wb isl_wb_sva #(
    .P_WBS (P_WBS),
    .P_WAYS(P_WAYS),
    .P_PA  (P_PA),
    .MSHR_W(MSHR_W),
    .CORE_W(CORE_W)
) u_wb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .wb_free          (wb_free),
    .tp_wb_alloc_valid(tp_wb_alloc_valid),
    .tp_wb_alloc_idx  (tp_wb_alloc_idx),
    .tp_wb_alloc_kind (tp_wb_alloc_kind),
    .tp_wb_alloc_part (tp_wb_alloc_part),
    .tp_wb_alloc_none (tp_wb_alloc_none),
    .tp_wb_alloc_debit(tp_wb_alloc_debit),
    .dc_wb_valid      (dc_wb_valid),
    .dc_wb_idx        (dc_wb_idx),
    .sn_wb_valid      (sn_wb_valid),
    .sn_wb_idx        (sn_wb_idx),
    .wd_beat_valid    (wd_beat_valid),
    .wd_idx           (wd_idx),
    .wb_wd_valid      (wb_wd_valid),
    .fe_wd_ready      (fe_wd_ready),
    .wb_wd_addr       (wb_wd_addr),
    .wb_wd_core       (wb_wd_core),
    .wb_wd_data       (wb_wd_data),
    .wb_wd_poison     (wb_wd_poison),
    .ms_ar_valid      (ms_ar_valid),
    .wb_ar_ready      (wb_ar_ready),
    .ms_ar_idx        (ms_ar_idx),
    .ms_ar_addr       (ms_ar_addr),
    .ms_ar_beat       (ms_ar_beat),
    .wb_fwd_valid     (wb_fwd_valid),
    .wb_fwd_idx       (wb_fwd_idx),
    .fwd_sel          (fwd_sel),
    .wb_w_done        (wb_w_done),
    .wb_w_done_idx    (wb_w_done_idx),
    .ent_state        (ent_state),
    .ent_addr         (ent_addr),
    .ent_need_data    (ent_need_data),
    .ent_need_snoop   (ent_need_snoop),
    .ent_has_data     (ent_has_data),
    .ent_superseded   (ent_superseded),
    .ent_holds_data   (ent_holds_data),
    .ent_rel_pend     (ent_rel_pend),
    .ent_part         (ent_part),
    .ent_none         (ent_none),
    .ent_debit        (ent_debit),
    .wc_valid         (wc_valid),
    .wc_idx           (wc_idx),
    .wc_part          (wc_part),
    .wc_none          (wc_none),
    .wc_debit         (wc_debit)
);

bind isl_mem_master isl_mem_master_sva #(
    .P_PA    (P_PA),
    .MSHR_W  (MSHR_W),
    .WQ_DEPTH(WQ_DEPTH)
) u_mem_master_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_arvalid     (m_arvalid),
    .m_arready     (m_arready),
    .m_arid        (m_arid),
    .m_araddr      (m_araddr),
    .m_arlen       (m_arlen),
    .m_arsize      (m_arsize),
    .m_arburst     (m_arburst),
    .m_rvalid      (m_rvalid),
    .m_rready      (m_rready),
    .m_rid         (m_rid),
    .m_rdata       (m_rdata),
    .m_rresp       (m_rresp),
    .m_rlast       (m_rlast),
    .m_ruser       (m_ruser),
    .m_awvalid     (m_awvalid),
    .m_awready     (m_awready),
    .m_awid        (m_awid),
    .m_awaddr      (m_awaddr),
    .m_awlen       (m_awlen),
    .m_awsize      (m_awsize),
    .m_awburst     (m_awburst),
    .m_wvalid      (m_wvalid),
    .m_wready      (m_wready),
    .m_wdata       (m_wdata),
    .m_wstrb       (m_wstrb),
    .m_wlast       (m_wlast),
    .m_wuser       (m_wuser),
    .wb_fb_valid   (wb_fb_valid),
    .ms_fb_ready   (ms_fb_ready),
    .wb_fb_id      (wb_fb_id),
    .wb_fb_data    (wb_fb_data),
    .wb_fb_resp    (wb_fb_resp),
    .wb_fb_last    (wb_fb_last),
    .wb_fb_poison  (wb_fb_poison),
    .wb_rin_valid  (wb_rin_valid),
    .wb_fwd_valid  (wb_fwd_valid),
    .fwd_load      (fwd_load),
    .r_take        (r_take),
    .r_skid_valid  (r_skid_valid),
    .aw_ahead      (aw_ahead),
    .w_load        (w_load),
    .w_fire        (w_fire),
    .wq_second     (wq_second),
    .wb_w_data     (wb_w_data),
    .wb_w_poison   (wb_w_poison),
    .wbuf_count    (wbuf_count),
    .wbuf_full     (wbuf_full),
    .wbuf_write_ptr(wbuf_write_ptr),
    .wbuf_read_ptr (wbuf_read_ptr),
    .ms_ar_valid   (ms_ar_valid),
    .wb_ar_ready   (wb_ar_ready),
    .ms_ar_idx     (ms_ar_idx),
    .ms_ar_part    (ms_ar_part),
    .ms_ar_none    (ms_ar_none),
    .ms_ar_debit   (ms_ar_debit),
    .wb_wc_take    (wb_wc_take),
    .wb_wc_part    (wb_wc_part),
    .wb_wc_none    (wb_wc_none),
    .wb_wc_debit   (wb_wc_debit),
    .mm_ar_charge  (mm_ar_charge),
    .mm_ar_part    (mm_ar_part),
    .mm_ar_none    (mm_ar_none),
    .mm_ar_debit   (mm_ar_debit),
    .mm_aw_charge  (mm_aw_charge),
    .mm_aw_part    (mm_aw_part),
    .mm_aw_none    (mm_aw_none),
    .mm_aw_debit   (mm_aw_debit),
    .ms_ar_pf      (ms_ar_pf),
    .mm_pf_read    (mm_pf_read)
);

bind isl_wat isl_wat_sva #(
    .P_WATS(P_WATS),
    .P_PA  (P_PA)
) u_wat_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .wat_valid   (wat_valid),
    .wb_wat_alloc(wb_wat_alloc),
    .wat_wc_hit  (wat_wc_hit),
    .wat_free_any(wat_free_any),
    .m_bvalid    (m_bvalid),
    .m_bid       (m_bid)
);
