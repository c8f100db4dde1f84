-- ESP anti-replay and rekey rules of one inbound SA at message level

const
  WIN: 2;             -- replay window, 256 in the design
  MAX_SEQ: 4;         -- highest sequence number the peer sends per key
  NUM_KEY: 2;         -- key generations, so one rekey
  NET_SLOTS: 2;       -- packets on the wire at once
  DEC_SLOTS: 3;       -- packets inside the engine at once
  BIT_ONLY_COMMIT: false;  -- true drops the lower window bound at commit

type
  seq_t: 0..MAX_SEQ;
  sent_seq_t: 1..MAX_SEQ;
  gen_t: 0..NUM_KEY-1;
  key_t: 0..NUM_KEY-1;
  net_idx_t: 0..NET_SLOTS-1;
  net_count_t: 0..NET_SLOTS;
  slot_t: 0..DEC_SLOTS-1;
  count_t: 0..DEC_SLOTS;
  win_t: array [0..WIN-1] of boolean;

  packet_t: record
    seq: sent_seq_t;
    key: key_t;
  end;

  dec_state_t: enum {D_FREE, D_PARSED, D_LKP_WAIT, D_CRYPTO, D_ICV_OK, D_CMT_WAIT, D_DROP};

  dec_slot_t: record
    state: dec_state_t;
    pkt: packet_t;
    gen: gen_t;
  end;

  cmt_status_t: enum {CMT_OK, CMT_REPLAY, CMT_STALE};

  lkp_req_t: record
    slot: slot_t;
    seq: sent_seq_t;
  end;

  lkp_rsp_t: record
    slot: slot_t;
    gen: gen_t;
    replay_ok: boolean;
  end;

  cmt_req_t: record
    slot: slot_t;
    seq: sent_seq_t;
    gen: gen_t;
  end;

  cmt_rsp_t: record
    slot: slot_t;
    status: cmt_status_t;
  end;

  host_state_t: enum {H_IDLE, H_WAIT};

var
  -- peer and wire
  snd_key: gen_t;
  snd_next: 1..MAX_SEQ+1;
  net: array [net_idx_t] of packet_t;
  net_count: net_count_t;

  -- al_dec, packets kept in black order
  dec: array [slot_t] of dec_slot_t;
  dec_count: count_t;
  lkp_busy: boolean;
  cmt_busy: boolean;

  -- channels, undefined while empty
  lkp_req: lkp_req_t;
  lkp_rsp: lkp_rsp_t;
  cmt_req: cmt_req_t;
  cmt_rsp: cmt_rsp_t;
  cmd_req: boolean;
  cmd_rsp: boolean;

  -- host
  host: host_state_t;

  -- al_sad, one inbound SA
  sa_gen: gen_t;
  sa_top: seq_t;
  sa_win: win_t;

  -- ghost state for the checks
  sent: array [gen_t] of array [sent_seq_t] of boolean;
  accepted: array [sent_seq_t] of boolean;

-- window rules
function window_ok(top: seq_t; win: win_t; s: sent_seq_t): boolean;
begin
  if s > top then
    return true;
  endif;
  if s + WIN <= top then
    return false;
  endif;
  return !win[s % WIN];
end;

procedure window_set(s: sent_seq_t);
begin
  if s > sa_top then
    for k: sent_seq_t do
      if k > sa_top & k < s then
        sa_win[k % WIN] := false;
      endif;
    endfor;
    sa_top := s;
  endif;
  sa_win[s % WIN] := true;
end;

-- reference check from every earlier acceptance of this generation
-- old generations can never commit again, so only the current one is kept
function ghost_ok(s: sent_seq_t): boolean;
var top: seq_t;
begin
  top := 0;
  for k: sent_seq_t do
    if accepted[k] then
      top := k;
    endif;
  endfor;
  return !accepted[s] & s + WIN > top;
end;

procedure drop_slot(t: slot_t);
begin
  undefine dec[t];
  dec[t].state := D_DROP;
end;

