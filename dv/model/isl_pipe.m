-- Isotherm LLC slice pipeline model

const
  CORES: 2;
  LINES: 2;
  -- Requests issued in one run
  BUDGET: 4;
  -- Releases seen by an op between its lookup and its park set the wake flag
  WAKE_IN_FLIGHT: true;

type
  Core: 0..CORES-1;
  Line: 0..LINES-1;
  Stage: 1..5;

  ReqOp: enum { Q_READ, Q_EVICT };
  SlotState: enum { S_FREE, S_NEW, S_FLIGHT, S_PARKED, S_READY };
  Reason: enum { K_LINE, K_MSHR, K_WB, K_SNP, K_GRANT, K_WAY, K_ORDER };
  OpKind: enum { O_CORE, O_INSTALL, O_SNP_DONE };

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
    core: Core;
    line: Line;
    ms_hit: boolean;
    busy: boolean;
    mergeable: boolean;
    wake: boolean;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    target: array [Core] of boolean;
    mergeable: boolean;
    steered: boolean;
  end;

  SnoopEntry: record
    valid: boolean;
    line: Line;
    victim: boolean;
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
  slot: array [Core] of Slot;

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
  snoop: SnoopEntry;
  wb: WbEntry;
  wat_valid: boolean;
  wat_line: Line;
  grant_owed: array [Core] of array [Line] of boolean;

  -- Release and free pulses: marked at a clock, registered at the next, seen after it
  release_next: array [Line] of boolean;
  release: array [Line] of boolean;
  free_next: boolean;
  free_rise: boolean;

  budget: 0..BUDGET;
  idle_toggle: boolean;

-- Busy as the P1 lookup sees it (a settled writeback entry forwards)
function line_busy(l: Line): boolean;
begin
  return (install_valid & install_line = l)
       | (snoop.valid & snoop.line = l)
       | (wb.valid & wb.line = l & !(wb.settled & wb.has_data));
end;

procedure clear_pipe();
begin
  undefine pipe;
  pipe.valid := false;
end;

procedure finish(c: Core);
begin
  assert !slot[c].behind "op finished before an older op on its line";
  for k: Core do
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

procedure park(c: Core; r: Reason; wake: boolean);
begin
  slot[c].reason := r;
  if wake then
    slot[c].state := S_READY;
  else
    slot[c].state := S_PARKED;
  endif;
end;

procedure open_snoop(l: Line; victim: boolean; t: Core; all: boolean);
begin
  assert !snoop.valid "snoop entry in use";
  snoop.valid := true;
  snoop.line := l;
  snoop.victim := victim;
  for k: Core do
    snoop.waiting[k] := k = t | (all & presence[k]);
  endfor;
  snoop.answered := false;
  snoop.has_data := false;
end;

-- P5 of a core op, from the P2 answers and the tag state read at P1
procedure core_p5();
var
  c: Core;
  l: Line;
  others: boolean;
  holder: Core;
  has_holder: boolean;
