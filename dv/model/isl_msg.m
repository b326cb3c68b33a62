-- Isotherm LLC message protocol model

const
  CORES: 2;
  LINES: 2;
  WAYS: 2;
  -- Line 1 lies inside the read-only window, line 0 outside it
  WIN_LINE: 1;
  -- Enable memory DECERR on the first fill beat
  FILL_ERRORS: true;
  -- Feature switches, so that each run stays within five minutes
  PARTIAL_STASH: true;
  STASH: true;
  WINDOWS: true;
  COMMITS: true;
  -- Offer stashed lines to the L2 that the stash names
  L2_STASH: false;
  -- Offer table entries of the slice
  OFFERS: 1;
  -- Stash only the line in the window, so that an L2 stash window run stays within five minutes
  STASH_WINDOW_LINE_ONLY: false;
  -- Opening waits for fills, snoops and grants in the range before the range recall
  DRAIN_WAIT: true;
  -- A full-line stash over holders is acknowledged at the last SnpInv answer, not at its pass
  STASH_ACK_AT_LAST_ANSWER: true;
  -- A partial stash over holders recalls them before it merges
  PARTIAL_RECALL_FIRST: true;
  -- The L2 accepts an offer only with no copy and no request outstanding on the line
  ACCEPT_RULE: true;
  -- Requests and stashes issued in one run, which bounds its depth
  BUDGET: 6;
  -- Configuration commits and window transitions in one run
  CONFIG_BUDGET: 2;

type
  Core: scalarset(CORES);
  Line: 0..LINES-1;
  Way: 0..WAYS-1;
  Offer: 0..OFFERS-1;

  CacheState: enum { C_I, C_S, C_E, C_M, C_RO };
  ReqOp: enum { R_NONE, R_RS, R_RU, R_CU, R_WB, R_EV };
  RspOp: enum { P_DATA, P_GRANT, P_WRITE_GO, P_WRITE_STALE, P_EVICT_ACK, P_ERROR };
  Grant: enum { G_NONE, G_S, G_E, G_RO };
  SnpOp: enum { N_SHARED, N_INV };
  AckOp: enum { A_NONE, A_ACK, A_DATA };
  RangeOp: enum { X_NONE, X_RECALL, X_INV };
  WaitAck: enum { W_NONE, W_ACK, W_DATA, W_EARLY };
  WinState: enum { WS_CLOSED, WS_DRAIN, WS_RECALL, WS_SWEEP, WS_OPEN, WS_CLOSING };
  Purpose: enum { U_RS, U_RS_RO, U_RU, U_CU, U_STASH_FULL, U_STASH_PART, U_VICTIM };
  StashOp: enum { T_NONE, T_FULL, T_PART };
  StashAck: enum { K_NONE, K_OKAY, K_SLVERR };
  WbKind: enum { K_VICTIM, K_WRITE_GO };
  -- SnpStash in flight, StashAccept or StashDecline in flight, pull waiting to issue
  OfferState: enum { F_FREE, F_SENT, F_ACCEPTED, F_DECLINED, F_PULL };

  CoreSet: array [Core] of boolean;

  Response: record
    valid: boolean;
    op: RspOp;
    grant: Grant;
    fresh: boolean;
  end;

  DataBeat: record
    valid: boolean;
    fresh: boolean;
  end;

  SnoopEntry: record
    valid: boolean;
    op: SnpOp;
    wait: array [Core] of WaitAck;
    has_data: boolean;
    fresh: boolean;
    purpose: Purpose;
    requester: Core;
    to_wb: boolean;
  end;

  Mshr: record
    valid: boolean;
    kind: Purpose;
    target: array [Core] of boolean;
    class: Grant;
    merged: boolean;
    first_sent: boolean;
    way: Way;
    fresh: boolean;
  end;

  WbEntry: record
    valid: boolean;
    kind: WbKind;
    core: Core;
    need_snoop: boolean;
    has_data: boolean;
    fresh: boolean;
  end;

  WriteAddr: record
    valid: boolean;
    fresh: boolean;
  end;

  Hint: record
    valid: boolean;
    core: Core;
  end;

  OfferEntry: record
    state: OfferState;
    line: Line;
    core: Core;
  end;

var
  -- L2 side
  cache: array [Core] of array [Line] of CacheState;
  cache_fresh: array [Core] of array [Line] of boolean;
  pending: array [Core] of array [Line] of ReqOp;
  ro_once: array [Core] of array [Line] of boolean;
  recalling: array [Core] of boolean;
  -- the outstanding ReadShared came from an accepted offer
  pulled: array [Core] of array [Line] of boolean;

  -- Channels
  req: array [Core] of array [Line] of ReqOp;
  rsp: array [Core] of array [Line] of Response;
  snp: array [Core] of array [Line] of DataBeat;
  snp_op: array [Core] of array [Line] of SnpOp;
  range_snp: array [Core] of RangeOp;
  snp_ack: array [Core] of array [Line] of AckOp;
  comp_ack: array [Core] of array [Line] of boolean;
  range_ack: array [Core] of boolean;
  wdat_wb: array [Core] of array [Line] of DataBeat;
  wdat_snp: array [Core] of array [Line] of DataBeat;

  -- Stash agent
  stash_req: array [Line] of StashOp;
  stash_req_hint: array [Line] of Hint;
  stash_busy: array [Line] of boolean;
  stash_hint: array [Line] of Hint;
  stash_ack: array [Line] of StashAck;

  -- Home: tag array of one set
  tag_valid: array [Way] of boolean;
  tag_line: array [Way] of Line;
  tag_pending: array [Way] of boolean;
  tag_dirty: array [Way] of boolean;
  tag_presence: array [Way] of array [Core] of boolean;
  tag_excl: array [Way] of boolean;
  tag_fresh: array [Way] of boolean;

  -- Home: tables
  grant_open: array [Core] of array [Line] of boolean;
  snoop: array [Line] of SnoopEntry;
  mshr: array [Line] of Mshr;
  wb: array [Line] of WbEntry;
  wat: array [Line] of WriteAddr;
  mem_fresh: array [Line] of boolean;

  -- Home: offers, each with its own SnpStash and answer in flight
  offer: array [Offer] of OfferEntry;
  offer_skipped: boolean;

  -- Home: configuration and window
  alloc_way: Way;
  window: WinState;

  -- Environment budgets
  budget: 0..BUDGET;
  config_budget: 0..CONFIG_BUDGET;

-- Helpers

function find_way(l: Line): Way;
begin
  for w: Way do
    if tag_valid[w] & tag_line[w] = l then
      return w;
    endif;
  endfor;
  error "find_way: line not present";
end;

function present(l: Line): boolean;
begin
  return exists w: Way do tag_valid[w] & tag_line[w] = l endexists;
