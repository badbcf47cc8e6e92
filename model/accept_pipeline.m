-- Acceptance pipeline, cycle by cycle

-- Sizes
const
  NumSources: 2;
  SeqSpace: 2;        -- 1-bit sequence numbers, so no number is out of the window
  HalfWindow: 1;
  IncSpace: 2;        -- 1-bit incarnation: a different one counts as newer
  BypassCommit: true; -- packet ahead commits in the verdict cycle
  BypassW: true;      -- committed one cycle before the verdict, written to the table now
  BypassW2: true;     -- committed two cycles before the verdict
  BypassW3: true;     -- committed three cycles before, written in the cycle of the table read

type
  Source: scalarset(NumSources);
  Seq: 0..SeqSpace-1;
  Inc: 0..IncSpace-1;

  State: enum { UNSYNC, SYNCED, DENIED };
  Class: enum { SEQ_NEXT, SEQ_RESYNC, SEQ_DENIED, SEQ_DUP, SEQ_WINDOW };
  Action: enum { DROP, ANSWER, DENY, DELIVER };

  Entry: record
    state: State;
    inc: Inc;
    expected: Seq;
  end;

  Header: record
    seq: Seq;
    inc: Inc;
    sync: boolean;
  end;

  Verdict: record
    action: Action;
    next: Entry;
  end;

  -- Read data back (pipe_q[1]). The header is taken one cycle before its table read and
  -- touches no state in that cycle, so it enters the model at the read.
  ClassStage: record
    valid: boolean;
    src: Source;
    stored: Entry;
  end;

  -- Verdict stage (pipe_q[2]). The header fields other than the source are chosen here, and
  -- the classes are formed here rather than a cycle earlier as in the RTL. The entry is
  -- undefined when an enabled bypass will replace it.
  JudgeStage: record
    valid: boolean;
    src: Source;
    stored: Entry;
  end;

  -- Commit stage (d)
  CommitStage: record
    valid: boolean;
    src: Source;
    verdict: Verdict;
  end;

  -- Registered table write port, shared with the sweep
  TableWrite: record
    valid: boolean;
    sweep: boolean;
    src: Source;
    entry: Entry;
  end;

  -- Bypass registers W, W2 and W3
  Update: record
    valid: boolean;
    src: Source;
    entry: Entry;
  end;

var
  seq_table: array [Source] of Entry;
  class_stage: ClassStage;
  judge_stage: JudgeStage;
  commit_stage: CommitStage;
  table_write: TableWrite;
  w_stage: Update;
  w2_stage: Update;
  w3_stage: Update;
  sweep_done: boolean;
  reference: array [Source] of Entry;   -- ghost: entries after every commit so far, in order

-- Sequence and incarnation rules for one header
function classify(hdr: Header; entry: Entry): Class;
var behind: 0..SeqSpace-1;
begin
  if hdr.sync & (entry.state = UNSYNC | hdr.inc != entry.inc) then
    return SEQ_NEXT;
  endif;
  if entry.state = UNSYNC | hdr.inc != entry.inc then
    return SEQ_RESYNC;
  endif;
  if entry.state = DENIED then
    return SEQ_DENIED;
  endif;
  behind := (entry.expected + SeqSpace - hdr.seq) % SeqSpace;
  if behind = 0 then
    return SEQ_NEXT;
  elsif behind <= HalfWindow then
    return SEQ_DUP;
  endif;
  return SEQ_WINDOW;
end;

-- Add the access rule
function decide(hdr: Header; seq_class: Class; allowed: boolean): Verdict;
var v: Verdict;
begin
  v.next.state := SYNCED;
  v.next.inc := hdr.inc;
  v.next.expected := (hdr.seq + 1) % SeqSpace;
  switch seq_class
  case SEQ_RESYNC, SEQ_DENIED, SEQ_DUP:
    v.action := ANSWER;
  case SEQ_WINDOW:
    v.action := DROP;
  else
    if allowed then
      v.action := DELIVER;
    else
      v.action := DENY;
      v.next.state := DENIED;
    endif;
  endswitch;
  if v.action = DROP | v.action = ANSWER then
    undefine v.next;
  endif;
  return v;