begin
  c := pipe.core;
  l := pipe.line;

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

  -- ReadShared
  if grant_owed[c][l] then
    park(c, K_GRANT, pipe.wake);
    return;
  endif;
  if pipe.ms_hit then
    if pipe.mergeable then
      assert mshr.valid & mshr.line = l "merge into a freed MSHR";
      assert !mshr.steered "merge landed after the first beat was steered";
      mshr.target[c] := true;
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
    if owner & others then
      if grant_owed[holder][l] then
        park(c, K_GRANT, pipe.wake);
      elsif snoop.valid then
        park(c, K_SNP, pipe.wake);
      else
        open_snoop(l, false, holder, false);
        park(c, K_LINE, false);
      endif;
    else
      grant_owed[c][l] := true;
      owner := !others;
      presence[c] := true;
      holds[c][l] := true;
      finish(c);
      release_next[l] := true;
    endif;
    return;
  endif;

  -- Miss: an MSHR, the victim way, and entries for the victim
  has_holder := false;
  if way_valid then
    for k: Core do
      if presence[k] then
        has_holder := true;
        holder := k;
      endif;
    endfor;
  endif;
  if mshr.valid then
    park(c, K_MSHR, pipe.wake);
  elsif way_valid & (way_pending | exists k: Core do grant_owed[k][way_line] endexists
                     | line_busy(way_line)) then
    park(c, K_WAY, pipe.wake);
  elsif has_holder & snoop.valid then
    park(c, K_SNP, pipe.wake);
  elsif way_valid & owner & wb.valid then
    park(c, K_WB, pipe.wake);
  else
    if way_valid & owner then
      wb.valid := true;
      wb.line := way_line;
      wb.settled := false;
      wb.has_data := false;
    endif;
    if has_holder then
      open_snoop(way_line, true, holder, true);
    endif;
    way_valid := true;
    way_line := l;
    way_pending := true;
    for k: Core do
      presence[k] := false;
    endfor;
    owner := false;
    mshr.valid := true;
    mshr.line := l;
    for k: Core do
      mshr.target[k] := k = c;
    endfor;
    mshr.mergeable := true;
    mshr.steered := false;
    finish(c);
  endif;
end;

procedure pipe_p5();
begin
  switch pipe.kind
    case O_CORE:
      core_p5();
    case O_INSTALL:
      assert way_valid & way_pending & way_line = pipe.line "install lost its way";
      way_pending := false;
      for k: Core do
        presence[k] := install_target[k];
      endfor;
      owner := install_target[0] != install_target[1];
    case O_SNP_DONE:
      assert way_valid & way_line = pipe.line "snoop completion lost its line";
      owner := false;
  endswitch;
  clear_pipe();
end;

procedure issue(k: OpKind; c: Core; l: Line);
begin
  pipe.valid := true;
  pipe.stage := 1;
  pipe.kind := k;
  pipe.core := c;
  pipe.line := l;
  pipe.ms_hit := false;
  pipe.busy := false;
  pipe.mergeable := false;
  pipe.wake := false;
end;

function parked_on(c: Core; l: Line): boolean;
begin
  return exists k: Core do
    k != c & (slot[k].state = S_PARKED | slot[k].state = S_READY) & slot[k].line = l
  endexists;
end;

function quiet(): boolean;
begin
  return !pipe.valid & !mshr.valid & !r_handshake & !beat_in_r & !install_valid
       & !snoop.valid & !wb.valid & !wat_valid & !free_next & !free_rise
       & (forall c: Core do slot[c].state = S_FREE endforall)
       & (forall c: Core do forall l: Line do !grant_owed[c][l] endforall endforall)
       & (forall l: Line do !release[l] & !release_next[l] endforall);
end;

startstate
begin
  for c: Core do
    for l: Line do
      holds[c][l] := false;
      grant_owed[c][l] := false;
    endfor;
    undefine slot[c];
    slot[c].state := S_FREE;
    presence[c] := false;
    install_target[c] := false;
  endfor;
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
  endfor;
  free_next := false;
  free_rise := false;
  budget := BUDGET;
  idle_toggle := false;
end;

------------------------------------------------------------------------------
-- Environment, between clock edges
------------------------------------------------------------------------------

ruleset c: Core; l: Line; op: ReqOp do
  rule "core request"
    slot[c].state = S_FREE & budget > 0
    & ((op = Q_READ & !holds[c][l]) | (op = Q_EVICT & holds[c][l]))
  ==>
    budget := budget - 1;
    slot[c].state := S_NEW;
    slot[c].op := op;
    slot[c].line := l;
    slot[c].reason := K_LINE;
    slot[c].behind := false;
    if op = Q_EVICT then
      holds[c][l] := false;
    endif;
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
  mshr.valid & mshr.steered & !install_valid
==>
  install_valid := true;
  install_line := mshr.line;
  for k: Core do
    install_target[k] := mshr.target[k];
  endfor;
  undefine mshr;
  mshr.valid := false;
  free_next := true;
