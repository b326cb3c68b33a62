-- Isotherm LLC window opening across slices

const
  CORES: 2;
  -- One line per slice, every line inside the window
  HOMES: 2;
  -- No slice sends SnpRangeRecall before every slice has drained
  BARRIER: true;
  BUDGET: 4;
  CONFIG_BUDGET: 2;

type
  Core: scalarset(CORES);
  Home: 0..HOMES-1;

  CacheState: enum { C_I, C_S, C_E, C_M, C_RO };
  ReqOp: enum { R_NONE, R_RS, R_RU, R_CU, R_WB, R_EV };
  RspOp: enum { P_DATA, P_GRANT, P_WRITE_GO, P_WRITE_STALE, P_EVICT_ACK, P_ERROR };
  Grant: enum { G_NONE, G_S, G_E, G_RO };
  AckOp: enum { A_NONE, A_ACK, A_DATA };
  RangeOp: enum { X_NONE, X_RECALL, X_INV };
  WinState: enum { WS_CLOSED, WS_DRAIN, WS_READY, WS_RECALL, WS_OPEN, WS_CLOSING };
  Purpose: enum { U_RS, U_RS_RO, U_RU, U_CU };

  Response: record
    valid: boolean;
    op: RspOp;
    grant: Grant;
    fresh: boolean;
  end;

  SnoopEntry: record
    valid: boolean;
    shared: boolean;
    waiting: array [Core] of boolean;
    data_due: array [Core] of boolean;
    has_data: boolean;
    fresh: boolean;
    purpose: Purpose;
    requester: Core;
  end;

var
  -- L2 side, one line per home
  cache: array [Core] of array [Home] of CacheState;
  cache_fresh: array [Core] of array [Home] of boolean;
  pending: array [Core] of array [Home] of ReqOp;
  ro_once: array [Core] of array [Home] of boolean;
  recalling: array [Core] of array [Home] of boolean;

  -- Channels
  req: array [Core] of array [Home] of ReqOp;
  rsp: array [Core] of array [Home] of Response;
  snp: array [Core] of array [Home] of boolean;
  snp_shared: array [Core] of array [Home] of boolean;
  snp_ack: array [Core] of array [Home] of AckOp;
  snp_data: array [Core] of array [Home] of boolean;
  snp_data_fresh: array [Core] of array [Home] of boolean;
  comp_ack: array [Core] of array [Home] of boolean;
  range_snp: array [Core] of array [Home] of RangeOp;
  range_ack: array [Core] of array [Home] of boolean;
  wb_data: array [Core] of array [Home] of boolean;
  wb_data_fresh: array [Core] of array [Home] of boolean;

  -- Homes: the line is always present
  presence: array [Home] of array [Core] of boolean;
  excl: array [Home] of boolean;
  llc_fresh: array [Home] of boolean;
  grant_open: array [Home] of array [Core] of boolean;
  snoop: array [Home] of SnoopEntry;
  write_go: array [Home] of boolean;
  write_go_core: array [Home] of Core;
  window: array [Home] of WinState;

  -- Software
  window_enabled: boolean;
  budget: 0..BUDGET;
  config_budget: 0..CONFIG_BUDGET;

function blocks_write(h: Home): boolean;
begin
  return window[h] = WS_DRAIN | window[h] = WS_READY | window[h] = WS_RECALL
       | window[h] = WS_OPEN;
end;

function gives_ro(h: Home): boolean;
begin
  return blocks_write(h);
end;

function recall_done(h: Home): boolean;
begin
  return window[h] = WS_OPEN;
end;

procedure write_line(h: Home);
begin
  for c: Core do
    cache_fresh[c][h] := false;
    if rsp[c][h].valid then
      rsp[c][h].fresh := false;
    endif;
    if snp_data[c][h] then
      snp_data_fresh[c][h] := false;
    endif;
    if wb_data[c][h] then
      wb_data_fresh[c][h] := false;
    endif;
  endfor;
  llc_fresh[h] := false;
  if snoop[h].valid then
    snoop[h].fresh := false;
  endif;
end;

procedure send_rsp(c: Core; h: Home; op: RspOp; g: Grant; fresh: boolean);
begin
  assert !rsp[c][h].valid "response slot busy";
  rsp[c][h].valid := true;
  rsp[c][h].op := op;
  rsp[c][h].grant := g;
  rsp[c][h].fresh := fresh;
  if g = G_S | g = G_E then
    grant_open[h][c] := true;
  endif;
