-- al_dec pre-check to al_sad commit pipeline of one inbound SA, cycle by cycle

const
  WIN: 2;             -- replay window, 256 in the design
  MAX_SEQ: 4;         -- sequence numbers on the wire
  NUM_GEN: 2;         -- key generations, so one install
  DEC_SLOTS: 3;       -- packets between lookup and commit

  -- design choices, the shipped pipeline has both true
  FORWARD: true;      -- the check stage sees the write of the stage after it
  STALL_ON_WRITE: true;  -- no new request while the single-port macros write

  -- faults kept for the counterexamples in doc/replay_model.rst
  INSTALL_BYPASS: false;  -- install writes the SA state in its landing cycle

type
  seq_t: 0..MAX_SEQ;
  pkt_seq_t: 1..MAX_SEQ;
  gen_t: 0..NUM_GEN-1;
  slot_t: 0..DEC_SLOTS-1;
  count_t: 0..DEC_SLOTS;
  win_t: array [0..WIN-1] of boolean;

  dec_state_t: enum {D_FREE, D_WAIT_LKP, D_LKP_PEND, D_CRYPTO, D_ICV_OK, D_CMT_PEND, D_DONE};

  dec_slot_t: record
    state: dec_state_t;
    seq: pkt_seq_t;
    key: gen_t;
    gen: gen_t;
  end;

  kind_t: enum {K_LKP, K_CMT, K_INS};

  -- request in the check stage with the RAM words it read
  stage1_t: record
    valid: boolean;
    kind: kind_t;
    seq: pkt_seq_t;
    gen: gen_t;
    key: gen_t;
    rd_top: seq_t;
    rd_win: win_t;
    rd_gen: gen_t;
  end;

  -- request in the write stage with its result
  stage2_t: record
    valid: boolean;
    kind: kind_t;
    seq: pkt_seq_t;
    key: gen_t;
    pass: boolean;
    stale: boolean;
    gen: gen_t;
    write: boolean;
    wr_top: seq_t;
    wr_win: win_t;
    wr_gen: gen_t;
  end;

var
  dec: array [slot_t] of dec_slot_t;
  dec_count: count_t;
  lkp_out: boolean;
  cmt_out: boolean;
  cmd_pending: boolean;
  cmd_accepted: boolean;

  s1: stage1_t;
  s2: stage2_t;

  -- SA state: window RAMs and top, generation flops
  sa_top: seq_t;
  sa_win: win_t;
  sa_gen: gen_t;

  -- ghost, numbers accepted under the current generation
  accepted: array [pkt_seq_t] of boolean;

function window_ok(top: seq_t; win: win_t; s: pkt_seq_t): boolean;
begin
  if s > top then
    return true;
  endif;
  if s + WIN <= top then
    return false;
  endif;
  return !win[s % WIN];
end;

function ghost_ok(s: pkt_seq_t): boolean;
var top: seq_t;
begin
  top := 0;
  for k: pkt_seq_t do
    if accepted[k] then
      top := k;
    endif;
  endfor;
  return !accepted[s] & s + WIN > top;
end;

procedure clear_window(var win: win_t);
begin
  for k: 0..WIN-1 do
    win[k] := false;
  endfor;
  win[0] := true;
end;

procedure clear_ghost();
begin
  for k: pkt_seq_t do
    accepted[k] := false;
  endfor;
end;

function first_in(st: dec_state_t): count_t;
begin
  for t: slot_t do
    if t < dec_count & dec[t].state = st then
      return t;
    endif;
  endfor;
  return DEC_SLOTS;
end;

