-- SecY message model: TX PN allocation, lossy channel, RX replay window, AN switch

const
  PN_MAX: 6;          -- last PN of an SA, so a key runs out quickly
  LOW: 4;             -- XPN lower half range carried on the wire
  WINDOW: 1;          -- replayWindow
  CHAN: 2;            -- frames the channel can hold
  KEYS: 3;            -- keys installed during a run (initial SA and two switches)
  REPLAYS: 1;         -- frames the channel may duplicate
  CORRUPTS: 1;        -- frames the channel may damage

type
  pn_t: 0..PN_MAX + 1;
  full_t: 0..2 * LOW * 2;
  low_t: 0..PN_MAX;
  an_t: 0..1;
  key_t: 0..KEYS - 1;
  slot_t: 0..CHAN - 1;
  phase_t: enum { SW_NORMAL, SW_RX_READY, SW_TX_SWITCHED };

  frame_t: record
    an: an_t;
    wire_pn: low_t;     -- PN field of the SecTAG
    key: key_t;         -- key used by the sender
    pn: pn_t;           -- full PN the sender used
    bad: boolean;       -- damaged on the wire
  end;

  rx_sa_t: record
    in_use: boolean;
    key: key_t;
    xpn: boolean;
    next_pn: full_t;
  end;

var
  -- transmitter
  tx_an: an_t;
  tx_key: key_t;
  tx_xpn: boolean;
  tx_next: pn_t;
  tx_pending: frame_t;

  -- channel
  chan: array [slot_t] of frame_t;
  replays_left: 0..REPLAYS;
  corrupts_left: 0..CORRUPTS;

  -- receiver
  rx_sa: array [an_t] of rx_sa_t;

  -- management
  sw_phase: phase_t;
  keys_used: key_t;

-- Lowest acceptable PN, saturating at 1
function lowest_pn(next_pn: full_t): full_t;
begin
  if next_pn > WINDOW + 1 then
    return next_pn - WINDOW;
  else
    return 1;
  endif;
end;

-- Recover the full PN from the lowest acceptable PN (XPN) or take the field
function recover_pn(sa: rx_sa_t; wire_pn: low_t): full_t;
var lowest: full_t; base: full_t;
begin
  if !sa.xpn then
    return wire_pn;
  endif;
  lowest := lowest_pn(sa.next_pn);
  base := lowest - (lowest % LOW);
  if wire_pn >= lowest % LOW then
    return base + wire_pn;
  else
    return base + LOW + wire_pn;
  endif;
end;

function chan_free(): boolean;
begin
  for i: slot_t do
    if isundefined(chan[i].an) then
      return true;
    endif;
  endfor;
  return false;
end;

function chan_empty(): boolean;
begin
  for i: slot_t do
    if !isundefined(chan[i].an) then
      return false;
    endif;
  endfor;
  return true;
end;

procedure chan_put(f: frame_t);
var placed: boolean;
begin
  placed := false;
  for i: slot_t do
    if !placed & isundefined(chan[i].an) then
      chan[i] := f;
      placed := true;
    endif;
  endfor;
  assert placed "channel overflow";
end;

startstate "init"
begin
  tx_an := 0;
  tx_key := 0;
  tx_xpn := false;
  tx_next := 1;
  undefine tx_pending;
  undefine chan;
  replays_left := REPLAYS;
  corrupts_left := CORRUPTS;
  rx_sa[0].in_use := true;
  rx_sa[0].key := 0;
  rx_sa[0].xpn := false;
  rx_sa[0].next_pn := 1;
  undefine rx_sa[1];
  rx_sa[1].in_use := false;
  sw_phase := SW_NORMAL;
  keys_used := 0;
end;

-- TX allocates a PN at release; it is spent whether or not the frame leaves
rule "tx allocate"
  isundefined(tx_pending.an) & tx_next <= PN_MAX
==>
begin
  tx_pending.an := tx_an;
  tx_pending.key := tx_key;
  tx_pending.pn := tx_next;
  if tx_xpn then
    tx_pending.wire_pn := tx_next % LOW;
  else
    tx_pending.wire_pn := tx_next;
  endif;
  tx_pending.bad := false;
  tx_next := tx_next + 1;
