// UL-SCH rate recovery
//
// We undo the Qm-row bit interleave with a three-half transposition buffer and
// accumulate every row run into the non-filler circular buffer of its code
// block. Two code-block buffers alternate, so one is read out to the HARQ
// manager while the next block fills the other. The job setup only forms
// EROW mod NF_LEN for both block lengths, with a serial remainder.
`include "pud_defs.vh"

// The FIFO status outputs that we do not need are left open.
// verilator lint_off PINCONNECTEMPTY

module pud_ulsch_rr #(
    parameter LLR_LANES = `PUD_LLR_LANES,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // Job records
    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The slot field is for the other consumers of the record.
    input  wire [`PUD_LJOB_W-1:0] s_job_data,
    // verilator lint_on UNUSEDSIGNAL

    // UL-SCH LLRs from the demultiplexer
    input  wire                            s_llr_valid,
    output wire                            s_llr_ready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_llr_data,
    input  wire [               CNT_W-1:0] s_llr_cnt,
    // verilator lint_off UNUSEDSIGNAL
    // The job ends by its LLR count; the bound checker holds last against it.
    input  wire                            s_llr_last,
    // verilator lint_on UNUSEDSIGNAL

    // Code-block lines to the HARQ manager
    output wire                   m_cbl_valid,
    input  wire                   m_cbl_ready,
    output wire [`PUD_LINE_W-1:0] m_cbl_data,
    output wire                   m_cbl_touched,
    output wire                   m_cbl_last,

    // verilator lint_off UNUSEDSIGNAL
    // Quiesce leaves the data path alone; every started job is completed.
    input  wire quiesce,
    // verilator lint_on UNUSEDSIGNAL
    output wire idle
);

  localparam NCB_W = `PUD_NCB_W;
  localparam EROW_W = 18;
  localparam REM_W = NCB_W + 1;
  localparam STEP_W = 5;
  localparam JOB_W = 12 + 2 * `PUD_C_W + 2 * `PUD_E_W;
  localparam PARAM_W = 4 + 4 * NCB_W + `PUD_NLINES_W;
  localparam HALVES = 3;

  // Job setup
  reg setup_busy_reg;
  reg setup_done_reg;
  reg [STEP_W-1:0] step_reg;
  reg [3:0] qm_reg;
  reg [`PUD_C_W-1:0] c_reg;
  reg [`PUD_E_W-1:0] e0_reg;
  reg [`PUD_E_W-1:0] e1_reg;
  reg [`PUD_C_W-1:0] ce0_reg;
  reg [3:0] erow0_low_reg;
  reg [3:0] erow1_low_reg;
  reg [NCB_W-1:0] k0nf_reg;
  reg [NCB_W-1:0] nf_len_reg;
  reg [`PUD_NLINES_W-1:0] nlines_reg;
  reg [EROW_W-1:0] dividend0_reg;
  reg [EROW_W-1:0] dividend1_reg;
  reg [NCB_W-1:0] rem0_reg;
  reg [NCB_W-1:0] rem1_reg;

  wire [EROW_W-1:0] job_erow0 = s_job_data[`PUD_LJOB_EROW0];
  wire [EROW_W-1:0] job_erow1 = s_job_data[`PUD_LJOB_EROW1];
  wire [REM_W-1:0] shift0 = {rem0_reg, dividend0_reg[EROW_W-1]};
  wire [REM_W-1:0] shift1 = {rem1_reg, dividend1_reg[EROW_W-1]};
  wire [REM_W-1:0] divisor = {1'b0, nf_len_reg};
  wire [NCB_W-1:0] step0 = (shift0 >= divisor) ? shift0[NCB_W-1:0] - nf_len_reg : shift0[NCB_W-1:0];
  wire [NCB_W-1:0] step1 = (shift1 >= divisor) ? shift1[NCB_W-1:0] - nf_len_reg : shift1[NCB_W-1:0];

  wire job_fifo_ready;
  wire param_fifo_ready;
  wire push = setup_done_reg && job_fifo_ready && param_fifo_ready;

  assign s_job_ready = rst_n && !setup_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_busy_reg <= 1'b0;
      setup_done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      qm_reg <= 4'd0;
      c_reg <= {`PUD_C_W{1'b0}};
      e0_reg <= {`PUD_E_W{1'b0}};
      e1_reg <= {`PUD_E_W{1'b0}};
      ce0_reg <= {`PUD_C_W{1'b0}};
      erow0_low_reg <= 4'd0;
      erow1_low_reg <= 4'd0;
      k0nf_reg <= {NCB_W{1'b0}};
      nf_len_reg <= {NCB_W{1'b0}};
      nlines_reg <= {`PUD_NLINES_W{1'b0}};
      dividend0_reg <= {EROW_W{1'b0}};
      dividend1_reg <= {EROW_W{1'b0}};
      rem0_reg <= {NCB_W{1'b0}};
      rem1_reg <= {NCB_W{1'b0}};
    end else begin
      if (s_job_valid && s_job_ready) begin
        setup_busy_reg <= 1'b1;
        setup_done_reg <= 1'b0;
        step_reg <= EROW_W[STEP_W-1:0];
        qm_reg <= s_job_data[`PUD_LJOB_QM];
        c_reg <= s_job_data[`PUD_LJOB_C];
        e0_reg <= s_job_data[`PUD_LJOB_E0];
        e1_reg <= s_job_data[`PUD_LJOB_E1];
        ce0_reg <= s_job_data[`PUD_LJOB_C_E0];
        erow0_low_reg <= job_erow0[3:0];
        erow1_low_reg <= job_erow1[3:0];
        k0nf_reg <= s_job_data[`PUD_LJOB_K0NF];
        nf_len_reg <= s_job_data[`PUD_LJOB_NF_LEN];
        nlines_reg <= s_job_data[`PUD_LJOB_NLINES];
        dividend0_reg <= job_erow0;
        dividend1_reg <= job_erow1;
        rem0_reg <= {NCB_W{1'b0}};
        rem1_reg <= {NCB_W{1'b0}};
      end else if (setup_busy_reg && !setup_done_reg) begin
        // One restoring division step per cycle
        rem0_reg <= step0;
        rem1_reg <= step1;
        dividend0_reg <= {dividend0_reg[EROW_W-2:0], 1'b0};
        dividend1_reg <= {dividend1_reg[EROW_W-2:0], 1'b0};
        step_reg <= step_reg - 1'b1;
        if (step_reg == 1) setup_done_reg <= 1'b1;
      end else if (push) begin
        setup_busy_reg <= 1'b0;
        setup_done_reg <= 1'b0;
      end
    end
  end

  // Parameter queues for the intake and the drain
  wire [JOB_W-1:0] job_word = {
    erow1_low_reg, erow0_low_reg, ce0_reg, e1_reg, e0_reg, c_reg, qm_reg
  };
  wire [PARAM_W-1:0] param_word = {rem1_reg, rem0_reg, nlines_reg, nf_len_reg, k0nf_reg, qm_reg};

  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job_data;
  wire param_valid;
  wire param_ready;
  wire [PARAM_W-1:0] param_data;

  pud_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(job_fifo_ready),
      .s_data (job_word),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_data),
      .level  ()
  );

  pud_fifo #(
      .WIDTH(PARAM_W),
      .DEPTH(2)
  ) u_param_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(param_fifo_ready),
      .s_data (param_word),
      .m_valid(param_valid),
      .m_ready(param_ready),
      .m_data (param_data),
      .level  ()
  );

  // Input register slice
  localparam GROUP_W = LLR_LANES * `PUD_LLR_W + CNT_W;

  wire                            skid_ready;
  wire                            group_valid;
  wire                            group_ready;
  wire [LLR_LANES*`PUD_LLR_W-1:0] group_data;
  wire [               CNT_W-1:0] group_cnt;

  pud_skid #(
      .WIDTH(GROUP_W)
  ) u_llr_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_llr_valid),
      .s_ready(skid_ready),
      .s_data ({s_llr_data, s_llr_cnt}),
      .m_valid(group_valid),
      .m_ready(group_ready),
      .m_data ({group_data, group_cnt})
  );

  assign s_llr_ready = rst_n && skid_ready;

  // Intake and transposition
  wire [       HALVES-1:0] half_full;
  wire [     HALVES*5-1:0] half_nsym;
  wire [       HALVES-1:0] half_block_first;
  wire [       HALVES-1:0] half_block_last;
  wire [       HALVES-1:0] half_esel;
  wire [       HALVES-1:0] half_job_first;
  wire [              1:0] rd_half;
  wire [              4:0] rd_mode;
  wire [              2:0] rd_row;
  wire [16*`PUD_LLR_W-1:0] rd_values;
  wire                     release_valid;
  wire [              1:0] release_half;
  wire                     tbuf_busy;

  pud_ulsch_rr_tbuf #(
      .LLR_LANES(LLR_LANES),
      .CNT_W    (CNT_W),
      .JOB_W    (JOB_W),
      .HALVES   (HALVES)
  ) u_tbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_data        (job_data),
      .s_llr_valid     (group_valid),
      .s_llr_ready     (group_ready),
      .s_llr_data      (group_data),
      .s_llr_cnt       (group_cnt),
      .half_full       (half_full),
      .half_nsym       (half_nsym),
      .half_block_first(half_block_first),
      .half_block_last (half_block_last),
      .half_esel       (half_esel),
      .half_job_first  (half_job_first),
      .rd_half         (rd_half),
      .rd_mode         (rd_mode),
      .rd_row          (rd_row),
      .rd_values       (rd_values),
      .release_valid   (release_valid),
      .release_half    (release_half),
      .busy            (tbuf_busy)
  );

  // Row runs
  wire                     op_valid;
  wire                     op_buffer;
  wire [        NCB_W-1:0] op_start;
  wire [              4:0] op_count;
  wire [              4:0] op_lane;
  wire [16*`PUD_LLR_W-1:0] op_values;
  wire                     op_block_end;
  wire [`PUD_NLINES_W-1:0] op_nlines;
  wire [              4:0] op_tail;
  wire                     free_valid;
  wire                     free_buffer;
  wire                     drain_busy;

  pud_ulsch_rr_drain #(
      .PARAM_W(PARAM_W),
      .HALVES (HALVES)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .param_valid     (param_valid),
      .param_ready     (param_ready),
      .param_data      (param_data),
      .half_full       (half_full),
      .half_nsym       (half_nsym),
      .half_block_first(half_block_first),
      .half_block_last (half_block_last),
      .half_esel       (half_esel),
      .half_job_first  (half_job_first),
      .rd_half         (rd_half),
      .rd_mode         (rd_mode),
      .rd_row          (rd_row),
      .rd_values       (rd_values),
      .release_valid   (release_valid),
      .release_half    (release_half),
      .free_valid      (free_valid),
      .free_buffer     (free_buffer),
      .op_valid_reg    (op_valid),
      .op_buffer_reg   (op_buffer),
      .op_start_reg    (op_start),
      .op_count_reg    (op_count),
      .op_lane_reg     (op_lane),
      .op_values_reg   (op_values),
      .op_block_end_reg(op_block_end),
      .op_nlines_reg   (op_nlines),
      .op_tail_reg     (op_tail),
      .busy            (drain_busy)
  );

  // Accumulation and readout
  wire cbuf_busy;

  pud_ulsch_rr_cbuf u_cbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_valid),
      .op_buffer      (op_buffer),
      .op_start       (op_start),
      .op_count       (op_count),
      .op_lane        (op_lane),
      .op_values      (op_values),
      .op_block_end   (op_block_end),
      .op_nlines      (op_nlines),
      .op_tail        (op_tail),
      .m_cbl_valid    (m_cbl_valid),
      .m_cbl_ready    (m_cbl_ready),
      .m_cbl_data     (m_cbl_data),
      .m_cbl_touched  (m_cbl_touched),
      .m_cbl_last     (m_cbl_last),
      .free_valid_reg (free_valid),
      .free_buffer_reg(free_buffer),
      .busy           (cbuf_busy)
  );

  assign idle = !group_valid && !setup_busy_reg && !job_valid && !param_valid && !tbuf_busy && !drain_busy &&
      !cbuf_busy;

endmodule

// verilator lint_on PINCONNECTEMPTY