-- the wire is kept packed so that slot order adds no states
procedure net_remove(i: net_idx_t);
begin
  for k: net_idx_t do
    if k >= i & k + 1 < net_count then
      net[k] := net[k + 1];
    endif;
  endfor;
  net_count := net_count - 1;
  undefine net[net_count];
end;

procedure net_add(seq: sent_seq_t; key: key_t);
begin
  net[net_count].seq := seq;
  net[net_count].key := key;
  net_count := net_count + 1;
end;

-- peer sends, wire loses, copies and reorders

rule "peer sends"
  snd_next <= MAX_SEQ & net_count < NET_SLOTS
==>
begin
  net_add(snd_next, snd_key);
  sent[snd_key][snd_next] := true;
  snd_next := snd_next + 1;
end;

rule "peer rekeys"
  snd_key < NUM_KEY - 1
==>
begin
  snd_key := snd_key + 1;
  snd_next := 1;
end;

ruleset i: net_idx_t do
  rule "wire copies"
    i < net_count & net_count < NET_SLOTS
  ==>
  begin
    net_add(net[i].seq, net[i].key);
  end;
end;

ruleset i: net_idx_t do
  rule "wire loses"
    i < net_count
  ==>
  begin
    net_remove(i);
  end;
end;

-- al_dec

ruleset i: net_idx_t do
  rule "dec accepts packet"
    i < net_count & dec_count < DEC_SLOTS
  ==>
  var t: slot_t;
  begin
    t := dec_count;
    dec[t].state := D_PARSED;
    dec[t].pkt := net[i];
    net_remove(i);
    dec_count := dec_count + 1;
  end;
end;

ruleset t: slot_t do
  rule "dec sends lookup"
    t < dec_count & !lkp_busy & dec[t].state = D_PARSED
    & forall m: slot_t do m < t -> dec[m].state != D_PARSED endforall
  ==>
  begin
    lkp_req.slot := t;
    lkp_req.seq := dec[t].pkt.seq;
    dec[t].state := D_LKP_WAIT;
    lkp_busy := true;
  end;
end;

rule "dec receives lookup response"
  !isundefined(lkp_rsp.slot)
==>
var t: slot_t;
begin
  t := lkp_rsp.slot;
  if dec[t].state != D_LKP_WAIT then
    error "lookup response not expected";
  endif;
  if lkp_rsp.replay_ok then
    dec[t].state := D_CRYPTO;
    dec[t].gen := lkp_rsp.gen;
  else
    drop_slot(t);
  endif;
  lkp_busy := false;
  undefine lkp_rsp;
end;

-- the ICV passes only under the key that the lookup returned
ruleset t: slot_t do
  rule "crypto finishes"
    dec[t].state = D_CRYPTO
  ==>
  begin
    if dec[t].pkt.key = dec[t].gen then
      dec[t].state := D_ICV_OK;
      undefine dec[t].pkt.key;
    else
      drop_slot(t);
    endif;
  end;
end;

-- commits leave in black order, so only the oldest packet commits
rule "dec sends commit"
  dec_count > 0 & !cmt_busy & dec[0].state = D_ICV_OK
==>
begin
  cmt_req.slot := 0;
  cmt_req.seq := dec[0].pkt.seq;
  cmt_req.gen := dec[0].gen;
  dec[0].state := D_CMT_WAIT;
  cmt_busy := true;
end;

rule "dec receives commit response"
  !isundefined(cmt_rsp.slot)
==>
var t: slot_t;
begin
  t := cmt_rsp.slot;
  if dec[t].state != D_CMT_WAIT | t != 0 then
    error "commit response not expected";
  endif;
  drop_slot(t);
  cmt_busy := false;
  undefine cmt_rsp;
end;

rule "dec retires oldest"
  dec_count > 0 & dec[0].state = D_DROP
==>
begin
  for t: slot_t do
    if t + 1 < DEC_SLOTS then
      dec[t] := dec[t + 1];
    endif;
  endfor;
  undefine dec[DEC_SLOTS - 1];
  dec[DEC_SLOTS - 1].state := D_FREE;
  dec_count := dec_count - 1;

  -- responses name a slot, so they move with it
  if !isundefined(lkp_req.slot) then
    lkp_req.slot := lkp_req.slot - 1;
  endif;
  if !isundefined(lkp_rsp.slot) then
    lkp_rsp.slot := lkp_rsp.slot - 1;
  endif;
