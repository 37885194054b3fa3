const
  NUM_OPS : 5;

  -- program order
  L1 : 0;
  DV : 1;
  L2 : 2;
  AL : 3;
  A2 : 4;
  DOWN_DEPTH : 3;
  UP_DEPTH : 2;

type
  op_t : 0..NUM_OPS-1;
  op_or_none_t : 0..NUM_OPS;
  slot_t : 0..1;
  mask_t : 0..3;
  down_count_t : 0..DOWN_DEPTH;
  up_count_t : 0..UP_DEPTH;
  issue_count_t : 0..1;

  kind_t : enum { LOAD, DIVIDE, ALU };
  entry_t : enum { E_PENDING, E_LOOKUP, E_WAIT, E_ISSUED, E_GONE, E_KILLED };
  exec_t : enum { X_NONE, X_RUN, X_MISS };
  status_t : enum { S_HIT, S_MISS, S_CONFLICT };
  down_kind_t : enum { D_ISSUE, D_CLEAR, D_CANCEL, D_KILL };
  up_kind_t : enum { U_STATUS, U_FILL, U_DONE };

  op_r : record
    entry : entry_t;
    ready : boolean;
    poison : mask_t;
    port : slot_t;
    wake : boolean;
    wake_poison : mask_t;
    busy_ready : boolean;
    busy_poison : mask_t;
    missed : boolean;
    exec : exec_t;
    exec_poison : mask_t;
    exec_wait : mask_t;
    exec_issue : issue_count_t;
    issued : issue_count_t;
    done : boolean;
    valid : boolean;
    killed : boolean;
  end;

  -- one shadow slot per load port, so slot reuse follows every status
  slot_r : record
    held : boolean;
    op : op_t;
    live : boolean;
  end;

  -- the LSU's record of an issue, kept until its status is sent
  issue_r : record
    valid : boolean;
    op : op_t;
    alive : boolean;
    poison : mask_t;
    wait : mask_t;
    issue : issue_count_t;
  end;

  down_r : record
    kind : down_kind_t;
    op : op_t;
    slot : slot_t;
    mask : mask_t;
    issue : issue_count_t;
  end;

  up_r : record
    kind : up_kind_t;
    op : op_t;
    slot : slot_t;
    status : status_t;
  end;

var
  ops : array [op_t] of op_r;
  slots : array [slot_t] of slot_r;
  issues : array [slot_t] of issue_r;
  down : array [0..DOWN_DEPTH-1] of down_r;
  down_count : down_count_t;
  lsu_up : array [0..UP_DEPTH-1] of up_r;
  lsu_count : up_count_t;
  unit_up : array [0..UP_DEPTH-1] of up_r;
  unit_count : up_count_t;
  next_dispatch : op_or_none_t;
  flushed : boolean;

-- micro-op table

function kind(o : op_t) : kind_t;
begin
  if o = L1 | o = L2 then
    return LOAD;
  elsif o = DV then
    return DIVIDE;
  else
    return ALU;
  endif;
end;

function source(o : op_t) : op_or_none_t;
begin
  switch o
    case L1: return NUM_OPS;
    case DV: return L1;
    case L2: return L1;
    case AL: return L2;
  else
    return AL;
  endswitch;
end;

-- masks

-- rumur reads & and | after a bare name as boolean, hence the (a + 0)

function overlaps(a : mask_t; b : mask_t) : boolean;
begin
  return ((a + 0) & b) != 0;
end;

function without(a : mask_t; b : mask_t) : mask_t;
begin
  return (a + 0) & (3 - b);
end;

function bit(s : slot_t) : mask_t;
begin
  return 1 << s;
end;

-- channels

procedure send_down(k : down_kind_t; o : op_or_none_t; m : mask_t);
begin
  assert down_count < DOWN_DEPTH "engine to unit channel overflow";
  down[down_count].kind := k;
  if o != NUM_OPS then
    down[down_count].op := o;
  endif;
  down[down_count].mask := m;
  down_count := down_count + 1;
end;

procedure pop_down();
begin
  for i := 0 to DOWN_DEPTH - 2 do
    down[i] := down[i + 1];
  endfor;
  undefine down[DOWN_DEPTH - 1];
  down_count := down_count - 1;
end;