end;

function in_window(l: Line): boolean;
begin
  return l = WIN_LINE;
end;

function window_of(l: Line): WinState;
begin
  if in_window(l) then
    return window;
  endif;
  return WS_CLOSED;
end;

function window_blocks_write(l: Line): boolean;
begin
  return window_of(l) = WS_DRAIN | window_of(l) = WS_RECALL
       | window_of(l) = WS_SWEEP | window_of(l) = WS_OPEN;
end;

function recall_done(l: Line): boolean;
begin
  return window_of(l) = WS_SWEEP | window_of(l) = WS_OPEN;
end;

function line_busy(l: Line): boolean;
begin
  return mshr[l].valid | snoop[l].valid | wb[l].valid | wat[l].valid;
end;

-- A victim entry whose data is settled can serve the miss
function wb_forwards(l: Line): boolean;
begin
  return wb[l].valid & wb[l].kind = K_VICTIM & !wb[l].need_snoop & wb[l].has_data;
end;

function way_free_for_victim(w: Way): boolean;
begin
  if !tag_valid[w] then
    return true;
  endif;
  if tag_pending[w] then
    return false;
  endif;
  if line_busy(tag_line[w]) then
    return false;
  endif;
  return !(exists c: Core do grant_open[c][tag_line[w]] endexists);
end;

-- Every data copy of the line goes stale, then the writer sets its own copy
procedure write_line(l: Line);
begin
  for c: Core do
    cache_fresh[c][l] := false;
    if rsp[c][l].valid then
      rsp[c][l].fresh := false;
    endif;
    if wdat_wb[c][l].valid then
      wdat_wb[c][l].fresh := false;
    endif;
    if wdat_snp[c][l].valid then
      wdat_snp[c][l].fresh := false;
    endif;
  endfor;
  for w: Way do
    if tag_valid[w] & tag_line[w] = l then
      tag_fresh[w] := false;
    endif;
  endfor;
  if snoop[l].valid then
    snoop[l].fresh := false;
  endif;
  if mshr[l].valid then
    mshr[l].fresh := false;
  endif;
  if wb[l].valid then
    wb[l].fresh := false;
  endif;
  if wat[l].valid then
    wat[l].fresh := false;
  endif;
  mem_fresh[l] := false;
end;

procedure clear_snoop(l: Line);
begin
  undefine snoop[l];
  snoop[l].valid := false;
end;

procedure clear_mshr(l: Line);
begin
  undefine mshr[l];
  mshr[l].valid := false;
end;

procedure clear_wb(l: Line);
begin
  undefine wb[l];
  wb[l].valid := false;
end;

-- A holder that has not yet answered the recall of a full-line stash keeps an older copy
function owes_stash_answer(c: Core; l: Line): boolean;
begin
  return snoop[l].valid & snoop[l].purpose = U_STASH_FULL & snoop[l].wait[c] = W_ACK;
end;

-- Take a free offer entry and send SnpStash, or skip the offer
procedure make_offer(l: Line; c: Core);
begin
  for o: Offer do
    if offer[o].state = F_FREE then
      offer[o].state := F_SENT;
      offer[o].line := l;
      offer[o].core := c;
      return;
    endif;
  endfor;
  offer_skipped := true;
end;

-- Acknowledge the stash served on the line
procedure stash_done(l: Line; a: StashAck);
begin
  assert stash_busy[l] & stash_ack[l] = K_NONE "stash acknowledgment with no stash";
  if a = K_OKAY then
    assert forall c: Core do
             (cache[c][l] = C_I | cache_fresh[c][l]) & !snp[c][l].valid
           endforall "stash acknowledged while a core holds an older copy";
  endif;
  stash_ack[l] := a;
  stash_busy[l] := false;
  if a = K_OKAY & stash_hint[l].valid then
    make_offer(l, stash_hint[l].core);
  endif;
  undefine stash_hint[l];
  stash_hint[l].valid := false;
end;

procedure send_rsp(c: Core; l: Line; op: RspOp; g: Grant; fresh: boolean);
begin
  assert !rsp[c][l].valid "response channel slot busy";
  rsp[c][l].valid := true;
  rsp[c][l].op := op;
  rsp[c][l].grant := g;
  rsp[c][l].fresh := fresh;
  if g = G_S | g = G_E then
    assert !grant_open[c][l] "second tracked grant for one core and line";
    grant_open[c][l] := true;
  endif;
end;

procedure send_snoop(c: Core; l: Line; op: SnpOp);
begin
  assert !snp[c][l].valid "snoop channel slot busy";
  assert !grant_open[c][l] "snoop to a core with CompAck outstanding";
  snp[c][l].valid := true;
  snp_op[c][l] := op;
end;

procedure clear_tag(w: Way);
begin
  tag_valid[w] := false;
  undefine tag_line[w];
  tag_pending[w] := false;
  tag_dirty[w] := false;
  for c: Core do
    tag_presence[w][c] := false;
  endfor;
  tag_excl[w] := false;
  tag_fresh[w] := false;
end;

-- Start a snoop entry on a line for the given holders
procedure open_snoop(l: Line; op: SnpOp; holders: CoreSet; p: Purpose; to_wb: boolean);
begin
  assert !snoop[l].valid "two snoop entries for one line";
  undefine snoop[l];
  snoop[l].valid := true;
  snoop[l].op := op;
  snoop[l].has_data := false;
  snoop[l].fresh := false;
  snoop[l].purpose := p;
  snoop[l].to_wb := to_wb;
  for c: Core do
    if holders[c] then
      snoop[l].wait[c] := W_ACK;
      send_snoop(c, l, op);
    else
      snoop[l].wait[c] := W_NONE;
    endif;
  endfor;
end;

-- Replace the victim in way w by line l in state pending, handling the old line
procedure evict_victim(w: Way; l: Line);
var
  v: Line;
  holders: CoreSet;
  any_holder: boolean;
  owned: boolean;
begin
  if tag_valid[w] then
    v := tag_line[w];
    any_holder := false;
    for c: Core do
      holders[c] := tag_presence[w][c];
      if holders[c] then
        any_holder := true;
      endif;
    endfor;
    owned := tag_excl[w];
    if tag_dirty[w] | owned then
      undefine wb[v];
      wb[v].valid := true;
      wb[v].kind := K_VICTIM;
      wb[v].need_snoop := owned;
      wb[v].has_data := tag_dirty[w];
      wb[v].fresh := tag_fresh[w];
    endif;
    if any_holder then
      open_snoop(v, N_INV, holders, U_VICTIM, owned);
    endif;
  endif;
  clear_tag(w);
  tag_valid[w] := true;
  tag_line[w] := l;
  tag_pending[w] := true;
