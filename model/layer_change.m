-- Layer change on a 2x2 router mesh

-- Two sources feed the west inputs of rows 0 and 1. Layer 0 sends source A
-- to clusters 00 and 01 and source B to clusters 10 and 11. Layer 1 sends A
-- to clusters 00 and 10 and B to clusters 11 and 01, so router 10 and
-- router 01 take their flits from different inputs in the two layers.
-- Every link and cluster port holds one flit. Each cluster has two PEs:
-- PE 0 takes sequence 0 only, PE 1 takes every flit (multicast inside the
-- cluster).

const
  LAYERS: 2;
  FLITS_PER_LAYER: 2;
  SOURCES: 2;
  LINKS: 6;
  CLUSTERS: 4;
  PES: 2;

type
  layer_t: 0..LAYERS - 1;
  stage_t: 0..LAYERS;
  seq_t: 0..FLITS_PER_LAYER - 1;
  source_t: 0..SOURCES - 1;
  link_t: 0..LINKS - 1;
  cluster_t: 0..CLUSTERS - 1;
  router_t: 0..CLUSTERS - 1;
  pe_t: 0..PES - 1;
  sent_t: 0..LAYERS * FLITS_PER_LAYER;
  count_t: 0..FLITS_PER_LAYER;

  flit_t: record
    valid: boolean;
    layer: layer_t;
    source: source_t;
    seq: seq_t;
  end;

  -- Buffers: links 0..5, then one port per cluster
  buffer_t: 0..LINKS + CLUSTERS - 1;

var
  buffer: array [buffer_t] of flit_t;
  sent: array [source_t] of sent_t;
  router_layer: array [router_t] of stage_t;
  passed_last: array [router_t] of array [buffer_t] of boolean;
  pe_layer: array [cluster_t] of array [pe_t] of stage_t;
  received: array [cluster_t] of array [pe_t] of array [layer_t] of array [seq_t] of boolean;
  taken: array [cluster_t] of array [pe_t] of count_t;

-- Link numbering:
-- 0 router 00 west (source A)   1 router 01 west (from 00 east)
-- 2 router 01 south (from 11 north)   3 router 10 west (source B)
-- 4 router 10 north (from 00 south)   5 router 11 west (from 10 east)
-- Cluster port of router r is buffer LINKS + r.

-- Input that feeds output buffer out of router r in layer l, or -1
function route(r: router_t; l: layer_t; out: buffer_t): -1..LINKS - 1;
begin
  if r = 0 then
    if out = LINKS + 0 then return 0; endif;
    if l = 0 & out = 1 then return 0; endif;
    if l = 1 & out = 4 then return 0; endif;
  elsif r = 1 then
    if out = LINKS + 1 then
      if l = 0 then return 1; else return 2; endif;
    endif;
  elsif r = 2 then
    if out = LINKS + 2 then
      if l = 0 then return 3; else return 4; endif;
    endif;
    if out = 5 then return 3; endif;
  else
    if out = LINKS + 3 then return 5; endif;
    if l = 1 & out = 2 then return 5; endif;
  endif;
  return -1;
end;

-- Router that owns an input link
function owner(input: link_t): router_t;
begin
  if input = 0 then return 0;
  elsif input = 1 | input = 2 then return 1;
  elsif input = 3 | input = 4 then return 2;
  else return 3;
  endif;
end;

-- Router whose output feeds a buffer, or -1 for a source
function driver(b: buffer_t): -1..CLUSTERS - 1;
begin
  if b = 0 | b = 3 then return -1;
  elsif b = 1 | b = 4 then return 0;
  elsif b = 2 then return 3;
  elsif b = 5 then return 2;
  else return b - LINKS;
  endif;
end;

function input_used(r: router_t; l: layer_t; input: link_t): boolean;
begin
  for out: buffer_t do
    if driver(out) = r & route(r, l, out) = input then return true; endif;
  endfor;
  return false;
end;

-- Clusters that a source reaches in a layer
function reaches(l: layer_t; s: source_t; c: cluster_t): boolean;
begin
  if l = 0 then
    if s = 0 then return c = 0 | c = 1; else return c = 2 | c = 3; endif;
  else
    if s = 0 then return c = 0 | c = 2; else return c = 1 | c = 3; endif;
  endif;
end;

function pe_matches(p: pe_t; seq: seq_t): boolean;
begin
  return p = 1 | seq = 0;
end;

function expected(c: cluster_t; p: pe_t; l: layer_t): count_t;
var total: count_t;
begin
  total := 0;
  for s: source_t do
    if reaches(l, s, c) then
      if p = 1 then total := total + FLITS_PER_LAYER; else total := total + 1; endif;
    endif;
  endfor;
  return total;
end;

