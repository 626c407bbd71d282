-- Tablas-SUL credit pipeline

-- One rule firing is one clock cycle. Counters are kept relative to the
-- tracker's returned count R of each index, so the sender's outstanding
-- count is C - R and the receiver's freed and reported counts are F - R
-- and P - R. Counter wrap and loss are left to the link message model.
-- A granted message lands in the receive buffer at the clock edge of its
-- grant, which is the earliest the receiver can be charged for it.

const
  NUM_VC : 2;
  NUM_IDX : 4;
  NUM_SRC : 3;
  MAX_MSG : 2;
  NUM_GRANT : 7;
  RES_SLOTS : 2;
  SHARED_SLOTS : 4;
  VC_CAP : 3;
  DELTA_MAX : 2;
  LINK_DEPTH : 2;

type
  vc_t : 0..NUM_VC - 1;
  pool_t : 0..1;
  idx_t : 0..NUM_IDX - 1;
  src_t : 0..NUM_SRC - 1;
  size_t : 1..MAX_MSG;
  cnt_t : 0..SHARED_SLOTS;
  signed_t : -2 * SHARED_SLOTS..2 * SHARED_SLOTS;
  delta_t : 0..DELTA_MAX;

  -- Registered eligibility of a source: the pool its head message uses
  elig_t : enum { EL_NONE, EL_RES, EL_SHARED };

  -- A credit item is the credit information of one flit: the two slot-0
  -- fields or a credit flit payload as deltas, or a sync flit.
  item_t : record
    is_sync : boolean;
    delta : array [idx_t] of delta_t;
    sync : array [idx_t] of cnt_t;
  end;

  field_t : record
    idx : idx_t;
    cnt : 1..DELTA_MAX;
  end;

var
  -- Packer
  elig_q : array [src_t] of elig_t;
  res_pair_q : array [vc_t] of boolean;
  shared_pair_q : boolean;
  cap_pair_q : array [vc_t] of boolean;

  -- Tracker, registered outputs
  outstanding : array [idx_t] of cnt_t;

  -- Receive buffer
  occ : array [idx_t] of cnt_t;

  -- Credit return counters and registered outputs
  freed : array [idx_t] of cnt_t;
  reported : array [idx_t] of cnt_t;
  cu_q : array [0..1] of field_t;
  payload_q : array [idx_t] of delta_t;
  sync_q : array [idx_t] of cnt_t;
  since_draw : 0..1;

  -- Credit path back to the sender
  item_count : 0..LINK_DEPTH;
  item_q : array [0..LINK_DEPTH - 1] of item_t;

-- Static configuration

function src_vc(s : src_t) : vc_t;
begin
  if s = 2 then
    return 1;
  else
    return 0;
  endif;
end;

-- VC 1 has no reserved pool, to keep the state space small.
function res_size(v : vc_t) : cnt_t;
begin
  if v = 0 then
    return RES_SLOTS;
  else
    return 0;
  endif;
end;

-- Sources 0 and 2 send 2-slot messages, source 1 sends 1-slot messages.
function head(s : src_t) : size_t;
begin
  if s = 1 then
    return 1;
  else
    return MAX_MSG;
  endif;
end;

-- Grant choice g: 0 none, 1..3 source g - 1 alone, 4..6 a pair
function first_src(g : 0..NUM_GRANT - 1) : src_t;
begin
  if g <= 3 then
    return g - 1;
  elsif g = 6 then
    return 1;
  else
    return 0;
  endif;
end;

function second_src(g : 0..NUM_GRANT - 1) : src_t;
begin
  if g = 4 then
    return 1;
  else
    return 2;
  endif;
end;

function pool_limit(i : idx_t) : cnt_t;
begin
  if i % 2 = 0 then
    return res_size(i / 2);
  else
    return VC_CAP;
  endif;
end;

-- Tracker outputs

function res_avail(v : vc_t) : cnt_t;
begin
  return res_size(v) - outstanding[2 * v];
end;

function shared_used(v : vc_t) : cnt_t;
begin
  return outstanding[2 * v + 1];
end;

function shared_avail() : signed_t;
var used : 0..NUM_VC * SHARED_SLOTS;
begin
  used := 0;
  for v : vc_t do
    used := used + outstanding[2 * v + 1];
  end;
  return SHARED_SLOTS - used;
end;

function rx_shared_occ() : 0..NUM_VC * SHARED_SLOTS;
var total : 0..NUM_VC * SHARED_SLOTS;
begin
  total := 0;
  for v : vc_t do
    total := total + occ[2 * v + 1];
  end;
  return total;
end;

function pending(i : idx_t) : cnt_t;
begin
  return freed[i] - reported[i];
end;

