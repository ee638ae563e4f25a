-- ============================================================================
-- store_order.m
-- Store queue, write chaining and load holds
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  SLOTS      : 3;
  ENTRIES    : 2;
  SAQ_DEPTH  : 3;
  WRITE_IDS  : 2;
  MISS_SLOTS : 1;
  MAX_LOST   : 1;

  -- Instructions dispatched in one run. Every run starts from reset.
  PROGRAM    : 3;

type
  slot_t     : 0..SLOTS-1;
  position_t : 0..SLOTS;
  entry_t    : 0..ENTRIES-1;
  entries_t  : 1..ENTRIES;
  mask_t     : 1..3;
  wid_t      : scalarset(WRITE_IDS);
  depth_t    : 0..SAQ_DEPTH;

  kind_t        : enum { K_LOAD, K_STORE };
  entry_state_t : enum { E_UNGEN, E_PARKED, E_READY, E_SENT, E_DONE, E_DROPPED };

  -- A store entry is one element or burst in the store address queue. Its
  -- mask names the 32-byte blocks whose strobes it sets.
  entry_rec : record
    state     : entry_state_t;
    mask      : mask_t;
    wid       : wid_t;
    performed : boolean;
    timed_out : boolean;
  end;

  inst_rec : record
    valid     : boolean;
    kind      : kind_t;
    count     : entries_t;
    entries   : array [entry_t] of entry_rec;
    data      : boolean;
    committed : boolean;
    faulted   : boolean;
    fault_at  : entry_t;
  end;

  ref_rec : record
    slot  : slot_t;
    entry : entry_t;
  end;

  -- Interconnect: one FIFO per AWID, performed in order
  mem_write_rec : record
    ref       : ref_rec;
    mask      : mask_t;
    performed : boolean;
    orphan    : boolean;
  end;

  wid_rec : record
    count       : depth_t;
    queue       : array [0..SAQ_DEPTH-1] of ref_rec;
    quarantined : boolean;
    held        : depth_t;
    mem_count   : depth_t;
    mem_queue   : array [0..SAQ_DEPTH-1] of mem_write_rec;
  end;

var
  insts          : array [slot_t] of inst_rec;
  head           : slot_t;
  wids           : array [wid_t] of wid_rec;
  reads_pending  : array [slot_t] of boolean;
  misses         : 0..MISS_SLOTS;
  saq_used       : depth_t;
  drain_pending  : 0..SLOTS * ENTRIES;
  lost           : 0..MAX_LOST;
  dispatched     : 0..PROGRAM;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function slot_at(position : slot_t) : slot_t;
begin
  return (head + position) % SLOTS;
end;

function position_of(slot : slot_t) : slot_t;
begin
  return (slot + SLOTS - head) % SLOTS;
end;

function overlaps(a : mask_t; b : mask_t) : boolean;
begin
  -- masks 1 and 2 are the two blocks, 3 is both
  return a = b | a = 3 | b = 3;
end;

function live_entry(i : slot_t; e : entry_t) : boolean;
begin
  return insts[i].valid & e < insts[i].count & insts[i].entries[e].state != E_DROPPED;
end;

function wid_busy(w : wid_t) : boolean;
begin
  return wids[w].count > 0 | wids[w].quarantined;
end;

-- Memory idle as the unit computes it: no write ID busy outside quarantine
-- and no committed store entry still to drain.
function unit_mem_idle() : boolean;
begin
  for w : wid_t do
    if wids[w].count > 0 then
      return false;
    endif;
  endfor;
  return drain_pending = 0;
end;

-- Hold against older stores: any untranslated entry, or an overlapping entry
-- that still lacks its B response.
function load_held(i : slot_t) : boolean;
begin
  for p : slot_t do
    if p < position_of(i) & insts[slot_at(p)].valid & insts[slot_at(p)].kind = K_STORE then
      for e : entry_t do
        if live_entry(slot_at(p), e) then
          switch insts[slot_at(p)].entries[e].state
          case E_UNGEN, E_PARKED:
            return true;
          case E_READY, E_SENT:
            if overlaps(insts[slot_at(p)].entries[e].mask, insts[i].entries[0].mask) then
              return true;
            endif;
          endswitch;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function reported(i : slot_t) : boolean;
