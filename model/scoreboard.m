-- Buffer hazard scoreboard with out-of-order landing and a precise fault

-- Three descriptors of one job are in flight at once. Each loads a tile
-- from memory range load_mem into buffer region input, computes from
-- input into region output, and stores output to memory range store_mem.
-- Two regions and two memory ranges are enough for every overlap pattern.
-- Each tile is two words; load beats land in any order. Every word carries
-- the program-order position of the access that wrote it, and every read
-- checks that it sees exactly the write that sequential execution of the
-- descriptors would give it. A load may fail, which charges a fault to its
-- descriptor: older descriptors finish, the faulted one and every younger
-- one are cancelled, and their landing beats are dropped.

const
  DESCS: 3;
  WORDS: 2;
  REGIONS: 2;
  RANGES: 2;

type
  desc_t: 0..DESCS - 1;
  word_t: 0..WORDS - 1;
  region_t: 0..REGIONS - 1;
  range_t: 0..RANGES - 1;
  -- Program-order position of a write: 0 is the initial contents
  token_t: 0..DESCS * 4;
  limit_t: 0..DESCS * 4 + 1;
  phase_t: enum { IDLE, FETCHED, LOADING, LOADED, COMPUTING, COMPUTED, STORING, STORED, RETIRED, CANCELLED };
  mask_t: 0..3;

  desc_state_t: record
    phase: phase_t;
    input: region_t;
    output: region_t;
    load_mem: range_t;
    store_mem: range_t;
    landed: array [word_t] of boolean;
    inflight: array [word_t] of boolean;
    fed: array [word_t] of boolean;
    written: array [word_t] of boolean;
    stored: array [word_t] of boolean;
    input_released: boolean;
  end;

var
  d: array [desc_t] of desc_state_t;
  fetched: 0..DESCS;
  buffer: array [region_t] of array [word_t] of token_t;
  memory: array [range_t] of array [word_t] of token_t;
  faulted: boolean;
  fault_desc: desc_t;

-- Access positions in program order: descriptor i has load write 4i+1,
-- compute write 4i+3, store write 4i+4; its reads sit just before them.
function load_token(i: desc_t): token_t; begin return 4 * i + 1; end;
function compute_token(i: desc_t): token_t; begin return 4 * i + 3; end;
function store_token(i: desc_t): token_t; begin return 4 * i + 4; end;

function live(i: desc_t): boolean;
begin
  return d[i].phase != IDLE & d[i].phase != RETIRED & d[i].phase != CANCELLED;
end;

-- Last write to a region before position limit, in program order
function region_writer(r: region_t; limit: limit_t): token_t;
var best: token_t;
begin
  best := 0;
  for i: desc_t do
    if i < fetched then
      if d[i].input = r & load_token(i) < limit & load_token(i) > best then best := load_token(i); endif;
      if d[i].output = r & compute_token(i) < limit & compute_token(i) > best then best := compute_token(i); endif;
    endif;
  endfor;
  return best;
end;

function memory_writer(m: range_t; limit: limit_t): token_t;
var best: token_t;
begin
  best := 0;
  for i: desc_t do
    if i < fetched then
      if d[i].store_mem = m & store_token(i) < limit & store_token(i) > best then best := store_token(i); endif;
    endif;
  endfor;
  return best;
end;

-- Scoreboard state of older descriptors
function write_open_region(i: desc_t; r: region_t): boolean;
begin
  return (d[i].input = r & (d[i].phase = FETCHED | d[i].phase = LOADING))
       | (d[i].output = r & d[i].phase != STORING & d[i].phase != STORED
          & (d[i].phase = FETCHED | d[i].phase = LOADING | d[i].phase = LOADED | d[i].phase = COMPUTING));
end;

function read_open_region(i: desc_t; r: region_t): boolean;
begin
  return (d[i].input = r & !d[i].input_released
          & (d[i].phase = FETCHED | d[i].phase = LOADING | d[i].phase = LOADED | d[i].phase = COMPUTING))
       | (d[i].output = r
          & (d[i].phase = FETCHED | d[i].phase = LOADING | d[i].phase = LOADED
             | d[i].phase = COMPUTING | d[i].phase = COMPUTED | d[i].phase = STORING));
end;

function store_open(i: desc_t; m: range_t): boolean;
begin
  return d[i].store_mem = m & d[i].phase != STORED & d[i].phase != RETIRED;
end;

function may_load(j: desc_t): boolean;
begin
  for i: desc_t do
    if i < j & live(i) then
      if write_open_region(i, d[j].input) | read_open_region(i, d[j].input) then return false; endif;
      if store_open(i, d[j].load_mem) then return false; endif;
    endif;
  endfor;
  return true;
end;

function may_compute(j: desc_t): boolean;
begin
  for i: desc_t do
    if i < j & live(i) then
      if write_open_region(i, d[j].input) then return false; endif;
      if write_open_region(i, d[j].output) | read_open_region(i, d[j].output) then return false; endif;
    endif;
  endfor;
  return true;
end;

function may_store(j: desc_t): boolean;
begin
  for i: desc_t do
    if i < j & live(i) then
      if write_open_region(i, d[j].output) then return false; endif;
    endif;
  endfor;
  return true;
end;

function all_words(b: array [word_t] of boolean): boolean;
begin
  for w: word_t do
    if !b[w] then return false; endif;
  endfor;
  return true;
end;

