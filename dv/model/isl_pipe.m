-- Isotherm LLC slice pipeline model

const
  CORES: 2;
  LINES: 2;
  -- Requests issued in one run
  BUDGET: 4;
  -- Releases seen by an op between its lookup and its park set the wake flag
  WAKE_IN_FLIGHT: true;
  -- Full and partial stashes from the stash port
  STASH: true;
  PARTIAL_STASH: true;
  -- A snoop entry that frees without a slot wakes parked ops and sets the wake flag
  DIRECT_WAKE_PARKED: true;
  DIRECT_WAKE_IN_FLIGHT: true;
  -- ReadUnique from the cores
  READ_UNIQUE: false;
  -- Prefetch queue and prefetch MSHR, with one queue entry and a cap of one prefetch MSHR
  PREFETCH: false;
  -- A prefetch MSHR stops taking merges when its first R beat arrives
  PF_MERGE_TO_FIRST_BEAT: true;
  -- The install of a prefetch fill sets the presence bit of every merged target
  PF_INSTALL_TARGETS: true;
  -- A full-line stash over an untargeted prefetch fill drops its beats and cancels its install
  PF_CANCEL_FILL: true;

type
  Core: 0..CORES-1;
  -- The stash port takes the slot after the cores
  Agent: 0..CORES;
  Line: 0..LINES-1;
  Stage: 1..5;

  ReqOp: enum { Q_READ, Q_UNIQUE, Q_EVICT, Q_STASH_FULL, Q_STASH_PART };
  SlotState: enum { S_FREE, S_NEW, S_FLIGHT, S_PARKED, S_READY };
  Reason: enum { K_LINE, K_MSHR, K_WB, K_SNP, K_GRANT, K_WAY, K_ORDER };
  OpKind: enum { O_CORE, O_INSTALL, O_SNP_DONE, O_PF };
  SnoopKind: enum { E_VICTIM, E_SHARED, E_UNIQUE, E_STASH_FULL, E_STASH_PART };

  Slot: record
    state: SlotState;
    op: ReqOp;
    line: Line;
    reason: Reason;
    -- an older op of the other core on this line is still open
    behind: boolean;
  end;

  PipeOp: record
    valid: boolean;
    stage: Stage;
    kind: OpKind;
    core: Agent;
    line: Line;
    recall: boolean;
    stash: boolean;
    ms_hit: boolean;
    busy: boolean;
    mergeable: boolean;
    wake: boolean;
    -- the line's only hazard is a prefetch fill with no target, and where it was at P1
    pf_fill: boolean;
    pf_in_mshr: boolean;
    prefetch: boolean;
    old: boolean;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    target: array [Core] of boolean;
    mergeable: boolean;
    steered: boolean;
    stash: boolean;
    prefetch: boolean;
    -- taken over by a full-line stash, so it matches no lookup and installs nothing
    dropped: boolean;
    -- a stash wrote the line after this fill was opened
    old: boolean;
  end;

  SnoopEntry: record
    valid: boolean;
    line: Line;
    kind: SnoopKind;
    waiting: array [Core] of boolean;
    answered: boolean;
    has_data: boolean;
  end;

  WbEntry: record
    valid: boolean;
    line: Line;
    settled: boolean;
    has_data: boolean;
  end;

var
  -- Cores
  holds: array [Core] of array [Line] of boolean;
  slot: array [Agent] of Slot;
  -- a stash line write performed and not yet acknowledged
  stash_owed: array [Line] of boolean;

  -- One set with one way
  way_valid: boolean;
  way_line: Line;
  way_pending: boolean;
  presence: array [Core] of boolean;
  owner: boolean;

  -- Pipeline and tables
  pipe: PipeOp;
  mshr: Mshr;
  r_handshake: boolean;
  beat_in_r: boolean;
  install_valid: boolean;
  install_line: Line;
  install_target: array [Core] of boolean;
  install_stash: boolean;
  install_prefetch: boolean;
  install_old: boolean;
  snoop: SnoopEntry;
  wb: WbEntry;
  wat_valid: boolean;
  wat_line: Line;
  grant_owed: array [Core] of array [Line] of boolean;
  -- a copy granted E, and a copy granted by a merge into a prefetch MSHR
  exclusive: array [Core] of array [Line] of boolean;
  pf_merged: array [Core] of array [Line] of boolean;

  -- Prefetch queue of one entry
  pf_queued: boolean;
  pf_line: Line;

  -- Release and free pulses: marked at a clock, registered at the next, seen after it
  release_next: array [Line] of boolean;
  release: array [Line] of boolean;
  free_next: boolean;
  free_rise: boolean;
  -- Direct releases kept apart only where a run drops part of their wake
  direct_next: array [Line] of boolean;
  direct: array [Line] of boolean;

  budget: 0..BUDGET;
  idle_toggle: boolean;

