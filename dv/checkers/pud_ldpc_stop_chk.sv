// Stop decision of the engine, seen at the stop unit
//
// We follow the iterations that the write stream ends and the syndrome window
// of each parity, as the formal harness of the stop unit does. A block must
// stop exactly Kb + 7 cycles after the end of an iteration and never between,
// must stop at the decision of iteration ITER_LIMIT - 1, and must stop with
// the syndrome code whenever that iteration was clean and ES_SYN is set. The
// checker also asserts the orders that the proof takes as given, so every
// simulation checks them.
`include "pud_defs.vh"

module pud_ldpc_stop_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       load_done,
    input wire [4:0] kb,
    input wire [5:0] iter_limit,
    input wire [5:0] iter_cap,
    input wire       backstop,
    input wire [5:0] min_iter,
    input wire [31:0] time_now,
    input wire [31:0] backstop_time,
    input wire       es_syn,
    input wire       es_crc,
    input wire [1:0] window_opening,
    input wire       r5_layer_done,
    input wire       r5_par,
    input wire       parity_fail,
    input wire       s1_valid,
    input wire       s1_flipped,
    input wire       s1_iter_end,
    input wire [5:0] s1_iter,
    input wire       close_valid,
    input wire       close_par,
    input wire       crc_pass,
    input wire       crc_busy,
    input wire       stop,
    input wire [1:0] stop_code,
    input wire [5:0] stop_iters
);

  // Iterations of the block in flight
  reg busy_reg;
  reg [6:0] opened_reg;
  reg [6:0] ended_reg;

  wire [1:0] open_par = {opened_reg[0], !opened_reg[0]};
  wire iter_end = s1_valid && s1_iter_end;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      busy_reg <= 1'b0;
    end else if (load_done) begin
      busy_reg <= 1'b1;
    end
    if (!rst_n || stop || load_done) begin
      opened_reg <= 7'd0;
      ended_reg  <= 7'd0;
    end else begin
      if (window_opening != 2'b00) opened_reg <= opened_reg + 7'd1;
      if (iter_end) ended_reg <= ended_reg + 7'd1;
    end
  end

  // Reference syndrome windows
  reg [1:0] window_reg;
  reg [1:0] member_reg;
  reg [1:0] dirty_reg;

  always @(posedge clk) begin
    member_reg <= window_reg | window_opening;
    if (!rst_n || stop || load_done) begin
      window_reg <= 2'b00;
      dirty_reg  <= 2'b00;
    end else begin
      if (close_valid) window_reg[close_par] <= 1'b0;
      if (s1_valid && s1_flipped) dirty_reg <= dirty_reg | member_reg;
      if (r5_layer_done && parity_fail) dirty_reg[r5_par] <= 1'b1;
      if (window_opening[0]) begin
        window_reg[0] <= 1'b1;
        dirty_reg[0]  <= 1'b0;
      end
      if (window_opening[1]) begin
        window_reg[1] <= 1'b1;
        dirty_reg[1]  <= 1'b0;
      end
    end
  end

  // Decision points, Kb + 7 cycles after each iteration end
  reg decide_wait_reg;
  reg [5:0] decide_count_reg;
  reg [5:0] decide_iter_reg;
  reg decide_clean_reg;

  wire due = decide_wait_reg && (decide_count_reg == {1'b0, kb} + 6'd6);
  wire last_iter = (decide_iter_reg + 6'd1 == iter_cap);
  wire syn_stop = es_syn && decide_clean_reg;
  wire crc_stop = es_crc && crc_pass;
  wire signed [31:0] time_past = time_now - backstop_time;
  wire deadline_stop = backstop && decide_iter_reg + 6'd1 >= min_iter && time_past >= 0;

  always @(posedge clk) begin
    if (!rst_n || stop || load_done) begin
      decide_wait_reg <= 1'b0;
    end else if (iter_end) begin
      decide_wait_reg  <= 1'b1;
      decide_count_reg <= 6'd0;
      decide_iter_reg  <= s1_iter;
      decide_clean_reg <= !dirty_reg[s1_iter[0]] && !(s1_flipped && member_reg[s1_iter[0]]);
    end else if (decide_wait_reg) begin
      decide_count_reg <= decide_count_reg + 6'd1;
      if (due) decide_wait_reg <= 1'b0;
    end
  end

  // Orders the proof takes as given
  a_open_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_opening != 2'b00 |-> busy_reg && window_opening == open_par &&
      opened_reg < {1'b0, iter_limit} && opened_reg <= ended_reg + 7'd1)
  else $error("engine stop: window %0d opened out of order", opened_reg);

  a_end_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      iter_end |-> busy_reg && s1_iter == ended_reg[5:0] && opened_reg > ended_reg &&
      ended_reg < {1'b0, iter_limit})
  else $error("engine stop: iteration %0d ended out of order", s1_iter);

  a_close_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |=> iter_end)
  else $error("engine stop: window closed without the iteration's last write");

  a_close_par :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_par == ended_reg[0])
  else $error("engine stop: window of the wrong parity closed");

  a_end_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) iter_end |-> !decide_wait_reg)
  else $error("engine stop: iteration %0d ended before the decision of the one before", s1_iter);

  a_layer_not_at_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      r5_layer_done |-> (window_opening & (r5_par ? 2'b10 : 2'b01)) == 2'b00)
  else $error("engine stop: layer of parity %0d finished as its next window opened", r5_par);

  // Decision
  a_stop_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> busy_reg && due)
  else $error("engine stop: stop outside a decision");

  a_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg && due && last_iter |-> stop)
  else $error("engine stop: no stop at the cap of %0d iterations", iter_cap);

  a_cap_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg |-> iter_cap >= 1 &&
      iter_cap <= iter_limit)
  else $error("engine stop: cap %0d outside 1 to %0d", iter_cap, iter_limit);

  a_stop_on_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg && due && deadline_stop |-> stop)
  else $error("engine stop: iteration %0d passed the backstop time without a stop",
               decide_iter_reg);

  a_stop_on_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_reg && due && syn_stop |-> stop && stop_code == `PUD_STOP_SYNDROME)
  else $error("engine stop: clean iteration %0d did not stop", decide_iter_reg);

  a_stop_on_crc :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg && due && crc_stop |-> stop)
  else $error("engine stop: passing CRC of iteration %0d did not stop", decide_iter_reg);

  a_go_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_reg && due && !last_iter && !syn_stop && !crc_stop && !deadline_stop |-> !stop)
  else $error("engine stop: stop without a reason at iteration %0d", decide_iter_reg);

  a_stop_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop |-> (stop_code == `PUD_STOP_SYNDROME && syn_stop) ||
               (stop_code == `PUD_STOP_CRC && crc_stop && !syn_stop) ||
               (stop_code == `PUD_STOP_LIMIT && last_iter && !syn_stop && !crc_stop) ||
               (stop_code == `PUD_STOP_DEADLINE && deadline_stop && !last_iter && !syn_stop &&
                !crc_stop))
  else $error("engine stop: stop code %0d does not match its reason", stop_code);

  a_stop_iters :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop |-> stop_iters == decide_iter_reg + 6'd1 && stop_iters <= iter_cap)
  else $error("engine stop: stop after %0d iterations at iteration %0d, cap %0d", stop_iters,
               decide_iter_reg, iter_cap);

  a_crc_done :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg && due |-> !crc_busy)
  else $error("engine stop: CRC of iteration %0d still running at its decision", decide_iter_reg);

endmodule
