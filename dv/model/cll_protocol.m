-- Ack, NAK and replay protocol of one link direction at 3-bit sequence numbers.
-- Left out: the reverse data direction (feedback flits carry no data), credits,
-- core reset and fresh restart, training and lane widths, and timer values
-- (timer expiry outside the bad lane, re-NAK ticks, the end of a count
-- interval, when a NAK copy leaves and whether the resend filter drops a NAK
-- are free choices). A forward flit is either lost unseen or arrives failed,
-- which NAKs the NAK front at once. A failed feedback flit is modeled as a
-- lost one.

const
  SEQ_SPACE : 8;
  SEQ_HALF : 4;
  REPLAY_DEPTH : 4;
  WINDOW : 3;            -- unacked flits, below SEQ_HALF as 511 is below 512
  REORDER_DEPTH : 2;
  ITEMS : 3;
  FIRST_SEQ : 6;         -- start near the top so the numbers wrap
  FWD_DEPTH : 2;         -- forward channel
  BWD_DEPTH : 1;         -- feedback channel
  LOSS_BUDGET : 2;
  RENEWAL_LOSS_BUDGET : 1; -- losses of a renewed number's resend or NAK
  LANE_FAULT_BUDGET : 1; -- lane failures, each retraining at once or failing flits
  REPLAY_LIMIT : 1;
  TX_NAK_DEPTH : 1;      -- a second NAK before the first is resent is dropped
  COPY_DEPTH : 1;        -- a second first NAK before the first copy leaves gets none
  USE_TIMER : true;

type
  seq_t : 0..SEQ_SPACE-1;
  item_t : 0..ITEMS-1;
  count_t : 0..ITEMS;

  fwd_flit_t : record
    is_data : boolean;
    seq : seq_t;
    item : item_t;       -- payload, undefined for an idle flit
  end;

  bwd_flit_t : record
    ack : seq_t;
    nak_seq : seq_t;
    nak_gbn : boolean;
  end;

  ro_entry_t : record
    valid : boolean;
    item : item_t;
    due : boolean;       -- NAK waiting to be sent
    first : boolean;     -- the due NAK is a first NAK and gets a copy
    naked : boolean;     -- NAK sent, number still missing
    aged : boolean;      -- one re-NAK tick has passed since the NAK
    renewed : boolean;   -- a resend has made the NAK due once already
    naks_left : 0..3;    -- check only: selective NAKs still allowed by the bound
  end;

var
  -- channels, oldest at index 0
  fwd : array [0..FWD_DEPTH-1] of fwd_flit_t;
  fwd_count : 0..FWD_DEPTH;
  bwd : array [0..BWD_DEPTH-1] of bwd_flit_t;
  bwd_count : 0..BWD_DEPTH;
  losses : 0..LOSS_BUDGET;
  renewal_losses : 0..RENEWAL_LOSS_BUDGET;
  lane_faults : 0..LANE_FAULT_BUDGET;
  lane_bad : boolean;

  -- sender
  tx_next : seq_t;
  tx_acked : seq_t;
  tx_item : count_t;
  tx_buf : array [0..REPLAY_DEPTH-1] of item_t;
  tx_naks : array [0..TX_NAK_DEPTH-1] of seq_t;
  tx_nak_count : 0..TX_NAK_DEPTH;
  tx_gbn : boolean;
  tx_gbn_ptr : seq_t;
  tx_timeout : boolean;
  tx_replays : 0..REPLAY_LIMIT+1;
  tx_count_clear : boolean; -- count cleared, interval not restarted since
  tx_resume_pass : boolean; -- the go-back-N under way was started by a resume
  tx_retrain : boolean;
  -- filter condition: resent since the receiver sent its first NAK, per entry
  tx_resent : array [0..REPLAY_DEPTH-1] of boolean;

  -- receiver
  rx_expected : seq_t;
  rx_release : seq_t;
  rx_nak_hi : seq_t;     -- NAK front: every number in [E, nak_hi) is stored or NAKed
  rx_sent : seq_t;       -- sent bound: good flits showed every number below it sent
  rx_gbn : boolean;
  rx_gbn_sent : boolean; -- a go-back-N NAK for rx_gbn_seq was sent this re-NAK period
  rx_gbn_seq : seq_t;
  rx_gbn_aged : boolean;
  rx_new_data : boolean; -- the last good data flit raised the sent bound
  rx_buf : array [0..REORDER_DEPTH-1] of ro_entry_t;
  rx_copies : array [0..COPY_DEPTH-1] of seq_t;
  rx_copy_count : 0..COPY_DEPTH;
  delivered : count_t;

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