-- Busy as the P1 lookup sees it (a settled writeback entry forwards)
function entry_busy(l: Line): boolean;
begin
  return (snoop.valid & snoop.line = l)
       | (wb.valid & wb.line = l & !(wb.settled & wb.has_data));
end;

function line_busy(l: Line): boolean;
begin
  return (install_valid & install_line = l) | entry_busy(l);
end;

function mshr_match(l: Line): boolean;
begin
  return mshr.valid & mshr.line = l & !mshr.dropped;
end;

-- A prefetch fill of the line with no target, in its MSHR or in the install buffer
function pf_fill_open(l: Line): boolean;
begin
  return (mshr_match(l) & mshr.prefetch & forall k: Core do !mshr.target[k] endforall)
       | (install_valid & install_line = l & install_prefetch
          & forall k: Core do !install_target[k] endforall);
end;

function parked_line(l: Line): boolean;
begin
  return exists k: Agent do
    (slot[k].state = S_PARKED | slot[k].state = S_READY) & slot[k].line = l
  endexists;
end;

procedure clear_pipe();
begin
  undefine pipe;
  pipe.valid := false;
end;

procedure finish(c: Agent);
begin
  assert !slot[c].behind "op finished before an older op on its line";
  for k: Agent do
    if k != c & slot[k].state != S_FREE then
      if slot[k].line = slot[c].line then
        slot[k].behind := false;
        if slot[k].state = S_PARKED & slot[k].reason = K_ORDER then
          slot[k].state := S_READY;
        endif;
      endif;
    endif;
  endfor;
  undefine slot[c];
  slot[c].state := S_FREE;
end;

procedure park(c: Agent; r: Reason; wake: boolean);
begin
  slot[c].reason := r;
  if wake then
    slot[c].state := S_READY;
  else
    slot[c].state := S_PARKED;
  endif;
end;

procedure open_snoop(l: Line; kind: SnoopKind; t: Core; all: boolean);
begin
  assert !snoop.valid "snoop entry in use";
  snoop.valid := true;
  snoop.line := l;
  snoop.kind := kind;
  for k: Core do
    snoop.waiting[k] := (all ? presence[k] : k = t);
  endfor;
  snoop.answered := false;
  snoop.has_data := false;
end;

procedure stash_ack(l: Line);
begin
  assert stash_owed[l] "stash acknowledged twice";
  assert forall k: Core do !holds[k][l] endforall
    "stash acknowledged while a core holds an older copy";
  stash_owed[l] := false;
end;

procedure stash_written(l: Line);
begin
  assert !stash_owed[l] "second stash written before the first was acknowledged";
  stash_owed[l] := true;
  if mshr.valid & mshr.line = l then
    mshr.old := true;
  endif;
  if install_valid & install_line = l then
    install_old := true;
  endif;
end;

procedure drop_copy(c: Core; l: Line);
begin
  holds[c][l] := false;
  exclusive[c][l] := false;
  pf_merged[c][l] := false;
end;

-- Open the MSHR with target c, or with none when c is the stash port
procedure open_mshr(l: Line; c: Agent; mergeable: boolean);
begin
  mshr.valid := true;
  mshr.line := l;
  for k: Core do
    mshr.target[k] := k = c;
  endfor;
  mshr.mergeable := mergeable;
  mshr.steered := false;
  mshr.stash := false;
  mshr.prefetch := false;
  mshr.dropped := false;
  mshr.old := false;
end;

-- Victim way for a miss and the entries it needs
function victim_wait(): boolean;
begin
  return way_valid
       & (way_pending | (exists k: Core do grant_owed[k][way_line] endexists)
          | line_busy(way_line) | ((exists k: Core do presence[k] endexists) & snoop.valid)
          | (owner & wb.valid));
end;

function victim_reason(): Reason;
begin
  if way_pending | (exists k: Core do grant_owed[k][way_line] endexists)
     | line_busy(way_line) then
    return K_WAY;
  elsif snoop.valid & exists k: Core do presence[k] endexists then
    return K_SNP;
  endif;
  return K_WB;
end;

-- Take the victim's writeback and snoop entries and give the way to line l
procedure replace_victim(l: Line);
var
  has_holder: boolean;
  holder: Core;
begin
  has_holder := false;
  if way_valid then
    for k: Core do
      if presence[k] then
        has_holder := true;
        holder := k;
      endif;
    endfor;
  endif;
  if way_valid & owner then
    wb.valid := true;
    wb.line := way_line;
    wb.settled := false;
    wb.has_data := false;
  endif;
  if has_holder then
    open_snoop(way_line, E_VICTIM, holder, true);
  endif;
  way_valid := true;
  way_line := l;
  for k: Core do
    presence[k] := false;
  endfor;
  owner := false;
end;