procedure send_lsu(k : up_kind_t; o : op_t; s : slot_t; st : status_t);
begin
  assert lsu_count < UP_DEPTH "LSU channel overflow";
  lsu_up[lsu_count].kind := k;
  lsu_up[lsu_count].op := o;
  if k = U_STATUS then
    lsu_up[lsu_count].slot := s;
    lsu_up[lsu_count].status := st;
  endif;
  lsu_count := lsu_count + 1;
end;

procedure pop_lsu();
begin
  for i := 0 to UP_DEPTH - 2 do
    lsu_up[i] := lsu_up[i + 1];
  endfor;
  undefine lsu_up[UP_DEPTH - 1];
  lsu_count := lsu_count - 1;
end;

procedure send_unit(o : op_t);
begin
  assert unit_count < UP_DEPTH "unit channel overflow";
  unit_up[unit_count].kind := U_DONE;
  unit_up[unit_count].op := o;
  unit_count := unit_count + 1;
end;

procedure pop_unit();
begin
  for i := 0 to UP_DEPTH - 2 do
    unit_up[i] := unit_up[i + 1];
  endfor;
  undefine unit_up[UP_DEPTH - 1];
  unit_count := unit_count - 1;
end;

-- engine tables

function in_scheduler(o : op_t) : boolean;
begin
  return ops[o].entry = E_LOOKUP | ops[o].entry = E_WAIT | ops[o].entry = E_ISSUED;
end;

procedure tidy(o : op_t);
begin
  if !in_scheduler(o) then
    undefine ops[o].ready;
    undefine ops[o].poison;
    undefine ops[o].port;
  elsif source(o) = NUM_OPS then
    undefine ops[o].ready;
    undefine ops[o].poison;
  elsif !ops[o].ready then
    undefine ops[o].poison;
  endif;
  if !ops[o].busy_ready then
    undefine ops[o].busy_poison;
  endif;
  if !ops[o].wake then
    undefine ops[o].wake_poison;
  endif;
  if ops[o].exec = X_NONE then
    undefine ops[o].exec_poison;
    undefine ops[o].exec_wait;
    undefine ops[o].exec_issue;
  endif;
  if ops[o].killed then
    ops[o].done := false;
    ops[o].valid := false;
    ops[o].missed := false;
    ops[o].issued := 0;
    ops[o].busy_ready := false;
    undefine ops[o].busy_poison;
  endif;
end;

procedure release();
begin
  for o : op_t do
    if ops[o].entry = E_ISSUED & kind(o) != LOAD
       & (source(o) = NUM_OPS | (ops[o].ready & ops[o].poison = 0)) then
      ops[o].entry := E_GONE;
    endif;
    tidy(o);
  endfor;
end;

procedure complete(o : op_t);
var
  src : op_or_none_t;
begin
  assert !ops[o].done "micro-op completes twice";
  src := source(o);
  if src != NUM_OPS then
    assert ops[src].done "micro-op completes before its producer";
  endif;
  ops[o].done := true;
end;

-- a hit clear or a cancel reaches every entry, lookup, register and wakeup
procedure resolve(clears : mask_t; cancels : mask_t);
begin
  for o : op_t do
    if in_scheduler(o) & source(o) != NUM_OPS then
      if ops[o].ready then
        if overlaps(ops[o].poison, cancels) then
          ops[o].ready := false;
          if ops[o].entry = E_ISSUED then
            ops[o].entry := E_WAIT;
            ops[o].busy_ready := false;
            for s : slot_t do
              if slots[s].held then
                if slots[s].op = o then
                  slots[s].live := false;
                endif;
              endif;
            endfor;
          endif;
        else
          ops[o].poison := without(ops[o].poison, clears);
        endif;
      endif;
    endif;
    if ops[o].busy_ready then
      if overlaps(ops[o].busy_poison, cancels) then
        ops[o].busy_ready := false;
      else
        ops[o].busy_poison := without(ops[o].busy_poison, clears);
      endif;
    endif;
    if ops[o].wake then
      if overlaps(ops[o].wake_poison, cancels) then
        ops[o].wake := false;
      else
        ops[o].wake_poison := without(ops[o].wake_poison, clears);
      endif;
    endif;
  endfor;
end;

procedure wake_consumers(p : op_t; m : mask_t);
begin
  ops[p].busy_ready := true;
  ops[p].busy_poison := m;
  for o : op_t do
    if in_scheduler(o) & source(o) = p then
      if !ops[o].ready then
        ops[o].ready := true;
        ops[o].poison := m;
      endif;
    endif;
  endfor;