function inc(a : seq_t) : seq_t;
begin
  return (a + 1) % SEQ_SPACE;
end;

function outstanding() : seq_t;
begin
  return dist(tx_next, inc(tx_acked));
end;

function entry(s : seq_t) : 0..REPLAY_DEPTH-1;
begin
  return s % REPLAY_DEPTH;
end;

function slot(s : seq_t) : 0..REORDER_DEPTH-1;
begin
  return s % REORDER_DEPTH;
end;

-- channel pushes and pops

procedure fwd_push(f : fwd_flit_t);
begin
  assert fwd_count < FWD_DEPTH "forward channel overrun";
  fwd[fwd_count] := f;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i : 0..FWD_DEPTH-1 do
    if i + 1 < fwd_count then
      fwd[i] := fwd[i+1];
    end;
  end;
  undefine fwd[fwd_count-1];
  fwd_count := fwd_count - 1;
end;

procedure bwd_push(f : bwd_flit_t);
begin
  assert bwd_count < BWD_DEPTH "backward channel overrun";
  bwd[bwd_count] := f;
  bwd_count := bwd_count + 1;
end;

procedure bwd_pop();
begin
  for i : 0..BWD_DEPTH-1 do
    if i + 1 < bwd_count then
      bwd[i] := bwd[i+1];
    end;
  end;
  undefine bwd[bwd_count-1];
  bwd_count := bwd_count - 1;
end;

-- sender

-- A resend of the oldest flit counts when it is a timer replay, the first
-- since the count was cleared, or when the count interval has ended. The
-- interval is read only here, so whether it has ended is chosen per resend.
-- No resend is counted while the go-back-N that a resume started is under
-- way, but each restarts the interval.
procedure tx_resend(s : seq_t; timer : boolean; ended : boolean; pass : boolean);
var f : fwd_flit_t;
begin
  assert !isundefined(tx_buf[entry(s)]) "replay of a freed entry";
  f.is_data := true;
  f.seq := s;
  f.item := tx_buf[entry(s)];
  fwd_push(f);
  tx_resent[entry(s)] := true;
  if s = inc(tx_acked) & (timer | tx_count_clear | ended) then
    tx_count_clear := false;
    if pass then
      -- not counted
    elsif tx_replays = REPLAY_LIMIT then
      tx_retrain := true;
      tx_replays := 0;
    else
      tx_replays := tx_replays + 1;
    end;
  end;
end;

procedure tx_nak_pop();
begin
  for i : 0..TX_NAK_DEPTH-1 do
    if i + 1 < tx_nak_count then
      tx_naks[i] := tx_naks[i+1];
    end;
  end;
  undefine tx_naks[tx_nak_count-1];
  tx_nak_count := tx_nak_count - 1;
end;

procedure tx_retire(a : seq_t);
begin
  while tx_acked != a do
    tx_acked := inc(tx_acked);
    undefine tx_buf[entry(tx_acked)];
    undefine tx_resent[entry(tx_acked)];
  end;
  tx_replays := 0;
  tx_count_clear := true;
  tx_timeout := false;
  if tx_gbn then
    if tx_gbn_ptr = tx_next then
      tx_gbn := false;
      undefine tx_gbn_ptr;
    elsif dist(tx_gbn_ptr, inc(tx_acked)) >= SEQ_HALF then
      -- the ack passed the replay pointer
      tx_gbn_ptr := inc(tx_acked);
      if tx_gbn_ptr = tx_next then
        tx_gbn := false;
        undefine tx_gbn_ptr;
      end;
    end;
  end;
  if !tx_gbn then
    tx_resume_pass := false;
  end;
end;

-- one flit slot of the mux: selective replay, timer, go-back-N, new, idle
ruleset ended : boolean do
rule "sender issues a flit"
  fwd_count < FWD_DEPTH & (!ended | !tx_count_clear)
==>
var f : fwd_flit_t;
    sent : boolean;
    n : seq_t;