-- P5 of a core op, from the P2 answers and the tag state read at P1
procedure core_p5();
var
  c: Core;
  l: Line;
  unique: boolean;
  others: boolean;
  holder: Core;
begin
  c := pipe.core;
  l := pipe.line;
  unique := slot[c].op = Q_UNIQUE;

  if slot[c].op = Q_EVICT then
    if pipe.busy | pipe.ms_hit then
      park(c, K_LINE, pipe.wake);
    else
      if way_valid & way_line = l & presence[c] then
        presence[c] := false;
        owner := false;
      endif;
      finish(c);
      release_next[l] := true;
    endif;
    return;
  endif;

  -- ReadShared and ReadUnique
  if grant_owed[c][l] then
    park(c, K_GRANT, pipe.wake);
    return;
  endif;
  if pipe.ms_hit then
    if pipe.mergeable & !unique then
      assert mshr.valid & mshr.line = l "merge into a freed MSHR";
      assert !mshr.steered "merge landed after the first beat was steered";
      mshr.target[c] := true;
      if mshr.prefetch then
        pf_merged[c][l] := true;
      endif;
      finish(c);
    else
      park(c, K_LINE, pipe.wake);
    endif;
    return;
  endif;
  if pipe.busy then
    park(c, K_LINE, pipe.wake);
    return;
  endif;

  if way_valid & way_line = l then
    assert !way_pending "pending way with no MSHR";
    others := false;
    for k: Core do
      if k != c & presence[k] then
        others := true;
        holder := k;
      endif;
    endfor;
    if unique & others then
      -- invalidate every other holder, then replay as a hit
      if exists k: Core do k != c & presence[k] & grant_owed[k][l] endexists then
        park(c, K_GRANT, pipe.wake);
      elsif snoop.valid then
        park(c, K_SNP, pipe.wake);
      else
        open_snoop(l, E_UNIQUE, c, true);
        snoop.waiting[c] := false;
        park(c, K_LINE, false);
      endif;
    elsif owner & others then
      if grant_owed[holder][l] then
        park(c, K_GRANT, pipe.wake);
      elsif snoop.valid then
        park(c, K_SNP, pipe.wake);
      else
        open_snoop(l, E_SHARED, holder, false);
        park(c, K_LINE, false);
      endif;
    else
      grant_owed[c][l] := true;
      owner := !others;
      exclusive[c][l] := !others;
      presence[c] := true;
      holds[c][l] := true;
      finish(c);
      release_next[l] := true;
    endif;
    return;
  endif;

  -- Miss: an MSHR, the victim way, and entries for the victim
  if mshr.valid then
    park(c, K_MSHR, pipe.wake);
  elsif victim_wait() then
    park(c, victim_reason(), pipe.wake);
  else
    replace_victim(l);
    way_pending := true;
    open_mshr(l, c, !unique);
    finish(c);
  endif;
end;

-- P5 of a stash line write
procedure stash_p5();
var
  a: Agent;
  l: Line;
  full: boolean;
begin
  a := CORES;
  l := pipe.line;
  full := slot[a].op = Q_STASH_FULL;

  -- Take the way of a prefetch fill with no target and drop the fill
  if full & pipe.pf_fill then
    assert pf_fill_open(l) "prefetch fill gained a target or left after the stash lookup";
    assert way_valid & way_line = l & way_pending "prefetch fill lost its way";
    stash_written(l);
    if PF_CANCEL_FILL then
      if mshr_match(l) then
        mshr.dropped := true;
      else
        install_valid := false;
        install_prefetch := false;
        install_old := false;
      endif;
    endif;
    way_pending := false;
    for k: Core do
      presence[k] := false;
    endfor;
    owner := false;
    stash_ack(l);
    finish(a);
    release_next[l] := true;
    return;
  endif;

  if pipe.busy | pipe.ms_hit then
    park(a, K_LINE, pipe.wake);
    return;
  endif;

  if way_valid & way_line = l then
    assert !way_pending "pending way with no MSHR";
    if !(exists k: Core do presence[k] endexists) then
      stash_written(l);
      owner := false;
      stash_ack(l);
      finish(a);
      release_next[l] := true;
    elsif exists k: Core do presence[k] & grant_owed[k][l] endexists then
      park(a, K_GRANT, pipe.wake);
    elsif snoop.valid then
      park(a, K_SNP, pipe.wake);
    elsif full then
      -- one pass: line written, presence cleared, acknowledged at the last answer
      open_snoop(l, E_STASH_FULL, 0, true);
      for k: Core do
        presence[k] := false;
      endfor;
      owner := false;
      stash_written(l);
      finish(a);
    else
      -- recall first, then merge over the returned data on the replay
      open_snoop(l, E_STASH_PART, 0, true);
      park(a, K_LINE, false);
    endif;
    return;
  endif;

  -- Miss: a full line is installed at once, a partial line takes an MSHR
  if !full & mshr.valid then
    park(a, K_MSHR, pipe.wake);
  elsif victim_wait() then
    park(a, victim_reason(), pipe.wake);
  else
    replace_victim(l);
    if full then
      way_pending := false;
      stash_written(l);
      stash_ack(l);
      release_next[l] := true;
    else
      stash_written(l);
      way_pending := true;
      open_mshr(l, CORES, false);
      mshr.stash := true;
    endif;
    finish(a);
  endif;
