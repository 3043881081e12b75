-- one line, two ports with one write-buffer slot and one read each

const
  NR: 2;
  NW: 2;
  NP: 2;
  NMERGE: 2;
  NDRAM: 2;
  NREL: 2;
  SRC_RAS: NP;
  MAX_OPS: 4;

type
  rd_idx_t: 0..NR-1;
  wr_idx_t: 0..NW-1;
  port_t: 0..NP-1;
  src_t: 0..NP;
  merge_idx_t: 0..NMERGE-1;
  dram_idx_t: 0..NDRAM-1;
  dram_cnt_t: 0..NDRAM;
  rel_idx_t: 0..NREL-1;
  val_t: 0..4;
  line_t: array[0..1] of val_t;

  slot_state_e: enum { S_FREE, S_QUEUED };
  rd_state_e: enum { R_NEED_RD, R_BLOCKED, R_FWD, R_FWD_SENT, R_RD_SENT };
  wr_state_e: enum { W_NEED_RD, W_RD_SENT, W_NEED_WR };

  data_msg_t: record
    valid: boolean;
    value: line_t;
  end;

  dram_cmd_t: record
    is_wr: boolean;
    for_rmw: boolean;
    ridx: rd_idx_t;
    widx: wr_idx_t;
    rslot: rel_idx_t;
    from_host: boolean;
    port: port_t;
    full: boolean;
    mslot: merge_idx_t;
  end;

  rd_entry_t: record
    valid: boolean;
    st: rd_state_e;
    src: port_t;
    dep: wr_idx_t;
    next_v: boolean;
    next_w: wr_idx_t;
    fwd_port: port_t;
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
  end;

  -- write-buffer slot and merge slot of an issued WR, held until the
  -- datapath has read them and no forward names the slot
  rel_t: record
    valid: boolean;
    fetched: boolean;
    fetch_msg: boolean;
    wbuf_v: boolean;
    port: port_t;
    merge_v: boolean;
    mslot: merge_idx_t;
  end;

var
  rq: array[rd_idx_t] of rd_entry_t;
  wq: array[wr_idx_t] of wr_entry_t;
  rel: array[rel_idx_t] of rel_t;
  fwd_req_msg: array[rd_idx_t] of boolean;
  fwd_done_msg: array[rd_idx_t] of data_msg_t;
  merge_msg: array[wr_idx_t] of boolean;
  rdata_msg: array[port_t] of data_msg_t;
  rel_msg: array[port_t] of boolean;
  dram_q: array[dram_idx_t] of dram_cmd_t;
  dram_count: dram_cnt_t;
  merge_free: array[merge_idx_t] of boolean;
  merge_data: array[merge_idx_t] of line_t;
  slot_st: array[port_t] of slot_state_e;
  slot_gen: array[port_t] of 0..1;
  rd_busy: array[port_t] of boolean;
  rd_expect: array[port_t] of line_t;
  mem: line_t;
  shadow: line_t;
  ops_left: 0..MAX_OPS;

function slot_value(p: port_t): val_t;
begin
  return 1 + 2 * p + slot_gen[p];
end;

procedure dram_push(c: dram_cmd_t);
begin
  assert dram_count < NDRAM "dram queue full";
  dram_q[dram_count] := c;
  dram_count := dram_count + 1;
end;

function youngest_exists(): boolean;
begin
  return exists j: wr_idx_t do wq[j].valid & !wq[j].younger end;
end;

function youngest(): wr_idx_t;
var y: wr_idx_t;
begin
  for j: wr_idx_t do
    if wq[j].valid & !wq[j].younger then y := j; endif;
  end;
  return y;
end;

function read_waits(j: wr_idx_t): boolean;
begin
  return exists i: rd_idx_t do rq[i].valid & rq[i].next_v & rq[i].next_w = j end;
end;

function slot_named(p: port_t): boolean;
begin
  return exists i: rd_idx_t do
    rq[i].valid & (rq[i].st = R_FWD | rq[i].st = R_FWD_SENT) & rq[i].fwd_port = p end;
end;

