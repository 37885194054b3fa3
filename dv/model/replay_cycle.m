const
  NUM_OPS : 6;
  NUM_SLOTS : 10;

  -- thread 0 in program order, then the thread 1 load
  L1 : 0;
  DV : 1;
  L2 : 2;
  AL : 3;
  A2 : 4;
  L3 : 5;
  PORT_ALU : 0;
  PORT_DIV : 2;
  PORT_LOAD : 3;

type
  op_t : 0..NUM_OPS-1;
  op_or_none_t : 0..NUM_OPS;
  slot_t : 0..NUM_SLOTS-1;
  phase_t : 0..4;
  load_port_t : 0..1;
  port_t : 0..4;
  stage_t : 1..4;
  mask_t : 0..1023;

  kind_t : enum { LOAD, DIVIDE, ALU };
  entry_t : enum { E_PENDING, E_WAIT, E_ISSUED, E_GONE, E_KILLED };
  exec_t : enum { X_NONE, X_PORT, X_DIV, X_MISS };
  status_t : enum { S_HIT, S_MISS, S_CONFLICT };

  op_r : record
    entry : entry_t;
    ready : boolean;
    poison : mask_t;
    port : load_port_t;
    wake_age : 0..3;
    wake_poison : mask_t;
    busy_ready : boolean;
    busy_poison : mask_t;
    exec : exec_t;
    exec_poison : mask_t;
    done : boolean;
    valid : boolean;
    killed : boolean;
  end;

  slot_r : record
    held : boolean;
    op : op_t;
    live : boolean;
  end;

  pipe_r : record
    valid : boolean;
    op : op_t;
    alive : boolean;
    poison : mask_t;
  end;

var
  ops : array [op_t] of op_r;
  slots : array [slot_t] of slot_r;
  status_pipe : array [load_port_t] of array [stage_t] of pipe_r;
  spec_cancel : mask_t;
  spec_clear : mask_t;
  phase : phase_t;
  next_dispatch : op_or_none_t;
  other_request : 0..2;
  flush_request : op_or_none_t;
  flushed : boolean;

-- micro-op table

function kind(o : op_t) : kind_t;
begin
  if o = L1 | o = L2 | o = L3 then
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
    case A2: return AL;
  else
    return NUM_OPS;
  endswitch;
end;

function port_of(o : op_t) : port_t;
begin
  switch kind(o)
    case LOAD: return PORT_LOAD + ops[o].port;
    case DIVIDE: return PORT_DIV;
  else
    return PORT_ALU;
  endswitch;
end;

function fill_load(choice : 1..3) : op_t;
begin
  switch choice
    case 1: return L1;
    case 2: return L2;
  else
    return L3;
  endswitch;
end;

-- a boundary up to A2 flushes thread 0 from that micro-op on, L3 flushes thread 1
function flushes(boundary : op_or_none_t; o : op_t) : boolean;
begin
  if boundary = L3 then
    return o = L3;
  else
    return boundary != NUM_OPS & o != L3 & o >= boundary;
  endif;
end;

-- masks

-- rumur reads & and | after a bare name as boolean, hence the (a + 0)

function overlaps(a : mask_t; b : mask_t) : boolean;
begin
  return ((a + 0) & b) != 0;
end;

function is_empty(a : mask_t) : boolean;
begin
  return a = 0;
end;

procedure clear_bits(var a : mask_t; b : mask_t);
begin
  a := (a + 0) & (1023 - b);
end;

procedure set_bit(var a : mask_t; s : slot_t);
begin
  a := (a + 0) | (1 << s);
end;

procedure zero(var a : mask_t);
begin
  a := 0;
end;

function waiting_or_issued(o : op_t) : boolean;
begin
  return ops[o].entry = E_WAIT | ops[o].entry = E_ISSUED;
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
            & ops[o].exec = X_NONE
          endforall)
         & (forall p : load_port_t do
              forall k : stage_t do !status_pipe[p][k].valid endforall
            endforall)
         & (forall s : slot_t do !slots[s].held endforall);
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

procedure cycle(status : array [load_port_t] of status_t;
                divide_done : boolean;
                fill : op_or_none_t;
                dispatch : boolean;
                dispatch_port : load_port_t;
                other_dispatch : boolean;
                other_port : load_port_t;
                boundary : op_or_none_t);