-- one clock edge: arrival, crypto retirement and an install may land in any cycle
ruleset arrive_seq: seq_t; arrive_key: gen_t; crypto_done: boolean; install_now: boolean do
  rule "clock"
    (arrive_seq != 0 | arrive_key = 0)
    & (!install_now | (!cmd_pending & sa_gen < NUM_GEN - 1))
  ==>
  var lkp_t: count_t;
  var crypto_t: count_t;
  var lkp_valid: boolean;
  var cmt_valid: boolean;
  var ready: boolean;
  var grant: kind_t;
  var granted: boolean;
  var top: seq_t;
  var win: win_t;
  var gen: gen_t;
  var n1: stage1_t;
  var n2: stage2_t;
  var rsp_lkp: boolean;
  var rsp_ok: boolean;
  var rsp_gen: gen_t;
  var rsp_cmt: boolean;
  begin
    undefine n1;
    undefine n2;
    n1.valid := false;
    n2.valid := false;
    rsp_lkp := false;
    rsp_cmt := false;
    undefine rsp_gen;
    undefine rsp_ok;

    -- requests from the state at the clock edge
    lkp_t := first_in(D_WAIT_LKP);
    lkp_valid := !lkp_out & lkp_t < DEC_SLOTS;
    cmt_valid := !cmt_out & dec_count > 0 & dec[0].state = D_ICV_OK;
    ready := !(STALL_ON_WRITE & s2.valid & s2.write);
    granted := false;
    if ready then
      if cmd_pending & !cmd_accepted then
        grant := K_INS;
        granted := true;
      elsif cmt_valid then
        grant := K_CMT;
        granted := true;
      elsif lkp_valid then
        grant := K_LKP;
        granted := true;
      endif;
    endif;

    -- the write stage
    if s2.valid then
      if s2.write then
        assert !granted "macro read and write in one cycle";
        if s2.kind = K_CMT then
          assert !accepted[s2.seq] "sequence number accepted twice";
          assert s2.key = sa_gen "accepted under another key";
          assert s2.wr_top >= sa_top "window top decreased";
          accepted[s2.seq] := true;
        endif;
        if s2.kind = K_INS & !INSTALL_BYPASS then
          clear_ghost();
        endif;
        sa_top := s2.wr_top;
        sa_win := s2.wr_win;
        if s2.kind = K_INS then
          sa_gen := s2.wr_gen;
        endif;
      endif;
      if s2.kind = K_LKP then
        rsp_lkp := true;
        rsp_ok := s2.pass;
        rsp_gen := s2.gen;
      elsif s2.kind = K_CMT then
        rsp_cmt := true;
      else
        cmd_pending := false;
        cmd_accepted := false;
      endif;
    endif;

    -- the check stage, forwarding from the write stage
    if s1.valid then
      top := s1.rd_top;
      win := s1.rd_win;
      gen := s1.rd_gen;
      if FORWARD & s2.valid & s2.write then
        top := s2.wr_top;
        win := s2.wr_win;
        if s2.kind = K_INS then
          gen := s2.wr_gen;
        endif;
      endif;
      n2.valid := true;
      n2.kind := s1.kind;
      n2.write := false;
      if s1.kind = K_LKP then
        n2.seq := s1.seq;
        n2.gen := gen;
        n2.pass := window_ok(top, win, s1.seq);
      elsif s1.kind = K_CMT then
        n2.seq := s1.seq;
        n2.key := s1.key;
        n2.stale := s1.gen != gen;
        n2.pass := !n2.stale & window_ok(top, win, s1.seq);
        if !n2.stale then
          assert n2.pass = ghost_ok(s1.seq) "commit re-check misses an earlier commit";
        endif;
        if n2.pass then
          n2.write := true;
          if s1.seq > top then
            for k: pkt_seq_t do
              if k > top & k < s1.seq then
                win[k % WIN] := false;
              endif;
            endfor;
            top := s1.seq;
          endif;
          win[s1.seq % WIN] := true;
          n2.wr_top := top;
          n2.wr_win := win;
        endif;
      else
        n2.write := true;
        n2.wr_gen := gen + 1;
        n2.wr_top := 0;
        clear_window(win);
        n2.wr_win := win;
      endif;
      if !n2.write then
        undefine n2.wr_top;
        undefine n2.wr_win;
      endif;
    endif;

    -- the accept stage reads the macros
    if granted then
      n1.valid := true;
      n1.kind := grant;
      n1.rd_top := sa_top;
      n1.rd_win := sa_win;
      n1.rd_gen := sa_gen;
      if grant = K_LKP then
        n1.seq := dec[lkp_t].seq;
        dec[lkp_t].state := D_LKP_PEND;
        lkp_out := true;
      elsif grant = K_CMT then
        n1.seq := dec[0].seq;
        n1.gen := dec[0].gen;
        n1.key := dec[0].key;
        dec[0].state := D_CMT_PEND;
        cmt_out := true;
      else
        cmd_accepted := true;
      endif;
    endif;

    -- install that bypasses the pipeline, for the counterexample only
    if INSTALL_BYPASS & install_now then
      sa_gen := sa_gen + 1;
      sa_top := 0;
      clear_window(sa_win);
      clear_ghost();
    endif;

    -- al_dec takes the responses
    if rsp_lkp then
      lkp_t := first_in(D_LKP_PEND);
      if lkp_t = DEC_SLOTS then
        error "lookup response not expected";
      endif;
      if rsp_ok then
        dec[lkp_t].state := D_CRYPTO;
        dec[lkp_t].gen := rsp_gen;
      else
        dec[lkp_t].state := D_DONE;
      endif;
      lkp_out := false;
    endif;
    if rsp_cmt then
      if dec_count = 0 | dec[0].state != D_CMT_PEND then
        error "commit response not expected";
      endif;
      dec[0].state := D_DONE;
      cmt_out := false;
    endif;

    -- crypto returns packets in order, the ICV passes only under the looked-up key
    crypto_t := first_in(D_CRYPTO);
    if crypto_done & crypto_t < DEC_SLOTS & !(rsp_lkp & crypto_t = lkp_t) then
      if dec[crypto_t].key = dec[crypto_t].gen then
        dec[crypto_t].state := D_ICV_OK;
      else
        dec[crypto_t].state := D_DONE;
      endif;
    endif;

    -- retire the oldest packet
    if dec_count > 0 & dec[0].state = D_DONE then
      for t: slot_t do
        if t + 1 < DEC_SLOTS then
          dec[t] := dec[t + 1];
        endif;
      endfor;
      undefine dec[DEC_SLOTS - 1];
      dec[DEC_SLOTS - 1].state := D_FREE;
      dec_count := dec_count - 1;
    endif;

    -- idle fields stay undefined
    for t: slot_t do
      if dec[t].state = D_DONE then
        undefine dec[t];
        dec[t].state := D_DONE;
      endif;
    endfor;

    -- a new packet from the lookahead FIFO
    if arrive_seq != 0 & dec_count < DEC_SLOTS then
      dec[dec_count].state := D_WAIT_LKP;
      dec[dec_count].seq := arrive_seq;
      dec[dec_count].key := arrive_key;
      dec_count := dec_count + 1;
    endif;

    if install_now & !INSTALL_BYPASS then
      cmd_pending := true;
      cmd_accepted := false;
    endif;

    s1 := n1;
    s2 := n2;
  end;
end;

startstate
begin
  for t: slot_t do
    undefine dec[t];
    dec[t].state := D_FREE;
  endfor;
  dec_count := 0;
  lkp_out := false;
  cmt_out := false;
  cmd_pending := false;
  cmd_accepted := false;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  sa_top := 0;
  clear_window(sa_win);
  sa_gen := 0;
  clear_ghost();
end;

invariant "top is an accepted number or the install value"
  sa_top = 0 | accepted[sa_top];

invariant "at most one request of each kind in al_sad"
  (s1.valid & s2.valid) -> s1.kind != s2.kind;

liveness "the engine drains"
  dec_count = 0 & !cmd_pending & !s1.valid & !s2.valid;
