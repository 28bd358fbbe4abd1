// CRC and desegmentation
//
// We check each code block's CRC24B, drop its parity and join the data bits
// of the blocks into 64-bit transport-block words with a 128-bit packing
// accumulator. The TB CRC runs over every word, and the words that hold TB
// bits go out MSB-first per byte, followed by the status beat.
`include "pud_defs.vh"

// The FIFO level output is left open.
// verilator lint_off PINCONNECTEMPTY

module pud_crc_deseg (
    input wire clk,
    input wire rst_n,

    // Decoded code blocks in retirement order
    input  wire                   s_dec_valid,
    output wire                   s_dec_ready,
    input  wire [ `PUD_DEC_W-1:0] s_dec_data,
    input  wire                   s_dec_last,
    input  wire [`PUD_DHDR_W-1:0] s_dec_hdr,

    // Transport blocks
    output wire                      m_axis_tb_tvalid,
    input  wire                      m_axis_tb_tready,
    output wire [              63:0] m_axis_tb_tdata,
    output wire [               7:0] m_axis_tb_tkeep,
    output wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser,
    output wire                      m_axis_tb_tlast,

    // Completion report
    output wire                   tb_done_valid,
    output reg  [`PUD_SLOT_W-1:0] tb_done_slot,
    output reg  [`PUD_TBST_W-1:0] tb_done_status,
    output wire [`PUD_TBGOV_W-1:0] tb_done_gov,
    input  wire [ `PUD_TIME_W-1:0] time_now,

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
  localparam SUM_W = 16;
  localparam FILL_W = 6;
  localparam FILL_COPIES = 8;
  localparam SLICE_W = DATA_W / FILL_COPIES;
  localparam OUT_W = DATA_W + 8 + `PUD_TB_USER_W + 1 + SLOT_W;
  localparam [23:0] POLY_24A = 24'h864CFB;
  localparam [23:0] POLY_24B = 24'h800063;
  localparam [15:0] POLY_16 = 16'h1021;

  // Word kinds from the pack stage
  localparam [1:0] WORD_DATA = 2'd0;
  localparam [1:0] WORD_FINAL = 2'd1;
  localparam [1:0] WORD_ABORT = 2'd2;

  function [DATA_W-1:0] low_mask;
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
  reg in_first_reg;
  reg in_job_start_reg;
  reg in_job_end_reg;
  reg [6:0] in_tb_bits_reg;
  wire in_take;

  // Position of the offered beat inside its block
  reg next_first_reg;
  reg [REM_W-1:0] next_bits_reg;
  reg [REM_W-1:0] next_data_reg;

  wire unused_hdr_gov = ^{s_dec_hdr[`PUD_DHDR_W-1:`PUD_DHDR_W-89], time_now};
  assign tb_done_gov = {`PUD_TBGOV_W{1'b0}};
  wire [K_W-1:0] offer_kp = s_dec_hdr[`PUD_DHDR_KP];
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
    end else begin
      if (s_dec_ready) in_valid_reg <= s_dec_valid;
      if (s_dec_valid && s_dec_ready) begin
        next_first_reg <= s_dec_last;
        next_bits_reg  <= rem_bits - 16'd64;
        next_data_reg  <= rem_data - 16'd64;
      end
    end
  end

  // Bits past K' are cleared here, so the block CRC sees zero padding
  always @(posedge clk) begin
    if (s_dec_valid && s_dec_ready) begin
      in_data_reg <= s_dec_data & low_mask(beat_bits);
      in_last_reg <= s_dec_last;
      in_slot_reg <= s_dec_hdr[`PUD_DHDR_SLOT];
      in_c_reg <= s_dec_hdr[`PUD_DHDR_C];
      in_crc_sel_reg <= s_dec_hdr[`PUD_DHDR_CRC_SEL];
      in_a_reg <= s_dec_hdr[`PUD_DHDR_A];
      in_tag_reg <= s_dec_hdr[`PUD_DHDR_TAG];
      in_iters_reg <= s_dec_hdr[`PUD_DHDR_ITERS];
      in_stop_reg <= s_dec_hdr[`PUD_DHDR_STOP];
      in_first_reg <= next_first_reg;
      in_job_start_reg <= next_first_reg && (offer_cb == {C_W{1'b0}});
      in_job_end_reg <= s_dec_last && (offer_cb == offer_c - 1'b1);
      in_tb_bits_reg <= beat_data;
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
  reg [SLOT_W-1:0] slot_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [C_W-1:0] c_reg;
  reg [A_W-1:0] a_reg;
  reg [1:0] crc_sel_reg;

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

  wire word_take;
  wire pack_advance = !word_valid_reg || word_take;

  // Job boundaries
  // Both are decoded as the beat is taken in, because job_start steers the
  // enables of the fill level copies and the accumulator.
  wire job_start = in_job_start_reg;
  wire job_end = in_job_end_reg;
  wire multi = hdr_c != {{(C_W - 1) {1'b0}}, 1'b1};

  // Code-block CRC
  wire [23:0] block_crc_next;

  pud_crc_deseg_crc #(
      .WIDTH(24),
      .POLY (POLY_24B)
  ) u_block_crc (
      .state(in_first_reg ? 24'd0 : block_crc_reg),
      .data (in_data_reg),
      .next (block_crc_next)
  );
  wire block_fail = multi && (block_crc_next != 24'd0);

  // Packing
  // The level stays below 64, so bit 6 of a sum is the word-out flag and the
  // low bits are the next level whether or not a word leaves.
  wire [DATA_W-1:0] pack_data = in_data_reg & low_mask(in_tb_bits_reg);
  wire [6:0] fill_sum = {1'b0, fill_reg[FILL_W-1:0]} + in_tb_bits_reg;
  wire word_out = fill_sum[6];
  wire [DATA_W-1:0] combined_low;
  wire [DATA_W-1:0] acc_pack_next;
  wire [FILL_COPIES*FILL_W-1:0] fill_slice_next;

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
      assign fill_slice_next[slice*FILL_W+:FILL_W] = slice_sum[FILL_W-1:0];
    end
  endgenerate

  // Block statistics
  wire [C_W-1:0] failed_base = job_start ? {C_W{1'b0}} : failed_reg;
  wire [ITER_W-1:0] max_base = job_start ? {ITER_W{1'b0}} : max_iters_reg;
  wire [C_W-1:0] early_base = job_start ? {C_W{1'b0}} : early_reg;
  wire [SUM_W-1:0] sum_base = job_start ? {SUM_W{1'b0}} : iter_sum_reg;
  wire [SUM_W:0] sum_next = {1'b0, sum_base} + {{(SUM_W + 1 - ITER_W) {1'b0}}, hdr_iters};

  // Pack stage actions
  // The scheduler throws away blocks of an aborted job that were not yet
  // dispatched, so the drop also ends on the first beat of the next job.
  wire abort_open = quiesce && open_reg;
  wire beat_drop = in_valid_reg && drop_reg && !job_start;
  wire beat_abort = in_valid_reg && job_start && quiesce;
  wire beat_pack = in_valid_reg && !beat_drop && !beat_abort;
  wire pack_busy = flush_reg || abort_open;

  assign in_take = pack_advance && !pack_busy && in_valid_reg;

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
      word_valid_reg <= 1'b0;
      word_kind_reg <= WORD_DATA;
      word_has_data_reg <= 1'b0;
    end else begin
      if (word_take) word_valid_reg <= 1'b0;

      if (pack_advance) begin
        if (flush_reg) begin
          // Final partial word of the job
          word_valid_reg <= 1'b1;
          word_kind_reg <= WORD_FINAL;
          word_has_data_reg <= fill_reg != 7'd0;
          flush_reg <= 1'b0;
          fill_reg <= 7'd0;
          fill_slice_reg <= {(FILL_COPIES * FILL_W) {1'b0}};
          acc_reg <= {DATA_W{1'b0}};
        end else if (abort_open) begin
          word_valid_reg <= 1'b1;
          word_kind_reg <= WORD_ABORT;
          word_has_data_reg <= 1'b0;
          open_reg <= 1'b0;
          drop_reg <= 1'b1;
          fill_reg <= 7'd0;
          fill_slice_reg <= {(FILL_COPIES * FILL_W) {1'b0}};
          acc_reg <= {DATA_W{1'b0}};
        end else if (in_valid_reg) begin
          if (beat_drop) begin
            if (job_end) drop_reg <= 1'b0;
          end else if (beat_abort) begin
            word_valid_reg <= 1'b1;
            word_kind_reg <= WORD_ABORT;
            word_has_data_reg <= 1'b0;
            drop_reg <= !job_end;
            failed_reg <= {C_W{1'b0}};
            max_iters_reg <= {ITER_W{1'b0}};
            early_reg <= {C_W{1'b0}};
            iter_sum_reg <= {SUM_W{1'b0}};
          end else if (beat_pack) begin
            block_crc_reg <= block_crc_next;

            // Per-block statistics on the first and last beat
            if (in_first_reg) begin
              max_iters_reg <= (hdr_iters > max_base) ? hdr_iters : max_base;
              early_reg <= (hdr_stop != `PUD_STOP_LIMIT && early_base != {C_W{1'b1}}) ?
                  early_base + 1'b1 : early_base;
              iter_sum_reg <= sum_next[SUM_W] ? {SUM_W{1'b1}} : sum_next[SUM_W-1:0];
            end
            if (in_last_reg) begin
              failed_reg <= (block_fail && failed_base != {C_W{1'b1}}) ?
                  failed_base + 1'b1 : failed_base;
            end else if (job_start) begin
              failed_reg <= {C_W{1'b0}};
            end

            if (word_out) begin
              word_valid_reg <= 1'b1;
              word_kind_reg <= WORD_DATA;
              word_has_data_reg <= 1'b1;
            end
            fill_reg <= {1'b0, fill_sum[FILL_W-1:0]};
            fill_slice_reg <= fill_slice_next;
            acc_reg <= acc_pack_next;

            if (job_start) drop_reg <= 1'b0;
            if (job_end) begin
              flush_reg <= 1'b1;
              open_reg  <= 1'b0;
            end else if (job_start) begin
              open_reg <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Word register contents
  wire pack_word = pack_advance && (flush_reg || abort_open ||
      (in_valid_reg && (beat_abort || (beat_pack && word_out))));
  wire [INDEX_W-1:0] index_base = (beat_pack && job_start && !flush_reg && !abort_open) ?
      {INDEX_W{1'b0}} : index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= {INDEX_W{1'b0}};
    end else if (pack_word) begin
      index_reg <= (flush_reg || abort_open || beat_abort) ? {INDEX_W{1'b0}} : index_base + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pack_advance && in_valid_reg && job_start && !pack_busy) begin
      slot_reg <= hdr_slot;
      tag_reg <= hdr_tag;
      c_reg <= hdr_c;
      a_reg <= hdr_a;
      crc_sel_reg <= hdr_crc_sel;
    end

    // The word register loads on every advance, not only when a word leaves,
    // so the word-out decision stays off its wide enable. The contents are
    // read only while word_valid_reg is set.
    if (pack_advance) begin
      word_data_reg  <= flush_reg ? acc_reg : combined_low;
      word_index_reg <= index_base;
      if (beat_abort && !flush_reg && !abort_open) begin
        word_slot_reg <= hdr_slot;
        word_tag_reg <= hdr_tag;
        word_c_reg <= hdr_c;
        word_a_reg <= hdr_a;
        word_crc_sel_reg <= hdr_crc_sel;
        word_failed_reg <= {C_W{1'b0}};
        word_max_iters_reg <= {ITER_W{1'b0}};
        word_early_reg <= {C_W{1'b0}};
        word_iter_sum_reg <= {SUM_W{1'b0}};
      end else if (flush_reg || abort_open) begin
        word_slot_reg <= slot_reg;
        word_tag_reg <= tag_reg;
        word_c_reg <= c_reg;
        word_a_reg <= a_reg;
        word_crc_sel_reg <= crc_sel_reg;
        word_failed_reg <= failed_reg;
        word_max_iters_reg <= max_iters_reg;
        word_early_reg <= early_reg;
        word_iter_sum_reg <= iter_sum_reg;
      end else begin
        word_slot_reg <= job_start ? hdr_slot : slot_reg;
        word_tag_reg <= job_start ? hdr_tag : tag_reg;
        word_c_reg <= hdr_c;
        word_a_reg <= job_start ? hdr_a : a_reg;
        word_crc_sel_reg <= job_start ? hdr_crc_sel : crc_sel_reg;
      end
    end
  end

  // Word stage
  reg status_pending_reg;
  reg [23:0] tb_crc_reg;
  reg status_abort_reg;
  reg [SLOT_W-1:0] status_slot_reg;
  reg [TAG_W-1:0] status_tag_reg;
  reg [C_W-1:0] status_c_reg;
  reg status_sel16_reg;
  reg [C_W-1:0] status_failed_reg;
  reg [ITER_W-1:0] status_max_iters_reg;
  reg [C_W-1:0] status_early_reg;
  reg [SUM_W-1:0] status_iter_sum_reg;

  wire out_ready;
  wire sel16 = word_crc_sel_reg == `PUD_CRC_16;
  wire [23:0] tb_crc24_next;
  wire [15:0] tb_crc16_next;
  wire [23:0] tb_crc_next = sel16 ? {8'd0, tb_crc16_next} : tb_crc24_next;

  pud_crc_deseg_crc #(
      .WIDTH(24),
      .POLY (POLY_24A)
  ) u_tb_crc24 (
      .state(tb_crc_reg),
      .data (word_data_reg),
      .next (tb_crc24_next)
  );

  pud_crc_deseg_crc #(
      .WIDTH(16),
      .POLY (POLY_16)
  ) u_tb_crc16 (
      .state(tb_crc_reg[15:0]),
      .data (word_data_reg),
      .next (tb_crc16_next)
  );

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

  // Status word
  wire crc_ok = !status_abort_reg &&
      (status_sel16_reg ? (tb_crc_reg[15:0] == 16'd0) : (tb_crc_reg == 24'd0));
  wire [`PUD_TBST_W-1:0] status_word;
  assign status_word[`PUD_TBST_CRC_OK] = crc_ok;
  assign status_word[`PUD_TBST_ABORT] = status_abort_reg;
  assign status_word[7:2] = 6'd0;
  assign status_word[`PUD_TBST_FAILED_CBS] = (status_c_reg == {{(C_W - 1) {1'b0}}, 1'b1} &&
      !status_abort_reg) ? {{(C_W - 1) {1'b0}}, !crc_ok} : status_failed_reg;
  assign status_word[`PUD_TBST_C] = status_c_reg;
  assign status_word[`PUD_TBST_MAX_ITERS] = status_max_iters_reg;
  assign status_word[31:30] = 2'd0;
  assign status_word[`PUD_TBST_EARLY_STOPS] = status_early_reg;
  assign status_word[`PUD_TBST_ITER_SUM] = status_iter_sum_reg;
  assign status_word[63:56] = 8'd0;

  assign word_take = word_valid_reg && !status_pending_reg && out_ready;

  wire push_data = word_take && word_has_data_reg && in_packet;
  wire push_status = status_pending_reg && out_ready;
  wire [`PUD_TB_USER_W-1:0] data_user = {1'b0, 1'b0, word_tag_reg};
  wire [`PUD_TB_USER_W-1:0] status_user = {status_abort_reg, 1'b1, status_tag_reg};
  wire [OUT_W-1:0] out_entry = push_status ?
      {status_slot_reg, 1'b1, status_user, 8'hFF, status_word} :
      {word_slot_reg, 1'b0, data_user, data_keep, data_msb_first};

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pending_reg <= 1'b0;
      tb_crc_reg <= 24'd0;
      status_abort_reg <= 1'b0;
    end else begin
      if (push_status) begin
        status_pending_reg <= 1'b0;
        tb_crc_reg <= 24'd0;
      end
      if (word_take) begin
        if (word_has_data_reg) tb_crc_reg <= tb_crc_next;
        if (word_kind_reg != WORD_DATA) begin
          status_pending_reg <= 1'b1;
          status_abort_reg   <= word_kind_reg == WORD_ABORT;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (word_take && word_kind_reg != WORD_DATA) begin
      status_slot_reg <= word_slot_reg;
      status_tag_reg <= word_tag_reg;
      status_c_reg <= word_c_reg;
      status_sel16_reg <= sel16;
      status_failed_reg <= word_failed_reg;
      status_max_iters_reg <= word_max_iters_reg;
      status_early_reg <= word_early_reg;
      status_iter_sum_reg <= word_iter_sum_reg;
    end
  end

  // Output queue
  wire             out_valid;
  wire [OUT_W-1:0] out_data;

  pud_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_data || push_status),
      .s_ready(out_ready),
      .s_data (out_entry),
      .m_valid(out_valid),
      .m_ready(m_axis_tb_tready),
      .m_data (out_data),
      .level  ()
  );

  assign m_axis_tb_tvalid = out_valid;
  assign m_axis_tb_tdata  = out_data[DATA_W-1:0];
  assign m_axis_tb_tkeep  = out_data[DATA_W+:8];
  assign m_axis_tb_tuser  = out_data[DATA_W+8+:`PUD_TB_USER_W];
  assign m_axis_tb_tlast  = out_data[DATA_W+8+`PUD_TB_USER_W];

  reg done_valid_reg;

  assign tb_done_valid = rst_n && done_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      tb_done_slot   <= {SLOT_W{1'b0}};
      tb_done_status <= {`PUD_TBST_W{1'b0}};
    end else begin
      done_valid_reg <= out_valid && m_axis_tb_tready && m_axis_tb_tlast;
      if (out_valid && m_axis_tb_tready && m_axis_tb_tlast) begin
        tb_done_slot   <= out_data[OUT_W-1-:SLOT_W];
        tb_done_status <= out_data[DATA_W-1:0];
      end
    end
  end

  // The completion report trails the closing beat by a cycle, so we stay busy
  // until it has gone out. Otherwise a quiesce could force the record of the
  // job in the same cycle and the report would meet a freed slot.
  assign idle = !in_valid_reg && !open_reg && !flush_reg && !word_valid_reg &&
      !status_pending_reg && !out_valid && !done_valid_reg;

endmodule

// verilator lint_on PINCONNECTEMPTY