startstate
begin
  for b: buffer_t do
    undefine buffer[b];
    buffer[b].valid := false;
  endfor;
  for s: source_t do sent[s] := 0; endfor;
  for r: router_t do
    router_layer[r] := 0;
    for b: buffer_t do passed_last[r][b] := false; endfor;
  endfor;
  for c: cluster_t do
    for p: pe_t do
      pe_layer[c][p] := 0;
      taken[c][p] := 0;
      for l: layer_t do
        for q: seq_t do received[c][p][l][q] := false; endfor;
      endfor;
    endfor;
  endfor;
end;

-- Source sends its next flit
ruleset s: source_t do
  rule "source sends"
    sent[s] < LAYERS * FLITS_PER_LAYER & !buffer[s * 3].valid
  ==>
  begin
    buffer[s * 3].valid := true;
    buffer[s * 3].layer := sent[s] / FLITS_PER_LAYER;
    buffer[s * 3].source := s;
    buffer[s * 3].seq := sent[s] % FLITS_PER_LAYER;
    sent[s] := sent[s] + 1;
  end;
endruleset;

-- Router forwards one input to every output that selects it, in lockstep
ruleset input: link_t do
  rule "router forwards"
    buffer[input].valid
    & router_layer[owner(input)] < LAYERS
    & buffer[input].layer = router_layer[owner(input)]
  ==>
  var r: router_t;
      l: layer_t;
      ready: boolean;
      any: boolean;
  begin
    r := owner(input);
    l := router_layer[r];
    assert input_used(r, l, input) "flit arrives on an input that the active table does not use";
    ready := true;
    any := false;
    for out: buffer_t do
      if driver(out) = r & route(r, l, out) = input then
        any := true;
        if buffer[out].valid then ready := false; endif;
      endif;
    endfor;
    if any & ready then
      for out: buffer_t do
        if driver(out) = r & route(r, l, out) = input then
          buffer[out] := buffer[input];
        endif;
      endfor;
      if buffer[input].seq = FLITS_PER_LAYER - 1 then
        passed_last[r][input] := true;
      endif;
      undefine buffer[input];
      buffer[input].valid := false;
    endif;
  end;
endruleset;

-- Router switches once every used input has passed its last flit
ruleset r: router_t do
  rule "router switches table"
    router_layer[r] < LAYERS
    & forall input: link_t do
        owner(input) != r | !input_used(r, router_layer[r], input) | passed_last[r][input]
      end
  ==>
  begin
    router_layer[r] := router_layer[r] + 1;
    for b: buffer_t do passed_last[r][b] := false; endfor;
  end;
endruleset;

-- Cluster switch delivers a flit once no PE is still in an older layer.
-- A PE that has already finished the flit's layer is passed over.
ruleset c: cluster_t do
  rule "cluster switch delivers"
    buffer[LINKS + c].valid
    & forall p: pe_t do pe_layer[c][p] >= buffer[LINKS + c].layer end
  ==>
  var f: flit_t;
  begin
    f := buffer[LINKS + c];
    assert reaches(f.layer, f.source, c) "flit reaches a cluster outside its route";
    for p: pe_t do
      if pe_layer[c][p] = f.layer & pe_matches(p, f.seq) then
        assert !received[c][p][f.layer][f.seq] "PE takes a flit twice";
        taken[c][p] := taken[c][p] + 1;
        assert taken[c][p] <= expected(c, p, f.layer) "PE takes more flits than its layer sends it";
      endif;
    endfor;
    for p: pe_t do
      if pe_layer[c][p] = f.layer & pe_matches(p, f.seq) then
        received[c][p][f.layer][f.seq] := true;
      endif;
    endfor;
    undefine buffer[LINKS + c];
    buffer[LINKS + c].valid := false;
  end;
endruleset;

-- PE issues its last product and switches layer
ruleset c: cluster_t; p: pe_t do
  rule "PE end marker"
    pe_layer[c][p] < LAYERS & taken[c][p] = expected(c, p, pe_layer[c][p])
  ==>
  begin
    pe_layer[c][p] := pe_layer[c][p] + 1;
    taken[c][p] := 0;
  end;
endruleset;

rule "all layers finished"
  forall c: cluster_t do forall p: pe_t do pe_layer[c][p] = LAYERS end end
==>
begin
end;

-- Nothing is left behind once every PE has finished
invariant "finished means drained and delivered"
  (forall c: cluster_t do forall p: pe_t do pe_layer[c][p] = LAYERS end end)
  -> (forall b: buffer_t do !buffer[b].valid end
      & forall s: source_t do sent[s] = LAYERS * FLITS_PER_LAYER end
      & forall c: cluster_t do forall p: pe_t do forall l: layer_t do forall q: seq_t do
          received[c][p][l][q] = ((reaches(l, 0, c) | reaches(l, 1, c)) & pe_matches(p, q))
        end end end end);

-- A PE never holds flits of a layer it has left
invariant "no mixing of layers"
  forall c: cluster_t do forall p: pe_t do
    pe_layer[c][p] < LAYERS -> taken[c][p] <= expected(c, p, pe_layer[c][p])
  end end;