-- host port: fill the slot and have the write admitted; B follows insertion
ruleset p: port_t; full: boolean do
rule "host write"
  ops_left > 0 & slot_st[p] = S_FREE & exists j: wr_idx_t do !wq[j].valid end
==>
var w: wr_idx_t; found: boolean; y_v: boolean; y: wr_idx_t;
begin
  ops_left := ops_left - 1;
  y_v := youngest_exists();
  if y_v then y := youngest(); else undefine y; endif;
  found := false;
  for j: wr_idx_t do
    if !found & !wq[j].valid then w := j; found := true; endif;
  end;
  wq[w].valid := true;
  wq[w].src := p;
  wq[w].full := full;
  wq[w].younger := false;
  wq[w].prev_v := y_v;
  if y_v then
    wq[w].prev := y;
    wq[y].younger := true;
  endif;
  if full then wq[w].st := W_NEED_WR; else wq[w].st := W_NEED_RD; endif;
  for i: rd_idx_t do
    if rq[i].valid & !rq[i].next_v then
      rq[i].next_v := true;
      rq[i].next_w := w;
    endif;
  end;
  slot_st[p] := S_QUEUED;
  shadow[0] := slot_value(p);
  if full then shadow[1] := slot_value(p); endif;
end;
end;

rule "ras write-back"
  ops_left > 0 & exists j: wr_idx_t do !wq[j].valid end
==>
var w: wr_idx_t; found: boolean; y_v: boolean; y: wr_idx_t;
begin
  ops_left := ops_left - 1;
  y_v := youngest_exists();
  if y_v then y := youngest(); else undefine y; endif;
  found := false;
  for j: wr_idx_t do
    if !found & !wq[j].valid then w := j; found := true; endif;
  end;
  wq[w].valid := true;
  wq[w].src := SRC_RAS;
  wq[w].full := false;
  wq[w].younger := false;
  wq[w].prev_v := y_v;
  if y_v then
    wq[w].prev := y;
    wq[y].younger := true;
  endif;
  wq[w].st := W_NEED_RD;
  for i: rd_idx_t do
    if rq[i].valid & !rq[i].next_v then
      rq[i].next_v := true;
      rq[i].next_w := w;
    endif;
  end;
end;

ruleset p: port_t do
rule "host read"
  ops_left > 0 & !rd_busy[p] & exists i: rd_idx_t do !rq[i].valid end
==>
var r: rd_idx_t; found: boolean; y: wr_idx_t;
begin
  found := false;
  for i: rd_idx_t do
    if !found & !rq[i].valid then r := i; found := true; endif;
  end;
  ops_left := ops_left - 1;
  rd_busy[p] := true;
  rd_expect[p] := shadow;
  rq[r].valid := true;
  rq[r].src := p;
  rq[r].next_v := false;
  if youngest_exists() then
    y := youngest();
    if wq[y].full then
      rq[r].st := R_FWD;
      rq[r].fwd_port := wq[y].src;
    else
      rq[r].st := R_BLOCKED;
      rq[r].dep := y;
    endif;
  else
    rq[r].st := R_NEED_RD;
  endif;
end;
end;

-- queue issue, in any order the dependencies allow
ruleset i: rd_idx_t do
rule "issue RD"
  rq[i].valid & rq[i].st = R_NEED_RD & dram_count < NDRAM
==>
var c: dram_cmd_t;
begin
  undefine c;
  c.is_wr := false;
  c.for_rmw := false;
  c.ridx := i;
  dram_push(c);
  rq[i].st := R_RD_SENT;
end;

rule "request forward"
  rq[i].valid & rq[i].st = R_FWD
==>
begin
  assert !fwd_req_msg[i] "forward requested twice";
  fwd_req_msg[i] := true;
  rq[i].st := R_FWD_SENT;
end;
end;

ruleset j: wr_idx_t do
rule "issue RMW RD"
  wq[j].valid & wq[j].st = W_NEED_RD & !wq[j].prev_v & dram_count < NDRAM &
  exists m: merge_idx_t do merge_free[m] end
