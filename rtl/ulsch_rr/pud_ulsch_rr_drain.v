// UL-SCH drain: turns each row of a full transposition half into runs
//
// Every row of a half is one run of consecutive non-filler positions. The
// row starts of a block's first group are chained from K0NF by adding
// EROW mod NF_LEN, and later groups continue from per-row pointers. A run
// that crosses NF_LEN is issued as two operations.
`include "pud_defs.vh"

module pud_ulsch_rr_drain #(
    parameter PARAM_W = 4 + 4 * `PUD_NCB_W + `PUD_NLINES_W,
    parameter HALVES  = 3
) (
    input wire clk,
    input wire rst_n,

    // Job parameters
    input  wire               param_valid,
    output wire               param_ready,
    input  wire [PARAM_W-1:0] param_data,

    // Transposition halves
    input  wire [       HALVES-1:0] half_full,
    input  wire [     HALVES*5-1:0] half_nsym,
    input  wire [       HALVES-1:0] half_block_first,
    input  wire [       HALVES-1:0] half_block_last,
    input  wire [       HALVES-1:0] half_esel,
    input  wire [       HALVES-1:0] half_job_first,
    output wire [              1:0] rd_half,
    output wire [              4:0] rd_mode,
    output wire [              2:0] rd_row,
    input  wire [16*`PUD_LLR_W-1:0] rd_values,
    output wire                     release_valid,
    output wire [              1:0] release_half,

    // Code-block buffer release from the readout
    input wire free_valid,
    input wire free_buffer,

    // Update operations
    output reg                     op_valid_reg,
    output reg                     op_buffer_reg,
    output reg [   `PUD_NCB_W-1:0] op_start_reg,
    output reg [              4:0] op_count_reg,
    output reg [              4:0] op_lane_reg,
    output reg [16*`PUD_LLR_W-1:0] op_values_reg,
    output reg                     op_block_end_reg,
    output reg [`PUD_NLINES_W-1:0] op_nlines_reg,
    output reg [              4:0] op_tail_reg,

    output wire busy
);

  localparam NCB_W = `PUD_NCB_W;

  // Job fields
  wire [3:0] param_qm = param_data[3:0];
  wire [NCB_W-1:0] param_k0nf = param_data[4+:NCB_W];
  wire [NCB_W-1:0] param_nf_len = param_data[4+NCB_W+:NCB_W];
  wire [`PUD_NLINES_W-1:0] param_nlines = param_data[4+2*NCB_W+:`PUD_NLINES_W];
  wire [NCB_W-1:0] param_rem0 = param_data[4+2*NCB_W+`PUD_NLINES_W+:NCB_W];
  wire [NCB_W-1:0] param_rem1 = param_data[4+3*NCB_W+`PUD_NLINES_W+:NCB_W];

  reg [3:0] qm_reg;
  reg [4:0] mode_reg;
  reg [NCB_W-1:0] k0nf_reg;
  reg [NCB_W-1:0] nf_len_reg;
  reg [`PUD_NLINES_W-1:0] nlines_reg;
  reg [NCB_W-1:0] rem0_reg;
  reg [NCB_W-1:0] rem1_reg;
  reg loaded_reg;

  reg [1:0] half_reg;
  reg [HALVES-1:0] half_select_reg;
  reg [2:0] row_reg;
  reg row_first_reg;
  reg row_last_reg;
  reg second_reg;
  reg [4:0] second_count_reg;
  reg [4:0] second_lane_reg;
  reg [NCB_W-1:0] row_start_reg;
  reg [NCB_W-1:0] pointer_reg[0:7];
  reg buffer_reg;
  reg [1:0] buffer_busy_reg;

  // Current half, selected one-hot because nsym and block_first start the
  // pointer update path and an encoded select costs a decode level there
  reg full;
  reg [4:0] nsym;
  reg block_first;
  reg block_last;
  reg esel;
  reg job_first;
  integer half;
  always @* begin
    full = 1'b0;
    nsym = 5'd0;
    block_first = 1'b0;
    block_last = 1'b0;
    esel = 1'b0;
    job_first = 1'b0;
    for (half = 0; half < HALVES; half = half + 1) begin
      full = full | (half_select_reg[half] & half_full[half]);
      nsym = nsym | ({5{half_select_reg[half]}} & half_nsym[half*5+:5]);
      block_first = block_first | (half_select_reg[half] & half_block_first[half]);
      block_last = block_last | (half_select_reg[half] & half_block_last[half]);
      esel = esel | (half_select_reg[half] & half_esel[half]);
      job_first = job_first | (half_select_reg[half] & half_job_first[half]);
    end
  end

  // Run start and its wrap
  wire [NCB_W-1:0] start = !block_first ? pointer_reg[0] : row_first_reg ? k0nf_reg : row_start_reg;
  wire [NCB_W:0] run_end = {1'b0, start} + {{NCB_W - 4{1'b0}}, nsym};
  wire wrap = run_end > {1'b0, nf_len_reg};

  // The wrapped sums are formed from start in parallel with the plain ones,
  // with the NF_LEN subtraction moved ahead of the start mux, to keep one
  // adder between the half select and the pointer registers
  wire [NCB_W+1:0] nsym_less_len = {{NCB_W - 3{1'b0}}, nsym} - {2'b00, nf_len_reg};
  wire [NCB_W+1:0] run_over = {2'b00, start} + nsym_less_len;
  wire [NCB_W-1:0] next_pointer = run_over[NCB_W+1] ? run_end[NCB_W-1:0] : run_over[NCB_W-1:0];
  wire [4:0] first_count = nf_len_reg[4:0] - start[4:0];
  wire [NCB_W-1:0] row_step = esel ? rem1_reg : rem0_reg;
  wire [NCB_W-1:0] next_start_sum = start + row_step;
  wire [NCB_W+1:0] step_less_len = {2'b00, row_step} - {2'b00, nf_len_reg};
  wire [NCB_W+1:0] step_over = {2'b00, start} + step_less_len;
  wire [NCB_W-1:0] next_start = step_over[NCB_W+1] ? next_start_sum : step_over[NCB_W-1:0];

  wire [7:0] insert = {
    mode_reg[4], 1'b0, mode_reg[3], 1'b0, mode_reg[2], 1'b0, mode_reg[1], mode_reg[0]
  };

  wire load = full && job_first && !loaded_reg && param_valid;
  wire ready = full && (loaded_reg || !job_first);
  wire claim = block_first && row_first_reg && !second_reg;
  wire issue = ready && (!claim || !buffer_busy_reg[buffer_reg]);

  // Row position flags are kept in registers because row_reg fans out to the row read
  wire last_row = row_last_reg;
  wire [2:0] row_next = last_row ? 3'd0 : row_reg + 3'd1;
  wire row_done = issue && (second_reg || !wrap);
  wire half_done = row_done && last_row;

  assign param_ready = rst_n && load;
  assign rd_half = half_reg;
  assign rd_mode = mode_reg;
  assign rd_row = row_reg;
  assign release_valid = half_done;
  assign release_half = half_reg;
  assign busy = (|buffer_busy_reg) || op_valid_reg;

  integer row;
  always @(posedge clk) begin
    if (!rst_n) begin
      qm_reg <= 4'd0;
      mode_reg <= 5'd0;
      k0nf_reg <= {NCB_W{1'b0}};
      nf_len_reg <= {NCB_W{1'b0}};
      nlines_reg <= {`PUD_NLINES_W{1'b0}};
      rem0_reg <= {NCB_W{1'b0}};
      rem1_reg <= {NCB_W{1'b0}};
      loaded_reg <= 1'b0;
      half_reg <= 2'd0;
      half_select_reg <= {{(HALVES - 1) {1'b0}}, 1'b1};
      row_reg <= 3'd0;
      row_first_reg <= 1'b1;
      row_last_reg <= 1'b0;
      second_reg <= 1'b0;
      second_count_reg <= 5'd0;
      second_lane_reg <= 5'd0;
      row_start_reg <= {NCB_W{1'b0}};
      for (row = 0; row < 8; row = row + 1) pointer_reg[row] <= {NCB_W{1'b0}};
      buffer_reg <= 1'b0;
      buffer_busy_reg <= 2'b00;
      op_valid_reg <= 1'b0;
      op_buffer_reg <= 1'b0;
      op_start_reg <= {NCB_W{1'b0}};
      op_count_reg <= 5'd0;
      op_lane_reg <= 5'd0;
      op_block_end_reg <= 1'b0;
      op_nlines_reg <= {`PUD_NLINES_W{1'b0}};
      op_tail_reg <= 5'd0;
    end else begin
      if (free_valid) buffer_busy_reg[free_buffer] <= 1'b0;

      if (load) begin
        qm_reg <= param_qm;
        mode_reg <= {
          param_qm == 4'd8, param_qm == 4'd6, param_qm == 4'd4, param_qm == 4'd2, param_qm == 4'd1
        };
        k0nf_reg <= param_k0nf;
        nf_len_reg <= param_nf_len;
        nlines_reg <= param_nlines;
        rem0_reg <= param_rem0;
        rem1_reg <= param_rem1;
        loaded_reg <= 1'b1;
        row_last_reg <= param_qm == 4'd1;
      end

      op_valid_reg <= issue;
      if (issue) begin
        op_buffer_reg <= buffer_reg;
        op_nlines_reg <= nlines_reg;
        op_tail_reg <= nf_len_reg[4:0];
        op_block_end_reg <= half_done && block_last;
        if (claim) buffer_busy_reg[buffer_reg] <= 1'b1;

        // Second part restarts at position 0
        if (second_reg) begin
          op_start_reg <= {NCB_W{1'b0}};
          op_count_reg <= second_count_reg;
          op_lane_reg  <= second_lane_reg;
          second_reg   <= 1'b0;
        end else begin
          op_start_reg <= start;
          op_count_reg <= wrap ? first_count : nsym;
          op_lane_reg  <= start[4:0];
          // The row pointers rotate, so the current row's is always in entry 0
          for (row = 0; row < 7; row = row + 1) begin
            pointer_reg[row] <= insert[row] ? next_pointer : pointer_reg[row+1];
          end
          pointer_reg[7] <= next_pointer;
          if (block_first) row_start_reg <= next_start;
          if (wrap) begin
            second_reg <= 1'b1;
            second_count_reg <= nsym - first_count;
            second_lane_reg <= 5'd0 - first_count;
          end
        end

        if (row_done) begin
          row_reg <= row_next;
          row_first_reg <= last_row;
          row_last_reg <= {1'b0, row_next} == qm_reg - 4'd1;
        end
        if (half_done) begin
          half_reg <= (half_reg == HALVES - 1) ? 2'd0 : half_reg + 2'd1;
          half_select_reg <= {half_select_reg[HALVES-2:0], half_select_reg[HALVES-1]};
          loaded_reg <= 1'b0;
          if (block_last) buffer_reg <= ~buffer_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) op_values_reg <= rd_values;
  end

endmodule