end;

function writes(v: Verdict): boolean;
begin
  return v.action = DENY | v.action = DELIVER;
end;

function hit(stage: Update; src: Source): boolean;
begin
  return stage.valid & stage.src = src;
end;

-- Bypass select in the RTL order, then the late commit select. W, W2 and W3 now hold what the
-- commit stage, W and W2 held in the cycle before, when the RTL registered their classes.
function verdict_class(hdr: Header; commit: boolean): Class;
var src: Source;
var follows: boolean;
begin
  src := judge_stage.src;
  follows := commit_stage.valid & writes(commit_stage.verdict) & commit_stage.src = src;
  if BypassCommit & follows & commit then
    return classify(hdr, commit_stage.verdict.next);
  elsif BypassW & hit(w_stage, src) then
    return classify(hdr, w_stage.entry);
  elsif BypassW2 & hit(w2_stage, src) then
    return classify(hdr, w2_stage.entry);
  elsif BypassW3 & hit(w3_stage, src) then
    return classify(hdr, w3_stage.entry);
  endif;
  return classify(hdr, judge_stage.stored);
end;

-- Whether the packet in the commit stage commits
function commits(ready: boolean): boolean;
begin
  return commit_stage.valid & (commit_stage.verdict.action = DROP | ready) &
         writes(commit_stage.verdict);
end;

-- The access check matters only to a verdict of the next number. A reference verdict of the
-- next number differs from any other pipeline verdict whatever the check gives.
function access_matters(hdr: Header; ready: boolean): boolean;
begin
  return judge_stage.valid & verdict_class(hdr, commits(ready)) = SEQ_NEXT;
end;

-- One clock edge. The inputs are the source of the header whose table read is issued this
-- cycle, the other fields of the header in the verdict stage with its access check result, and
-- whether the commit stage finds what it needs (a free entry in the ACK queue of the header's
-- port, and for a delivery a free op queue entry, with the hub enabled and not halted). Only one
-- packet commits in a cycle, so one choice covers every combination of those conditions.
procedure clock(read_valid: boolean; read_src: Source; hdr: Header; allowed: boolean;
                ready: boolean);
var commit: boolean;
var src: Source;
var verdict: Verdict;
var expected: Verdict;
var read: Entry;
var replaced: boolean;
begin
  -- Commit: ACK and op together, or nothing
  commit := commits(ready);
  if commit then
    reference[commit_stage.src] := commit_stage.verdict.next;
  endif;

  -- Verdict
  if judge_stage.valid then
    src := judge_stage.src;
    verdict := decide(hdr, verdict_class(hdr, commit), allowed);

    -- Compare with the packets taken one at a time
    expected := decide(hdr, classify(hdr, reference[src]), allowed);
    assert expected.action = verdict.action "verdict differs from the reference";
    if writes(expected) then
      assert expected.next = verdict.next "next entry differs from the reference";
    endif;
  endif;

  -- Table read returns the entry before this cycle's write
  if read_valid then
    read := seq_table[read_src];
  endif;

  -- Table write from the write register
  if table_write.valid then
    if table_write.sweep then
      for s: Source do
        undefine seq_table[s];
        seq_table[s].state := UNSYNC;
      endfor;
    else
      seq_table[table_write.src] := table_write.entry;
    endif;
  endif;

  -- Load the write register, the sweep first
  undefine table_write;
  table_write.valid := !sweep_done | commit;
  table_write.sweep := !sweep_done;
  if sweep_done & commit then
    table_write.src := commit_stage.src;
    table_write.entry := commit_stage.verdict.next;
  endif;
  sweep_done := true;

  -- Find whether an enabled bypass will replace the entry read for the class stage
  replaced := false;
  if class_stage.valid then
    src := class_stage.src;
    replaced := (BypassW & commit & commit_stage.src = src) |
                (BypassW2 & hit(w_stage, src)) |
                (BypassW3 & hit(w2_stage, src));
  endif;

  -- Shift the bypass registers
  w3_stage := w2_stage;
  w2_stage := w_stage;
  undefine w_stage;
  w_stage.valid := commit;
  if commit then
    w_stage.src := commit_stage.src;
    w_stage.entry := commit_stage.verdict.next;
  endif;

  -- Advance the pipeline
  undefine commit_stage;
  commit_stage.valid := judge_stage.valid;
  if judge_stage.valid then
    commit_stage.src := judge_stage.src;
    commit_stage.verdict := verdict;
  endif;

  undefine judge_stage;
  judge_stage.valid := class_stage.valid;
  if class_stage.valid then
    judge_stage.src := class_stage.src;
    if !replaced then
      judge_stage.stored := class_stage.stored;
    endif;
  endif;

  undefine class_stage;
  class_stage.valid := read_valid;
  if read_valid then
    class_stage.src := read_src;
    class_stage.stored := read;
  endif;