begin
  if insts[i].kind = K_LOAD then
    return insts[i].entries[0].state = E_DONE;
  endif;
  if !insts[i].data then
    return false;
  endif;
  for e : entry_t do
    if e < insts[i].count & !(insts[i].faulted & e >= insts[i].fault_at) then
      if insts[i].entries[e].state = E_UNGEN | insts[i].entries[e].state = E_PARKED then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function drained(i : slot_t) : boolean;
begin
  for e : entry_t do
    if live_entry(i, e) & insts[i].entries[e].state != E_DONE then
      return false;
    endif;
  endfor;
  return true;
end;

function saq_entries() : 0..SLOTS * ENTRIES;
var used : 0..SLOTS * ENTRIES;
begin
  used := 0;
  for i : slot_t do
    for e : entry_t do
      if insts[i].valid & insts[i].kind = K_STORE & e < insts[i].count then
        switch insts[i].entries[e].state
        case E_PARKED, E_READY, E_SENT:
          used := used + 1;
        endswitch;
      endif;
    endfor;
  endfor;
  return used;
end;

procedure clear_inst(i : slot_t);
begin
  insts[i].valid     := false;
  undefine insts[i].kind;
  undefine insts[i].count;
  undefine insts[i].entries;
  insts[i].data      := false;
  insts[i].committed := false;
  insts[i].faulted   := false;
  undefine insts[i].fault_at;
  reads_pending[i]   := false;
end;

procedure release_entry(i : slot_t; e : entry_t);
begin
  insts[i].entries[e].state := E_DONE;
  saq_used      := saq_used - 1;
  drain_pending := drain_pending - 1;
end;

procedure retire_head();
begin
  while insts[head].valid & insts[head].committed
        & (insts[head].kind = K_LOAD | drained(head)) do
    clear_inst(head);
    head := (head + 1) % SLOTS;
  endwhile;
end;

-- Ordering against every older live store entry that overlaps, except one
-- whose write timed out.
procedure check_order(i : slot_t; e : entry_t; mask : mask_t; what : boolean);
begin
  for p : slot_t do
    if insts[slot_at(p)].valid & insts[slot_at(p)].kind = K_STORE
       & (p < position_of(i) | (slot_at(p) = i & !what)) then
      for k : entry_t do
        if live_entry(slot_at(p), k)
           & (slot_at(p) != i | k < e)
           & overlaps(insts[slot_at(p)].entries[k].mask, mask)
           & !insts[slot_at(p)].entries[k].timed_out then
          assert insts[slot_at(p)].entries[k].performed "access overtook an older store";
        endif;
      endfor;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
  for i : slot_t do
    clear_inst(i);
  endfor;
  head := 0;
  for w : wid_t do
    wids[w].count       := 0;
    undefine wids[w].queue;
    wids[w].quarantined := false;
    wids[w].held        := 0;
    wids[w].mem_count   := 0;
    undefine wids[w].mem_queue;
  endfor;
  misses        := 0;
  saq_used      := 0;
  drain_pending := 0;
  lost          := 0;
  dispatched    := 0;
endstartstate;

-- ----------------------------------------------------------------------------
-- Host: dispatch and commit
-- ----------------------------------------------------------------------------

ruleset m : 1..2 do
  rule "load dispatched"
    !insts[slot_at(SLOTS-1)].valid & dispatched < PROGRAM
  ==>
    var i : slot_t;
  begin
    i := head;
    while insts[i].valid do
      i := (i + 1) % SLOTS;
    endwhile;
    dispatched                         := dispatched + 1;
    insts[i].valid                     := true;
    insts[i].kind                      := K_LOAD;
    insts[i].count                     := 1;
    insts[i].entries[0].state          := E_UNGEN;
    insts[i].entries[0].mask           := m;
    insts[i].entries[0].performed      := false;
    insts[i].entries[0].timed_out      := false;
  endrule;