==>
var c: dram_cmd_t; found: boolean;
begin
  found := false;
  for m: merge_idx_t do
    if !found & merge_free[m] then
      found := true;
      wq[j].mslot := m;
      merge_free[m] := false;
    endif;
  end;
  undefine c;
  c.is_wr := false;
  c.for_rmw := true;
  c.widx := j;
  c.mslot := wq[j].mslot;
  dram_push(c);
  wq[j].st := W_RD_SENT;
end;

rule "issue WR"
  wq[j].valid & wq[j].st = W_NEED_WR & !wq[j].prev_v & !read_waits(j) & dram_count < NDRAM &
  exists n: rel_idx_t do !rel[n].valid end
==>
var c: dram_cmd_t; n: rel_idx_t; found: boolean;
begin
  found := false;
  for k: rel_idx_t do
    if !found & !rel[k].valid then n := k; found := true; endif;
  end;
  undefine c;
  c.rslot := n;
  c.is_wr := true;
  c.widx := j;
  c.from_host := (wq[j].src != SRC_RAS);
  if c.from_host then c.port := wq[j].src; endif;
  c.full := wq[j].full;
  if !wq[j].full then c.mslot := wq[j].mslot; endif;
  dram_push(c);
  rel[n].valid := true;
  rel[n].fetched := false;
  rel[n].fetch_msg := false;
  rel[n].wbuf_v := c.from_host;
  if c.from_host then rel[n].port := c.port; endif;
  rel[n].merge_v := !wq[j].full;
  if !wq[j].full then rel[n].mslot := wq[j].mslot; endif;
  for k: wr_idx_t do
    if wq[k].valid & wq[k].prev_v & wq[k].prev = j then
      wq[k].prev_v := false;
      undefine wq[k].prev;
    endif;
  end;
  for i: rd_idx_t do
    if rq[i].valid & rq[i].st = R_BLOCKED & rq[i].dep = j then
      rq[i].st := R_NEED_RD;
      undefine rq[i].dep;
    endif;
  end;
  undefine wq[j];
  wq[j].valid := false;
end;
end;

ruleset n: rel_idx_t do
rule "release slots"
  rel[n].valid & rel[n].fetched & !(rel[n].wbuf_v & slot_named(rel[n].port))
==>
begin
  if rel[n].wbuf_v then
    assert !rel_msg[rel[n].port] "slot released twice";
    rel_msg[rel[n].port] := true;
  endif;
  if rel[n].merge_v then
    merge_free[rel[n].mslot] := true;
    undefine merge_data[rel[n].mslot];
  endif;
  undefine rel[n];
  rel[n].valid := false;
end;
end;

-- DRAM and write datapath execute commands in issue order
rule "dram command"
  dram_count > 0
==>
var c: dram_cmd_t; line: line_t;
begin
  c := dram_q[0];
  for k: dram_idx_t do
    if k < NDRAM - 1 then dram_q[k] := dram_q[k + 1]; endif;
  end;
  undefine dram_q[NDRAM - 1];
  dram_count := dram_count - 1;
  if c.is_wr then
    if !c.full then
      assert !merge_free[c.mslot] "merge slot freed before WR";
      line := merge_data[c.mslot];
    endif;
    if c.from_host then
      assert slot_st[c.port] = S_QUEUED "write-buffer slot freed before WR";
      line[0] := slot_value(c.port);
      if c.full then line[1] := slot_value(c.port); endif;
    endif;
    mem := line;
    assert rel[c.rslot].valid & !rel[c.rslot].fetch_msg "write fetch reported twice";
    rel[c.rslot].fetch_msg := true;
  elsif c.for_rmw then
    merge_data[c.mslot] := mem;
    assert !merge_msg[c.widx] "merge done sent twice";
    merge_msg[c.widx] := true;
  else
    alias d: rdata_msg[rq[c.ridx].src] do
      assert !d.valid "read data sent twice";
      d.valid := true;
      d.value := mem;
    endalias;
    undefine rq[c.ridx];
    rq[c.ridx].valid := false;
  endif;
end;

-- deliveries, in any order
ruleset n: rel_idx_t do
rule "deliver write fetch"
  rel[n].valid & rel[n].fetch_msg
==>
begin
  assert !rel[n].fetched "unexpected write fetch";
  rel[n].fetch_msg := false;
  rel[n].fetched := true;
end;
end;

