-- Tablas-SUL link messages

-- Side 0 sends data flits and side 1 returns acks and credits. Both sides
-- run link control. A credit index is 2 * VC + pool.

const
  NUM_VC : 2;
  NUM_IDX : 4;
  CNT_MOD : 4;
  DELTA_MAX : 2;
  RES_SLOTS : 0;
  SHARED_SLOTS : 3;
  SEQ_MOD : 4;
  WINDOW : 2;
  CHAN_DEPTH : 1;
  ID_MOD : 2;

type
  side_t : 0..1;
  vc_t : 0..NUM_VC - 1;
  pool_t : 0..1;
  idx_t : 0..NUM_IDX - 1;
  cnt_t : 0..CNT_MOD - 1;
  seq_t : 0..SEQ_MOD - 1;
  id_t : 0..ID_MOD - 1;
  delta_t : 0..DELTA_MAX;
  occ_t : 0..SHARED_SLOTS;

  lc_t : enum { LC_QUIET, LC_WAIT, LC_OPEN, LC_UP };
  ft_t : enum { FT_INIT, FT_DATA, FT_IDLE, FT_CREDIT, FT_SYNC };

  field_t : record
    idx : idx_t;
    cnt : 1..DELTA_MAX;
  end;

  -- Fields a flit type does not carry stay undefined. The two ghost bits
  -- are not sent: old marks a flit whose sender was reset after sending it,
  -- stale a flit sent to an epoch of the receiver that has since ended.
  flit_t : record
    ft : ft_t;
    up : boolean;
    iack : boolean;
    seq : seq_t;
    vc : vc_t;
    pool : pool_t;
    id : id_t;
    ack : seq_t;
    nak : boolean;
    cu : array [0..1] of field_t;
    delta : array [idx_t] of delta_t;
    sync : array [idx_t] of cnt_t;
    old : boolean;
    stale : boolean;
  end;

  chan_t : record
    count : 0..CHAN_DEPTH;
    flit : array [0..CHAN_DEPTH - 1] of flit_t;
  end;

  entry_t : record
    vc : vc_t;
    pool : pool_t;
    id : id_t;
  end;

var
  lc : array [side_t] of lc_t;
  bound_stale : array [side_t] of boolean;
  chan : array [side_t] of chan_t;
  resets_on : boolean;

  tx_next : seq_t;
  tx_oldest : seq_t;
  tx_replay : seq_t;
  tx_buf : array [seq_t] of entry_t;
  tx_consumed : array [idx_t] of cnt_t;
  tx_returned : array [idx_t] of cnt_t;
  tx_id : array [vc_t] of id_t;

  rx_expected : seq_t;
  rx_nak_pending : boolean;
  rx_nak_sent : boolean;
  rx_occ : array [idx_t] of occ_t;
  rx_freed : array [idx_t] of cnt_t;
  rx_reported : array [idx_t] of cnt_t;
  rx_id : array [vc_t] of id_t;

-- Modular helpers

function cnt_sub(a : cnt_t; b : cnt_t) : cnt_t;
begin
  return (a + CNT_MOD - b) % CNT_MOD;
end;

