-- Sizes stand for the real ones: 4 words of two beats for 256, 2 ring entries
-- for 256, sequence space 4 for 4096 with at most 2 unacknowledged for 2048,
-- packets of 1 or 2 words for 1 to 17, and an output fifo of 2 words for 4.
const
  WORDS: 4;
  M: 4;
  MAX_UNACKED: 2;
  RING: 2;
  MAX_PACKET_WORDS: 2;
  START_ROOM: 3;
  FIFO_DEPTH: 2;

type
  word_t: 0..WORDS-1;
  used_t: 0..WORDS;
  seq_t: 0..M-1;
  ring_t: 0..RING-1;
  part_t: 0..MAX_PACKET_WORDS-1;
  len_t: 0..MAX_PACKET_WORDS;
  ecc_t: enum { GOOD, SBE, DBE };
  dllp_t: enum { NONE, ACK, NAK };
  fault_t: enum { NO_FAULT, FAULT_SBE, FAULT_DBE, FAULT_CONTAIN };
  scrub_state_t: enum { SCRUB_IDLE, SCRUB_REQ, SCRUB_READ, SCRUB_CHECK, SCRUB_DONE };

  -- a word holds the sequence number of its packet and its place in it
  cell_t: record
    seq: seq_t;
    part: part_t;
    ecc: ecc_t;
  end;

  -- a word on its way to the ram, dropped when its tlp was nullified
  write_t: record
    addr: word_t;
    seq: seq_t;
    part: part_t;
    last: boolean;
    drop: boolean;
  end;

  -- a read in flight, with the ring's view of it and the data read
  read_t: record
    seq: seq_t;
    part: part_t;
    last: boolean;
    data_seq: seq_t;
    data_part: part_t;
    dbe: boolean;
  end;

var
  -- replay buffer words
  ram: array [word_t] of cell_t;

  -- descriptor ring, start word and length per sequence number
  ring_start: array [ring_t] of word_t;
  ring_len: array [ring_t] of len_t;

  -- sequence state and word pointers
  next_transmit_seq: seq_t;
  ackd_seq: seq_t;
  written_seq: seq_t;
  free_ptr: word_t;
  alloc_ptr: word_t;
  used: used_t;

  -- framer: tlp from the egress, sent to the link word by word and held in
  -- the word register in front of the ram, and the flag of a packet cut short
  new_active: boolean;
  new_len: len_t;
  new_part: part_t;
  new_start: word_t;
  new_dropped: boolean;
  wr_valid: boolean;
  wr: write_t;

  -- replay walk over the written packets, oldest unacknowledged first
  read_seq: seq_t;
  read_addr: word_t;
  read_left: len_t;
  read_part: part_t;
  replay_active: boolean;
  restart: boolean;

  -- ram read latency and output fifo
  stage1_valid: boolean;
  stage1: read_t;
  stage2_valid: boolean;
  stage2: read_t;
  fifo: array [0..FIFO_DEPTH-1] of read_t;
  fifo_count: 0..FIFO_DEPTH;

  -- packet on the link, from the framer or from the replay fifo
  out_active: boolean;
  out_new: boolean;
  out_seq: seq_t;
  out_part: part_t;
  out_bad: boolean;

  -- ghost: a word with a double-bit error went out in this packet
  out_dbe: boolean;

  contained: boolean;
  halted: boolean;
  fault: fault_t;

  -- scrub slot inside the ecc ram, one read-modify-write per run
  scrub_state: scrub_state_t;
  scrub_ptr: word_t;
  scrub_found: ecc_t;
  scrub_raced: boolean;
  scrub_overtaken: boolean;

  -- link partner
  partner_next_seq: seq_t;

-- arithmetic

function seq_add(a: seq_t; b: 0..M): seq_t;
begin
  return (a + b) % M;
end;

function seq_sub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + M - b) % M;
end;

function word_add(a: word_t; b: 0..WORDS): word_t;
begin
  return (a + b) % WORDS;
end;

function word_sub(a: word_t; b: word_t): word_t;
begin
  return (a + WORDS - b) % WORDS;
end;

function unacked_count(): 0..M-1;
begin
  return seq_sub(seq_sub(next_transmit_seq, 1), ackd_seq);
end;

function acknak_valid(seq: seq_t): boolean;
var
  newest: seq_t;
begin
  newest := seq_sub(next_transmit_seq, 1);
  return seq_sub(newest, seq) <= seq_sub(newest, ackd_seq);
end;

