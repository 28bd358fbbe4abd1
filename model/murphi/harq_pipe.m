-- HARQ manager pipeline, cycle by cycle, two jobs on one region, with parking

const
  JOBS: 2;
  LINES: 3;
  BURST: 2;
  BURSTS: 2;
  IDS: 2;
  RESUME_ID: IDS;

  -- A parked job is pinned from its first combined line. make model-harq
  -- also runs a copy that pins it at its last B response, which must fail.
  RULE_PIN_AT_COMBINE: true;
  CMDS: 2;
  WLINES: 4;

type
  job_t: 0..JOBS - 1;
  jcount_t: 0..JOBS;
  line_t: 0..LINES - 1;
  beat_t: 0..BURST;
  bidx_t: 0..BURST - 1;
  burst_t: 0..BURSTS - 1;
  id_t: 0..IDS - 1;
  arid_t: 0..IDS;
  ver_t: 0..JOBS;
  cmd_count_t: 0..CMDS;
  wl_count_t: 0..WLINES;
  mask_t: array [bidx_t] of boolean;

  slot_rec: record
    alloc: boolean;
    issued: boolean;
    rx: beat_t;
    len: beat_t;
    job: job_t;
    burst: burst_t;
  end;

  cmd_rec: record
    job: job_t;
    burst: burst_t;
    len: beat_t;
    mask: mask_t;
    drop: boolean;
    last: boolean;
  end;

  comp_rec: record
    job: job_t;
    last: boolean;
    needs_b: boolean;
  end;

var
  -- block records and hazard table
  announced: jcount_t;
  combine: array [job_t] of boolean;
  dep: array [job_t] of array [job_t] of boolean;
  retired: array [job_t] of boolean;

  -- read issue
  rd_job: jcount_t;
  rd_burst: burst_t;
  ar_valid: boolean;
  ar_id: arid_t;
  next_id: id_t;

  -- reorder buffer
  slots: array [id_t] of slot_rec;
  rob: array [id_t] of array [bidx_t] of ver_t;

  -- combine
  cmb_job: jcount_t;
  cmb_line: line_t;
  cmb_slot: id_t;
  col_mask: mask_t;
  col_count: beat_t;

  -- write issue, one write ID
  cmds: array [0..CMDS - 1] of cmd_rec;
  cmd_count: cmd_count_t;
  wcmds: array [0..CMDS - 1] of cmd_rec;
  wcmd_count: cmd_count_t;
  w_sent: beat_t;
  w_lines: wl_count_t;
  comps: array [0..2 * CMDS - 1] of comp_rec;
  comp_count: 0..2 * CMDS;
  b_pending: 0..2 * CMDS;

  -- parking: pbits in job order, pins, and the resume read on an ID of its
  -- own, streamed in job order
  pbit_count: jcount_t;
  park: array [job_t] of boolean;
  pinned: array [job_t] of boolean;
  resumed: array [job_t] of boolean;
  rs_job: jcount_t;
  rs_burst: burst_t;
  rslot: slot_rec;
  rrob: array [bidx_t] of ver_t;
  rs_out: jcount_t;
  rs_line: line_t;

  mem: array [line_t] of ver_t;
  last_writer: array [line_t] of ver_t;
  combined: 0..JOBS * LINES;
  -- ghost: what a parked job's region holds after its own combine
  park_image: array [job_t] of array [line_t] of ver_t;

procedure clear_mask(var m: mask_t);
begin
  for k: bidx_t do
    m[k] := false;
  end;
end;

procedure reset_all();
begin
  announced := 0;
  for j: job_t do
    undefine combine[j];
    retired[j] := false;
    for i: job_t do
      dep[j][i] := false;
    end;
  end;
  rd_job := 0;
  rd_burst := 0;
  ar_valid := false;
  undefine ar_id;
  next_id := 0;
  for s: id_t do
    slots[s].alloc := false;
    slots[s].issued := false;
    slots[s].rx := 0;
    undefine slots[s].len;
    undefine slots[s].job;
    undefine slots[s].burst;
    undefine rob[s];
  end;
  cmb_job := 0;
  cmb_line := 0;
  cmb_slot := 0;
  clear_mask(col_mask);
  col_count := 0;
  undefine cmds;
  cmd_count := 0;
  undefine wcmds;
  wcmd_count := 0;
  w_sent := 0;
  w_lines := 0;
  undefine comps;
  comp_count := 0;
  b_pending := 0;
  pbit_count := 0;
  for j: job_t do
    undefine park[j];
    pinned[j] := false;
    resumed[j] := false;
    undefine park_image[j];
  end;
  rs_job := 0;
  rs_burst := 0;
  rslot.alloc := false;
  rslot.issued := false;
  rslot.rx := 0;
  undefine rslot.len;
  undefine rslot.job;
  undefine rslot.burst;
  undefine rrob;
  rs_out := 0;
  rs_line := 0;
  for l: line_t do
    mem[l] := 0;
    last_writer[l] := 0;
  end;
  combined := 0;