end;

function live_slots() : mask_t;
var
  m : mask_t;
begin
  m := 0;
  for s : slot_t do
    if slots[s].held then
      if slots[s].live then
        m := (m + 0) | (1 << s);
      endif;
    endif;
  endfor;
  return m;
end;

function drained() : boolean;
begin
  return (forall o : op_t do
            (ops[o].done | ops[o].killed)
            & (ops[o].entry = E_GONE | ops[o].entry = E_KILLED)
            & ops[o].exec = X_NONE & !ops[o].wake
          endforall)
         & (forall s : slot_t do !slots[s].held & !issues[s].valid endforall)
         & down_count = 0 & lsu_count = 0 & unit_count = 0;
end;

startstate
begin
  for o : op_t do
    ops[o].entry := E_PENDING;
    ops[o].wake := false;
    ops[o].busy_ready := false;
    ops[o].missed := false;
    ops[o].exec := X_NONE;
    ops[o].done := false;
    ops[o].valid := false;
    ops[o].killed := false;
    ops[o].issued := 0;
    tidy(o);
  endfor;
  for s : slot_t do
    slots[s].held := false;
    undefine slots[s].op;
    undefine slots[s].live;
    issues[s].valid := false;
    undefine issues[s].op;
    undefine issues[s].alive;
    undefine issues[s].poison;
    undefine issues[s].wait;
    undefine issues[s].issue;
  endfor;
  undefine down;
  down_count := 0;
  undefine lsu_up;
  lsu_count := 0;
  undefine unit_up;
  unit_count := 0;
  next_dispatch := 0;
  flushed := false;
end;

-- engine dispatch looks the source up, then writes the entry. A wakeup, clear
-- or cancel between the two reaches the lookup as it would reach an entry.

ruleset port : slot_t do
  rule "engine lookup"
    next_dispatch != NUM_OPS & (port = 0 | kind(next_dispatch) = LOAD)
  ==>
  var
    o : op_t;
    src : op_or_none_t;
  begin
    o := next_dispatch;
    ops[o].entry := E_LOOKUP;
    if kind(o) = LOAD then
      ops[o].port := port;
    endif;
    src := source(o);
    if src != NUM_OPS then
      ops[o].ready := ops[src].busy_ready;
      if ops[o].ready then
        ops[o].poison := ops[src].busy_poison;
      endif;
    endif;
    if next_dispatch = NUM_OPS - 1 then
      next_dispatch := NUM_OPS;
    elsif ops[next_dispatch + 1].killed then
      next_dispatch := NUM_OPS;
    else
      next_dispatch := next_dispatch + 1;
    endif;
    tidy(o);
  endrule;
endruleset;

ruleset o : op_t do
  rule "engine write entry"
    ops[o].entry = E_LOOKUP
  ==>
  begin
    ops[o].entry := E_WAIT;
  endrule;

  rule "engine select"
    ops[o].entry = E_WAIT
    & (source(o) = NUM_OPS | ops[o].ready)
    & (kind(o) != LOAD | !slots[ops[o].port].held)
    & down_count < DOWN_DEPTH
  ==>
  var
    poison : mask_t;
  begin
    if source(o) = NUM_OPS then
      poison := 0;
    else
      poison := ops[o].poison;
    endif;
    ops[o].entry := E_ISSUED;
    ops[o].issued := (ops[o].issued + 1) % 2;
    send_down(D_ISSUE, o, poison);
    down[down_count - 1].issue := ops[o].issued;
    switch kind(o)
      case LOAD:
        down[down_count - 1].slot := ops[o].port;
        slots[ops[o].port].held := true;
        slots[ops[o].port].op := o;
        slots[ops[o].port].live := true;
        ops[o].wake := true;
        ops[o].wake_poison := (poison + 0) | bit(ops[o].port);
      case ALU:
        ops[o].wake := true;
        ops[o].wake_poison := poison;
    endswitch;
    release();
  endrule;

  rule "engine wakeup"
    ops[o].wake
  ==>
  begin
    wake_consumers(o, ops[o].wake_poison);
    ops[o].wake := false;
    release();
  endrule;
endruleset;