begin
  sent := false;

  if tx_nak_count > 0 then
    n := tx_naks[0];
    tx_nak_pop();
    if dist(n, inc(tx_acked)) < outstanding() then
      tx_resend(n, false, ended, tx_resume_pass);
      sent := true;
    end;
  end;

  if !sent & tx_timeout then
    tx_timeout := false;
    if outstanding() > 0 then
      tx_resend(inc(tx_acked), true, ended, tx_resume_pass);
      sent := true;
    end;
  end;

  if !sent & tx_gbn then
    tx_resend(tx_gbn_ptr, false, ended, tx_resume_pass);
    tx_gbn_ptr := inc(tx_gbn_ptr);
    if tx_gbn_ptr = tx_next then
      tx_gbn := false;
      undefine tx_gbn_ptr;
      tx_resume_pass := false;
    end;
    sent := true;
  end;

  if !sent & tx_item < ITEMS & outstanding() < WINDOW then
    assert isundefined(tx_buf[entry(tx_next)]) "replay entry overwritten";
    tx_buf[entry(tx_next)] := tx_item;
    tx_resent[entry(tx_next)] := false;
    f.is_data := true;
    f.seq := tx_next;
    f.item := tx_item;
    fwd_push(f);
    tx_item := tx_item + 1;
    tx_next := inc(tx_next);
    sent := true;
  end;

  if !sent then
    f.is_data := false;
    f.seq := tx_next;
    undefine f.item;
    fwd_push(f);
  end;
end;
end;

-- the receiver will NAK the oldest flit again
function oldest_nak_pending() : boolean;
var s : seq_t;
begin
  s := inc(tx_acked);
  return dist(s, rx_expected) < dist(rx_nak_hi, rx_expected) &
         (rx_buf[slot(s)].due | rx_buf[slot(s)].naked);
end;

-- On the bad lane the timer waits while a re-NAK of the oldest flit is due,
-- as with RENAK_INTERVAL well below REPLAY_TIMEOUT, where each re-NAK resend
-- restarts the timer. The count interval is then the only way to the limit.
rule "replay timer expires"
  USE_TIMER & outstanding() > 0 & !tx_timeout & !(lane_bad & oldest_nak_pending())
==>
begin
  tx_timeout := true;
end;

-- The resend filter drops a selective NAK of a flit resent in the last few
-- issue slots. Without time we let it drop, or not, any selective NAK in the
-- window whose flit was resent after the receiver sent its first NAK. The
-- ack is applied before the NAK is measured, as in the sender.
function nak_filterable(f : bwd_flit_t) : boolean;
var acked : seq_t;
    d : seq_t;
begin
  if f.nak_seq = f.ack | f.nak_gbn then
    return false;
  end;
  acked := tx_acked;
  d := dist(f.ack, tx_acked);
  if d > 0 & d <= outstanding() then
    acked := f.ack;
  end;
  d := dist(f.nak_seq, inc(acked));
  return d < dist(tx_next, inc(acked)) & tx_resent[entry(f.nak_seq)];
end;

ruleset filtered : boolean do
rule "sender takes feedback"
  bwd_count > 0 & (!filtered | nak_filterable(bwd[0]))
==>
var f : bwd_flit_t;
    d : seq_t;
begin
  f := bwd[0];
  bwd_pop();

  -- cumulative ack
  d := dist(f.ack, tx_acked);
  if d > 0 then
    if d <= outstanding() then
      tx_retire(f.ack);
    else
      assert d >= SEQ_HALF "ack ahead of the last flit sent";
    end;
  end;

  -- NAK
  if f.nak_seq != f.ack then
    d := dist(f.nak_seq, inc(tx_acked));
    if f.nak_gbn then
      if d < outstanding() then
        tx_gbn := true;
        tx_gbn_ptr := f.nak_seq;
        tx_resume_pass := false;
      else
        assert d = outstanding() | d >= SEQ_HALF "go-back-N NAK ahead of the last flit sent";
      end;
    else
      -- a selective NAK of a failed flit may name a number not sent yet
      if d < outstanding() then
        if filtered then
          cover "NAK filtered" true;
        elsif tx_nak_count < TX_NAK_DEPTH then
          tx_naks[tx_nak_count] := f.nak_seq;
          tx_nak_count := tx_nak_count + 1;
        end;
      end;
    end;
  end;
end;
end;

-- receiver

function rx_buffered() : boolean;
begin
  for i : 0..REORDER_DEPTH-1 do
    if rx_buf[i].valid then
      return true;
    end;
  end;
  return false;
end;

procedure rx_copy_pop();
begin
  for i : 0..COPY_DEPTH-1 do
    if i + 1 < rx_copy_count then
      rx_copies[i] := rx_copies[i+1];
    end;
  end;
  undefine rx_copies[rx_copy_count-1];
  rx_copy_count := rx_copy_count - 1;