function min_delta(n : cnt_t) : delta_t;
begin
  if n > DELTA_MAX then
    return DELTA_MAX;
  else
    return n;
  endif;
end;

-- Returned count the tracker will hold once every credit item in
-- flight has been applied, relative to its present value
function future_returned(i : idx_t) : 0..3 * SHARED_SLOTS;
var r : 0..3 * SHARED_SLOTS;
begin
  r := 0;
  for k : 0..LINK_DEPTH - 1 do
    if k < item_count then
      if item_q[k].is_sync then
        r := item_q[k].sync[i];
      else
        r := r + item_q[k].delta[i];
      endif;
    endif;
  end;
  return r;
end;

-- Register the credit return outputs from the counters before this
-- clock edge

procedure register_return();
var n : 0..2;
begin
  undefine cu_q;
  n := 0;
  for i : idx_t do
    if pending(i) > 0 & n < 2 then
      cu_q[n].idx := i;
      cu_q[n].cnt := min_delta(pending(i));
      n := n + 1;
    endif;
  end;
  for i : idx_t do
    payload_q[i] := min_delta(pending(i));
    sync_q[i] := freed[i];
  end;
end;

-- Register the eligibility for the next cycle from the tracker outputs
-- minus the grants of this cycle, which the outputs do not yet show

procedure register_elig(granted : array [idx_t] of cnt_t);
var res_left : signed_t;
var cap_left : signed_t;
var sh_left : signed_t;
var v : vc_t;
begin
  sh_left := shared_avail();
  for u : vc_t do
    sh_left := sh_left - granted[2 * u + 1];
  end;
  for u : vc_t do
    res_left := res_avail(u) - granted[2 * u];
    cap_left := VC_CAP - shared_used(u) - granted[2 * u + 1];
    res_pair_q[u] := res_left >= 2 * MAX_MSG;
    cap_pair_q[u] := cap_left >= 2 * MAX_MSG;
  end;
  shared_pair_q := sh_left >= 2 * MAX_MSG;

  for s : src_t do
    v := src_vc(s);
    res_left := res_avail(v) - granted[2 * v];
    cap_left := VC_CAP - shared_used(v) - granted[2 * v + 1];
    if res_left >= head(s) then
      elig_q[s] := EL_RES;
    elsif sh_left >= head(s) & cap_left >= head(s) then
      elig_q[s] := EL_SHARED;
    else
      elig_q[s] := EL_NONE;
    endif;
  end;
end;

function elig_idx(s : src_t) : idx_t;
begin
  if elig_q[s] = EL_RES then
    return 2 * src_vc(s);
  else
    return 2 * src_vc(s) + 1;
  endif;
end;

-- A second grant in the cycle that draws on the same pool or the same
-- cap as the first needs credit for both at the largest message size.
function pair_allowed(a : src_t; b : src_t) : boolean;
var va : vc_t;
var vb : vc_t;
begin
  va := src_vc(a);
  vb := src_vc(b);
  if elig_q[a] = EL_RES & elig_q[b] = EL_RES & va = vb then
    return res_pair_q[va];
  elsif elig_q[a] = EL_SHARED & elig_q[b] = EL_SHARED then
    if va = vb then
      return shared_pair_q & cap_pair_q[va];
    else
      return shared_pair_q;
    endif;
  else
    return true;
  endif;
end;

startstate "reset"
begin
  for s : src_t do
    elig_q[s] := EL_NONE;
  end;
  for v : vc_t do
    res_pair_q[v] := false;
    cap_pair_q[v] := false;
  end;
  shared_pair_q := false;
  for i : idx_t do
    outstanding[i] := 0;
    occ[i] := 0;
    freed[i] := 0;
    reported[i] := 0;
    payload_q[i] := 0;
    sync_q[i] := 0;
  end;
  undefine cu_q;
  item_count := 0;
  undefine item_q;
  since_draw := 1;
end;

-- One clock cycle. Choices: the grants, a one-slot free at the receiver
-- (fi = NUM_IDX for none), the flit the commit stage draws (0 none, 1 data
-- or idle, 2 credit, 3 sync), and whether the head credit item reaches the
-- tracker this cycle.

