-- HARQ buffer traffic: two jobs on one region, AXI reads, writes and B responses

const
  JOBS: 2;
  LINES: 2;
  IDS: 2;
  WQ_DEPTH: 4;

type
  job_t: 0..JOBS - 1;
  line_t: 0..LINES - 1;
  id_t: 0..IDS - 1;
  ver_t: 0..JOBS;
  wcount_t: 0..WQ_DEPTH;
  rd_state_t: enum { RD_NONE, RD_OUT, RD_DONE };

  job_rec: record
    announced: boolean;
    combine: boolean;
    touched: array [line_t] of boolean;
    rd: array [line_t] of rd_state_t;
    rdata: array [line_t] of ver_t;
    writes_open: wcount_t;
    retired: boolean;
  end;

  id_rec: record
    busy: boolean;
    job: job_t;
    line: line_t;
  end;

  ar_rec: record
    valid: boolean;
    line: line_t;
  end;

  r_rec: record
    valid: boolean;
    data: ver_t;
  end;

  wr_rec: record
    line: line_t;
    ver: ver_t;
    job: job_t;
  end;

var
  jobs: array [job_t] of job_rec;
  ids: array [id_t] of id_rec;
  ar: array [id_t] of ar_rec;
  r: array [id_t] of r_rec;
  mem: array [line_t] of ver_t;

  -- one write ID, so writes and B responses stay in issue order
  wq: array [0..WQ_DEPTH - 1] of wr_rec;
  wq_count: wcount_t;
  bq: array [0..WQ_DEPTH - 1] of job_t;
  bq_count: wcount_t;

  next_job: 0..JOBS;
  cmb_job: 0..JOBS;
  cmb_line: line_t;

  -- ghost: latest writer of each line in ring order
  last_writer: array [line_t] of ver_t;

procedure reset_all();
begin
  for j: job_t do
    jobs[j].announced := false;
    undefine jobs[j].combine;
    for l: line_t do
      undefine jobs[j].touched[l];
      jobs[j].rd[l] := RD_NONE;
      undefine jobs[j].rdata[l];
    end;
    jobs[j].writes_open := 0;
    jobs[j].retired := false;
  end;
  for i: id_t do
    ids[i].busy := false;
    undefine ids[i].job;
    undefine ids[i].line;
    ar[i].valid := false;
    undefine ar[i].line;
    r[i].valid := false;
    undefine r[i].data;
  end;
  for l: line_t do
    mem[l] := 0;
    last_writer[l] := 0;
  end;
  for k: 0..WQ_DEPTH - 1 do
    undefine wq[k];
    undefine bq[k];
  end;
  wq_count := 0;
  bq_count := 0;
  next_job := 0;
  cmb_job := 0;
  cmb_line := 0;
end;

function older_open(j: job_t): boolean;
begin
  for i: job_t do
    if i < j & jobs[i].announced & !jobs[i].retired then
      return true;
    end;
  end;
  return false;
end;

function older_read_out(j: job_t; l: line_t): boolean;
begin
  for i: job_t do
    if i < j & jobs[i].rd[l] = RD_OUT then
      return true;
    end;
  end;
  return false;
end;

startstate "reset"
begin
  reset_all();
end;

-- Announce in job order, new or combining, any touched pattern
ruleset c: boolean; t0: boolean; t1: boolean do
  rule "announce"
    next_job < JOBS
  ==>
  begin
    jobs[next_job].announced := true;
    jobs[next_job].combine := c;
    if c then
      jobs[next_job].touched[0] := t0;
      jobs[next_job].touched[1] := t1;
    else
      jobs[next_job].touched[0] := true;
      jobs[next_job].touched[1] := true;
    end;
    next_job := next_job + 1;
  end;
end;

-- Prefetch: a younger read waits for every older write of the region
ruleset j: job_t; l: line_t; i: id_t do
  rule "issue read"
    jobs[j].announced & jobs[j].combine & jobs[j].rd[l] = RD_NONE &
    !ids[i].busy & !older_open(j)
  ==>
  begin
    ids[i].busy := true;
    ids[i].job := j;
    ids[i].line := l;
    ar[i].valid := true;
    ar[i].line := l;
    jobs[j].rd[l] := RD_OUT;
  end;
