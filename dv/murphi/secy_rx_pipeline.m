-- ul_secy_rx pipeline, one rule per clock cycle

const
  LOW: 4;             -- XPN lower half range carried on the wire
  PN_MAX: 5;          -- largest full PN a sender uses
  WINDOW: 1;          -- replayWindow
  QDEPTH: 2;          -- frames between SecTAG parse and commit
  RDEPTH: 1;          -- record FIFO entries
  GEN_MOD: 2;         -- generation numbers wrap quickly on purpose
  KEYS: 2;            -- keys installed during a run, plus one foreign key
  MISMATCH_RULE: true;  -- commit fails a frame whose recovered PN moved
  STICKY_STALE: true;   -- in-flight frames note every generation change

type
  full_t: 0..3 * LOW;
  wire_t: 0..LOW - 1;
  gen_t: 0..GEN_MOD - 1;
  key_t: 0..KEYS;     -- KEYS is a key the receiver never had
  qidx_t: 0..QDEPTH - 1;
  verdict_t: enum { V_OK, V_LATE, V_INVALID, V_NO_SA };
  op_t: enum { OP_NONE, OP_DISABLE, OP_ENABLE, OP_INSTALL };

  entry_t: record
    pn_true: full_t;    -- full PN the sender used
    key: key_t;         -- key the sender used
    usable_p: boolean;  -- SA in use at parse
    gen_p: gen_t;
    pn_p: full_t;       -- recovered at parse, goes into the IV
    key_p: key_t;       -- key read for the keystream
    done: boolean;      -- ICV result known
    icv_ok: boolean;
    stale: boolean;
  end;

var
  -- SA table entry and receive state of the one SA modelled
  sa_in_use: boolean;
  sa_gen: gen_t;
  sa_key: key_t;
  sa_next: full_t;
  installs: 0..KEYS - 1;

  queue: array [qidx_t] of entry_t;
  queue_count: 0..QDEPTH;

  rec_count: 0..RDEPTH;

function lowest_pn(next_pn: full_t): full_t;
begin
  if next_pn > WINDOW + 1 then
    return next_pn - WINDOW;
  else
    return 1;
  endif;
end;

function recover_pn(next_pn: full_t; wire: wire_t): full_t;
var lowest: full_t; base: full_t;
begin
  lowest := lowest_pn(next_pn);
  base := lowest - (lowest % LOW);
  if wire >= lowest % LOW then
    return base + wire;
  else
    return base + LOW + wire;
  endif;
end;

startstate "reset"
begin
  sa_in_use := true;
  sa_gen := 0;
  sa_key := 0;
  sa_next := 1;
  installs := 0;
  undefine queue;
  queue_count := 0;
  rec_count := 0;
end;