end;

procedure open_mshr(l: Line; w: Way; p: Purpose; targets: CoreSet; g: Grant);
begin
  assert !mshr[l].valid "two MSHRs for one line";
  undefine mshr[l];
  mshr[l].valid := true;
  mshr[l].kind := p;
  for k: Core do
    mshr[l].target[k] := targets[k];
  endfor;
  mshr[l].class := g;
  mshr[l].merged := false;
  mshr[l].first_sent := false;
  mshr[l].way := w;
  mshr[l].fresh := false;
  evict_victim(w, l);
end;

-- Grant class a ReadShared gets from the window state of its line
function rs_class(l: Line): Grant;
begin
  switch window_of(l)
    case WS_DRAIN, WS_RECALL, WS_SWEEP, WS_OPEN:
      return G_RO;
    case WS_CLOSING:
      return G_S;
  else
    return G_E;
  endswitch;
end;

function tracked(g: Grant): boolean;
begin
  return g = G_S | g = G_E;
end;

-- Apply the completed snoop entry of line l
procedure complete_snoop(l: Line);
var
  w: Way;
  r: Core;
  others: boolean;
  is_stash: boolean;
begin
  if snoop[l].purpose = U_VICTIM then
    if snoop[l].to_wb then
      assert wb[l].valid & wb[l].kind = K_VICTIM "victim result without entry";
      if snoop[l].has_data then
        wb[l].has_data := true;
        wb[l].fresh := snoop[l].fresh;
      endif;
      wb[l].need_snoop := false;
    else
      assert !snoop[l].has_data "dirty data from a victim with no entry";
    endif;
    clear_snoop(l);
    return;
  endif;

  -- the full-line stash wrote the line and its state in its own pass
  if snoop[l].purpose = U_STASH_FULL then
    if snoop[l].has_data then
      assert !snoop[l].fresh "discarded snoop data newer than the stash";
    endif;
    if STASH_ACK_AT_LAST_ANSWER then
      stash_done(l, K_OKAY);
    endif;
    clear_snoop(l);
    return;
  endif;

  w := find_way(l);
  is_stash := snoop[l].purpose = U_STASH_FULL | snoop[l].purpose = U_STASH_PART;
  if !is_stash then
    r := snoop[l].requester;
  endif;
  if snoop[l].has_data then
    tag_dirty[w] := true;
    tag_fresh[w] := snoop[l].fresh;
  endif;
  for c: Core do
    if snoop[l].op = N_INV
       & (is_stash | c != r) then
      tag_presence[w][c] := false;
    endif;
  endfor;
  tag_excl[w] := false;

  switch snoop[l].purpose
    case U_RS:
      others := exists c: Core do c != r & tag_presence[w][c] endexists;
      if window_of(l) = WS_CLOSING | others then
        send_rsp(r, l, P_DATA, G_S, tag_fresh[w]);
      else
        send_rsp(r, l, P_DATA, G_E, tag_fresh[w]);
        tag_excl[w] := true;
      endif;
      tag_presence[w][r] := true;
    case U_RS_RO:
      for c: Core do
        tag_presence[w][c] := false;
      endfor;
      send_rsp(r, l, P_DATA, G_RO, tag_fresh[w]);
    case U_RU:
      send_rsp(r, l, P_DATA, G_E, tag_fresh[w]);
      tag_presence[w][r] := true;
      tag_excl[w] := true;
    case U_CU:
      send_rsp(r, l, P_GRANT, G_E, false);
      tag_presence[w][r] := true;
      tag_excl[w] := true;
    case U_STASH_PART:
      assert tag_fresh[w] "partial stash merged over stale data";
      write_line(l);
      tag_dirty[w] := true;
      tag_fresh[w] := true;
      stash_done(l, K_OKAY);
  endswitch;
  clear_snoop(l);
end;

function snoop_done(l: Line): boolean;
begin
  return snoop[l].valid & (forall c: Core do snoop[l].wait[c] = W_NONE endforall);
end;

-- Holders of the line other than c, none of which awaits its CompAck
function holders_acked(l: Line): boolean;
begin
  for w: Way do
    if tag_valid[w] & tag_line[w] = l then
      return forall k: Core do !(tag_presence[w][k] & grant_open[k][l]) endforall;
    endif;
  endfor;
  return true;
end;

function rs_ready(c: Core; l: Line): boolean;
begin
  if grant_open[c][l] | snoop[l].valid then
    return false;
  endif;
  if wb[l].valid & !wb_forwards(l) then
    return false;
  endif;
  if mshr[l].valid then
    return mshr[l].kind = U_RS & !mshr[l].first_sent
         & tracked(mshr[l].class) = tracked(rs_class(l));
  endif;
  if !present(l) then
    return way_free_for_victim(alloc_way);
  endif;
  -- only a ReadShared that snoops waits for the holders' CompAcks
  if recall_done(l) then
    return true;
  endif;
  for w: Way do
    if tag_valid[w] & tag_line[w] = l & (rs_class(l) = G_RO | tag_excl[w]) then
      return holders_acked(l);
    endif;
  endfor;
  return true;
end;

function unique_ready(c: Core; l: Line): boolean;
begin
  if grant_open[c][l] | line_busy(l) | window_of(l) = WS_CLOSING then
    return false;
  endif;
  if window_blocks_write(l) then
    return true;
  endif;
  if !present(l) then
    return way_free_for_victim(alloc_way);
  endif;
  return holders_acked(l);
end;

function stash_ready(l: Line): boolean;
begin
  if stash_busy[l] | stash_ack[l] != K_NONE then
    return false;
  endif;
  if line_busy(l) | window_of(l) = WS_CLOSING then
    return false;
  endif;
  if window_blocks_write(l) then
    return true;
  endif;
  if !present(l) then
    return way_free_for_victim(alloc_way);
  endif;
  return holders_acked(l);
end;

-- Quiescent: nothing outstanding anywhere
function quiet(): boolean;
begin
  return (forall c: Core do
            !recalling[c] & range_snp[c] = X_NONE & !range_ack[c]
            & (forall l: Line do
                 pending[c][l] = R_NONE & req[c][l] = R_NONE & !rsp[c][l].valid
                 & !snp[c][l].valid & snp_ack[c][l] = A_NONE & !comp_ack[c][l]
                 & !wdat_wb[c][l].valid & !wdat_snp[c][l].valid & !grant_open[c][l]
               endforall)
          endforall)
       & (forall l: Line do
            stash_req[l] = T_NONE & !stash_busy[l] & stash_ack[l] = K_NONE & !line_busy(l)
          endforall)
       & (forall o: Offer do offer[o].state = F_FREE endforall)
       & (window = WS_CLOSED | window = WS_OPEN);