endrule;

ruleset c: Core; data: boolean do
  rule "snoop answered"
    snoop.valid & snoop.waiting[c] & (!data | snoop.victim)
  ==>
    snoop.waiting[c] := false;
    if data then
      snoop.has_data := true;
    endif;
    if snoop.victim then
      holds[c][snoop.line] := false;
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

ruleset pick: Core do
  rule "clock"
    !quiet()
  ==>
  var
    issued: boolean;
    l: Line;
  begin
    -- Wake parked slots and the op in flight on releases seen this cycle
    for k: Core do
      if slot[k].state = S_PARKED then
        -- every line shares the one set, so any release wakes a way wait
        if (slot[k].reason != K_ORDER & release[slot[k].line])
           | (slot[k].reason = K_WAY & exists m: Line do release[m] endexists)
           | (free_rise & slot[k].reason != K_LINE & slot[k].reason != K_ORDER) then
          slot[k].state := S_READY;
        endif;
      endif;
    endfor;
    if pipe.valid & WAKE_IN_FLIGHT then
      if exists m: Line do release[m] endexists | free_rise then
        pipe.wake := true;
      endif;
    endif;

    -- Register this clock's pulses for the next cycle
    for m: Line do
      release[m] := release_next[m];
      release_next[m] := false;
    endfor;
    free_rise := free_next;
    free_next := false;

    -- Advance the pipeline, one op in P1..P5 per set
    if pipe.valid then
      switch pipe.stage
        case 1:
          pipe.ms_hit := mshr.valid & mshr.line = pipe.line;
          pipe.busy := line_busy(pipe.line);
          pipe.stage := 2;
        case 4:
          -- P4 reads the registered ms_mergeable of this cycle
          pipe.mergeable := mshr.valid & mshr.line = pipe.line & mshr.mergeable;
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
          grant_owed[k][mshr.line] := true;
          holds[k][mshr.line] := true;
        endif;
      endfor;
      mshr.steered := true;
      beat_in_r := false;
    endif;
    if r_handshake then
      mshr.mergeable := false;
      beat_in_r := true;
      r_handshake := false;
    endif;

    -- Victim results and writebacks
    if snoop.valid & snoop.answered & snoop.victim then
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

    -- Issue one op into P1 when the set is free
    issued := false;
    if !pipe.valid then
      if install_valid then
        issue(O_INSTALL, 0, install_line);
        release_next[install_line] := true;
        install_valid := false;
        issued := true;
      elsif snoop.valid & snoop.answered & !snoop.victim then
        issue(O_SNP_DONE, 0, snoop.line);
        release_next[snoop.line] := true;
        undefine snoop;
        snoop.valid := false;
        free_next := true;
        issued := true;
      endif;
      for n: Core do
        if !issued then
          -- the pick rotates the order so both ages are explored
          if slot[(n + pick) % CORES].state = S_READY then
            issue(O_CORE, (n + pick) % CORES, slot[(n + pick) % CORES].line);
            slot[(n + pick) % CORES].state := S_FLIGHT;
            issued := true;
          endif;
        endif;
      endfor;
      for n: Core do
        if !issued then
          if slot[(n + pick) % CORES].state = S_NEW then
            if parked_on((n + pick) % CORES, slot[(n + pick) % CORES].line) then
              slot[(n + pick) % CORES].behind := true;
              park((n + pick) % CORES, K_ORDER, false);
            else
              issue(O_CORE, (n + pick) % CORES, slot[(n + pick) % CORES].line);
              slot[(n + pick) % CORES].state := S_FLIGHT;
              issued := true;
            endif;
          endif;
        endif;
      endfor;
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
          | (snoop.valid & snoop.victim & snoop.line = l & snoop.waiting[c]))
    endforall
  endforall;

invariant "one owner"
  owner -> (presence[0] != presence[1]);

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
