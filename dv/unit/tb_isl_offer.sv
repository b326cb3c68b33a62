// Offer table unit test

module tb_isl_offer;

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;
  parameter P_OFFERS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam RANDOM_CYCLES = 20000;
  localparam RESET_AT = 7000;
  localparam DRAIN_CYCLES = 400;
  localparam WATCHDOG_CYCLES = 100000;

  // Reference entry states: an entry is known by index only once its offer is sent
  localparam REF_ANSWER = 1;
  localparam REF_PULL = 2;
  localparam REF_NONE = 3;

  typedef struct {
    logic [LINE_W-1:0] line;
    int core;
    int part;
  } offer_t;

  typedef struct {
    int state;
    logic [LINE_W-1:0] line;
    int core;
    int part;
    int txid;
  } entry_t;

  typedef struct {
    int idx;
    int core;
    int due;
    bit accept;
    int txid;
  } answer_t;

  typedef struct {
    int core;
    logic [SRSP_OP_W-1:0] op;
    logic [HOME_LOCAL_W-1:0] home;
  } bad_t;

  // Design ports
  logic clk;
  logic rst_n;
  logic tp_sa_valid;
  logic [STASH_TAG_W-1:0] tp_sa_tag;
  logic tp_sa_err;
  logic [LINE_W-1:0] tp_sa_addr;
  logic sn_snp_wait;
  logic [P_CORES-1:0] sn_snp_tgt;
  wire [P_CORES-1:0] of_sn_acc;
  logic [SNP_OP_W-1:0] sn_snp_op;
  logic [LINE_W-1:0] sn_snp_addr;
  logic [LINE_W-1:0] sn_snp_limit;
  logic [HOME_LOCAL_W-1:0] sn_snp_home;
  wire [P_CORES-1:0] of_snp_tgt;
  wire [P_CORES-1:0] xb_snp_acc;
  wire [SNP_OP_W-1:0] of_snp_op;
  wire [LINE_W-1:0] of_snp_addr;
  wire [LINE_W-1:0] of_snp_limit;
  wire [HOME_LOCAL_W-1:0] of_snp_home;
  logic [P_CORES-1:0] xb_sr_valid;
  logic [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  logic [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  logic [P_CORES*TXID_W-1:0] xb_sr_txid;
  wire of_pl_valid;
  logic fe_rq_ready;
  wire [CORE_W-1:0] of_pl_core;
  wire [LINE_W-1:0] of_pl_addr;
  wire [TXID_W-1:0] of_pl_txid;
  wire [PART_W-1:0] of_pl_part;
  wire of_err_valid;
  wire [2:0] of_err_kind;
  wire [LINE_W-1:0] of_err_addr;
  wire [15:0] of_err_info;
  wire of_err_more;
  wire of_cnt_offer;
  wire of_cnt_accept;
  wire of_cnt_skip;

  // Cores with an SNP credit this cycle
  logic [P_CORES-1:0] credit;

  // Inputs of the next cycle, applied together after the edge
  logic s_sa_valid;
  logic [STASH_TAG_W-1:0] s_sa_tag;
  logic s_sa_err;
  logic [LINE_W-1:0] s_sa_addr;
  logic s_snp_wait;
  logic [P_CORES-1:0] s_snp_tgt;
  logic [SNP_OP_W-1:0] s_snp_op;
  logic [LINE_W-1:0] s_snp_addr;
  logic [LINE_W-1:0] s_snp_limit;
  logic [HOME_LOCAL_W-1:0] s_snp_home;
  logic [P_CORES-1:0] s_sr_valid;
  logic [P_CORES*SRSP_OP_W-1:0] s_sr_op;
  logic [P_CORES*HOME_LOCAL_W-1:0] s_sr_home;
  logic [P_CORES*TXID_W-1:0] s_sr_txid;
  logic s_rq_ready;
  logic [P_CORES-1:0] s_credit;
  bit rst_q;

  isl_offer #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA),
      .P_OFFERS(P_OFFERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tp_sa_valid  (tp_sa_valid),
      .tp_sa_tag    (tp_sa_tag),
      .tp_sa_err    (tp_sa_err),
      .tp_sa_addr   (tp_sa_addr),
      .sn_snp_wait  (sn_snp_wait),
      .sn_snp_tgt   (sn_snp_tgt),
      .of_sn_acc    (of_sn_acc),
      .sn_snp_op    (sn_snp_op),
      .sn_snp_addr  (sn_snp_addr),
      .sn_snp_limit (sn_snp_limit),
      .sn_snp_home  (sn_snp_home),
      .of_snp_tgt   (of_snp_tgt),
      .xb_snp_acc   (xb_snp_acc),
      .of_snp_op    (of_snp_op),
      .of_snp_addr  (of_snp_addr),
      .of_snp_limit (of_snp_limit),
      .of_snp_home  (of_snp_home),
      .xb_sr_valid  (xb_sr_valid),
      .xb_sr_op     (xb_sr_op),
      .xb_sr_home   (xb_sr_home),
      .xb_sr_txid   (xb_sr_txid),
      .of_pl_valid  (of_pl_valid),
      .fe_rq_ready  (fe_rq_ready),
      .of_pl_core   (of_pl_core),
      .of_pl_addr   (of_pl_addr),
      .of_pl_txid   (of_pl_txid),
      .of_pl_part   (of_pl_part),
      .of_err_valid (of_err_valid),
      .of_err_kind  (of_err_kind),
      .of_err_addr  (of_err_addr),
      .of_err_info  (of_err_info),
      .of_err_more  (of_err_more),
      .of_cnt_offer (of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip  (of_cnt_skip)
  );

  // Accept snoops as the crossbar would, for every shown core with a credit
  assign xb_snp_acc = of_snp_tgt & credit;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model
  offer_t unsent[$];
  entry_t ent[P_OFFERS];
  answer_t answers[$];
  int held;
  bit ack_q;
  offer_t ack_q_offer;
  bit exp_offer[int];
  bit exp_skip[int];
  bit exp_accept[int];
  bad_t exp_err[int];
  bit exp_more[int];
  int several_bad;

  // Inputs of the cycle now ending
  bit in_reset;
  logic [P_CORES-1:0] eng_tgt;
  bit eng_new;
  logic [P_CORES-1:0] eng_new_tgt;
  bit pl_stall_prev;
  logic [CORE_W+LINE_W+TXID_W+PART_W-1:0] pl_prev;

  // Stimulus settings of the current phase
  int ack_pct;
  int err_ack_pct;
  int hint_pct;
  int accept_pct;
  int answer_delay_max;
  int bad_pct;
  int ready_pct;
  int credit_pct;
  int snoop_pct;
  logic [P_CORES-1:0] starved;

  // Results
  int cycle;
  int checks;
  int errors;
  logic [LINE_W-1:0] line_next;
  int offers;
  int skips;
  int sent;
  int accepts;
  int declines;
  int takes;
  int bad_answers;
  int answers_together;
  int offers_held_back;
  int pull_stalls;
  int offers_unsent_max;
  int offers_beside_snoops;
  bit offer_turn;
  bit offer_turn_prev;
  bit offers_waiting_prev;
  bit engine_denied_prev;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  function automatic logic [HOME_LOCAL_W-1:0] offer_home(input int idx);
    logic [HOME_LOCAL_W-1:0] home;
    home = '0;
    home[HOME_IDX_W+:HOME_KIND_W] = HOME_SNOOP;
    home[HOME_IDX_W-1:0] = HOME_IDX_W'(idx);
    return home;
  endfunction

  // Expected ERR_PROTO_INFO: core, SRSP op, WDAT clear, SRSP set, home tag
  function automatic logic [15:0] proto_info(input bad_t bad);
    return {3'(bad.core), 3'(bad.op), 1'b0, 1'b1, bad.home};
  endfunction

  function automatic int onehot_index(input logic [P_CORES-1:0] vec);
    for (int c = 0; c < P_CORES; c++) if (vec[c]) return c;
    return -1;
  endfunction

  task automatic clear_model();
    unsent.delete();
    answers.delete();
    for (int e = 0; e < P_OFFERS; e++) ent[e].state = REF_NONE;
    held  = 0;
    ack_q = 1'b0;
    exp_offer.delete();
    exp_skip.delete();
    exp_accept.delete();
    exp_err.delete();
    exp_more.delete();
    eng_tgt = '0;
    eng_new = 1'b0;
    offer_turn_prev = 1'b0;
    offers_waiting_prev = 1'b0;
    engine_denied_prev = 1'b0;
    pl_stall_prev = 1'b0;
  endtask

  task automatic idle_inputs();
    tp_sa_valid = 1'b0;
    tp_sa_tag = '0;
    tp_sa_err = 1'b0;
    tp_sa_addr = '0;
    sn_snp_wait = 1'b0;
    sn_snp_tgt = '0;
    sn_snp_op = SNP_INV;
    sn_snp_addr = '0;
    sn_snp_limit = '0;
    sn_snp_home = '0;
    xb_sr_valid = '0;
    xb_sr_op = '0;
    xb_sr_home = '0;
    xb_sr_txid = '0;
    fe_rq_ready = 1'b0;
    credit = '0;
    s_sr_op = '0;
    s_sr_home = '0;
    s_sr_txid = '0;
  endtask

  // Check the outputs of the cycle now ending and move the model over the edge
  task automatic check_cycle();
    int   allocs;
    int   frees;
    int   lowest_bad;
    bad_t bad;
    int   shown_core;
    int   idx;
    bit   waiting_now;
    allocs = 0;
    frees = 0;
    waiting_now = unsent.size() != 0;

    // Count pulses and the error log
    check(of_cnt_offer == exp_offer.exists(cycle), $sformatf(
          "offer pulse %0b, expected %0b", of_cnt_offer, exp_offer.exists(cycle)));
    check(of_cnt_skip == exp_skip.exists(cycle), $sformatf(
          "skip pulse %0b, expected %0b", of_cnt_skip, exp_skip.exists(cycle)));
    check(of_cnt_accept == exp_accept.exists(cycle), $sformatf(
          "accept pulse %0b, expected %0b", of_cnt_accept, exp_accept.exists(cycle)));
    check(of_err_valid == exp_err.exists(cycle), $sformatf(
          "error valid %0b, expected %0b", of_err_valid, exp_err.exists(cycle)));
    if (of_err_valid && exp_err.exists(cycle)) begin
      check(of_err_kind == 3'd5 && of_err_info == proto_info(exp_err[cycle]), $sformatf(
            "error kind %0d info %h, expected kind 5 info %h",
            of_err_kind,
            of_err_info,
            proto_info(
                exp_err[cycle]
            )
            ));
      check(of_err_more == exp_more[cycle], $sformatf(
            "error flagged %0b for further answers, expected %0b", of_err_more, exp_more[cycle]));
    end
    exp_more.delete(cycle);
    exp_offer.delete(cycle);
    exp_skip.delete(cycle);
    exp_accept.delete(cycle);
    exp_err.delete(cycle);

    // Take an entry for the acknowledgment registered last cycle
    if (ack_q) begin
      if (held < P_OFFERS) begin
        unsent.push_back(ack_q_offer);
        allocs = 1;
        offers++;
        exp_offer[cycle+1] = 1'b1;
      end else begin
        skips++;
        exp_skip[cycle+1] = 1'b1;
      end
    end
    ack_q = tp_sa_valid && !tp_sa_err && tp_sa_tag[STAG_L2];
    ack_q_offer = '{
        line: tp_sa_addr,
        core: tp_sa_tag[STAG_CORE_LSB+:STASH_CORE_W],
        part: tp_sa_tag[STAG_PART_LSB+:PART_W]
    };

    // Pull: held while the queue is full, taken once
    if (of_pl_valid) begin
      int found;
      found = -1;
      for (int e = 0; e < P_OFFERS; e++)
      if (found < 0 && ent[e].state == REF_PULL && ent[e].line == of_pl_addr &&
          ent[e].core == of_pl_core && ent[e].txid == of_pl_txid && ent[e].part == of_pl_part)
        found = e;
      check(found >= 0, $sformatf(
            "pull of line %h core %0d txid %0d partition %0d matches no accepted offer",
            of_pl_addr,
            of_pl_core,
            of_pl_txid,
            of_pl_part
            ));
      if (pl_stall_prev)
        check(pl_prev == {of_pl_core, of_pl_addr, of_pl_txid, of_pl_part},
              "pull changed while the request queue was full");
      if (fe_rq_ready && found >= 0) begin
        ent[found].state = REF_NONE;
        frees++;
        takes++;
        exp_accept[cycle+1] = 1'b1;
      end
      if (!fe_rq_ready) pull_stalls++;
    end else begin
      check(!pl_stall_prev, "pull withdrawn while the request queue was full");
    end
    pl_stall_prev = of_pl_valid && !fe_rq_ready;
    pl_prev = {of_pl_core, of_pl_addr, of_pl_txid, of_pl_part};

    // Answers of the cycle, matched against the entries as the cycle began
    lowest_bad = -1;
    begin
      int good;
      int bads;
      good = 0;
      bads = 0;
      for (int c = 0; c < P_CORES; c++) begin
        logic [SRSP_OP_W-1:0] op;
        logic [HOME_LOCAL_W-1:0] home;
        int a_idx;
        if (!xb_sr_valid[c]) continue;
        op = xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W];
        home = xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W];
        a_idx = home[HOME_IDX_W-1:0];
        if ((op == SRSP_STASH_ACCEPT || op == SRSP_STASH_DECLINE) &&
            home[HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP && a_idx < P_OFFERS &&
            ent[a_idx].state == REF_ANSWER && ent[a_idx].core == c) begin
          good++;
          if (op == SRSP_STASH_ACCEPT) begin
            ent[a_idx].state = REF_PULL;
            ent[a_idx].txid  = xb_sr_txid[c*TXID_W+:TXID_W];
            accepts++;
          end else begin
            ent[a_idx].state = REF_NONE;
            frees++;
            declines++;
          end
        end else begin
          bads++;
          if (lowest_bad < 0) begin
            lowest_bad = c;
            bad = '{core: c, op: op, home: home};
          end
        end
      end
      if (good > 1) answers_together++;
      if (lowest_bad >= 0) begin
        exp_err[cycle+2]  = bad;
        exp_more[cycle+2] = bads > 1;
        bad_answers++;
        if (bads > 1) several_bad++;
      end
    end

    // Snoop output: the engine and the offers take turns while both wait
    offer_turn = of_snp_op == SNP_STASH;
    check(!offer_turn || offers_waiting_prev, "offer turn taken with no offer waiting");
    check(offer_turn || !offers_waiting_prev || offer_turn_prev,
          "waiting offer not given the turn after the engine's");
    if (eng_tgt != '0 && offer_turn) begin
      check(!engine_denied_prev, "snoop of the engine kept off the output two cycles running");
      offers_beside_snoops++;
    end
    engine_denied_prev = (eng_tgt != '0) && offer_turn;
    offer_turn_prev = offer_turn;
    offers_waiting_prev = waiting_now;
    if (!offer_turn) begin
      check(
          of_snp_tgt == eng_tgt && of_snp_op == sn_snp_op && of_snp_addr == sn_snp_addr &&
                of_snp_home == sn_snp_home && of_sn_acc == xb_snp_acc,
          $sformatf(
          "engine snoop to %b not shown as it is (shown %b op %0d)", eng_tgt, of_snp_tgt, of_snp_op
          ));
      if (eng_tgt != '0 && unsent.size() != 0) offers_held_back++;
    end else if (of_snp_tgt != '0) begin
      shown_core = onehot_index(of_snp_tgt);
      idx = of_snp_home[HOME_IDX_W-1:0];
      check($onehot(of_snp_tgt
            ) && of_snp_op == SNP_STASH && of_snp_limit == '0 &&
                of_snp_home[HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP && idx < P_OFFERS,
            $sformatf(
            "offer shown to %b op %0d limit %h home %h",
            of_snp_tgt,
            of_snp_op,
            of_snp_limit,
            of_snp_home
            ));
      check(of_sn_acc == '0, "snoop engine accepted while an offer was shown");
      if (xb_snp_acc != '0 && idx < P_OFFERS) begin
        int found;
        found = -1;
        foreach (unsent[i])
        if (found < 0 && unsent[i].line == of_snp_addr && unsent[i].core == shown_core) found = i;
        check(
            found >= 0, $sformatf(
            "offer of line %h to core %0d sent with no such offer waiting", of_snp_addr, shown_core
            ));
        check(ent[idx].state == REF_NONE, $sformatf("offer sent on entry %0d still in use", idx));
        if (found >= 0) begin
          ent[idx] = '{
              state: REF_ANSWER,
              line: unsent[found].line,
              core: unsent[found].core,
              part: unsent[found].part,
              txid: 0
          };
          unsent.delete(found);
          sent++;
          answers.push_back('{idx: idx, core: shown_core,
                            due: cycle + 1 + $urandom_range(0, answer_delay_max),
                            accept: $urandom_range(1, 100) <= accept_pct,
                            txid: $urandom_range(0, (1 << TXID_W) - 1)});
        end
      end
    end

    held = held + allocs - frees;
    if (unsent.size() > offers_unsent_max) offers_unsent_max = unsent.size();

    // Snoop engine: a snoop announced this cycle shows from the next
    eng_tgt = eng_new ? eng_new_tgt : (eng_tgt & ~of_sn_acc);
  endtask

  // Pick the inputs of the next cycle
  task automatic drive_cycle();
    logic [P_CORES-1:0] lane_used;

    // Stash acknowledgment
    s_sa_valid = $urandom_range(1, 100) <= ack_pct;
    s_sa_err = $urandom_range(1, 100) <= err_ack_pct;
    s_sa_tag = $urandom;
    s_sa_tag[STAG_L2] = $urandom_range(1, 100) <= hint_pct;
    s_sa_tag[STAG_CORE_LSB+:STASH_CORE_W] = $urandom_range(0, P_CORES - 1);
    line_next = line_next + 1 + $urandom_range(0, 3);
    s_sa_addr = line_next;

    // Snoop engine
    eng_new = (eng_tgt == '0) && ($urandom_range(1, 100) <= snoop_pct);
    eng_new_tgt = $urandom_range(1, (1 << P_CORES) - 1);
    s_snp_wait = eng_new || (eng_tgt != '0);
    s_snp_tgt = eng_tgt;
    s_snp_op = (eng_tgt != '0) ? SNP_INV : SNP_SHARED;
    s_snp_addr = $urandom;
    s_snp_limit = '0;
    s_snp_home = {HOME_SNOOP, 6'($urandom_range(0, 15))};

    // Credits, with some cores starved for a while
    if ($urandom_range(0, 99) == 0)
      starved = $urandom_range(0, 1) ? '0 : (1 << $urandom_range(0, P_CORES - 1));
    for (int c = 0; c < P_CORES; c++)
      s_credit[c] = !starved[c] && ($urandom_range(1, 100) <= credit_pct);

    // Answers due, in any order, one per core
    lane_used  = '0;
    s_sr_valid = '0;
    answers.shuffle();
    for (int i = 0; i < answers.size(); i++) begin
      int c;
      c = answers[i].core;
      if (answers[i].due <= cycle + 1 && !lane_used[c]) begin
        lane_used[c] = 1'b1;
        s_sr_valid[c] = 1'b1;
        s_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = answers[i].accept ? SRSP_STASH_ACCEPT :
            SRSP_STASH_DECLINE;
        s_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = offer_home(answers[i].idx);
        s_sr_txid[c*TXID_W+:TXID_W] = answers[i].txid;
        answers.delete(i);
        i--;
      end
    end

    // Answers that name no waiting entry
    for (int c = 0; c < P_CORES; c++) begin
      if (lane_used[c] || $urandom_range(1, 1000) > bad_pct) continue;
      s_sr_valid[c] = 1'b1;
      s_sr_txid[c*TXID_W+:TXID_W] = $urandom;
      s_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = $urandom_range(0, 1) ? SRSP_STASH_ACCEPT :
          SRSP_STASH_DECLINE;
      case ($urandom_range(
          0, 3
      ))
        0: begin
          s_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = $urandom_range(6, 7);
          s_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = offer_home($urandom_range(0, P_OFFERS - 1));
        end
        1: begin
          int idx;
          idx = $urandom_range(0, P_OFFERS - 1);
          if (ent[idx].state == REF_ANSWER && ent[idx].core == c)
            s_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = 3'd7;
          s_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = offer_home(idx);
        end
        2: begin
          s_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = offer_home($urandom_range(0, P_OFFERS - 1));
          s_sr_home[c*HOME_LOCAL_W+HOME_IDX_W+:HOME_KIND_W] = HOME_GRANT;
        end
        default: begin
          s_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] =
              offer_home($urandom_range(P_OFFERS, (1 << HOME_IDX_W) - 1));
        end
      endcase
    end

    s_rq_ready = $urandom_range(1, 100) <= ready_pct;

    // Apply them after the edge, so the design samples this cycle's values
    tp_sa_valid <= s_sa_valid;
    tp_sa_err <= s_sa_err;
    tp_sa_tag <= s_sa_tag;
    tp_sa_addr <= s_sa_addr;
    sn_snp_wait <= s_snp_wait;
    sn_snp_tgt <= s_snp_tgt;
    sn_snp_op <= s_snp_op;
    sn_snp_addr <= s_snp_addr;
    sn_snp_limit <= s_snp_limit;
    sn_snp_home <= s_snp_home;
    xb_sr_valid <= s_sr_valid;
    xb_sr_op <= s_sr_op;
    xb_sr_home <= s_sr_home;
    xb_sr_txid <= s_sr_txid;
    fe_rq_ready <= s_rq_ready;
    credit <= s_credit;
  endtask

  // Run the model and the stimulus at every edge
  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      clear_model();
      if (!rst_n && rst_q) begin
        check(
            !of_pl_valid && of_snp_tgt == '0 && !of_err_valid && !of_cnt_offer &&
                  !of_cnt_skip && !of_cnt_accept,
            "outputs busy during reset");
      end
    end else begin
      check_cycle();
      drive_cycle();
    end
    rst_q <= !rst_n;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_isl_offer: FAIL, watchdog at cycle %0d", cycle);
  end

  task automatic set_phase(input int ack, input int hint, input int accept, input int delay,
                           input int bad, input int ready, input int cred, input int snoop);
    ack_pct = ack;
    err_ack_pct = 10;
    hint_pct = hint;
    accept_pct = accept;
    answer_delay_max = delay;
    bad_pct = bad;
    ready_pct = ready;
    credit_pct = cred;
    snoop_pct = snoop;
    starved = '0;
  endtask

  task automatic wait_idle(input string what);
    int start;
    start = cycle;
    set_phase(0, 0, 50, 4, 0, 100, 100, 0);
    foreach (answers[i])
      if (answers[i].due > cycle + 8) answers[i].due = cycle + $urandom_range(2, 8);
    repeat (3) @(posedge clk);
    while ((unsent.size() != 0 || answers.size() != 0 || held != 0 || ack_q || tp_sa_valid) &&
           cycle < start + DRAIN_CYCLES)
      @(posedge clk);
    repeat (4) @(posedge clk);
    check(unsent.size() == 0 && answers.size() == 0 && held == 0, $sformatf(
          "%s: %0d offers unsent, %0d answers due, %0d entries held after the drain",
          what,
          unsent.size(),
          answers.size(),
          held
          ));
    check(!of_pl_valid && of_snp_tgt == '0, $sformatf("%s: table not idle after the drain", what));
    $display(
        "tb_isl_offer: %s, %0d offers, %0d skips, %0d sent, %0d accepts, %0d declines, %0d pulls",
        what, offers, skips, sent, accepts, declines, takes);
  endtask

  task automatic do_reset();
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1 in_reset = 1'b0;
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    line_next = '0;
    void'($urandom(32'h0FFE));
    rst_n = 1'b0;
    in_reset = 1'b1;
    idle_inputs();
    clear_model();
    set_phase(0, 0, 50, 4, 0, 100, 100, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1 in_reset = 1'b0;

    // One offer at a time, every answer kind
    $display("tb_isl_offer: single offers");
    set_phase(5, 100, 50, 3, 0, 100, 100, 0);
    repeat (600) @(posedge clk);
    wait_idle("single offers");
    check(accepts > 0 && declines > 0, "single offers: both answers seen");

    // Fill the table with no answers, then skip
    $display("tb_isl_offer: full table");
    set_phase(60, 100, 100, 5000, 0, 100, 100, 0);
    err_ack_pct = 0;
    repeat (200) @(posedge clk);
    check(skips > 0, "full table: no offer skipped");
    wait_idle("full table");

    // Busy snoop engine, cores short of credits and a stalled request queue
    $display("tb_isl_offer: snoops, credits and stalls");
    set_phase(30, 80, 70, 10, 0, 30, 60, 4);
    repeat (3000) @(posedge clk);
    wait_idle("snoops, credits and stalls");
    check(offers_held_back > 0 && pull_stalls > 0, "held-back offers and stalled pulls not seen");

    // Answers that name no waiting entry, among good ones
    $display("tb_isl_offer: protocol errors");
    set_phase(30, 80, 60, 6, 20, 80, 80, 2);
    repeat (3000) @(posedge clk);
    wait_idle("protocol errors");
    check(bad_answers > 0, "no protocol error injected");
    if (P_CORES >= 4) check(several_bad > 0, "no cycle with stray answers of several cores");

    // Everything at once, with a reset in flight
    $display("tb_isl_offer: random traffic with a reset in flight");
    set_phase(40, 70, 60, 12, 5, 60, 70, 3);
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      @(posedge clk);
      if (c == RESET_AT) begin
        $display("tb_isl_offer: reset at cycle %0d with %0d entries held", cycle, held);
        do_reset();
        set_phase(40, 70, 60, 12, 5, 60, 70, 3);
        tp_sa_valid = 1'b1;
        tp_sa_err = 1'b0;
        tp_sa_tag = '0;
        tp_sa_tag[STAG_L2] = 1'b1;
        tp_sa_addr = ++line_next;
      end
      if (c % 5000 == 0) begin
        $display("tb_isl_offer: cycle %0d, %0d offers, %0d sent, %0d pulls, %0d errors logged",
                 cycle, offers, sent, takes, bad_answers);
      end
    end
    wait_idle("random traffic");
    check(answers_together > 0, "no two answers arrived together");

    $display(
        "tb_isl_offer: %0d protocol errors, %0d with stray answers of several cores, %0d stalled pull cycles",
        bad_answers, several_bad, pull_stalls);
    $display("tb_isl_offer: %0d cycles an offer waited beside a snoop, %0d it went out beside one",
             offers_held_back, offers_beside_snoops);
    check(offers_beside_snoops > 0, "no offer took its turn beside a waiting snoop");
    $display("tb_isl_offer: at most %0d offers waiting to be sent", offers_unsent_max);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_offer: FAIL");
    $display("tb_isl_offer: PASS");
    $finish;
  end

endmodule