ruleset boundary : op_t do
  rule "engine flush"
    !flushed & down_count < DOWN_DEPTH
  ==>
  begin
    for o : op_t do
      if o >= boundary & !ops[o].killed then
        ops[o].killed := true;
        ops[o].entry := E_KILLED;
        ops[o].wake := false;
      endif;
    endfor;
    for s : slot_t do
      if slots[s].held then
        if ops[slots[s].op].killed then
          slots[s].live := false;
        endif;
      endif;
    endfor;
    if next_dispatch != NUM_OPS then
      if ops[next_dispatch].killed then
        next_dispatch := NUM_OPS;
      endif;
    endif;
    send_down(D_KILL, boundary, 0);
    flushed := true;
    release();
  endrule;
endruleset;

-- engine status handling, where the delay line frees the slot whatever the status says

rule "engine status"
  lsu_count > 0 & lsu_up[0].kind = U_STATUS & down_count < DOWN_DEPTH
  & !ops[lsu_up[0].op].wake
==>
var
  o : op_t;
  s : slot_t;
begin
  o := lsu_up[0].op;
  s := lsu_up[0].slot;
  assert slots[s].held & slots[s].op = o "status for a slot that holds no such load";
  if slots[s].live & !ops[o].killed then
    assert ops[o].entry = E_ISSUED "status of a live issue whose entry is not issued";
    switch lsu_up[0].status
      case S_HIT:
        resolve(bit(s), 0);
        send_down(D_CLEAR, NUM_OPS, bit(s));
        ops[o].entry := E_GONE;
        complete(o);
      case S_MISS:
        resolve(0, bit(s));
        send_down(D_CANCEL, NUM_OPS, bit(s));
        ops[o].entry := E_GONE;
        ops[o].missed := true;
        ops[o].busy_ready := false;
      case S_CONFLICT:
        resolve(0, bit(s));
        send_down(D_CANCEL, NUM_OPS, bit(s));
        ops[o].entry := E_WAIT;
        ops[o].busy_ready := false;
    endswitch;
  endif;
  slots[s].held := false;
  undefine slots[s].op;
  undefine slots[s].live;
  pop_lsu();
  release();
end;

rule "engine fill"
  lsu_count > 0 & lsu_up[0].kind = U_FILL
==>
var
  o : op_t;
begin
  o := lsu_up[0].op;
  if !ops[o].killed then
    assert ops[o].missed & ops[o].entry = E_GONE "fill for a load that did not miss";
    complete(o);
    ops[o].missed := false;
    wake_consumers(o, 0);
  endif;
  pop_lsu();
  release();
end;

rule "engine completion"
  unit_count > 0
==>
var
  o : op_t;
begin
  o := unit_up[0].op;
  if !ops[o].killed then
    assert ops[o].entry = E_ISSUED | ops[o].entry = E_GONE "completion of a micro-op that is not issued";
    complete(o);
    if kind(o) = DIVIDE then
      wake_consumers(o, 0);
    endif;
  endif;
  pop_unit();
  release();
end;

-- units take the engine's messages in order

rule "unit receive"
  down_count > 0
==>
var
  o : op_t;
  s : slot_t;
  m : mask_t;
begin
  m := down[0].mask;
  switch down[0].kind
    case D_ISSUE:
      o := down[0].op;
      if kind(o) = LOAD then
        s := down[0].slot;
        assert !issues[s].valid "load issued on a port whose slot is still in the LSU";
        issues[s].valid := true;
        issues[s].op := o;
        issues[s].alive := true;
        issues[s].poison := m;
        issues[s].wait := m;
        issues[s].issue := down[0].issue;
      else
        assert ops[o].exec = X_NONE "micro-op issued while its previous issue is in flight";
        ops[o].exec := X_RUN;
        ops[o].exec_poison := m;
        ops[o].exec_wait := m;
        ops[o].exec_issue := down[0].issue;
      endif;
    case D_CLEAR:
      for i : op_t do
        if ops[i].exec != X_NONE then
          ops[i].exec_poison := without(ops[i].exec_poison, m);
          ops[i].exec_wait := without(ops[i].exec_wait, m);
        endif;
      endfor;
      for s : slot_t do
        if issues[s].valid & issues[s].alive then
          issues[s].poison := without(issues[s].poison, m);
          issues[s].wait := without(issues[s].wait, m);
        endif;
      endfor;
    case D_CANCEL:
      for i : op_t do
        if ops[i].exec != X_NONE then
          if overlaps(ops[i].exec_poison, m) then
            assert ops[i].exec_issue != ops[i].issued | ops[i].entry != E_GONE | ops[i].killed
              "cancel drops a micro-op that has no entry left";
            ops[i].exec := X_NONE;
          else
            ops[i].exec_wait := without(ops[i].exec_wait, m);
          endif;
        endif;
      endfor;
      for s : slot_t do
        if issues[s].valid & issues[s].alive then
          if overlaps(issues[s].poison, m) then
            issues[s].alive := false;
            undefine issues[s].poison;
            undefine issues[s].wait;
            undefine issues[s].issue;
          else
            issues[s].wait := without(issues[s].wait, m);
          endif;
        endif;
      endfor;
    case D_KILL:
      for i : op_t do
        if i >= down[0].op then
          ops[i].exec := X_NONE;
        endif;
      endfor;
      for s : slot_t do
        if issues[s].valid & issues[s].alive then
          if issues[s].op >= down[0].op then
            issues[s].alive := false;
            undefine issues[s].poison;
            undefine issues[s].wait;
            undefine issues[s].issue;
          endif;
        endif;
      endfor;
  endswitch;
  pop_down();
  for i : op_t do
    tidy(i);
  endfor;