end;

-- P5 of a prefetch, which is dropped or opens an MSHR with no target
procedure prefetch_p5();
var
  l: Line;
begin
  l := pipe.line;
  if pipe.busy | pipe.ms_hit | (way_valid & way_line = l) | mshr.valid then
    return;
  endif;

  -- the victim may not have a holder, so a prefetch never back-invalidates
  if victim_wait() | (way_valid & exists k: Core do presence[k] endexists) then
    return;
  endif;
  replace_victim(l);
  way_pending := true;
  open_mshr(l, CORES, true);
  mshr.prefetch := true;
end;

procedure pipe_p5();
begin
  switch pipe.kind
    case O_CORE:
      if pipe.core = CORES then
        stash_p5();
      else
        core_p5();
      endif;
    case O_PF:
      prefetch_p5();
    case O_INSTALL:
      assert !pipe.old "fill data older than a stash installed";
      assert way_valid & way_pending & way_line = pipe.line "install lost its way";
      way_pending := false;
      for k: Core do
        presence[k] := install_target[k] & (PF_INSTALL_TARGETS | !pipe.prefetch);
      endfor;
      -- merged targets of a prefetch fill hold S
      owner := install_target[0] != install_target[1] & !pipe.prefetch;
      if pipe.stash then
        stash_ack(pipe.line);
      endif;
    case O_SNP_DONE:
      assert way_valid & way_line = pipe.line "snoop completion lost its line";
      owner := false;
      if pipe.recall then
        for k: Core do
          presence[k] := false;
        endfor;
      endif;
  endswitch;
  clear_pipe();
end;

procedure issue(k: OpKind; c: Agent; l: Line);
begin
  pipe.valid := true;
  pipe.stage := 1;
  pipe.kind := k;
  pipe.core := c;
  pipe.line := l;
  pipe.recall := false;
  pipe.stash := false;
  pipe.ms_hit := false;
  pipe.busy := false;
  pipe.mergeable := false;
  pipe.wake := false;
  pipe.pf_fill := false;
  pipe.pf_in_mshr := false;
  pipe.prefetch := false;
  pipe.old := false;
end;

function parked_on(c: Agent; l: Line): boolean;
begin
  return exists k: Agent do
    k != c & (slot[k].state = S_PARKED | slot[k].state = S_READY) & slot[k].line = l
  endexists;
end;

function quiet(): boolean;
begin
  return !pipe.valid & !pf_queued & !mshr.valid & !r_handshake & !beat_in_r & !install_valid
       & !snoop.valid & !wb.valid & !wat_valid & !free_next & !free_rise
       & (forall c: Agent do slot[c].state = S_FREE endforall)
       & (forall c: Core do forall l: Line do !grant_owed[c][l] endforall endforall)
       & (forall l: Line do
            !release[l] & !release_next[l] & !direct[l] & !direct_next[l] & !stash_owed[l]
          endforall);
end;

startstate
begin
  for c: Core do
    for l: Line do
      holds[c][l] := false;
      grant_owed[c][l] := false;
      exclusive[c][l] := false;
      pf_merged[c][l] := false;
    endfor;
    presence[c] := false;
    install_target[c] := false;
  endfor;
  for a: Agent do
    undefine slot[a];
    slot[a].state := S_FREE;
  endfor;
  install_stash := false;
  install_prefetch := false;
  install_old := false;
  pf_queued := false;
  undefine pf_line;
  way_valid := false;
  way_line := 0;
  way_pending := false;
  owner := false;
  clear_pipe();
  undefine mshr;
  mshr.valid := false;
  r_handshake := false;
  beat_in_r := false;
  install_valid := false;
  install_line := 0;
  undefine snoop;
  snoop.valid := false;
  undefine wb;
  wb.valid := false;
  wat_valid := false;
  wat_line := 0;
  for l: Line do
    release_next[l] := false;
    release[l] := false;
    direct_next[l] := false;
    direct[l] := false;
    stash_owed[l] := false;
  endfor;
  free_next := false;
  free_rise := false;
  budget := BUDGET;
  idle_toggle := false;
end;

------------------------------------------------------------------------------
-- Environment, between clock edges
------------------------------------------------------------------------------

