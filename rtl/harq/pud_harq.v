// HARQ buffer manager
//
// Every code block record enters a hazard table in job order. For a
// retransmission the read issue prefetches the block's old lines into a
// reorder buffer, once no older block on the same HARQ region still has
// writes open. The combine adds old and new values with saturation, hands
// every line to the engines and passes the lines to write back to the write
// issue, whose last B response of a block retires it from the table. The
// retirement of a job's LAST_CB block reports the job, with HARQ_AXI when any
// of its blocks saw an error response. A block with HARQ4 keeps 4-bit codes,
// so its region has half as many memory lines as lines of values. A block
// that the scheduler parks is combined and written back without going to the
// engines, pinned until it is read back, and resumed later in lord order.
`include "pud_defs.vh"

module pud_harq #(
    parameter ADDR_W = `PUD_ADDR_W,
    parameter NLINES_W = `PUD_NLINES_W,
    parameter LINE_LLRS = `PUD_LINE_LLRS,
    parameter ID_W = `PUD_HARQ_ID_W,
    parameter BURST_W = 4,
    parameter BLOCKS = 8,
    parameter BLOCK_W = 3,
    parameter LD_DEPTH = 4,
    parameter WQ_DEPTH = 40,
    parameter CMD_DEPTH = 4,
    parameter COMP_DEPTH = 32,
    parameter CP_DEPTH = 32,
    parameter DECIDE_DEPTH = 8,
    parameter RESUME_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // block records from the front end
    input  wire                   s_blk_valid,
    output wire                   s_blk_ready,
    input  wire [`PUD_HBLK_W-1:0] s_blk_data,

    // new lines from the UL-SCH rate recovery
    input  wire                   s_cbl_valid,
    output wire                   s_cbl_ready,
    input  wire [LINE_LLRS*8-1:0] s_cbl_data,
    input  wire                   s_cbl_touched,
    input  wire                   s_cbl_last,

    // combined lines to the scheduler and engines
    output wire                   m_ld_valid,
    input  wire                   m_ld_ready,
    output wire [LINE_LLRS*8-1:0] m_ld_data,
    output wire                   m_ld_last,

    // HARQ memory
    output wire                   m_axi_harq_awvalid,
    input  wire                   m_axi_harq_awready,
    output wire [       ID_W-1:0] m_axi_harq_awid,
    output wire [     ADDR_W-1:0] m_axi_harq_awaddr,
    output wire [            7:0] m_axi_harq_awlen,
    output wire [            2:0] m_axi_harq_awsize,
    output wire [            1:0] m_axi_harq_awburst,
    output wire                   m_axi_harq_wvalid,
    input  wire                   m_axi_harq_wready,
    output wire [LINE_LLRS*8-1:0] m_axi_harq_wdata,
    output wire [  LINE_LLRS-1:0] m_axi_harq_wstrb,
    output wire                   m_axi_harq_wlast,
    input  wire                   m_axi_harq_bvalid,
    output wire                   m_axi_harq_bready,
    input  wire [       ID_W-1:0] m_axi_harq_bid,
    input  wire [            1:0] m_axi_harq_bresp,
    output wire                   m_axi_harq_arvalid,
    input  wire                   m_axi_harq_arready,
    output wire [       ID_W-1:0] m_axi_harq_arid,
    output wire [     ADDR_W-1:0] m_axi_harq_araddr,
    output wire [            7:0] m_axi_harq_arlen,
    output wire [            2:0] m_axi_harq_arsize,
    output wire [            1:0] m_axi_harq_arburst,
    input  wire                   m_axi_harq_rvalid,
    output wire                   m_axi_harq_rready,
    input  wire [       ID_W-1:0] m_axi_harq_rid,
    input  wire [LINE_LLRS*8-1:0] m_axi_harq_rdata,
    input  wire [            1:0] m_axi_harq_rresp,
    input  wire                   m_axi_harq_rlast,

    // errors, strays and quiesce
    output wire                   err_valid,
    output wire [`PUD_SLOT_W-1:0] err_slot,
    output wire [ `PUD_ERR_W-1:0] err_flags,
    output wire                   stray_valid,
    output wire [            1:0] axi_err,
    input  wire                   quiesce,
    output wire                   idle,

    // Preemption: park decisions, line order, resume records, park ring
    input  wire                          s_pbit_valid,
    output wire                          s_pbit_ready,
    input  wire                          s_pbit_park,
    input  wire                          s_lord_valid,
    output wire                          s_lord_ready,
    input  wire                          s_lord_resume,
    input  wire                          s_rblk_valid,
    output wire                          s_rblk_ready,
    input  wire [       `PUD_HBLK_W-1:0] s_rblk_data,
    input  wire [            ADDR_W-1:0] park_base,
    input  wire [`PUD_PARK_BLOCKS_W-1:0] park_blocks,
    input  wire                          urgent_pending,
    output wire                          resume_hold
);

  localparam ID_COUNT = 1 << ID_W;
  localparam LINE_W = LINE_LLRS * 8;
  localparam LINE_BYTES_W = $clog2(LINE_LLRS);
  localparam CBL_DEPTH = 2;
  localparam CBL_LEVEL_W = $clog2(CBL_DEPTH + 1);
  localparam DECIDE_LEVEL_W = $clog2(DECIDE_DEPTH + 1);
  localparam SLOTS = `PUD_SLOTS;

  // Block record fields; the block index is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PUD_HBLK_W-1:0] blk_record = s_blk_data;
  wire [`PUD_HBLK_W-1:0] rblk_record = s_rblk_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] blk_addr = blk_record[`PUD_HBLK_ADDR];
  wire [`PUD_NLINES_W-1:0] blk_nlines_full = blk_record[`PUD_HBLK_NLINES];
  wire [NLINES_W-1:0] blk_nlines = blk_nlines_full[NLINES_W-1:0];
  wire blk_combine = blk_record[`PUD_HBLK_COMBINE];
  wire blk_harq4 = blk_record[`PUD_HBLK_HARQ4];
  wire blk_last = blk_record[`PUD_HBLK_LAST_CB];
  wire [`PUD_SLOT_W-1:0] blk_slot = blk_record[`PUD_HBLK_SLOT];
  wire [`PUD_NLINES_W-1:0] rblk_nlines_full = rblk_record[`PUD_HBLK_NLINES];

  wire rd_valid;
  wire [ADDR_W-1:0] rd_addr;
  wire [NLINES_W-1:0] rd_nlines;
  wire rd_combine;
  wire rd_harq4;
  wire rd_blocked;
  wire rd_advance;
  wire cmb_valid;
  wire [ADDR_W-1:0] cmb_addr;
  wire [NLINES_W-1:0] cmb_nlines;
  wire cmb_combine;
  wire cmb_harq4;
  wire [`PUD_SLOT_W-1:0] cmb_slot;
  wire cmb_advance;
  wire retire;
  wire retire_error;
  wire [`PUD_SLOT_W-1:0] head_slot;
  wire table_empty;

  pud_harq_hazard #(
      .BLOCKS  (BLOCKS),
      .BLOCK_W (BLOCK_W),
      .ADDR_W  (ADDR_W),
      .NLINES_W(NLINES_W),
      .SLOT_W  (`PUD_SLOT_W)
  ) u_hazard (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_blk_valid  (s_blk_valid),
      .s_blk_ready  (s_blk_ready),
      .s_blk_addr   (blk_addr),
      .s_blk_nlines (blk_nlines),
      .s_blk_combine(blk_combine),
      .s_blk_harq4  (blk_harq4),
      .s_blk_slot   (blk_slot),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_nlines    (rd_nlines),
      .rd_combine   (rd_combine),
      .rd_harq4     (rd_harq4),
      .rd_blocked   (rd_blocked),
      .rd_advance   (rd_advance),
      .cmb_valid    (cmb_valid),
      .cmb_addr     (cmb_addr),
      .cmb_nlines   (cmb_nlines),
      .cmb_combine  (cmb_combine),
      .cmb_harq4    (cmb_harq4),
      .cmb_slot     (cmb_slot),
      .cmb_advance  (cmb_advance),
      .retire       (retire),
      .head_slot    (head_slot),
      .empty        (table_empty)
  );

  // Park decisions, one per block in job order, and the order of the blocks
  // on m_ld
  wire pbit_valid_unused;
  wire pbit_park;
  wire pbit_pop;
  wire lord_valid;
  wire lord_resume;
  wire lord_pop_cmb;
  wire lord_pop_res;
  wire [DECIDE_LEVEL_W-1:0] pbit_level;
  wire [DECIDE_LEVEL_W-1:0] lord_level;

  pud_fifo #(
      .WIDTH(1),
      .DEPTH(DECIDE_DEPTH)
  ) u_pbit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_pbit_valid),
      .s_ready(s_pbit_ready),
      .s_data (s_pbit_park),
      .m_valid(pbit_valid_unused),
      .m_ready(pbit_pop),
      .m_data (pbit_park),
      .level  (pbit_level)
  );

  pud_fifo #(
      .WIDTH(1),
      .DEPTH(DECIDE_DEPTH)
  ) u_lord_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_lord_valid),
      .s_ready(s_lord_ready),
      .s_data (s_lord_resume),
      .m_valid(lord_valid),
      .m_ready(lord_pop_cmb || lord_pop_res),
      .m_data (lord_resume),
      .level  (lord_level)
  );

  // The combine sees its queues' offers from their levels, without the reset
  // term of their valids, and its start has no reset term either, so rst_n
  // stays off the start's wide enables. The queues pop only on their own
  // valid, and every control register that the start steps is reset.
  wire pbit_offer = (pbit_level != {DECIDE_LEVEL_W{1'b0}});
  wire lord_offer = (lord_level != {DECIDE_LEVEL_W{1'b0}});

  wire park_decided = s_pbit_valid && s_pbit_ready && s_pbit_park;
  wire resume_decided = s_lord_valid && s_lord_ready && s_lord_resume;

  wire [ID_COUNT-1:0] slot_busy;
  wire [ID_COUNT-1:0] slot_resume;
  wire alloc;
  wire [ID_W-1:0] cmb_id;
  wire [BURST_W:0] alloc_beats;
  wire alloc_resume;
  wire cmb_restart;
  wire cmb_wrap;
  wire cmb_upper;
  wire ar_busy;
  wire accept;
  wire [ID_W-1:0] accept_id;
  wire share;
  wire res_req;
  wire [ADDR_W-1:0] res_addr;
  wire [BURST_W-1:0] res_beats_minus_one;
  wire [ID_W-1:0] res_id;
  wire res_grant;

  pud_harq_rd #(
      .ADDR_W      (ADDR_W),
      .NLINES_W    (NLINES_W),
      .ID_COUNT    (ID_COUNT),
      .ID_W        (ID_W),
      .BURST_W     (BURST_W),
      .LINE_BYTES_W(LINE_BYTES_W)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .quiesce            (quiesce),
      .rd_valid           (rd_valid),
      .rd_addr            (rd_addr),
      .rd_nlines          (rd_nlines),
      .rd_combine         (rd_combine),
      .rd_harq4           (rd_harq4),
      .rd_blocked         (rd_blocked),
      .rd_advance         (rd_advance),
      .share              (share),
      .res_req            (res_req),
      .res_addr           (res_addr),
      .res_beats_minus_one(res_beats_minus_one),
      .res_id             (res_id),
      .res_grant          (res_grant),
      .slot_busy          (slot_busy),
      .slot_resume        (slot_resume),
      .alloc              (alloc),
      .cmb_id             (cmb_id),
      .alloc_beats        (alloc_beats),
      .alloc_resume       (alloc_resume),
      .cmb_restart        (cmb_restart),
      .cmb_wrap           (cmb_wrap),
      .cmb_upper          (cmb_upper),
      .m_axi_arvalid      (m_axi_harq_arvalid),
      .m_axi_arready      (m_axi_harq_arready),
      .m_axi_arid         (m_axi_harq_arid),
      .m_axi_araddr       (m_axi_harq_araddr),
      .m_axi_arlen        (m_axi_harq_arlen),
      .m_axi_arsize       (m_axi_harq_arsize),
      .m_axi_arburst      (m_axi_harq_arburst),
      .ar_busy            (ar_busy),
      .accept             (accept),
      .accept_id          (accept_id)
  );

  wire [ID_W-1:0] line_id;
  wire [BURST_W-1:0] line_beat;
  wire [ID_W-1:0] ram_id;
  wire [BURST_W-1:0] ram_beat;
  wire line_ready;
  wire line_busy;
  wire line_error;
  wire line_read;
  wire [LINE_W-1:0] line_data;
  wire free;
  wire reads_open;
  wire r_stray;
  wire r_close;
  wire r_error_take;
  wire [ID_W-1:0] r_id;
  wire [ID_W-1:0] str_id;
  wire [BURST_W-1:0] str_beat;
  wire str_busy;
  wire str_ready;
  wire str_free;
  wire res_step;
  wire res_read;
  wire res_last;

  pud_harq_rob #(
      .ID_COUNT(ID_COUNT),
      .ID_W    (ID_W),
      .BURST_W (BURST_W),
      .LINE_W  (LINE_W)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_cmb_id(cmb_id),
      .alloc_res_id(res_id),
      .alloc_beats (alloc_beats),
      .alloc_resume(alloc_resume),
      .accept      (accept),
      .accept_id   (accept_id),
      .m_axi_rvalid(m_axi_harq_rvalid),
      .m_axi_rready(m_axi_harq_rready),
      .m_axi_rid   (m_axi_harq_rid),
      .m_axi_rdata (m_axi_harq_rdata),
      .m_axi_rresp (m_axi_harq_rresp),
      .m_axi_rlast (m_axi_harq_rlast),
      .line_id     (line_id),
      .line_beat   (line_beat),
      .ram_id      (ram_id),
      .ram_beat    (ram_beat),
      .line_ready  (line_ready),
      .line_error  (line_error),
      .line_read   (line_read),
      .line_data   (line_data),
      .free        (free),
      .res_id      (str_id),
      .res_beat    (str_beat),
      .res_read    (res_read),
      .res_ready   (str_ready),
      .res_busy    (str_busy),
      .res_free    (str_free),
      .slot_busy   (slot_busy),
      .slot_resume (slot_resume),
      .line_busy   (line_busy),
      .outstanding (reads_open),
      .r_stray     (r_stray),
      .r_close     (r_close),
      .r_error     (r_error_take),
      .r_id        (r_id)
  );

  // New lines pass a two-entry buffer so that s_cbl_ready does not wait on the
  // reorder buffer lookup. A flop FIFO rather than a skid slice, because its
  // entries load on the push alone and the late combine decision only moves
  // the read pointer.
  wire cbl_valid_unused;
  wire cbl_ready;
  wire [LINE_W-1:0] cbl_data;
  wire cbl_touched;
  wire cbl_last;
  wire [CBL_LEVEL_W-1:0] cbl_level;

  pud_fifo #(
      .WIDTH(LINE_W + 2),
      .DEPTH(CBL_DEPTH)
  ) u_cbl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_cbl_valid),
      .s_ready(s_cbl_ready),
      .s_data ({s_cbl_last, s_cbl_touched, s_cbl_data}),
      .m_valid(cbl_valid_unused),
      .m_ready(cbl_ready),
      .m_data ({cbl_last, cbl_touched, cbl_data}),
      .level  (cbl_level)
  );

  wire cbl_offer = (cbl_level != {CBL_LEVEL_W{1'b0}});

  wire wl_push;
  wire [LINE_W-1:0] wl_data;
  wire [1:0] wl_strobe;
  wire wl_free;
  wire cmd_push;
  wire [ADDR_W-1:0] cmd_addr;
  wire [BURST_W:0] cmd_beats;
  wire cmd_drop;
  wire cmd_block_last;
  wire cmd_error;
  wire cmd_copy;
  wire [SLOTS-1:0] cmd_pins;
  wire cmd_free;
  wire cp_push;
  wire [LINE_W-1:0] cp_data;
  wire cp_free;
  wire cmb_busy;
  wire start;
  wire start_park;
  wire park_copy_start;
  wire ring_full;
  wire [ADDR_W-1:0] ring_addr;
  wire pin_valid;
  wire [`PUD_SLOT_W-1:0] pin_slot;
  wire [ADDR_W-1:0] pin_addr;
  wire [NLINES_W-1:0] pin_nlines;
  wire [ADDR_W-1:0] pin_query_addr;
  wire [`PUD_SLOT_W-1:0] pin_query_slot;
  wire [SLOTS-1:0] pin_mask;
  wire [SLOTS-1:0] pin_active;
  wire ld_room;

  pud_harq_cmb #(
      .ADDR_W      (ADDR_W),
      .NLINES_W    (NLINES_W),
      .ID_W        (ID_W),
      .BURST_W     (BURST_W),
      .LINE_LLRS   (LINE_LLRS),
      .LINE_BYTES_W(LINE_BYTES_W),
      .LD_DEPTH    (LD_DEPTH),
      .WQ_DEPTH    (WQ_DEPTH),
      .CMD_DEPTH   (CMD_DEPTH),
      .CP_DEPTH    (CP_DEPTH),
      .SLOT_W      (`PUD_SLOT_W),
      .SLOTS       (SLOTS)
  ) u_cmb (
      .clk            (clk),
      .rst_n          (rst_n),
      .quiesce        (quiesce),
      .cmb_valid      (cmb_valid),
      .cmb_addr       (cmb_addr),
      .cmb_nlines     (cmb_nlines),
      .cmb_combine    (cmb_combine),
      .cmb_harq4      (cmb_harq4),
      .cmb_slot       (cmb_slot),
      .cmb_advance    (cmb_advance),
      .pbit_valid     (pbit_offer),
      .pbit_park      (pbit_park),
      .pbit_pop       (pbit_pop),
      .lord_valid     (lord_offer),
      .lord_resume    (lord_resume),
      .lord_pop       (lord_pop_cmb),
      .start          (start),
      .start_park     (start_park),
      .park_copy_start(park_copy_start),
      .ring_full      (ring_full),
      .ring_addr      (ring_addr),
      .pin_valid      (pin_valid),
      .pin_slot       (pin_slot),
      .pin_addr       (pin_addr),
      .pin_nlines     (pin_nlines),
      .pin_query_addr (pin_query_addr),
      .pin_query_slot (pin_query_slot),
      .pin_mask       (pin_mask),
      .s_cbl_valid    (cbl_offer),
      .s_cbl_ready    (cbl_ready),
      .s_cbl_data     (cbl_data),
      .s_cbl_touched  (cbl_touched),
      .s_cbl_last     (cbl_last),
      .line_id        (line_id),
      .line_beat      (line_beat),
      .ram_id         (ram_id),
      .ram_beat       (ram_beat),
      .line_ready     (line_ready),
      .line_slot_busy (line_busy),
      .line_error     (line_error),
      .line_read      (line_read),
      .line_data      (line_data),
      .free           (free),
      .id_restart     (cmb_restart),
      .id_wrap        (cmb_wrap),
      .res_step       (res_step),
      .res_read       (res_read),
      .res_last       (res_last),
      .ld_room        (ld_room),
      .m_ld_valid     (m_ld_valid),
      .m_ld_ready     (m_ld_ready),
      .m_ld_data      (m_ld_data),
      .m_ld_last      (m_ld_last),
      .wl_push        (wl_push),
      .wl_data        (wl_data),
      .wl_strobe      (wl_strobe),
      .wl_free        (wl_free),
      .cmd_push       (cmd_push),
      .cmd_addr       (cmd_addr),
      .cmd_beats      (cmd_beats),
      .cmd_drop       (cmd_drop),
      .cmd_block_last (cmd_block_last),
      .cmd_error      (cmd_error),
      .cmd_copy       (cmd_copy),
      .cmd_pins       (cmd_pins),
      .cmd_free       (cmd_free),
      .cp_push        (cp_push),
      .cp_data        (cp_data),
      .cp_free        (cp_free),
      .busy           (cmb_busy)
  );

  wire b_stray;
  wire wr_busy;
  wire wr_pending;

  pud_harq_wr #(
      .ADDR_W      (ADDR_W),
      .ID_W        (ID_W),
      .BURST_W     (BURST_W),
      .LINE_W      (LINE_W),
      .LINE_BYTES_W(LINE_BYTES_W),
      .WQ_DEPTH    (WQ_DEPTH),
      .CMD_DEPTH   (CMD_DEPTH),
      .COMP_DEPTH  (COMP_DEPTH),
      .CP_DEPTH    (CP_DEPTH),
      .SLOTS       (SLOTS)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (quiesce),
      .wl_push       (wl_push),
      .wl_data       (wl_data),
      .wl_strobe     (wl_strobe),
      .wl_free       (wl_free),
      .cmd_push      (cmd_push),
      .cmd_addr      (cmd_addr),
      .cmd_beats     (cmd_beats),
      .cmd_drop      (cmd_drop),
      .cmd_block_last(cmd_block_last),
      .cmd_error     (cmd_error),
      .cmd_copy      (cmd_copy),
      .cmd_pins      (cmd_pins),
      .cmd_free      (cmd_free),
      .cp_push       (cp_push),
      .cp_data       (cp_data),
      .cp_free       (cp_free),
      .pin_active    (pin_active),
      .m_axi_awvalid (m_axi_harq_awvalid),
      .m_axi_awready (m_axi_harq_awready),
      .m_axi_awid    (m_axi_harq_awid),
      .m_axi_awaddr  (m_axi_harq_awaddr),
      .m_axi_awlen   (m_axi_harq_awlen),
      .m_axi_awsize  (m_axi_harq_awsize),
      .m_axi_awburst (m_axi_harq_awburst),
      .m_axi_wvalid  (m_axi_harq_wvalid),
      .m_axi_wready  (m_axi_harq_wready),
      .m_axi_wdata   (m_axi_harq_wdata),
      .m_axi_wstrb   (m_axi_harq_wstrb),
      .m_axi_wlast   (m_axi_harq_wlast),
      .m_axi_bvalid  (m_axi_harq_bvalid),
      .m_axi_bready  (m_axi_harq_bready),
      .m_axi_bid     (m_axi_harq_bid),
      .m_axi_bresp   (m_axi_harq_bresp),
      .retire        (retire),
      .retire_error  (retire_error),
      .r_stray       (r_stray),
      .b_stray       (b_stray),
      .busy          (wr_busy),
      .pending       (wr_pending)
  );

  // Last-block and park flags, in table order; the park flag is known from
  // the block's first combined line
  wire last_ready_unused;
  wire last_valid_unused;
  wire [BLOCK_W:0] last_level_unused;
  wire head_last;
  wire park_ready_unused;
  wire park_valid_unused;
  wire [BLOCK_W:0] park_level_unused;
  wire head_parked;

  pud_fifo #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_last_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_blk_valid && s_blk_ready),
      .s_ready(last_ready_unused),
      .s_data (blk_last),
      .m_valid(last_valid_unused),
      .m_ready(retire),
      .m_data (head_last),
      .level  (last_level_unused)
  );

  pud_fifo #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_park_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start),
      .s_ready(park_ready_unused),
      .s_data (start_park),
      .m_valid(park_valid_unused),
      .m_ready(retire),
      .m_data (head_parked),
      .level  (park_level_unused)
  );

  // Resume reads and the park ring
  wire done_valid;
  wire [`PUD_SLOT_W-1:0] done_slot;
  wire done_harq4;
  wire res_error_valid;
  wire [`PUD_SLOT_W-1:0] res_error_slot;
  wire res_busy;

  pud_harq_resume #(
      .ADDR_W      (ADDR_W),
      .NLINES_W    (NLINES_W),
      .ID_COUNT    (ID_COUNT),
      .ID_W        (ID_W),
      .BURST_W     (BURST_W),
      .LINE_BYTES_W(LINE_BYTES_W),
      .SLOT_W      (`PUD_SLOT_W),
      .DEPTH       (RESUME_DEPTH),
      .TAG_W       ($clog2(RESUME_DEPTH)),
      .RING_W      (`PUD_PARK_BLOCKS_W),
      .RING_STRIDE (`PUD_PARK_STRIDE_BYTES)
  ) u_resume (
      .clk                (clk),
      .rst_n              (rst_n),
      .quiesce            (quiesce),
      .s_rblk_valid       (s_rblk_valid),
      .s_rblk_ready       (s_rblk_ready),
      .s_rblk_addr        (rblk_record[`PUD_HBLK_ADDR]),
      .s_rblk_nlines      (rblk_nlines_full[NLINES_W-1:0]),
      .s_rblk_harq4       (rblk_record[`PUD_HBLK_HARQ4]),
      .s_rblk_slot        (rblk_record[`PUD_HBLK_SLOT]),
      .park_decided       (park_decided),
      .resume_decided     (resume_decided),
      .urgent_pending     (urgent_pending),
      .park_done          (retire && head_parked),
      .park_copy_start    (park_copy_start),
      .park_base          (park_base),
      .park_blocks        (park_blocks),
      .ring_full          (ring_full),
      .ring_addr          (ring_addr),
      .share              (share),
      .res_req            (res_req),
      .res_addr           (res_addr),
      .res_beats_minus_one(res_beats_minus_one),
      .res_id             (res_id),
      .res_grant          (res_grant),
      .slot_busy          (slot_busy),
      .slot_resume        (slot_resume),
      .r_close            (r_close),
      .r_error            (r_error_take),
      .r_id               (r_id),
      .str_id             (str_id),
      .str_beat           (str_beat),
      .str_busy           (str_busy),
      .str_ready          (str_ready),
      .str_free           (str_free),
      .lord_valid         (lord_valid),
      .lord_resume        (lord_resume),
      .lord_pop           (lord_pop_res),
      .ld_room            (ld_room),
      .res_step           (res_step),
      .res_read           (res_read),
      .res_last           (res_last),
      .done_valid         (done_valid),
      .done_slot          (done_slot),
      .done_harq4         (done_harq4),
      .error_valid        (res_error_valid),
      .error_slot         (res_error_slot),
      .busy               (res_busy)
  );

  pud_harq_pin #(
      .ADDR_W      (ADDR_W),
      .NLINES_W    (NLINES_W),
      .SLOT_W      (`PUD_SLOT_W),
      .SLOTS       (SLOTS),
      .LINE_BYTES_W(LINE_BYTES_W),
      .BLOCK_UNITS (`PUD_CB_STRIDE_BYTES / 512)
  ) u_pin (
      .clk          (clk),
      .rst_n        (rst_n),
      .pin_valid    (pin_valid),
      .pin_slot     (pin_slot),
      .pin_addr     (pin_addr),
      .pin_nlines   (pin_nlines),
      .release_valid(done_valid && !done_harq4),
      .release_slot (done_slot),
      .query_addr   (pin_query_addr),
      .query_slot   (pin_query_slot),
      .query_mask   (pin_mask),
      .active       (pin_active)
  );

  // Resume hold
  //
  // A block taken before its pbit may already prefetch on the upper IDs, if
  // the split started after its reads. The scheduler must then send no
  // resumed block until the pbit has come, or the resume read waits for
  // those IDs while the block's lines wait behind the resume on m_ld. The
  // count runs below 0 while pbits lead, and the hold is formed from flops
  // only, one issue ahead, since the scheduler's dispatch reads it in the
  // same cycle.
  localparam OWED_W = BLOCK_W + 3;

  reg [OWED_W-1:0] owed_reg;
  wire blk_take = s_blk_valid && s_blk_ready;
  wire pbit_take = s_pbit_valid && s_pbit_ready;
  wire owed = !owed_reg[OWED_W-1] && (owed_reg != {OWED_W{1'b0}});
  wire [ID_COUNT/2-1:0] upper_combine = slot_busy[ID_COUNT-1:ID_COUNT/2] & ~slot_resume[ID_COUNT-1:ID_COUNT/2];

  // Both takes come through reset-gated handshakes, so they only pick a
  // neighbour formed from the register, kept apart from the adders
  (* keep *) wire [OWED_W-1:0] owed_up = owed_reg + 1'b1;
  (* keep *) wire [OWED_W-1:0] owed_down = owed_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {OWED_W{1'b0}};
    end else begin
      case ({
        blk_take, pbit_take
      })
        2'b10:   owed_reg <= owed_up;
        2'b01:   owed_reg <= owed_down;
        default: owed_reg <= owed_reg;
      endcase
    end
  end

  assign resume_hold = owed && (cmb_upper || (|upper_combine));

  // Error beats
  reg  r_error_reg;
  wire r_error = r_error_reg && !r_stray;
  wire b_error = m_axi_harq_bvalid && m_axi_harq_bready && !b_stray && m_axi_harq_bresp[1];

  always @(posedge clk) begin
    if (!rst_n) r_error_reg <= 1'b0;
    else r_error_reg <= m_axi_harq_rvalid && m_axi_harq_rready && m_axi_harq_rresp[1];
  end

  // Job reports, strays and idle
  reg quiesced_reg;
  reg stray_valid_reg;
  reg [1:0] axi_err_reg;
  reg idle_reg;

  // A block that retires once quiesce has been seen may have lost writes, and
  // only a reset makes the buffer usable again, so its job report has ABORT.
  wire job_abort = quiesced_reg || quiesce;

  pud_harq_jobs #(
      .SLOT_W   (`PUD_SLOT_W),
      .SLOTS    (SLOTS),
      .ERR_W    (`PUD_ERR_W),
      .AXI_BIT  (`PUD_ERR_HARQ_AXI),
      .ABORT_BIT(`PUD_ERR_ABORT)
  ) u_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .retire       (retire),
      .retire_parked(head_parked),
      .retire_last  (head_last),
      .retire_error (retire_error),
      .retire_slot  (head_slot),
      .done_valid   (done_valid),
      .done_slot    (done_slot),
      .error_valid  (res_error_valid),
      .error_slot   (res_error_slot),
      .abort        (job_abort),
      .err_valid    (err_valid),
      .err_slot     (err_slot),
      .err_flags    (err_flags)
  );

  wire axi_quiet = !ar_busy && !reads_open && !wr_busy;
  wire drained = table_empty && !cmb_busy && !wr_pending && !m_ld_valid && !res_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiesced_reg    <= 1'b0;
      stray_valid_reg <= 1'b0;
      axi_err_reg     <= 2'd0;
      idle_reg        <= 1'b0;
    end else begin
      quiesced_reg    <= job_abort;
      stray_valid_reg <= r_stray || b_stray;
      axi_err_reg     <= {1'b0, r_error} + {1'b0, b_error};
      idle_reg        <= axi_quiet && drained;
    end
  end

  assign stray_valid = stray_valid_reg;
  assign axi_err = axi_err_reg;
  assign idle = idle_reg;

  wire unused_ready = ^{
      last_ready_unused, last_valid_unused, park_ready_unused, park_valid_unused, pbit_valid_unused, cbl_valid_unused
  };

endmodule