endruleset;

ruleset n : entries_t; m0 : mask_t; m1 : mask_t do
  rule "store dispatched"
    !insts[slot_at(SLOTS-1)].valid & dispatched < PROGRAM
    & (n = 1 & m1 = 1 | n = 2 & m0 = 1 & m1 != 3)
  ==>
    var i : slot_t;
  begin
    i := head;
    while insts[i].valid do
      i := (i + 1) % SLOTS;
    endwhile;
    dispatched     := dispatched + 1;
    insts[i].valid := true;
    insts[i].kind  := K_STORE;
    insts[i].count := n;
    for e : entry_t do
      if e < n then
        insts[i].entries[e].state     := E_UNGEN;
        insts[i].entries[e].mask      := (e = 0 ? m0 : m1);
        insts[i].entries[e].performed := false;
        insts[i].entries[e].timed_out := false;
      endif;
    endfor;
  endrule;
endruleset;

ruleset i : slot_t do
  rule "store data buffered"
    insts[i].valid & insts[i].kind = K_STORE & !insts[i].data
  ==>
    insts[i].data := true;
  endrule;

  -- A trap commits the entries below the fault and discards younger work
  rule "oldest uncommitted instruction committed"
    insts[i].valid & !insts[i].committed & reported(i)
    & forall p : slot_t do
        p < position_of(i) -> insts[slot_at(p)].committed
      endforall
  ==>
    insts[i].committed := true;
    if insts[i].kind = K_STORE then
      for e : entry_t do
        if e < insts[i].count then
          if insts[i].faulted & e >= insts[i].fault_at then
            if insts[i].entries[e].state != E_UNGEN then
              saq_used := saq_used - 1;
            endif;
            if insts[i].entries[e].state = E_PARKED then
              misses := misses - 1;
            endif;
            insts[i].entries[e].state := E_DROPPED;
          else
            drain_pending := drain_pending + 1;
          endif;
        endif;
      endfor;
      if insts[i].faulted then
        for p : slot_t do
          if p > position_of(i) & insts[slot_at(p)].valid then
            for e : entry_t do
              if e < insts[slot_at(p)].count then
                if insts[slot_at(p)].kind = K_STORE
                   & insts[slot_at(p)].entries[e].state != E_UNGEN then
                  saq_used := saq_used - 1;
                endif;
                if insts[slot_at(p)].entries[e].state = E_PARKED then
                  misses := misses - 1;
                endif;
              endif;
            endfor;
            clear_inst(slot_at(p));
          endif;
        endfor;
      endif;
    endif;
    retire_head();
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- AGU and micro-TLB
-- ----------------------------------------------------------------------------

-- One element per step in program order. A load element waiting for AR
-- occupies the AGU output, so nothing behind it is generated.
ruleset hit : boolean do
  rule "element generated"
    exists p : slot_t do
      insts[slot_at(p)].valid
      & exists e : entry_t do
          e < insts[slot_at(p)].count & insts[slot_at(p)].entries[e].state = E_UNGEN
        endexists
    endexists
    & !exists i : slot_t do
        insts[i].valid & insts[i].kind = K_LOAD & insts[i].entries[0].state = E_READY
      endexists
  ==>
    var i : slot_t;
    var e : entry_t;
    var found : boolean;
  begin
    found := false;
    for p : slot_t do
      for k : entry_t do
        if !found & insts[slot_at(p)].valid & k < insts[slot_at(p)].count
           & insts[slot_at(p)].entries[k].state = E_UNGEN then
          i := slot_at(p);
          e := k;
          found := true;
        endif;
      endfor;
    endfor;
    if insts[i].kind = K_STORE & saq_used = SAQ_DEPTH then
      -- store address queue full, stall
    elsif !hit & misses = MISS_SLOTS then
      -- miss slots full, stall
    else
      if insts[i].kind = K_STORE then
        saq_used := saq_used + 1;
      endif;
      if hit then
        insts[i].entries[e].state := E_READY;
      else
        insts[i].entries[e].state := E_PARKED;
        misses := misses + 1;
      endif;
    endif;
  endrule;
