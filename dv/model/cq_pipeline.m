-- one line, two ports with one write-buffer slot each, two read and two
-- write entries

const
  NR: 2;
  NW: 2;
  NP: 2;
  NMERGE: 2;
  NREL: 3;
  SRC_RAS: NP;

type
  rd_idx_t: 0..NR-1;
  wr_idx_t: 0..NW-1;
  port_t: 0..NP-1;
  src_t: 0..NP;
  merge_idx_t: 0..NMERGE-1;
  rel_idx_t: 0..NREL-1;
  rel_cnt_t: 0..NREL;
  val_t: 0..4;
  line_t: array[0..1] of val_t;

  rd_state_e: enum { R_NEED_RD, R_BLOCKED, R_FWD };
  wr_state_e: enum { W_NEED_RD, W_WAIT_MERGE, W_NEED_WR };

  rd_entry_t: record
    valid: boolean;
    st: rd_state_e;
    src: src_t;
    dep: wr_idx_t;
    next_v: boolean;
    next_w: wr_idx_t;
    fwd_port: port_t;
    expect: line_t;
    s_valid: boolean;
    s_cas_ok: boolean;
  end;

  wr_entry_t: record
    valid: boolean;
    st: wr_state_e;
    src: src_t;
    full: boolean;
    prev_v: boolean;
    prev: wr_idx_t;
    younger: boolean;
    mslot: merge_idx_t;
    s_cas_ok: boolean;
    s_need_rd: boolean;
  end;

  cas_t: record
    valid: boolean;
    is_wq: boolean;
    is_rd: boolean;
    ridx: rd_idx_t;
    widx: wr_idx_t;
  end;

  wr_tag_t: record
    valid: boolean;
    from_host: boolean;
    port: port_t;
    full: boolean;
    rmw: boolean;
    mslot: merge_idx_t;
  end;

  rel_t: record
    wbuf_v: boolean;
    port: port_t;
    merge_v: boolean;
    mslot: merge_idx_t;
  end;

  fwd_t: record
    valid: boolean;
    ridx: rd_idx_t;
  end;

var
  rq: array[rd_idx_t] of rd_entry_t;
  wq: array[wr_idx_t] of wr_entry_t;
  cas_q: cas_t;
  wr_tag_q: wr_tag_t;
  fwd_q: fwd_t;
  rel_fifo: array[rel_idx_t] of rel_t;
  rel_count: rel_cnt_t;
  rel_out_v: boolean;
  rel_out_port: port_t;
  merge_free: array[merge_idx_t] of boolean;
  merge_data: array[merge_idx_t] of line_t;
  slot_held: array[port_t] of boolean;
  slot_gen: array[port_t] of 0..1;
  mem: line_t;
  shadow: line_t;

function slot_value(p: port_t): val_t;
begin
  return 1 + 2 * p + slot_gen[p];
end;

function merge_free_count(): 0..NMERGE;
var n: 0..NMERGE;
begin
  n := 0;
  for m: merge_idx_t do
    if merge_free[m] then n := n + 1; endif;
  end;
  return n;
end;

procedure clear_rd(i: rd_idx_t);
begin
  undefine rq[i];
  rq[i].valid := false;
  rq[i].s_valid := false;
  rq[i].s_cas_ok := false;
end;

procedure clear_wr(j: wr_idx_t);
begin
  undefine wq[j];
  wq[j].valid := false;
  wq[j].s_cas_ok := false;
  wq[j].s_need_rd := false;
end;

procedure push_rel(r: rel_t);
begin
  assert rel_count < NREL "release fifo overflow";
  rel_fifo[rel_count] := r;
  rel_count := rel_count + 1;
end;

procedure pop_rel();
begin
  for k: rel_idx_t do
    if k < NREL - 1 then
      rel_fifo[k] := rel_fifo[k + 1];
    endif;
  end;
  undefine rel_fifo[NREL - 1];
  rel_count := rel_count - 1;
end;