end;

procedure open_snoop(h: Home; shared: boolean; holders: array [Core] of boolean; p: Purpose; r: Core);
begin
  undefine snoop[h];
  snoop[h].valid := true;
  snoop[h].shared := shared;
  snoop[h].has_data := false;
  snoop[h].fresh := false;
  snoop[h].purpose := p;
  snoop[h].requester := r;
  for c: Core do
    snoop[h].waiting[c] := holders[c];
    snoop[h].data_due[c] := false;
    if holders[c] then
      assert !grant_open[h][c] "snoop to a core with CompAck outstanding";
      snp[c][h] := true;
      snp_shared[c][h] := shared;
    endif;
  endfor;
end;

function holders_acked(h: Home): boolean;
begin
  return forall k: Core do !(presence[h][k] & grant_open[h][k]) endforall;
end;

function quiet(): boolean;
begin
  return forall c: Core do forall h: Home do
           pending[c][h] = R_NONE & req[c][h] = R_NONE & !rsp[c][h].valid & !snp[c][h]
           & snp_ack[c][h] = A_NONE & !snp_data[c][h] & !comp_ack[c][h]
           & range_snp[c][h] = X_NONE & !range_ack[c][h] & !wb_data[c][h]
           & !recalling[c][h] & !grant_open[h][c]
         endforall endforall
       & forall h: Home do
           !snoop[h].valid & !write_go[h] & (window[h] = WS_CLOSED | window[h] = WS_OPEN)
         endforall;
end;

startstate
begin
  for c: Core do
    for h: Home do
      cache[c][h] := C_I;
      cache_fresh[c][h] := false;
      pending[c][h] := R_NONE;
      ro_once[c][h] := false;
      recalling[c][h] := false;
      req[c][h] := R_NONE;
      undefine rsp[c][h];
      rsp[c][h].valid := false;
      snp[c][h] := false;
      snp_shared[c][h] := false;
      snp_ack[c][h] := A_NONE;
      snp_data[c][h] := false;
      snp_data_fresh[c][h] := false;
      comp_ack[c][h] := false;
      range_snp[c][h] := X_NONE;
      range_ack[c][h] := false;
      wb_data[c][h] := false;
      wb_data_fresh[c][h] := false;
      presence[h][c] := false;
      grant_open[h][c] := false;
    endfor;
  endfor;
  for h: Home do
    excl[h] := false;
    llc_fresh[h] := true;
    undefine snoop[h];
    snoop[h].valid := false;
    write_go[h] := false;
    undefine write_go_core[h];
    window[h] := WS_CLOSED;
  endfor;
  window_enabled := false;
  budget := BUDGET;
  config_budget := CONFIG_BUDGET;
end;

------------------------------------------------------------------------------
-- L2 rules
------------------------------------------------------------------------------

ruleset c: Core; h: Home; op: ReqOp do
  rule "L2 request"
    budget > 0 & pending[c][h] = R_NONE & op != R_NONE
    & ((op = R_RS & cache[c][h] = C_I) | (op = R_RU & cache[c][h] = C_I)
       | (op = R_CU & cache[c][h] = C_S) | (op = R_WB & cache[c][h] = C_M)
       | (op = R_EV & (cache[c][h] = C_S | cache[c][h] = C_E | cache[c][h] = C_RO)))
  ==>
    budget := budget - 1;
    pending[c][h] := op;
    req[c][h] := op;
    if op = R_EV then
      cache[c][h] := C_I;
      cache_fresh[c][h] := false;
    endif;
  endrule;
endruleset;