-- true when seq lies in first+1 .. last
function in_window(seq: seq_t; first: seq_t; last: seq_t): boolean;
begin
  return seq != first & seq_sub(seq, first) <= seq_sub(last, first);
end;

function allocated(addr: word_t): boolean;
begin
  return used > 0 & word_sub(addr, free_ptr) < used;
end;

function scrub_hit(addr: word_t): boolean;
begin
  if scrub_state = SCRUB_READ | scrub_state = SCRUB_CHECK then
    return scrub_ptr = addr;
  end;
  return false;
end;

function stages_empty(): boolean;
begin
  return !stage1_valid & !stage2_valid & fifo_count = 0;
end;

function start_ok(): boolean;
begin
  return !halted & !contained & !replay_active
       & used + START_ROOM <= WORDS & unacked_count() < MAX_UNACKED;
end;

procedure end_out();
begin
  out_active := false;
  out_new := false;
  undefine out_seq;
  undefine out_part;
  out_bad := false;
  out_dbe := false;
end;

procedure flush_reads();
begin
  read_left := 0;
  undefine read_addr;
  undefine read_part;
  stage1_valid := false;
  undefine stage1;
  stage2_valid := false;
  undefine stage2;
  fifo_count := 0;
  undefine fifo;
end;

procedure fifo_pop();
begin
  for i: 0..FIFO_DEPTH-2 do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- link output, one word when the link is ready

procedure send_word();
var
  head: read_t;
  bad: boolean;
begin
  head := fifo[0];
  fifo_pop();

  if !out_active then
    if head.part != 0 then
      error "packet starts in the middle";
    end;
    out_active := true;
    out_new := false;
    out_seq := head.seq;
    out_part := 0;
    out_bad := false;
    out_dbe := false;
  end;
  if out_new then
    error "replayed word inside a new packet";
  end;
  if head.seq != out_seq | head.part != out_part then
    error "words of two packets mixed on the link";
  end;

  -- the stored sequence field of the first word is checked against the ring
  bad := head.dbe | (head.part = 0 & head.data_seq != head.seq);
  if !bad & (head.data_seq != head.seq | head.data_part != head.part) then
    error "transmitted word differs from the one written";
  end;
  out_bad := out_bad | bad;
  out_dbe := out_dbe | head.dbe;

  if head.last then
    if out_dbe & !out_bad then
      error "uncorrectable word sent with a good lcrc";
    end;
    if out_bad then
      cover "double-bit error nullifies a replayed tlp" head.dbe;
      halted := true;
    else
      if out_seq = partner_next_seq then
        partner_next_seq := seq_add(partner_next_seq, 1);
      end;
    end;
    end_out();
  else
    out_part := out_part + 1;
  end;
end;

-- a framer word on the link, ending the packet nullified when the egress
-- withdraws the tlp
procedure send_new_word(seq: seq_t; part: part_t; last: boolean; nullified: boolean);
begin
  if !out_active then
    if part != 0 then
      error "new packet starts in the middle";
    end;
    out_active := true;
    out_new := true;
    out_seq := seq;
    out_part := 0;
    out_bad := false;
    out_dbe := false;
  end;
  if !out_new | seq != out_seq | part != out_part then
    error "words of two packets mixed on the link";
  end;
  if last then
    if !nullified & out_seq = partner_next_seq then
      partner_next_seq := seq_add(partner_next_seq, 1);
    end;
    end_out();
  else
    out_part := out_part + 1;
  end;
end;

-- the free pointer follows ACKD_SEQ except while a replay runs
procedure free_words();
var
  target: word_t;
  first: seq_t;
begin
  first := seq_add(ackd_seq, 1);
  if first = next_transmit_seq then
    target := alloc_ptr;
  else
    target := ring_start[first % RING];
  end;

  while free_ptr != target do
    undefine ram[free_ptr].seq;
    undefine ram[free_ptr].part;
    ram[free_ptr].ecc := GOOD;
    free_ptr := word_add(free_ptr, 1);
    used := used - 1;
  end;
end;

procedure take_dllp(kind: dllp_t; seq: seq_t);
var
  s: seq_t;
  frees: boolean;
begin
  if !acknak_valid(seq) then
    error "legal ack or nak flagged as a data link protocol error";
  end;

  frees := seq != ackd_seq;
  while ackd_seq != seq do
    s := seq_add(ackd_seq, 1);
    cover "ack frees a tlp in mid-replay" replay_active & read_left > 0;
    undefine ring_start[s % RING];
    undefine ring_len[s % RING];
    ackd_seq := s;
  end;

  if kind = NAK & unacked_count() > 0 then
    cover "nak while the scrubber corrects a word being replayed"
      replay_active & scrub_state = SCRUB_CHECK & scrub_found = SBE
      & allocated(scrub_ptr);
    cover "nak during a replay" replay_active;
    replay_active := true;
    restart := true;
  end;