endruleset;

ruleset i : slot_t; e : entry_t; fault : boolean do
  rule "MMU response"
    insts[i].valid & e < insts[i].count & insts[i].entries[e].state = E_PARKED
    & (!fault | insts[i].kind = K_STORE)
  ==>
    misses := misses - 1;
    insts[i].entries[e].state := E_READY;
    if fault & (!insts[i].faulted | e < insts[i].fault_at) then
      insts[i].faulted  := true;
      insts[i].fault_at := e;
    endif;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Read path
-- ----------------------------------------------------------------------------

ruleset i : slot_t do
  rule "AR sent"
    insts[i].valid & insts[i].kind = K_LOAD & insts[i].entries[0].state = E_READY
    & !load_held(i)
  ==>
    insts[i].entries[0].state := E_SENT;
    reads_pending[i] := true;
  endrule;

  rule "read performed"
    reads_pending[i] & !insts[i].entries[0].performed
  ==>
    check_order(i, 0, insts[i].entries[0].mask, true);
    insts[i].entries[0].performed := true;
  endrule;

  rule "R received"
    reads_pending[i] & insts[i].entries[0].performed
  ==>
    reads_pending[i] := false;
    insts[i].entries[0].state := E_DONE;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Write engine
-- ----------------------------------------------------------------------------

-- The oldest committed entry not yet sent. It takes the AWID of the one
-- outstanding write it overlaps, waits while it overlaps writes on two IDs,
-- and otherwise takes a free AWID.
ruleset w : wid_t do
  rule "AW and W sent"
    exists p : slot_t do
      insts[slot_at(p)].valid & insts[slot_at(p)].committed & insts[slot_at(p)].kind = K_STORE
      & exists e : entry_t do
          live_entry(slot_at(p), e) & insts[slot_at(p)].entries[e].state = E_READY
        endexists
    endexists
  ==>
    var i : slot_t;
    var e : entry_t;
    var found : boolean;
    var hits : 0..WRITE_IDS;
    var chained : boolean;
  begin
    found := false;
    for p : slot_t do
      for k : entry_t do
        if !found & insts[slot_at(p)].valid & insts[slot_at(p)].committed
           & live_entry(slot_at(p), k) & insts[slot_at(p)].entries[k].state = E_READY then
          i := slot_at(p);
          e := k;
          found := true;
        endif;
      endfor;
    endfor;

    hits := 0;
    chained := false;
    for v : wid_t do
      if exists k : 0..SAQ_DEPTH-1 do
           k < wids[v].count
           & overlaps(insts[wids[v].queue[k].slot].entries[wids[v].queue[k].entry].mask,
                      insts[i].entries[e].mask)
         endexists then
        hits := hits + 1;
        if v = w then
          chained := true;
        endif;
      endif;
    endfor;

    if hits = 0 & !wid_busy(w) | hits = 1 & chained then
      wids[w].queue[wids[w].count].slot  := i;
      wids[w].queue[wids[w].count].entry := e;
      wids[w].count := wids[w].count + 1;
      wids[w].mem_queue[wids[w].mem_count].ref       := wids[w].queue[wids[w].count - 1];
      wids[w].mem_queue[wids[w].mem_count].mask      := insts[i].entries[e].mask;
      wids[w].mem_queue[wids[w].mem_count].performed := false;
      wids[w].mem_queue[wids[w].mem_count].orphan    := false;
      wids[w].mem_count := wids[w].mem_count + 1;
      insts[i].entries[e].state := E_SENT;
      insts[i].entries[e].wid   := w;
    endif;
  endrule;
endruleset;