ruleset in_pn: 0..PN_MAX; in_key_ok: boolean;
        go_done: boolean; dma_pop: boolean; op: op_t do
  rule "cycle"
    (in_pn != 0 | in_key_ok) &
    (op != OP_ENABLE | !sa_in_use) &
    (op != OP_INSTALL | (!sa_in_use & installs < KEYS - 1))
  ==>
  var
    head: entry_t;
    pn_c: full_t;
    usable_c: boolean;
    verdict: verdict_t;
    ref: verdict_t;
    pn_ref: full_t;
    committed: boolean;
    finished: boolean;
    new_next: full_t;
    fresh: entry_t;
    old_count: 0..QDEPTH;
  begin
    new_next := sa_next;
    committed := false;
    old_count := queue_count;

    -- Commit the head frame in order, against the state as it is now
    if queue_count > 0 & queue[0].done & rec_count < RDEPTH then
      head := queue[0];
      pn_c := recover_pn(sa_next, head.pn_true % LOW);
      usable_c := sa_in_use & sa_gen = head.gen_p & !head.stale;
      if !head.usable_p | !usable_c then
        verdict := V_NO_SA;
      elsif pn_c < lowest_pn(sa_next) then
        verdict := V_LATE;
      elsif !head.icv_ok | (MISMATCH_RULE & pn_c != head.pn_p) then
        verdict := V_INVALID;
      else
        verdict := V_OK;
      endif;

      -- One frame at a time, with the key store and state of this cycle
      pn_ref := recover_pn(sa_next, head.pn_true % LOW);
      if !sa_in_use then
        ref := V_NO_SA;
      elsif pn_ref < lowest_pn(sa_next) then
        ref := V_LATE;
      elsif head.key != sa_key | pn_ref != head.pn_true then
        ref := V_INVALID;
      else
        ref := V_OK;
      endif;

      if verdict = V_OK then
        assert head.key = sa_key "accepted a frame under another key";
        assert head.key_p = sa_key "accepted a frame decrypted with another key";
        assert pn_c = head.pn_true "accepted a frame with the wrong PN";
        assert pn_c >= lowest_pn(sa_next) "accepted below the lowest acceptable PN";
        if pn_c + 1 > sa_next then
          new_next := pn_c + 1;
        endif;
      endif;
      -- A frame whose recovered PN moved while it was in flight can only be
      -- refused, because it was decrypted with the old IV
      if head.usable_p & usable_c & pn_c = head.pn_p then
        assert verdict = ref "verdict differs from one-at-a-time processing";
      elsif head.usable_p & usable_c then
        assert verdict = V_INVALID | verdict = V_LATE "moved PN not refused";
      else
        assert new_next = sa_next "next PN moved by a frame without a usable SA";
      endif;

      for i: qidx_t do
        if i < QDEPTH - 1 then
          queue[i] := queue[i + 1];
        endif;
      endfor;
      undefine queue[QDEPTH - 1];
      queue_count := queue_count - 1;
      committed := true;
    endif;

    -- ICV result for the oldest frame waiting
    finished := false;
    for i: qidx_t do
      if i < queue_count then
        if go_done & !finished & !queue[i].done then
          queue[i].done := true;
          if queue[i].usable_p then
            queue[i].icv_ok := queue[i].key = queue[i].key_p
                               & queue[i].pn_p = queue[i].pn_true;
          else
            queue[i].icv_ok := false;
          endif;
          finished := true;
        endif;
      endif;
    endfor;

    -- Note generation changes against the table as it is this cycle
    for i: qidx_t do
      if i < queue_count & STICKY_STALE then
        if queue[i].gen_p != sa_gen then
          queue[i].stale := true;
        endif;
      endif;
    endfor;

    -- Record FIFO towards the DMA
    if dma_pop & rec_count > 0 then
      rec_count := rec_count - 1;
    endif;
    if committed then
      rec_count := rec_count + 1;
    endif;

    -- Parse a new frame, or drop it whole when there is no room
    if in_pn != 0 & old_count < QDEPTH then
      undefine fresh;
      fresh.pn_true := in_pn;
      if in_key_ok then
        fresh.key := sa_key;
      else
        fresh.key := KEYS;
      endif;
      fresh.usable_p := sa_in_use;
      fresh.gen_p := sa_gen;
      if sa_in_use then
        fresh.pn_p := recover_pn(sa_next, in_pn % LOW);
        fresh.key_p := sa_key;
      endif;
      fresh.done := false;
      fresh.stale := false;
      queue[queue_count] := fresh;
      queue_count := queue_count + 1;
    endif;

    -- Table commit and key install take effect at the end of the cycle
    sa_next := new_next;
    switch op
    case OP_DISABLE:
      sa_in_use := false;
      sa_gen := (sa_gen + 1) % GEN_MOD;
    case OP_ENABLE:
      sa_in_use := true;
      sa_gen := (sa_gen + 1) % GEN_MOD;
    case OP_INSTALL:
      installs := installs + 1;
      sa_key := installs;
      -- Start just below an upper-half rollover
      sa_next := LOW - 1 + WINDOW;
    else
    endswitch;
  end;
endruleset;

invariant "frames in flight bounded"
  queue_count + rec_count <= QDEPTH + RDEPTH;

invariant "next PN never below 1"
  sa_next >= 1;