var
  kill : array [op_t] of boolean;
  clears : mask_t;
  cancels : mask_t;
  select_poison : array [op_t] of mask_t;
  divide_busy : boolean;
  selected : array [op_t] of boolean;
  port_taken : array [port_t] of boolean;
  cancelled : array [op_t] of boolean;
  broadcast : array [op_t] of boolean;
  broadcast_poison : array [op_t] of mask_t;
  alu_done : array [op_t] of boolean;
  late_done : array [op_t] of boolean;
  own_status : array [op_t] of boolean;
  own_result : array [op_t] of status_t;
  src : op_or_none_t;
  o : op_t;
  idx : slot_t;
  lane : load_port_t;
  live : boolean;
  poison : mask_t;
begin
  zero(clears);
  zero(cancels);
  for i : op_t do
    kill[i] := flushes(boundary, i) & !ops[i].killed;
    selected[i] := false;
    cancelled[i] := false;
    broadcast[i] := false;
    alu_done[i] := false;
    late_done[i] := false;
    own_status[i] := false;
    undefine own_result[i];
    undefine broadcast_poison[i];
  endfor;

  -- select from the flops, oldest ready first on each port
  for q : port_t do
    port_taken[q] := false;
  endfor;
  for i : op_t do
    undefine select_poison[i];
    if ops[i].entry = E_WAIT
       & (source(i) = NUM_OPS | ops[i].ready)
       & !port_taken[port_of(i)] then
      selected[i] := true;
      port_taken[port_of(i)] := true;
      if source(i) = NUM_OPS then
        zero(select_poison[i]);
      else
        select_poison[i] := ops[i].poison;
      endif;
    endif;
  endfor;
  divide_busy := ops[DV].exec = X_DIV;

  -- execution units apply last cycle's registered cancel and clear
  for i : op_t do
    if ops[i].exec != X_NONE then
      if overlaps(ops[i].exec_poison, spec_cancel) then
        assert ops[i].entry != E_GONE | ops[i].killed
          "cancel drops a micro-op that has no entry left";
        ops[i].exec := X_NONE;
        undefine ops[i].exec_poison;
      else
        clear_bits(ops[i].exec_poison, spec_clear);
      endif;
    endif;
  endfor;
  for p : load_port_t do
    for k : stage_t do
      if status_pipe[p][k].valid & status_pipe[p][k].alive then
        o := status_pipe[p][k].op;
        if overlaps(status_pipe[p][k].poison, spec_cancel) then
          assert ops[o].entry != E_GONE | ops[o].killed
            "cancel drops a load that has no entry left";
          status_pipe[p][k].alive := false;
          undefine status_pipe[p][k].poison;
        else
          clear_bits(status_pipe[p][k].poison, spec_clear);
        endif;
      endif;
    endfor;
  endfor;

  -- issue port: operand read and execution
  for i : op_t do
    if ops[i].exec = X_PORT then
      src := source(i);
      if src != NUM_OPS & !kill[i] then
        assert ops[src].valid "operand read before its producer's data is valid";
      endif;
      switch kind(i)
        case ALU:
          ops[i].exec := X_NONE;
          undefine ops[i].exec_poison;
          alu_done[i] := true;
        case DIVIDE:
          ops[i].exec := X_DIV;
      endswitch;
    endif;
  endfor;
  for p : load_port_t do
    if status_pipe[p][1].valid & status_pipe[p][1].alive then
      o := status_pipe[p][1].op;
      src := source(o);
      if src != NUM_OPS & !kill[o] then
        assert ops[src].valid "operand read before its producer's data is valid";
      endif;
    endif;
  endfor;

  -- late completions
  if divide_done & divide_busy & ops[DV].exec = X_DIV then
    ops[DV].exec := X_NONE;
    undefine ops[DV].exec_poison;
    late_done[DV] := true;
  endif;
  if fill != NUM_OPS then
    if ops[fill].exec = X_MISS then
      ops[fill].exec := X_NONE;
      undefine ops[fill].exec_poison;
      late_done[fill] := true;
    endif;
  endif;

  -- LSU status for loads selected four cycles ago
  for p : load_port_t do
    if status_pipe[p][4].valid then
      o := status_pipe[p][4].op;
      idx := 5 * p + (phase + 1) % 5;
      assert slots[idx].held & slots[idx].op = o "shadow slot and LSU status disagree";
      live := slots[idx].live & !kill[o];
      if live then
        assert status_pipe[p][4].alive "status of a live issue that the units dropped";
      endif;
      if status_pipe[p][4].alive then
        switch status[p]
          case S_HIT:
            if !kill[o] then
              ops[o].valid := true;
            endif;
          case S_MISS:
            assert ops[o].exec = X_NONE "second miss of one load in flight";
            ops[o].exec := X_MISS;
            ops[o].exec_poison := status_pipe[p][4].poison;
        endswitch;
      endif;
      if live then
        own_status[o] := true;
        own_result[o] := status[p];
        if status[p] = S_HIT then
          set_bit(clears, idx);
          complete(o);
        else
          set_bit(cancels, idx);
        endif;
      endif;
    endif;
  endfor;

  -- completions reported to the engine (dropped for micro-ops killed this cycle)
  for i : op_t do
    if alu_done[i] & !kill[i] then
      ops[i].valid := true;
      complete(i);
    endif;
    if late_done[i] & !kill[i] then
      ops[i].valid := true;
      complete(i);
      broadcast[i] := true;
      zero(broadcast_poison[i]);
    endif;
  endfor;

  -- scheduled broadcasts: alu at select, loads from the delay line
  for i : op_t do
    if selected[i] & kind(i) = ALU then
      assert !broadcast[i] "two broadcasts of one tag";
      broadcast[i] := true;
      broadcast_poison[i] := select_poison[i];
    endif;
    if ops[i].wake_age = 3 then
      assert !broadcast[i] "two broadcasts of one tag";
      broadcast[i] := true;
      broadcast_poison[i] := ops[i].wake_poison;
    endif;
  endfor;

  -- this cycle's clears and cancels on every broadcast
  for i : op_t do
    if broadcast[i] then
      if overlaps(broadcast_poison[i], cancels) then
        broadcast[i] := false;
        undefine broadcast_poison[i];
      else
        clear_bits(broadcast_poison[i], clears);
      endif;
    endif;
  endfor;

  -- scheduler entries
  for i : op_t do
    src := source(i);
    if kill[i] then
      ops[i].killed := true;
      ops[i].entry := E_KILLED;
    elsif waiting_or_issued(i) then
      if src != NUM_OPS & ops[i].ready then
        if overlaps(ops[i].poison, cancels) then
          ops[i].ready := false;
          undefine ops[i].poison;
          if ops[i].entry = E_ISSUED | selected[i] then
            cancelled[i] := true;
          endif;
        else
          clear_bits(ops[i].poison, clears);
        endif;
      endif;

      if cancelled[i] then
        ops[i].entry := E_WAIT;
      elsif selected[i] then
        ops[i].entry := E_ISSUED;
      endif;

      if src != NUM_OPS & !ops[i].ready then
        if broadcast[src] then
          ops[i].ready := true;
          ops[i].poison := broadcast_poison[src];
        endif;
      endif;

      if own_status[i] then
        assert src = NUM_OPS | is_empty(ops[i].poison) "load status while its sources are speculative";
        if own_result[i] = S_CONFLICT then
          ops[i].entry := E_WAIT;
        else
          ops[i].entry := E_GONE;
        endif;
      endif;

      if ops[i].entry = E_ISSUED & kind(i) != LOAD
         & (src = NUM_OPS | (ops[i].ready & is_empty(ops[i].poison))) then
        ops[i].entry := E_GONE;
      endif;
    endif;
  endfor;

  -- busy table
  for i : op_t do
    if ops[i].busy_ready then
      if overlaps(ops[i].busy_poison, cancels) then
        ops[i].busy_ready := false;
        undefine ops[i].busy_poison;
      else
        clear_bits(ops[i].busy_poison, clears);
      endif;
    endif;
    if cancelled[i] | (own_status[i] & own_result[i] != S_HIT) then
      ops[i].busy_ready := false;
      undefine ops[i].busy_poison;
    endif;
    if broadcast[i] then
      ops[i].busy_ready := true;
      ops[i].busy_poison := broadcast_poison[i];
    endif;
  endfor;

  -- load delay lines
  for i : op_t do
    if ops[i].wake_age != 0 then
      if ops[i].wake_age = 3 | kill[i] | overlaps(ops[i].wake_poison, cancels) then
        ops[i].wake_age := 0;
        undefine ops[i].wake_poison;
      else
        clear_bits(ops[i].wake_poison, clears);
        ops[i].wake_age := ops[i].wake_age + 1;
      endif;
    endif;
    if selected[i] & kind(i) = LOAD & !kill[i] then
      assert ops[i].wake_age = 0 "load selected with a wakeup still in its delay line";
      poison := select_poison[i];
      set_bit(poison, 5 * ops[i].port + phase);
      if !overlaps(poison, cancels) then
        clear_bits(poison, clears);
        ops[i].wake_age := 1;
        ops[i].wake_poison := poison;
      endif;
    endif;
  endfor;

  -- shadow slots: the delay line frees the slot of S+4 whatever the status
  for p : load_port_t do
    idx := 5 * p + (phase + 1) % 5;
    if status_pipe[p][4].valid then
      slots[idx].held := false;
      undefine slots[idx].op;
      undefine slots[idx].live;
    endif;
  endfor;
  for s : slot_t do
    if slots[s].held then
      if slots[s].live & (kill[slots[s].op] | cancelled[slots[s].op]) then
        slots[s].live := false;
      endif;
    endif;
  endfor;
  for i : op_t do
    if selected[i] & kind(i) = LOAD then
      idx := 5 * ops[i].port + phase;
      assert !slots[idx].held "shadow slot still held when its cycle comes round";
      slots[idx].held := true;
      slots[idx].op := i;
      slots[idx].live := !cancelled[i] & !kill[i];
    endif;
  endfor;

  -- issue bundles leave for the units, loads through the LSU pipe
  for p : load_port_t do
    for k := 4 to 2 by -1 do
      status_pipe[p][k] := status_pipe[p][k - 1];
    endfor;
    status_pipe[p][1].valid := false;
    undefine status_pipe[p][1].op;
    undefine status_pipe[p][1].alive;
    undefine status_pipe[p][1].poison;
  endfor;
  for i : op_t do
    if selected[i] then
      assert ops[i].exec = X_NONE | ops[i].killed "micro-op issued while its previous issue is in flight";
      assert !(exists p : load_port_t do exists k : stage_t do
                 status_pipe[p][k].valid & status_pipe[p][k].op = i & status_pipe[p][k].alive
               endexists endexists)
        "load issued while its previous issue is in flight";
      poison := select_poison[i];
      if kind(i) = LOAD then
        lane := ops[i].port;
        status_pipe[lane][1].valid := true;
        status_pipe[lane][1].op := i;
        status_pipe[lane][1].alive := !kill[i];
        if !kill[i] then
          status_pipe[lane][1].poison := poison;
        endif;
      elsif !kill[i] then
        ops[i].exec := X_PORT;
        ops[i].exec_poison := poison;
      endif;
    endif;
  endfor;

  -- dispatch: ready lookup with same-cycle bypass, clears and cancels
  if dispatch then
    o := next_dispatch;
    if !kill[o] then
      ops[o].entry := E_WAIT;
      if kind(o) = LOAD then
        ops[o].port := dispatch_port;
      endif;
      src := source(o);
      if src != NUM_OPS then
        ops[o].ready := ops[src].busy_ready;
        if ops[o].ready then
          ops[o].poison := ops[src].busy_poison;
        endif;
      endif;
    endif;
    if next_dispatch = A2 then
      next_dispatch := NUM_OPS;
    else
      next_dispatch := next_dispatch + 1;
    endif;
  endif;
  if other_dispatch & !kill[L3] then
    ops[L3].entry := E_WAIT;
    ops[L3].port := other_port;
  endif;

  -- killed micro-ops leave the units and the scheduler
  for p : load_port_t do
    for k : stage_t do
      if status_pipe[p][k].valid then
        if ops[status_pipe[p][k].op].killed & status_pipe[p][k].alive then
          status_pipe[p][k].alive := false;
          undefine status_pipe[p][k].poison;
        endif;
      endif;
    endfor;
  endfor;
  for i : op_t do
    if ops[i].killed then
      ops[i].exec := X_NONE;
      undefine ops[i].exec_poison;
      ops[i].wake_age := 0;
      undefine ops[i].wake_poison;
    endif;
  endfor;
  if next_dispatch != NUM_OPS then
    if ops[next_dispatch].killed then
      next_dispatch := NUM_OPS;
    endif;
  endif;

  -- idle fields
  for i : op_t do
    if !waiting_or_issued(i) then
      undefine ops[i].ready;
      undefine ops[i].poison;
      undefine ops[i].port;
    endif;
    if ops[i].killed then
      ops[i].done := false;
      ops[i].valid := false;
      ops[i].busy_ready := false;
    endif;
    if !ops[i].busy_ready then
      undefine ops[i].busy_poison;
    endif;
  endfor;

  spec_cancel := cancels;
  spec_clear := clears;
  phase := (phase + 1) % 5;
  flushed := flushed | boundary != NUM_OPS;