function seq_sub(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function pool_size(i : idx_t) : occ_t;
begin
  if i % 2 = 0 then
    return RES_SLOTS;
  else
    return SHARED_SLOTS;
  endif;
end;

function tx_outstanding(i : idx_t) : cnt_t;
begin
  return cnt_sub(tx_consumed[i], tx_returned[i]);
end;

function tx_shared_outstanding() : 0..NUM_VC * CNT_MOD;
var total : 0..NUM_VC * CNT_MOD;
begin
  total := 0;
  for v : vc_t do
    total := total + tx_outstanding(2 * v + 1);
  end;
  return total;
end;

function rx_shared_occ() : 0..NUM_VC * SHARED_SLOTS;
var total : 0..NUM_VC * SHARED_SLOTS;
begin
  total := 0;
  for v : vc_t do
    total := total + rx_occ[2 * v + 1];
  end;
  return total;
end;

function rx_pending(i : idx_t) : cnt_t;
begin
  return cnt_sub(rx_freed[i], rx_reported[i]);
end;

function min_delta(n : cnt_t) : delta_t;
begin
  if n > DELTA_MAX then
    return DELTA_MAX;
  else
    return n;
  endif;
end;

function update_in_flight(i : idx_t) : boolean;
begin
  for k : 0..CHAN_DEPTH - 1 do
    if k < chan[1].count then
      if chan[1].flit[k].ft = FT_IDLE then
        for j : 0..1 do
          if !isundefined(chan[1].flit[k].cu[j].idx) then
            if chan[1].flit[k].cu[j].idx = i then
              return true;
            endif;
          endif;
        end;
      elsif chan[1].flit[k].ft = FT_CREDIT then
        if chan[1].flit[k].delta[i] > 0 then
          return true;
        endif;
      elsif chan[1].flit[k].ft = FT_SYNC then
        return true;
      endif;
    endif;
  end;
  return false;
end;

-- Channel

procedure send(s : side_t; f : flit_t);
begin
  chan[s].flit[chan[s].count] := f;
  chan[s].count := chan[s].count + 1;
end;

procedure pop(s : side_t);
begin
  for k : 0..CHAN_DEPTH - 1 do
    if k + 1 < chan[s].count then
      chan[s].flit[k] := chan[s].flit[k + 1];
    endif;
  end;
  undefine chan[s].flit[chan[s].count - 1];
  chan[s].count := chan[s].count - 1;
end;

procedure new_flit(s : side_t; var f : flit_t; t : ft_t);
begin
  undefine f;
  f.ft := t;
  f.up := lc[s] = LC_UP;
  f.old := false;
  f.stale := bound_stale[s];
end;

-- Flush and initialization

procedure flush(s : side_t);
begin
  if s = 0 then
    tx_next := 0;
    tx_oldest := 0;
    tx_replay := 0;
    undefine tx_buf;
    for i : idx_t do
      tx_consumed[i] := 0;
      tx_returned[i] := 0;
    end;
    for v : vc_t do
      tx_id[v] := 0;
    end;
  else
    rx_expected := 0;
    rx_nak_pending := false;
    rx_nak_sent := false;
    for i : idx_t do
      rx_occ[i] := 0;
      rx_freed[i] := 0;
      rx_reported[i] := 0;
    end;
    for v : vc_t do
      rx_id[v] := 0;
    end;
  endif;
end;

procedure reinit(s : side_t);
begin
  flush(s);
  lc[s] := LC_QUIET;
  bound_stale[s] := false;

  -- Mark the old epoch in both channels
  for k : 0..CHAN_DEPTH - 1 do
    if k < chan[s].count then
      chan[s].flit[k].old := true;
    endif;
    if k < chan[1 - s].count then
      chan[1 - s].flit[k].stale := true;
    endif;
  end;
  if lc[1 - s] = LC_OPEN | lc[1 - s] = LC_UP then
    bound_stale[1 - s] := true;
  endif;
end;

-- Link control on a received flit; take is set when the flit's
-- content is to be applied.

procedure rx_link(s : side_t; f : flit_t; var take : boolean);
begin
  take := false;
  switch lc[s]
  case LC_QUIET:
  case LC_WAIT:
    if f.ft = FT_INIT then
      lc[s] := LC_OPEN;
      bound_stale[s] := f.old;
      if f.iack then
        lc[s] := LC_UP;
      endif;
    endif;
  case LC_OPEN:
    if f.ft = FT_INIT then
      bound_stale[s] := f.old;
      if f.iack then
        lc[s] := LC_UP;
      endif;
    else
      assert f.up "non-init flit without link-up";
      lc[s] := LC_UP;
      take := true;
    endif;
  case LC_UP:
    if f.ft = FT_INIT then
      if !f.iack then
        assert bound_stale[s] "peer reset seen from a peer that was not reset";
        reinit(s);
      endif;
    else
      assert f.up "non-init flit without link-up";
      take := true;
    endif;
  endswitch;

  if take then
    assert !f.stale "flit sent to an ended epoch was applied";
    assert f.old = bound_stale[s] "flit from another peer epoch was applied";
  endif;
end;

-- Sender side

procedure tx_return(i : idx_t; d : delta_t);
begin
  assert d <= tx_outstanding(i) "more credits returned than consumed";
  tx_returned[i] := (tx_returned[i] + d) % CNT_MOD;
end;

procedure tx_apply(f : flit_t);
begin
  switch f.ft
  case FT_IDLE, FT_CREDIT:
    -- Free up to the next expected sequence number
    assert seq_sub(f.ack, tx_oldest) <= seq_sub(tx_next, tx_oldest)
      "ack outside the unacknowledged window";
    if seq_sub(tx_replay, tx_oldest) < seq_sub(f.ack, tx_oldest) then
      tx_replay := f.ack;
    endif;
    while tx_oldest != f.ack do
      undefine tx_buf[tx_oldest];
      tx_oldest := (tx_oldest + 1) % SEQ_MOD;
    end;
    if f.nak then
      tx_replay := tx_oldest;
    endif;

    -- Apply credit fields in flit order
    for j : 0..1 do
      if !isundefined(f.cu[j].idx) then
        tx_return(f.cu[j].idx, f.cu[j].cnt);
      endif;
    end;
    if f.ft = FT_CREDIT then
      for i : idx_t do
        if f.delta[i] > 0 then
          tx_return(i, f.delta[i]);
        endif;
      end;
    endif;
  case FT_SYNC:
    for i : idx_t do
      if cnt_sub(f.sync[i], tx_returned[i]) <= cnt_sub(tx_consumed[i], tx_returned[i]) then
        tx_returned[i] := f.sync[i];
      else
        error "sync value rejected";
      endif;
    end;

    -- Check convergence where nothing is pending or in flight
    if !bound_stale[0] then
      for i : idx_t do
        if rx_pending(i) = 0 & !update_in_flight(i) then
          assert tx_returned[i] = rx_freed[i] "credit view differs from freed count after sync";
        endif;
      end;
    endif;
  else
    error "unexpected flit type at the sender";
  endswitch;
end;

-- Receiver side

procedure rx_apply(f : flit_t);
var i : idx_t;
begin
  switch f.ft
  case FT_DATA:
    if f.seq = rx_expected then
      assert f.id = rx_id[f.vc] "message lost, repeated or reordered";
      i := 2 * f.vc + f.pool;
      if f.pool = 0 then
        assert rx_occ[i] < pool_size(i) "reserved pool overflow";
      else
        assert rx_shared_occ() < SHARED_SLOTS "shared pool overflow";
      endif;
      rx_occ[i] := rx_occ[i] + 1;
      rx_id[f.vc] := (rx_id[f.vc] + 1) % ID_MOD;
      rx_expected := (rx_expected + 1) % SEQ_MOD;
      rx_nak_sent := false;
    elsif seq_sub(rx_expected, f.seq) >= 1 & seq_sub(rx_expected, f.seq) <= WINDOW then
      -- duplicate
    else
      if !rx_nak_sent then
        rx_nak_pending := true;
      endif;
    endif;
  case FT_IDLE:
  else
    error "unexpected flit type at the receiver";
  endswitch;
end;

procedure rx_ack_fields(var f : flit_t);
begin
  f.ack := rx_expected;
  f.nak := rx_nak_pending;
  if rx_nak_pending then
    rx_nak_pending := false;
    rx_nak_sent := true;
  endif;
end;

-- Initial state

startstate "both sides leave reset"
begin
  undefine chan;
  for s : side_t do
    chan[s].count := 0;
    lc[s] := LC_QUIET;
    bound_stale[s] := false;
    flush(s);
  end;
  resets_on := true;
end;

-- Link control rules

ruleset s : side_t do

  rule "send init"
    lc[s] != LC_UP & chan[s].count < CHAN_DEPTH
  ==>
  var f : flit_t;
  begin
    new_flit(s, f, FT_INIT);
    f.iack := lc[s] = LC_OPEN;
    send(s, f);
  end;

  -- The quiet period outlasts a round trip: it ends only after every flit
  -- sent before the reset has arrived, the peer has seen this side's init,
  -- and every flit the peer sent before that has arrived too.
  rule "quiet period ends"
    lc[s] = LC_QUIET
    & !bound_stale[1 - s]
    & !(exists k : 0..CHAN_DEPTH - 1 do k < chan[s].count & chan[s].flit[k].old end)
    & !(exists k : 0..CHAN_DEPTH - 1 do k < chan[1 - s].count & chan[1 - s].flit[k].stale end)
  ==>
  begin
    lc[s] := LC_WAIT;
  end;

  rule "receive flit"
    chan[1 - s].count > 0
  ==>
  var f : flit_t;
  var take : boolean;
  begin
    f := chan[1 - s].flit[0];
    pop(1 - s);
    rx_link(s, f, take);
    if take then
      if s = 0 then
        tx_apply(f);
      else
        rx_apply(f);
      endif;
    endif;
  end;

  rule "drop or corrupt flit"
    chan[s].count > 0
  ==>
  begin
    pop(s);
  end;

  rule "reset, restart or link failure"
    resets_on
  ==>
  begin
    reinit(s);
  end;

end;

rule "no further resets"
  resets_on
==>
begin
  resets_on := false;
end;

-- Sender rules

ruleset v : vc_t do
  rule "send new data flit"
    lc[0] = LC_UP & chan[0].count < CHAN_DEPTH & tx_replay = tx_next
    & seq_sub(tx_next, tx_oldest) < WINDOW
    & (tx_outstanding(2 * v) < pool_size(2 * v) | tx_shared_outstanding() < SHARED_SLOTS)
  ==>
  var f : flit_t;
  var p : pool_t;
  begin
    if tx_outstanding(2 * v) < pool_size(2 * v) then
      p := 0;
    else
      p := 1;
    endif;
    tx_consumed[2 * v + p] := (tx_consumed[2 * v + p] + 1) % CNT_MOD;
    tx_buf[tx_next].vc := v;
    tx_buf[tx_next].pool := p;
    tx_buf[tx_next].id := tx_id[v];
    tx_id[v] := (tx_id[v] + 1) % ID_MOD;

    new_flit(0, f, FT_DATA);
    f.seq := tx_next;
    f.vc := v;
    f.pool := p;
    f.id := tx_buf[tx_next].id;
    send(0, f);
    tx_next := (tx_next + 1) % SEQ_MOD;
    tx_replay := tx_next;
  end;
end;

rule "resend stored flit"
  lc[0] = LC_UP & chan[0].count < CHAN_DEPTH & tx_replay != tx_next
==>
var f : flit_t;
begin
  new_flit(0, f, FT_DATA);
  f.seq := tx_replay;
  f.vc := tx_buf[tx_replay].vc;
  f.pool := tx_buf[tx_replay].pool;
  f.id := tx_buf[tx_replay].id;
  send(0, f);
  tx_replay := (tx_replay + 1) % SEQ_MOD;
end;

-- Idle flits from the sender matter only for the link-up bit, so they are
-- left out once the receiver is up.
rule "sender idle flit"
  lc[0] = LC_UP & lc[1] != LC_UP & chan[0].count < CHAN_DEPTH
==>
var f : flit_t;
begin
  new_flit(0, f, FT_IDLE);
  send(0, f);
end;

rule "replay timeout"
  lc[0] = LC_UP & tx_oldest != tx_next & tx_replay != tx_oldest
==>
begin
  tx_replay := tx_oldest;
end;

-- Receiver rules. An index of NUM_IDX means the credit field is unused.

ruleset a : 0..NUM_IDX do
  ruleset b : 0..NUM_IDX do
    rule "receiver idle flit"
      lc[1] = LC_UP & chan[1].count < CHAN_DEPTH
      & (a < b | (a = NUM_IDX & b = NUM_IDX))
      & (a = NUM_IDX | rx_pending(a) > 0)
      & (b = NUM_IDX | rx_pending(b) > 0)
    ==>
    var f : flit_t;
    begin
      new_flit(1, f, FT_IDLE);
      rx_ack_fields(f);
      if a != NUM_IDX then
        f.cu[0].idx := a;
        f.cu[0].cnt := min_delta(rx_pending(a));
        rx_reported[a] := (rx_reported[a] + f.cu[0].cnt) % CNT_MOD;
      endif;
      if b != NUM_IDX then
        f.cu[1].idx := b;
        f.cu[1].cnt := min_delta(rx_pending(b));
        rx_reported[b] := (rx_reported[b] + f.cu[1].cnt) % CNT_MOD;
      endif;
      send(1, f);
    end;
  end;
end;

rule "credit flit"
  lc[1] = LC_UP & chan[1].count < CHAN_DEPTH
  & (exists i : idx_t do rx_pending(i) > 0 end)
==>
var f : flit_t;
begin
  new_flit(1, f, FT_CREDIT);
  rx_ack_fields(f);
  for i : idx_t do
    f.delta[i] := min_delta(rx_pending(i));
    rx_reported[i] := (rx_reported[i] + f.delta[i]) % CNT_MOD;
  end;
  send(1, f);
end;

rule "sync flit"
  lc[1] = LC_UP & chan[1].count < CHAN_DEPTH
==>
var f : flit_t;
begin
  new_flit(1, f, FT_SYNC);
  for i : idx_t do
    f.sync[i] := rx_freed[i];
    rx_reported[i] := rx_freed[i];
  end;
  send(1, f);
end;

ruleset i : idx_t do
  rule "consumer frees a message"
    rx_occ[i] > 0
  ==>
  begin
    rx_occ[i] := rx_occ[i] - 1;
    rx_freed[i] := (rx_freed[i] + 1) % CNT_MOD;
  end;
end;

-- Properties

invariant "sender outstanding within pool sizes"
  lc[0] = LC_UP
  -> ((forall i : idx_t do tx_outstanding(i) <= pool_size(i) end)
      & tx_shared_outstanding() <= SHARED_SLOTS);

invariant "sender credits never exceed receiver free slots"
  (lc[0] = LC_UP & !bound_stale[0] & lc[1] = LC_UP & !bound_stale[1])
  -> forall i : idx_t do
       cnt_sub(rx_freed[i], tx_returned[i]) <= cnt_sub(tx_consumed[i], tx_returned[i])
     end;

liveness "link comes up, drains and returns every credit"
  resets_on
  | (lc[0] = LC_UP & lc[1] = LC_UP & tx_oldest = tx_next
     & forall i : idx_t do tx_consumed[i] = tx_returned[i] end);
