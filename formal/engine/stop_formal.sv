// Proof harness of the engine's stop unit, with the read and write streams free
`include "pud_defs.vh"

module stop_formal (
    input wire       clk,
    input wire       in_rst_n,
    input wire       in_load_done,
    input wire       in_loading,
    input wire       in_bg2,
    input wire [5:0] in_iter_limit,
    input wire [5:0] in_iter_cap,
    input wire       in_backstop,
    input wire [5:0] in_min_iter,
    input wire [31:0] in_time_now,
    input wire [31:0] in_backstop_time,
    input wire       in_es_syn,
    input wire       in_es_crc,
    input wire       in_crc_init,
    input wire [1:0] in_crc_sel,
    input wire [8:0] in_crc_zc,
    input wire       in_hard_clear,
    input wire       in_limit_wr_en,
    input wire [4:0] in_limit_wr_col,
    input wire [1:0] in_limit_wr_value,
    input wire       in_open,
    input wire       in_layer_done,
    input wire       in_layer_par,
    input wire       in_parity_fail,
    input wire       in_write,
    input wire       in_flipped,
    input wire       in_close,
    input wire [1:0] in_s2_hard,
    input wire       in_app_write,
    input wire [6:0] in_app_write_col,
    input wire [1:0] in_app_write_hard
);

  localparam Z_LANES = 2;
  localparam ZC_W = 2;
  localparam COUNT_W = 7;
  // The engine's next load ends at least N_col + 4 cycles after a stop
  localparam RESTART_GAP = 8;
`ifdef STOP_WEAK_DELAY
  // One cycle short on purpose: this run must find a counterexample
  localparam DECIDE_DELAY = 6;
