// Scheduler commands, one per code block, expanded from a job queue
`include "pud_defs.vh"

module pud_fe_ecmd_out #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [`PUD_XCMD_W-1:0] s_template,
    input  wire [`PUD_ROWS_W-1:0] s_rows0,
    input  wire [`PUD_ROWS_W-1:0] s_rows1,
    input  wire [   `PUD_C_W-1:0] s_c_e0,

    output wire                   m_ecmd_valid,
    input  wire                   m_ecmd_ready,
    output wire [`PUD_XCMD_W-1:0] m_ecmd_data,

    output wire idle
);

  localparam JOB_W = `PUD_XCMD_W + 2 * `PUD_ROWS_W + `PUD_C_W;

  wire                       job_valid;
  wire                       job_ready;
  wire [          JOB_W-1:0] job_data;
  wire [$clog2(DEPTH+1)-1:0] job_level;

  pud_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data ({s_template, s_rows0, s_rows1, s_c_e0}),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_data),
      .level  (job_level)
  );

  wire [`PUD_XCMD_W-1:0] job_template;
  wire [`PUD_ROWS_W-1:0] job_rows0;
  wire [`PUD_ROWS_W-1:0] job_rows1;
  wire [   `PUD_C_W-1:0] job_c_e0;

  assign {job_template, job_rows0, job_rows1, job_c_e0} = job_data;

  wire [   `PUD_C_W-1:0] job_blocks = job_template[`PUD_ECMD_C];

  localparam GROUPS = 10;
  localparam GROUP_W = (`PUD_XCMD_W + GROUPS - 1) / GROUPS;

  reg                    out_valid_reg;
  reg  [`PUD_XCMD_W-1:0] out_data_reg;
  reg  [   `PUD_C_W-1:0] block_reg;

  wire                   load = job_valid && (!out_valid_reg || m_ecmd_ready);

  // The scheduler's ready comes late, so the output register loads in groups,
  // each enabled from its own copy of the valid flag, to split the fan-out
  (* keep *) reg [GROUPS-1:0] group_valid_reg;
  wire [GROUPS-1:0] group_load = {GROUPS{job_valid}} & (~group_valid_reg | {GROUPS{m_ecmd_ready}});
  wire                   last_block = block_reg == job_blocks - 1'b1;

  wire [`PUD_ROWS_W-1:0] block_rows = (block_reg < job_c_e0) ? job_rows0 : job_rows1;

  assign job_ready = load && last_block;

  // Iteration length of the block's own row count
  wire [`PUD_T_ITER_W-1:0] block_t_iter;

  pud_fe_iter_rom u_iter_rom (
      .bg    (job_template[`PUD_ECMD_BG]),
      .rows  (block_rows),
      .t_iter(block_t_iter)
  );

  reg [`PUD_XCMD_W-1:0] record;
  always @(*) begin
    record                   = job_template;
    record[`PUD_ECMD_CB]     = block_reg;
    record[`PUD_ECMD_ROWS]   = block_rows;
    record[`PUD_ECMD_T_ITER] = block_t_iter;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      group_valid_reg <= {GROUPS{1'b0}};
      block_reg       <= {`PUD_C_W{1'b0}};
    end else begin
      if (load) begin
        out_valid_reg   <= 1'b1;
        group_valid_reg <= {GROUPS{1'b1}};
        block_reg       <= last_block ? {`PUD_C_W{1'b0}} : block_reg + 1'b1;
      end else if (m_ecmd_ready) begin
        out_valid_reg   <= 1'b0;
        group_valid_reg <= {GROUPS{1'b0}};
      end
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_out
      localparam LOW = group * GROUP_W;
      localparam HIGH = (LOW + GROUP_W > `PUD_XCMD_W) ? `PUD_XCMD_W - 1 : LOW + GROUP_W - 1;

      always @(posedge clk) begin
        if (group_load[group]) out_data_reg[HIGH:LOW] <= record[HIGH:LOW];
      end
    end
  endgenerate

  assign m_ecmd_valid = rst_n && out_valid_reg;
  assign m_ecmd_data = out_data_reg;
  assign idle = !out_valid_reg && (job_level == 0);

endmodule
