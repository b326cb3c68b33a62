-- Isotherm LLC window opening across slices

const
  CORES: 2;
  -- One line per slice, every line inside the window
  HOMES: 2;
  -- No slice sends SnpRangeRecall before every slice has drained
  BARRIER: true;
  -- The snapshot waits until ops decided under the old state are done
  SETTLE: true;
  -- Lines of homes below this start in memory and need a fill, the others start installed
  FILL_HOMES: 1;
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
  -- SETTLE to SWEEP are the steps of OPENING
  WinState: enum { WS_CLOSED, WS_SETTLE, WS_DRAIN, WS_READY, WS_RECALL, WS_SWEEP, WS_OPEN,
                   WS_CLOSING };

  Response: record
    valid: boolean;
    op: RspOp;
    grant: Grant;
    fresh: boolean;
  end;

  -- A fill records its grant class when it opens: G_E (tracked, E allowed), G_S (tracked,
  -- S only) or G_RO
  Fill: record
    valid: boolean;
    class: Grant;
    unique: boolean;
    targets: array [Core] of boolean;
  end;

  SnoopEntry: record
    valid: boolean;
    shared: boolean;
    waiting: array [Core] of boolean;
    data_due: array [Core] of boolean;
    has_data: boolean;
    fresh: boolean;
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

  -- Homes: a line stays once installed
  llc_valid: array [Home] of boolean;
  fill: array [Home] of Fill;
  presence: array [Home] of array [Core] of boolean;
  excl: array [Home] of boolean;
  llc_fresh: array [Home] of boolean;
  grant_open: array [Home] of array [Core] of boolean;
  snoop: array [Home] of SnoopEntry;
  write_go: array [Home] of boolean;
  write_go_core: array [Home] of Core;
  window: array [Home] of WinState;

  -- Entries in use when the snapshot was taken, cleared as each closes
  snap_grant: array [Home] of array [Core] of boolean;
  snap_snoop: array [Home] of boolean;
  snap_fill: array [Home] of boolean;

  -- Software
  window_enabled: boolean;
  budget: 0..BUDGET;
  config_budget: 0..CONFIG_BUDGET;

-- Until the settle time is over the pipeline may still decide under CLOSED
function blocks_write(h: Home): boolean;
begin
  return window[h] = WS_DRAIN | window[h] = WS_READY | window[h] = WS_RECALL
       | window[h] = WS_SWEEP | window[h] = WS_OPEN;
end;

function gives_ro(h: Home): boolean;
begin
  return blocks_write(h);
end;

function recall_done(h: Home): boolean;
begin
  return window[h] = WS_SWEEP | window[h] = WS_OPEN;
end;

procedure take_snapshot(h: Home);
begin
  for c: Core do
    snap_grant[h][c] := grant_open[h][c];
  endfor;
  snap_snoop[h] := snoop[h].valid;
  snap_fill[h] := fill[h].valid;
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
  assert g != G_RO | !grant_open[h][c] "RO grant to a core owing CompAck";
  rsp[c][h].valid := true;
  rsp[c][h].op := op;
  rsp[c][h].grant := g;
  rsp[c][h].fresh := fresh;
  if g = G_S | g = G_E then
    grant_open[h][c] := true;
  endif;
end;

