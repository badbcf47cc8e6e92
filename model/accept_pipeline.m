-- Acceptance pipeline, cycle by cycle

-- Sizes
const
  NumSources: 2;
  SeqSpace: 3;        -- sequence numbers modulo 3
  HalfWindow: 1;
  IncSpace: 2;        -- 1-bit incarnation: a different one counts as newer
  BypassCommit: true; -- packet ahead commits in the verdict cycle
  BypassWrite: true;  -- entry written to the table in the verdict cycle
  BypassWritten: true; -- entry written in the cycle of the table read

type
  Source: 0..NumSources-1;
  Seq: 0..SeqSpace-1;
  Inc: 0..IncSpace-1;

  State: enum { UNSYNC, SYNCED, DENIED };
  Action: enum { DROP, ANSWER, DENY, DELIVER };

  Entry: record
    state: State;
    inc: Inc;
    expected: Seq;
  end;

  Header: record
    src: Source;
    seq: Seq;
    inc: Inc;
    sync: boolean;
    allowed: boolean;   -- result of the access check
  end;

  Verdict: record
    action: Action;
    next: Entry;
  end;

  -- Verdict stage: the entry read in the cycle before. The header fields other than the
  -- source are chosen in the verdict cycle, because nothing reads them before.
  JudgeStage: record
    valid: boolean;
    src: Source;
    stored: Entry;
  end;

  -- Commit stage
  CommitStage: record
    valid: boolean;
    src: Source;
    verdict: Verdict;
  end;

  -- Table write and the cycle after it
  WriteStage: record
    valid: boolean;
    src: Source;
    entry: Entry;
  end;

var
  seq_table: array [Source] of Entry;
  judge_stage: JudgeStage;
  commit_stage: CommitStage;
  write_stage: WriteStage;
  written_stage: WriteStage;
  sweeping: boolean;
  reference: array [Source] of Entry;   -- ghost: entries after every commit so far, in order

-- Sequence, incarnation and access rules for one header
function judge(hdr: Header; entry: Entry): Verdict;
var v: Verdict;
var start: boolean;
var same: boolean;
var behind: 0..SeqSpace-1;
begin
  start := hdr.sync & (entry.state = UNSYNC | hdr.inc != entry.inc);
  same := entry.state != UNSYNC & hdr.inc = entry.inc;
  if entry.state = UNSYNC then
    behind := 0;
  else
    behind := (entry.expected + SeqSpace - hdr.seq) % SeqSpace;
  endif;
  v.next.state := SYNCED;
  v.next.inc := hdr.inc;
  v.next.expected := (hdr.seq + 1) % SeqSpace;
  if !start & !same then
    v.action := ANSWER;                    -- RESYNC
  elsif !start & entry.state = DENIED then
    v.action := ANSWER;                    -- DENIED again
  elsif !start & behind != 0 & behind <= HalfWindow then
    v.action := ANSWER;                    -- duplicate
  elsif !start & behind != 0 then
    v.action := DROP;                      -- out of window
  elsif !hdr.allowed then
    v.action := DENY;
    v.next.state := DENIED;
  else
    v.action := DELIVER;
  endif;
  if v.action = DROP | v.action = ANSWER then
    undefine v.next;
  endif;
  return v;
end;

function writes(v: Verdict): boolean;
begin
  return v.action = DENY | v.action = DELIVER;
end;

-- One clock edge. The inputs are the source of the header that either receiver hands over
-- this cycle, the other fields of the header in the verdict stage, and whether the commit stage
-- finds what it needs (a free entry in the ACK queue of the header's port, and for a delivery a
-- free op queue entry, with the hub enabled and not halted). Only one packet commits in a
-- cycle, so one choice covers every combination of those conditions.
ruleset
  take: boolean; src: Source; seq: Seq; inc: Inc; sync: boolean; allowed: boolean;
  ready: boolean