-- one controller cycle; the ruleset indexes pick the environment's choices
-- ins: 0 none, 1..2 host read, 3 scrub read, 4..5 full write, 6..7 partial
-- write, 8 ras write-back
-- pick: 0 none, 1..NR read entry, NR+1..NR+NW write entry
ruleset ins: 0..8; pick: 0..4; grant: boolean; merge_done: boolean do
rule "cycle"
  ((ins = 0) |
  ((ins <= 3) & exists i: rd_idx_t do !rq[i].valid end) |
  ((ins >= 4) & (ins <= 7) & !slot_held[(ins - 4) % NP] & exists j: wr_idx_t do !wq[j].valid end) |
  ((ins = 8) & exists j: wr_idx_t do !wq[j].valid end)) &
  (!grant | fwd_q.valid) &
  (!merge_done | exists j: wr_idx_t do wq[j].valid & wq[j].st = W_WAIT_MERGE end)
==>
var
  rd_old: array[rd_idx_t] of rd_entry_t;
  wr_old: array[wr_idx_t] of wr_entry_t;
  rd_retiring: array[rd_idx_t] of boolean;
  wr_retiring: array[wr_idx_t] of boolean;
  rd_wait: array[wr_idx_t] of boolean;
  new_rd: array[rd_idx_t] of boolean;
  new_wr: array[wr_idx_t] of boolean;
  next_cas: cas_t;
  next_tag: wr_tag_t;
  next_fwd: fwd_t;
  granted: boolean;
  line: line_t;
  found: boolean;
  youngest_v: boolean;
  youngest: wr_idx_t;
  slot: rd_idx_t;
  wslot: wr_idx_t;
  port: port_t;
  r: rel_t;
  rel_pop: boolean;
  merge_ok: boolean;
  rel_ok: boolean;