-- A core that awaits the first beat of a fill may send ReadShared again, which merges or
-- parks, but no ReadUnique
ruleset c: Core; l: Line; op: ReqOp do
  rule "core request"
    slot[c].state = S_FREE & budget > 0
    & ((op = Q_READ & !holds[c][l]) | (op = Q_EVICT & holds[c][l])
       | (op = Q_UNIQUE & READ_UNIQUE & !holds[c][l]
          & !(mshr.valid & mshr.line = l & mshr.target[c])))
  ==>
    budget := budget - 1;
    slot[c].state := S_NEW;
    slot[c].op := op;
    slot[c].line := l;
    slot[c].reason := K_LINE;
    slot[c].behind := false;
    if op = Q_EVICT then
      drop_copy(c, l);
    endif;
  endrule;
endruleset;

ruleset l: Line do
  rule "prefetch into the queue"
    PREFETCH & !pf_queued & budget > 0
  ==>
    budget := budget - 1;
    pf_queued := true;
    pf_line := l;
  endrule;
endruleset;

-- A second stash of a line may arrive while the first awaits its acknowledgment
ruleset l: Line; full: boolean do
  rule "stash line write"
    STASH & slot[CORES].state = S_FREE & budget > 0 & (full | PARTIAL_STASH)
  ==>
    budget := budget - 1;
    slot[CORES].state := S_NEW;
    slot[CORES].op := (full ? Q_STASH_FULL : Q_STASH_PART);
    slot[CORES].line := l;
    slot[CORES].reason := K_LINE;
    slot[CORES].behind := false;
  endrule;
endruleset;

rule "R handshake of the critical beat"
  mshr.valid & !mshr.steered & !r_handshake & !beat_in_r
  & !(wb.valid & wb.line = mshr.line & !(wb.settled & wb.has_data))
  & !(wat_valid & wat_line = mshr.line)
==>
  r_handshake := true;
endrule;

rule "R last beat into the install buffer"
  mshr.valid & mshr.steered & !install_valid & !mshr.dropped
==>
  install_valid := true;
  install_line := mshr.line;
  install_stash := mshr.stash;
  install_prefetch := mshr.prefetch;
  install_old := mshr.old;
  for k: Core do
    install_target[k] := mshr.target[k];
  endfor;
  undefine mshr;
  mshr.valid := false;
  free_next := true;
endrule;

-- The last beat of a dropped fill frees its MSHR and installs nothing
rule "R last beat of a dropped fill"
  mshr.valid & mshr.steered & mshr.dropped
==>
  undefine mshr;
  mshr.valid := false;
  free_next := true;
endrule;

ruleset c: Core; data: boolean do
  rule "snoop answered"
    snoop.valid & snoop.waiting[c] & (!data | snoop.kind = E_VICTIM)
  ==>
    snoop.waiting[c] := false;
    if data then
      snoop.has_data := true;
    endif;
    if snoop.kind = E_SHARED then
      exclusive[c][snoop.line] := false;
    else
      drop_copy(c, snoop.line);
    endif;
    snoop.answered := forall k: Core do !snoop.waiting[k] endforall;
  endrule;
endruleset;

ruleset c: Core; l: Line do
  rule "CompAck"
    grant_owed[c][l] & !(mshr.valid & mshr.line = l & mshr.target[c] & !mshr.steered)
  ==>
    grant_owed[c][l] := false;
    free_next := true;
  endrule;
endruleset;

rule "memory takes the victim write"
  wb.valid & wb.settled & wb.has_data & !wat_valid
==>
  wat_valid := true;
  wat_line := wb.line;
  undefine wb;
  wb.valid := false;
  free_next := true;
endrule;

rule "memory B"
  wat_valid
==>
  wat_valid := false;
  release_next[wat_line] := true;
endrule;

------------------------------------------------------------------------------
-- Clock edge
------------------------------------------------------------------------------