do
  rule "clock"
    (take | src = 0) & (judge_stage.valid | (seq = 0 & inc = 0 & !sync & !allowed)) &
    ((commit_stage.valid & commit_stage.verdict.action != DROP) | !ready)
  ==>
  var go: boolean;
  var commit: boolean;
  var follows: boolean;
  var current: Entry;
  var verdict: Verdict;
  var expected: Verdict;
  var hdr: Header;
  var read: Entry;
  var accepted: boolean;
  begin
    -- No header is taken while the table is swept
    accepted := take & !sweeping;

    -- Commit: ACK and op together, or nothing
    go := false;
    commit := false;
    if commit_stage.valid then
      go := commit_stage.verdict.action = DROP | ready;
      commit := go & writes(commit_stage.verdict);
      if commit then
        reference[commit_stage.src] := commit_stage.verdict.next;
      endif;
    endif;

    -- Verdict with the bypasses
    if judge_stage.valid then
      hdr.src := judge_stage.src;
      hdr.seq := seq;
      hdr.inc := inc;
      hdr.sync := sync;
      hdr.allowed := allowed;
      current := judge_stage.stored;
      if BypassWritten & written_stage.valid & written_stage.src = hdr.src then
        current := written_stage.entry;
      endif;
      if BypassWrite & write_stage.valid & write_stage.src = hdr.src then
        current := write_stage.entry;
      endif;
      follows := commit_stage.valid & writes(commit_stage.verdict) &
                 commit_stage.src = hdr.src;
      if BypassCommit & follows & commit then
        current := commit_stage.verdict.next;
      endif;
      verdict := judge(hdr, current);

      -- The pipelined verdict must be the one the packets taken one at a time give
      expected := judge(hdr, reference[hdr.src]);
      assert expected.action = verdict.action "verdict differs from the reference";
      if writes(expected) then
        assert expected.next = verdict.next "next entry differs from the reference";
      endif;
    endif;

    -- Table read returns the entry before this cycle's write
    if accepted then
      read := seq_table[src];
    endif;

    -- Table write, or the sweep to unsynchronized after reset
    if sweeping then
      for s: Source do
        undefine seq_table[s];
        seq_table[s].state := UNSYNC;
      endfor;
      sweeping := false;
    elsif write_stage.valid then
      seq_table[write_stage.src] := write_stage.entry;
    endif;

    -- Advance the stages
    written_stage := write_stage;
    undefine write_stage;
    write_stage.valid := commit;
    if commit then
      write_stage.src := commit_stage.src;
      write_stage.entry := commit_stage.verdict.next;
    endif;

    undefine commit_stage;
    commit_stage.valid := judge_stage.valid;
    if judge_stage.valid then
      commit_stage.src := judge_stage.src;
      commit_stage.verdict := verdict;
    endif;

    undefine judge_stage;
    judge_stage.valid := accepted;
    if judge_stage.valid then
      judge_stage.src := src;
      judge_stage.stored := read;
    endif;

    if !written_stage.valid then
      undefine written_stage;
      written_stage.valid := false;
    endif;
  end;
endruleset;

-- Reset: the pipeline empties and the table is swept
rule "reset"
  true
==>
begin
  undefine judge_stage;
  judge_stage.valid := false;
  undefine commit_stage;
  commit_stage.valid := false;
  undefine write_stage;
  write_stage.valid := false;
  undefine written_stage;
  written_stage.valid := false;
  sweeping := true;
  for s: Source do
    undefine reference[s];
    reference[s].state := UNSYNC;
  endfor;
end;

startstate
begin
  for s: Source do
    undefine seq_table[s];
    seq_table[s].state := UNSYNC;
    undefine reference[s];
    reference[s].state := UNSYNC;
  endfor;
  undefine judge_stage;
  judge_stage.valid := false;
  undefine commit_stage;
  commit_stage.valid := false;
  undefine write_stage;
  write_stage.valid := false;
  undefine written_stage;
  written_stage.valid := false;
  sweeping := true;
end;

-- Once the pipeline is empty, the table holds the reference entries
invariant "table matches the reference when idle"
  (!judge_stage.valid & !commit_stage.valid & !write_stage.valid & !sweeping) ->
    forall s: Source do
      seq_table[s].state = reference[s].state &
      (reference[s].state != UNSYNC ->
         (seq_table[s].inc = reference[s].inc & seq_table[s].expected = reference[s].expected))
    endforall;