end;

procedure rx_copy_remove(s : seq_t);
var kept : 0..COPY_DEPTH;
begin
  kept := 0;
  for i : 0..COPY_DEPTH-1 do
    if i < rx_copy_count then
      if rx_copies[i] != s then
        rx_copies[kept] := rx_copies[i];
        kept := kept + 1;
      end;
    end;
  end;
  for i : 0..COPY_DEPTH-1 do
    if i >= kept then
      undefine rx_copies[i];
    end;
  end;
  rx_copy_count := kept;
end;

procedure rx_copy_push(s : seq_t);
begin
  if rx_copy_count < COPY_DEPTH then
    rx_copies[rx_copy_count] := s;
    rx_copy_count := rx_copy_count + 1;
  else
    cover "NAK copy dropped on a full queue" true;
  end;
end;

-- NAK due again after a resend or a re-NAK tick
procedure rx_nak_again(s : seq_t);
begin
  rx_buf[slot(s)].naked := false;
  rx_buf[slot(s)].aged := false;
  rx_buf[slot(s)].due := true;
end;

-- The copy of a number whose flit is stored or passed or whose NAK state is
-- cleared is dropped here, where the receiver drops it as it comes up. A
-- stale copy left in the queue costs many states and only withholds copies.
procedure rx_clear_nak(s : seq_t);
begin
  rx_copy_remove(s);
  rx_buf[slot(s)].due := false;
  rx_buf[slot(s)].first := false;
  rx_buf[slot(s)].naked := false;
  rx_buf[slot(s)].aged := false;
  rx_buf[slot(s)].renewed := false;
  undefine rx_buf[slot(s)].naks_left;
end;

-- first NAK of a number: the first send, its copy and one renewal, plus one
-- per re-NAK
procedure rx_first_nak(s : seq_t);
begin
  rx_buf[slot(s)].due := true;
  rx_buf[slot(s)].first := true;
  rx_buf[slot(s)].naks_left := 3;
end;

procedure rx_deliver(i : item_t);
begin
  assert i = delivered "delivered out of order, twice or with a gap";
  delivered := delivered + 1;
end;

-- mark every number in [nak_hi, limit) for a NAK, limit clipped to R + depth
procedure rx_nak_below(limit : seq_t);
var top : seq_t;
begin
  top := limit;
  if dist(top, rx_release) > REORDER_DEPTH then
    top := (rx_release + REORDER_DEPTH) % SEQ_SPACE;
  end;
  while dist(top, rx_expected) > dist(rx_nak_hi, rx_expected) do
    assert !rx_buf[slot(rx_nak_hi)].valid "NAK of a stored flit";
    rx_first_nak(rx_nak_hi);
    rx_nak_hi := inc(rx_nak_hi);
  end;
end;

-- numbers from the sent bound up were NAKed early and never sent: forget them
procedure rx_pull_back();
begin
  if dist(rx_nak_hi, rx_expected) > dist(rx_sent, rx_expected) then
    while rx_nak_hi != rx_sent do
      rx_nak_hi := (rx_nak_hi + SEQ_SPACE - 1) % SEQ_SPACE;
      assert rx_buf[slot(rx_nak_hi)].due | rx_buf[slot(rx_nak_hi)].naked "pull-back over an unNAKed number";
      assert !rx_buf[slot(rx_nak_hi)].valid "pull-back over a stored flit";
      rx_clear_nak(rx_nak_hi);
    end;
  end;
end;

-- a flit seen ahead of E shows that its number was sent; a data flit notes
-- whether it was new
procedure rx_saw_sent(limit : seq_t; is_data : boolean);
var raised : boolean;
begin
  raised := dist(limit, rx_expected) < SEQ_HALF & dist(limit, rx_expected) > dist(rx_sent, rx_expected);
  if raised then
    rx_sent := limit;
  end;
  if is_data then
    rx_new_data := raised;
  end;
end;

-- one go-back-N NAK per E and re-NAK period
procedure rx_overflow();
begin
  if !(rx_gbn_sent & rx_gbn_seq = rx_expected) then
    rx_gbn := true;
  end;
end;

procedure rx_gbn_forget();
begin
  rx_gbn_sent := false;
  undefine rx_gbn_seq;
  rx_gbn_aged := false;
end;