ruleset pick: Agent do
  rule "clock"
    !quiet()
  ==>
  var
    issued: boolean;
    l: Line;
  begin
    -- Wake parked slots and the op in flight on releases seen this cycle
    for k: Agent do
      if slot[k].state = S_PARKED then
        -- every line shares the one set, so any release wakes a way wait
        if (slot[k].reason != K_ORDER & release[slot[k].line])
           | (slot[k].reason = K_WAY & exists m: Line do release[m] endexists)
           | (free_rise & slot[k].reason != K_LINE & slot[k].reason != K_ORDER) then
          slot[k].state := S_READY;
        endif;
        if DIRECT_WAKE_PARKED & slot[k].reason != K_ORDER
           & exists m: Line do direct[m] & (m = slot[k].line | slot[k].reason != K_LINE) endexists then
          slot[k].state := S_READY;
        endif;
      endif;
    endfor;
    if pipe.valid & WAKE_IN_FLIGHT then
      if exists m: Line do release[m] | (DIRECT_WAKE_IN_FLIGHT & direct[m]) endexists
         | free_rise then
        pipe.wake := true;
      endif;
    endif;

    -- Register this clock's pulses for the next cycle
    for m: Line do
      release[m] := release_next[m];
      release_next[m] := false;
      direct[m] := direct_next[m];
      direct_next[m] := false;
    endfor;
    free_rise := free_next;
    free_next := false;

    -- Advance the pipeline, one op in P1..P5 per set
    if pipe.valid then
      switch pipe.stage
        case 1:
          pipe.ms_hit := mshr_match(pipe.line);
          pipe.busy := line_busy(pipe.line)
                       | (pipe.kind = O_PF & parked_line(pipe.line));
          pipe.pf_fill := PREFETCH & pf_fill_open(pipe.line) & !entry_busy(pipe.line);
          pipe.pf_in_mshr := pipe.ms_hit;
          pipe.stage := 2;
        case 4:
          -- P4 reads the registered ms_mergeable of this cycle
          pipe.mergeable := mshr_match(pipe.line) & mshr.mergeable;
          pipe.stage := 5;
        case 5:
          pipe_p5();
      else
        pipe.stage := pipe.stage + 1;
      endswitch;
    endif;

    -- Steer the critical beat held in the R register
    if beat_in_r then
      for k: Core do
        if mshr.target[k] then
          assert !mshr.old "fill data older than a stash sent to a core";
          grant_owed[k][mshr.line] := true;
          holds[k][mshr.line] := true;
          exclusive[k][mshr.line] := !mshr.prefetch
                                     & forall m: Core do m = k | !mshr.target[m] endforall;
        endif;
      endfor;
      mshr.steered := true;
      beat_in_r := false;
    endif;
    if r_handshake then
      if PF_MERGE_TO_FIRST_BEAT | !mshr.prefetch then
        mshr.mergeable := false;
      endif;
      beat_in_r := true;
      r_handshake := false;
    endif;

    -- Victim results and writebacks
    if snoop.valid & snoop.answered & snoop.kind = E_VICTIM then
      if wb.valid & wb.line = snoop.line then
        wb.settled := true;
        wb.has_data := snoop.has_data;
      endif;
      release_next[snoop.line] := true;
      undefine snoop;
      snoop.valid := false;
      free_next := true;
    elsif wb.valid & wb.settled & !wb.has_data then
      -- a victim whose owner returned no data is dropped
      release_next[wb.line] := true;
      undefine wb;
      wb.valid := false;
      free_next := true;
    endif;

    -- A full-line stash recall has no work left, so it frees without a slot
    if snoop.valid & snoop.answered & snoop.kind = E_STASH_FULL then
      stash_ack(snoop.line);
      if DIRECT_WAKE_PARKED & DIRECT_WAKE_IN_FLIGHT then
        release_next[snoop.line] := true;
        free_next := true;
      else
        direct_next[snoop.line] := true;
      endif;
      undefine snoop;
      snoop.valid := false;
    endif;

    -- Issue one op into P1 when the set is free
    issued := false;
    if !pipe.valid then
      if install_valid then
        issue(O_INSTALL, 0, install_line);
        pipe.stash := install_stash;
        pipe.prefetch := install_prefetch;
        pipe.old := install_old;
        release_next[install_line] := true;
        install_valid := false;
        install_stash := false;
        install_prefetch := false;
        install_old := false;
        issued := true;
      elsif snoop.valid & snoop.answered then
        issue(O_SNP_DONE, 0, snoop.line);
        pipe.recall := snoop.kind = E_STASH_PART | snoop.kind = E_UNIQUE;
        release_next[snoop.line] := true;
        undefine snoop;
        snoop.valid := false;
        free_next := true;
        issued := true;
      endif;
      for n: Agent do
        if !issued then
          -- the pick rotates the order so both ages are explored
          if slot[(n + pick) % (CORES + 1)].state = S_READY then
            issue(O_CORE, (n + pick) % (CORES + 1), slot[(n + pick) % (CORES + 1)].line);
            slot[(n + pick) % (CORES + 1)].state := S_FLIGHT;
            issued := true;
          endif;
        endif;
      endfor;
      for n: Agent do
        if !issued then
          if slot[(n + pick) % (CORES + 1)].state = S_NEW then
            if parked_on((n + pick) % (CORES + 1), slot[(n + pick) % (CORES + 1)].line) then
              slot[(n + pick) % (CORES + 1)].behind := true;
              park((n + pick) % (CORES + 1), K_ORDER, false);
            else
              issue(O_CORE, (n + pick) % (CORES + 1), slot[(n + pick) % (CORES + 1)].line);
              slot[(n + pick) % (CORES + 1)].state := S_FLIGHT;
              issued := true;
            endif;
          endif;
        endif;
      endfor;

      -- Serve the prefetch queue in a slot no other flow wants, under the prefetch MSHR cap
      if !issued & pf_queued & !(mshr.valid & mshr.prefetch) then
        issue(O_PF, 0, pf_line);
        undefine pf_line;
        pf_queued := false;
      endif;
    endif;
  endrule;