startstate
begin
  fetched := 0;
  faulted := false;
  fault_desc := 0;
  for i: desc_t do
    undefine d[i];
    d[i].phase := IDLE;
  endfor;
  for r: region_t do for w: word_t do buffer[r][w] := 0; endfor; endfor;
  for m: range_t do for w: word_t do memory[m][w] := 0; endfor; endfor;
end;

-- Fetch the next descriptor with any choice of regions and ranges
ruleset input: region_t; output: region_t; load_mem: range_t; store_mem: range_t do
  rule "fetch"
    fetched < DESCS & !faulted
  ==>
  begin
    d[fetched].phase := FETCHED;
    d[fetched].input := input;
    d[fetched].output := output;
    d[fetched].load_mem := load_mem;
    d[fetched].store_mem := store_mem;
    d[fetched].input_released := false;
    for w: word_t do
      d[fetched].landed[w] := false;
      d[fetched].inflight[w] := false;
      d[fetched].fed[w] := false;
      d[fetched].written[w] := false;
      d[fetched].stored[w] := false;
    endfor;
    fetched := fetched + 1;
  end;
endruleset;

ruleset j: desc_t do
  rule "load starts"
    d[j].phase = FETCHED & may_load(j)
  ==>
  begin
    d[j].phase := LOADING;
    for w: word_t do d[j].inflight[w] := true; endfor;
  end;
endruleset;

-- A beat lands by tag: a cancelled descriptor's beat is dropped
ruleset j: desc_t; w: word_t do
  rule "load beat lands"
    d[j].phase != IDLE & d[j].inflight[w]
  ==>
  begin
    d[j].inflight[w] := false;
    if d[j].phase = LOADING then
      assert memory[d[j].load_mem][w] = memory_writer(d[j].load_mem, load_token(j))
        "load reads memory before an older store has written it";
      buffer[d[j].input][w] := load_token(j);
      d[j].landed[w] := true;
      if all_words(d[j].landed) then d[j].phase := LOADED; endif;
    endif;
  end;
endruleset;

ruleset j: desc_t; w: word_t do
  rule "load fails"
    d[j].phase = LOADING & d[j].inflight[w] & !faulted
  ==>
  begin
    faulted := true;
    fault_desc := j;
    for i: desc_t do
      if i >= j & i < fetched & live(i) then d[i].phase := CANCELLED; endif;
    endfor;
  end;
endruleset;

ruleset j: desc_t do
  rule "compute starts"
    d[j].phase = LOADED & may_compute(j)
  ==>
  begin
    d[j].phase := COMPUTING;
  end;
endruleset;

ruleset j: desc_t; w: word_t do
  rule "feeder reads input"
    d[j].phase = COMPUTING & !d[j].fed[w]
  ==>
  begin
    assert buffer[d[j].input][w] = region_writer(d[j].input, load_token(j) + 1)
      "feeder reads a word that is not its producer's";
    d[j].fed[w] := true;
    if all_words(d[j].fed) then d[j].input_released := true; endif;
  end;
endruleset;

-- Output words are written only after every input word has been read
ruleset j: desc_t; w: word_t do
  rule "post-processing writes output"
    d[j].phase = COMPUTING & all_words(d[j].fed) & !d[j].written[w]
  ==>
  begin
    buffer[d[j].output][w] := compute_token(j);
    d[j].written[w] := true;
    if all_words(d[j].written) then d[j].phase := COMPUTED; endif;
  end;
endruleset;

ruleset j: desc_t do
  rule "store starts"
    d[j].phase = COMPUTED & may_store(j)
  ==>
  begin
    d[j].phase := STORING;
  end;
endruleset;

-- Only the oldest descriptor writes memory
ruleset j: desc_t; w: word_t do
  rule "store moves a word"
    d[j].phase = STORING & !d[j].stored[w]
    & forall i: desc_t do i >= j | d[i].phase = RETIRED end
  ==>
  begin
    assert buffer[d[j].output][w] = region_writer(d[j].output, compute_token(j) + 1)
      "store reads a word that is not its producer's";
    memory[d[j].store_mem][w] := store_token(j);
    d[j].stored[w] := true;
    if all_words(d[j].stored) then d[j].phase := STORED; endif;
  end;
endruleset;

-- Retire in order
ruleset j: desc_t do
  rule "retire"
    d[j].phase = STORED & forall i: desc_t do i >= j | d[i].phase = RETIRED end
  ==>
  begin
    d[j].phase := RETIRED;
  end;
endruleset;

rule "job finished or drained"
  (fetched = DESCS | faulted)
  & forall i: desc_t do
      i >= fetched | d[i].phase = RETIRED | (d[i].phase = CANCELLED & !d[i].inflight[0] & !d[i].inflight[1])
    end
==>
begin
end;

-- Only descriptors younger than the fault are cancelled, and older ones are untouched
invariant "fault is precise"
  faulted -> forall i: desc_t do
    (i < fault_desc -> d[i].phase != CANCELLED)
    & ((i >= fault_desc & i < fetched) -> (d[i].phase = CANCELLED))
  end;

-- Final memory equals sequential execution when no fault occurred
invariant "final memory"
  (!faulted & fetched = DESCS & forall i: desc_t do d[i].phase = RETIRED end)
  -> forall m: range_t do forall w: word_t do
       memory[m][w] = memory_writer(m, DESCS * 4 + 1)
     end end;
