// HARQ resume reads, resume stream and park ring
//
// Resume records come in park order. The read of a parked block starts once
// its park write-back is complete and no more than one block ahead of the
// stream, and it reads the block's region, or its park ring slot for a 4-bit
// block, into the upper half of the reorder slots. The stream hands the lines
// to the engine queue when a lord bit of 1 is at the head. A block's read is
// complete when its last burst has closed, which releases its pin, its ring
// slot and its count in the job report.
module pud_harq_resume #(
    parameter ADDR_W = 40,
    parameter NLINES_W = 10,
    parameter ID_COUNT = 32,
    parameter ID_W = 5,
    parameter BURST_W = 4,
    parameter LINE_BYTES_W = 5,
    parameter SLOT_W = 4,
    parameter DEPTH = 4,
    parameter TAG_W = 2,
    parameter PARKS_W = 12,
    parameter RING_W = 8,
    parameter [ADDR_W-1:0] RING_STRIDE = 25600
) (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // resume records
    input  wire                s_rblk_valid,
    output wire                s_rblk_ready,
    input  wire [  ADDR_W-1:0] s_rblk_addr,
    input  wire [NLINES_W-1:0] s_rblk_nlines,
    input  wire                s_rblk_harq4,
    input  wire [  SLOT_W-1:0] s_rblk_slot,

    // parking
    input  wire              park_decided,
    input  wire              resume_decided,
    input  wire              urgent_pending,
    input  wire              park_done,
    input  wire              park_copy_start,
    input  wire [ADDR_W-1:0] park_base,
    input  wire [RING_W-1:0] park_blocks,
    output wire              ring_full,
    output wire [ADDR_W-1:0] ring_addr,
    output wire              share,

    // read issue
    output wire               res_req,
    output wire [ ADDR_W-1:0] res_addr,
    output wire [BURST_W-1:0] res_beats_minus_one,
    output wire [   ID_W-1:0] res_id,
    input  wire               res_grant,

    // reorder buffer
    input  wire [ID_COUNT-1:0] slot_busy,
    input  wire [ID_COUNT-1:0] slot_resume,
    input  wire                r_close,
    input  wire                r_error,
    input  wire [    ID_W-1:0] r_id,
    output wire [    ID_W-1:0] str_id,
    output wire [ BURST_W-1:0] str_beat,
    input  wire                str_busy,
    input  wire                str_ready,
    output wire                str_free,

    // stream into the engine queue
    input  wire lord_valid,
    input  wire lord_resume,
    output wire lord_pop,
    input  wire ld_room,
    output wire res_step,
    output wire res_read,
    output wire res_last,

    // read completion and errors, by job slot
    output wire              done_valid,
    output wire [SLOT_W-1:0] done_slot,
    output wire              done_harq4,
    output wire              error_valid,
    output wire [SLOT_W-1:0] error_slot,

    output wire busy
);

  localparam PTR_W = TAG_W + 1;
  localparam BURSTS_W = NLINES_W - BURST_W;
  localparam OPEN_W = ID_W + 1;
  localparam [ID_W-1:0] ID_FIRST = {1'b1, {(ID_W - 1) {1'b0}}};
  localparam [ID_W-1:0] ID_LAST = {ID_W{1'b1}};
  localparam [BURST_W-1:0] BEAT_LAST = {BURST_W{1'b1}};

  // Record table
  reg [ADDR_W-1:0] addr_reg[0:DEPTH-1];
  reg [NLINES_W-1:0] nlines_reg[0:DEPTH-1];
  reg [DEPTH-1:0] harq4_reg;
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [DEPTH-1:0] issued_reg;
  reg [OPEN_W-1:0] open_reg[0:DEPTH-1];
  reg [TAG_W-1:0] tag_reg[0:ID_COUNT-1];

  reg [PTR_W-1:0] take_reg;
  reg [PTR_W-1:0] issue_reg;
  reg [PTR_W-1:0] done_reg;
  reg [PTR_W-1:0] stream_reg;
  reg [PTR_W-1:0] head_reg;

  reg [PARKS_W-1:0] parks_ready_reg;
  reg [PARKS_W-1:0] parked_reg;
  reg [PARKS_W-1:0] parks_taken_reg;
  reg [PARKS_W-1:0] resumes_taken_reg;
  reg resume_taken_reg;

  reg issue_active_reg;
  reg [ADDR_W-1:0] issue_base_reg;
  reg [BURSTS_W-1:0] issue_burst_reg;
  reg [ID_W-1:0] issue_id_reg;

  reg [NLINES_W-1:0] stream_line_reg;
  reg [ID_W-1:0] stream_id_reg;

  reg [RING_W-1:0] ring_head_reg;
  reg [RING_W-1:0] ring_tail_reg;
  reg [RING_W:0] ring_count_reg;
  reg [ADDR_W-1:0] ring_head_addr_reg;
  reg [ADDR_W-1:0] ring_tail_addr_reg;

  wire [TAG_W-1:0] take_tag = take_reg[TAG_W-1:0];
  wire [TAG_W-1:0] issue_tag = issue_reg[TAG_W-1:0];
  wire [TAG_W-1:0] done_tag = done_reg[TAG_W-1:0];
  wire [TAG_W-1:0] stream_tag = stream_reg[TAG_W-1:0];

  wire full = (take_reg[TAG_W] != head_reg[TAG_W]) && (take_tag == head_reg[TAG_W-1:0]);

  // Under quiesce records are taken and dropped once the table is full
  wire take = s_rblk_valid && s_rblk_ready && !full;
  assign s_rblk_ready = rst_n && (!full || quiesce);

  always @(posedge clk) begin
    if (take) begin
      addr_reg[take_tag]   <= s_rblk_addr;
      nlines_reg[take_tag] <= s_rblk_nlines;
      slot_reg[take_tag]   <= s_rblk_slot;
    end
  end

  // Read issue, one parked block ahead of the stream
  wire [PTR_W-1:0] ahead = issue_reg - stream_reg;
  wire issue_start = !issue_active_reg && (issue_reg != take_reg) && (parks_ready_reg != {PARKS_W{1'b0}}) &&
      (ahead < 2) && !quiesce;

  wire [NLINES_W-1:0] issue_line_last = nlines_reg[issue_tag] - 1'b1;
  wire [BURSTS_W-1:0] issue_burst_last = issue_line_last[NLINES_W-1:BURST_W];
  wire issue_final = (issue_burst_reg == issue_burst_last);
  wire [ID_W-1:0] issue_id_next = (issue_id_reg == ID_LAST) ? ID_FIRST : issue_id_reg + 1'b1;

  // The slot lookup is registered, because its ID mux and the read issue's
  // choice behind it are too deep for one cycle. Only this issue takes IDs of
  // the resume share, so a slot seen free stays free, and after a grant we
  // skip a cycle to look up the next ID. ARs go out 16 cycles apart anyway.
  reg res_req_reg;

  always @(posedge clk) begin
    if (!rst_n) res_req_reg <= 1'b0;
    else res_req_reg <= issue_active_reg && !res_grant && !quiesce && !slot_busy[issue_id_reg];
  end

  assign res_req = issue_active_reg && res_req_reg;
  assign res_addr = issue_base_reg + {
    {(ADDR_W - NLINES_W - LINE_BYTES_W) {1'b0}}, issue_burst_reg, {(BURST_W + LINE_BYTES_W) {1'b0}}
  };
  assign res_beats_minus_one = issue_final ? issue_line_last[BURST_W-1:0] : BEAT_LAST;
  assign res_id = issue_id_reg;

  wire issue_done = res_grant && issue_final;
  wire start_harq4 = issue_start && harq4_reg[issue_tag];

  // Stream, in lord order, with zeros for bursts never read under quiesce
  wire stream_valid = (stream_reg != take_reg);
  wire [NLINES_W-1:0] stream_line_last = nlines_reg[stream_tag] - 1'b1;
  wire burst_read = str_busy || !quiesce;
  wire line_ok = !burst_read || str_ready;
  wire last_line = (stream_line_reg == stream_line_last);
  wire burst_end = (stream_line_reg[BURST_W-1:0] == BEAT_LAST) || last_line;
  wire [ID_W-1:0] stream_id_next = (stream_id_reg == ID_LAST) ? ID_FIRST : stream_id_reg + 1'b1;

  assign res_step = rst_n && stream_valid && lord_valid && lord_resume && ld_room && line_ok;
  assign res_read = res_step && burst_read;
  assign res_last = last_line;
  assign lord_pop = res_step && last_line;
  assign str_id   = stream_id_reg;
  assign str_beat = stream_line_reg[BURST_W-1:0];
  assign str_free = res_read && burst_end;

  // Completion, in park order
  wire resume_close = r_close && slot_resume[r_id];
  wire [TAG_W-1:0] close_tag = tag_reg[r_id];
  wire done_ready = (done_reg != take_reg) && issued_reg[done_tag] && (open_reg[done_tag] == {OPEN_W{1'b0}});

  assign done_valid  = done_ready;
  assign done_slot   = slot_reg[done_tag];
  assign done_harq4  = harq4_reg[done_tag];
  assign error_valid = r_error && slot_resume[r_id];
  assign error_slot  = slot_reg[close_tag];

  // Entries leave once streamed and complete
  wire retire_entry = (head_reg != stream_reg) && (head_reg != done_reg);

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg         <= {PTR_W{1'b0}};
      issue_reg        <= {PTR_W{1'b0}};
      done_reg         <= {PTR_W{1'b0}};
      stream_reg       <= {PTR_W{1'b0}};
      head_reg         <= {PTR_W{1'b0}};
      harq4_reg        <= {DEPTH{1'b0}};
      issued_reg       <= {DEPTH{1'b0}};
      issue_active_reg <= 1'b0;
      issue_burst_reg  <= {BURSTS_W{1'b0}};
      issue_id_reg     <= ID_FIRST;
      stream_line_reg  <= {NLINES_W{1'b0}};
      stream_id_reg    <= ID_FIRST;
      for (k = 0; k < DEPTH; k = k + 1) open_reg[k] <= {OPEN_W{1'b0}};
    end else begin
      if (take) begin
        harq4_reg[take_tag]  <= s_rblk_harq4;
        issued_reg[take_tag] <= 1'b0;
        take_reg             <= take_reg + 1'b1;
      end

      if (issue_start) begin
        issue_active_reg <= 1'b1;
        issue_burst_reg  <= {BURSTS_W{1'b0}};
      end
      if (res_grant) begin
        issue_id_reg    <= issue_id_next;
        issue_burst_reg <= issue_burst_reg + 1'b1;
      end
      if (issue_done) begin
        issue_active_reg      <= 1'b0;
        issued_reg[issue_tag] <= 1'b1;
        issue_reg             <= issue_reg + 1'b1;
      end

      // A quiesce stops the resume read where it is, since no AR can go out
      // any more, and a resumed block then streams zeros for the rest
      if (quiesce) issue_active_reg <= 1'b0;

      // Open bursts per block
      for (k = 0; k < DEPTH; k = k + 1) begin
        open_reg[k] <= open_reg[k] + {{(OPEN_W - 1) {1'b0}}, res_grant && (issue_tag == k[TAG_W-1:0])} -
            {{(OPEN_W - 1) {1'b0}}, resume_close && (close_tag == k[TAG_W-1:0])};
      end

      if (res_step) stream_line_reg <= last_line ? {NLINES_W{1'b0}} : stream_line_reg + 1'b1;
      if (str_free) stream_id_reg <= stream_id_next;
      if (lord_pop) stream_reg <= stream_reg + 1'b1;

      if (done_ready) done_reg <= done_reg + 1'b1;
      if (retire_entry) head_reg <= head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (issue_start)
      issue_base_reg <= harq4_reg[issue_tag] ? ring_tail_addr_reg : addr_reg[issue_tag];
    if (res_grant) tag_reg[issue_id_reg] <= issue_tag;
  end

  // Parked blocks whose write-back is complete and whose read has not started,
  // and parked blocks whose read has not completed. Blocks without their lord
  // bit of 1 are the parks less the resumes decided. The steps come late
  // through the reset-gated handshakes, so each count's neighbours are formed
  // from its register alone and the steps only pick one. The sums are kept,
  // or synthesis folds the steps back into the adders as carries.
  (* keep *) wire [PARKS_W-1:0] parks_ready_up = parks_ready_reg + 1'b1;
  (* keep *) wire [PARKS_W-1:0] parks_ready_down = parks_ready_reg - 1'b1;
  (* keep *) wire [PARKS_W-1:0] parked_up = parked_reg + 1'b1;
  (* keep *) wire [PARKS_W-1:0] parked_down = parked_reg - 1'b1;
  (* keep *) wire [PARKS_W-1:0] parks_taken_up = parks_taken_reg + 1'b1;
  (* keep *) wire [PARKS_W-1:0] resumes_taken_up = resumes_taken_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      parks_ready_reg   <= {PARKS_W{1'b0}};
      parked_reg        <= {PARKS_W{1'b0}};
      parks_taken_reg   <= {PARKS_W{1'b0}};
      resumes_taken_reg <= {PARKS_W{1'b0}};
      resume_taken_reg  <= 1'b0;
    end else begin
      case ({
        park_done, issue_start
      })
        2'b10:   parks_ready_reg <= parks_ready_up;
        2'b01:   parks_ready_reg <= parks_ready_down;
        default: parks_ready_reg <= parks_ready_reg;
      endcase
      case ({
        park_decided, done_ready
      })
        2'b10:   parked_reg <= parked_up;
        2'b01:   parked_reg <= parked_down;
        default: parked_reg <= parked_reg;
      endcase
      if (park_decided) parks_taken_reg <= parks_taken_up;
      resume_taken_reg <= resume_decided;
      if (resume_taken_reg) resumes_taken_reg <= resumes_taken_up;
    end
  end

  // The read IDs are split from the first URGENT count on, so that no combine
  // read of a block behind an URGENT job sits on a resume ID. The split also
  // lasts until the last parked block has its lord bit, although its read may
  // have completed earlier. Otherwise a block behind it could prefetch on the
  // resume IDs, park under the scheduler's second rule and wait for a ring
  // slot that only a resume read on those IDs frees.
  //
  // A resume decision reaches its count a cycle late, because the lord
  // handshake arrives too late for the count's enable, and the comparison
  // adds the decision held in between.
  wire resumes_behind = resume_taken_reg ? (parks_taken_reg != resumes_taken_up) : (parks_taken_reg != resumes_taken_reg);

  assign share = urgent_pending || (parked_reg != {PARKS_W{1'b0}}) || resumes_behind;

  // Park ring: slots in rotation, taken at a parked 4-bit block's first line
  // and freed when its resume read completes. The slot addresses are formed
  // a cycle ahead, since PARK_BASE only changes while the unit is idle.
  wire [RING_W-1:0] ring_head_next = (ring_head_reg + 1'b1 == park_blocks) ? {RING_W{1'b0}} : ring_head_reg + 1'b1;
  wire [RING_W-1:0] ring_tail_next = (ring_tail_reg + 1'b1 == park_blocks) ? {RING_W{1'b0}} : ring_tail_reg + 1'b1;
  wire ring_free = done_ready && harq4_reg[done_tag];

  // The slot count takes a park start a cycle late, off the combine's start
  // path. The combine holds its next start for that cycle anyway, because a
  // parked 4-bit block's last line ends a copy burst.
  reg ring_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_head_reg  <= {RING_W{1'b0}};
      ring_tail_reg  <= {RING_W{1'b0}};
      ring_count_reg <= {(RING_W + 1) {1'b0}};
      ring_taken_reg <= 1'b0;
    end else begin
      if (park_copy_start) ring_head_reg <= ring_head_next;
      if (start_harq4) ring_tail_reg <= ring_tail_next;
      ring_taken_reg <= park_copy_start;
      ring_count_reg <= ring_count_reg + {{RING_W{1'b0}}, ring_taken_reg} - {{RING_W{1'b0}}, ring_free};
    end
  end

  always @(posedge clk) begin
    ring_head_addr_reg <= park_base + RING_STRIDE * {{(ADDR_W - RING_W) {1'b0}}, ring_head_reg};
    ring_tail_addr_reg <= park_base + RING_STRIDE * {{(ADDR_W - RING_W) {1'b0}}, ring_tail_reg};
  end

  assign ring_full = (ring_count_reg >= {1'b0, park_blocks});
  assign ring_addr = ring_head_addr_reg;

  assign busy = issue_active_reg || (stream_line_reg != {NLINES_W{1'b0}}) ||
      (stream_valid && lord_valid && lord_resume);

endmodule