-- a failed flit NAKs the NAK front at once
procedure rx_fail();
begin
  if rx_new_data & dist(rx_nak_hi, rx_release) < REORDER_DEPTH then
    assert !rx_buf[slot(rx_nak_hi)].valid "early NAK of a stored flit";
    rx_first_nak(rx_nak_hi);
    rx_nak_hi := inc(rx_nak_hi);
  end;
end;

procedure rx_store(s : seq_t; i : item_t);
begin
  rx_buf[slot(s)].valid := true;
  rx_buf[slot(s)].item := i;
  rx_clear_nak(s);
end;

rule "receiver takes a flit"
  fwd_count > 0 & !lane_bad
==>
var f : fwd_flit_t;
    ahead : seq_t;
    old_expected : seq_t;
    n : seq_t;
begin
  f := fwd[0];
  fwd_pop();
  ahead := dist(f.seq, rx_expected);
  old_expected := rx_expected;

  if !f.is_data then
    if ahead < SEQ_HALF then
      rx_saw_sent(f.seq, false);
      rx_pull_back();
    end;
    if ahead > 0 & ahead < SEQ_HALF then
      rx_nak_below(f.seq);
    end;

  elsif ahead = 0 then
    rx_saw_sent(inc(f.seq), true);
    if rx_release = rx_expected & !rx_buffered() then
      -- pass through
      rx_deliver(f.item);
      rx_clear_nak(f.seq);
      rx_expected := inc(rx_expected);
      rx_release := rx_expected;
    elsif dist(f.seq, rx_release) < REORDER_DEPTH then
      rx_store(f.seq, f.item);
      while rx_buf[slot(rx_expected)].valid & dist(rx_expected, rx_release) < REORDER_DEPTH do
        rx_expected := inc(rx_expected);
      end;
    else
      rx_overflow();
    end;
    if dist(rx_nak_hi, old_expected) < dist(rx_expected, old_expected) then
      rx_nak_hi := rx_expected;
    end;

  elsif ahead < SEQ_HALF then
    -- renew the NAK of each missing number below a resend, once per number
    if ahead < dist(rx_sent, rx_expected) then
      for i : 0..REORDER_DEPTH-1 do
        n := (rx_expected + i) % SEQ_SPACE;
        if dist(n, rx_expected) < ahead & rx_buf[slot(n)].naked then
          if rx_buf[slot(n)].renewed then
            cover "resend above a renewed missing number" true;
            cover "resend above a renewed missing number during a go-back-N" tx_gbn;
          else
            rx_nak_again(n);
            rx_buf[slot(n)].renewed := true;
          end;
        end;
      end;
    end;
    rx_saw_sent(inc(f.seq), true);
    if dist(f.seq, rx_release) < REORDER_DEPTH then
      if !rx_buf[slot(f.seq)].valid then
        rx_nak_below(f.seq);
        rx_store(f.seq, f.item);
        if dist(rx_nak_hi, rx_expected) <= ahead then
          rx_nak_hi := inc(f.seq);
        end;
      else
        assert rx_buf[slot(f.seq)].item = f.item "duplicate with other payload";
      end;
    else
      rx_overflow();
    end;
  else
    -- a resend behind E
    rx_new_data := false;
  end;

  if rx_gbn_sent & rx_gbn_seq != rx_expected then
    rx_gbn_forget();
  end;
end;

rule "receiver releases a buffered flit"
  rx_release != rx_expected
==>
begin
  assert rx_buf[slot(rx_release)].valid "release of an empty entry";
  rx_deliver(rx_buf[slot(rx_release)].item);
  rx_buf[slot(rx_release)].valid := false;
  undefine rx_buf[slot(rx_release)].item;
  rx_release := inc(rx_release);
end;

-- a selective NAK of a number that is missing and waits on its NAK
procedure rx_count_nak(s : seq_t);
begin
  assert dist(s, rx_expected) < dist(rx_nak_hi, rx_expected) & !rx_buf[slot(s)].valid
    "selective NAK of a number not missing";
  assert rx_buf[slot(s)].naks_left > 0 "selective NAKs of one number past the bound";
  rx_buf[slot(s)].naks_left := rx_buf[slot(s)].naks_left - 1;
  rx_buf[slot(s)].naked := true;
  rx_buf[slot(s)].aged := false;
end;