ruleset w : wid_t do
  rule "write performed"
    wids[w].mem_count > 0 & !wids[w].mem_queue[0].performed
  ==>
    if !wids[w].mem_queue[0].orphan then
      check_order(wids[w].mem_queue[0].ref.slot, wids[w].mem_queue[0].ref.entry,
                  wids[w].mem_queue[0].mask, false);
      insts[wids[w].mem_queue[0].ref.slot].entries[wids[w].mem_queue[0].ref.entry].performed := true;
    endif;
    wids[w].mem_queue[0].performed := true;
  endrule;

  -- B is credited to the oldest write the unit sent on the ID
  rule "B received"
    wids[w].mem_count > 0 & wids[w].mem_queue[0].performed
  ==>
    for k : 0..SAQ_DEPTH-1 do
      if k + 1 < wids[w].mem_count then
        wids[w].mem_queue[k] := wids[w].mem_queue[k + 1];
      endif;
    endfor;
    wids[w].mem_count := wids[w].mem_count - 1;
    undefine wids[w].mem_queue[wids[w].mem_count];

    if wids[w].quarantined then
      wids[w].held := wids[w].held - 1;
      if wids[w].held = 0 then
        wids[w].quarantined := false;
      endif;
    else
      assert wids[w].count > 0 "B on an ID with no write";
      release_entry(wids[w].queue[0].slot, wids[w].queue[0].entry);
      for k : 0..SAQ_DEPTH-1 do
        if k + 1 < wids[w].count then
          wids[w].queue[k] := wids[w].queue[k + 1];
        endif;
      endfor;
      wids[w].count := wids[w].count - 1;
      undefine wids[w].queue[wids[w].count];
      retire_head();
    endif;
  endrule;

  rule "B lost"
    wids[w].mem_count > 0 & wids[w].mem_queue[0].performed & lost < MAX_LOST
  ==>
    lost := lost + 1;
    for k : 0..SAQ_DEPTH-1 do
      if k + 1 < wids[w].mem_count then
        wids[w].mem_queue[k] := wids[w].mem_queue[k + 1];
      endif;
    endfor;
    wids[w].mem_count := wids[w].mem_count - 1;
    undefine wids[w].mem_queue[wids[w].mem_count];
  endrule;

  -- Expiry releases the holds of every write on the ID and quarantines it
  -- until the interconnect has answered them all.
  rule "write watchdog expiry"
    wids[w].count > 0
  ==>
    for k : 0..SAQ_DEPTH-1 do
      if k < wids[w].count then
        insts[wids[w].queue[k].slot].entries[wids[w].queue[k].entry].timed_out := true;
        release_entry(wids[w].queue[k].slot, wids[w].queue[k].entry);
      endif;
    endfor;
    for k : 0..SAQ_DEPTH-1 do
      if k < wids[w].mem_count then
        wids[w].mem_queue[k].orphan := true;
        undefine wids[w].mem_queue[k].ref;
      endif;
    endfor;
    wids[w].held        := wids[w].count;
    wids[w].count       := 0;
    undefine wids[w].queue;
    wids[w].quarantined := true;
    retire_head();
  endrule;
endruleset;

-- The run ends once the whole program has drained
rule "program finished"
  dispatched = PROGRAM
  & forall i : slot_t do !insts[i].valid endforall
  & forall w : wid_t do wids[w].count = 0 endforall
==>
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "committed store keeps memory idle low until drained"
  (exists i : slot_t do
     insts[i].valid & insts[i].committed & insts[i].kind = K_STORE & !drained(i)
   endexists) -> !unit_mem_idle();

invariant "nothing reaches AW before commit"
  forall i : slot_t do
    forall e : entry_t do
      (insts[i].valid & insts[i].kind = K_STORE & e < insts[i].count
       & (insts[i].entries[e].state = E_SENT | insts[i].entries[e].performed))
      -> insts[i].committed
    endforall
  endforall;

invariant "store address queue count matches its entries"
  saq_used = saq_entries();

liveness "program always drains"
  dispatched = PROGRAM
  & forall i : slot_t do !insts[i].valid endforall
  & forall w : wid_t do wids[w].count = 0 endforall;
