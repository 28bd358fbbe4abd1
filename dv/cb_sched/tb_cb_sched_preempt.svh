// Directed preemption cases of tb_cb_sched

  typedef integer integer_queue[$];

  // A directed block: no SOFT, fixed lines, 100 cycles an iteration in the
  // engine stand-in, and the given flags. C makes it LAST_CB or not.
  task automatic directed_block(input integer index, input integer iters, input bit urgent,
                                input bit harq4, input bit last);
    cmd_of[index][`PUD_ECMD_TAG] = 16'h8000 | index;
    cmd_of[index][`PUD_ECMD_ITER_LIMIT] = iters;
    cmd_of[index][`PUD_ECMD_SOFT] = 1'b0;
    cmd_of[index][`PUD_ECMD_GOV] = 1'b0;
    cmd_of[index][`PUD_ECMD_C] = last ? cmd_of[index][`PUD_ECMD_CB] + 1 : cmd_of[index][`PUD_ECMD_CB];
    cmd_of[index][`PUD_XCMD_URGENT] = urgent;
    cmd_of[index][`PUD_XCMD_HARQ4] = harq4;
  endtask

  task automatic run_directed(input integer blocks, input integer pulse_after, output bit done);
    integer timeout;
    @(negedge clk);
    restart(0);
    pulse_block = BLOCKS;
    source_limit = 0;
    gap_percent = 0;
    ready_percent = 100;
    soft_ready_percent = 100;
    timeout = 0;
    if (pulse_after == 0) begin
      pulse_request = 1'b1;
      repeat (2) @(posedge clk);
    end
    source_limit = blocks;
    while (sent.size() < pulse_after && timeout < 100000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    if (pulse_after > 0) pulse_request = 1'b1;
    while (out_count < blocks && timeout < 200000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    repeat (20) @(posedge clk);
    done = out_count == blocks && idle && model_urgent == 0 && model_parked == 0;
  endtask

  function automatic integer_queue order_upto(input integer count);
    order_upto = {};
    for (integer k = 0; k < count; k = k + 1) order_upto.push_back(k);
  endfunction

  function automatic string sent_list();
    string text;
    text = "";
    foreach (sent[k]) text = {text, $sformatf(" %0d", sent[k])};
    return text;
  endfunction

  task automatic preempt_cases;
    integer k;
    integer first_parks;
    integer first_waits;
    integer streamed;
    integer overtaken;
    integer expect_order[$];
    bit done;

    // Review case P1. Long job L (blocks 0 to 15) and URGENT job U (16 and
    // 17), announced once two of L's commands have gone to the engines. The
    // blocks of L decided before the announcement stream and the rest park.
    // A parked block may resume while later blocks of L are still parking,
    // since no URGENT block is ready then, but U must go as soon as it
    // reaches the head, ahead of most of L, and L's blocks keep their order.
    for (k = 0; k < 16; k = k + 1) directed_block(k, 8, 1'b0, 1'b0, k == 15);
    directed_block(16, 1, 1'b1, 1'b0, 1'b0);
    directed_block(17, 1, 1'b1, 1'b0, 1'b1);
    first_parks = parks;
    run_directed(18, 2, done);
    streamed = 16 - (parks - first_parks);
    expect_order.delete();
    foreach (sent[k]) if (sent[k] < 16) expect_order.push_back(sent[k]);
    overtaken = 0;
    foreach (sent[k]) if (sent[k] == 16) overtaken = 17 - k;
    if (!done || streamed < 2 || streamed > 4 || sent.size() != 18 || expect_order != order_upto(16) ||
        overtaken < 10) begin
      $error("case P1: done %b, %0d of L streamed, U ahead of %0d blocks of L, sent%s", done, streamed,
             overtaken, sent_list());
      errors = errors + 1;
    end

    // A HARQ4 job behind a full park ring, with U announced before L's first
    // block is offered. With one slot, each of L's blocks 1 to 5 waits until
    // the previous one has resumed, and U (6) comes only after L5 has
    // parked, so the order is L0 to L4, U, L5.
    park_blocks = 1;
    for (k = 0; k < 6; k = k + 1) directed_block(k, 2, 1'b0, 1'b1, k == 5);
    directed_block(6, 1, 1'b1, 1'b0, 1'b1);
    first_parks = parks;
    first_waits = ring_waits;
    run_directed(7, 0, done);
    expect_order = '{0, 1, 2, 3, 4, 6, 5};
    if (!done || parks - first_parks != 6 || ring_waits == first_waits || sent != expect_order) begin
      $error("ring case: done %b, %0d parked, %0d cycles waiting, sent%s", done, parks - first_parks,
             ring_waits - first_waits, sent_list());
      errors = errors + 1;
    end
    park_blocks = 2;

    // Reset in the middle of parking, with the sources offering in the first
    // cycle after it. The model forgets the parked blocks with the reset, so
    // every block of the next run must stream.
    for (k = 0; k < 12; k = k + 1) directed_block(k, 4, 1'b0, 1'b0, k == 11);
    directed_block(12, 1, 1'b1, 1'b0, 1'b1);
    @(negedge clk);
    restart(0);
    pulse_block = BLOCKS;
    source_limit = 13;
    pulse_request = 1'b1;
    first_parks = parks;
    k = 0;
    while (!(parks - first_parks >= 3 && model_parked > 0) && k < 50000) begin
      @(posedge clk);
      k = k + 1;
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    for (k = 0; k < 4; k = k + 1) directed_block(k, 1, 1'b0, k[0], k == 3);
    restart(0);
    pulse_block = BLOCKS;
    source_limit = 4;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check_idle_after_reset();
    first_parks = parks;
    k = 0;
    while (out_count < 4 && k < 20000) begin
      @(posedge clk);
      k = k + 1;
    end
    repeat (20) @(posedge clk);
    expect_order = '{0, 1, 2, 3};
    if (parks != first_parks || sent != expect_order || !idle) begin
      $error("reset in mid-park: %0d parked after the reset, sent%s, idle %b", parks - first_parks,
             sent_list(), idle);
      errors = errors + 1;
    end

    // Quiesce with parked blocks. The resumed commands are dropped, every
    // later block is decided to stream and dropped with its lines, nothing
    // more parks, and the scheduler goes idle.
    for (k = 0; k < 10; k = k + 1) directed_block(k, 4, 1'b0, 1'b0, k == 9);
    directed_block(10, 1, 1'b1, 1'b0, 1'b1);
    @(negedge clk);
    restart(0);
    pulse_block = BLOCKS;
    source_limit = 11;
    pulse_request = 1'b1;
    first_parks = parks;
    k = 0;
    while (!(parks - first_parks >= 3 && rcmd_queue.size() > 0) && k < 50000) begin
      @(posedge clk);
      k = k + 1;
    end
    @(negedge clk);
    quiesce = 1'b1;
    first_parks = parks;
    k = 0;
    while (!(idle && pbit_count == 11 && rcmd_queue.size() == 0) && k < 50000) begin
      @(posedge clk);
      k = k + 1;
    end
    repeat (20) @(posedge clk);
    if (parks != first_parks || pbit_count != 11 || !idle || ld_queue.size() != 0 ||
        stream_queue.size() != 0 || lord_bits.size() != 0) begin
      $error("quiesce with parked blocks: %0d parked under quiesce, %0d decided, idle %b, %0d blocks with lines still due",
             parks - first_parks, pbit_count, idle, ld_queue.size() + stream_queue.size());
      errors = errors + 1;
    end
    @(negedge clk);
    rst_n = 1'b0;
    quiesce = 1'b0;
    repeat (2) @(posedge clk);
    restart(0);
    source_limit = 0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check_idle_after_reset();

    for (k = 0; k < 18; k = k + 1) begin
      cmd_of[k][`PUD_XCMD_URGENT] = 1'b0;
      cmd_of[k][`PUD_XCMD_HARQ4] = 1'b0;
    end
  endtask