ruleset j: wr_idx_t do
rule "deliver merge done"
  merge_msg[j]
==>
begin
  assert wq[j].valid & wq[j].st = W_RD_SENT "unexpected merge done";
  merge_msg[j] := false;
  wq[j].st := W_NEED_WR;
end;
end;

ruleset i: rd_idx_t do
rule "deliver forward request"
  fwd_req_msg[i]
==>
begin
  assert rq[i].valid & rq[i].st = R_FWD_SENT "unexpected forward request";
  assert slot_st[rq[i].fwd_port] = S_QUEUED "forward from a released slot";
  fwd_req_msg[i] := false;
  assert !fwd_done_msg[i].valid "forward done sent twice";
  fwd_done_msg[i].valid := true;
  fwd_done_msg[i].value[0] := slot_value(rq[i].fwd_port);
  fwd_done_msg[i].value[1] := slot_value(rq[i].fwd_port);
end;

rule "deliver forward done"
  fwd_done_msg[i].valid
==>
begin
  assert rq[i].valid & rq[i].st = R_FWD_SENT "unexpected forward done";
  alias d: rdata_msg[rq[i].src] do
    assert !d.valid "read data sent twice";
    d := fwd_done_msg[i];
  endalias;
  undefine fwd_done_msg[i];
  fwd_done_msg[i].valid := false;
  undefine rq[i];
  rq[i].valid := false;
end;
end;

ruleset p: port_t do
rule "deliver read data"
  rdata_msg[p].valid
==>
begin
  assert rd_busy[p] "unexpected read data";
  assert rdata_msg[p].value = rd_expect[p] "read returned stale data";
  undefine rdata_msg[p];
  rdata_msg[p].valid := false;
  rd_busy[p] := false;
  undefine rd_expect[p];
end;

rule "deliver release"
  rel_msg[p]
==>
begin
  assert slot_st[p] = S_QUEUED "release of a free slot";
  assert !(exists j: wr_idx_t do wq[j].valid & wq[j].src = p end) "release while the write is queued";
  rel_msg[p] := false;
  slot_st[p] := S_FREE;
  slot_gen[p] := 1 - slot_gen[p];
end;
end;

-- a new round of host traffic once everything has drained; without it the
-- verifier would report the drained end state as a deadlock
rule "next round"
  ops_left = 0 &
  (forall i: rd_idx_t do !rq[i].valid end) &
  (forall j: wr_idx_t do !wq[j].valid end) &
  (forall n: rel_idx_t do !rel[n].valid end) &
  (forall p: port_t do !rd_busy[p] & !rel_msg[p] end) &
  dram_count = 0
==>
begin
  assert mem = shadow "memory does not hold the last write";
  ops_left := MAX_OPS;
end;

startstate
begin
  for i: rd_idx_t do undefine rq[i]; rq[i].valid := false; end;
  for j: wr_idx_t do undefine wq[j]; wq[j].valid := false; end;
  for n: rel_idx_t do undefine rel[n]; rel[n].valid := false; end;
  for i: rd_idx_t do
    fwd_req_msg[i] := false;
    undefine fwd_done_msg[i];
    fwd_done_msg[i].valid := false;
  end;
  for j: wr_idx_t do merge_msg[j] := false; end;
  undefine dram_q;
  dram_count := 0;
  for m: merge_idx_t do merge_free[m] := true; end;
  undefine merge_data;
  for p: port_t do
    slot_st[p] := S_FREE;
    slot_gen[p] := 0;
    rd_busy[p] := false;
    undefine rdata_msg[p];
    rdata_msg[p].valid := false;
    rel_msg[p] := false;
  end;
  undefine rd_expect;
  mem[0] := 0;
  mem[1] := 0;
  shadow := mem;
  ops_left := MAX_OPS;
end;

invariant "memory ends with the last write"
  ((forall j: wr_idx_t do !wq[j].valid end) &
    (forall n: rel_idx_t do !rel[n].valid end) & dram_count = 0) -> mem = shadow;

invariant "one youngest write"
  (forall j: wr_idx_t do !wq[j].valid end) |
  (exists j: wr_idx_t do wq[j].valid & !wq[j].younger end);
