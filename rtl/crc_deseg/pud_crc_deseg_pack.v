// CRC and desegmentation pack stage
//
// We register each decoded beat, check its code block's CRC24B, drop the
// parity and join the data bits of the blocks into 64-bit transport-block
// words with a 128-bit packing accumulator. Each word waits in the word
// register with the job's statistics until the word stage takes it. The
// registers here hold the context of the job being output, and a block of
// another job exchanges them with the suspended job's context.
`include "pud_defs.vh"

module pud_crc_deseg_pack #(
    parameter CAP_W = 6,
    parameter SUM_W = 16,
    parameter CTX_W = 233
) (
    input wire clk,
    input wire rst_n,

    // Decoded code blocks in retirement order
    input  wire                   s_dec_valid,
    output wire                   s_dec_ready,
    input  wire [ `PUD_DEC_W-1:0] s_dec_data,
    input  wire                   s_dec_last,
    input  wire [`PUD_DHDR_W-1:0] s_dec_hdr,
    input  wire                   s_dec_tid,

    // Context exchange
    output wire             ctx_swap,
    output wire             ctx_open,
    output wire [CTX_W-1:0] ctx_state,
    input  wire             saved_valid,
    input  wire [CTX_W-1:0] saved_state,

    // Block words of a job with CBS
    output wire                  block_write,
    output wire                  block_bank,
    output wire [  `PUD_C_W-1:0] block_index,
    output wire [`PUD_DEC_W-1:0] block_word,
    input  wire                  cbs_done,
    input  wire                  cbs_done_bank,

    // Word register
    output wire                     word_valid,
    input  wire                     word_take,
    input  wire                     word_ready,
    output wire                     word_end,
    output wire                     word_abort,
    output wire                     word_swap,
    output wire                     word_has_data,
    output wire [   `PUD_DEC_W-1:0] word_data,
    output wire                     word_in_packet,
    output wire [              7:0] word_keep,
    output wire [   `PUD_DEC_W-1:0] word_beat,
    output wire [  `PUD_SLOT_W-1:0] word_slot,
    output wire [   `PUD_TAG_W-1:0] word_tag,
    output wire [     `PUD_C_W-1:0] word_c,
    output wire [              1:0] word_crc_sel,
    output wire [     `PUD_C_W-1:0] word_failed,
    output wire [  `PUD_ITER_W-1:0] word_max_iters,
    output wire [     `PUD_C_W-1:0] word_early,
    output wire [        SUM_W-1:0] word_iter_sum,
    output wire [     `PUD_C_W-1:0] word_deadline_stops,
    output wire [     `PUD_C_W-1:0] word_capped,
    output wire [        CAP_W-1:0] word_min_cap,
    output wire                     word_gov,
    output wire                     word_cbs,
    output wire [  `PUD_TIME_W-1:0] word_deadline,
    output wire                     word_tid,
    output wire                     word_bank,

    input  wire quiesce,
    output wire idle
);

  localparam DATA_W = `PUD_DEC_W;
  localparam K_W = `PUD_K_W;
  localparam REM_W = K_W + 2;
  localparam A_W = `PUD_A_W;
  localparam INDEX_W = A_W - 5;
  localparam ITER_W = `PUD_ITER_W;
  localparam SLOT_W = `PUD_SLOT_W;
  localparam TAG_W = `PUD_TAG_W;
  localparam C_W = `PUD_C_W;
  localparam FILL_W = 6;
  localparam FILL_COPIES = 8;
  localparam SLICE_W = DATA_W / FILL_COPIES;
  localparam [23:0] POLY_24B = 24'h800063;

  // Word kinds from the pack stage
  localparam [1:0] WORD_DATA = 2'd0;
  localparam [1:0] WORD_FINAL = 2'd1;
  localparam [1:0] WORD_ABORT = 2'd2;
  localparam [1:0] WORD_SWAP = 2'd3;

  function automatic [DATA_W-1:0] low_mask;
    input [6:0] count;
    begin
      low_mask = (count[6]) ? {DATA_W{1'b1}} : ~({DATA_W{1'b1}} << count[5:0]);
    end
  endfunction

  // Input register
  reg in_valid_reg;
  reg [DATA_W-1:0] in_data_reg;
  reg in_last_reg;
  reg [SLOT_W-1:0] in_slot_reg;
  reg [C_W-1:0] in_c_reg;
  reg [1:0] in_crc_sel_reg;
  reg [A_W-1:0] in_a_reg;
  reg [TAG_W-1:0] in_tag_reg;
  reg [ITER_W-1:0] in_iters_reg;
  reg [1:0] in_stop_reg;
  reg [C_W-1:0] in_cb_reg;
  reg [CAP_W-1:0] in_cap_reg;
  reg [`PUD_TIME_W-1:0] in_t_reg;
  reg [`PUD_DURATION_W-1:0] in_duration_reg;
  reg in_capped_reg;
  reg in_gov_reg;
  reg in_cbs_reg;
  reg [`PUD_TIME_W-1:0] in_deadline_reg;
  reg in_first_reg;
  reg in_job_start_reg;
  (* keep *) reg in_job_start_ctl_reg;
  reg in_job_end_reg;
  reg [6:0] in_tb_bits_reg;
  reg in_tid_reg;
  reg in_same_reg;
  wire in_take;

  // Position of the offered beat inside its block
  reg next_first_reg;
  reg [REM_W-1:0] next_bits_reg;
  reg [REM_W-1:0] next_data_reg;

  wire [K_W-1:0] offer_kp = s_dec_hdr[`PUD_DHDR_KP];
  wire [SLOT_W-1:0] offer_slot = s_dec_hdr[`PUD_DHDR_SLOT];
  wire [C_W-1:0] offer_cb = s_dec_hdr[`PUD_DHDR_CB];
  wire [C_W-1:0] offer_c = s_dec_hdr[`PUD_DHDR_C];
  wire offer_multi = offer_c != {{(C_W - 1) {1'b0}}, 1'b1};
  wire [REM_W-1:0] rem_bits = next_first_reg ? {2'b00, offer_kp} : next_bits_reg;
  wire [REM_W-1:0] rem_data = next_first_reg ?
      {2'b00, offer_kp} - (offer_multi ? 16'd24 : 16'd0) : next_data_reg;
  wire [6:0] beat_bits = (rem_bits >= 16'd64) ? 7'd64 : rem_bits[6:0];
  wire [6:0] beat_data = rem_data[REM_W-1] ? 7'd0 : (rem_data >= 16'd64) ? 7'd64 : rem_data[6:0];

  assign s_dec_ready = rst_n && (!in_valid_reg || in_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      next_first_reg <= 1'b1;
      next_bits_reg  <= {REM_W{1'b0}};
      next_data_reg  <= {REM_W{1'b0}};
      in_slot_reg    <= {SLOT_W{1'b0}};
    end else begin
      if (s_dec_ready) in_valid_reg <= s_dec_valid;
      if (s_dec_valid && s_dec_ready) begin
        next_first_reg <= s_dec_last;
        next_bits_reg  <= rem_bits - 16'd64;
        next_data_reg  <= rem_data - 16'd64;
        in_slot_reg    <= offer_slot;
      end
    end
  end

  // Bits past K' are cleared here, so the block CRC sees zero padding
  always @(posedge clk) begin
    if (s_dec_valid && s_dec_ready) begin
      in_data_reg <= s_dec_data & low_mask(beat_bits);
      in_last_reg <= s_dec_last;
      in_c_reg <= s_dec_hdr[`PUD_DHDR_C];
      in_crc_sel_reg <= s_dec_hdr[`PUD_DHDR_CRC_SEL];
      in_a_reg <= s_dec_hdr[`PUD_DHDR_A];
      in_tag_reg <= s_dec_hdr[`PUD_DHDR_TAG];
      in_iters_reg <= s_dec_hdr[`PUD_DHDR_ITERS];
      in_stop_reg <= s_dec_hdr[`PUD_DHDR_STOP];
      in_cb_reg <= offer_cb;
      in_cap_reg <= s_dec_hdr[`PUD_DHDR_CAP];
      in_t_reg <= s_dec_hdr[`PUD_DHDR_T];
      in_duration_reg <= s_dec_hdr[`PUD_DHDR_DURATION];
      in_capped_reg <= s_dec_hdr[`PUD_DHDR_CAPPED];
      in_gov_reg <= s_dec_hdr[`PUD_DHDR_GOV];
      in_cbs_reg <= s_dec_hdr[`PUD_DHDR_CBS];
      in_deadline_reg <= s_dec_hdr[`PUD_DHDR_DEADLINE];
      in_first_reg <= next_first_reg;
      in_job_start_reg <= next_first_reg && (offer_cb == {C_W{1'b0}});
      in_job_start_ctl_reg <= next_first_reg && (offer_cb == {C_W{1'b0}});
      in_job_end_reg <= s_dec_last && (offer_cb == offer_c - 1'b1);
      in_tb_bits_reg <= beat_data;
      in_tid_reg <= s_dec_tid;
      // Same job as the beat before, so the block continues what that beat did
      in_same_reg <= offer_slot == in_slot_reg;
    end
  end

  // Header fields
  wire [SLOT_W-1:0] hdr_slot = in_slot_reg;
  wire [C_W-1:0] hdr_c = in_c_reg;
  wire [1:0] hdr_crc_sel = in_crc_sel_reg;
  wire [A_W-1:0] hdr_a = in_a_reg;
  wire [TAG_W-1:0] hdr_tag = in_tag_reg;
  wire [ITER_W-1:0] hdr_iters = in_iters_reg;
  wire [1:0] hdr_stop = in_stop_reg;

  // Pack stage state
  reg flush_reg;
  reg open_reg;
  reg drop_reg;
  reg [23:0] block_crc_reg;
  reg [6:0] fill_reg;
  reg [DATA_W-1:0] acc_reg;

  // The fill level steers the 64-bit shift and the accumulator select, far
  // more loads than one flop can drive at speed. Each slice of 8 accumulator
  // bits therefore has its own kept copy of the level and its own add, and
  // fill_reg is left to the word control.
  (* keep *) reg [FILL_COPIES*FILL_W-1:0] fill_slice_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [C_W-1:0] failed_reg;
  reg [ITER_W-1:0] max_iters_reg;
  reg [C_W-1:0] early_reg;
  reg [SUM_W-1:0] iter_sum_reg;
  reg [C_W-1:0] deadline_stops_reg;
  reg [C_W-1:0] capped_reg;
  reg [CAP_W-1:0] min_cap_reg;
  reg [1:0] cbs_owed_reg;
  reg gov_reg;
  reg cbs_reg;
  reg [`PUD_TIME_W-1:0] deadline_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [C_W-1:0] c_reg;
  reg [A_W-1:0] a_reg;
  reg [1:0] crc_sel_reg;
  reg tid_reg;
  reg bank_reg;

  // Block sorting and context exchange
  reg sorted_reg;
  reg restore_reg;

  // Word register between the stages
  reg word_valid_reg;
  reg [1:0] word_kind_reg;
  reg [DATA_W-1:0] word_data_reg;
  reg word_has_data_reg;
  reg [INDEX_W-1:0] word_index_reg;
  reg [SLOT_W-1:0] word_slot_reg;
  reg [TAG_W-1:0] word_tag_reg;
  reg [C_W-1:0] word_c_reg;
  reg [A_W-1:0] word_a_reg;
  reg [1:0] word_crc_sel_reg;
  reg [C_W-1:0] word_failed_reg;
  reg [ITER_W-1:0] word_max_iters_reg;
  reg [C_W-1:0] word_early_reg;
  reg [SUM_W-1:0] word_iter_sum_reg;
  reg [C_W-1:0] word_deadline_stops_reg;
  reg [C_W-1:0] word_capped_reg;
  reg [CAP_W-1:0] word_min_cap_reg;
  reg word_gov_reg;
  reg word_cbs_reg;
  reg [`PUD_TIME_W-1:0] word_deadline_reg;
  reg word_tid_reg;
  reg word_bank_reg;

  // Stage advance
  // The advance waits for the output queue's ready, which carries the reset,
  // and it selects the next value of some 450 register bits. Each group of
  // registers takes it from its own kept copy of the word valid, so the late
  // ready meets several small nets instead of one large tree.
  localparam ADV_STATE = 0;
  localparam ADV_PACK = 1;
  localparam ADV_WORD = 2;
  localparam ADV_HDR = 3;
  localparam ADV_JOB = 4;
  localparam ADV_STAT = 5;
  localparam ADV_TIME = 6;
  localparam ADV_INDEX = 7;
  localparam ADV_COPIES = 8;

  (* keep *) reg [ADV_COPIES-1:0] word_full_reg;
  wire [ADV_COPIES-1:0] advance = ~word_full_reg | {ADV_COPIES{word_ready}};
  wire pack_advance = advance[ADV_STATE];

  // Job boundaries
  // Both are decoded as the beat is taken in, because job_start steers the
  // enables of the fill level copies and the accumulator.
  wire job_start = in_job_start_reg;
  // Kept copy for the stage's hold decision, which reaches s_dec_ready, so it
  // stays off the many loads of the packing selects
  wire job_start_ctl = in_job_start_ctl_reg;
  wire job_end = in_job_end_reg;
  wire multi = hdr_c != {{(C_W - 1) {1'b0}}, 1'b1};

  // Code-block CRC
  wire [23:0] block_crc_step;

  pud_crc_deseg_crc #(
      .WIDTH(24),
      .POLY (POLY_24B)
  ) u_block_crc (
      .state(in_first_reg ? 24'd0 : block_crc_reg),
      .data (in_data_reg),
      .next (block_crc_step)
  );
  wire block_fail = multi && (block_crc_step != 24'd0);

  // Packing
  // The level stays below 64, so bit 6 of a sum is the word-out flag and the
  // low bits are the next level whether or not a word leaves.
  wire [DATA_W-1:0] pack_data = in_data_reg & low_mask(in_tb_bits_reg);
  wire [6:0] fill_sum = {1'b0, fill_reg[FILL_W-1:0]} + in_tb_bits_reg;
  wire word_out = fill_sum[6];
  wire [DATA_W-1:0] combined_low;
  wire [DATA_W-1:0] acc_pack_next;
  wire [FILL_COPIES*FILL_W-1:0] fill_slice_step;

  genvar slice;
  generate
    for (slice = 0; slice < FILL_COPIES; slice = slice + 1) begin : g_slice
      wire [FILL_W-1:0] slice_fill = fill_slice_reg[slice*FILL_W+:FILL_W];
      wire [6:0] slice_sum = {1'b0, slice_fill} + in_tb_bits_reg;
      // Each slice uses only its own bits of the shift, and synthesis drops
      // the rest.
      // verilator lint_off UNUSEDSIGNAL
      wire [2*DATA_W-1:0] slice_shifted = {{DATA_W{1'b0}}, pack_data} << slice_fill;
      // verilator lint_on UNUSEDSIGNAL
      wire [SLICE_W-1:0] slice_low = acc_reg[slice*SLICE_W+:SLICE_W] |
          slice_shifted[slice*SLICE_W+:SLICE_W];

      assign combined_low[slice*SLICE_W+:SLICE_W] = slice_low;
      assign acc_pack_next[slice*SLICE_W+:SLICE_W] = slice_sum[6] ?
          slice_shifted[DATA_W+slice*SLICE_W+:SLICE_W] : slice_low;
      assign fill_slice_step[slice*FILL_W+:FILL_W] = slice_sum[FILL_W-1:0];
    end
  endgenerate

  // Block statistics
  wire [C_W-1:0] failed_base = job_start ? {C_W{1'b0}} : failed_reg;
  wire [ITER_W-1:0] max_base = job_start ? {ITER_W{1'b0}} : max_iters_reg;
  wire [C_W-1:0] early_base = job_start ? {C_W{1'b0}} : early_reg;
  wire [SUM_W-1:0] sum_base = job_start ? {SUM_W{1'b0}} : iter_sum_reg;
  wire [SUM_W:0] sum_next = {1'b0, sum_base} + {{(SUM_W + 1 - ITER_W) {1'b0}}, hdr_iters};
  wire [C_W-1:0] deadline_stops_base = job_start ? {C_W{1'b0}} : deadline_stops_reg;
  wire [C_W-1:0] capped_base = job_start ? {C_W{1'b0}} : capped_reg;
  wire [CAP_W-1:0] min_cap_base = job_start ? {CAP_W{1'b1}} : min_cap_reg;
  wire early_stop = hdr_stop == `PUD_STOP_SYNDROME || hdr_stop == `PUD_STOP_CRC;

  // Suspended context
  wire [FILL_W-1:0] saved_fill;
  wire [DATA_W-1:0] saved_acc;
  wire [INDEX_W-1:0] saved_index;
  wire [C_W-1:0] saved_failed;
  wire [ITER_W-1:0] saved_max_iters;
  wire [C_W-1:0] saved_early;
  wire [SUM_W-1:0] saved_iter_sum;
  wire [C_W-1:0] saved_deadline_stops;
  wire [C_W-1:0] saved_capped;
  wire [CAP_W-1:0] saved_min_cap;
  wire saved_gov;
  wire saved_cbs;
  wire [`PUD_TIME_W-1:0] saved_deadline;
  wire [SLOT_W-1:0] saved_slot;
  wire [TAG_W-1:0] saved_tag;
  wire [C_W-1:0] saved_c;
  wire [A_W-1:0] saved_a;
  wire [1:0] saved_crc_sel;
  wire saved_tid;
  wire saved_bank;

  assign {saved_bank, saved_tid, saved_crc_sel, saved_a, saved_c, saved_tag, saved_slot,
          saved_deadline, saved_cbs, saved_gov, saved_min_cap, saved_capped, saved_deadline_stops,
          saved_iter_sum, saved_early, saved_max_iters, saved_failed, saved_index, saved_acc,
          saved_fill} = saved_state;

  assign ctx_state = {
    bank_reg,
    tid_reg,
    crc_sel_reg,
    a_reg,
    c_reg,
    tag_reg,
    slot_reg,
    deadline_reg,
    cbs_reg,
    gov_reg,
    min_cap_reg,
    capped_reg,
    deadline_stops_reg,
    iter_sum_reg,
    early_reg,
    max_iters_reg,
    failed_reg,
    index_reg,
    acc_reg,
    fill_reg[FILL_W-1:0]
  };
  assign ctx_open = open_reg;

  // Block words bank
  // The two open jobs always use different banks, so a new job takes the
  // bank that the suspended job does not hold. Without a suspended job it is
  // bank 0, and a run without URGENT never leaves it.
  wire start_bank = saved_valid && !saved_bank;
  wire start_owed = cbs_owed_reg[start_bank];
  wire beat_bank = job_start ? start_bank : bank_reg;

  // Pack stage actions
  // The scheduler throws away blocks of an aborted job that were not yet
  // dispatched, so the drop also ends on the first beat of the next job.
  // A job start waits while the block words of the job before are still to be
  // read, because its blocks overwrite the same RAM entries.
  //
  // A block of a job that is neither open nor suspended (the tail of a job
  // aborted while suspended) is dropped too. Blocks are sorted only when a
  // block does not follow the job of the block before it, which never
  // happens in a run without URGENT, so sorting costs that run no cycle.
  wire clash = in_valid_reg && job_start_ctl && saved_valid;
  wire abort_open = open_reg && (quiesce || clash);
  wire suspend = in_valid_reg && job_start_ctl && open_reg && !saved_valid;
  wire close_saved = quiesce && !open_reg && saved_valid;
  wire swap_need = restore_reg || suspend || close_saved;
  wire sort_need = in_valid_reg && in_first_reg && !job_start_ctl && !sorted_reg &&
      !(in_same_reg && (drop_reg || open_reg));
  wire saved_match = saved_valid && in_slot_reg == saved_slot;
  wire current_match = open_reg && in_slot_reg == slot_reg;
  wire beat_live = in_valid_reg && !flush_reg && !abort_open && !swap_need && !sort_need;

  wire beat_drop = in_valid_reg && drop_reg && !job_start;
  wire start_hold = in_valid_reg && job_start_ctl && start_owed;
  wire beat_abort = in_valid_reg && job_start && quiesce && !start_owed;
  wire beat_pack = in_valid_reg && !beat_drop && !beat_abort && !start_hold;
  wire pack_busy = flush_reg || abort_open || swap_need || sort_need || start_hold;
  wire swap_now = pack_advance && !flush_reg && !abort_open && swap_need;

  assign in_take = pack_advance && !pack_busy && in_valid_reg;

  // Pack stage next state
  // Every register of the stage takes its next value from registers, and the
  // advance, which follows the output queue's ready late in the cycle, only
  // selects it at the end. The word valid is clear in every advancing cycle,
  // since either it was clear or the word stage takes the word.
  reg flush_next;
  reg open_next;
  reg drop_next;
  reg [23:0] block_crc_next;
  reg [6:0] fill_next;
  reg [FILL_COPIES*FILL_W-1:0] fill_slice_next;
  reg [DATA_W-1:0] acc_next;
  reg [C_W-1:0] failed_next;
  reg [ITER_W-1:0] max_iters_next;
  reg [C_W-1:0] early_next;
  reg [SUM_W-1:0] iter_sum_next;
  reg [C_W-1:0] deadline_stops_next;
  reg [C_W-1:0] capped_next;
  reg [CAP_W-1:0] min_cap_next;
  reg tid_next;
  reg bank_next;
  reg restore_next;
  reg [1:0] word_kind_next;
  reg word_has_data_next;
  reg sorted_next;
  reg word_valid_next;
  reg cbs_set;

  always @* begin
    flush_next = flush_reg;
    open_next = open_reg;
    drop_next = drop_reg;
    block_crc_next = block_crc_reg;
    fill_next = fill_reg;
    fill_slice_next = fill_slice_reg;
    acc_next = acc_reg;
    failed_next = failed_reg;
    max_iters_next = max_iters_reg;
    early_next = early_reg;
    iter_sum_next = iter_sum_reg;
    deadline_stops_next = deadline_stops_reg;
    capped_next = capped_reg;
    min_cap_next = min_cap_reg;
    tid_next = tid_reg;
    bank_next = bank_reg;
    restore_next = restore_reg;
    word_kind_next = word_kind_reg;
    word_has_data_next = word_has_data_reg;
    sorted_next = (in_valid_reg && !pack_busy) ? 1'b0 : sorted_reg;
    word_valid_next = 1'b0;
    cbs_set = 1'b0;

    if (flush_reg) begin
      // Final partial word of the job
      word_valid_next = 1'b1;
      word_kind_next = WORD_FINAL;
      word_has_data_next = fill_reg != 7'd0;
      flush_next = 1'b0;
      fill_next = 7'd0;
      fill_slice_next = {(FILL_COPIES * FILL_W) {1'b0}};
      acc_next = {DATA_W{1'b0}};
    end else if (abort_open) begin
      word_valid_next = 1'b1;
      word_kind_next = WORD_ABORT;
      word_has_data_next = 1'b0;
      open_next = 1'b0;
      drop_next = 1'b1;
      fill_next = 7'd0;
      fill_slice_next = {(FILL_COPIES * FILL_W) {1'b0}};
      acc_next = {DATA_W{1'b0}};
    end else if (swap_need) begin
      // Exchange with the suspended context. The marker word tells the
      // word stage to exchange the TB CRC at the same point of the stream.
      word_valid_next = 1'b1;
      word_kind_next = WORD_SWAP;
      word_has_data_next = 1'b0;
      restore_next = 1'b0;
      open_next = saved_valid;
      fill_next = {1'b0, saved_fill};
      fill_slice_next = {FILL_COPIES{saved_fill}};
      acc_next = saved_acc;
      failed_next = saved_failed;
      max_iters_next = saved_max_iters;
      early_next = saved_early;
      iter_sum_next = saved_iter_sum;
      deadline_stops_next = saved_deadline_stops;
      capped_next = saved_capped;
      min_cap_next = saved_min_cap;
      tid_next = saved_tid;
      bank_next = saved_bank;
    end else if (sort_need) begin
      sorted_next  = 1'b1;
      restore_next = saved_match;
      drop_next    = !saved_match && !current_match;
    end else if (in_valid_reg) begin
      if (beat_drop) begin
        if (job_end) drop_next = 1'b0;
      end else if (beat_abort) begin
        word_valid_next = 1'b1;
        word_kind_next = WORD_ABORT;
        word_has_data_next = 1'b0;
        drop_next = !job_end;
        failed_next = {C_W{1'b0}};
        max_iters_next = {ITER_W{1'b0}};
        early_next = {C_W{1'b0}};
        iter_sum_next = {SUM_W{1'b0}};
        deadline_stops_next = {C_W{1'b0}};
        capped_next = {C_W{1'b0}};
        min_cap_next = {CAP_W{1'b1}};
      end else if (beat_pack) begin
        block_crc_next = block_crc_step;

        // Per-block statistics on the first and last beat
        if (in_first_reg) begin
          max_iters_next = (hdr_iters > max_base) ? hdr_iters : max_base;
          early_next = (early_stop && early_base != {C_W{1'b1}}) ?
              early_base + 1'b1 : early_base;
          iter_sum_next = sum_next[SUM_W] ? {SUM_W{1'b1}} : sum_next[SUM_W-1:0];
          deadline_stops_next = (hdr_stop == `PUD_STOP_DEADLINE &&
              deadline_stops_base != {C_W{1'b1}}) ? deadline_stops_base + 1'b1 :
              deadline_stops_base;
          capped_next = (in_capped_reg && capped_base != {C_W{1'b1}}) ? capped_base + 1'b1 :
              capped_base;
          min_cap_next = (in_gov_reg && in_cap_reg < min_cap_base) ? in_cap_reg : min_cap_base;
        end
        if (in_last_reg) begin
          failed_next = (block_fail && failed_base != {C_W{1'b1}}) ?
              failed_base + 1'b1 : failed_base;
        end else if (job_start) begin
          failed_next = {C_W{1'b0}};
        end

        if (word_out) begin
          word_valid_next = 1'b1;
          word_kind_next = WORD_DATA;
          word_has_data_next = 1'b1;
        end
        fill_next = {1'b0, fill_sum[FILL_W-1:0]};
        fill_slice_next = fill_slice_step;
        acc_next = acc_pack_next;

        if (job_start) begin
          drop_next = 1'b0;
          tid_next  = in_tid_reg;
          bank_next = start_bank;
        end
        if (job_end) begin
          flush_next = 1'b1;
          open_next  = 1'b0;
          cbs_set = in_cbs_reg;
        end else if (job_start) begin
          open_next = 1'b1;
        end
      end
    end
  end

  integer copy;
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= 1'b0;
      open_reg <= 1'b0;
      drop_reg <= 1'b0;
      block_crc_reg <= 24'd0;
      fill_reg <= 7'd0;
      fill_slice_reg <= {(FILL_COPIES * FILL_W) {1'b0}};
      acc_reg <= {DATA_W{1'b0}};
      failed_reg <= {C_W{1'b0}};
      max_iters_reg <= {ITER_W{1'b0}};
      early_reg <= {C_W{1'b0}};
      iter_sum_reg <= {SUM_W{1'b0}};
      deadline_stops_reg <= {C_W{1'b0}};
      capped_reg <= {C_W{1'b0}};
      min_cap_reg <= {CAP_W{1'b1}};
      cbs_owed_reg <= 2'b00;
      tid_reg <= 1'b0;
      bank_reg <= 1'b0;
      sorted_reg <= 1'b0;
      restore_reg <= 1'b0;
      word_valid_reg <= 1'b0;
      word_full_reg <= {ADV_COPIES{1'b0}};
      word_kind_reg <= WORD_DATA;
      word_has_data_reg <= 1'b0;
    end else begin
      if (word_take) word_valid_reg <= 1'b0;
      if (cbs_done) cbs_owed_reg[cbs_done_bank] <= 1'b0;
      for (copy = 0; copy < ADV_COPIES; copy = copy + 1) begin
        if (advance[copy]) word_full_reg[copy] <= word_valid_next;
      end
      if (advance[ADV_PACK]) begin
        block_crc_reg <= block_crc_next;
        fill_reg <= fill_next;
        fill_slice_reg <= fill_slice_next;
        acc_reg <= acc_next;
      end
      if (pack_advance) begin
        flush_reg <= flush_next;
        open_reg <= open_next;
        drop_reg <= drop_next;
        failed_reg <= failed_next;
        max_iters_reg <= max_iters_next;
        early_reg <= early_next;
        iter_sum_reg <= iter_sum_next;
        deadline_stops_reg <= deadline_stops_next;
        capped_reg <= capped_next;
        min_cap_reg <= min_cap_next;
        tid_reg <= tid_next;
        bank_reg <= bank_next;
        restore_reg <= restore_next;
        word_kind_reg <= word_kind_next;
        word_has_data_reg <= word_has_data_next;
        sorted_reg <= sorted_next;
        word_valid_reg <= word_valid_next;
        if (cbs_set) cbs_owed_reg[beat_bank] <= 1'b1;
      end
    end
  end

  // Word register contents
  wire pack_word = pack_advance && (flush_reg || abort_open || swap_need ||
      (beat_live && (beat_abort || (beat_pack && word_out))));
  wire [INDEX_W-1:0] index_base = (beat_live && beat_pack && job_start) ?
      {INDEX_W{1'b0}} : index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= {INDEX_W{1'b0}};
    end else if (pack_word) begin
      if (flush_reg || abort_open) index_reg <= {INDEX_W{1'b0}};
      else if (swap_need) index_reg <= saved_index;
      else index_reg <= beat_abort ? {INDEX_W{1'b0}} : index_base + 1'b1;
    end
  end

  // Job fields
  // A job start loads them from the header and a swap from the saved
  // context. Both choices are made from registers, so the advance is the last
  // select.
  wire job_take_new = in_valid_reg && job_start && !pack_busy;
  wire job_take_saved = !flush_reg && !abort_open && swap_need;
  wire job_load = job_take_new || job_take_saved;

  always @(posedge clk) begin
    if (advance[ADV_JOB] && job_load) begin
      slot_reg <= job_take_new ? hdr_slot : saved_slot;
      tag_reg <= job_take_new ? hdr_tag : saved_tag;
      c_reg <= job_take_new ? hdr_c : saved_c;
      a_reg <= job_take_new ? hdr_a : saved_a;
      crc_sel_reg <= job_take_new ? hdr_crc_sel : saved_crc_sel;
      gov_reg <= job_take_new ? in_gov_reg : saved_gov;
      cbs_reg <= job_take_new ? in_cbs_reg : saved_cbs;
    end
    if (advance[ADV_TIME] && job_load) begin
      deadline_reg <= job_take_new ? in_deadline_reg : saved_deadline;
    end
  end

  // Word register loads
  // The word register loads on every advance, not only when a word leaves,
  // so the word-out decision stays off its wide enable. The contents are
  // read only while word_valid_reg is set.
  wire word_from_beat = beat_live && beat_abort;
  wire word_from_job = flush_reg || abort_open;
  wire word_stat_load = word_from_beat || word_from_job;

  always @(posedge clk) begin
    if (advance[ADV_WORD]) begin
      word_data_reg <= flush_reg ? acc_reg : combined_low;
    end
    if (advance[ADV_INDEX]) begin
      word_index_reg <= index_base;
    end

    if (advance[ADV_HDR]) begin
      if (word_from_beat) begin
        word_slot_reg <= hdr_slot;
        word_tag_reg <= hdr_tag;
        word_c_reg <= hdr_c;
        word_a_reg <= hdr_a;
        word_crc_sel_reg <= hdr_crc_sel;
        word_tid_reg <= in_tid_reg;
        word_bank_reg <= start_bank;
      end else if (word_from_job) begin
        word_slot_reg <= slot_reg;
        word_tag_reg <= tag_reg;
        word_c_reg <= c_reg;
        word_a_reg <= a_reg;
        word_crc_sel_reg <= crc_sel_reg;
        word_tid_reg <= tid_reg;
        word_bank_reg <= bank_reg;
      end else begin
        word_slot_reg <= job_start ? hdr_slot : slot_reg;
        word_tag_reg <= job_start ? hdr_tag : tag_reg;
        word_c_reg <= hdr_c;
        word_a_reg <= job_start ? hdr_a : a_reg;
        word_crc_sel_reg <= job_start ? hdr_crc_sel : crc_sel_reg;
        word_tid_reg <= job_start ? in_tid_reg : tid_reg;
      end
    end

    // Statistics of the job, for the status beat
    if (advance[ADV_STAT] && word_stat_load) begin
      word_failed_reg <= word_from_beat ? {C_W{1'b0}} : failed_reg;
      word_max_iters_reg <= word_from_beat ? {ITER_W{1'b0}} : max_iters_reg;
      word_early_reg <= word_from_beat ? {C_W{1'b0}} : early_reg;
      word_iter_sum_reg <= word_from_beat ? {SUM_W{1'b0}} : iter_sum_reg;
      word_deadline_stops_reg <= word_from_beat ? {C_W{1'b0}} : deadline_stops_reg;
      word_capped_reg <= word_from_beat ? {C_W{1'b0}} : capped_reg;
      word_min_cap_reg <= (word_from_beat || !gov_reg) ? {CAP_W{1'b0}} : min_cap_reg;
      word_gov_reg <= word_from_beat ? in_gov_reg : gov_reg;
      word_cbs_reg <= !word_from_beat && cbs_reg && flush_reg;
    end
    if (advance[ADV_TIME] && word_stat_load) begin
      word_deadline_reg <= word_from_beat ? in_deadline_reg : deadline_reg;
    end
  end

  // Data beats of the packet
  wire [5:0] a_tail = word_a_reg[5:0];
  wire [INDEX_W-1:0] a_words = word_a_reg[A_W-1:6] + {{(INDEX_W - 1) {1'b0}}, a_tail != 6'd0};
  wire in_packet = word_index_reg < a_words;
  wire last_data = word_index_reg == a_words - 1'b1;
  wire [DATA_W-1:0] data_masked = (last_data && a_tail != 6'd0) ? word_data_reg & low_mask(
      {1'b0, a_tail}
  ) : word_data_reg;
  wire [3:0] tail_bytes = {1'b0, a_tail[5:3]} + {3'd0, a_tail[2:0] != 3'd0};
  wire [7:0] data_keep = (last_data && a_tail != 6'd0) ? ~(8'hFF << tail_bytes) : 8'hFF;
  reg [DATA_W-1:0] data_msb_first;
  integer byte_index;
  integer bit_index;
  always @(*) begin
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        data_msb_first[byte_index*8+7-bit_index] = data_masked[byte_index*8+bit_index];
      end
    end
  end

  // Status word of each block, written at its CB index as its last beat is packed
  wire [DATA_W-1:0] block_word_in;
  assign block_word_in[`PUD_CBST_CRC_OK] = block_crc_step == 24'd0;
  assign block_word_in[`PUD_CBST_STOP] = in_stop_reg;
  assign block_word_in[`PUD_CBST_ITERS] = in_iters_reg;
  assign block_word_in[`PUD_CBST_CAP] = in_cap_reg;
  assign block_word_in[15] = 1'b0;
  assign block_word_in[`PUD_CBST_DURATION] = in_duration_reg;
  assign block_word_in[`PUD_CBST_T] = in_t_reg;

  assign block_write = in_take && beat_pack && in_last_reg && in_cbs_reg;
  assign block_bank = beat_bank;
  assign block_index = in_cb_reg;
  assign block_word = block_word_in;

  assign word_valid = word_valid_reg;
  assign word_end = word_kind_reg == WORD_FINAL || word_kind_reg == WORD_ABORT;
  assign word_abort = word_kind_reg == WORD_ABORT;
  assign word_swap = word_kind_reg == WORD_SWAP;
  assign word_has_data = word_has_data_reg;
  assign word_data = word_data_reg;
  assign word_in_packet = in_packet;
  assign word_keep = data_keep;
  assign word_beat = data_msb_first;
  assign word_slot = word_slot_reg;
  assign word_tag = word_tag_reg;
  assign word_c = word_c_reg;
  assign word_crc_sel = word_crc_sel_reg;
  assign word_failed = word_failed_reg;
  assign word_max_iters = word_max_iters_reg;
  assign word_early = word_early_reg;
  assign word_iter_sum = word_iter_sum_reg;
  assign word_deadline_stops = word_deadline_stops_reg;
  assign word_capped = word_capped_reg;
  assign word_min_cap = word_min_cap_reg;
  assign word_gov = word_gov_reg;
  assign word_cbs = word_cbs_reg;
  assign word_deadline = word_deadline_reg;
  assign word_tid = word_tid_reg;
  assign word_bank = word_bank_reg;
  assign ctx_swap = swap_now;

  assign idle = !in_valid_reg && !open_reg && !flush_reg && !word_valid_reg && !saved_valid;

endmodule