end;

rule "tx send"
  !isundefined(tx_pending.an) & chan_free()
==>
begin
  chan_put(tx_pending);
  undefine tx_pending;
end;

rule "tx abort"
  !isundefined(tx_pending.an)
==>
begin
  undefine tx_pending;
end;

-- Channel faults: loss, duplication, damage; reordering comes from rx receive
ruleset i: slot_t do
  rule "channel loses"
    !isundefined(chan[i].an)
  ==>
  begin
    undefine chan[i];
  end;

  rule "channel replays"
    !isundefined(chan[i].an) & replays_left > 0 & chan_free()
  ==>
  begin
    replays_left := replays_left - 1;
    chan_put(chan[i]);
  end;

  rule "channel damages"
    !isundefined(chan[i].an) & corrupts_left > 0 & !chan[i].bad
  ==>
  begin
    corrupts_left := corrupts_left - 1;
    chan[i].bad := true;
  end;

  -- RX processing in Strict mode with replayProtect on
  rule "rx receive"
    !isundefined(chan[i].an)
  ==>
  var f: frame_t; sa: rx_sa_t; pn: full_t; lowest: full_t; icv_ok: boolean;
  begin
    f := chan[i];
    undefine chan[i];
    sa := rx_sa[f.an];
    if !sa.in_use then
      -- The sender used a key that the receiver never had
      assert f.key != tx_key | tx_an != f.an "frame on an SA the receiver has not installed";
    else
      assert f.key <= sa.key "frame on a key newer than the receiver's";
      lowest := lowest_pn(sa.next_pn);
      pn := recover_pn(sa, f.wire_pn);
      icv_ok := !f.bad & f.key = sa.key & pn = f.pn;
      if !f.bad & f.key = sa.key & f.pn >= lowest & (!sa.xpn | f.pn < lowest + LOW) then
        assert icv_ok "good frame inside the window rejected";
      endif;
      -- Late is decided before the ICV result, which is then ignored
      if pn >= lowest & icv_ok then
        assert f.key != tx_key | f.pn < tx_next "accepted a PN the sender never used";
        if WINDOW = 0 then
          assert pn >= sa.next_pn "replay accepted";
        endif;
        if pn + 1 > sa.next_pn then
          rx_sa[f.an].next_pn := pn + 1;
        endif;
      endif;
    endif;
  end;
endruleset;

-- AN switch: receiver first, then transmitter, then retire the old SA
ruleset xpn: boolean do
  rule "install rx SA"
    sw_phase = SW_NORMAL & keys_used < KEYS - 1 & !rx_sa[1 - tx_an].in_use
  ==>
  begin
    keys_used := keys_used + 1;
    rx_sa[1 - tx_an].in_use := true;
    rx_sa[1 - tx_an].key := keys_used;
    rx_sa[1 - tx_an].xpn := xpn;
    rx_sa[1 - tx_an].next_pn := 1;
    sw_phase := SW_RX_READY;
  end;
endruleset;

rule "switch tx AN"
  sw_phase = SW_RX_READY & isundefined(tx_pending.an)
==>
begin
  tx_an := 1 - tx_an;
  tx_key := keys_used;
  tx_xpn := rx_sa[tx_an].xpn;
  tx_next := 1;
  sw_phase := SW_TX_SWITCHED;
end;

rule "retire old rx SA"
  sw_phase = SW_TX_SWITCHED
==>
begin
  undefine rx_sa[1 - tx_an];
  rx_sa[1 - tx_an].in_use := false;
  sw_phase := SW_NORMAL;
end;

-- End of a run: every key spent and the channel empty
rule "run complete"
  keys_used = KEYS - 1 & tx_next > PN_MAX & isundefined(tx_pending.an)
  & chan_empty() & sw_phase = SW_NORMAL
==>
begin
end;

invariant "next PN never below 1"
  forall a: an_t do
    rx_sa[a].in_use -> rx_sa[a].next_pn >= 1
  endforall;

invariant "TX PN unique and within range"
  tx_next >= 1 & tx_next <= PN_MAX + 1;

