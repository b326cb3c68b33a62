// Private L2 cache model

module isl_tb_l2
  import isl_tb_pkg::*;
#(
    parameter int CORE     = 0,
    parameter int LINE_W   = 34,
    parameter int HOME_W   = 10,
    parameter int P_OFFERS = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 req_valid,
    output logic [ REQ_OP_W-1:0] req_op,
    output logic [   LINE_W-1:0] req_addr,
    output logic                 req_beat,
    output logic [   TXID_W-1:0] req_txid,
    output logic [   PART_W-1:0] req_part,
    input  logic                 req_credit,
    input  logic                 rdat_valid,
    input  logic [ RSP_OP_W-1:0] rdat_op,
    input  logic [   TXID_W-1:0] rdat_txid,
    input  logic [    GNT_W-1:0] rdat_grant,
    input  logic                 rdat_beat,
    input  logic                 rdat_last,
    input  logic                 rdat_poison,
    input  logic [   HOME_W-1:0] rdat_home,
    input  logic [BEAT_BITS-1:0] rdat_data,
    input  logic                 snp_valid,
    input  logic [ SNP_OP_W-1:0] snp_op,
    input  logic [   LINE_W-1:0] snp_addr,
    input  logic [   LINE_W-1:0] snp_limit,
    input  logic [   HOME_W-1:0] snp_home,
    output logic                 snp_credit,
    output logic                 srsp_valid,
    output logic [SRSP_OP_W-1:0] srsp_op,
    output logic [   HOME_W-1:0] srsp_home,
    output logic [   TXID_W-1:0] srsp_txid,
    output logic                 wdat_valid,
    output logic [   HOME_W-1:0] wdat_home,
    output logic                 wdat_beat,
    output logic                 wdat_last,
    output logic                 wdat_poison,
    output logic [BEAT_BITS-1:0] wdat_data
);

  localparam int TXNS = 1 << TXID_W;
  localparam int HOME_INDEX_BITS = 6;
  localparam int HOME_SLICE_LSB = HOME_INDEX_BITS + HOME_KIND_W;

  // An accept with an ID the core already has open is followed in this spare entry
  localparam int DUP_TXN = TXNS;

  typedef struct {
    bit busy;
    int op;
    addr_t line;
    int beat;
    int gnt;
    int msgs;
    line_t data;
    bit [1:0] psn;
    bit [1:0] got;
    bit ro_once;
    bit recalled;
    bit snooped;
    bit directed;
    bit pull;
    int offer;
    int ver;
    bit [HOME_W-1:0] home;
    longint t_issue;
    longint t_first;
  } txn_t;

  typedef struct {
    longint t;
    int op;
    bit [HOME_W-1:0] home;
    addr_t line;
    int rec;
    int txid;
    bit offer;
    longint seen;
  } srsp_t;

  typedef struct {
    longint t;
    bit [HOME_W-1:0] home;
    bit beat;
    bit last;
    bit psn;
    beat_t data;
    int rec;
  } wdat_t;

  typedef struct {
    addr_t line;
    int op;
    int answer;
    longint seen;
    longint answered;
    longint data_done;
  } snoop_rec_t;

  typedef struct {
    int op;
    addr_t lo;
    addr_t hi;
    bit [HOME_W-1:0] home;
    addr_t todo[$];
  } rjob_t;

  int st[addr_t];
  line_t cp[addr_t];
  bit [1:0] cpsn[addr_t];
  int line_tx[addr_t];
  int compack_pend[addr_t];
  txn_t tx[TXNS+1];
  srsp_t srsp_q[$];
  srsp_t answer_q[$];
  srsp_t prompt_q[$];
  bit prompt_due;
  wdat_t wdat_q[$];
  longint credit_q[$];
  rjob_t rjobs[$];
  int credits;
  bit seen_credit;
  int snp_credits_owed;
  isl_rng rng;
  longint next_req;
  bit flushing;
  int held_count;
  int busy_count;
  bit req_valid_next;
  bit answer_due;
  bit dumped;
  bit out_valid;
  int out_op;
  addr_t out_line;
  bit out_beat;
  int out_txid;
  int out_part;

  // Directed knobs: extra cycles before a line snoop is answered, and a fixed byte range for
  // stores (store_first below zero keeps the random range)
  int unsigned snoop_hold;
  int store_first = -1;
  int unsigned store_bytes;

  // Line snoops taken, with the cycles of their answers
  snoop_rec_t snoop_log[$];

  // Directed knob: accept the next offer with this ID although it is open (-1 for off)
  int dup_txid = -1;
  int dup_open;

  // Directed knob: cycles between two returned SNP credits, so the L2 hands them back slowly
  int unsigned snp_credit_gap;
  longint next_snp_credit;

  // Position of the core in the ring of seq_pool
  int unsigned seq_pos;

  function automatic int unsigned rnd(int unsigned n);
    if (n == 0) return 0;
    return rng.below(n);
  endfunction

  function automatic int kind_of(bit [HOME_W-1:0] h);
    return int'(h[HOME_INDEX_BITS+:HOME_KIND_W]);
  endfunction

  function automatic int get_st(addr_t l);
    return st.exists(l) ? st[l] : ST_I;
  endfunction

  function automatic void set_st(addr_t l, int s);
    if (s == ST_I) begin
      st.delete(l);
      cp.delete(l);
      cpsn.delete(l);
    end else st[l] = s;
    ref_model.set_state(CORE, l, s);
  endfunction

  function automatic bit line_busy(addr_t l);
    return line_tx.exists(l);
  endfunction

  function automatic bit in_recall(addr_t l);
    foreach (rjobs[i])
    if (rjobs[i].op == SNP_RANGE_RECALL && l >= rjobs[i].lo && l <= rjobs[i].hi) return 1;
    return 0;
  endfunction

  function automatic longint tail_time(longint last, int unsigned max_delay);
    longint t;
    t = cycle + rnd(max_delay + 1);
    return (t > last) ? t : last;
  endfunction

  // Queue a snoop or offer answer with its SNP credit, at most 3 cycles after the snoop and
  // one a cycle, so that the answer is on SRSP within 4 cycles of the snoop
  function automatic void push_prompt(srsp_t m);
    m.seen = cycle;
    m.t = cycle + rnd(4);
    if (prompt_q.size() != 0 && m.t <= prompt_q[$].t) m.t = prompt_q[$].t + 1;
    prompt_q.push_back(m);
  endfunction

  function automatic void push_srsp(int op, bit [HOME_W-1:0] home, addr_t l, int rec = -1);
    srsp_t m;
    m.t = l2_srsp_min + tail_time(srsp_q.size() ? srsp_q[$].t - l2_srsp_min : 0, l2_srsp_delay);
    if (rec >= 0) m.t += snoop_hold;
    m.op   = op;
    m.home = home;
    m.line = l;
    m.rec  = rec;
    m.txid = 0;
    m.offer = 0;
    if (l2_prompt_snoops && rec >= 0) begin
      push_prompt(m);
      return;
    end
    srsp_q.push_back(m);
    if (op == SRSP_COMP_ACK) compack_pend[l] = compack_pend.exists(l) ? compack_pend[l] + 1 : 1;
  endfunction

  function automatic void push_wdat(bit [HOME_W-1:0] home, line_t d, bit [1:0] p, int rec = -1);
    wdat_t m;
    for (int b = 0; b < 2; b++) begin
      m.t = tail_time(wdat_q.size() ? wdat_q[$].t : 0, l2_wdat_delay);
      m.home = home;
      m.rec = rec;
      m.beat = b[0];
      m.last = b[0];
      m.psn = p[b];
      m.data = d[b*BEAT_BITS+:BEAT_BITS];
      wdat_q.push_back(m);
    end
  endfunction

  function automatic void give_credit_back();
    credit_q.push_back(cycle + 1 + rnd(l2_credit_delay + 1));
  endfunction

  function automatic void complete(int t, int rsp);
    l2_done_t d;
    if (tx[t].directed) begin
      d.op = tx[t].op;
      d.line = tx[t].line;
      d.rsp = rsp;
      d.gnt = tx[t].gnt;
      d.psn = tx[t].psn;
      d.data = tx[t].data;
      d.issued = tx[t].t_issue;
      d.first = tx[t].t_first;
      d.done = cycle;
      l2_done_q[CORE].push_back(d);
    end
    if (tx[t].pull) begin
      if (tx[t].offer >= 0 && tx[t].offer < l2s_log[CORE].size()) begin
        l2s_log[CORE][tx[t].offer].done = cycle;
        l2s_log[CORE][tx[t].offer].rsp  = rsp;
        l2s_log[CORE][tx[t].offer].gnt  = tx[t].gnt;
        l2s_log[CORE][tx[t].offer].psn  = tx[t].psn;
        l2s_log[CORE][tx[t].offer].data = tx[t].data;
      end
      l2s_pulls_done++;
    end else if (tx[t].op == REQ_READ_SHARED || tx[t].op == REQ_READ_UNIQUE
        || tx[t].op == REQ_CLEAN_UNIQUE) begin
      if (tx[t].t_first > tx[t].t_issue && rsp != RSP_ERROR)
        lat_read.push_back(int'(tx[t].t_first - tx[t].t_issue - 1));
    end
    if (rsp >= 0 && rsp < 8) rsp_seen[rsp]++;
    line_tx.delete(tx[t].line);
    tx[t].busy = 0;
    if (t == DUP_TXN) dup_open = 0;
    l2_completed++;
    last_progress = cycle;
  endfunction

  // Handle one RDAT message
  function automatic void on_rdat();
    int t;
    addr_t l;
    t = int'(rdat_txid);

    // Give the first response on a doubly used ID to the pull, which the block serves first
    if (dup_open && t == dup_txid && tx[DUP_TXN].busy) t = DUP_TXN;
    if (!tx[t].busy) begin
      fail($sformatf("core %0d: RDAT op %0d for txid %0d with no request", CORE, rdat_op, t));
      return;
    end
    l = tx[t].line;
    if (tx[t].msgs == 0) tx[t].t_first = cycle;
    tx[t].msgs++;
    case (tx[t].op)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        if (rdat_op == RSP_DATA) begin
          if (tx[t].msgs == 1) begin
            if (r_first_cycle.exists(l) && r_first_cycle[l] > tx[t].t_issue) begin
              lat_crit.push_back(int'(cycle - r_first_cycle[l]));
              r_first_cycle.delete(l);
            end
            tx[t].gnt  = int'(rdat_grant);
            tx[t].home = rdat_home;
            check(int'(rdat_beat) == tx[t].beat, $sformatf(
                  "core %0d line %h: first beat %0d, critical beat %0d",
                  CORE,
                  l,
                  rdat_beat,
                  tx[t].beat
                  ));
            check(!rdat_last, $sformatf("core %0d line %h: last set on the first beat", CORE, l));
            if (tx[t].op == REQ_READ_SHARED)
              check(rdat_grant == GNT_S || rdat_grant == GNT_E || rdat_grant == GNT_RO, $sformatf(
                    "core %0d line %h: ReadShared granted %0d", CORE, l, rdat_grant));
            else
              check(rdat_grant == GNT_E, $sformatf(
                    "core %0d line %h: unique request granted %0d", CORE, l, rdat_grant));
            if (tx[t].recalled && (rdat_grant == GNT_S || rdat_grant == GNT_E))
              fail($sformatf("core %0d line %h: tracked grant after the range recall", CORE, l));
            if (rdat_grant != GNT_RO)
              check(kind_of(rdat_home) == HOME_GRANT, $sformatf(
                    "core %0d line %h: tracked grant without a grant home", CORE, l));
            ref_model.check_grant(CORE, l, int'(rdat_grant));
          end else begin
            check(int'(rdat_grant) == tx[t].gnt && rdat_last && rdat_beat != tx[t].beat[0],
                  $sformatf(
                  "core %0d line %h: second beat grant %0d last %0d beat %0d",
                  CORE,
                  l,
                  rdat_grant,
                  rdat_last,
                  rdat_beat
                  ));
          end
          if (tx[t].got[rdat_beat])
            fail($sformatf("core %0d line %h: beat %0d twice", CORE, l, rdat_beat));
          tx[t].got[rdat_beat] = 1;
          tx[t].data[rdat_beat*BEAT_BITS+:BEAT_BITS] = rdat_data;
          tx[t].psn[rdat_beat] = rdat_poison;
          ref_model.check_beat(CORE, l, int'(rdat_beat), rdat_data, rdat_poison,
                               tx[t].gnt == GNT_RO ? tx[t].ver : -1);
          if (tx[t].msgs > 2) fail($sformatf("core %0d line %h: more than two beats", CORE, l));
          if (rdat_last && tx[t].got == 2'b11) begin
            if (tx[t].gnt == GNT_RO && tx[t].ro_once) begin
              set_st(l, ST_I);
            end else begin
              cp[l]   = tx[t].data;
              cpsn[l] = tx[t].psn;
              set_st(l, tx[t].gnt == GNT_E ? ST_E : tx[t].gnt == GNT_S ? ST_S : ST_RO);
            end
            if (tx[t].gnt != GNT_RO) push_srsp(SRSP_COMP_ACK, tx[t].home, l);
            complete(t, RSP_DATA);
          end
        end else if (rdat_op == RSP_GRANT) begin
          check(tx[t].op == REQ_CLEAN_UNIQUE && rdat_grant == GNT_E && rdat_last, $sformatf(
                "core %0d line %h: dataless grant %0d for op %0d", CORE, l, rdat_grant, tx[t].op));
          if (get_st(l) != ST_S)
            fail($sformatf("core %0d line %h: dataless grant after the copy was lost", CORE, l));
          tx[t].gnt = int'(rdat_grant);
          ref_model.check_grant(CORE, l, GNT_E);
          if (get_st(l) == ST_S) set_st(l, ST_E);
          push_srsp(SRSP_COMP_ACK, rdat_home, l);
          complete(t, RSP_GRANT);
        end else if (rdat_op == RSP_ERROR) begin
          check(rdat_last && tx[t].msgs == 1 && rdat_grant == GNT_NONE, $sformatf(
                "core %0d line %h: malformed error response", CORE, l));
          tx[t].gnt = GNT_NONE;
          complete(t, RSP_ERROR);
        end else begin
          fail($sformatf("core %0d line %h: response %0d to a read", CORE, l, rdat_op));
        end
      end
      REQ_WRITE_BACK: begin
        check(rdat_last && tx[t].msgs == 1, $sformatf(
              "core %0d line %h: WriteBack answer not single", CORE, l));
        if (rdat_op == RSP_WRITE_GO) begin
          check(kind_of(rdat_home) == HOME_WBUF, $sformatf(
                "core %0d line %h: WriteGo without a buffer home", CORE, l));
          if (tx[t].snooped)
            fail($sformatf("core %0d line %h: WriteGo after the line was snooped", CORE, l));
          push_wdat(rdat_home, tx[t].data, tx[t].psn);
          set_st(l, ST_I);
          complete(t, RSP_WRITE_GO);
        end else if (rdat_op == RSP_WRITE_STALE) begin
          set_st(l, ST_I);
          complete(t, RSP_WRITE_STALE);
        end else begin
          fail($sformatf("core %0d line %h: response %0d to a WriteBack", CORE, l, rdat_op));
        end
      end
      REQ_EVICT: begin
        check(rdat_op == RSP_EVICT_ACK && rdat_last, $sformatf(
              "core %0d line %h: response %0d to an Evict", CORE, l, rdat_op));
        complete(t, int'(rdat_op));
      end
      default: fail($sformatf("core %0d: response to unknown op", CORE));
    endcase
  endfunction

  // Answer a line snoop from the current state
  function automatic void on_line_snoop(int op, addr_t l, bit [HOME_W-1:0] home);
    int s;
    bit wb_pend;
    int t;
    snoop_rec_t r;
    s = get_st(l);
    wb_pend = 0;
    if (compack_pend.exists(l))
      fail($sformatf("core %0d line %h: snoop while CompAck outstanding", CORE, l));
    if (line_busy(l)) begin
      t = line_tx[l];
      if ((tx[t].op == REQ_READ_SHARED || tx[t].op == REQ_READ_UNIQUE
           || tx[t].op == REQ_CLEAN_UNIQUE) && tx[t].msgs != 0 && tx[t].gnt != GNT_RO)
        fail($sformatf("core %0d line %h: snoop during a tracked grant", CORE, l));
      if (tx[t].op == REQ_WRITE_BACK && s == ST_M) begin
        wb_pend = 1;
        tx[t].snooped = 1;
      end
    end

    // Log the snoop for directed checks
    r = '{default: 0};
    r.line = l;
    r.op = op;
    r.answer = (s == ST_M) ? SRSP_ACK_DATA : SRSP_ACK;
    r.seen = cycle;
    snoop_log.push_back(r);

    if (s == ST_M) begin
      snp_data_seen++;
      push_srsp(SRSP_ACK_DATA, home, l, snoop_log.size() - 1);
      push_wdat(home, wb_pend ? tx[line_tx[l]].data : cp[l], wb_pend ? tx[line_tx[l]].psn : cpsn[l],
                snoop_log.size() - 1);
      if (wb_pend) set_st(l, ST_I);
      else if (op == SNP_SHARED) set_st(l, ST_S);
      else set_st(l, ST_I);
    end else begin
      push_srsp(SRSP_ACK, home, l, snoop_log.size() - 1);
      if (op == SNP_INV) set_st(l, ST_I);
      else if (s == ST_E) set_st(l, ST_S);
    end
  endfunction

  // Answer an offer from the current state, and take the line as a ReadShared on accept
  function automatic void on_stash_offer(addr_t l, addr_t limit, bit [HOME_W-1:0] home);
    l2s_rec_t r;
    int t;
    int why;
    int idx;
    l2s_offers_seen++;
    idx = int'(home[HOME_INDEX_BITS-1:0]);
    check(kind_of(home) == HOME_SNOOP && idx < P_OFFERS, $sformatf(
          "core %0d line %h: SNP_STASH home %h, kind %0d entry %0d of %0d",
          CORE,
          l,
          home,
          kind_of(
              home
          ),
          idx,
          P_OFFERS
          ));
    check(int'(home >> HOME_SLICE_LSB) == slice_of(l), $sformatf(
          "core %0d line %h: SNP_STASH from slice %0d, line homed by slice %0d",
          CORE,
          l,
          int'(home >> HOME_SLICE_LSB),
          slice_of(
              l
          )
          ));
    check(limit == 0, $sformatf("core %0d line %h: SNP_STASH limit %h", CORE, l, limit));
    if (l2s_hinted.exists(l2s_key(CORE, l)) && l2s_hinted[l2s_key(CORE, l)] != 0)
      l2s_hinted[l2s_key(CORE, l)]--;
    else fail($sformatf("core %0d line %h: SNP_STASH with no hinted stash of the line", CORE, l));

    // Pick a free ID, or the open one a directed test asks for
    t = -1;
    for (int i = 0; i < TXNS; i++)
    if (!tx[i].busy) begin
      t = i;
      break;
    end
    why = L2S_WHY_NONE;
    if (line_busy(l)) why = L2S_WHY_BUSY;
    else if (compack_pend.exists(l)) why = L2S_WHY_COMPACK;
    else if (get_st(l) != ST_I) why = L2S_WHY_COPY;
    else if (dup_txid >= 0 && !dup_open && tx[dup_txid].busy) t = DUP_TXN;
    else if (t < 0) why = L2S_WHY_IDS;
    else if (in_recall(l)) why = L2S_WHY_RECALL;
    else if (flushing || l2s_policy[CORE] == L2S_DECLINE) why = L2S_WHY_POLICY;
    else if (l2s_policy[CORE] == L2S_RANDOM && rnd(100) >= l2s_accept_pct) why = L2S_WHY_POLICY;
    else if (l2s_policy[CORE] == L2S_ACCEPT && rnd(100) < l2s_decline_pct) why = L2S_WHY_POLICY;

    r = '{default: 0};
    r.line = l;
    r.home = int'(home);
    r.why = why;
    r.seen = cycle;
    r.rsp = -1;
    r.txid = -1;
    if (why == L2S_WHY_NONE) begin
      tx[t] = '{default: 0};
      tx[t].busy = 1;
      tx[t].op = REQ_READ_SHARED;
      tx[t].line = l;
      tx[t].pull = 1;
      tx[t].offer = l2s_log_on ? l2s_log[CORE].size() : -1;
      tx[t].directed = 0;
      tx[t].t_issue = cycle;
      tx[t].ver = ref_model.version(l);
      line_tx[l] = t;
      r.answer = SRSP_STASH_ACCEPT;
      r.txid = (t == DUP_TXN) ? dup_txid : t;
      if (t == DUP_TXN) dup_open = 1;
      l2s_accepts++;
    end else begin
      r.answer = SRSP_STASH_DECLINE;
      l2s_declines++;
    end
    begin
      srsp_t m;
      m.t = tail_time(answer_q.size() ? answer_q[$].t : 0, l2s_answer_delay) +
          l2s_answer_wait[CORE];
      m.op = r.answer;
      m.home = home;
      m.line = l;
      m.rec = l2s_log_on ? l2s_log[CORE].size() : -1;
      m.txid = r.txid < 0 ? 0 : r.txid;
      m.offer = 1;
      if (l2_prompt_snoops) push_prompt(m);
      else answer_q.push_back(m);
    end
    if (l2s_log_on) l2s_log[CORE].push_back(r);
  endfunction

  // Start a snoop of a range
  function automatic void on_range_snoop(int op, addr_t lo, addr_t hi, bit [HOME_W-1:0] home);
    rjob_t j;
    // The credit comes back once the snoop is taken, so line snoops keep flowing during a recall
    give_credit_back();
    check(
        kind_of(home) == HOME_RANGE && lo <= hi, $sformatf(
        "core %0d: range snoop %0d over %h..%h with home kind %0d", CORE, op, lo, hi, kind_of(home)
        ));
    if (op == SNP_RANGE_INV) begin
      addr_t drop[$];
      foreach (st[l]) if (l >= lo && l <= hi && st[l] == ST_RO) drop.push_back(l);
      foreach (drop[i]) set_st(drop[i], ST_I);

      // Mark reads in the range so a late RO grant is used once, and stop treating their
      // grants as recalled because the window is closing
      for (int t = 0; t < TXNS; t++)
      if (tx[t].busy && tx[t].line >= lo && tx[t].line <= hi) begin
        if (tx[t].op == REQ_READ_SHARED) tx[t].ro_once = 1;
        tx[t].recalled = 0;
      end
      push_srsp(SRSP_RANGE_ACK, home, lo);
    end else begin
      j.op   = op;
      j.lo   = lo;
      j.hi   = hi;
      j.home = home;
      foreach (st[l]) if (l >= lo && l <= hi) j.todo.push_back(l);
      rjobs.push_back(j);
      if (range_recall_first == 0) range_recall_first = cycle;

      // Every tracked grant in the range must be closed before the recall
      foreach (compack_pend[l])
      if (l >= lo && l <= hi)
        fail($sformatf("core %0d line %h: range recall while CompAck outstanding", CORE, l));
      for (int t = 0; t < TXNS; t++)
      if (tx[t].busy && tx[t].line >= lo && tx[t].line <= hi && tx[t].op != REQ_WRITE_BACK
          && tx[t].op != REQ_EVICT) begin
        if (tx[t].msgs != 0 && tx[t].gnt != GNT_RO)
          fail($sformatf("core %0d line %h: range recall during a tracked grant", CORE, tx[t].line
               ));
        tx[t].recalled = 1;
      end
    end
  endfunction

  // Issue one request
  function automatic bit issue(int op, addr_t l, int beat, int part, bit directed);
    int t;
    t = -1;
    if (credits == 0 || line_busy(l) || compack_pend.exists(l)) return 0;

    // Keep the last credit for WriteBack and Evict
    if (credits < 2 && (op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_CLEAN_UNIQUE))
      return 0;
    for (int i = 0; i < TXNS; i++)
    if (!tx[i].busy) begin
      t = i;
      break;
    end
    if (t < 0) return 0;
    tx[t] = '{default: 0};
    tx[t].busy = 1;
    tx[t].op = op;
    tx[t].line = l;
    tx[t].beat = beat;
    tx[t].directed = directed;
    tx[t].t_issue = cycle;
    tx[t].ver = ref_model.version(l);
    if (op == REQ_WRITE_BACK) begin
      tx[t].data = cp[l];
      tx[t].psn  = cpsn[l];
    end
    if (op == REQ_EVICT) set_st(l, ST_I);
    line_tx[l] = t;
    credits--;
    out_valid = 1;
    out_op = op;
    out_line = l;
    out_beat = beat[0];
    out_txid = t;

    // Send every request for a line with its own partition when the test fixes one
    out_part = fixed_part.exists(l) ? fixed_part[l] : part;
    return 1;
  endfunction

  // Store random bytes into an owned line
  function automatic void do_store(addr_t l);
    int off;
    int n;
    off = rnd(64);
    n   = 1 + rnd(8);
    if (store_first >= 0) begin
      off = store_first;
      n   = store_bytes;
    end
    for (int b = off; b < off + n && b < 64; b++) cp[l][b*8+:8] = 8'(rng.next());
    st[l] = ST_M;
    ref_model.set_state(CORE, l, ST_M);
    ref_model.store(CORE, l, cp[l]);
  endfunction

  function automatic int writebacks_open();
    int n;
    n = 0;
    foreach (line_tx[h]) if (tx[line_tx[h]].op == REQ_WRITE_BACK) n++;
    return n;
  endfunction

  // Walk the ring line by line: read the next line when it is not held, else give it up so
  // that a later lap reads it again. Now and then the walk jumps to another place.
  function automatic void seq_action();
    addr_t l;
    int s;
    if (rnd(64) == 0) seq_pos = rnd(seq_pool.size());
    l = seq_pool[seq_pos%seq_pool.size()];
    if (line_busy(l) || in_recall(l) || compack_pend.exists(l)) return;
    s = get_st(l);
    if (s == ST_I) begin
      if (held_count >= l2_cap) return;
      if (issue(rnd(4) == 0 ? REQ_READ_UNIQUE : REQ_READ_SHARED, l, rnd(2), rnd(PARTS), 0))
        seq_pos = (seq_pos + 1) % seq_pool.size();
    end else if ((s == ST_E || s == ST_M) && rnd(4) == 0 && cpsn[l] == 0) begin
      do_store(l);
    end else begin
      void'(issue(s == ST_M ? REQ_WRITE_BACK : REQ_EVICT, l, 0, 0, 0));
    end
  endfunction

  // Pick a random line of the core's own part of ro_pool, which holds the cores' lines in turn
  function automatic addr_t own_ro_line();
    return ro_pool[rnd(ro_pool.size() / MAX_CORES) * MAX_CORES + CORE];
  endfunction

  // Drop one held copy chosen at random
  function automatic void evict_random();
    int skip;
    skip = 0;
    foreach (st[h]) if (!line_busy(h) && !compack_pend.exists(h)) skip++;
    if (skip == 0) return;
    skip = rnd(skip);
    foreach (st[h])
    if (!line_busy(h) && !compack_pend.exists(h)) begin
      if (skip == 0) begin
        void'(issue(REQ_EVICT, h, 0, 0, 0));
        return;
      end
      skip--;
    end
  endfunction

  // Read a random line of the core's own part of ro_pool that is neither held nor open
  function automatic void read_own_table();
    addr_t l;
    for (int k = 0; k < 32; k++) begin
      l = own_ro_line();
      if (get_st(l) == ST_I && !line_busy(l) && !compack_pend.exists(l)) begin
        void'(issue(REQ_READ_SHARED, l, rnd(2), 0, 0));
        return;
      end
    end
  endfunction

  // Pick a random action on one line
  function automatic void random_action();
    addr_t l;
    bit ro_line;
    int s;
    int r;

    // Keep half the transaction IDs free for a range recall in progress
    if (rjobs.size() != 0 && line_tx.num() - writebacks_open() >= TXNS / 2) return;
    if (seq_pool.size() != 0 && rnd(100) < l2_seq_pct) begin
      seq_action();
      return;
    end
    if (l2_ro_pct != 0 && ro_pool.size() != 0 && rnd(100) < l2_ro_pct) begin
      if (l2_private && ro_pool.size() >= 2 * MAX_CORES)
        l = own_ro_line();
      else l = ro_pool[rnd(ro_pool.size())];
      ro_line = 1;
    end else if (core_pool.size() != 0) begin
      l = core_pool[rnd(core_pool.size())];
      ro_line = 0;
    end else return;
    if (line_busy(l) || in_recall(l) || compack_pend.exists(l)) return;
    s = get_st(l);
    r = rnd(100);

    // Drop something when the cache is full
    if (held_count >= l2_cap && s == ST_I) begin
      foreach (st[h])
      if (!line_busy(h)) begin
        void'(issue(st[h] == ST_M ? REQ_WRITE_BACK : REQ_EVICT, h, 0, 0, 0));
        break;
      end
      return;
    end
    if (l2_read_evict) begin
      if (!l2_no_evict && held_count > 8 && rnd(2) == 0) begin
        foreach (st[h])
        if (!line_busy(h) && !compack_pend.exists(h)) begin
          void'(issue(REQ_EVICT, h, 0, 0, 0));
          break;
        end
      end else begin
        for (int k = 0; k < 4 && (get_st(l) != ST_I || line_busy(l)); k++)
        l = l2_private ? own_ro_line() : ro_pool[rnd(ro_pool.size())];
        if (get_st(l) == ST_I && !line_busy(l) && !compack_pend.exists(l))
          void'(issue(REQ_READ_SHARED, l, rnd(2), 0, 0));
      end
      return;
    end
    case (s)
      ST_I: begin
        if (ro_line || r < 50) void'(issue(REQ_READ_SHARED, l, rnd(2), rnd(PARTS), 0));
        else void'(issue(REQ_READ_UNIQUE, l, rnd(2), rnd(PARTS), 0));
      end
      ST_S, ST_RO: begin
        if (r < 40 || (ro_line && r < 80)) ref_model.check_copy(CORE, l, cp[l], cpsn[l]);
        else if (r < 80 && s == ST_S && !ro_line)
          void'(issue(REQ_CLEAN_UNIQUE, l, rnd(2), rnd(PARTS), 0));
        else void'(issue(REQ_EVICT, l, 0, 0, 0));
      end
      ST_E: begin
        if (r < 50 && !ro_line && cpsn[l] == 0) do_store(l);
        else if (r < 80) ref_model.check_copy(CORE, l, cp[l], cpsn[l]);
        else void'(issue(REQ_EVICT, l, 0, 0, 0));
      end
      ST_M: begin
        if (r < 40 && cpsn[l] == 0) do_store(l);
        else if (r < 60) ref_model.check_copy(CORE, l, cp[l], cpsn[l]);
        else void'(issue(REQ_WRITE_BACK, l, 0, 0, 0));
      end
      default: ;
    endcase
  endfunction

  // Run a directed command; return 1 once it has been taken
  function automatic bit directed_cmd(l2_cmd_t c);
    int s;
    l2_done_t d;
    s = get_st(c.line);
    case (c.op)
      CMD_STORE: begin
        if (line_busy(c.line)) return 0;
        d = '{default: 0};
        d.op = c.op;
        d.line = c.line;
        d.done = cycle;
        if (s == ST_E || s == ST_M) begin
          do_store(c.line);
          d.rsp = 0;
        end else d.rsp = -1;
        l2_done_q[CORE].push_back(d);
        return 1;
      end
      CMD_LOAD: begin
        if (line_busy(c.line)) return 0;
        d = '{default: 0};
        d.op = c.op;
        d.line = c.line;
        d.done = cycle;
        d.rsp = (s == ST_I) ? -1 : 0;
        if (s != ST_I) ref_model.check_copy(CORE, c.line, cp[c.line], cpsn[c.line]);
        l2_done_q[CORE].push_back(d);
        return 1;
      end
      CMD_FLUSH: begin
        flushing = 1;
        return 1;
      end
      default: return issue(c.op, c.line, c.beat, c.part, 1);
    endcase
  endfunction

  // Write back or drop one held line per cycle while flushing
  function automatic void flush_step();
    l2_done_t d;
    foreach (st[h])
    if (!line_busy(h) && !compack_pend.exists(h)) begin
      void'(issue(st[h] == ST_M ? REQ_WRITE_BACK : REQ_EVICT, h, 0, 0, 0));
      return;
    end
    if (st.num() == 0 && busy_count == 0) begin
      flushing = 0;
      d = '{default: 0};
      d.op = CMD_FLUSH;
      d.done = cycle;
      l2_done_q[CORE].push_back(d);
    end
  endfunction

  // Progress of range recalls: drop clean copies at once, write back at most one dirty line
  // a cycle
  function automatic void range_step();
    for (int i = 0; i < rjobs.size(); i++) begin
      addr_t keep[$];
      bit left;
      bit may_issue;
      foreach (rjobs[i].todo[k]) begin
        addr_t h;
        h = rjobs[i].todo[k];

        // An accepted offer holds no copy, so the recall does not wait for its pull
        if (get_st(h) == ST_I && (!line_busy(h) || tx[line_tx[h]].pull)) continue;
        if (line_busy(h) || get_st(h) == ST_M) begin
          // Share request slots and transaction IDs with the core's own traffic, half each
          may_issue = !line_busy(h) && !req_valid_next;
          if (l2_rand_on[CORE]) may_issue &= (cycle % 2 == 0) && (writebacks_open() < TXNS / 2);
          if (may_issue) req_valid_next = issue(REQ_WRITE_BACK, h, 0, 0, 0);
          keep.push_back(h);
        end else begin
          set_st(h, ST_I);
        end
      end
      rjobs[i].todo = keep;
      left = (keep.size() != 0);
      if (!left) begin

        // Every copy of the range is gone, RO copies granted since the snoop included
        foreach (st[h])
        if (h >= rjobs[i].lo && h <= rjobs[i].hi && !line_busy(h)) keep.push_back(h);
        foreach (keep[k]) set_st(keep[k], ST_I);
        push_srsp(SRSP_RANGE_ACK, rjobs[i].home, rjobs[i].lo);
        rjobs.delete(i);
        return;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st.delete();
      cp.delete();
      cpsn.delete();
      line_tx.delete();
      compack_pend.delete();
      srsp_q.delete();
      answer_q.delete();
      prompt_q.delete();
      wdat_q.delete();
      credit_q.delete();
      rjobs.delete();
      snoop_log.delete();
      for (int t = 0; t <= TXNS; t++) tx[t] = '{default: 0};
      dup_open = 0;
      credits = 0;
      seen_credit = 0;
      snp_credits_owed = SNP_CREDITS;
      next_snp_credit = 0;
      rng = new(rng_seed(100 + CORE));
      seq_pos = CORE * 16;
      next_req = 0;
      flushing = 0;
      req_valid <= 1'b0;
      req_op <= '0;
      req_addr <= '0;
      req_beat <= 1'b0;
      req_txid <= '0;
      req_part <= '0;
      snp_credit <= 1'b0;
      srsp_valid <= 1'b0;
      srsp_op <= '0;
      srsp_home <= '0;
      srsp_txid <= '0;
      wdat_valid <= 1'b0;
      wdat_home <= '0;
      wdat_beat <= 1'b0;
      wdat_last <= 1'b0;
      wdat_poison <= 1'b0;
      wdat_data <= '0;
    end else begin
      req_valid_next = 0;
      out_valid = 0;
      snp_credit <= 1'b0;
      srsp_valid <= 1'b0;
      wdat_valid <= 1'b0;

      // Take back request credits
      if (req_credit) begin
        credits++;
        seen_credit = 1;
        if (credits > REQ_CREDITS)
          fail($sformatf("core %0d: more than %0d request credits", CORE, REQ_CREDITS));
      end

      // Take responses
      if (rdat_valid) on_rdat();

      // Answer snoops
      if (snp_valid) begin
        snp_seen[snp_op]++;
        if (snp_op == SNP_SHARED || snp_op == SNP_INV) begin
          on_line_snoop(int'(snp_op), addr_t'(snp_addr), snp_home);
          if (!l2_prompt_snoops) give_credit_back();
        end else if (snp_op == SNP_STASH) begin
          on_stash_offer(addr_t'(snp_addr), addr_t'(snp_limit), snp_home);
          if (!l2_prompt_snoops) give_credit_back();
        end else if (snp_op != SNP_RANGE_RECALL && snp_op != SNP_RANGE_INV) begin
          fail($sformatf("core %0d: snoop opcode %0d", CORE, snp_op));
          give_credit_back();
        end else begin
          on_range_snoop(int'(snp_op), addr_t'(snp_addr), addr_t'(snp_limit), snp_home);
        end
      end

      // Pay out snoop credits after the first request credit, unless a test holds them back.
      // A prompt answer takes the credit of its cycle, and other credits wait a cycle.
      prompt_due = prompt_q.size() != 0 && prompt_q[0].t <= cycle && !l2_snp_credit_hold[CORE];
      if (prompt_due) begin
        snp_credit <= 1'b1;
      end else if (!l2_snp_credit_hold[CORE] && seen_credit && snp_credits_owed > 0) begin
        snp_credit <= 1'b1;
        snp_credits_owed--;
      end else if (!l2_snp_credit_hold[CORE] && credit_q.size() != 0 && credit_q[0] <= cycle &&
                   cycle >= next_snp_credit) begin
        void'(credit_q.pop_front());
        snp_credit <= 1'b1;
        next_snp_credit = cycle + snp_credit_gap;
      end

      // Count held and outstanding lines
      held_count = st.num();
      busy_count = line_tx.num();

      // Issue requests
      range_step();
      if (!req_valid_next && cycle >= next_req) begin
        if (l2_cmd_q[CORE].size() != 0) begin
          if (directed_cmd(l2_cmd_q[CORE][0])) begin
            void'(l2_cmd_q[CORE].pop_front());
            req_valid_next = 1;
          end
        end else if (flushing) begin
          flush_step();
          req_valid_next = 1;
        end else if (l2_rand_on[CORE] && l2_evict_over) begin
          if (held_count > l2_cap) evict_random();
          else if (rnd(1000) < l2_rate_milli) read_own_table();
          req_valid_next = 1;
        end else if (l2_rand_on[CORE] && rnd(100) < l2_rate) begin
          random_action();
          req_valid_next = 1;
        end
        if (req_valid_next) next_req = cycle + rnd(l2_req_gap + 1);
      end

      // Send snoop responses, CompAcks and offer answers, the one due first, unless a test holds
      // the offer answers
      answer_due = answer_q.size() != 0 && answer_q[0].t <= cycle && !l2s_answer_hold[CORE];
      if (answer_due && srsp_q.size() != 0) answer_due = answer_q[0].t < srsp_q[0].t;
      if (prompt_due) begin
        check(cycle - prompt_q[0].seen <= 3, $sformatf(
              "core %0d: snoop answer sent %0d cycles after the snoop", CORE,
              cycle - prompt_q[0].seen + 1));
        srsp_valid <= 1'b1;
        srsp_op <= SRSP_OP_W'(prompt_q[0].op);
        srsp_home <= prompt_q[0].home;
        srsp_txid <= TXID_W'(prompt_q[0].txid);
        if (prompt_q[0].offer) begin
          if (prompt_q[0].rec >= 0 && prompt_q[0].rec < l2s_log[CORE].size())
            l2s_log[CORE][prompt_q[0].rec].answered = cycle;
        end else if (prompt_q[0].rec >= 0 && prompt_q[0].rec < snoop_log.size()) begin
          snoop_log[prompt_q[0].rec].answered = cycle;
        end
        void'(prompt_q.pop_front());
      end else if (srsp_q.size() != 0 && srsp_q[0].t <= cycle && !answer_due) begin
        srsp_valid <= 1'b1;
        srsp_op <= SRSP_OP_W'(srsp_q[0].op);
        srsp_home <= srsp_q[0].home;
        srsp_txid <= TXID_W'(srsp_q[0].txid);
        if (srsp_q[0].op == SRSP_RANGE_ACK) range_acks_sent++;
        if (srsp_q[0].rec >= 0 && srsp_q[0].rec < snoop_log.size())
          snoop_log[srsp_q[0].rec].answered = cycle;
        if (srsp_q[0].op == SRSP_COMP_ACK) begin
          if (compack_pend[srsp_q[0].line] == 1) compack_pend.delete(srsp_q[0].line);
          else compack_pend[srsp_q[0].line]--;
        end
        void'(srsp_q.pop_front());
      end else if (answer_due) begin
        srsp_valid <= 1'b1;
        srsp_op <= SRSP_OP_W'(answer_q[0].op);
        srsp_home <= answer_q[0].home;
        srsp_txid <= TXID_W'(answer_q[0].txid);
        if (answer_q[0].rec >= 0 && answer_q[0].rec < l2s_log[CORE].size())
          l2s_log[CORE][answer_q[0].rec].answered = cycle;
        void'(answer_q.pop_front());
      end

      // Send write data
      if (wdat_q.size() != 0 && wdat_q[0].t <= cycle) begin
        wdat_valid  <= 1'b1;
        wdat_home   <= wdat_q[0].home;
        wdat_beat   <= wdat_q[0].beat;
        wdat_last   <= wdat_q[0].last;
        wdat_poison <= wdat_q[0].psn;
        wdat_data   <= wdat_q[0].data;
        if (wdat_q[0].last && wdat_q[0].rec >= 0 && wdat_q[0].rec < snoop_log.size())
          snoop_log[wdat_q[0].rec].data_done = cycle;
        void'(wdat_q.pop_front());
      end
      // Print what is still open when the watchdog fires
      if (dump_state && !dumped) begin
        dumped = 1;
        $display("core %0d: %0d credits, %0d held, %0d srsp and %0d wdat queued, %0d range jobs",
                 CORE, credits, st.num(), srsp_q.size(), wdat_q.size(), rjobs.size());
        for (int t = 0; t < TXNS; t++)
        if (tx[t].busy)
          $display(
              "  txid %0d op %0d line %h issued %0d, %0d messages",
              t,
              tx[t].op,
              tx[t].line,
              tx[t].t_issue,
              tx[t].msgs
          );
      end

      // Drive the request chosen this cycle
      req_valid <= out_valid;
      if (out_valid) begin
        req_op   <= REQ_OP_W'(out_op);
        req_addr <= LINE_W'(out_line);
        req_beat <= out_beat;
        req_txid <= TXID_W'(out_txid);
        req_part <= PART_W'(out_part);
      end
      l2_busy[CORE] = line_tx.num() + srsp_q.size() + answer_q.size() + wdat_q.size() + rjobs.size();
      l2_credits[CORE] = credits;
      l2_open[CORE] = line_tx.num();
    end
  end

endmodule
