-- ============================================================================
-- axi_ids.m
-- AXI ID pools, kill, watchdog, quarantine and resets
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  READ_IDS   : 2;
  WRITE_IDS  : 2;
  LOADS      : 2;
  STORES     : 2;
  ADDRS      : 2;
  BURST      : 2;
  MAX_LOST   : 1;
  MAX_STRAY  : 1;

  -- Reads and writes share only the resets and memory idle, so each half is
  -- checked alone (1 reads, 2 writes, 3 both). The product does not finish.
  PART       : 3;

  -- Quarantine state on axi_rst_ni, so a unit-only reset keeps it
  SEPARATE_QUARANTINE_RESET : true;

type
  rid_t   : scalarset(READ_IDS);
  wid_t   : scalarset(WRITE_IDS);
  load_t  : scalarset(LOADS);
  store_t : 0..STORES-1;
  addr_t  : 0..ADDRS-1;
  beat_t  : 0..BURST-1;
  count_t : 0..STORES;

  id_state_t    : enum { ID_FREE, ID_BUSY, ID_DRAINING, ID_QUARANTINED };
  load_state_t  : enum { LD_IDLE, LD_READY, LD_WAIT, LD_DONE };
  store_state_t : enum { ST_IDLE, ST_PENDING, ST_COMMITTED, ST_AW, ST_W, ST_DONE };

  -- Unit side
  load_rec : record
    state : load_state_t;
    gen   : boolean;
    rid   : rid_t;
    fault : boolean;
  end;

  store_rec : record
    state    : store_state_t;
    gen      : boolean;
    addr     : addr_t;
    wid      : wid_t;
    released : boolean;
  end;

  rid_rec : record
    state : id_state_t;
    owner : load_t;
  end;

  wid_rec : record
    state : id_state_t;
    count : count_t;
    queue : array [store_t] of store_t;
  end;

  -- Interconnect and memory
  mem_read_rec : record
    valid : boolean;
    load  : load_t;
    gen   : boolean;
    sent  : beat_t;
  end;

  mem_write_rec : record
    store  : store_t;
    gen    : boolean;
    w_seen : boolean;
  end;

  mem_wq_rec : record
    count : count_t;
    queue : array [store_t] of mem_write_rec;
  end;