endruleset;

-- The run ends here, so a state that can only repeat itself elsewhere is a deadlock
rule "quiescent"
  quiet()
==>
  idle_toggle := !idle_toggle;
endrule;

------------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------------

invariant "inclusion of tracked copies"
  forall c: Core do
    forall l: Line do
      holds[c][l]
      -> ((way_valid & way_line = l & (presence[c] | way_pending))
          | (snoop.valid & snoop.kind != E_SHARED & snoop.line = l & snoop.waiting[c]))
    endforall
  endforall;

invariant "one owner"
  owner -> (presence[0] != presence[1]);

invariant "single writer"
  forall c: Core do
    forall l: Line do
      exclusive[c][l] -> forall k: Core do k = c | !holds[k][l] endforall
    endforall
  endforall;

invariant "dropped fill has no target"
  mshr.valid & mshr.dropped -> forall k: Core do !mshr.target[k] endforall;

invariant "pending way has its fill"
  (way_valid & way_pending)
  -> ((mshr.valid & mshr.line = way_line) | (install_valid & install_line = way_line)
      | (pipe.valid & pipe.kind = O_INSTALL & pipe.line = way_line));

cover "merge in the cycle the first beat is steered"
  pipe.valid & pipe.stage = 5 & pipe.kind = O_CORE & pipe.mergeable & beat_in_r;

cover "replay set by a release between lookup and park"
  !WAKE_IN_FLIGHT | (pipe.valid & pipe.stage = 5 & pipe.kind = O_CORE & pipe.wake & pipe.busy);

cover "miss served from a settled writeback entry"
  mshr.valid & !mshr.steered & wb.valid & wb.line = mshr.line & wb.settled & wb.has_data;

cover "request behind an older parked request on its line"
  exists c: Core do slot[c].state = S_PARKED & slot[c].reason = K_ORDER endexists;

cover "op in flight meets the direct release of a full-line stash recall"
  !STASH | (snoop.valid & snoop.kind = E_STASH_FULL & snoop.answered
            & pipe.valid & pipe.kind = O_CORE & pipe.stage >= 2 & pipe.busy
            & pipe.line = snoop.line);

cover "second stash parked on a full-line stash recall"
  !STASH | (snoop.valid & snoop.kind = E_STASH_FULL & stash_owed[snoop.line]
            & slot[CORES].state = S_PARKED & slot[CORES].line = snoop.line);

cover "read parked on a full-line stash recall"
  !STASH | exists c: Core do
    snoop.valid & snoop.kind = E_STASH_FULL & slot[c].state = S_PARKED
    & slot[c].op = Q_READ & slot[c].line = snoop.line
  endexists;

cover "Evict crosses a full-line stash recall"
  !STASH | exists c: Core do
    snoop.valid & snoop.kind = E_STASH_FULL & snoop.waiting[c] & slot[c].state != S_FREE
    & slot[c].op = Q_EVICT & slot[c].line = snoop.line
  endexists;

cover "partial stash recall completed in the pipeline"
  !STASH | !PARTIAL_STASH | (pipe.valid & pipe.kind = O_SNP_DONE & pipe.recall);

cover "partial stash miss installed"
  !STASH | !PARTIAL_STASH | (pipe.valid & pipe.kind = O_INSTALL & pipe.stash);

cover "ReadUnique invalidates a holder"
  !READ_UNIQUE | (snoop.valid & snoop.kind = E_UNIQUE);

cover "prefetch dropped on a hit"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & !pipe.busy & !pipe.ms_hit
               & way_valid & way_line = pipe.line);

cover "prefetch dropped on its busy line"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & (pipe.busy | pipe.ms_hit));

cover "prefetch dropped on parked requests"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & !line_busy(pipe.line)
               & !pipe.ms_hit & parked_line(pipe.line));

cover "prefetch dropped for want of an MSHR"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & !pipe.busy & !pipe.ms_hit
               & !(way_valid & way_line = pipe.line) & mshr.valid);

cover "prefetch dropped for a victim with a holder"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & !pipe.busy & !pipe.ms_hit
               & !mshr.valid & way_valid & way_line != pipe.line & !victim_wait()
               & exists k: Core do presence[k] endexists);

cover "prefetch dropped for a victim way that is not free"
  !PREFETCH | (pipe.valid & pipe.kind = O_PF & pipe.stage = 5 & !pipe.busy & !pipe.ms_hit
               & !mshr.valid & way_valid & way_line != pipe.line & victim_wait());

cover "ReadShared merges into a prefetch MSHR"
  !PREFETCH | (pipe.valid & pipe.kind = O_CORE & pipe.stage = 5 & pipe.mergeable
               & slot[pipe.core].op = Q_READ & mshr.valid & mshr.prefetch);

