// Symbol records read back from the slot's plan, one per symbol
`include "pud_defs.vh"

module pud_fe_srec_out #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [`PUD_SLOT_W-1:0] s_slot,
    input  wire [            3:0] s_nsym,

    output wire                   plan_rd_en,
    output wire [`PUD_SLOT_W+3:0] plan_rd_addr,
    input  wire [`PUD_SREC_W-1:0] plan_rd_data,

    output wire                   m_srec_valid,
    input  wire                   m_srec_ready,
    output wire [`PUD_SREC_W-1:0] m_srec_data,

    output wire idle
);

  localparam JOB_W = `PUD_SLOT_W + 4;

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
      .s_data ({s_slot, s_nsym}),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_data),
      .level  (job_level)
  );

  wire [`PUD_SLOT_W-1:0] job_slot = job_data[JOB_W-1:4];
  wire [            3:0] job_nsym = job_data[3:0];

  // Reads are issued only with room for their data, so the RAM never stalls
  reg                    pending_reg;
  reg  [            3:0] symbol_reg;
  wire [            1:0] out_level;
  wire                   unused_out_ready;
  wire                   issue = job_valid && ({1'b0, out_level} + {2'b00, pending_reg} < 3'd2);
  wire                   last_symbol = symbol_reg == job_nsym - 4'd1;

  assign job_ready = issue && last_symbol;
  assign plan_rd_en = issue;
  assign plan_rd_addr = {job_slot, symbol_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      symbol_reg  <= 4'd0;
    end else begin
      pending_reg <= issue;
      if (issue) symbol_reg <= last_symbol ? 4'd0 : symbol_reg + 4'd1;
    end
  end

  pud_fifo #(
      .WIDTH(`PUD_SREC_W),
      .DEPTH(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pending_reg),
      .s_ready(unused_out_ready),
      .s_data (plan_rd_data),
      .m_valid(m_srec_valid),
      .m_ready(m_srec_ready),
      .m_data (m_srec_data),
      .level  (out_level)
  );

  assign idle = !pending_reg && (out_level == 2'd0) && (job_level == 0);

endmodule