end;

-- Memory serves reads in any order across IDs
ruleset i: id_t do
  rule "memory read"
    ar[i].valid & !r[i].valid
  ==>
  begin
    r[i].valid := true;
    r[i].data := mem[ar[i].line];
    ar[i].valid := false;
    undefine ar[i].line;
  end;
end;

ruleset i: id_t do
  rule "R beat"
    r[i].valid
  ==>
  var j: job_t;
      l: line_t;
  begin
    assert ids[i].busy & jobs[ids[i].job].rd[ids[i].line] = RD_OUT
      "R beat on an ID with nothing outstanding";
    j := ids[i].job;
    l := ids[i].line;
    jobs[j].rd[l] := RD_DONE;
    jobs[j].rdata[l] := r[i].data;
    r[i].valid := false;
    undefine r[i].data;
  end;
end;

-- Combine in job and line order
rule "combine"
  cmb_job < JOBS &
  jobs[cmb_job].announced &
  (!jobs[cmb_job].combine | jobs[cmb_job].rd[cmb_line] = RD_DONE) &
  wq_count < WQ_DEPTH
==>
var j: job_t;
    l: line_t;
begin
  j := cmb_job;
  l := cmb_line;
  if jobs[j].combine then
    assert jobs[j].rdata[l] = last_writer[l]
      "combine missed an older write-back";
    for i: id_t do
      if ids[i].busy & ids[i].job = j & ids[i].line = l then
        ids[i].busy := false;
        undefine ids[i].job;
        undefine ids[i].line;
      end;
    end;
  end;

  if jobs[j].touched[l] then
    assert !older_read_out(j, l) "write overtakes an older read";
    wq[wq_count].line := l;
    wq[wq_count].ver := j + 1;
    wq[wq_count].job := j;
    wq_count := wq_count + 1;
    jobs[j].writes_open := jobs[j].writes_open + 1;
    last_writer[l] := j + 1;
  end;

  if l = LINES - 1 then
    cmb_line := 0;
    cmb_job := cmb_job + 1;
  else
    cmb_line := l + 1;
  end;
end;

rule "memory write"
  wq_count > 0 & bq_count < WQ_DEPTH
==>
begin
  mem[wq[0].line] := wq[0].ver;
  bq[bq_count] := wq[0].job;
  bq_count := bq_count + 1;
  for k: 0..WQ_DEPTH - 2 do
    if k + 1 < wq_count then
      wq[k] := wq[k + 1];
    end;
  end;
  undefine wq[wq_count - 1];
  wq_count := wq_count - 1;
end;

rule "B beat"
  bq_count > 0
==>
var j: job_t;
begin
  j := bq[0];
  assert jobs[j].writes_open > 0 "B response with nothing outstanding";
  jobs[j].writes_open := jobs[j].writes_open - 1;
  for k: 0..WQ_DEPTH - 2 do
    if k + 1 < bq_count then
      bq[k] := bq[k + 1];
    end;
  end;
  undefine bq[bq_count - 1];
  bq_count := bq_count - 1;
end;

-- A block leaves the hazard table after its last B response
ruleset j: job_t do
  rule "retire"
    jobs[j].announced & !jobs[j].retired & cmb_job > j &
    jobs[j].writes_open = 0
  ==>
  begin
    jobs[j].retired := true;
  end;
end;

rule "restart"
  next_job = JOBS & jobs[JOBS - 1].retired & wq_count = 0 & bq_count = 0
==>
begin
  for l: line_t do
    assert mem[l] = last_writer[l] "memory differs from ring order";
  end;
  reset_all();
end;

invariant "ID table matches outstanding reads"
  forall i: id_t do
    ids[i].busy -> jobs[ids[i].job].rd[ids[i].line] != RD_NONE
  end;