-- the copy's number is still missing, NAKed and not due again
function copy_waits(s : seq_t) : boolean;
begin
  return dist(s, rx_expected) < dist(rx_nak_hi, rx_expected) & !rx_buf[slot(s)].valid &
         rx_buf[slot(s)].naked & !rx_buf[slot(s)].due;
end;

function copy_goes() : boolean;
begin
  if rx_copy_count = 0 | rx_gbn then
    return false;
  end;
  return copy_waits(rx_copies[0]);
end;

-- Every outgoing flit takes one NAK: go-back-N first, then the copy at the
-- queue head when it is ripe, then the oldest due. The copy is ripe 9 and 10
-- flits after its first NAK, so here it comes up once, on any later flit. It
-- is dropped when it comes up behind a go-back-N NAK, which stands for a copy
-- that missed both its flits, or when its number is due again. A flit that
-- carries a copy can also be lost as it leaves, so the cover point needs no
-- copy flag in the feedback flits. A feedback flit lost later may carry a
-- copy too.
ruleset ripe : boolean; lost : boolean do
rule "receiver sends feedback"
  bwd_count < BWD_DEPTH & (!ripe | rx_copy_count > 0) &
  (!lost | (ripe & copy_goes() & losses < LOSS_BUDGET))
==>
var f : bwd_flit_t;
    s : seq_t;
    found : boolean;
    copy_sent : boolean;
begin
  f.ack := (rx_release + SEQ_SPACE - 1) % SEQ_SPACE;
  f.nak_seq := f.ack;
  f.nak_gbn := false;
  copy_sent := false;
  if rx_gbn then
    rx_gbn := false;
    f.nak_seq := rx_expected;
    f.nak_gbn := true;
    rx_gbn_sent := true;
    rx_gbn_seq := rx_expected;
    rx_gbn_aged := false;
    if ripe then
      cover "NAK copy dropped behind a go-back-N NAK" true;
      rx_copy_pop();
    end;
  else
    if ripe then
      s := rx_copies[0];
      rx_copy_pop();
      if copy_waits(s) then
        cover "NAK copy sent after a renewal of its number" rx_buf[slot(s)].renewed;
        rx_count_nak(s);
        f.nak_seq := s;
        copy_sent := true;
      else
        cover "NAK copy dropped as its number no longer waits" true;
      end;
    end;

    if !copy_sent then
      s := rx_expected;
      found := false;
      while !found & s != rx_nak_hi do
        if rx_buf[slot(s)].due then
          found := true;
        else
          s := inc(s);
        end;
      end;
      if found then
        rx_count_nak(s);
        rx_buf[slot(s)].due := false;
        if rx_buf[slot(s)].first then
          rx_buf[slot(s)].first := false;
          rx_copy_push(s);
          if dist(s, inc(tx_acked)) < outstanding() then
            tx_resent[entry(s)] := false;
          end;
        end;
        f.nak_seq := s;
      end;
    end;
  end;

  if lost then
    cover "NAK copy lost" true;
    losses := losses + 1;
  else
    cover "NAK copy sent" copy_sent;
    bwd_push(f);
  end;
end;
end;

-- a NAK still unanswered after a full tick is queued again
rule "re-NAK tick"
  rx_gbn_sent | exists i : 0..REORDER_DEPTH-1 do rx_buf[i].naked end
==>
var n : seq_t;
begin
  if rx_gbn_sent then
    if rx_gbn_aged then
      rx_gbn_forget();
    else
      rx_gbn_aged := true;
    end;
  end;
  for i : 0..REORDER_DEPTH-1 do
    n := (rx_release + i) % SEQ_SPACE;
    if rx_buf[slot(n)].naked then
      if rx_buf[slot(n)].aged then
        cover "re-NAK of a renewed number" rx_buf[slot(n)].renewed;
        rx_nak_again(n);
        rx_buf[slot(n)].naks_left := rx_buf[slot(n)].naks_left + 1;
      else
        rx_buf[slot(n)].aged := true;
      end;
    end;
  end;
end;

-- faults

-- the flit is a resend of a number whose NAK a resend has renewed
function renewed_resend(f : fwd_flit_t) : boolean;
begin
  return f.is_data & dist(f.seq, rx_expected) < dist(rx_nak_hi, rx_expected) &
         rx_buf[slot(f.seq)].renewed;
end;

rule "forward flit lost"
  fwd_count > 0 & losses < LOSS_BUDGET & !lane_bad
==>
begin
  fwd_pop();
  losses := losses + 1;
end;

rule "forward flit fails"
  fwd_count > 0 & losses < LOSS_BUDGET & !lane_bad