cover "ReadShared merges into a prefetch MSHR as its first beat is steered"
  !PREFETCH | (pipe.valid & pipe.kind = O_CORE & pipe.stage = 5 & pipe.mergeable
               & slot[pipe.core].op = Q_READ & mshr.valid & mshr.prefetch & beat_in_r);

cover "ReadShared parks on a prefetch MSHR after its first beat"
  !PREFETCH | exists c: Core do
    slot[c].state = S_PARKED & slot[c].op = Q_READ & mshr.valid & mshr.prefetch
    & !mshr.dropped & !mshr.mergeable & slot[c].line = mshr.line
  endexists;

cover "prefetch fill installed with a merged target"
  !PREFETCH | (pipe.valid & pipe.kind = O_INSTALL & pipe.prefetch & pipe.stage = 5
               & exists k: Core do install_target[k] endexists);

cover "prefetch fill installed with no holder"
  !PREFETCH | (pipe.valid & pipe.kind = O_INSTALL & pipe.prefetch & pipe.stage = 5
               & forall k: Core do !install_target[k] endforall);

cover "full-line stash takes a prefetch fill in its MSHR"
  !PREFETCH | !STASH | (pipe.valid & pipe.kind = O_CORE & pipe.core = CORES & pipe.stage = 5
                        & pipe.pf_fill & slot[CORES].op = Q_STASH_FULL & mshr_match(pipe.line));

cover "full-line stash takes a prefetch fill after its first beat"
  !PREFETCH | !STASH | (pipe.valid & pipe.kind = O_CORE & pipe.core = CORES & pipe.stage = 5
                        & pipe.pf_fill & slot[CORES].op = Q_STASH_FULL & mshr_match(pipe.line)
                        & mshr.steered);

cover "full-line stash takes a prefetch fill in the install buffer"
  !PREFETCH | !STASH | (pipe.valid & pipe.kind = O_CORE & pipe.core = CORES & pipe.stage = 5
                        & pipe.pf_fill & slot[CORES].op = Q_STASH_FULL & !pipe.pf_in_mshr);

cover "prefetch fill leaves its MSHR between the stash lookup and its P5"
  !PREFETCH | !STASH | (pipe.valid & pipe.kind = O_CORE & pipe.core = CORES & pipe.stage = 5
                        & pipe.pf_fill & pipe.pf_in_mshr & slot[CORES].op = Q_STASH_FULL
                        & install_valid & install_line = pipe.line);

-- This needs four requests: a read, a miss that evicts its line, the prefetch and the stash
cover "full-line stash takes a prefetch fill served from a writeback entry"
  !PREFETCH | !STASH | BUDGET < 4
  | (pipe.valid & pipe.kind = O_CORE & pipe.core = CORES & pipe.stage = 5 & pipe.pf_fill
     & slot[CORES].op = Q_STASH_FULL & mshr_match(pipe.line) & wb.valid & wb.line = pipe.line);

cover "read hits the stash line while the dropped fill is open"
  !PREFETCH | !STASH | (mshr.valid & mshr.dropped & pipe.valid & pipe.kind = O_CORE
                        & pipe.core != CORES & pipe.stage = 5 & pipe.line = mshr.line
                        & !pipe.busy & way_valid & way_line = mshr.line);

cover "miss waits for the MSHR of a dropped fill"
  !PREFETCH | !STASH | exists c: Core do
    mshr.valid & mshr.dropped & slot[c].state = S_PARKED & slot[c].reason = K_MSHR
  endexists;

cover "full-line stash parks on a prefetch fill with a merged target"
  !PREFETCH | !STASH | (slot[CORES].state = S_PARKED & slot[CORES].op = Q_STASH_FULL
                        & mshr.valid & mshr.prefetch & mshr.line = slot[CORES].line
                        & exists k: Core do mshr.target[k] endexists);

cover "partial stash parks on a prefetch fill"
  !PREFETCH | !STASH | !PARTIAL_STASH
  | (slot[CORES].state = S_PARKED & slot[CORES].op = Q_STASH_PART
     & ((mshr.valid & mshr.prefetch & mshr.line = slot[CORES].line)
        | (install_valid & install_prefetch & install_line = slot[CORES].line)));

cover "full-line stash recalls a copy merged into a prefetch fill"
  !PREFETCH | !STASH | exists c: Core do
    snoop.valid & snoop.kind = E_STASH_FULL & snoop.waiting[c] & pf_merged[c][snoop.line]
  endexists;

cover "ReadUnique of another core invalidates a copy merged into a prefetch fill"
  !PREFETCH | !READ_UNIQUE | exists c: Core do
    snoop.valid & snoop.kind = E_UNIQUE & snoop.waiting[c] & pf_merged[c][snoop.line]
  endexists;