end;

startstate
begin
  for c: Core do
    for l: Line do
      cache[c][l] := C_I;
      cache_fresh[c][l] := false;
      pending[c][l] := R_NONE;
      ro_once[c][l] := false;
      pulled[c][l] := false;
      req[c][l] := R_NONE;
      undefine rsp[c][l];
      rsp[c][l].valid := false;
      snp[c][l].valid := false;
      snp[c][l].fresh := false;
      snp_op[c][l] := N_SHARED;
      snp_ack[c][l] := A_NONE;
      comp_ack[c][l] := false;
      undefine wdat_wb[c][l];
      wdat_wb[c][l].valid := false;
      undefine wdat_snp[c][l];
      wdat_snp[c][l].valid := false;
      grant_open[c][l] := false;
    endfor;
    recalling[c] := false;
    range_snp[c] := X_NONE;
    range_ack[c] := false;
  endfor;
  for l: Line do
    stash_req[l] := T_NONE;
    undefine stash_req_hint[l];
    stash_req_hint[l].valid := false;
    stash_busy[l] := false;
    undefine stash_hint[l];
    stash_hint[l].valid := false;
    stash_ack[l] := K_NONE;
    clear_snoop(l);
    clear_mshr(l);
    clear_wb(l);
    undefine wat[l];
    wat[l].valid := false;
    mem_fresh[l] := true;
  endfor;
  for w: Way do
    clear_tag(w);
  endfor;
  for o: Offer do
    undefine offer[o];
    offer[o].state := F_FREE;
  endfor;
  offer_skipped := false;
  alloc_way := 0;
  window := WS_CLOSED;
  budget := BUDGET;
  config_budget := CONFIG_BUDGET;
end;

------------------------------------------------------------------------------
-- L2 rules
------------------------------------------------------------------------------

ruleset c: Core; l: Line do

  rule "L2 ReadShared"
    cache[c][l] = C_I & pending[c][l] = R_NONE
    & budget > 0
  ==>
    budget := budget - 1;
    pending[c][l] := R_RS;
    req[c][l] := R_RS;
  endrule;

  rule "L2 ReadUnique"
    cache[c][l] = C_I & pending[c][l] = R_NONE
    & budget > 0
  ==>
    budget := budget - 1;
    pending[c][l] := R_RU;
    req[c][l] := R_RU;
  endrule;

  rule "L2 CleanUnique"
    cache[c][l] = C_S & pending[c][l] = R_NONE
    & budget > 0
  ==>
    budget := budget - 1;
    pending[c][l] := R_CU;
    req[c][l] := R_CU;
  endrule;

  rule "L2 store to E"
    cache[c][l] = C_E
  ==>
    cache[c][l] := C_M;
    -- a store ahead of the recall is ordered before the stash and stays older than it
    if !owes_stash_answer(c, l) then
      write_line(l);
      cache_fresh[c][l] := true;
    endif;
  endrule;

  rule "L2 WriteBack"
    cache[c][l] = C_M & pending[c][l] = R_NONE
    & budget > 0
  ==>
    budget := budget - 1;
    pending[c][l] := R_WB;
    req[c][l] := R_WB;
  endrule;

  rule "L2 Evict"
    (cache[c][l] = C_S | cache[c][l] = C_E | cache[c][l] = C_RO) & pending[c][l] = R_NONE
    & budget > 0
  ==>
    budget := budget - 1;
    cache[c][l] := C_I;
    cache_fresh[c][l] := false;
    pending[c][l] := R_EV;
    req[c][l] := R_EV;
  endrule;

  rule "L2 response"
    rsp[c][l].valid
  ==>
  var
    r: Response;
  begin
    r := rsp[c][l];
    undefine rsp[c][l];
    rsp[c][l].valid := false;
    switch r.op
      case P_DATA:
        if pending[c][l] = R_RS then
          if r.grant = G_RO & ro_once[c][l] then
            -- used once and not kept
          elsif r.grant = G_RO then
            cache[c][l] := C_RO;
            cache_fresh[c][l] := r.fresh;
          elsif r.grant = G_S | r.grant = G_E then
            cache[c][l] := (r.grant = G_S ? C_S : C_E);
            cache_fresh[c][l] := r.fresh;
            comp_ack[c][l] := true;
          else
            error "ReadShared answered with no grant";
          endif;
        elsif pending[c][l] = R_RU | pending[c][l] = R_CU then
          assert r.grant = G_E "unique request answered without E";
          cache[c][l] := C_E;
          cache_fresh[c][l] := r.fresh;
          comp_ack[c][l] := true;
        else
          error "data with no read outstanding";
        endif;
        pending[c][l] := R_NONE;
        ro_once[c][l] := false;
        pulled[c][l] := false;
      case P_GRANT:
        assert pending[c][l] = R_CU & r.grant = G_E "unexpected dataless grant";
        assert cache[c][l] = C_S "dataless grant to a core without a copy";
        cache[c][l] := C_E;
        comp_ack[c][l] := true;
        pending[c][l] := R_NONE;
      case P_WRITE_GO:
        assert pending[c][l] = R_WB "WriteGo with no WriteBack";
        assert cache[c][l] = C_M "WriteGo to a core without dirty data";
        assert !wdat_wb[c][l].valid "WDAT slot busy";
        wdat_wb[c][l].valid := true;
        wdat_wb[c][l].fresh := cache_fresh[c][l];
        cache[c][l] := C_I;
        cache_fresh[c][l] := false;
        pending[c][l] := R_NONE;
      case P_WRITE_STALE:
        assert pending[c][l] = R_WB "WriteStale with no WriteBack";
        cache[c][l] := C_I;
        cache_fresh[c][l] := false;
        pending[c][l] := R_NONE;
      case P_EVICT_ACK:
        assert pending[c][l] = R_EV "EvictAck with no Evict";
        pending[c][l] := R_NONE;
      case P_ERROR:
        assert pending[c][l] = R_RS | pending[c][l] = R_RU | pending[c][l] = R_CU
          "error response with no request";
        pending[c][l] := R_NONE;
        ro_once[c][l] := false;
        pulled[c][l] := false;
    endswitch;
  endrule;

  rule "L2 snoop"
    snp[c][l].valid & snp_ack[c][l] = A_NONE & !wdat_snp[c][l].valid
  ==>
    snp[c][l].valid := false;
    if cache[c][l] = C_M then
      snp_ack[c][l] := A_DATA;
      wdat_snp[c][l].valid := true;
      wdat_snp[c][l].fresh := cache_fresh[c][l];
    else
      snp_ack[c][l] := A_ACK;
    endif;
    if snp_op[c][l] = N_INV | cache[c][l] = C_RO then
      cache[c][l] := C_I;
      cache_fresh[c][l] := false;
    elsif cache[c][l] = C_M | cache[c][l] = C_E then
      cache[c][l] := C_S;
    endif;
    snp_op[c][l] := N_SHARED;
  endrule;