end;

-- A micro-op runs once every bit it carries has been resolved and an alu
-- producer issued ahead of it has run. This stands for the fixed latencies
-- that order them on the ports.

function producer_running(o : op_t) : boolean;
var
  src : op_or_none_t;
begin
  src := source(o);
  return src != NUM_OPS & kind(src) = ALU & ops[src].exec = X_RUN;
end;

ruleset o : op_t do
  rule "unit complete"
    ops[o].exec = X_RUN & ops[o].exec_wait = 0 & !producer_running(o)
    & unit_count < UP_DEPTH
  ==>
  var
    src : op_or_none_t;
  begin
    src := source(o);
    if src != NUM_OPS & !ops[o].killed then
      assert ops[src].valid "operand read before its producer's data is valid";
    endif;
    if !ops[o].killed then
      ops[o].valid := true;
    endif;
    ops[o].exec := X_NONE;
    send_unit(o);
    tidy(o);
  endrule;

  rule "unit fill"
    ops[o].exec = X_MISS & ops[o].exec_wait = 0 & lsu_count < UP_DEPTH
  ==>
  begin
    if !ops[o].killed then
      ops[o].valid := true;
    endif;
    ops[o].exec := X_NONE;
    send_lsu(U_FILL, o, 0, S_HIT);
    tidy(o);
  endrule;
endruleset;

-- The LSU sends exactly one status per issue, also for a dropped issue, whose
-- outcome the engine ignores and is therefore fixed.

ruleset s : slot_t; st : status_t do
  rule "LSU status"
    issues[s].valid & (!issues[s].alive | issues[s].wait = 0) & lsu_count < UP_DEPTH
    & (issues[s].alive | st = S_HIT)
  ==>
  var
    o : op_t;
    src : op_or_none_t;
  begin
    o := issues[s].op;
    if issues[s].alive then
      src := source(o);
      if src != NUM_OPS & !ops[o].killed then
        assert ops[src].valid "operand read before its producer's data is valid";
      endif;
      switch st
        case S_HIT:
          if !ops[o].killed then
            ops[o].valid := true;
          endif;
        case S_MISS:
          assert ops[o].exec = X_NONE "second miss of one load in flight";
          ops[o].exec := X_MISS;
          ops[o].exec_poison := issues[s].poison;
          ops[o].exec_wait := issues[s].wait;
          ops[o].exec_issue := issues[s].issue;
      endswitch;
    endif;
    send_lsu(U_STATUS, o, s, st);
    issues[s].valid := false;
    undefine issues[s].op;
    undefine issues[s].alive;
    undefine issues[s].poison;
    undefine issues[s].wait;
    undefine issues[s].issue;
    tidy(o);
  endrule;
endruleset;

invariant "data valid once complete"
  forall o : op_t do
    ops[o].done & !ops[o].killed -> ops[o].valid
  endforall;

invariant "poison names only live shadow slots"
  forall o : op_t do
    (in_scheduler(o) & source(o) != NUM_OPS & ops[o].ready -> !overlaps(ops[o].poison, 3 - live_slots()))
    & (ops[o].busy_ready -> !overlaps(ops[o].busy_poison, 3 - live_slots()))
    & (ops[o].wake -> !overlaps(ops[o].wake_poison, 3 - live_slots()))
  endforall;

liveness "every micro-op completes or is flushed and the engine drains"
  drained();