ruleset c: Core; h: Home do

  rule "L2 store to E"
    cache[c][h] = C_E
  ==>
    write_line(h);
    cache[c][h] := C_M;
    cache_fresh[c][h] := true;
  endrule;

  rule "L2 response"
    rsp[c][h].valid
  ==>
  var
    r: Response;
  begin
    r := rsp[c][h];
    undefine rsp[c][h];
    rsp[c][h].valid := false;
    switch r.op
      case P_DATA:
        if pending[c][h] = R_RS & r.grant = G_RO then
          if !ro_once[c][h] then
            cache[c][h] := C_RO;
            cache_fresh[c][h] := r.fresh;
          endif;
        elsif pending[c][h] = R_RS & (r.grant = G_S | r.grant = G_E) then
          cache[c][h] := (r.grant = G_S ? C_S : C_E);
          cache_fresh[c][h] := r.fresh;
          comp_ack[c][h] := true;
        elsif (pending[c][h] = R_RU | pending[c][h] = R_CU) & r.grant = G_E then
          cache[c][h] := C_E;
          cache_fresh[c][h] := r.fresh;
          comp_ack[c][h] := true;
        else
          error "unexpected data";
        endif;
        pending[c][h] := R_NONE;
        ro_once[c][h] := false;
      case P_GRANT:
        assert pending[c][h] = R_CU & r.grant = G_E "unexpected dataless grant";
        assert cache[c][h] = C_S "dataless grant to a core without a copy";
        cache[c][h] := C_E;
        comp_ack[c][h] := true;
        pending[c][h] := R_NONE;
      case P_WRITE_GO:
        assert pending[c][h] = R_WB & cache[c][h] = C_M "unexpected WriteGo";
        wb_data[c][h] := true;
        wb_data_fresh[c][h] := cache_fresh[c][h];
        cache[c][h] := C_I;
        cache_fresh[c][h] := false;
        pending[c][h] := R_NONE;
      case P_WRITE_STALE:
        assert pending[c][h] = R_WB "unexpected WriteStale";
        cache[c][h] := C_I;
        cache_fresh[c][h] := false;
        pending[c][h] := R_NONE;
      case P_EVICT_ACK:
        assert pending[c][h] = R_EV "unexpected EvictAck";
        pending[c][h] := R_NONE;
      case P_ERROR:
        assert pending[c][h] = R_RS | pending[c][h] = R_RU | pending[c][h] = R_CU
          "unexpected error response";
        pending[c][h] := R_NONE;
        ro_once[c][h] := false;
    endswitch;
  endrule;

  rule "L2 snoop"
    snp[c][h] & snp_ack[c][h] = A_NONE & !snp_data[c][h]
  ==>
    snp[c][h] := false;
    if cache[c][h] = C_M then
      snp_ack[c][h] := A_DATA;
      snp_data[c][h] := true;
      snp_data_fresh[c][h] := cache_fresh[c][h];
    else
      snp_ack[c][h] := A_ACK;
    endif;
    if !snp_shared[c][h] | cache[c][h] = C_RO then
      cache[c][h] := C_I;
      cache_fresh[c][h] := false;
    elsif cache[c][h] = C_M | cache[c][h] = C_E then
      cache[c][h] := C_S;
    endif;
  endrule;

  -- A range snoop from any slice covers the lines of every slice
  rule "L2 range snoop"
    range_snp[c][h] != X_NONE & !recalling[c][h] & !range_ack[c][h]
  ==>
    for k: Home do
      if range_snp[c][h] = X_INV then
        if cache[c][k] = C_RO then
          cache[c][k] := C_I;
          cache_fresh[c][k] := false;
        endif;
        if pending[c][k] = R_RS then
          ro_once[c][k] := true;
        endif;
      elsif cache[c][k] != C_M then
        cache[c][k] := C_I;
        cache_fresh[c][k] := false;
      endif;
    endfor;
    if range_snp[c][h] = X_INV then
      range_ack[c][h] := true;
    else
      recalling[c][h] := true;
    endif;
    range_snp[c][h] := X_NONE;
  endrule;

  rule "L2 recall acknowledges"
    recalling[c][h]
    & forall k: Home do cache[c][k] != C_M & pending[c][k] != R_WB endforall
  ==>
    recalling[c][h] := false;
    range_ack[c][h] := true;
  endrule;

endruleset;

ruleset c: Core; h: Home; k: Home do
  rule "L2 recall writes back"
    recalling[c][h] & cache[c][k] = C_M & pending[c][k] = R_NONE
  ==>
    pending[c][k] := R_WB;
    req[c][k] := R_WB;
  endrule;
endruleset;

------------------------------------------------------------------------------
-- Homes
------------------------------------------------------------------------------