end;

startstate
begin
  for i : op_t do
    ops[i].entry := E_PENDING;
    undefine ops[i].ready;
    undefine ops[i].poison;
    undefine ops[i].port;
    ops[i].wake_age := 0;
    undefine ops[i].wake_poison;
    ops[i].busy_ready := false;
    undefine ops[i].busy_poison;
    ops[i].exec := X_NONE;
    undefine ops[i].exec_poison;
    ops[i].done := false;
    ops[i].valid := false;
    ops[i].killed := false;
  endfor;
  for s : slot_t do
    slots[s].held := false;
    undefine slots[s].op;
    undefine slots[s].live;
  endfor;
  for p : load_port_t do
    for k : stage_t do
      status_pipe[p][k].valid := false;
      undefine status_pipe[p][k].op;
      undefine status_pipe[p][k].alive;
      undefine status_pipe[p][k].poison;
    endfor;
  endfor;
  zero(spec_cancel);
  zero(spec_clear);
  phase := 0;
  next_dispatch := 0;
  other_request := 0;
  flush_request := NUM_OPS;
  flushed := false;
end;

-- Flush and thread 1 dispatch are latched ahead of the clock that applies
-- them, to keep the number of clock rule instances small.
ruleset boundary : op_t do
  rule "flush"
    !flushed & flush_request = NUM_OPS & !drained()
  ==>
  begin
    flush_request := boundary;
  endrule;
