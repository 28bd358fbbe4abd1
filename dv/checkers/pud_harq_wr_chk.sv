// HARQ write issue: held work and the pending flag
//
// The writer has no ready on its line and command inputs, so the combine
// keeps credits for both queues. We count what went in and what was freed,
// and check the counts against the queue depths. While a command or a line
// of a burst whose command has come is held, busy or pending must be
// asserted, because the unit's idle term reads only those two. Lines ahead
// of their command are the combine's to report.
module pud_harq_wr_chk #(
    parameter BURST_W   = 4,
    parameter WQ_DEPTH  = 40,
    parameter CMD_DEPTH = 4,
    parameter CP_DEPTH  = 32
) (
    input wire clk,
    input wire rst_n,
    input wire wl_push,
    input wire wl_free,
    input wire cmd_push,
    input wire [BURST_W:0] cmd_beats,
    input wire cmd_copy,
    input wire cmd_free,
    input wire cp_push,
    input wire cp_free,
    input wire pinned,
    input wire busy,
    input wire pending,
    // Queue heads, for the cover points only
    input wire cmd_valid,
    input wire wq_valid,
    input wire comp_valid
);

  localparam COUNT_W = 8;

  reg [COUNT_W-1:0] lines_held_reg;
  reg [COUNT_W-1:0] commands_held_reg;
  reg [COUNT_W-1:0] burst_lines_reg;
  reg [COUNT_W-1:0] copies_held_reg;
  reg [COUNT_W-1:0] copy_lines_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lines_held_reg    <= {COUNT_W{1'b0}};
      commands_held_reg <= {COUNT_W{1'b0}};
      burst_lines_reg   <= {COUNT_W{1'b0}};
      copies_held_reg   <= {COUNT_W{1'b0}};
      copy_lines_reg    <= {COUNT_W{1'b0}};
    end else begin
      lines_held_reg    <= lines_held_reg + wl_push - wl_free;
      commands_held_reg <= commands_held_reg + cmd_push - cmd_free;
      burst_lines_reg   <= burst_lines_reg + ((cmd_push && !cmd_copy) ? cmd_beats : 0) - wl_free;
      copies_held_reg   <= copies_held_reg + cp_push - cp_free;
      copy_lines_reg    <= copy_lines_reg + ((cmd_push && cmd_copy) ? cmd_beats : 0) - cp_free;
    end
  end

  wire holds_work = (burst_lines_reg != {COUNT_W{1'b0}}) || (commands_held_reg != {COUNT_W{1'b0}}) ||
      (copy_lines_reg != {COUNT_W{1'b0}});

  // Park ring copies have a queue and credits of their own
  a_copy_credit :
  assert property (@(posedge clk) disable iff (!rst_n) copies_held_reg <= CP_DEPTH)
  else $error("harq write: %0d copy lines held, queue depth %0d", copies_held_reg, CP_DEPTH);

  a_copy_freed_held :
  assert property (@(posedge clk) disable iff (!rst_n) cp_free |-> copy_lines_reg != 0)
  else $error("harq write: a copy line freed ahead of its burst command");

  c_pin_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && pinned);

  a_line_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lines_held_reg <= WQ_DEPTH)
  else $error("harq write: %0d lines held, queue depth %0d", lines_held_reg, WQ_DEPTH);

  a_command_credit :
  assert property (@(posedge clk) disable iff (!rst_n) commands_held_reg <= CMD_DEPTH)
  else $error("harq write: %0d commands held, queue depth %0d", commands_held_reg, CMD_DEPTH);

  a_line_freed_held :
  assert property (@(posedge clk) disable iff (!rst_n) wl_free |-> burst_lines_reg != 0)
  else $error("harq write: a line freed ahead of its burst command");

  a_command_freed_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_free |-> commands_held_reg != 0)
  else $error("harq write: a command freed that was never pushed");

  a_not_idle_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) holds_work |-> busy || pending)
  else $error("harq write: %0d burst lines and %0d commands held without busy or pending",
               burst_lines_reg, commands_held_reg);

  c_command_waits_for_line :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && !wq_valid && !comp_valid);

  c_lines_wait_for_command :
  cover property (@(posedge clk) disable iff (!rst_n) wq_valid && !cmd_valid && !comp_valid);

endmodule