endruleset;

ruleset o: Offer do

  -- An accept reserves an ID and room for a line, and stands for a ReadShared from then on
  rule "L2 accepts the offer"
    offer[o].state = F_SENT
    & (!ACCEPT_RULE
       | (cache[offer[o].core][offer[o].line] = C_I
          & pending[offer[o].core][offer[o].line] = R_NONE))
  ==>
    offer[o].state := F_ACCEPTED;
    pending[offer[o].core][offer[o].line] := R_RS;
    pulled[offer[o].core][offer[o].line] := true;
  endrule;

  -- An L2 may decline any offer, for example with no free ID
  rule "L2 declines the offer"
    offer[o].state = F_SENT
  ==>
    offer[o].state := F_DECLINED;
  endrule;

endruleset;

ruleset c: Core do

  rule "L2 range snoop"
    range_snp[c] != X_NONE & !recalling[c] & !range_ack[c]
  ==>
    if range_snp[c] = X_INV then
      if cache[c][WIN_LINE] = C_RO then
        cache[c][WIN_LINE] := C_I;
        cache_fresh[c][WIN_LINE] := false;
      endif;
      if pending[c][WIN_LINE] = R_RS then
        ro_once[c][WIN_LINE] := true;
      endif;
      range_ack[c] := true;
    else
      if cache[c][WIN_LINE] != C_M then
        cache[c][WIN_LINE] := C_I;
        cache_fresh[c][WIN_LINE] := false;
      endif;
      recalling[c] := true;
    endif;
    range_snp[c] := X_NONE;
  endrule;

  rule "L2 recall writes back"
    recalling[c] & cache[c][WIN_LINE] = C_M & pending[c][WIN_LINE] = R_NONE
  ==>
    pending[c][WIN_LINE] := R_WB;
    req[c][WIN_LINE] := R_WB;
  endrule;

  rule "L2 recall acknowledges"
    recalling[c] & cache[c][WIN_LINE] != C_M & pending[c][WIN_LINE] != R_WB
  ==>
    -- Copies granted after the recall arrived are read-only and may stay
    assert cache[c][WIN_LINE] = C_I | cache[c][WIN_LINE] = C_RO "tracked copy left by recall";
    recalling[c] := false;
    range_ack[c] := true;
  endrule;

endruleset;

------------------------------------------------------------------------------
-- Stash agent
------------------------------------------------------------------------------

-- Name the core c for an L2 stash. Without L2 stash both cores give the same state.
ruleset l: Line; c: Core do

  -- A second stash of the line may wait at the home behind the first
  rule "stash full line"
    STASH & stash_req[l] = T_NONE & (!STASH_WINDOW_LINE_ONLY | l = WIN_LINE)
    & budget > 0
  ==>
    budget := budget - 1;
    stash_req[l] := T_FULL;
    if L2_STASH then
      stash_req_hint[l].valid := true;
      stash_req_hint[l].core := c;
    endif;
  endrule;

  rule "stash partial line"
    STASH & PARTIAL_STASH & stash_req[l] = T_NONE & (!STASH_WINDOW_LINE_ONLY | l = WIN_LINE)
    & budget > 0
  ==>
    budget := budget - 1;
    stash_req[l] := T_PART;
    if L2_STASH then
      stash_req_hint[l].valid := true;
      stash_req_hint[l].core := c;
    endif;
  endrule;

endruleset;

ruleset l: Line do

  -- A core that reads the line after B must see the stash data
  rule "stash B"
    stash_ack[l] != K_NONE
  ==>
    if stash_ack[l] = K_OKAY then
      assert forall c: Core do cache[c][l] = C_I | cache_fresh[c][l] endforall
        "core holds data older than an acknowledged stash";
    endif;
    stash_ack[l] := K_NONE;
  endrule;

endruleset;

------------------------------------------------------------------------------
-- Home: core requests
------------------------------------------------------------------------------