ruleset c: Core; h: Home do

  rule "home ReadShared"
    req[c][h] = R_RS & !grant_open[h][c] & !snoop[h].valid & !write_go[h]
    & (recall_done(h) | !(gives_ro(h) | excl[h]) | holders_acked(h))
  ==>
  var
    holders: array [Core] of boolean;
    any_holder: boolean;
  begin
    any_holder := false;
    for k: Core do
      holders[k] := presence[h][k] & k != c;
      if holders[k] then
        any_holder := true;
      endif;
    endfor;
    if recall_done(h) | (gives_ro(h) & !any_holder) then
      for k: Core do
        presence[h][k] := false;
      endfor;
      excl[h] := false;
      send_rsp(c, h, P_DATA, G_RO, llc_fresh[h]);
    elsif gives_ro(h) then
      open_snoop(h, false, holders, U_RS_RO, c);
    elsif excl[h] & any_holder then
      open_snoop(h, true, holders, U_RS, c);
    else
      if any_holder | window[h] = WS_CLOSING then
        send_rsp(c, h, P_DATA, G_S, llc_fresh[h]);
        excl[h] := false;
      else
        send_rsp(c, h, P_DATA, G_E, llc_fresh[h]);
        excl[h] := true;
      endif;
      presence[h][c] := true;
    endif;
    req[c][h] := R_NONE;
  endrule;

  rule "home ReadUnique or CleanUnique"
    (req[c][h] = R_RU | req[c][h] = R_CU) & !grant_open[h][c] & !snoop[h].valid
    & !write_go[h] & window[h] != WS_CLOSING & (blocks_write(h) | holders_acked(h))
  ==>
  var
    holders: array [Core] of boolean;
    any_holder: boolean;
    dataless: boolean;
  begin
    if blocks_write(h) then
      send_rsp(c, h, P_ERROR, G_NONE, false);
    else
      dataless := req[c][h] = R_CU & presence[h][c];
      any_holder := false;
      for k: Core do
        holders[k] := presence[h][k] & k != c;
        if holders[k] then
          any_holder := true;
        endif;
      endfor;
      if any_holder then
        open_snoop(h, false, holders, (dataless ? U_CU : U_RU), c);
      else
        if dataless then
          send_rsp(c, h, P_GRANT, G_E, false);
        else
          send_rsp(c, h, P_DATA, G_E, llc_fresh[h]);
        endif;
        presence[h][c] := true;
        excl[h] := true;
      endif;
    endif;
    req[c][h] := R_NONE;
  endrule;

  rule "home WriteBack"
    req[c][h] = R_WB & !grant_open[h][c] & !snoop[h].valid & !write_go[h]
  ==>
    if excl[h] & presence[h][c] then
      send_rsp(c, h, P_WRITE_GO, G_NONE, false);
      write_go[h] := true;
      write_go_core[h] := c;
    else
      send_rsp(c, h, P_WRITE_STALE, G_NONE, false);
    endif;
    req[c][h] := R_NONE;
  endrule;

  rule "home Evict"
    req[c][h] = R_EV & !grant_open[h][c] & !snoop[h].valid & !write_go[h]
  ==>
    if presence[h][c] then
      presence[h][c] := false;
      excl[h] := false;
    endif;
    send_rsp(c, h, P_EVICT_ACK, G_NONE, false);
    req[c][h] := R_NONE;
  endrule;

  rule "home WriteBack data"
    wb_data[c][h]
  ==>
    assert write_go[h] & write_go_core[h] = c "WriteBack data with no WriteGo";
    llc_fresh[h] := wb_data_fresh[c][h];
    presence[h][c] := false;
    excl[h] := false;
    wb_data[c][h] := false;
    wb_data_fresh[c][h] := false;
    write_go[h] := false;
    undefine write_go_core[h];
  endrule;

  rule "home CompAck"
    comp_ack[c][h]
  ==>
    assert grant_open[h][c] "CompAck with no grant";
    comp_ack[c][h] := false;
    grant_open[h][c] := false;
  endrule;

  rule "home snoop acknowledgment"
    snp_ack[c][h] != A_NONE
  ==>
    assert snoop[h].valid & snoop[h].waiting[c] "unexpected snoop acknowledgment";
    snoop[h].waiting[c] := false;
    snoop[h].data_due[c] := snp_ack[c][h] = A_DATA;
    snp_ack[c][h] := A_NONE;
  endrule;

  rule "home snoop data"
    snp_data[c][h] & snoop[h].valid & snoop[h].data_due[c]
  ==>
    snoop[h].has_data := true;
    snoop[h].fresh := snp_data_fresh[c][h];
    snoop[h].data_due[c] := false;
    snp_data[c][h] := false;
    snp_data_fresh[c][h] := false;
  endrule;

endruleset;