==>
begin
  fwd_pop();
  losses := losses + 1;
  rx_fail();
end;

-- A lane that keeps its lock but fails every forward flit until the replay
-- limit retrains. It comes before any other loss and takes the whole loss
-- budget, which keeps the state count down.
rule "lane goes bad"
  lane_faults < LANE_FAULT_BUDGET & losses = 0
==>
begin
  lane_bad := true;
  lane_faults := lane_faults + 1;
  losses := LOSS_BUDGET;
end;

rule "forward flit fails on the bad lane"
  fwd_count > 0 & lane_bad
==>
begin
  fwd_pop();
  rx_fail();
end;

rule "feedback flit lost"
  bwd_count > 0 & losses < LOSS_BUDGET
==>
begin
  bwd_pop();
  losses := losses + 1;
end;

-- One more loss, kept for a number whose NAK a resend has renewed. With two
-- losses a renewal already uses both, and a third general loss costs too
-- many states.
rule "resend of a renewed number lost"
  fwd_count > 0 & !lane_bad & renewal_losses < RENEWAL_LOSS_BUDGET & renewed_resend(fwd[0])
==>
begin
  cover "resend of a renewed number lost" true;
  cover "resend of a renewed number lost during a go-back-N" tx_gbn;
  fwd_pop();
  renewal_losses := renewal_losses + 1;
end;

rule "resend of a renewed number fails"
  fwd_count > 0 & !lane_bad & renewal_losses < RENEWAL_LOSS_BUDGET & renewed_resend(fwd[0])
==>
begin
  cover "resend of a renewed number fails" true;
  fwd_pop();
  renewal_losses := renewal_losses + 1;
  rx_fail();
end;

rule "NAK of a renewed number lost"
  bwd_count > 0 & renewal_losses < RENEWAL_LOSS_BUDGET &
  bwd[0].nak_seq != bwd[0].ack & !bwd[0].nak_gbn &
  dist(bwd[0].nak_seq, rx_expected) < dist(rx_nak_hi, rx_expected) &
  rx_buf[slot(bwd[0].nak_seq)].renewed
==>
begin
  cover "NAK of a renewed number lost" true;
  bwd_pop();
  renewal_losses := renewal_losses + 1;
end;

-- retrain: flush both pipes, resume go-back-N from the receiver's E
procedure retrain();
var d : seq_t;
begin
  undefine fwd;
  fwd_count := 0;
  undefine bwd;
  bwd_count := 0;
  undefine tx_naks;
  tx_nak_count := 0;
  tx_timeout := false;
  tx_replays := 0;
  tx_count_clear := true;
  tx_retrain := false;
  lane_bad := false;
  undefine rx_copies;
  rx_copy_count := 0;

  d := dist(rx_expected, inc(tx_acked));
  assert d <= outstanding() "resume point outside the window";
  if d > 0 then
    tx_retire((rx_expected + SEQ_SPACE - 1) % SEQ_SPACE);
  end;
  for i : 0..WINDOW-1 do
    if i < outstanding() then
      tx_resent[entry((tx_acked + 1 + i) % SEQ_SPACE)] := false;
    end;
  end;

  -- every NAKed number is due again as a first NAK, the early NAKs beyond S
  -- are forgotten
  for i : 0..REORDER_DEPTH-1 do
    if rx_buf[i].naked then
      rx_buf[i].naked := false;
      rx_buf[i].aged := false;
      rx_buf[i].due := true;
    end;
    rx_buf[i].renewed := false;
    if rx_buf[i].due then
      rx_buf[i].first := true;
      rx_buf[i].naks_left := 3;
    end;
  end;
  rx_pull_back();
  rx_gbn_forget();
  rx_new_data := false;
  if rx_expected != tx_next then
    tx_gbn := true;
    tx_gbn_ptr := rx_expected;
  else
    tx_gbn := false;
    undefine tx_gbn_ptr;
  end;
  tx_resume_pass := tx_gbn;
end;

rule "retrain on replay limit"
  tx_retrain
==>
begin
  retrain();
end;

rule "retrain on lane failure"
  lane_faults < LANE_FAULT_BUDGET
==>
begin
  lane_faults := lane_faults + 1;
  retrain();
end;