ruleset c: Core; l: Line do

  rule "home ReadShared"
    req[c][l] = R_RS & rs_ready(c, l)
  ==>
  var
    w: Way;
    holders: CoreSet;
    any_holder: boolean;
  begin
    if mshr[l].valid then
      -- secondary merge, every target then gets S
      mshr[l].target[c] := true;
      mshr[l].merged := true;
      if mshr[l].class = G_E then
        mshr[l].class := G_S;
      endif;
    elsif !present(l) then
      for k: Core do
        holders[k] := k = c;
      endfor;
      open_mshr(l, alloc_way, U_RS, holders, rs_class(l));
    else
      w := find_way(l);
      assert !tag_pending[w] "pending way without MSHR";
      any_holder := false;
      for k: Core do
        holders[k] := tag_presence[w][k] & k != c;
        if holders[k] then
          any_holder := true;
        endif;
      endfor;
      if recall_done(l) then
        -- presence in the range is stale after the range recall
        for k: Core do
          tag_presence[w][k] := false;
        endfor;
        tag_excl[w] := false;
        send_rsp(c, l, P_DATA, G_RO, tag_fresh[w]);
      elsif rs_class(l) = G_RO then
        if any_holder then
          open_snoop(l, N_INV, holders, U_RS_RO, false);
          snoop[l].requester := c;
        else
          for k: Core do
            tag_presence[w][k] := false;
          endfor;
          tag_excl[w] := false;
          send_rsp(c, l, P_DATA, G_RO, tag_fresh[w]);
        endif;
      elsif tag_excl[w] & any_holder then
        open_snoop(l, N_SHARED, holders, U_RS, false);
        snoop[l].requester := c;
      else
        if any_holder | window_of(l) = WS_CLOSING then
          send_rsp(c, l, P_DATA, G_S, tag_fresh[w]);
          tag_excl[w] := false;
        else
          send_rsp(c, l, P_DATA, G_E, tag_fresh[w]);
          tag_excl[w] := true;
        endif;
        tag_presence[w][c] := true;
      endif;
    endif;
    req[c][l] := R_NONE;
  endrule;

  rule "home ReadUnique or CleanUnique"
    (req[c][l] = R_RU | req[c][l] = R_CU) & unique_ready(c, l)
  ==>
  var
    w: Way;
    holders: CoreSet;
    any_holder: boolean;
    dataless: boolean;
  begin
    if window_blocks_write(l) then
      send_rsp(c, l, P_ERROR, G_NONE, false);
    elsif !present(l) then
      for k: Core do
        holders[k] := k = c;
      endfor;
      open_mshr(l, alloc_way, U_RU, holders, G_E);
    else
      w := find_way(l);
      dataless := req[c][l] = R_CU & tag_presence[w][c];
      any_holder := false;
      for k: Core do
        holders[k] := tag_presence[w][k] & k != c;
        if holders[k] then
          any_holder := true;
        endif;
      endfor;
      if any_holder then
        open_snoop(l, N_INV, holders, (dataless ? U_CU : U_RU), false);
        snoop[l].requester := c;
      else
        if dataless then
          send_rsp(c, l, P_GRANT, G_E, false);
        else
          send_rsp(c, l, P_DATA, G_E, tag_fresh[w]);
        endif;
        tag_presence[w][c] := true;
        tag_excl[w] := true;
      endif;
    endif;
    req[c][l] := R_NONE;
  endrule;

  rule "home WriteBack"
    req[c][l] = R_WB & !grant_open[c][l] & !line_busy(l)
  ==>
  var
    w: Way;
  begin
    if present(l) then
      w := find_way(l);
      if tag_excl[w] & tag_presence[w][c] then
        send_rsp(c, l, P_WRITE_GO, G_NONE, false);
        undefine wb[l];
        wb[l].valid := true;
        wb[l].kind := K_WRITE_GO;
        wb[l].core := c;
      else
        send_rsp(c, l, P_WRITE_STALE, G_NONE, false);
      endif;
    else
      send_rsp(c, l, P_WRITE_STALE, G_NONE, false);
    endif;
    req[c][l] := R_NONE;
  endrule;

  rule "home Evict"
    req[c][l] = R_EV & !grant_open[c][l] & !line_busy(l)
  ==>
  var
    w: Way;
  begin
    if present(l) then
      w := find_way(l);
      if tag_presence[w][c] then
        tag_presence[w][c] := false;
        tag_excl[w] := false;
      endif;
    endif;
    send_rsp(c, l, P_EVICT_ACK, G_NONE, false);
    req[c][l] := R_NONE;
  endrule;

  rule "home CompAck"
    comp_ack[c][l]
  ==>
    assert grant_open[c][l] "CompAck with no tracked grant";
    comp_ack[c][l] := false;
    grant_open[c][l] := false;
  endrule;

  rule "home snoop acknowledgment"
    snp_ack[c][l] != A_NONE
  ==>
    assert snoop[l].valid & (snoop[l].wait[c] = W_ACK | snoop[l].wait[c] = W_EARLY)
      "unexpected snoop acknowledgment";
    if snoop[l].wait[c] = W_EARLY then
      assert snp_ack[c][l] = A_DATA "snoop data with no announcement";
      snoop[l].wait[c] := W_NONE;
    elsif snp_ack[c][l] = A_DATA then
      snoop[l].wait[c] := W_DATA;
    else
      snoop[l].wait[c] := W_NONE;
    endif;
    snp_ack[c][l] := A_NONE;
  endrule;

  -- WDAT and SRSP are separate channels, so the data may arrive first
  rule "home snoop data"
    wdat_snp[c][l].valid
  ==>
    assert snoop[l].valid & (snoop[l].wait[c] = W_DATA | snoop[l].wait[c] = W_ACK)
      "snoop data to no waiting entry";
    assert !snoop[l].has_data "second data for one line";
    snoop[l].has_data := true;
    snoop[l].fresh := wdat_snp[c][l].fresh;
    if snoop[l].wait[c] = W_DATA then
      snoop[l].wait[c] := W_NONE;
    else
      snoop[l].wait[c] := W_EARLY;
    endif;
    undefine wdat_snp[c][l];
    wdat_snp[c][l].valid := false;
  endrule;

  rule "home WriteBack data"
    wdat_wb[c][l].valid
  ==>
  var
    w: Way;
  begin
    assert wb[l].valid & wb[l].kind = K_WRITE_GO & wb[l].core = c "WriteBack data with no WriteGo";
    w := find_way(l);
    tag_dirty[w] := true;
    tag_fresh[w] := wdat_wb[c][l].fresh;
    tag_presence[w][c] := false;
    tag_excl[w] := false;
    undefine wdat_wb[c][l];
    wdat_wb[c][l].valid := false;
    clear_wb(l);
  endrule;

endruleset;

ruleset o: Offer do

  rule "home offer answer"
    offer[o].state = F_ACCEPTED | offer[o].state = F_DECLINED
  ==>
    if offer[o].state = F_ACCEPTED then
      offer[o].state := F_PULL;
    else
      undefine offer[o];
      offer[o].state := F_FREE;
    endif;
  endrule;

  -- The pull is a ReadShared on behalf of the core, and the entry frees as it issues
  rule "home pull issues"
    offer[o].state = F_PULL
  ==>
    assert req[offer[o].core][offer[o].line] = R_NONE
           & pending[offer[o].core][offer[o].line] = R_RS
      "pull with a request already outstanding";
    req[offer[o].core][offer[o].line] := R_RS;
    undefine offer[o];
    offer[o].state := F_FREE;
  endrule;

endruleset;

------------------------------------------------------------------------------
-- Home: stash, fills, snoops, writebacks, memory
------------------------------------------------------------------------------