ruleset h: Home do

  rule "home snoop entry completes"
    snoop[h].valid
    & forall k: Core do !snoop[h].waiting[k] & !snoop[h].data_due[k] endforall
  ==>
  var
    r: Core;
  begin
    r := snoop[h].requester;
    if snoop[h].has_data then
      llc_fresh[h] := snoop[h].fresh;
    endif;
    if !snoop[h].shared then
      for k: Core do
        if k != r then
          presence[h][k] := false;
        endif;
      endfor;
    endif;
    excl[h] := false;
    switch snoop[h].purpose
      case U_RS:
        send_rsp(r, h, P_DATA, G_S, llc_fresh[h]);
        presence[h][r] := true;
      case U_RS_RO:
        for k: Core do
          presence[h][k] := false;
        endfor;
        send_rsp(r, h, P_DATA, G_RO, llc_fresh[h]);
      case U_RU:
        send_rsp(r, h, P_DATA, G_E, llc_fresh[h]);
        presence[h][r] := true;
        excl[h] := true;
      case U_CU:
        send_rsp(r, h, P_GRANT, G_E, false);
        presence[h][r] := true;
        excl[h] := true;
    endswitch;
    undefine snoop[h];
    snoop[h].valid := false;
  endrule;

  -- Each slice adopts a committed window change at its own time
  rule "slice adopts window open"
    window_enabled & window[h] = WS_CLOSED
  ==>
    window[h] := WS_DRAIN;
  endrule;

  rule "slice drained"
    window[h] = WS_DRAIN
    & (forall k: Core do !grant_open[h][k] endforall)
    & !(snoop[h].valid & snoop[h].purpose != U_RS_RO)
  ==>
    window[h] := WS_READY;
  endrule;

  rule "slice sends the range recall"
    window[h] = WS_READY
    & (!BARRIER | forall k: Home do window[k] != WS_CLOSED & window[k] != WS_DRAIN endforall)
  ==>
    for c: Core do
      range_snp[c][h] := X_RECALL;
    endfor;
    window[h] := WS_RECALL;
  endrule;

  rule "slice recall acknowledged, sweep done"
    window[h] = WS_RECALL & (forall c: Core do range_ack[c][h] endforall) & !write_go[h]
  ==>
    for c: Core do
      range_ack[c][h] := false;
      presence[h][c] := false;
    endfor;
    excl[h] := false;
    window[h] := WS_OPEN;
  endrule;

  rule "slice adopts window close"
    !window_enabled & window[h] = WS_OPEN
  ==>
    for c: Core do
      range_snp[c][h] := X_INV;
    endfor;
    window[h] := WS_CLOSING;
  endrule;

  rule "slice closed"
    window[h] = WS_CLOSING & (forall c: Core do range_ack[c][h] endforall)
  ==>
    for c: Core do
      range_ack[c][h] := false;
    endfor;
    window[h] := WS_CLOSED;
  endrule;

endruleset;

rule "commit toggles the window enable"
  config_budget > 0 & (window_enabled
    -> forall h: Home do window[h] = WS_OPEN endforall)
  & (!window_enabled -> forall h: Home do window[h] = WS_CLOSED endforall)
==>
  config_budget := config_budget - 1;
  window_enabled := !window_enabled;
endrule;

rule "quiescent"
  quiet()
==>
endrule;

------------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------------

invariant "single writer"
  forall h: Home do forall c: Core do
    (cache[c][h] = C_E | cache[c][h] = C_M)
    -> forall k: Core do k = c | cache[k][h] = C_I endforall
  endforall endforall;

invariant "data values"
  forall c: Core do forall h: Home do
    cache[c][h] != C_I -> cache_fresh[c][h]
  endforall endforall;

invariant "inclusion of tracked copies"
  forall c: Core do forall h: Home do
    (cache[c][h] = C_S | cache[c][h] = C_E | cache[c][h] = C_M)
    -> (presence[h][c] | (snoop[h].valid & snoop[h].waiting[c]))
  endforall endforall;

invariant "no untracked copy outside a window"
  forall c: Core do forall h: Home do
    cache[c][h] = C_RO -> window[h] != WS_CLOSED
  endforall endforall;

invariant "no tracked copy in an open window"
  forall c: Core do forall h: Home do
    window[h] = WS_OPEN -> (cache[c][h] = C_I | cache[c][h] = C_RO)
  endforall endforall;

cover "every slice open"
  forall h: Home do window[h] = WS_OPEN endforall;

cover "read-only copy held"
  exists c: Core do exists h: Home do cache[c][h] = C_RO endexists endexists;