startstate
begin
  undefine fwd;
  fwd_count := 0;
  undefine bwd;
  bwd_count := 0;
  losses := 0;
  renewal_losses := 0;
  lane_faults := 0;
  lane_bad := false;

  tx_next := FIRST_SEQ;
  tx_acked := FIRST_SEQ - 1;
  tx_item := 0;
  undefine tx_buf;
  undefine tx_naks;
  tx_nak_count := 0;
  tx_gbn := false;
  undefine tx_gbn_ptr;
  tx_timeout := false;
  tx_replays := 0;
  tx_count_clear := true;
  tx_resume_pass := false;
  tx_retrain := false;
  undefine tx_resent;

  rx_expected := FIRST_SEQ;
  rx_release := FIRST_SEQ;
  rx_nak_hi := FIRST_SEQ;
  rx_sent := FIRST_SEQ;
  rx_gbn := false;
  rx_gbn_forget();
  rx_new_data := false;
  for i : 0..REORDER_DEPTH-1 do
    rx_buf[i].valid := false;
    undefine rx_buf[i].item;
    rx_buf[i].due := false;
    rx_buf[i].first := false;
    rx_buf[i].naked := false;
    rx_buf[i].aged := false;
    rx_buf[i].renewed := false;
    undefine rx_buf[i].naks_left;
  end;
  undefine rx_copies;
  rx_copy_count := 0;
  delivered := 0;
end;

-- invariants

invariant "reorder window"
  dist(rx_expected, rx_release) <= REORDER_DEPTH;

invariant "NAK range inside the reorder window"
  dist(rx_nak_hi, rx_expected) <= dist((rx_release + REORDER_DEPTH) % SEQ_SPACE, rx_expected);

invariant "sent bound between E and the sender"
  dist(rx_sent, rx_expected) <= dist(tx_next, rx_expected);

invariant "NAK state matches the NAK front"
  forall i : 0..REORDER_DEPTH-1 do
    dist((rx_release + i) % SEQ_SPACE, rx_expected) < dist(rx_nak_hi, rx_expected)
      -> (rx_buf[slot((rx_release + i) % SEQ_SPACE)].valid | rx_buf[slot((rx_release + i) % SEQ_SPACE)].due |
          rx_buf[slot((rx_release + i) % SEQ_SPACE)].naked)
  end;

invariant "nothing stored or NAKed from the NAK front on"
  forall i : 0..REORDER_DEPTH-1 do
    (dist((rx_release + i) % SEQ_SPACE, rx_release) >= dist(rx_nak_hi, rx_release) &
     dist((rx_release + i) % SEQ_SPACE, rx_release) < REORDER_DEPTH)
      -> !(rx_buf[slot((rx_release + i) % SEQ_SPACE)].valid | rx_buf[slot((rx_release + i) % SEQ_SPACE)].due |
           rx_buf[slot((rx_release + i) % SEQ_SPACE)].naked | rx_buf[slot((rx_release + i) % SEQ_SPACE)].aged |
           rx_buf[slot((rx_release + i) % SEQ_SPACE)].renewed)
  end;

invariant "renewed mark only on a NAKed missing number"
  forall i : 0..REORDER_DEPTH-1 do
    rx_buf[i].renewed -> (!rx_buf[i].valid & (rx_buf[i].due | rx_buf[i].naked))
  end;

invariant "renewed numbers below the sent bound"
  forall i : 0..REORDER_DEPTH-1 do
    rx_buf[slot((rx_release + i) % SEQ_SPACE)].renewed ->
      dist((rx_release + i) % SEQ_SPACE, rx_expected) < dist(rx_sent, rx_expected)
  end;

invariant "NAK due or sent, never both"
  forall i : 0..REORDER_DEPTH-1 do
    !(rx_buf[i].due & rx_buf[i].naked)
  end;

invariant "first NAK mark only on a due number"
  forall i : 0..REORDER_DEPTH-1 do
    rx_buf[i].first -> rx_buf[i].due
  end;

invariant "sender window"
  outstanding() <= WINDOW;

invariant "receiver never passes the sender"
  dist(tx_next, rx_expected) < SEQ_HALF;

invariant "delivered matches the receiver"
  (delivered + FIRST_SEQ) % SEQ_SPACE = rx_release;

invariant "every unacked flit is held"
  forall i : 0..WINDOW-1 do
    i < outstanding() -> !isundefined(tx_buf[entry((tx_acked + 1 + i) % SEQ_SPACE)])
  end;

liveness "every item delivered and acked"
  delivered = ITEMS & tx_item = ITEMS & outstanding() = 0;