ruleset l: Line do

  rule "home stash"
    (stash_req[l] = T_FULL | stash_req[l] = T_PART) & stash_ready(l)
  ==>
  var
    w: Way;
    holders: CoreSet;
    any_holder: boolean;
    full: boolean;
  begin
    full := stash_req[l] = T_FULL;
    stash_req[l] := T_NONE;
    stash_busy[l] := true;
    stash_hint[l] := stash_req_hint[l];
    undefine stash_req_hint[l];
    stash_req_hint[l].valid := false;
    if window_blocks_write(l) then
      stash_done(l, K_SLVERR);
    elsif present(l) then
      w := find_way(l);
      any_holder := false;
      for k: Core do
        holders[k] := tag_presence[w][k];
        if holders[k] then
          any_holder := true;
        endif;
      endfor;
      if any_holder & (full | !PARTIAL_RECALL_FIRST) then
        -- one pass: line and state written, presence cleared, holders recalled after
        if !full then
          assert tag_fresh[w] "partial stash merged over stale data";
        endif;
        write_line(l);
        tag_dirty[w] := true;
        tag_fresh[w] := true;
        for k: Core do
          tag_presence[w][k] := false;
        endfor;
        tag_excl[w] := false;
        open_snoop(l, N_INV, holders, U_STASH_FULL, false);
        if !STASH_ACK_AT_LAST_ANSWER then
          stash_ack[l] := K_OKAY;
          stash_busy[l] := false;
        endif;
      elsif any_holder then
        open_snoop(l, N_INV, holders, U_STASH_PART, false);
      else
        if !full then
          assert tag_fresh[w] "partial stash merged over stale data";
        endif;
        write_line(l);
        tag_dirty[w] := true;
        tag_fresh[w] := true;
        tag_excl[w] := false;
        stash_done(l, K_OKAY);
      endif;
    elsif full then
      -- victim read out into its writeback entry before the write
      evict_victim(alloc_way, l);
      write_line(l);
      tag_pending[alloc_way] := false;
      tag_dirty[alloc_way] := true;
      tag_fresh[alloc_way] := true;
      stash_done(l, K_OKAY);
    else
      for k: Core do
        holders[k] := false;
      endfor;
      open_mshr(l, alloc_way, U_STASH_PART, holders, G_NONE);
    endif;
  endrule;

  rule "home snoop entry completes"
    snoop_done(l)
  ==>
    complete_snoop(l);
  endrule;

  rule "fill first beat"
    mshr[l].valid & !mshr[l].first_sent
    & (wb_forwards(l) | (!wb[l].valid & !wat[l].valid))
  ==>
  var
    fresh: boolean;
  begin
    if wb_forwards(l) then
      fresh := wb[l].fresh;
    else
      fresh := mem_fresh[l];
    endif;
    mshr[l].fresh := fresh;
    mshr[l].first_sent := true;
    for k: Core do
      if mshr[l].target[k] then
        send_rsp(k, l, P_DATA, mshr[l].class, fresh);
      endif;
    endfor;
  endrule;

  rule "fill DECERR on first beat"
    FILL_ERRORS & mshr[l].valid & !mshr[l].first_sent
    & !wb_forwards(l) & !wb[l].valid & !wat[l].valid
  ==>
    for k: Core do
      if mshr[l].target[k] then
        send_rsp(k, l, P_ERROR, G_NONE, false);
      endif;
    endfor;
    if mshr[l].kind = U_STASH_PART then
      stash_done(l, K_SLVERR);
    endif;
    clear_tag(mshr[l].way);
    clear_mshr(l);
  endrule;

  rule "fill installs"
    mshr[l].valid & mshr[l].first_sent
  ==>
  var
    w: Way;
  begin
    w := mshr[l].way;
    assert tag_valid[w] & tag_line[w] = l & tag_pending[w] "install way changed";
    tag_pending[w] := false;
    tag_fresh[w] := mshr[l].fresh;
    for k: Core do
      tag_presence[w][k] := mshr[l].target[k] & tracked(mshr[l].class);
    endfor;
    tag_excl[w] := mshr[l].class = G_E;
    if mshr[l].kind = U_STASH_PART then
      assert mshr[l].fresh "partial stash merged over stale fill data";
      write_line(l);
      tag_dirty[w] := true;
      tag_fresh[w] := true;
      stash_done(l, K_OKAY);
    endif;
    clear_mshr(l);
  endrule;

  rule "writeback entry settles"
    wb[l].valid & wb[l].kind = K_VICTIM & !wb[l].need_snoop & !wat[l].valid
  ==>
    if wb[l].has_data then
      wat[l].valid := true;
      wat[l].fresh := wb[l].fresh;
    endif;
    clear_wb(l);
  endrule;

  rule "memory B"
    wat[l].valid
  ==>
    mem_fresh[l] := wat[l].fresh;
    undefine wat[l];
    wat[l].valid := false;
  endrule;

endruleset;

------------------------------------------------------------------------------
-- Home: configuration commit and window transitions
------------------------------------------------------------------------------

rule "commit moves allocation to the other way"
  COMMITS
& config_budget > 0
==>
  config_budget := config_budget - 1;
  alloc_way := (alloc_way = 0 ? 1 : 0);
endrule;

rule "window open"
  WINDOWS & window = WS_CLOSED
& config_budget > 0
==>
  config_budget := config_budget - 1;
  window := WS_DRAIN;
endrule;

rule "window drained, range recall"
  window = WS_DRAIN
  & (!DRAIN_WAIT | (
  !(exists c: Core do grant_open[c][WIN_LINE] endexists)
  & !(mshr[WIN_LINE].valid & mshr[WIN_LINE].class != G_RO)
  & !(snoop[WIN_LINE].valid & snoop[WIN_LINE].purpose != U_RS_RO
      & snoop[WIN_LINE].purpose != U_VICTIM)))
==>
  for c: Core do
    assert range_snp[c] = X_NONE & !range_ack[c] "range snoop slot busy";
    range_snp[c] := X_RECALL;
  endfor;
  window := WS_RECALL;
endrule;

rule "window recall acknowledged"
  window = WS_RECALL & (forall c: Core do range_ack[c] endforall)
==>
  for c: Core do
    range_ack[c] := false;
  endfor;
  window := WS_SWEEP;
endrule;

rule "window sweep"
  window = WS_SWEEP & !line_busy(WIN_LINE)
==>
  for w: Way do
    if tag_valid[w] & tag_line[w] = WIN_LINE then
      for c: Core do
        tag_presence[w][c] := false;
      endfor;
      tag_excl[w] := false;
    endif;
  endfor;
  window := WS_OPEN;
endrule;

rule "window close"
  window = WS_OPEN
& config_budget > 0
==>
  config_budget := config_budget - 1;
  for c: Core do
    assert range_snp[c] = X_NONE & !range_ack[c] "range snoop slot busy";
    range_snp[c] := X_INV;
  endfor;
  window := WS_CLOSING;
endrule;

rule "window closed"
  window = WS_CLOSING & (forall c: Core do range_ack[c] endforall)
==>
  for c: Core do
    range_ack[c] := false;
  endfor;
  window := WS_CLOSED;
endrule;

------------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------------

invariant "single writer"
  forall l: Line do
    forall c: Core do
      (cache[c][l] = C_E | cache[c][l] = C_M)
      -> forall k: Core do k = c | cache[k][l] = C_I endforall
    endforall
  endforall;

invariant "data values"
  forall c: Core do
    forall l: Line do
      cache[c][l] != C_I -> (cache_fresh[c][l] | owes_stash_answer(c, l))
    endforall
  endforall;

invariant "inclusion of tracked copies"
  forall c: Core do
    forall l: Line do
      (cache[c][l] = C_S | cache[c][l] = C_E | cache[c][l] = C_M)
      -> ((exists w: Way do tag_valid[w] & tag_line[w] = l & tag_presence[w][c] endexists)
          | (snoop[l].valid & (snoop[l].wait[c] = W_ACK | snoop[l].wait[c] = W_EARLY))
          | (mshr[l].valid & mshr[l].target[c]))
    endforall
  endforall;

invariant "no untracked copy outside a window"
  forall c: Core do
    forall l: Line do
      cache[c][l] = C_RO -> (in_window(l) & window != WS_CLOSED)
    endforall
  endforall;