ruleset g : 0..NUM_GRANT - 1 do
ruleset fi : 0..NUM_IDX do
ruleset dr : 0..3 do
ruleset lc : boolean do
  rule "cycle"
    (g != 0 -> elig_q[first_src(g)] != EL_NONE)
    & (g >= 4 -> elig_q[second_src(g)] != EL_NONE & pair_allowed(first_src(g), second_src(g)))
    & (fi != NUM_IDX -> occ[fi] > 0)
    -- draw: at least two cycles apart, and only with something to carry
    & (dr != 0 -> since_draw = 1)
    & (dr = 2 -> exists i : idx_t do payload_q[i] > 0 end)
    & (dr != 0 -> item_count - (lc ? 1 : 0) < LINK_DEPTH)
    -- link: something to deliver
    & (lc -> item_count > 0)
  ==>
  var granted : array [idx_t] of cnt_t;
  var item : item_t;
  var idx : idx_t;
  var shift : array [idx_t] of 0..3 * SHARED_SLOTS;
  var next_freed : array [idx_t] of cnt_t;
  var next_reported : array [idx_t] of cnt_t;
  begin
    for i : idx_t do
      granted[i] := 0;
      shift[i] := 0;
      next_freed[i] := freed[i];
      next_reported[i] := reported[i];
    end;

    -- Consumer frees a slot
    if fi != NUM_IDX then
      occ[fi] := occ[fi] - 1;
      next_freed[fi] := freed[fi] + 1;
    endif;

    -- Commit stage draws from the registered outputs
    if dr != 0 then
      undefine item;
      item.is_sync := dr = 3;
      for i : idx_t do
        item.delta[i] := 0;
      end;
      if dr = 1 then
        for j : 0..1 do
          if !isundefined(cu_q[j].idx) then
            item.delta[cu_q[j].idx] := cu_q[j].cnt;
            next_reported[cu_q[j].idx] := next_reported[cu_q[j].idx] + cu_q[j].cnt;
          endif;
        end;
      elsif dr = 2 then
        for i : idx_t do
          item.delta[i] := payload_q[i];
          next_reported[i] := next_reported[i] + payload_q[i];
        end;
      else
        undefine item.delta;
        for i : idx_t do
          item.sync[i] := sync_q[i];
          next_reported[i] := sync_q[i];
        end;
      endif;
    endif;

    -- Tracker applies the head credit item
    if lc then
      for i : idx_t do
        if item_q[0].is_sync then
          assert item_q[0].sync[i] <= outstanding[i] "sync value beyond consumed count";
          shift[i] := item_q[0].sync[i];
        else
          assert item_q[0].delta[i] <= outstanding[i] "more credits returned than consumed";
          shift[i] := item_q[0].delta[i];
        endif;
      end;
      for k : 0..LINK_DEPTH - 2 do
        item_q[k] := item_q[k + 1];
      end;
      undefine item_q[LINK_DEPTH - 1];
      item_count := item_count - 1;
    endif;

    -- Packer grants and debits in the same cycle
    if g != 0 then
      idx := elig_idx(first_src(g));
      granted[idx] := granted[idx] + head(first_src(g));
    endif;
    if g >= 4 then
      idx := elig_idx(second_src(g));
      granted[idx] := granted[idx] + head(second_src(g));
    endif;

    -- Granted messages land in the receive buffer
    for i : idx_t do
      if granted[i] > 0 then
        if i % 2 = 0 then
          assert occ[i] + granted[i] <= res_size(i / 2) "reserved pool exceeded";
        else
          assert rx_shared_occ() + granted[i] <= SHARED_SLOTS "shared pool exceeded";
          assert occ[i] + granted[i] <= VC_CAP "VC cap exceeded";
        endif;
        occ[i] := occ[i] + granted[i];
      endif;
    end;

    -- Register eligibility and return outputs from pre-edge state
    register_elig(granted);
    register_return();

    -- Clock edge
    if dr != 0 then
      item_q[item_count] := item;
      item_count := item_count + 1;
      since_draw := 0;
    else
      since_draw := 1;
    endif;
    for i : idx_t do
      assert next_reported[i] <= next_freed[i] "more credits reported than freed";
      assert outstanding[i] + granted[i] - shift[i] <= pool_limit(i) "sender view beyond pool";
      outstanding[i] := outstanding[i] + granted[i] - shift[i];
      freed[i] := next_freed[i] - shift[i];
      reported[i] := next_reported[i] - shift[i];
      sync_q[i] := sync_q[i] - shift[i];
      for k : 0..LINK_DEPTH - 1 do
        if k < item_count then
          if item_q[k].is_sync then
            item_q[k].sync[i] := item_q[k].sync[i] - shift[i];
          endif;
        endif;
      end;
    end;
  end;
end; end; end; end;

-- Every slot the sender counts as consumed is in the buffer or freed and
-- not yet returned.
invariant "credits are neither lost nor duplicated at the sender"
  forall i : idx_t do
    outstanding[i] = occ[i] + freed[i]
  end;

-- The tracker ends at exactly the reported count once the credit items
-- in flight land.
invariant "credits are neither lost nor duplicated on the return path"
  forall i : idx_t do
    future_returned(i) = reported[i]
  end;

invariant "shared pool within its size"
  shared_avail() >= 0;

liveness "every credit returns"
  forall i : idx_t do outstanding[i] = 0 end;
