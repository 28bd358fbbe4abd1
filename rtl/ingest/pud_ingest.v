// LLR ingest and descrambler
//
// The planner and the jump-ahead pipeline prepare the Gold state of every
// symbol ahead of the stream, so the streamer can start a symbol on any
// cycle. The streamer checks each beat against the plan, fills a job cut
// short with erasures and commits a beat only when the demultiplexer has
// credit for it. Two register stages then select the scrambling bits and
// flip the signs.
`include "pud_defs.vh"

module pud_ingest #(
    parameter LLR_LANES = `PUD_LLR_LANES,
    parameter SYM_DEPTH = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // Front end records
    input  wire                   s_ijob_valid,
    output wire                   s_ijob_ready,
    input  wire [`PUD_IJOB_W-1:0] s_ijob_data,
    input  wire                   s_srec_valid,
    output wire                   s_srec_ready,
    input  wire [`PUD_SREC_W-1:0] s_srec_data,

    // LLR stream
    input  wire                            s_axis_llr_tvalid,
    output wire                            s_axis_llr_tready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_axis_llr_tdata,
    input  wire [           LLR_LANES-1:0] s_axis_llr_tkeep,
    input  wire [     `PUD_LLR_USER_W-1:0] s_axis_llr_tuser,
    input  wire                            s_axis_llr_tlast,

    // Plan records to the demultiplexer
    output wire                      m_plan_valid,
    input  wire                      m_plan_ready,
    output wire [`PUD_SYM_LLR_W-1:0] m_plan_nllr,
    output wire [     `PUD_RE_W-1:0] m_plan_rsv_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_rsv_d,
    output wire [     `PUD_RE_W-1:0] m_plan_ack_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_ack_d,
    output wire [     `PUD_RE_W-1:0] m_plan_csi1_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_csi1_d,
    output wire [     `PUD_RE_W-1:0] m_plan_csi2_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_csi2_d,
    output wire                      m_plan_last,

    // Job records to the demultiplexer
    output wire                m_djob_valid,
    input  wire                m_djob_ready,
    output wire [         5:0] m_djob_llr_per_re,
    output wire                m_djob_part1,
    output wire                m_djob_ulsch,
    output wire                m_djob_ack_small,
    output wire [`PUD_E_W-1:0] m_djob_g_ack,
    output wire [`PUD_E_W-1:0] m_djob_g_csi1,
    output wire [`PUD_E_W-1:0] m_djob_g_csi2,
    output wire [`PUD_E_W-1:0] m_djob_g_ulsch,

    // Descrambled beats to the demultiplexer
    output wire                            m_beat_valid,
    output wire [LLR_LANES*`PUD_LLR_W-1:0] m_beat_data,
    output wire [           LLR_LANES-1:0] m_beat_scr,
    output wire [               CNT_W-1:0] m_beat_cnt,
    output wire                            m_beat_sym_first,
    output wire                            m_beat_job_first,
    output wire                            m_beat_job_last,
    output wire                            credit_take,
    input  wire                            credit_ok,

    // Events
    output wire                   err_valid,
    output wire [`PUD_SLOT_W-1:0] err_slot,
    output wire [ `PUD_ERR_W-1:0] err_flags,
    output wire                   close_valid,
    output wire [`PUD_SLOT_W-1:0] close_slot,
    output wire                   stat_drop,

    input  wire quiesce,
    output wire idle
);

  localparam OFFSET_W = 21;
  localparam JOB_DEPTH = 4;
  localparam SYM_W = `PUD_SYM_LLR_W;
  localparam STATE_W = 62;
  localparam JOB_W = `PUD_SLOT_W + 2;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_OPEN = 2'd1;
  localparam [1:0] MODE_FILL = 2'd2;
  localparam [1:0] MODE_DRAIN = 2'd3;

  localparam [SYM_W-1:0] LANES_LLR = LLR_LANES;

  // Planner
  wire                   jump_valid;
  wire [   OFFSET_W-1:0] jump_offset;
  wire [           30:0] jump_x2;
  wire                   sym_push;
  wire                   sym_push_ready;
  wire [      SYM_W-1:0] sym_push_nllr;
  wire                   sym_push_last;
  wire                   job_push;
  wire                   job_push_ready;
  wire [`PUD_SLOT_W-1:0] job_push_slot;
  wire                   job_push_drain;
  wire                   job_push_bypass;
  wire                   plan_busy;

  // Symbol records pass a register slice, because the front end's record
  // FIFO drives them from its read mux straight into the planner's offset add
  wire                   srec_valid;
  wire                   srec_ready;
  wire [`PUD_SREC_W-1:0] srec_data;

  pud_skid #(
      .WIDTH(`PUD_SREC_W)
  ) u_srec_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_srec_valid),
      .s_ready(s_srec_ready),
      .s_data (s_srec_data),
      .m_valid(srec_valid),
      .m_ready(srec_ready),
      .m_data (srec_data)
  );

  pud_ingest_plan #(
      .OFFSET_W(OFFSET_W)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_ijob_valid     (s_ijob_valid),
      .s_ijob_ready     (s_ijob_ready),
      .s_ijob_data      (s_ijob_data),
      .s_srec_valid     (srec_valid),
      .s_srec_ready     (srec_ready),
      .s_srec_data      (srec_data),
      .jump_valid       (jump_valid),
      .jump_offset      (jump_offset),
      .jump_x2          (jump_x2),
      .m_sym_valid      (sym_push),
      .m_sym_ready      (sym_push_ready),
      .m_sym_nllr       (sym_push_nllr),
      .m_sym_last       (sym_push_last),
      .m_job_valid      (job_push),
      .m_job_ready      (job_push_ready),
      .m_job_slot       (job_push_slot),
      .m_job_drain      (job_push_drain),
      .m_job_bypass     (job_push_bypass),
      .m_plan_valid     (m_plan_valid),
      .m_plan_ready     (m_plan_ready),
      .m_plan_nllr      (m_plan_nllr),
      .m_plan_rsv_cnt   (m_plan_rsv_cnt),
      .m_plan_rsv_d     (m_plan_rsv_d),
      .m_plan_ack_cnt   (m_plan_ack_cnt),
      .m_plan_ack_d     (m_plan_ack_d),
      .m_plan_csi1_cnt  (m_plan_csi1_cnt),
      .m_plan_csi1_d    (m_plan_csi1_d),
      .m_plan_csi2_cnt  (m_plan_csi2_cnt),
      .m_plan_csi2_d    (m_plan_csi2_d),
      .m_plan_last      (m_plan_last),
      .m_djob_valid     (m_djob_valid),
      .m_djob_ready     (m_djob_ready),
      .m_djob_llr_per_re(m_djob_llr_per_re),
      .m_djob_part1     (m_djob_part1),
      .m_djob_ulsch     (m_djob_ulsch),
      .m_djob_ack_small (m_djob_ack_small),
      .m_djob_g_ack     (m_djob_g_ack),
      .m_djob_g_csi1    (m_djob_g_csi1),
      .m_djob_g_csi2    (m_djob_g_csi2),
      .m_djob_g_ulsch   (m_djob_g_ulsch),
      .busy             (plan_busy)
  );

  // Jump-ahead
  wire        state_push;
  wire [30:0] state_push_x1;
  wire [30:0] state_push_x2;

  pud_gold_jump #(
      .OFFSET_W(OFFSET_W)
  ) u_jump (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (jump_valid),
      .s_offset(jump_offset),
      .s_x2    (jump_x2),
      .m_valid (state_push),
      .m_x1    (state_push_x1),
      .m_x2    (state_push_x2)
  );

  // A job may open once the state of its last symbol has left the jump-ahead
  // pipeline, so no symbol start of an open job waits for its state.
  localparam READY_W = $clog2(JOB_DEPTH + 1);
  reg  [OFFSET_W-1:0] job_end_pipe_reg;
  reg  [ READY_W-1:0] jobs_ready_reg;
  wire                job_states_done = job_end_pipe_reg[OFFSET_W-1];
  wire                job_states_used;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_end_pipe_reg <= {OFFSET_W{1'b0}};
      jobs_ready_reg   <= {READY_W{1'b0}};
    end else begin
      job_end_pipe_reg <= {job_end_pipe_reg[OFFSET_W-2:0], sym_push && sym_push_last};
      jobs_ready_reg   <= jobs_ready_reg + {{(READY_W - 1) {1'b0}}, job_states_done}
          - {{(READY_W - 1) {1'b0}}, job_states_used};
    end
  end

  // Symbol, state and job queues
  wire                   sym_valid;
  wire                   sym_pop;
  wire [      SYM_W-1:0] sym_nllr;
  wire                   sym_last;
  wire                   state_valid;
  wire [           30:0] state_x1;
  wire [           30:0] state_x2;
  wire                   job_valid;
  wire                   job_pop;
  wire [`PUD_SLOT_W-1:0] job_slot;
  wire                   job_drain;
  wire                   job_bypass;

  // The state queue holds at most the entries of the symbol queue, so its
  // ready is only watched by the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire                   state_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  // The symbol queue's ready comes from a register that follows the queue
  // level a cycle ahead, because it gates the planner's symbol step and every
  // write behind it. The queue's own ready is only watched by the checker.
  localparam SYM_LEVEL_W = $clog2(SYM_DEPTH + 1);
  localparam [SYM_LEVEL_W-1:0] SYM_FULL = SYM_DEPTH[SYM_LEVEL_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  wire                   sym_queue_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [SYM_LEVEL_W-1:0] sym_level;
  wire [SYM_LEVEL_W-1:0] state_level;
  wire [    READY_W-1:0] job_level;
  reg                    sym_room_reg;

  pud_fifo #(
      .WIDTH(SYM_W + 1),
      .DEPTH(SYM_DEPTH)
  ) u_sym_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sym_push),
      .s_ready(sym_queue_ready),
      .s_data ({sym_push_last, sym_push_nllr}),
      .m_valid(sym_valid),
      .m_ready(sym_pop),
      .m_data ({sym_last, sym_nllr}),
      .level  (sym_level)
  );

  // Room after this cycle's push and pop, from compares of the level that
  // are ready early, so the late pop only selects
  localparam [SYM_LEVEL_W-1:0] SYM_FULL_BEFORE = SYM_FULL - 1'b1;
  localparam [SYM_LEVEL_W-1:0] SYM_FULL_AFTER = SYM_FULL + 1'b1;

  wire sym_level_push = sym_push && sym_push_ready;
  wire sym_level_pop = sym_valid && sym_pop;
  wire sym_room_hold = sym_level != SYM_FULL;
  wire sym_room_push = sym_level != SYM_FULL_BEFORE;
  wire sym_room_pop = sym_level != SYM_FULL_AFTER;
  wire sym_room_next = (sym_level_push == sym_level_pop) ? sym_room_hold :
      sym_level_push ? sym_room_push : sym_room_pop;

  always @(posedge clk) begin
    if (!rst_n) sym_room_reg <= 1'b1;
    else sym_room_reg <= sym_room_next;
  end

  assign sym_push_ready = rst_n && sym_room_reg;

  pud_fifo #(
      .WIDTH(STATE_W),
      .DEPTH(SYM_DEPTH)
  ) u_state_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(state_push),
      .s_ready(state_push_ready),
      .s_data ({state_push_x2, state_push_x1}),
      .m_valid(state_valid),
      .m_ready(sym_pop),
      .m_data ({state_x2, state_x1}),
      .level  (state_level)
  );

  pud_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(job_push),
      .s_ready(job_push_ready),
      .s_data ({job_push_bypass, job_push_drain, job_push_slot}),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data ({job_bypass, job_drain, job_slot}),
      .level  (job_level)
  );

  // Streamer state
  reg     [            1:0] mode_reg;
  reg     [      SYM_W-1:0] sym_left_reg;
  (* keep *) reg            at_sym_start_reg;
  (* keep *) reg            gen_start_reg;
  reg                       sym_last_reg;
  reg     [           30:0] x1_reg;
  reg     [           30:0] x2_reg;
  reg     [`PUD_SLOT_W-1:0] slot_reg;
  reg                       bypass_reg;
  reg                       frame_reg;
  reg                       abort_reg;
  reg                       first_pending_reg;

  reg     [            1:0] mode_next;
  reg     [      SYM_W-1:0] sym_left_next;
  reg                       sym_last_next;
  reg     [`PUD_SLOT_W-1:0] slot_next;
  reg                       bypass_next;
  reg                       frame_next;
  reg                       abort_next;
  reg                       ready_comb;
  reg                       drop_comb;
  reg                       issue_fill_comb;
  reg                       open_comb;
  reg                       flush_comb;
  reg                       close_comb;
  reg                       job_pop_comb;

  // Incoming beat
  wire                      beat_valid = s_axis_llr_tvalid;
  wire                      beat_sym_mark = s_axis_llr_tuser[`PUD_LLR_USER_SYMBOL];
  wire                      beat_job_mark = s_axis_llr_tuser[`PUD_LLR_USER_JOB];
  wire                      beat_last = s_axis_llr_tlast;

  // Planned layout of the next beat
  // The start of a symbol (no LLRs left of the one before) is held in two
  // registers beside the count, one for the streamer and a kept copy for the
  // Gold state select, because a compare of the count fed both late.
  wire                      at_sym_start = at_sym_start_reg;
  wire                      sym_ready = sym_valid && state_valid;
  wire    [      SYM_W-1:0] beat_left = at_sym_start ? sym_nllr : sym_left_reg;
  wire                      beat_sym_end = (beat_left <= LANES_LLR);
  wire    [      SYM_W-1:0] beat_take = beat_sym_end ? beat_left : LANES_LLR;
  wire    [      CNT_W-1:0] beat_cnt = beat_take[CNT_W-1:0];
  wire                      beat_job_end = beat_sym_end && (at_sym_start ? sym_last : sym_last_reg);
  wire                      can_issue = credit_ok && (!at_sym_start || sym_ready);

  reg     [  LLR_LANES-1:0] keep_plan;
  integer                   lane;
  always @* begin
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      keep_plan[lane] = (lane < beat_cnt);
    end
  end

  wire beat_frame_err = (beat_sym_mark != at_sym_start) || (s_axis_llr_tkeep != keep_plan);
  wire job_go = job_valid && (job_drain || jobs_ready_reg != {READY_W{1'b0}});

  // Streamer decisions
  always @* begin
    mode_next       = mode_reg;
    slot_next       = slot_reg;
    bypass_next     = bypass_reg;
    frame_next      = frame_reg;
    abort_next      = abort_reg;
    ready_comb      = 1'b0;
    drop_comb       = 1'b0;
    issue_fill_comb = 1'b0;
    open_comb       = 1'b0;
    flush_comb      = 1'b0;
    close_comb      = 1'b0;
    job_pop_comb    = 1'b0;

    case (mode_reg)
      MODE_IDLE: begin
        if (quiesce) begin
          // Queued jobs still run, as erasures, so later units see every job
          ready_comb = 1'b1;
          drop_comb  = beat_valid;
          if (job_go) begin
            job_pop_comb = 1'b1;
            slot_next    = job_slot;
            bypass_next  = job_bypass;
            frame_next   = 1'b0;
            abort_next   = 1'b1;
            if (!job_drain) begin
              flush_comb = 1'b1;
              mode_next  = MODE_FILL;
            end
          end
        end else if (beat_valid && beat_job_mark) begin
          if (job_go && job_drain) begin
            ready_comb   = 1'b1;
            job_pop_comb = 1'b1;
            if (!beat_last) mode_next = MODE_DRAIN;
          end else if (job_go && can_issue) begin
            ready_comb   = 1'b1;
            job_pop_comb = 1'b1;
            open_comb    = 1'b1;
            slot_next    = job_slot;
            bypass_next  = job_bypass;
            abort_next   = 1'b0;
            frame_next   = beat_frame_err || (beat_job_end != beat_last);
            if (beat_job_end) begin
              close_comb = 1'b1;
              mode_next  = MODE_IDLE;
            end else if (beat_last) begin
              mode_next = MODE_FILL;
            end else begin
              mode_next = MODE_OPEN;
            end
          end
        end else begin
          ready_comb = 1'b1;
          drop_comb  = beat_valid;
        end
      end

      MODE_OPEN: begin
        if (quiesce) begin
          ready_comb = 1'b1;
          drop_comb  = beat_valid;
          abort_next = 1'b1;
          mode_next  = MODE_FILL;
        end else if (beat_valid && beat_job_mark) begin
          frame_next = 1'b1;
          mode_next  = MODE_FILL;
        end else if (beat_valid && can_issue) begin
          ready_comb = 1'b1;
          frame_next = frame_reg || beat_frame_err || (beat_job_end != beat_last);
          if (beat_job_end) begin
            close_comb = 1'b1;
            mode_next  = MODE_IDLE;
          end else if (beat_last) begin
            mode_next = MODE_FILL;
          end
        end
      end

      MODE_FILL: begin
        ready_comb = quiesce || !beat_job_mark;
        drop_comb  = beat_valid && ready_comb;
        if (quiesce) abort_next = 1'b1;
        if (can_issue) begin
          issue_fill_comb = 1'b1;
          if (beat_job_end) begin
            close_comb = 1'b1;
            mode_next  = MODE_IDLE;
          end
        end
      end

      default: begin
        if (quiesce) begin
          mode_next = MODE_IDLE;
        end else if (beat_valid) begin
          if (beat_job_mark) begin
            mode_next = MODE_IDLE;
          end else begin
            ready_comb = 1'b1;
            if (beat_last) mode_next = MODE_IDLE;
          end
        end
      end
    endcase
  end

  assign s_axis_llr_tready = rst_n && ready_comb;
  assign job_pop = rst_n && job_pop_comb;
  assign job_states_used = job_pop && !job_drain;

  // Beat commit
  // The queues' valids carry the reset, which then ran through the whole
  // decision before the commit's 100 or so loads. Out of reset each valid
  // equals its queue's level being nonzero, so the decision uses the levels
  // and the reset gates only its result.
  wire sym_held = sym_level != {SYM_LEVEL_W{1'b0}};
  wire state_held = state_level != {SYM_LEVEL_W{1'b0}};
  wire job_held = job_level != {READY_W{1'b0}};
  wire job_go_held = job_held && (job_drain || jobs_ready_reg != {READY_W{1'b0}});
  wire can_issue_held = credit_ok && (!at_sym_start || (sym_held && state_held));
  wire issue_open = (mode_reg == MODE_IDLE) ? beat_job_mark && job_go_held && !job_drain :
      (mode_reg == MODE_OPEN) && !beat_job_mark;
  wire issue_comb = can_issue_held &&
      ((mode_reg == MODE_FILL) || (!quiesce && beat_valid && issue_open));
  wire issue = rst_n && issue_comb;
  assign sym_pop = issue && at_sym_start;
  assign credit_take = issue;

  // Symbol tracking and Gold generator
  // Both the queued state and the running state are stepped, and the start
  // flag selects between the results.
  function automatic [30:0] x1_step;
    input [30:0] x1;
    integer bit_index;
    begin
      x1_step = x1 >> LLR_LANES;
      for (bit_index = 0; bit_index < LLR_LANES; bit_index = bit_index + 1) begin
        x1_step[31-LLR_LANES+bit_index] = x1[bit_index+3] ^ x1[bit_index];
      end
    end
  endfunction

  function automatic [30:0] x2_step;
    input [30:0] x2;
    integer bit_index;
    begin
      x2_step = x2 >> LLR_LANES;
      for (bit_index = 0; bit_index < LLR_LANES; bit_index = bit_index + 1) begin
        x2_step[31-LLR_LANES+bit_index] = x2[bit_index+3] ^ x2[bit_index+2] ^
            x2[bit_index+1] ^ x2[bit_index];
      end
    end
  endfunction

  wire [LLR_LANES-1:0] gen_scr = gen_start_reg ?
      state_x1[LLR_LANES-1:0] ^ state_x2[LLR_LANES-1:0] : x1_reg[LLR_LANES-1:0] ^ x2_reg[LLR_LANES-1:0];
  wire [30:0] gen_x1_step = gen_start_reg ? x1_step(state_x1) : x1_step(x1_reg);
  wire [30:0] gen_x2_step = gen_start_reg ? x2_step(state_x2) : x2_step(x2_reg);

  // A symbol ends with the beat that takes its last LLRs, and every symbol
  // starts afresh outside an open job
  wire at_sym_start_next = issue ? beat_sym_end : (mode_reg == MODE_IDLE) || at_sym_start_reg;

  always @* begin
    sym_left_next = sym_left_reg;
    sym_last_next = sym_last_reg;
    if (issue) begin
      sym_left_next = beat_left - beat_take;
      sym_last_next = at_sym_start ? sym_last : sym_last_reg;
    end else if (mode_reg == MODE_IDLE) begin
      sym_left_next = {SYM_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg          <= MODE_IDLE;
      sym_left_reg      <= {SYM_W{1'b0}};
      at_sym_start_reg  <= 1'b1;
      gen_start_reg     <= 1'b1;
      sym_last_reg      <= 1'b0;
      slot_reg          <= {`PUD_SLOT_W{1'b0}};
      bypass_reg        <= 1'b0;
      frame_reg         <= 1'b0;
      abort_reg         <= 1'b0;
      first_pending_reg <= 1'b0;
    end else begin
      mode_reg     <= mode_next;
      sym_left_reg <= sym_left_next;
      at_sym_start_reg <= at_sym_start_next;
      gen_start_reg <= at_sym_start_next;
      sym_last_reg <= sym_last_next;
      slot_reg     <= slot_next;
      bypass_reg   <= bypass_next;
      frame_reg    <= frame_next;
      abort_reg    <= abort_next;
      if (flush_comb) first_pending_reg <= 1'b1;
      else if (issue) first_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      x1_reg <= gen_x1_step;
      x2_reg <= gen_x2_step;
    end
  end

  // Stage A: committed beat
  reg                            a_valid_reg;
  reg [LLR_LANES*`PUD_LLR_W-1:0] a_data_reg;
  reg [           LLR_LANES-1:0] a_scr_reg;
  reg [           LLR_LANES-1:0] a_keep_reg;
  reg [               CNT_W-1:0] a_cnt_reg;
  reg                            a_flip_reg;
  reg                            a_sym_first_reg;
  reg                            a_job_first_reg;
  reg                            a_job_last_reg;

  always @(posedge clk) begin
    if (!rst_n) a_valid_reg <= 1'b0;
    else a_valid_reg <= issue;
  end

  // Stage A loads in every cycle and is read only while a_valid_reg is set,
  // which keeps its 100 or more bits off the late issue decision
  always @(posedge clk) begin
    a_data_reg      <= issue_fill_comb ? {LLR_LANES * `PUD_LLR_W{1'b0}} : s_axis_llr_tdata;
    a_scr_reg       <= gen_scr & keep_plan;
    a_keep_reg      <= keep_plan;
    a_cnt_reg       <= beat_cnt;
    a_flip_reg      <= !bypass_next;
    a_sym_first_reg <= at_sym_start;
    a_job_first_reg <= open_comb || first_pending_reg;
    a_job_last_reg  <= beat_job_end;
  end

  // Stage B: clamp and descramble
  reg                                b_valid_reg;
  reg     [LLR_LANES*`PUD_LLR_W-1:0] b_data_reg;
  reg     [           LLR_LANES-1:0] b_scr_reg;
  reg     [               CNT_W-1:0] b_cnt_reg;
  reg                                b_sym_first_reg;
  reg                                b_job_first_reg;
  reg                                b_job_last_reg;

  reg     [LLR_LANES*`PUD_LLR_W-1:0] b_data_next;
  reg     [          `PUD_LLR_W-1:0] lane_value;
  integer                            out_lane;
  always @* begin
    for (out_lane = 0; out_lane < LLR_LANES; out_lane = out_lane + 1) begin
      lane_value = a_data_reg[`PUD_LLR_W*out_lane+:`PUD_LLR_W];
      if (lane_value == 8'h80) lane_value = 8'h81;
      if (a_flip_reg && a_scr_reg[out_lane]) lane_value = -lane_value;
      if (!a_keep_reg[out_lane]) lane_value = {`PUD_LLR_W{1'b0}};
      b_data_next[`PUD_LLR_W*out_lane+:`PUD_LLR_W] = lane_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= a_valid_reg;
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_data_reg      <= b_data_next;
      b_scr_reg       <= a_scr_reg;
      b_cnt_reg       <= a_cnt_reg;
      b_sym_first_reg <= a_sym_first_reg;
      b_job_first_reg <= a_job_first_reg;
      b_job_last_reg  <= a_job_last_reg;
    end
  end

  assign m_beat_valid = b_valid_reg;
  assign m_beat_data = b_data_reg;
  assign m_beat_scr = b_scr_reg;
  assign m_beat_cnt = b_cnt_reg;
  assign m_beat_sym_first = b_sym_first_reg;
  assign m_beat_job_first = b_job_first_reg;
  assign m_beat_job_last = b_job_last_reg;

  // Job close, error events and drop count. Every job that was not drained
  // closes once, with its error event in the same cycle, so the register
  // file can wait for the framing of a job that no other unit reports.
  reg                   close_valid_reg;
  reg                   err_valid_reg;
  reg [`PUD_SLOT_W-1:0] err_slot_reg;
  reg [ `PUD_ERR_W-1:0] err_flags_reg;
  reg                   stat_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= 1'b0;
      err_valid_reg   <= 1'b0;
      stat_drop_reg   <= 1'b0;
    end else begin
      close_valid_reg <= close_comb;
      err_valid_reg   <= close_comb && (frame_next || abort_next);
      stat_drop_reg   <= drop_comb;
    end
  end

  always @(posedge clk) begin
    if (close_comb) begin
      err_slot_reg <= slot_next;
      err_flags_reg <= {`PUD_ERR_W{1'b0}};
      err_flags_reg[`PUD_ERR_FRAME] <= frame_next;
      err_flags_reg[`PUD_ERR_ABORT] <= abort_next;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_slot = err_slot_reg;
  assign err_flags = err_flags_reg;
  assign close_valid = close_valid_reg;
  assign close_slot = err_slot_reg;
  assign stat_drop = stat_drop_reg;

  assign idle = (mode_reg == MODE_IDLE) && !plan_busy && !job_valid && !sym_valid &&
      !a_valid_reg && !b_valid_reg && !s_ijob_valid && !s_srec_valid && !srec_valid;

endmodule