end;

procedure scrub_step(port_busy: boolean; write_hit: boolean);
begin
  -- ghost: a functional write to the word after the scrub read
  if write_hit then
    scrub_overtaken := true;
  end;

  switch scrub_state
  case SCRUB_IDLE, SCRUB_DONE:
  case SCRUB_REQ:
    if !port_busy then
      scrub_found := ram[scrub_ptr].ecc;
      scrub_overtaken := false;
      scrub_state := SCRUB_READ;
    end;
  case SCRUB_READ:
    scrub_raced := write_hit;
    scrub_state := SCRUB_CHECK;
  case SCRUB_CHECK:
    if scrub_found != SBE | scrub_raced | write_hit then
      cover "scrub write-back cancelled by a functional write"
        scrub_found = SBE & (scrub_raced | write_hit);
      scrub_state := SCRUB_IDLE;
    elsif !port_busy then
      if scrub_overtaken then
        error "scrub write-back overwrites newer data";
      end;
      ram[scrub_ptr].ecc := GOOD;
      scrub_state := SCRUB_IDLE;
    end;
    if scrub_state = SCRUB_IDLE then
      scrub_state := SCRUB_DONE;
      undefine scrub_ptr;
      undefine scrub_found;
      scrub_raced := false;
      scrub_overtaken := false;
    end;
  end;
end;

procedure cycle(ready: boolean; kind: dllp_t; seq: seq_t; offer: len_t;
                egress_nullify: boolean; gap: boolean);
var
  flush: boolean;
  credit: boolean;
  issue: boolean;
  boundary: boolean;
  old_written: seq_t;
  write_hit: boolean;
  wrote: boolean;
  entry: read_t;
  pick: seq_t;
  oldest: seq_t;
  done: boolean;
  framing: boolean;
  to_link: boolean;
  produce: boolean;
  cut: boolean;
  word_last: boolean;
  word_seq: seq_t;