begin
  rd_old := rq;
  wr_old := wq;
  for i: rd_idx_t do rd_retiring[i] := false; new_rd[i] := false; end;
  for j: wr_idx_t do wr_retiring[j] := false; new_wr[j] := false; end;

  -- scheduler pick, seen by the queue next cycle
  undefine next_cas;
  next_cas.valid := false;
  if pick >= 1 & pick <= NR then
    alias e: rq[pick - 1] do
      if e.s_valid & e.s_cas_ok & !(cas_q.valid & !cas_q.is_wq & cas_q.ridx = pick - 1) then
        next_cas.valid := true;
        next_cas.is_wq := false;
        next_cas.is_rd := true;
        next_cas.ridx := pick - 1;
      endif;
    endalias;
  elsif pick > NR then
    alias e: wq[pick - NR - 1] do
      if e.valid & e.s_cas_ok & !(cas_q.valid & cas_q.is_wq & cas_q.widx = pick - NR - 1) then
        next_cas.valid := true;
        next_cas.is_wq := true;
        next_cas.is_rd := e.s_need_rd;
        next_cas.widx := pick - NR - 1;
      endif;
    endalias;
  endif;

  -- write data fetch for last cycle's WR tag
  if wr_tag_q.valid then
    if wr_tag_q.rmw then
      assert !merge_free[wr_tag_q.mslot] "merge slot freed before the WR read it";
      line := merge_data[wr_tag_q.mslot];
    endif;
    if wr_tag_q.from_host then
      assert slot_held[wr_tag_q.port] "write-buffer slot freed before the WR read it";
      line[0] := slot_value(wr_tag_q.port);
      if wr_tag_q.full then line[1] := slot_value(wr_tag_q.port); endif;
    endif;
    mem := line;
  endif;

  -- registered release output reaches the host port
  if rel_out_v then
    assert slot_held[rel_out_port] "slot released twice";
    slot_held[rel_out_port] := false;
    slot_gen[rel_out_port] := 1 - slot_gen[rel_out_port];
  endif;

  -- dependency summaries from the current table
  for j: wr_idx_t do
    rd_wait[j] := exists i: rd_idx_t do
      rd_old[i].valid & rd_old[i].next_v & rd_old[i].next_w = j end;
  end;

  -- release fifo head, popped before this cycle's push so a record waits one cycle
  rel_pop := false;
  rel_out_v := false;
  undefine rel_out_port;
  if rel_count > 0 then
    r := rel_fifo[0];
    if !(r.wbuf_v & exists i: rd_idx_t do
          rd_old[i].valid & rd_old[i].st = R_FWD & rd_old[i].fwd_port = r.port end) then
      rel_pop := true;
      if r.wbuf_v then
        rel_out_v := true;
        rel_out_port := r.port;
      endif;
      if r.merge_v then
        merge_free[r.mslot] := true;
        undefine merge_data[r.mslot];
      endif;
    endif;
  endif;
  if rel_pop then pop_rel(); endif;

  -- cas from last cycle's pick
  undefine next_tag;
  next_tag.valid := false;
  if cas_q.valid then
    if !cas_q.is_wq then
      alias e: rq[cas_q.ridx] do
        assert e.valid & e.st = R_NEED_RD "RD for a read that does not need one";
        if e.src != SRC_RAS then
          assert mem = e.expect "read returned stale data";
        endif;
        rd_retiring[cas_q.ridx] := true;
      endalias;
    elsif cas_q.is_rd then
      alias e: wq[cas_q.widx] do
        assert e.valid & e.st = W_NEED_RD & !e.prev_v "RMW RD out of order";
        found := false;
        for m: merge_idx_t do
          if !found & merge_free[m] then
            found := true;
            e.mslot := m;
            merge_free[m] := false;
            merge_data[m] := mem;
          endif;
        end;
        assert found "no merge slot at RMW RD";
        e.st := W_WAIT_MERGE;
      endalias;
    else
      alias e: wq[cas_q.widx] do
        assert e.valid & e.st = W_NEED_WR & !e.prev_v & !rd_wait[cas_q.widx] "WR out of order";
        next_tag.valid := true;
        next_tag.from_host := (e.src != SRC_RAS);
        next_tag.full := e.full;
        next_tag.rmw := !e.full;
        if e.src != SRC_RAS then next_tag.port := e.src; endif;
        if !e.full then next_tag.mslot := e.mslot; endif;
        undefine r;
        r.wbuf_v := (e.src != SRC_RAS);
        r.merge_v := !e.full;
        if e.src != SRC_RAS then r.port := e.src; endif;
        if !e.full then r.mslot := e.mslot; endif;
        push_rel(r);
        wr_retiring[cas_q.widx] := true;
      endalias;
      for j: wr_idx_t do
        if wq[j].valid & wq[j].prev_v & wq[j].prev = cas_q.widx then
          wq[j].prev_v := false;
          undefine wq[j].prev;
        endif;
      end;
      for i: rd_idx_t do
        if rq[i].valid & rq[i].st = R_BLOCKED & rq[i].dep = cas_q.widx then
          rq[i].st := R_NEED_RD;
          undefine rq[i].dep;
        endif;
      end;
    endif;
  endif;

  -- forward grant
  granted := fwd_q.valid & grant;
  if granted then
    alias e: rq[fwd_q.ridx] do
      assert e.valid & e.st = R_FWD "forward for a read that does not forward";
      assert slot_held[e.fwd_port] "forward from a released slot";
      line[0] := slot_value(e.fwd_port);
      line[1] := slot_value(e.fwd_port);
      assert line = e.expect "forward returned the wrong write";
      rd_retiring[fwd_q.ridx] := true;
    endalias;
  endif;

  -- merge buffer filled
  if merge_done then
    found := false;
    for j: wr_idx_t do
      if !found & wq[j].valid & wq[j].st = W_WAIT_MERGE & !(cas_q.valid & cas_q.is_wq & cas_q.is_rd & cas_q.widx = j) then
        found := true;
        wq[j].st := W_NEED_WR;
      endif;
    end;
  endif;

  -- next forward request
  if !fwd_q.valid | granted then
    undefine next_fwd;
    next_fwd.valid := false;
    for i: rd_idx_t do
      if !next_fwd.valid & rd_old[i].valid & rd_old[i].st = R_FWD & !(granted & fwd_q.ridx = i) then
        next_fwd.valid := true;
        next_fwd.ridx := i;
      endif;
    end;
  else
    next_fwd := fwd_q;
  endif;

  -- retire
  for i: rd_idx_t do
    if rd_retiring[i] then clear_rd(i); endif;
  end;
  for j: wr_idx_t do
    if wr_retiring[j] then clear_wr(j); endif;
  end;

  -- insert, compared against the table at the start of the cycle
  youngest_v := false;
  undefine youngest;
  for j: wr_idx_t do
    if wr_old[j].valid & !wr_old[j].younger & !wr_retiring[j] then
      assert !youngest_v "two youngest writes";
      youngest_v := true;
      youngest := j;
    endif;
  end;

  if ins >= 1 & ins <= 3 then
    found := false;
    for i: rd_idx_t do
      if !found & !rd_old[i].valid then found := true; slot := i; endif;
    end;
    alias e: rq[slot] do
      e.valid := true;
      e.next_v := false;
      if ins = 3 then e.src := SRC_RAS; else e.src := ins - 1; e.expect := shadow; endif;
      if youngest_v & wr_old[youngest].full & ins != 3 then
        e.st := R_FWD;
        e.fwd_port := wr_old[youngest].src;
      elsif youngest_v then
        e.st := R_BLOCKED;
        e.dep := youngest;
      else
        e.st := R_NEED_RD;
      endif;
    endalias;
    new_rd[slot] := true;
  elsif ins >= 4 then
    found := false;
    for j: wr_idx_t do
      if !found & !wr_old[j].valid then found := true; wslot := j; endif;
    end;
    alias e: wq[wslot] do
      e.valid := true;
      e.younger := false;
      if ins = 8 then
        e.src := SRC_RAS;
        e.full := false;
      else
        port := (ins - 4) % NP;
        e.src := port;
        e.full := (ins <= 5);
        slot_held[port] := true;
        shadow[0] := slot_value(port);
        if e.full then shadow[1] := slot_value(port); endif;
      endif;
      if e.full then e.st := W_NEED_WR; else e.st := W_NEED_RD; endif;
      e.prev_v := youngest_v;
      if youngest_v then
        e.prev := youngest;
        wq[youngest].younger := true;
      endif;
    endalias;
    for i: rd_idx_t do
      if rd_old[i].valid & !rd_old[i].next_v & !rd_retiring[i] then
        rq[i].next_v := true;
        rq[i].next_w := wslot;
      endif;
    end;
    new_wr[wslot] := true;
  endif;

  -- registered summaries for the next cycle
  merge_ok := merge_free_count() >= 2;
  rel_ok := rel_count + 2 <= NREL;
  for i: rd_idx_t do
    rq[i].s_valid := rq[i].valid & rq[i].st != R_FWD;
    rq[i].s_cas_ok := rq[i].valid & rq[i].st = R_NEED_RD;
  end;
  for j: wr_idx_t do
    if wq[j].valid & !new_wr[j] then
      wq[j].s_need_rd := (wq[j].st = W_NEED_RD);
      wq[j].s_cas_ok := !wq[j].prev_v &
        ((wq[j].st = W_NEED_RD & merge_ok) |
         (wq[j].st = W_NEED_WR & !rd_wait[j] & rel_ok));
    else
      wq[j].s_need_rd := wq[j].valid & wq[j].st = W_NEED_RD;
      wq[j].s_cas_ok := false;
    endif;
  end;

  cas_q := next_cas;
  wr_tag_q := next_tag;
  fwd_q := next_fwd;
