// HARQ block records, one per code block, expanded from a job queue
`include "pud_defs.vh"

module pud_fe_hblk_out #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [  `PUD_SLOT_W-1:0] s_slot,
    input  wire [     `PUD_C_W-1:0] s_blocks,
    input  wire [  `PUD_ADDR_W-1:0] s_addr,
    input  wire [`PUD_NLINES_W-1:0] s_nlines,
    input  wire                     s_combine,
    input  wire                     s_harq4,

    output wire                   m_hblk_valid,
    input  wire                   m_hblk_ready,
    output wire [`PUD_HBLK_W-1:0] m_hblk_data,

    output wire idle
);

  localparam JOB_W = `PUD_SLOT_W + `PUD_C_W + `PUD_ADDR_W + `PUD_NLINES_W + 2;
  localparam [`PUD_ADDR_W-1:0] CB_STRIDE = `PUD_CB_STRIDE_BYTES;
  localparam [`PUD_ADDR_W-1:0] CB_STRIDE4 = `PUD_CB_STRIDE4_BYTES;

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
      .s_data ({s_slot, s_blocks, s_addr, s_nlines, s_combine, s_harq4}),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_data),
      .level  (job_level)
  );

  wire [  `PUD_SLOT_W-1:0] job_slot;
  wire [     `PUD_C_W-1:0] job_blocks;
  wire [  `PUD_ADDR_W-1:0] job_addr;
  wire [`PUD_NLINES_W-1:0] job_nlines;
  wire                     job_combine;
  wire                     job_harq4;

  assign {job_slot, job_blocks, job_addr, job_nlines, job_combine, job_harq4} = job_data;

  reg                    out_valid_reg;
  reg  [`PUD_HBLK_W-1:0] out_data_reg;
  reg  [   `PUD_C_W-1:0] block_reg;
  reg                    first_block_reg;
  reg  [`PUD_ADDR_W-1:0] next_addr_reg;

  wire                   load = job_valid && (!out_valid_reg || m_hblk_ready);
  wire                   last_block = block_reg == job_blocks - 1'b1;
  wire [`PUD_ADDR_W-1:0] block_addr = first_block_reg ? job_addr : next_addr_reg;

  // Both sums are formed before the select, which keeps the block count off the adder
  wire [`PUD_ADDR_W-1:0] stride = job_harq4 ? CB_STRIDE4 : CB_STRIDE;
  wire [`PUD_ADDR_W-1:0] first_next_addr = job_addr + stride;
  wire [`PUD_ADDR_W-1:0] later_next_addr = next_addr_reg + stride;

  assign job_ready = load && last_block;

  reg [`PUD_HBLK_W-1:0] record;
  always @(*) begin
    record                    = {`PUD_HBLK_W{1'b0}};
    record[`PUD_HBLK_SLOT]    = job_slot;
    record[`PUD_HBLK_CB]      = block_reg;
    record[`PUD_HBLK_ADDR]    = block_addr;
    record[`PUD_HBLK_NLINES]  = job_nlines;
    record[`PUD_HBLK_COMBINE] = job_combine;
    record[`PUD_HBLK_LAST_CB] = last_block;
    record[`PUD_HBLK_HARQ4]   = job_harq4;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      block_reg       <= {`PUD_C_W{1'b0}};
      first_block_reg <= 1'b1;
    end else begin
      if (load) begin
        out_valid_reg   <= 1'b1;
        block_reg       <= last_block ? {`PUD_C_W{1'b0}} : block_reg + 1'b1;
        // The count also returns to zero when it wraps past all ones
        first_block_reg <= last_block || (&block_reg);
      end else if (m_hblk_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg  <= record;
      next_addr_reg <= first_block_reg ? first_next_addr : later_next_addr;
    end
  end

  assign m_hblk_valid = rst_n && out_valid_reg;
  assign m_hblk_data = out_data_reg;
  assign idle = !out_valid_reg && (job_level == 0);

endmodule