-- The request that needed the snoop stays queued and is decided again once the entry frees
procedure open_snoop(h: Home; shared: boolean; holders: array [Core] of boolean);
begin
  undefine snoop[h];
  snoop[h].valid := true;
  snoop[h].shared := shared;
  snoop[h].has_data := false;
  snoop[h].fresh := false;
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
           !snoop[h].valid & !fill[h].valid & !write_go[h]
           & (window[h] = WS_CLOSED | window[h] = WS_OPEN)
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
    llc_valid[h] := h >= FILL_HOMES;
    undefine fill[h];
    fill[h].valid := false;
    for c: Core do
      snap_grant[h][c] := false;
    endfor;
    snap_snoop[h] := false;
    snap_fill[h] := false;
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
    req[c][h] = R_RS & llc_valid[h] & !grant_open[h][c] & !snoop[h].valid & !write_go[h]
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
      req[c][h] := R_NONE;
    elsif gives_ro(h) then
      open_snoop(h, false, holders);
    elsif excl[h] & any_holder then
      open_snoop(h, true, holders);
    else
      if any_holder | window[h] = WS_CLOSING then
        send_rsp(c, h, P_DATA, G_S, llc_fresh[h]);
        excl[h] := false;
      else
        send_rsp(c, h, P_DATA, G_E, llc_fresh[h]);
        excl[h] := true;
      endif;
      presence[h][c] := true;
      req[c][h] := R_NONE;
    endif;
  endrule;

  rule "home ReadUnique or CleanUnique"
    (req[c][h] = R_RU | req[c][h] = R_CU) & llc_valid[h] & !grant_open[h][c] & !snoop[h].valid
    & !write_go[h] & window[h] != WS_CLOSING & (blocks_write(h) | holders_acked(h))
  ==>
  var
    holders: array [Core] of boolean;
    any_holder: boolean;
    dataless: boolean;
  begin
    if blocks_write(h) then
      send_rsp(c, h, P_ERROR, G_NONE, false);
      req[c][h] := R_NONE;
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
        open_snoop(h, false, holders);
      else
        if dataless then
          send_rsp(c, h, P_GRANT, G_E, false);
        else
          send_rsp(c, h, P_DATA, G_E, llc_fresh[h]);
        endif;
        presence[h][c] := true;
        excl[h] := true;
        req[c][h] := R_NONE;
      endif;
    endif;
  endrule;

  -- A miss opens a fill with the grant class of the moment. A tracked fill takes a grant
  -- entry for each target at once, so the snapshot of OPENING sees it.
  rule "home ReadShared miss"
    req[c][h] = R_RS & !llc_valid[h] & !fill[h].valid & !grant_open[h][c]
  ==>
    undefine fill[h];
    fill[h].valid := true;
    fill[h].unique := false;
    if gives_ro(h) then
      fill[h].class := G_RO;
    elsif window[h] = WS_CLOSING then
      fill[h].class := G_S;
    else
      fill[h].class := G_E;
    endif;
    for k: Core do
      fill[h].targets[k] := k = c;
    endfor;
    grant_open[h][c] := fill[h].class != G_RO;
    req[c][h] := R_NONE;
  endrule;

  -- A second ReadShared merges only into a ReadShared fill of its own class
  rule "home ReadShared merge"
    req[c][h] = R_RS & !llc_valid[h] & fill[h].valid & !fill[h].unique & !grant_open[h][c]
    & ((fill[h].class = G_RO) = gives_ro(h))
  ==>
    fill[h].targets[c] := true;
    grant_open[h][c] := fill[h].class != G_RO;
    req[c][h] := R_NONE;
  endrule;

  rule "home ReadUnique miss"
    req[c][h] = R_RU & !llc_valid[h] & !fill[h].valid & !grant_open[h][c]
    & window[h] != WS_CLOSING
  ==>
    if blocks_write(h) then
      send_rsp(c, h, P_ERROR, G_NONE, false);
    else
      undefine fill[h];
      fill[h].valid := true;
      fill[h].unique := true;
      fill[h].class := G_E;
      for k: Core do
        fill[h].targets[k] := k = c;
      endfor;
      grant_open[h][c] := true;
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
    snap_grant[h][c] := false;
  endrule;

  rule "home snoop acknowledgment"
    snp_ack[c][h] != A_NONE
  ==>
    assert snoop[h].valid & snoop[h].waiting[c] "unexpected snoop acknowledgment";
    snoop[h].waiting[c] := false;
    snoop[h].data_due[c] := snp_ack[c][h] = A_DATA;
    if !snoop[h].shared then
      presence[h][c] := false;
    endif;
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
    if snoop[h].has_data then
      llc_fresh[h] := snoop[h].fresh;
    endif;
    excl[h] := false;
    undefine snoop[h];
    snoop[h].valid := false;
    snap_snoop[h] := false;
  endrule;

  -- Memory returns the line and every target is answered in the fill's class
  rule "home fill installs"
    fill[h].valid
  ==>
  var
    count: 0..CORES;
  begin
    count := 0;
    for k: Core do
      if fill[h].targets[k] then
        count := count + 1;
      endif;
    endfor;
    llc_valid[h] := true;
    excl[h] := false;
    for k: Core do
      presence[h][k] := false;
      if fill[h].targets[k] then
        if fill[h].class = G_RO then
          send_rsp(k, h, P_DATA, G_RO, llc_fresh[h]);
        elsif fill[h].class = G_E & count = 1 then
          send_rsp(k, h, P_DATA, G_E, llc_fresh[h]);
          presence[h][k] := true;
          excl[h] := true;
        else
          send_rsp(k, h, P_DATA, G_S, llc_fresh[h]);
          presence[h][k] := true;
        endif;
      endif;
    endfor;
    undefine fill[h];
    fill[h].valid := false;
    snap_fill[h] := false;
  endrule;

  -- Each slice adopts a committed window change at its own time
  rule "slice adopts window open"
    window_enabled & window[h] = WS_CLOSED
  ==>
    window[h] := WS_SETTLE;
    if !SETTLE then
      take_snapshot(h);
    endif;
  endrule;

  -- Ops decided under CLOSED have left the pipeline
  rule "slice settle time over"
    window[h] = WS_SETTLE
  ==>
    if SETTLE then
      take_snapshot(h);
    endif;
    window[h] := WS_DRAIN;
  endrule;

  rule "slice drained"
    window[h] = WS_DRAIN
    & (forall k: Core do !snap_grant[h][k] endforall) & !snap_snoop[h] & !snap_fill[h]
  ==>
    window[h] := WS_READY;
  endrule;

  rule "slice sends the range recall"
    window[h] = WS_READY
    & (!BARRIER | forall k: Home do
                    window[k] = WS_READY | window[k] = WS_RECALL | window[k] = WS_SWEEP
                    | window[k] = WS_OPEN
                  endforall)
  ==>
    for c: Core do
      range_snp[c][h] := X_RECALL;
    endfor;
    window[h] := WS_RECALL;
  endrule;

  rule "slice recall acknowledged"
    window[h] = WS_RECALL & (forall c: Core do range_ack[c][h] endforall)
  ==>
    for c: Core do
      range_ack[c][h] := false;
    endfor;
    window[h] := WS_SWEEP;
  endrule;

  -- The sweep scan skips a line with its fill outstanding
  rule "engine sweeps the slice"
    window[h] = WS_SWEEP
  ==>
    if llc_valid[h] then
      for c: Core do
        presence[h][c] := false;
      endfor;
      excl[h] := false;
    endif;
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

invariant "no copy without the line"
  forall c: Core do forall h: Home do
    cache[c][h] != C_I -> llc_valid[h]
  endforall endforall;

invariant "no untracked copy outside a window"
  forall c: Core do forall h: Home do
    cache[c][h] = C_RO -> window[h] != WS_CLOSED
  endforall endforall;

invariant "no tracked copy after the range recall"
  forall c: Core do forall h: Home do
    recall_done(h) -> (cache[c][h] = C_I | cache[c][h] = C_RO)
  endforall endforall;

cover "every slice open"
  forall h: Home do window[h] = WS_OPEN endforall;

cover "read-only copy held"
  exists c: Core do exists h: Home do cache[c][h] = C_RO endexists endexists;

cover "fill merged"
  exists h: Home do fill[h].valid & forall c: Core do fill[h].targets[c] endforall endexists;

cover "drain waits for a fill"
  exists h: Home do window[h] = WS_DRAIN & snap_fill[h] endexists;