end;
end;

startstate
begin
  for i: rd_idx_t do clear_rd(i); end;
  for j: wr_idx_t do clear_wr(j); end;
  undefine cas_q;
  cas_q.valid := false;
  undefine wr_tag_q;
  wr_tag_q.valid := false;
  undefine fwd_q;
  fwd_q.valid := false;
  undefine rel_fifo;
  rel_count := 0;
  rel_out_v := false;
  undefine rel_out_port;
  for m: merge_idx_t do merge_free[m] := true; end;
  undefine merge_data;
  for p: port_t do slot_held[p] := false; slot_gen[p] := 0; end;
  mem[0] := 0;
  mem[1] := 0;
  shadow := mem;
end;

-- ownership: a slot is held while any entry, forward or release still names it
invariant "slot held while named"
  forall p: port_t do
    !slot_held[p] ->
      (forall j: wr_idx_t do !(wq[j].valid & wq[j].src = p) end) &
      (forall i: rd_idx_t do !(rq[i].valid & rq[i].st = R_FWD & rq[i].fwd_port = p) end) &
      !(wr_tag_q.valid & wr_tag_q.from_host & wr_tag_q.port = p)
  end;

-- order: a younger write never sits ahead of an older one in the chain
invariant "one youngest write"
  (exists j: wr_idx_t do wq[j].valid end) ->
    (exists j: wr_idx_t do wq[j].valid & !wq[j].younger end);

-- data: once everything has drained memory holds the last write
invariant "memory ends with the last write"
  ((forall i: rd_idx_t do !rq[i].valid end) &
   (forall j: wr_idx_t do !wq[j].valid end) &
   !cas_q.valid & !wr_tag_q.valid) -> mem = shadow;