begin
  flush := contained | halted;
  credit := fifo_count + (stage1_valid ? 1 : 0) + (stage2_valid ? 1 : 0) < FIFO_DEPTH;
  issue := read_left != 0 & credit & !flush & !new_active & !wr_valid;
  boundary := read_left = 0 & !flush & replay_active;
  old_written := written_seq;
  write_hit := false;
  wrote := false;
  done := replay_active & !restart & read_left = 0 & read_seq = next_transmit_seq
        & stages_empty() & !(out_active & !out_new);

  -- A framer word goes to the link and to the word register together. After
  -- a cut the rest of the packet goes to the register only. A new packet goes
  -- ahead of a replayed one at a packet boundary.
  framing := !flush & !gap & (new_active | (offer > 0 & start_ok()));
  to_link := framing & !new_dropped & ready & (!out_active | out_new);
  produce := to_link | (framing & new_dropped);
  cut := !flush & ready & out_active & out_new & !new_dropped & new_active & gap;

  -- link output
  if cut then
    cover "egress gap cuts a new packet short" true;
    end_out();
    new_dropped := true;
  elsif ready & !to_link & fifo_count > 0 & !flush & !(out_active & out_new) then
    send_word();
  end;

  -- ram port, a link write ahead of a read
  if wr_valid then
    if wr.seq = next_transmit_seq then
      if allocated(wr.addr) then
        error "write over a word that is still held";
      end;
    elsif word_sub(wr.addr, ring_start[wr.seq % RING]) >= ring_len[wr.seq % RING] then
      error "write outside its own packet";
    end;
    -- the words of a nullified tlp are garbage in free words
    if wr.drop then
      undefine ram[wr.addr].seq;
      undefine ram[wr.addr].part;
    else
      ram[wr.addr].seq := wr.seq;
      ram[wr.addr].part := wr.part;
    end;
    ram[wr.addr].ecc := GOOD;
    write_hit := scrub_hit(wr.addr);
    if wr.last then
      written_seq := seq_add(written_seq, 1);
    end;
    wrote := true;
    wr_valid := false;
    undefine wr;
  elsif issue then
    if !allocated(read_addr) then
      error "read of a freed word";
    end;
    if isundefined(ram[read_addr].seq) then
      error "read of a word not yet written";
    end;
    cover "single-bit error corrected on a replay read" ram[read_addr].ecc = SBE;
    cover "replayed tlp crosses the word wrap" read_part > 0 & read_addr = 0;
    entry.seq := read_seq;
    entry.part := read_part;
    entry.last := read_left = 1;
    entry.data_seq := ram[read_addr].seq;
    entry.data_part := ram[read_addr].part;
    entry.dbe := ram[read_addr].ecc = DBE;
  end;

  -- framer, one word from the egress
  if produce then
    if !new_active then
      new_active := true;
      new_len := offer;
      new_part := 0;
      new_start := alloc_ptr;
    end;
    if used + new_part >= WORDS then
      error "framer writes past the free words";
    end;
    word_last := new_part = new_len - 1 | egress_nullify;
    word_seq := next_transmit_seq;
    if to_link then
      cover "new tlp goes ahead of a requested replay" replay_active;
      send_new_word(word_seq, new_part, word_last, egress_nullify);
    end;
    wr_valid := true;
    wr.addr := word_add(new_start, new_part);
    wr.seq := word_seq;
    wr.part := new_part;
    wr.last := new_part = new_len - 1 & !egress_nullify;
    wr.drop := egress_nullify;
    if word_last then
      if egress_nullify then
        cover "egress nullify drops a new tlp" true;
        for p: part_t do
          if p < new_part then
            undefine ram[word_add(new_start, p)].seq;
            undefine ram[word_add(new_start, p)].part;
          end;
        end;
      else
        cover "tlp cut short is written whole" new_dropped;
        ring_start[next_transmit_seq % RING] := new_start;
        ring_len[next_transmit_seq % RING] := new_len;
        next_transmit_seq := seq_add(next_transmit_seq, 1);
        alloc_ptr := word_add(alloc_ptr, new_len);
        used := used + new_len;
      end;
      new_active := false;
      new_dropped := false;
      new_len := 0;
      undefine new_part;
      undefine new_start;
    else
      new_part := new_part + 1;
    end;
  end;

  -- replay walk
  oldest := seq_add(ackd_seq, 1);
  if flush then
    flush_reads();
  elsif boundary then
    if restart | !(seq_sub(read_seq, oldest) <= seq_sub(next_transmit_seq, oldest)) then
      cover "replay skips a tlp acknowledged in mid-replay" !restart;
      pick := oldest;
    else
      pick := read_seq;
    end;
    restart := false;
    cover "replay crosses the sequence wrap"
      replay_active & pick = 0 & read_seq = 0 & oldest != 0;
    read_seq := pick;
    if pick != old_written then
      read_addr := ring_start[pick % RING];
      read_left := ring_len[pick % RING];
      read_part := 0;
    end;
  elsif issue then
    read_addr := word_add(read_addr, 1);
    read_left := read_left - 1;
    if read_left = 0 then
      undefine read_part;
      undefine read_addr;
      read_seq := seq_add(read_seq, 1);
    else
      read_part := read_part + 1;
    end;
  end;

  if !flush then
    if stage2_valid then
      fifo[fifo_count] := stage2;
      fifo_count := fifo_count + 1;
    end;
    stage2_valid := stage1_valid;
    if stage1_valid then
      stage2 := stage1;
    else
      undefine stage2;
    end;
    stage1_valid := issue;
    if issue then
      stage1 := entry;
    else
      undefine stage1;
    end;
  end;

  if contained then
    new_active := false;
    new_dropped := false;
    new_len := 0;
    undefine new_part;
    undefine new_start;
    wr_valid := false;
    undefine wr;
    end_out();
    replay_active := false;
    restart := false;
  end;
  if done then
    replay_active := false;
  end;
  if !replay_active then
    free_words();
  end;

  -- the walk only moves during a replay, so its place is idle state
  if !replay_active & read_left = 0 then
    read_seq := next_transmit_seq;
  end;

  scrub_step(issue | wrote, write_hit);

  -- an ack or nak takes effect from the next cycle
  if kind != NONE then
    take_dllp(kind, seq);
  end;
end;