`else
  localparam DECIDE_DELAY = 7;
`endif

  // Reset in the first cycle, never again
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  wire rst_n = !init_reg && in_rst_n;
  always @(*) assume (init_reg || in_rst_n);

  wire stop;
  wire [1:0] stop_code;
  wire [5:0] stop_iters;

  // Block in flight, from its load end to its stop
  reg busy_reg;
  reg [3:0] idle_count_reg;
  wire load_done = in_load_done && rst_n && !busy_reg && idle_count_reg == RESTART_GAP;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      busy_reg       <= 1'b0;
      idle_count_reg <= !rst_n ? RESTART_GAP : 4'd0;
    end else begin
      if (load_done) busy_reg <= 1'b1;
      if (!busy_reg && idle_count_reg != RESTART_GAP) idle_count_reg <= idle_count_reg + 4'd1;
    end
  end

  // Block parameters, held from the load end to the stop as the command register holds them
  reg bg2_reg;
  reg [5:0] iter_limit_reg;
  reg [5:0] iter_cap_reg;
  reg backstop_reg;
  reg [5:0] min_iter_reg;
  reg [31:0] backstop_time_reg;
  reg es_syn_reg;
  reg es_crc_reg;

  always @(posedge clk) begin
    if (!busy_reg && !load_done) begin
      bg2_reg           <= in_bg2;
      iter_limit_reg    <= in_iter_limit;
      iter_cap_reg      <= in_iter_cap;
      backstop_reg      <= in_backstop;
      min_iter_reg      <= in_min_iter;
      backstop_time_reg <= in_backstop_time;
      es_syn_reg        <= in_es_syn;
      es_crc_reg        <= in_es_crc;
    end
  end

  // The cap lies between 1 and ITER_LIMIT, and TIME is free in every cycle
  always @(*) assume (iter_limit_reg != 6'd0);
  always @(*) assume (iter_cap_reg != 6'd0 && iter_cap_reg <= iter_limit_reg);

  wire [4:0] kb = bg2_reg ? 5'd10 : 5'd22;

  // Read and write streams
  // Iteration j's window opens at its first read slot, once iteration j - 2
  // has written its last column, and it closes with iteration j's last write
  // (close at w, iteration end at w + 1). Iterations end in order, at least
  // Kb + 8 cycles apart, because an iteration has at least 36 edges.
  reg [COUNT_W-1:0] opened_reg;
  reg [COUNT_W-1:0] ended_reg;
  reg close_reg = 1'b0;
  reg s2_valid_reg;
  reg [5:0] since_end_reg;

  wire open_ok = busy_reg && !load_done && opened_reg < {1'b0, iter_limit_reg} &&
      opened_reg <= ended_reg + 1'b1;
  wire open = in_open && open_ok;
  wire close_ok = busy_reg && !load_done && opened_reg > ended_reg &&
      ended_reg < {1'b0, iter_limit_reg} && since_end_reg >= {1'b0, kb} + 6'd6 && !close_reg;
  wire close = in_close && close_ok;
  wire iter_end = close_reg;
  wire write = (in_write && busy_reg && !load_done) || iter_end;
  wire flipped = write && in_flipped;
  wire layer_done = in_layer_done && busy_reg && !load_done;

  // A layer of iteration j - 2 never finishes at iteration j's first slot
  always @(*) assume (!(open && layer_done && in_layer_par == opened_reg[0]));

  always @(posedge clk) begin
    if (!rst_n || stop || load_done) begin
      opened_reg    <= {COUNT_W{1'b0}};
      ended_reg     <= {COUNT_W{1'b0}};
      close_reg     <= 1'b0;
      s2_valid_reg  <= 1'b0;
      since_end_reg <= 6'd0;
    end else begin
      if (open) opened_reg <= opened_reg + 1'b1;
      if (iter_end) ended_reg <= ended_reg + 1'b1;
      close_reg     <= close;
      s2_valid_reg  <= write;
      if (iter_end) since_end_reg <= 6'd0;
      else if (since_end_reg != 6'd63) since_end_reg <= since_end_reg + 6'd1;
    end
  end

  pud_ldpc_stop #(
      .Z_LANES(Z_LANES),
      .ZC_W   (ZC_W)
  ) u_stop (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_done     (load_done),
      .loading       (in_loading),
      .kb            (kb),
      .iter_cap      (iter_cap_reg),
      .es_syn        (es_syn_reg),
      .es_crc        (es_crc_reg),
      .crc_init      (in_crc_init),
      .crc_sel       (in_crc_sel),
      .crc_zc        (in_crc_zc),
      .backstop      (backstop_reg),
      .min_iter      (min_iter_reg),
      .time_now      (in_time_now),
      .backstop_time (backstop_time_reg),
      .hard_clear    (in_hard_clear),
      .limit_wr_en   (in_limit_wr_en),
      .limit_wr_col  (in_limit_wr_col),
      .limit_wr_value(in_limit_wr_value),
      .window_opening({open && opened_reg[0], open && !opened_reg[0]}),
      .r5_layer_done (layer_done),
      .r5_par        (in_layer_par),
      .parity_fail   (in_parity_fail),
      .s1_valid      (write),
      .s1_flip_groups(flipped),
      .s1_iter_end   (iter_end),
      .s1_iter       (ended_reg[5:0]),
      .close_valid   (close),
      .close_par     (ended_reg[0]),
      .s2_valid      (s2_valid_reg),
      .s2_hard       (in_s2_hard),
      .app_write     (in_app_write),
      .app_write_col (in_app_write_col),
      .app_write_hard(in_app_write_hard),
      // verilator lint_off PINCONNECTEMPTY
      .decide        (),
      // verilator lint_on PINCONNECTEMPTY
      .stop          (stop),
      .stop_code     (stop_code),
      .stop_iters    (stop_iters),
      // verilator lint_off PINCONNECTEMPTY
      .snapshot      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Reference syndrome windows
  // Window p of the iteration of parity p holds the writes from its opening
  // to its close, and a write's membership is taken a cycle before it reaches
  // the re-read. An iteration is clean when none of its layers failed parity
  // and no write in its window flipped a sign.
  reg [1:0] window_reg;
  reg [1:0] member_reg;
  reg [1:0] dirty_reg;
  reg [1:0] member_prev_reg;

  always @(posedge clk) begin
    member_reg <= window_reg | {open && opened_reg[0], open && !opened_reg[0]};
    member_prev_reg <= member_reg;
    if (!rst_n || stop || load_done) begin
      window_reg <= 2'b00;
      dirty_reg  <= 2'b00;
    end else begin
      if (close) window_reg[ended_reg[0]] <= 1'b0;
      if (flipped) dirty_reg <= dirty_reg | member_reg;
      if (layer_done && in_parity_fail) dirty_reg[in_layer_par] <= 1'b1;
      if (open) begin
        window_reg[opened_reg[0]] <= 1'b1;
        dirty_reg[opened_reg[0]]  <= 1'b0;
      end
    end
  end

  // Decision points: Kb + 7 cycles after each iteration end
  reg decide_wait_reg;
  reg [5:0] decide_count_reg;
  reg [5:0] decide_iter_reg;
  reg decide_clean_reg;
  wire due = decide_wait_reg && decide_count_reg == {1'b0, kb} + DECIDE_DELAY - 1;
  wire last_iter = decide_iter_reg + 6'd1 == iter_cap_reg;
  wire [31:0] time_left = in_time_now - backstop_time_reg;
  wire deadline_stop = backstop_reg && decide_iter_reg + 6'd1 >= min_iter_reg && !time_left[31];

  always @(posedge clk) begin
    if (!rst_n || stop || load_done) begin
      decide_wait_reg <= 1'b0;
    end else if (iter_end) begin
      decide_wait_reg  <= 1'b1;
      decide_count_reg <= 6'd0;
      decide_iter_reg  <= ended_reg[5:0];
      decide_clean_reg <= !dirty_reg[ended_reg[0]] && !(flipped && member_reg[ended_reg[0]]);
    end else if (decide_wait_reg) begin
      decide_count_reg <= decide_count_reg + 6'd1;
      if (due) decide_wait_reg <= 1'b0;
    end
  end

  wire syn_stop = es_syn_reg && decide_clean_reg;
  wire crc_stop = es_crc_reg && u_stop.crc_pass;

  // CRC columns fed since the snapshot was taken
  reg [5:0] crc_fed_reg;
  always @(posedge clk) begin
    if (u_stop.crc_start) crc_fed_reg <= 6'd0;
    else if (u_stop.crc_col_valid) crc_fed_reg <= crc_fed_reg + 6'd1;
  end

  always @(*) begin
    if (rst_n) begin
      // Stops only at a decision of the block in flight, never between
      if (stop) assert (busy_reg && due);
      // Every decision is taken: the limit, a clean syndrome or a passing CRC stops
      if (busy_reg && due && last_iter) assert (stop);
      if (busy_reg && due && syn_stop) assert (stop && stop_code == `PUD_STOP_SYNDROME);
      if (busy_reg && due && crc_stop) assert (stop);
      if (busy_reg && due && deadline_stop) assert (stop);
      if (busy_reg && due && !last_iter && !syn_stop && !crc_stop && !deadline_stop) assert (!stop);
      if (stop && stop_code == `PUD_STOP_CRC) assert (crc_stop && !syn_stop);
      if (stop && stop_code == `PUD_STOP_LIMIT) assert (last_iter && !syn_stop && !crc_stop);
      if (stop && stop_code == `PUD_STOP_DEADLINE)
        assert (deadline_stop && !last_iter && !syn_stop && !crc_stop);
      // Iteration count of the stop
      if (stop) assert (stop_iters == decide_iter_reg + 6'd1 && stop_iters <= iter_cap_reg);
      // The CRC of the snapshot has taken all Kb columns by its decision
      if (busy_reg && due) assert (!u_stop.crc_run_reg && !u_stop.crc_col_valid &&
                                   !u_stop.u_crc.fold_valid_reg && crc_fed_reg == {1'b0, kb});
    end
  end

  // Invariants that tie the unit's state to the reference, so that the
  // induction closes
  wire [5:0] decide_left = {1'b0, kb} + 6'd6 - decide_count_reg;
  wire [5:0] crc_col = decide_count_reg - 6'd2;

  always @(*) begin
    if (rst_n) begin
      if (!busy_reg) assert (opened_reg == 0 && ended_reg == 0 && !close_reg && !decide_wait_reg);
      assert (ended_reg <= opened_reg && opened_reg <= ended_reg + 2'd2);
      assert (opened_reg <= {1'b0, iter_limit_reg});
      // no iteration ends past the cap, and the cap's own waits for its decision
      assert (ended_reg < {1'b0, iter_cap_reg} ||
              (ended_reg == {1'b0, iter_cap_reg} && decide_wait_reg));
      assert (window_reg[ended_reg[0]] == (opened_reg > ended_reg && !close_reg));
      assert (window_reg[!ended_reg[0]] == (opened_reg > ended_reg + 1'b1));
      if (close_reg) assert (busy_reg && opened_reg > ended_reg && ended_reg < {1'b0, iter_limit_reg});
      assert (u_stop.window_open_reg == window_reg);
      if (busy_reg) assert (u_stop.w_member_reg == member_reg);
      // a flip is joined a cycle after the harness takes it
      assert (u_stop.flip_valid_reg == s2_valid_reg);
      if (u_stop.flip_valid_reg) assert (u_stop.flip_member_reg == member_prev_reg);
      assert ((u_stop.flip_reg | u_stop.layer_fail_reg |
               ({2{u_stop.flip_late}} & u_stop.flip_member_reg)) == dirty_reg);
      assert (u_stop.syn_late_reg == (decide_wait_reg && decide_count_reg == 6'd0));
      assert (u_stop.decide_pending_reg == decide_wait_reg);
      if (decide_wait_reg) begin
        assert (decide_count_reg <= {1'b0, kb} + 6'd6);
        assert (u_stop.decide_count_reg == decide_left);
        assert (u_stop.syn_iter_reg == decide_iter_reg && decide_iter_reg + 1'b1 == ended_reg[5:0]);
        if (decide_count_reg == 6'd0)
          assert ((u_stop.syn_early_reg && !u_stop.flip_late) == decide_clean_reg);
        else
          assert (u_stop.syn_clean_reg == decide_clean_reg);
        assert (since_end_reg == decide_count_reg);
      end
      assert (u_stop.s2_iter_end_reg == (decide_wait_reg && decide_count_reg == 6'd0));
      assert (s2_valid_reg || !(decide_wait_reg && decide_count_reg == 6'd0));
      assert (u_stop.s3_iter_end_reg == (decide_wait_reg && decide_count_reg == 6'd1));
      assert (u_stop.crc_start == (decide_wait_reg && decide_count_reg == 6'd2));
      assert (u_stop.crc_run_reg == (decide_wait_reg && decide_count_reg >= 6'd2 &&
                                     decide_count_reg <= {1'b0, kb} + 6'd1));
      if (u_stop.crc_run_reg) assert (u_stop.crc_col_reg == crc_col[4:0]);
      assert (u_stop.crc_col_valid == (decide_wait_reg && decide_count_reg >= 6'd3 &&
                                       decide_count_reg <= {1'b0, kb} + 6'd2));
      assert (u_stop.u_crc.fold_valid_reg == (decide_wait_reg && decide_count_reg >= 6'd4 &&
                                              decide_count_reg <= {1'b0, kb} + 6'd3));
      if (decide_wait_reg && decide_count_reg >= 6'd3)
        assert (crc_fed_reg == ((decide_count_reg > {1'b0, kb} + 6'd3) ? {1'b0, kb} :
                                decide_count_reg - 6'd3));
    end
  end

  // Each kind of decision is reached
  always @(*) begin
    if (rst_n) begin
      cover (stop && stop_code == `PUD_STOP_LIMIT && stop_iters == 6'd3);
      cover (stop && stop_code == `PUD_STOP_SYNDROME && stop_iters == 6'd2);
      cover (stop && stop_code == `PUD_STOP_CRC && stop_iters == 6'd1);
      cover (stop && stop_code == `PUD_STOP_DEADLINE && stop_iters == 6'd2 && iter_cap_reg > 6'd2);
      cover (stop && stop_code == `PUD_STOP_LIMIT && stop_iters == 6'd2 && iter_limit_reg > 6'd2);
      cover (busy_reg && due && !stop);
    end
  end

endmodule