invariant "exclusive owner is the only holder"
  forall w: Way do
    tag_excl[w] -> (exists c: Core do tag_presence[w][c]
                      & forall k: Core do k = c | !tag_presence[w][k] endforall endexists)
  endforall;

invariant "accepted offer stands for a ReadShared"
  forall o: Offer do
    (offer[o].state = F_ACCEPTED | offer[o].state = F_PULL)
    -> (pending[offer[o].core][offer[o].line] = R_RS
        & cache[offer[o].core][offer[o].line] = C_I
        & req[offer[o].core][offer[o].line] = R_NONE)
  endforall;

-- A run ends only when nothing is outstanding, so a stuck state is a deadlock
rule "quiescent"
  quiet()
==>
endrule;

-- A cover of a feature that the run switches off holds at once
cover "read-only copy held"
  !WINDOWS | exists c: Core do cache[c][WIN_LINE] = C_RO endexists;

cover "back-invalidation returns dirty data"
  exists l: Line do snoop[l].valid & snoop[l].purpose = U_VICTIM & snoop[l].has_data endexists;

cover "WriteBack waits on a back-invalidation"
  exists c: Core do exists l: Line do
    req[c][l] = R_WB & snoop[l].valid & snoop[l].purpose = U_VICTIM
  endexists endexists;

cover "dataless upgrade granted"
  exists c: Core do exists l: Line do rsp[c][l].valid & rsp[c][l].op = P_GRANT endexists endexists;

cover "secondary merge"
  exists l: Line do mshr[l].valid & mshr[l].merged endexists;

cover "partial stash merged into a fill"
  !STASH | !PARTIAL_STASH | exists l: Line do mshr[l].valid & mshr[l].kind = U_STASH_PART & mshr[l].first_sent endexists;

cover "miss forwarded from a writeback entry"
  exists l: Line do mshr[l].valid & !mshr[l].first_sent & wb_forwards(l) endexists;

cover "use-once read-only grant"
  !WINDOWS | exists c: Core do ro_once[c][WIN_LINE] & rsp[c][WIN_LINE].valid endexists;

cover "full-line stash recall discards dirty data"
  !STASH | exists l: Line do
    snoop[l].valid & snoop[l].purpose = U_STASH_FULL & snoop[l].has_data
  endexists;

cover "store ordered before a full-line stash"
  !STASH | exists c: Core do exists l: Line do
    cache[c][l] = C_M & owes_stash_answer(c, l)
  endexists endexists;

cover "WriteBack crosses a full-line stash recall"
  !STASH | exists c: Core do exists l: Line do
    req[c][l] = R_WB & snoop[l].valid & snoop[l].purpose = U_STASH_FULL
  endexists endexists;

cover "Evict crosses a full-line stash recall"
  !STASH | exists c: Core do exists l: Line do
    req[c][l] = R_EV & snoop[l].valid & snoop[l].purpose = U_STASH_FULL
  endexists endexists;

cover "second stash waits on a full-line stash recall"
  !STASH | exists l: Line do
    stash_req[l] != T_NONE & snoop[l].valid & snoop[l].purpose = U_STASH_FULL
  endexists;

cover "read waits on a full-line stash recall"
  !STASH | exists c: Core do exists l: Line do
    req[c][l] = R_RS & snoop[l].valid & snoop[l].purpose = U_STASH_FULL
  endexists endexists;

cover "partial stash recalls a holder"
  !STASH | !PARTIAL_STASH | exists l: Line do
    snoop[l].valid & snoop[l].purpose = U_STASH_PART
  endexists;

cover "window opening waits on a full-line stash recall"
  !STASH | !WINDOWS | (window = WS_DRAIN & snoop[WIN_LINE].valid
                       & snoop[WIN_LINE].purpose = U_STASH_FULL);

cover "offer accepted"
  !L2_STASH | exists o: Offer do offer[o].state = F_PULL endexists;

cover "offer declined"
  !L2_STASH | exists o: Offer do offer[o].state = F_DECLINED endexists;

cover "offer skipped for want of an entry"
  !L2_STASH | offer_skipped;

cover "pulled line granted"
  !L2_STASH | exists c: Core do exists l: Line do
    rsp[c][l].valid & rsp[c][l].op = P_DATA & pulled[c][l]
  endexists endexists;

cover "offer meets the named core's ReadShared"
  !L2_STASH | exists o: Offer do
    offer[o].state = F_SENT & pending[offer[o].core][offer[o].line] = R_RS
  endexists;

cover "offer meets the named core's Evict"
  !L2_STASH | exists o: Offer do
    offer[o].state = F_SENT & pending[offer[o].core][offer[o].line] = R_EV
  endexists;

cover "offer meets the named core's WriteBack"
  !L2_STASH | exists o: Offer do
    offer[o].state = F_SENT & pending[offer[o].core][offer[o].line] = R_WB
  endexists;

cover "offer meets the named core's copy"
  !L2_STASH | exists o: Offer do
    offer[o].state = F_SENT & cache[offer[o].core][offer[o].line] != C_I
  endexists;

-- Only stale presence after a range recall sends a snoop to a core that has accepted
cover "accepted core answers a snoop"
  !L2_STASH | !WINDOWS | exists o: Offer do
    offer[o].state = F_PULL & snp[offer[o].core][offer[o].line].valid
  endexists;

cover "pull waits on another core's ReadUnique"
  !L2_STASH | exists c: Core do exists l: Line do
    req[c][l] = R_RS & pulled[c][l]
    & exists k: Core do k != c & pending[k][l] = R_RU & req[k][l] = R_NONE endexists
  endexists endexists;

cover "second stash behind an offer"
  !L2_STASH | exists o: Offer do
    offer[o].state != F_FREE & stash_req[offer[o].line] != T_NONE
  endexists;

cover "offer outstanding while the line is evicted"
  !L2_STASH | (WAYS > 1 & !COMMITS)
  | exists o: Offer do offer[o].state != F_FREE & !present(offer[o].line) endexists;

cover "offer outstanding while the window opens"
  !L2_STASH | !WINDOWS | exists o: Offer do
    offer[o].state != F_FREE & offer[o].line = WIN_LINE
    & (window = WS_DRAIN | window = WS_RECALL)
  endexists;

cover "pull answered read-only"
  !L2_STASH | !WINDOWS | exists c: Core do
    rsp[c][WIN_LINE].valid & rsp[c][WIN_LINE].grant = G_RO & pulled[c][WIN_LINE]
  endexists;

cover "accepted pull marked by a closing window"
  !L2_STASH | !WINDOWS | CONFIG_BUDGET < 2
  | exists c: Core do pulled[c][WIN_LINE] & ro_once[c][WIN_LINE] endexists;