var
  loads      : array [load_t] of load_rec;
  stores     : array [store_t] of store_rec;
  store_head : store_t;
  rids       : array [rid_t] of rid_rec;
  wids       : array [wid_t] of wid_rec;
  mem_reads  : array [rid_t] of mem_read_rec;
  mem_writes : array [wid_t] of mem_wq_rec;
  lost       : 0..MAX_LOST;
  strays     : 0..MAX_STRAY;
  wid_lost   : array [wid_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function store_at(position : store_t) : store_t;
begin
  return (store_head + position) % STORES;
end;

function unit_mem_idle() : boolean;
begin
  for r : rid_t do
    if rids[r].state = ID_BUSY | rids[r].state = ID_DRAINING then
      return false;
    endif;
  endfor;
  for w : wid_t do
    if wids[w].state = ID_BUSY then
      return false;
    endif;
  endfor;
  for s : store_t do
    if stores[s].state = ST_COMMITTED | stores[s].state = ST_AW | stores[s].state = ST_W then
      return false;
    endif;
  endfor;
  return true;
end;

procedure clear_load(l : load_t);
begin
  loads[l].state := LD_IDLE;
  undefine loads[l].rid;
  loads[l].fault := false;
end;

procedure clear_store(s : store_t);
begin
  stores[s].state := ST_IDLE;
  undefine stores[s].addr;
  undefine stores[s].wid;
  stores[s].released := false;
end;

procedure free_rid(r : rid_t);
begin
  rids[r].state := ID_FREE;
  undefine rids[r].owner;
end;

procedure free_wid(w : wid_t);
begin
  wids[w].state := ID_FREE;
  wids[w].count := 0;
  undefine wids[w].queue;
  wid_lost[w]   := false;
end;

procedure pop_done_stores();
begin
  while stores[store_head].state = ST_DONE do
    clear_store(store_head);
    store_head := (store_head + 1) % STORES;
  endwhile;
end;

procedure clear_memory();
begin
  for r : rid_t do
    mem_reads[r].valid := false;
    undefine mem_reads[r].load;
    undefine mem_reads[r].gen;
    undefine mem_reads[r].sent;
  endfor;
  for w : wid_t do
    mem_writes[w].count := 0;
    undefine mem_writes[w].queue;
  endfor;
end;

procedure unit_reset(keep_quarantine : boolean);
begin
  for l : load_t do
    clear_load(l);
  endfor;
  for s : store_t do
    clear_store(s);
  endfor;
  store_head := 0;
  for r : rid_t do
    if !(keep_quarantine & rids[r].state = ID_QUARANTINED) then
      free_rid(r);
    endif;
  endfor;
  for w : wid_t do
    if !(keep_quarantine & wids[w].state = ID_QUARANTINED) then
      free_wid(w);
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
  for l : load_t do
    loads[l].gen := false;
  endfor;
  for s : store_t do
    stores[s].gen := false;
  endfor;
  unit_reset(false);
  clear_memory();
  lost   := 0;
  strays := 0;
endstartstate;

-- ----------------------------------------------------------------------------
-- Host: dispatch, commit, kill
-- ----------------------------------------------------------------------------

ruleset l : load_t do
  rule "load dispatched"
    PART != 2 & loads[l].state = LD_IDLE
  ==>
    loads[l].state := LD_READY;
    loads[l].gen   := !loads[l].gen;
  endrule;

  rule "load committed"
    loads[l].state = LD_DONE
  ==>
    clear_load(l);
  endrule;

  -- A killed load frees its slot at once and leaves its ID draining
  rule "load killed"
    loads[l].state != LD_IDLE
  ==>
    if loads[l].state = LD_WAIT then
      assert rids[loads[l].rid].state = ID_BUSY "killed load without a busy ID";
      rids[loads[l].rid].state := ID_DRAINING;
      undefine rids[loads[l].rid].owner;
    endif;
    clear_load(l);
  endrule;
endruleset;

ruleset a : addr_t do
  rule "store dispatched"
    PART != 1 & stores[store_at(STORES-1)].state = ST_IDLE
  ==>
    var s : store_t;
    begin
      -- append behind the youngest occupied slot
      s := store_head;
      while stores[s].state != ST_IDLE do
        s := (s + 1) % STORES;
      endwhile;
      stores[s].state := ST_PENDING;
      stores[s].gen   := !stores[s].gen;
      stores[s].addr  := a;
  endrule;
endruleset;

rule "oldest pending store committed"
  exists p : store_t do stores[store_at(p)].state = ST_PENDING endexists
==>
  var found : boolean;
  begin
    found := false;
    for p : store_t do
      if !found & stores[store_at(p)].state = ST_PENDING then
        stores[store_at(p)].state := ST_COMMITTED;
        found := true;
      endif;
    endfor;
endrule;

rule "uncommitted stores killed"
  exists s : store_t do stores[s].state = ST_PENDING endexists
==>
  for s : store_t do
    if stores[s].state = ST_PENDING then
      clear_store(s);
    endif;
  endfor;
endrule;

-- ----------------------------------------------------------------------------
-- Read engine
-- ----------------------------------------------------------------------------

ruleset l : load_t; r : rid_t do
  rule "AR sent"
    loads[l].state = LD_READY & rids[r].state = ID_FREE
  ==>
    assert !mem_reads[r].valid "AR on an ID the interconnect still holds";
    rids[r].state        := ID_BUSY;
    rids[r].owner        := l;
    loads[l].state       := LD_WAIT;
    loads[l].rid         := r;
    mem_reads[r].valid   := true;
    mem_reads[r].load    := l;
    mem_reads[r].gen     := loads[l].gen;
    mem_reads[r].sent    := 0;
  endrule;
endruleset;

ruleset r : rid_t do
  rule "R beat"
    mem_reads[r].valid
  ==>
    var last : boolean;
    begin
      last := mem_reads[r].sent = BURST-1;

      switch rids[r].state
      case ID_FREE:
        -- stray response, dropped and counted
      case ID_BUSY:
        assert loads[rids[r].owner].state = LD_WAIT & loads[rids[r].owner].rid = r
          "R beat for an ID whose owner is not waiting";
        assert mem_reads[r].load = rids[r].owner & mem_reads[r].gen = loads[rids[r].owner].gen
          "R beat delivered to a load that did not request it";
        if last then
          loads[rids[r].owner].state := LD_DONE;
          free_rid(r);
        endif;
      case ID_DRAINING:
        if last then
          free_rid(r);
        endif;
      case ID_QUARANTINED:
        if last then
          free_rid(r);
        endif;
      endswitch;

      if last then
        mem_reads[r].valid := false;
        undefine mem_reads[r].load;
        undefine mem_reads[r].gen;
        undefine mem_reads[r].sent;
      else
        mem_reads[r].sent := mem_reads[r].sent + 1;
      endif;
  endrule;

  rule "read response lost"
    mem_reads[r].valid & lost < MAX_LOST
  ==>
    lost := lost + 1;
    mem_reads[r].valid := false;
    undefine mem_reads[r].load;
    undefine mem_reads[r].gen;
    undefine mem_reads[r].sent;
  endrule;

  rule "stray R on a free ID"
    rids[r].state = ID_FREE & !mem_reads[r].valid & strays < MAX_STRAY
  ==>
    strays := strays + 1;
  endrule;

  -- Draining IDs are aged too, otherwise a lost response leaks the ID
  rule "read watchdog expiry"
    rids[r].state = ID_BUSY | rids[r].state = ID_DRAINING
  ==>
    if rids[r].state = ID_BUSY then
      loads[rids[r].owner].state := LD_DONE;
      loads[rids[r].owner].fault := true;
    endif;
    rids[r].state := ID_QUARANTINED;
    undefine rids[r].owner;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Write engine
-- ----------------------------------------------------------------------------

-- The oldest committed store takes the AWID of a busy write to its address,
-- otherwise a free AWID.
ruleset w : wid_t do
  rule "AW sent"
    exists p : store_t do
      stores[store_at(p)].state = ST_COMMITTED
      & forall q : store_t do q < p -> stores[store_at(q)].state != ST_COMMITTED endforall
      & (wids[w].state = ID_FREE
         & !exists v : wid_t do
              wids[v].state = ID_BUSY
              & exists k : store_t do
                  k < wids[v].count & stores[wids[v].queue[k]].addr = stores[store_at(p)].addr
                endexists
            endexists
       | wids[w].state = ID_BUSY
         & exists k : store_t do
             k < wids[w].count & stores[wids[w].queue[k]].addr = stores[store_at(p)].addr
           endexists)
    endexists
  ==>
    var s : store_t;
    var found : boolean;
    begin
      found := false;
      for p : store_t do
        if !found & stores[store_at(p)].state = ST_COMMITTED then
          s := store_at(p);
          found := true;
        endif;
      endfor;
      assert wids[w].count < STORES "AWID chain overflow";
      assert mem_writes[w].count <= wids[w].count | wids[w].state = ID_FREE
        "interconnect holds more writes than the ID";
      assert wids[w].state != ID_FREE | mem_writes[w].count = 0
        "AW on a free ID the interconnect still holds";
      wids[w].state                  := ID_BUSY;
      wids[w].queue[wids[w].count]   := s;
      wids[w].count                  := wids[w].count + 1;
      stores[s].state                := ST_AW;
      stores[s].wid                  := w;
      mem_writes[w].queue[mem_writes[w].count].store  := s;
      mem_writes[w].queue[mem_writes[w].count].gen    := stores[s].gen;
      mem_writes[w].queue[mem_writes[w].count].w_seen := false;
      mem_writes[w].count            := mem_writes[w].count + 1;
  endrule;
endruleset;

-- W beats follow AW order across every ID
rule "W sent"
  exists s : store_t do stores[s].state = ST_AW endexists
==>
  var s : store_t;
  var found : boolean;
  begin
    found := false;
    for p : store_t do
      if !found & stores[store_at(p)].state = ST_AW then
        s := store_at(p);
        found := true;
      endif;
    endfor;
    found := false;
    for k : store_t do
      if k < mem_writes[stores[s].wid].count
         & mem_writes[stores[s].wid].queue[k].store = s
         & mem_writes[stores[s].wid].queue[k].gen = stores[s].gen then
        assert !mem_writes[stores[s].wid].queue[k].w_seen "second W for one AW";
        mem_writes[stores[s].wid].queue[k].w_seen := true;
        found := true;
      endif;
    endfor;
    assert found "W without an AW";
    if stores[s].released then
      stores[s].state := ST_DONE;
      pop_done_stores();
    else
      stores[s].state := ST_W;
    endif;
endrule;

ruleset w : wid_t do
  rule "B response"
    mem_writes[w].count > 0 & mem_writes[w].queue[0].w_seen
  ==>
    var s : store_t;
    var g : boolean;
    begin
      s := mem_writes[w].queue[0].store;
      g := mem_writes[w].queue[0].gen;
      for k : store_t do
        if k + 1 < mem_writes[w].count then
          mem_writes[w].queue[k] := mem_writes[w].queue[k + 1];
        endif;
      endfor;
      mem_writes[w].count := mem_writes[w].count - 1;
      undefine mem_writes[w].queue[mem_writes[w].count];

      switch wids[w].state
      case ID_FREE:
        -- stray response, dropped and counted
      case ID_DRAINING:
        error "B on a draining write ID";
      case ID_BUSY:
        assert wids[w].count > 0 "B on a busy ID with no write";
        -- Same-ID responses carry no tag, so after a lost B the next one is
        -- credited to the oldest write on the ID. Only the RAS log suffers.
        assert wid_lost[w] | (wids[w].queue[0] = s & stores[s].gen = g & stores[s].state = ST_W)
          "B matched to the wrong store";
        stores[s].state := ST_DONE;
        for k : store_t do
          if k + 1 < wids[w].count then
            wids[w].queue[k] := wids[w].queue[k + 1];
          endif;
        endfor;
        wids[w].count := wids[w].count - 1;
        undefine wids[w].queue[wids[w].count];
        if wids[w].count = 0 then
          free_wid(w);
        endif;
        pop_done_stores();
      case ID_QUARANTINED:
        wids[w].count := wids[w].count - 1;
        if wids[w].count = 0 then
          free_wid(w);
        endif;
      endswitch;
  endrule;

  rule "write response lost"
    mem_writes[w].count > 0 & mem_writes[w].queue[0].w_seen & lost < MAX_LOST
  ==>
    lost := lost + 1;
    wid_lost[w] := true;
    for k : store_t do
      if k + 1 < mem_writes[w].count then
        mem_writes[w].queue[k] := mem_writes[w].queue[k + 1];
      endif;
    endfor;
    mem_writes[w].count := mem_writes[w].count - 1;
    undefine mem_writes[w].queue[mem_writes[w].count];
  endrule;

  rule "stray B on a free ID"
    wids[w].state = ID_FREE & mem_writes[w].count = 0 & strays < MAX_STRAY
  ==>
    strays := strays + 1;
  endrule;

  -- The write watchdog runs once the oldest write on the ID has sent its W
  -- burst. Expiry releases every store on the ID. A chained write whose W is
  -- still pending sends it before it counts as drained.
  rule "write watchdog expiry"
    wids[w].state = ID_BUSY & stores[wids[w].queue[0]].state = ST_W
  ==>
    for k : store_t do
      if k < wids[w].count then
        if stores[wids[w].queue[k]].state = ST_W then
          stores[wids[w].queue[k]].state := ST_DONE;
        else
          stores[wids[w].queue[k]].released := true;
        endif;
      endif;
    endfor;
    wids[w].state := ID_QUARANTINED;
    undefine wids[w].queue;
    pop_done_stores();
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Resets
-- ----------------------------------------------------------------------------

-- The host asserts rst_ni alone only while memory idle is high
rule "unit-only reset"
  unit_mem_idle()
==>
  unit_reset(SEPARATE_QUARANTINE_RESET);
endrule;

rule "unit and interconnect reset"
  true
==>
  unit_reset(false);
  clear_memory();
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "busy read ID has exactly one waiting owner"
  forall r : rid_t do
    rids[r].state = ID_BUSY ->
      (loads[rids[r].owner].state = LD_WAIT & loads[rids[r].owner].rid = r)
  endforall;

invariant "waiting load owns a busy ID"
  forall l : load_t do
    loads[l].state = LD_WAIT ->
      (rids[loads[l].rid].state = ID_BUSY & rids[loads[l].rid].owner = l)
  endforall;

invariant "free read ID has nothing in flight"
  forall r : rid_t do
    rids[r].state = ID_FREE -> !mem_reads[r].valid
  endforall;

invariant "free write ID has nothing in flight"
  forall w : wid_t do
    wids[w].state = ID_FREE -> mem_writes[w].count = 0
  endforall;

invariant "memory idle means nothing outstanding except quarantined IDs"
  unit_mem_idle() ->
    (forall r : rid_t do
       mem_reads[r].valid -> rids[r].state = ID_QUARANTINED
     endforall
     & forall w : wid_t do
         mem_writes[w].count > 0 -> wids[w].state = ID_QUARANTINED
       endforall);

invariant "committed store keeps memory idle low until drained"
  (exists s : store_t do
     stores[s].state = ST_COMMITTED | stores[s].state = ST_AW | stores[s].state = ST_W
   endexists) -> !unit_mem_idle();

liveness "unit can always quiesce"
  forall l : load_t do loads[l].state = LD_IDLE endforall
  & forall s : store_t do stores[s].state = ST_IDLE endforall
  & unit_mem_idle();