-- Link down clears the link state. The words keep their upsets, and the scrub
-- slot of the ram carries on.
procedure link_down();
begin
  for a: word_t do
    undefine ram[a].seq;
    undefine ram[a].part;
  end;
  undefine ring_start;
  undefine ring_len;
  next_transmit_seq := 0;
  ackd_seq := M - 1;
  written_seq := 0;
  free_ptr := 0;
  alloc_ptr := 0;
  used := 0;
  new_active := false;
  new_dropped := false;
  new_len := 0;
  undefine new_part;
  undefine new_start;
  wr_valid := false;
  undefine wr;
  read_seq := 0;
  undefine read_addr;
  read_left := 0;
  undefine read_part;
  replay_active := false;
  restart := false;
  stage1_valid := false;
  undefine stage1;
  stage2_valid := false;
  undefine stage2;
  undefine fifo;
  fifo_count := 0;
  out_active := false;
  out_new := false;
  undefine out_seq;
  undefine out_part;
  out_bad := false;
  out_dbe := false;
  contained := false;
  halted := false;
  partner_next_seq := 0;
end;

startstate
begin
  link_down();
  for a: word_t do
    ram[a].ecc := GOOD;
  end;
  fault := NO_FAULT;
  scrub_state := SCRUB_IDLE;
  undefine scrub_ptr;
  undefine scrub_found;
  scrub_raced := false;
  scrub_overtaken := false;
end;

-- The partner acknowledges all it has received in order. A Nak may name any
-- of those, which stands for the loss of the packets after it.
function dllp_ok(kind: dllp_t; seq: seq_t): boolean;
begin
  return (kind = NONE & seq = 0)
       | (kind = ACK & !contained & !halted & seq = seq_sub(partner_next_seq, 1))
       | (kind = NAK & !contained & !halted
          & in_window(seq, seq_sub(ackd_seq, 1), seq_sub(partner_next_seq, 1)));
end;

-- One firing is one clock. Its inputs are the link ready, an arriving Ack or
-- Nak (0 for none, 1 to M an Ack of 0 to M-1, M+1 to 2M a Nak), and one egress
-- event: 0 none, 1 a gap inside the tlp, 2 the tlp withdrawn, 3 and 4 a new
-- tlp of one word, plain and withdrawn, 5 and 6 one of two words.
function dllp_kind(d: 0..2*M): dllp_t;
begin
  return d = 0 ? NONE : (d <= M ? ACK : NAK);
end;

function dllp_seq(d: 0..2*M): seq_t;
begin
  return d = 0 ? 0 : (d - 1) % M;
end;

ruleset ready: boolean; d: 0..2*M; e: 0..6 do
  rule "cycle"
    dllp_ok(dllp_kind(d), dllp_seq(d))
    & (!ready | ((fifo_count > 0 | new_active | e >= 3) & !contained & !halted))
    & (e < 3 | (!new_active & start_ok()))
    & (e != 1 | (new_active & (ready | new_dropped)))
    & (e != 2 | new_active)
  ==>
  begin
    cycle(ready, dllp_kind(d), dllp_seq(d), e >= 5 ? 2 : (e >= 3 ? 1 : 0),
          e = 2 | e = 4 | e = 6, e = 1);
  end;
end;

-- One fault per run: an upset of one or two bits in a word that holds data,
-- or containment. A scrub of a good word changes nothing, so the scrubber
-- takes its one slot only after a single-bit upset.
ruleset a: word_t; double: boolean do
  rule "upset"
    fault = NO_FAULT & !isundefined(ram[a].seq)
  ==>
  begin
    fault := double ? FAULT_DBE : FAULT_SBE;
    ram[a].ecc := double ? DBE : SBE;
  end;
end;

ruleset a: word_t do
  rule "scrubber requests a word"
    fault = FAULT_SBE & scrub_state = SCRUB_IDLE
  ==>
  begin
    scrub_state := SCRUB_REQ;
    scrub_ptr := a;
  end;
end;

rule "containment"
  fault = NO_FAULT
==>
begin
  cover "containment in the middle of a packet" out_active;
  fault := FAULT_CONTAIN;
  contained := true;
end;

-- A contained or halted port waits for the link to go down, and then starts
-- again from sequence number 0.
rule "link down"
  (contained | halted) & !out_active
==>
begin
  cover "link down after containment or a halt" true;
  link_down();
end;

-- checks

invariant "unacknowledged limit"
  unacked_count() <= MAX_UNACKED;

invariant "ring holds every unacknowledged tlp"
  forall s: seq_t do
    in_window(s, ackd_seq, seq_sub(next_transmit_seq, 1))
      -> (!isundefined(ring_start[s % RING]) & !isundefined(ring_len[s % RING]))
  end;

invariant "used words match the pointers"
  word_sub(alloc_ptr, free_ptr) = used % WORDS;

invariant "partner between acknowledged and transmitted"
  in_window(partner_next_seq, ackd_seq, next_transmit_seq);