end;

function hdr_of(seq: Seq; inc: Inc; sync: boolean): Header;
var hdr: Header;
begin
  hdr.seq := seq;
  hdr.inc := inc;
  hdr.sync := sync;
  return hdr;
end;

-- Clock edges. Inputs that nothing reads this cycle are fixed, so that each edge is one rule.
-- A header is read only if it could be taken in the cycle before, after the sweep.
ruleset
  seq: Seq; inc: Inc; sync: boolean; allowed: boolean; ready: boolean
do
  ruleset src: Source do
    rule "clock, table read"
      sweep_done & !(table_write.valid & table_write.sweep) &
      (judge_stage.valid | (seq = 0 & inc = 0 & !sync)) &
      (!allowed | access_matters(hdr_of(seq, inc, sync), ready)) &
      ((commit_stage.valid & commit_stage.verdict.action != DROP) | !ready)
    ==>
    var hdr: Header;
    begin
      hdr.seq := seq;
      hdr.inc := inc;
      hdr.sync := sync;
      clock(true, src, hdr, allowed, ready);
    end;
  endruleset;

  rule "clock, no table read"
    (judge_stage.valid | (seq = 0 & inc = 0 & !sync)) &
      (!allowed | access_matters(hdr_of(seq, inc, sync), ready)) &
    ((commit_stage.valid & commit_stage.verdict.action != DROP) | !ready)
  ==>
  var hdr: Header;
  var none: Source;
  begin
    hdr.seq := seq;
    hdr.inc := inc;
    hdr.sync := sync;
    undefine none;
    clock(false, none, hdr, allowed, ready);
  end;
endruleset;

-- Empty the pipeline and start the sweep
procedure restart();
begin
  undefine class_stage;
  class_stage.valid := false;
  undefine judge_stage;
  judge_stage.valid := false;
  undefine commit_stage;
  commit_stage.valid := false;
  undefine table_write;
  table_write.valid := false;
  undefine w_stage;
  w_stage.valid := false;
  undefine w2_stage;
  w2_stage.valid := false;
  undefine w3_stage;
  w3_stage.valid := false;
  sweep_done := false;
  for s: Source do
    undefine reference[s];
    reference[s].state := UNSYNC;
  endfor;
end;

-- Reset: the table keeps its contents until the sweep
rule "reset"
  true
==>
begin
  restart();
end;

startstate
begin
  for s: Source do
    undefine seq_table[s];
    seq_table[s].state := UNSYNC;
  endfor;
  restart();
end;

-- Once the pipeline is empty, the table holds the reference entries
invariant "table matches the reference when idle"
  (!class_stage.valid & !judge_stage.valid & !commit_stage.valid &
   !table_write.valid & sweep_done) ->
    forall s: Source do
      seq_table[s].state = reference[s].state &
      (reference[s].state != UNSYNC ->
         (seq_table[s].inc = reference[s].inc & seq_table[s].expected = reference[s].expected))
    endforall;