end;

-- host

rule "host installs"
  host = H_IDLE & sa_gen < NUM_KEY - 1 & isundefined(cmd_req)
==>
begin
  cmd_req := true;
  host := H_WAIT;
end;

rule "host receives command done"
  !isundefined(cmd_rsp)
==>
begin
  if host != H_WAIT then
    error "command done not expected";
  endif;
  host := H_IDLE;
  undefine cmd_rsp;
end;

-- al_sad serves one message at a time

rule "sad serves lookup"
  !isundefined(lkp_req.slot) & isundefined(lkp_rsp.slot)
==>
begin
  lkp_rsp.slot := lkp_req.slot;
  lkp_rsp.gen := sa_gen;
  lkp_rsp.replay_ok := window_ok(sa_top, sa_win, lkp_req.seq);
  undefine lkp_req;
end;

rule "sad serves commit"
  !isundefined(cmt_req.slot) & isundefined(cmt_rsp.slot)
==>
var s: sent_seq_t;
var g: gen_t;
var pass: boolean;
var old_top: seq_t;
begin
  s := cmt_req.seq;
  g := cmt_req.gen;
  cmt_rsp.slot := cmt_req.slot;
  if g != sa_gen then
    cmt_rsp.status := CMT_STALE;
  else
    if BIT_ONLY_COMMIT then
      pass := s > sa_top | !sa_win[s % WIN];
    else
      pass := window_ok(sa_top, sa_win, s);
    endif;
    if pass then
      assert ghost_ok(s) "commit re-check misses an earlier commit";
      assert !accepted[s] "sequence number accepted twice";
      assert sent[g][s] "accepted packet was never sent";
      old_top := sa_top;
      window_set(s);
      assert sa_top >= old_top "window top decreased";
      accepted[s] := true;
      cmt_rsp.status := CMT_OK;
    else
      cmt_rsp.status := CMT_REPLAY;
    endif;
  endif;
  undefine cmt_req;
end;

-- install with SA_SEQ 0, top 0 marked as received
rule "sad serves install"
  !isundefined(cmd_req) & isundefined(cmd_rsp)
==>
begin
  sa_gen := sa_gen + 1;
  sa_top := 0;
  for k: 0..WIN-1 do
    sa_win[k] := false;
  endfor;
  sa_win[0] := true;
  for k: sent_seq_t do
    accepted[k] := false;
  endfor;
  cmd_rsp := true;
  undefine cmd_req;
end;

-- nothing left to do is the normal end, not a deadlock
rule "quiescent"
  dec_count = 0 & host = H_IDLE & isundefined(cmd_req)
  & isundefined(lkp_req.slot) & isundefined(cmt_req.slot)
  & net_count = 0
==>
begin
end;

startstate
begin
  snd_key := 0;
  snd_next := 1;
  undefine net;
  net_count := 0;
  for t: slot_t do
    undefine dec[t];
    dec[t].state := D_FREE;
  endfor;
  dec_count := 0;
  lkp_busy := false;
  cmt_busy := false;
  undefine lkp_req;
  undefine lkp_rsp;
  undefine cmt_req;
  undefine cmt_rsp;
  undefine cmd_req;
  undefine cmd_rsp;
  host := H_IDLE;
  sa_gen := 0;
  sa_top := 0;
  for k: 0..WIN-1 do
    sa_win[k] := false;
  endfor;
  sa_win[0] := true;
  for g: gen_t do
    for k: sent_seq_t do
      sent[g][k] := false;
    endfor;
  endfor;
  for k: sent_seq_t do
    accepted[k] := false;
  endfor;
end;

invariant "top is an accepted number or the install value"
  sa_top = 0 | accepted[sa_top];

invariant "at most one lookup and one commit outstanding"
  (lkp_busy | isundefined(lkp_req.slot)) & (cmt_busy | isundefined(cmt_req.slot));