end;

function older_pinned(j: job_t): boolean;
begin
  for i: job_t do
    if i < j & pinned[i] then
      return true;
    end;
  end;
  return false;
end;

function burst_len(b: burst_t): beat_t;
begin
  if b = BURSTS - 1 & LINES % BURST != 0 then
    return LINES % BURST;
  end;
  return BURST;
end;

function older_read_out(j: job_t; b: burst_t): boolean;
begin
  for s: id_t do
    if slots[s].alloc & slots[s].job < j & slots[s].burst = b &
       slots[s].rx < slots[s].len then
      return true;
    end;
  end;
  return false;
end;

startstate "reset"
begin
  reset_all();
end;

-- One clock. The environment picks the block record, the pbit, the LLR line
-- and its touched flag, which ID returns an R beat (RESUME_ID for the resume
-- read, IDS + 1 for none), the AR, AW, W and B handshakes, and whether the
-- engine takes a resumed line. A job behind a parked job parks too.
ruleset c: boolean; blk: boolean; pbit: 0..2; line_in: boolean;
        touch: boolean; rsel: 0..IDS + 1; arready: boolean; awready: boolean;
        wready: boolean; bvalid: boolean; rs_take: boolean do
  rule "clock"
    (!c | blk) & (!touch | line_in) & (!arready | ar_valid) &
    (pbit = 0 | (pbit_count < JOBS &
                 (pbit_count = 0 | !park[pbit_count - 1] | pbit = 2))) &
    (rsel = IDS + 1 |
     (rsel = RESUME_ID & rslot.issued & rslot.rx < rslot.len) |
     (rsel < IDS & slots[rsel].issued & slots[rsel].rx < slots[rsel].len)) &
    (!bvalid | b_pending > 0) & (!awready | cmd_count > 0) &
    (!wready | wcmd_count > 0)
  ==>
  var take_blk, fire, slot_ready, burst_end, do_retire, aw_go, w_go, w_done,
      comp_pop, ar_load, rs_load, rs_fire: boolean;
      j, rj: job_t;
      l: line_t;
      k: bidx_t;
      head: comp_rec;
      cmd: cmd_rec;
  begin
    -- decisions on the current state
    take_blk := blk & announced < JOBS;
    fire := false;
    if line_in & cmb_job < announced & cmb_job < pbit_count &
       cmd_count < CMDS & w_lines + col_count < WLINES then
      if combine[cmb_job] then
        slot_ready := slots[cmb_slot].alloc &
                      slots[cmb_slot].rx > cmb_line % BURST;
        fire := slot_ready;
      else
        fire := true;
      end;
    end;
    ar_load := !ar_valid & rd_job < announced & !slots[next_id].alloc;
    if ar_load then
      rj := rd_job;
      if !combine[rj] then
        ar_load := false;
      else
        for i: job_t do
          if dep[rj][i] then
            ar_load := false;
          end;
        end;
      end;
    end;

    -- the resume read starts once its job's park write-back has retired, and
    -- takes the AR channel when no combine read does
    rs_load := !ar_valid & !ar_load & rs_job < pbit_count & !rslot.alloc;
    if rs_load then
      rs_load := park[rs_job] & retired[rs_job];
    end;
    rs_fire := false;
    if rs_take & rs_out < pbit_count & rslot.alloc then
      rs_fire := park[rs_out] & rslot.job = rs_out &
                 rslot.rx > rs_line % BURST;
    end;

    -- resumed line to the engine
    if rs_fire then
      assert rslot.burst = rs_line / BURST "resume took a line of another burst";
      assert rrob[rs_line % BURST] = park_image[rs_out][rs_line]
        "resume read returned other than the parked job's write-back";
      if rs_line % BURST = BURST - 1 | rs_line = LINES - 1 then
        rslot.alloc := false;
        rslot.issued := false;
        rslot.rx := 0;
        undefine rslot.len;
        undefine rslot.job;
        undefine rslot.burst;
        undefine rrob;
      end;
      if rs_line = LINES - 1 then
        rs_line := 0;
        rs_out := rs_out + 1;
      else
        rs_line := rs_line + 1;
      end;
    elsif rs_out < pbit_count then
      if !park[rs_out] then
        rs_out := rs_out + 1;
      end;
    end;

    -- R beat of the resume read; the read completes with the last beat of
    -- its last burst, which releases the pin
    if rsel = RESUME_ID then
      rrob[rslot.rx] := mem[rslot.burst * BURST + rslot.rx];
      rslot.rx := rslot.rx + 1;
      if rslot.rx = rslot.len & rslot.burst = BURSTS - 1 then
        resumed[rslot.job] := true;
        pinned[rslot.job] := false;
      end;
    end;

    -- R beat into the reorder buffer, data as memory holds it now
    if rsel < IDS then
      rob[rsel][slots[rsel].rx] :=
        mem[slots[rsel].burst * BURST + slots[rsel].rx];
      slots[rsel].rx := slots[rsel].rx + 1;
    end;

    -- AR handshake
    if ar_valid & arready then
      if ar_id = RESUME_ID then
        rslot.issued := true;
      else
        slots[ar_id].issued := true;
      end;
      ar_valid := false;
      undefine ar_id;
    end;

    -- resume read issue in job order, skipping streamed jobs
    if rs_load then
      ar_valid := true;
      ar_id := RESUME_ID;
      rslot.alloc := true;
      rslot.rx := 0;
      rslot.len := burst_len(rs_burst);
      rslot.job := rs_job;
      rslot.burst := rs_burst;
      if rs_burst = BURSTS - 1 then
        rs_burst := 0;
        rs_job := rs_job + 1;
      else
        rs_burst := rs_burst + 1;
      end;
    elsif rs_job < pbit_count & !rslot.alloc then
      if !park[rs_job] then
        rs_job := rs_job + 1;
      end;
    end;

    -- read issue skips new blocks and waits on older writes of the region
    if rd_job < announced & !combine[rd_job] then
      rd_job := rd_job + 1;
    elsif ar_load then
      ar_valid := true;
      ar_id := next_id;
      slots[next_id].alloc := true;
      slots[next_id].rx := 0;
      slots[next_id].len := burst_len(rd_burst);
      slots[next_id].job := rd_job;
      slots[next_id].burst := rd_burst;
      next_id := (next_id + 1) % IDS;
      if rd_burst = BURSTS - 1 then
        rd_burst := 0;
        rd_job := rd_job + 1;
      else
        rd_burst := rd_burst + 1;
      end;
    end;

    -- combine one line
    if fire then
      j := cmb_job;
      l := cmb_line;
      k := l % BURST;
      if combine[j] then
        assert slots[cmb_slot].job = j & slots[cmb_slot].burst = l / BURST
          "combine took a line of another burst";
        assert rob[cmb_slot][k] = last_writer[l]
          "combine missed an older write-back";
      end;
      col_mask[k] := touch | !combine[j];
      col_count := col_count + 1;
      if col_mask[k] then
        last_writer[l] := j + 1;
      end;
      if park[j] then
        pinned[j] := RULE_PIN_AT_COMBINE;
        park_image[j][l] := last_writer[l];
      end;
      combined := combined + 1;
      burst_end := (k = BURST - 1) | (l = LINES - 1);
      if burst_end then
        cmds[cmd_count].job := j;
        cmds[cmd_count].burst := l / BURST;
        cmds[cmd_count].len := col_count;
        cmds[cmd_count].mask := col_mask;
        cmds[cmd_count].drop := true;
        for m: bidx_t do
          if col_mask[m] then
            cmds[cmd_count].drop := false;
          end;
        end;
        cmds[cmd_count].last := (l = LINES - 1);
        cmd_count := cmd_count + 1;
        w_lines := w_lines + col_count;
        clear_mask(col_mask);
        col_count := 0;
        if combine[j] then
          slots[cmb_slot].alloc := false;
          slots[cmb_slot].issued := false;
          slots[cmb_slot].rx := 0;
          undefine slots[cmb_slot].len;
          undefine slots[cmb_slot].job;
          undefine slots[cmb_slot].burst;
          undefine rob[cmb_slot];
          cmb_slot := (cmb_slot + 1) % IDS;
        end;
      end;
      if l = LINES - 1 then
        cmb_line := 0;
        cmb_job := cmb_job + 1;
      else
        cmb_line := l + 1;
      end;
    end;

    -- W beats of the oldest accepted burst; memory takes the burst whole
    if wready then
      w_sent := w_sent + 1;
      w_lines := w_lines - 1;
      if w_sent = wcmds[0].len then
        for m: bidx_t do
          if m < wcmds[0].len & wcmds[0].mask[m] then
            mem[wcmds[0].burst * BURST + m] := wcmds[0].job + 1;
          end;
        end;
        b_pending := b_pending + 1;
        w_sent := 0;
        for q: 0..CMDS - 2 do
          if q + 1 < wcmd_count then
            wcmds[q] := wcmds[q + 1];
          end;
        end;
        undefine wcmds[wcmd_count - 1];
        wcmd_count := wcmd_count - 1;
      end;
    end;

    -- burst commands: dropped bursts skip AW and complete at once
    if cmd_count > 0 & wcmd_count < CMDS & comp_count < 2 * CMDS &
       (cmds[0].drop | (awready & !older_pinned(cmds[0].job))) then
      cmd := cmds[0];
      if cmd.drop then
        w_lines := w_lines - cmd.len;
      else
        assert !older_read_out(cmd.job, cmd.burst)
          "write overtakes an older read";
        wcmds[wcmd_count] := cmd;
        wcmd_count := wcmd_count + 1;
      end;
      comps[comp_count].job := cmd.job;
      comps[comp_count].last := cmd.last;
      comps[comp_count].needs_b := !cmd.drop;
      comp_count := comp_count + 1;
      for q: 0..CMDS - 2 do
        if q + 1 < cmd_count then
          cmds[q] := cmds[q + 1];
        end;
      end;
      undefine cmds[cmd_count - 1];
      cmd_count := cmd_count - 1;
    end;

    -- completions in order, then retire and clear dependencies
    if comp_count > 0 then
      head := comps[0];
      comp_pop := !head.needs_b | bvalid;
      if comp_pop then
        if head.needs_b then
          b_pending := b_pending - 1;
        end;
        if head.last then
          retired[head.job] := true;
          if park[head.job] then
            pinned[head.job] := true;
          end;
          for x: job_t do
            dep[x][head.job] := false;
          end;
        end;
        for q: 0..2 * CMDS - 2 do
          if q + 1 < comp_count then
            comps[q] := comps[q + 1];
          end;
        end;
        undefine comps[comp_count - 1];
        comp_count := comp_count - 1;
      end;
    end;

    if pbit != 0 then
      park[pbit_count] := (pbit = 2);
      pbit_count := pbit_count + 1;
    end;

    -- block record enters the table behind every open block of the region
    if take_blk then
      combine[announced] := c;
      for i: job_t do
        if i < announced & !retired[i] then
          dep[announced][i] := true;
        end;
      end;
      announced := announced + 1;
    end;
  end;
end;

rule "restart"
  announced = JOBS & retired[JOBS - 1] & comp_count = 0 & b_pending = 0 &
  rs_out = JOBS
==>
begin
  for j: job_t do
    assert park[j] = resumed[j] "parked job not resumed";
    assert !pinned[j] "pin left after its resume";
  end;
  assert !rslot.alloc "resume slot left allocated";
  assert combined = JOBS * LINES "combine lost or duplicated";
  for l: line_t do
    assert mem[l] = last_writer[l] "memory differs from ring order";
  end;
  for s: id_t do
    assert !slots[s].alloc "reorder slot left allocated";
  end;
  reset_all();
end;

invariant "blocks retire in order"
  forall i: job_t do
    retired[i] -> forall h: job_t do h < i -> retired[h] end
  end;