endruleset;

ruleset choice : 1..2 do
  rule "dispatch thread 1"
    other_request = 0 & ops[L3].entry = E_PENDING
  ==>
  begin
    other_request := choice;
  endrule;
endruleset;

-- One rule per clock, with the inputs of that cycle as parameters. A dispatch
-- choice of 0 is no dispatch, and 1 and 2 bind a load to P3 or P4. A fill
-- choice of 0 is no fill, and 1 to 3 fill L1, L2 or L3.
ruleset status3 : status_t; status4 : status_t; divide_done : boolean;
        fill_choice : 0..3; dispatch_choice : 0..2 do
  rule "clock"
    (status3 = S_HIT | status_pipe[0][4].valid)
    & (status4 = S_HIT | status_pipe[1][4].valid)
    & (!divide_done | ops[DV].exec = X_DIV)
    & (fill_choice = 0 | ops[fill_load(fill_choice)].exec = X_MISS)
    & (dispatch_choice = 0 | next_dispatch != NUM_OPS)
    & (dispatch_choice < 2 | kind(next_dispatch) = LOAD)
    & !drained()
  ==>
  var
    status : array [load_port_t] of status_t;
    fill : op_or_none_t;
  begin
    status[0] := status3;
    status[1] := status4;
    if fill_choice = 0 then
      fill := NUM_OPS;
    else
      fill := fill_load(fill_choice);
    endif;
    cycle(status, divide_done, fill, dispatch_choice != 0,
          (dispatch_choice + 1) % 2, other_request != 0,
          (other_request + 1) % 2, flush_request);
    other_request := 0;
    flush_request := NUM_OPS;
  endrule;
endruleset;

invariant "data valid once complete"
  forall o : op_t do
    ops[o].done & !ops[o].killed -> ops[o].valid
  endforall;

invariant "released entries carry no poison"
  forall o : op_t do
    ops[o].exec != X_NONE & ops[o].exec != X_PORT & ops[o].entry = E_GONE & kind(o) != LOAD
      -> is_empty(ops[o].exec_poison)
  endforall;

invariant "poison names only live shadow slots"
  forall o : op_t do
    (waiting_or_issued(o) & source(o) != NUM_OPS & ops[o].ready -> !overlaps(ops[o].poison, 1023 - live_slots()))
    & (ops[o].busy_ready -> !overlaps(ops[o].busy_poison, 1023 - live_slots()))
    & (ops[o].wake_age != 0 -> !overlaps(ops[o].wake_poison, 1023 - live_slots()))
  endforall;

liveness "every micro-op completes or is flushed and the engine drains"
  drained();
