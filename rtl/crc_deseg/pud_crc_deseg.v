// CRC and desegmentation
//
// The pack stage checks each code block's CRC24B, drops its parity and joins
// the data bits of the blocks into 64-bit transport-block words. Here the TB
// CRC runs over every word, and the words that hold TB bits go out MSB-first
// per byte, followed by the status beat. A job with CBS keeps one status word
// per block in a small RAM and sends them between its data beats and its
// status beat. A job whose blocks are split by those of an URGENT job is
// suspended in a second context, and the packets of the two leave on their
// own TIDs.
`include "pud_defs.vh"

module pud_crc_deseg (
    input wire clk,
    input wire rst_n,

    // Decoded code blocks in retirement order
    input  wire                   s_dec_valid,
    output wire                   s_dec_ready,
    input  wire [ `PUD_DEC_W-1:0] s_dec_data,
    input  wire                   s_dec_last,
    input  wire [`PUD_DHDR_W-1:0] s_dec_hdr,
    input  wire                   s_dec_tid,

    // Transport blocks
    output wire                      m_axis_tb_tvalid,
    input  wire                      m_axis_tb_tready,
    output wire [              63:0] m_axis_tb_tdata,
    output wire [               7:0] m_axis_tb_tkeep,
    output wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser,
    output wire                      m_axis_tb_tlast,
    output wire                      m_axis_tb_tid,

    // Completion report
    output wire                    tb_done_valid,
    output reg  [ `PUD_SLOT_W-1:0] tb_done_slot,
    output reg  [ `PUD_TBST_W-1:0] tb_done_status,
    output wire [`PUD_TBGOV_W-1:0] tb_done_gov,
    input  wire [ `PUD_TIME_W-1:0] time_now,

    input  wire quiesce,
    output wire idle
);

  localparam DATA_W = `PUD_DEC_W;
  localparam ITER_W = `PUD_ITER_W;
  localparam SLOT_W = `PUD_SLOT_W;
  localparam TAG_W = `PUD_TAG_W;
  localparam C_W = `PUD_C_W;
  localparam SUM_W = 16;
  localparam CAP_W = 6;
  localparam GOV_W = 1 + `PUD_TIME_W + CAP_W + C_W;
  localparam OUT_W = GOV_W + DATA_W + 8 + `PUD_TB_USER_W + 1 + SLOT_W + 1;
  localparam CTX_W = 6 + DATA_W + (`PUD_A_W - 5) + 5 * C_W + ITER_W + SUM_W + CAP_W + 2 +
      `PUD_TIME_W + SLOT_W + TAG_W + `PUD_A_W + 2 + 2;
  localparam [23:0] POLY_24A = 24'h864CFB;
  localparam [15:0] POLY_16 = 16'h1021;

  // Pack stage
  wire                   pack_idle;
  wire                   ctx_swap;
  wire                   ctx_open;
  wire [      CTX_W-1:0] ctx_state;
  wire                   saved_valid;
  wire [      CTX_W-1:0] saved_state;
  wire                   block_write;
  wire                   block_write_bank;
  wire [        C_W-1:0] block_index;
  wire [     DATA_W-1:0] block_word_in;
  wire                   cbs_done;
  wire                   word_valid;
  wire                   word_take;
  wire                   word_ready;
  wire                   word_end;
  wire                   word_abort;
  wire                   word_swap;
  wire                   word_has_data;
  wire [     DATA_W-1:0] word_data;
  wire                   in_packet;
  wire [            7:0] data_keep;
  wire [     DATA_W-1:0] data_msb_first;
  wire [     SLOT_W-1:0] word_slot;
  wire [      TAG_W-1:0] word_tag;
  wire [        C_W-1:0] word_c;
  wire [            1:0] word_crc_sel;
  wire [        C_W-1:0] word_failed;
  wire [     ITER_W-1:0] word_max_iters;
  wire [        C_W-1:0] word_early;
  wire [      SUM_W-1:0] word_iter_sum;
  wire [        C_W-1:0] word_deadline_stops;
  wire [        C_W-1:0] word_capped;
  wire [      CAP_W-1:0] word_min_cap;
  wire                   word_gov;
  wire                   word_cbs;
  wire [`PUD_TIME_W-1:0] word_deadline;
  wire                   word_tid;
  wire                   word_bank;
  reg                    status_bank_reg;

  pud_crc_deseg_pack #(
      .CAP_W(CAP_W),
      .SUM_W(SUM_W),
      .CTX_W(CTX_W)
  ) u_pack (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_dec_valid        (s_dec_valid),
      .s_dec_ready        (s_dec_ready),
      .s_dec_data         (s_dec_data),
      .s_dec_last         (s_dec_last),
      .s_dec_hdr          (s_dec_hdr),
      .s_dec_tid          (s_dec_tid),
      .ctx_swap           (ctx_swap),
      .ctx_open           (ctx_open),
      .ctx_state          (ctx_state),
      .saved_valid        (saved_valid),
      .saved_state        (saved_state),
      .block_write        (block_write),
      .block_bank         (block_write_bank),
      .block_index        (block_index),
      .block_word         (block_word_in),
      .cbs_done           (cbs_done),
      .cbs_done_bank      (status_bank_reg),
      .word_valid         (word_valid),
      .word_take          (word_take),
      .word_ready         (word_ready),
      .word_end           (word_end),
      .word_abort         (word_abort),
      .word_swap          (word_swap),
      .word_has_data      (word_has_data),
      .word_data          (word_data),
      .word_in_packet     (in_packet),
      .word_keep          (data_keep),
      .word_beat          (data_msb_first),
      .word_slot          (word_slot),
      .word_tag           (word_tag),
      .word_c             (word_c),
      .word_crc_sel       (word_crc_sel),
      .word_failed        (word_failed),
      .word_max_iters     (word_max_iters),
      .word_early         (word_early),
      .word_iter_sum      (word_iter_sum),
      .word_deadline_stops(word_deadline_stops),
      .word_capped        (word_capped),
      .word_min_cap       (word_min_cap),
      .word_gov           (word_gov),
      .word_cbs           (word_cbs),
      .word_deadline      (word_deadline),
      .word_tid           (word_tid),
      .word_bank          (word_bank),
      .quiesce            (quiesce),
      .idle               (pack_idle)
  );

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
  reg [C_W-1:0] status_deadline_stops_reg;
  reg [C_W-1:0] status_capped_reg;
  reg [CAP_W-1:0] status_min_cap_reg;
  reg status_gov_reg;
  reg [`PUD_TIME_W-1:0] status_deadline_reg;
  reg status_tid_reg;

  wire out_ready;
  wire sel16 = word_crc_sel == `PUD_CRC_16;
  wire [23:0] tb_crc24_next;
  wire [15:0] tb_crc16_next;
  wire [23:0] tb_crc_next = sel16 ? {8'd0, tb_crc16_next} : tb_crc24_next;

  pud_crc_deseg_crc #(
      .WIDTH(24),
      .POLY (POLY_24A)
  ) u_tb_crc24 (
      .state(tb_crc_reg),
      .data (word_data),
      .next (tb_crc24_next)
  );

  pud_crc_deseg_crc #(
      .WIDTH(16),
      .POLY (POLY_16)
  ) u_tb_crc16 (
      .state(tb_crc_reg[15:0]),
      .data (word_data),
      .next (tb_crc16_next)
  );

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
  assign status_word[`PUD_TBST_DEADLINE_STOPS] = status_deadline_stops_reg;

  // Block words
  // Each block of a job with CBS leaves its word in the RAM at its CB index
  // as its last beat is packed. After the job's last data beat the words are
  // read back in order, one a cycle, with CRC_OK of a single block replaced
  // by the TB CRC result.
  reg block_more_reg;
  reg block_have_reg;
  reg [C_W-1:0] block_read_reg;
  wire [DATA_W-1:0] block_word_out;
  wire [23:0] saved_crc;
  wire push_block = block_have_reg && out_ready;
  wire block_read = block_more_reg && (!block_have_reg || push_block);
  wire block_read_last = block_read_reg == status_c_reg - 1'b1;
  assign cbs_done = block_read && block_read_last;

  // Suspended job and the block words of both contexts
  pud_crc_deseg_ctx #(
      .STATE_W(CTX_W),
      .CRC_W  (24)
  ) u_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (ctx_swap),
      .cur_open         (ctx_open),
      .cur_state        (ctx_state),
      .saved_valid      (saved_valid),
      .saved_state      (saved_state),
      .crc_swap         (word_take && word_swap),
      .cur_crc          (tb_crc_reg),
      .saved_crc        (saved_crc),
      .block_write      (block_write),
      .block_write_bank (block_write_bank),
      .block_write_index(block_index),
      .block_write_word (block_word_in),
      .block_read       (block_read),
      .block_read_bank  (status_bank_reg),
      .block_read_index (block_read_reg),
      .block_read_word  (block_word_out)
  );

  wire single_block = status_c_reg == {{(C_W - 1) {1'b0}}, 1'b1};
  wire [DATA_W-1:0] block_word = {
    block_word_out[DATA_W-1:1], single_block ? crc_ok : block_word_out[`PUD_CBST_CRC_OK]
  };

  assign word_take = word_valid && !status_pending_reg && out_ready;

  // Ready of the pack stage's take, from a kept copy of the pending flag and
  // the queue's level, so the pack stage's advance copies do not hang on the
  // queue's ready net
  (* keep *) reg status_held_reg;
  wire [2:0] out_level;
  assign word_ready = rst_n && (out_level != 3'd4) && !status_held_reg;

  // The data push is only watched by the checker, and the queue takes the
  // offer below.
  // verilator lint_off UNUSEDSIGNAL
  wire push_data = word_take && word_has_data && in_packet;
  // verilator lint_on UNUSEDSIGNAL
  wire push_status = status_pending_reg && out_ready && !block_more_reg && !block_have_reg;
  wire [`PUD_TB_USER_W-1:0] data_user = {1'b0, 1'b0, word_tag};
  wire [`PUD_TB_USER_W-1:0] block_user = {1'b0, 1'b0, status_tag_reg};
  wire [`PUD_TB_USER_W-1:0] status_user = {status_abort_reg, 1'b1, status_tag_reg};
  wire [GOV_W-1:0] status_gov = {
    status_gov_reg, status_deadline_reg, status_min_cap_reg, status_capped_reg
  };
  // The queue's offer and entry select leave out its ready, which the queue
  // applies itself, because the ready carries the reset late in the cycle
  wire offer_data = word_valid && !status_pending_reg && word_has_data && in_packet;
  wire offer_status = status_pending_reg && !block_more_reg && !block_have_reg;
  wire offer_block = block_have_reg;
  wire [OUT_W-1:0] out_entry = offer_status ?
      {status_tid_reg, status_gov, status_slot_reg, 1'b1, status_user, 8'hFF, status_word} :
      offer_block ?
      {status_tid_reg, {GOV_W{1'b0}}, status_slot_reg, 1'b0, block_user, 8'hFF, block_word} :
      {word_tid, {GOV_W{1'b0}}, word_slot, 1'b0, data_user, data_keep, data_msb_first};

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pending_reg <= 1'b0;
      status_held_reg <= 1'b0;
      tb_crc_reg <= 24'd0;
      status_abort_reg <= 1'b0;
      block_more_reg <= 1'b0;
      block_have_reg <= 1'b0;
      block_read_reg <= {C_W{1'b0}};
    end else begin
      if (block_read) begin
        block_have_reg <= 1'b1;
        block_read_reg <= block_read_reg + 1'b1;
        if (block_read_last) block_more_reg <= 1'b0;
      end else if (push_block) begin
        block_have_reg <= 1'b0;
      end

      if (push_status) begin
        status_pending_reg <= 1'b0;
        status_held_reg <= 1'b0;
        tb_crc_reg <= 24'd0;
      end
      if (word_take) begin
        if (word_has_data) tb_crc_reg <= tb_crc_next;
        if (word_swap) tb_crc_reg <= saved_crc;
        if (word_end) begin
          status_pending_reg <= 1'b1;
          status_held_reg    <= 1'b1;
          status_abort_reg   <= word_abort;
          block_more_reg     <= word_cbs;
          block_read_reg     <= {C_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (word_take && word_end) begin
      status_slot_reg <= word_slot;
      status_tag_reg <= word_tag;
      status_c_reg <= word_c;
      status_sel16_reg <= sel16;
      status_failed_reg <= word_failed;
      status_max_iters_reg <= word_max_iters;
      status_early_reg <= word_early;
      status_iter_sum_reg <= word_iter_sum;
      status_deadline_stops_reg <= word_deadline_stops;
      status_capped_reg <= word_capped;
      status_min_cap_reg <= word_min_cap;
      status_gov_reg <= word_gov;
      status_deadline_reg <= word_deadline;
      status_tid_reg <= word_tid;
      status_bank_reg <= word_bank;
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
      .s_valid(offer_data || offer_status || offer_block),
      .s_ready(out_ready),
      .s_data (out_entry),
      .m_valid(out_valid),
      .m_ready(m_axis_tb_tready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_axis_tb_tvalid = out_valid;
  assign m_axis_tb_tdata  = out_data[DATA_W-1:0];
  assign m_axis_tb_tkeep  = out_data[DATA_W+:8];
  assign m_axis_tb_tuser  = out_data[DATA_W+8+:`PUD_TB_USER_W];
  assign m_axis_tb_tlast  = out_data[DATA_W+8+`PUD_TB_USER_W];
  assign m_axis_tb_tid    = out_data[OUT_W-1];

  // LATE is judged by TIME in the cycle of the status beat's transfer. That
  // TIME and the job's deadline are registered there and compared on the way
  // out, to keep the 32-bit compare off the output queue's read mux.
  wire [GOV_W-1:0] out_gov = out_data[OUT_W-2-:GOV_W];

  reg done_valid_reg;
  reg [`PUD_TBGOV_W-2:0] done_gov_reg;
  reg done_governed_reg;
  reg [`PUD_TIME_W-1:0] done_time_reg;
  reg [`PUD_TIME_W-1:0] done_deadline_reg;

  wire [`PUD_TIME_W-1:0] past_deadline = done_time_reg - done_deadline_reg;
  wire late = done_governed_reg && !past_deadline[`PUD_TIME_W-1] && past_deadline != {`PUD_TIME_W{1'b0}};

  assign tb_done_gov   = {late, done_gov_reg};

  assign tb_done_valid = rst_n && done_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      tb_done_slot   <= {SLOT_W{1'b0}};
      tb_done_status <= {`PUD_TBST_W{1'b0}};
      done_gov_reg   <= {(`PUD_TBGOV_W-1){1'b0}};
      done_governed_reg <= 1'b0;
      done_time_reg <= {`PUD_TIME_W{1'b0}};
      done_deadline_reg <= {`PUD_TIME_W{1'b0}};
    end else begin
      done_valid_reg <= out_valid && m_axis_tb_tready && m_axis_tb_tlast;
      if (out_valid && m_axis_tb_tready && m_axis_tb_tlast) begin
        tb_done_slot <= out_data[OUT_W-GOV_W-2-:SLOT_W];
        tb_done_status <= out_data[DATA_W-1:0];
        done_gov_reg[`PUD_TBGOV_CAPPED] <= out_gov[C_W-1:0];
        done_gov_reg[`PUD_TBGOV_MIN_CAP] <= out_gov[C_W+:CAP_W];
        done_governed_reg <= out_gov[GOV_W-1];
        done_time_reg <= time_now;
        done_deadline_reg <= out_gov[CAP_W+C_W+:`PUD_TIME_W];
      end
    end
  end

  // The completion report trails the closing beat by a cycle, so we stay busy
  // until it has gone out. Otherwise a quiesce could force the record of the
  // job in the same cycle and the report would meet a freed slot.
  assign idle = pack_idle && !status_pending_reg && !out_valid && !done_valid_reg;

endmodule
