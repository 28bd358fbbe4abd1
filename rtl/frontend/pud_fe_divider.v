// Restoring divider, one quotient bit per cycle for a given quotient width
module pud_fe_divider #(
    parameter DIVIDEND_W = 22,
    parameter DIVISOR_W  = 16,
    parameter STEPS_W    = 5
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [   STEPS_W-1:0] steps,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  busy,
    output wire                  done,
    output wire [DIVIDEND_W-1:0] quotient,
    output wire [ DIVISOR_W-1:0] remainder
);

  reg  [   STEPS_W-1:0] count_reg;
  reg                   busy_reg;
  reg                   done_reg;
  reg  [DIVIDEND_W-1:0] quotient_reg;
  reg  [ DIVISOR_W-1:0] partial_reg;
  reg  [ DIVISOR_W-1:0] divisor_reg;

  // The caller guarantees that the quotient fits in steps bits, so the
  // dividend bits above them already form a partial remainder below the divisor
  wire [DIVIDEND_W-1:0] upper = dividend >> steps;
  wire [DIVIDEND_W-1:0] lower = dividend << (DIVIDEND_W[STEPS_W-1:0] - steps);
  wire                  unused_upper = ^upper[DIVIDEND_W-1:DIVISOR_W];

  // Shift in the next dividend bit and try the subtraction
  wire [   DIVISOR_W:0] shifted = {partial_reg, quotient_reg[DIVIDEND_W-1]};
  wire [ DIVISOR_W+1:0] trial = {1'b0, shifted} - {2'b00, divisor_reg};
  wire                  fits = !trial[DIVISOR_W+1];

  assign busy = busy_reg;
  assign done = done_reg;
  assign quotient = quotient_reg;
  assign remainder = partial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {STEPS_W{1'b0}};
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        count_reg <= steps;
        busy_reg  <= 1'b1;
      end else if (busy_reg) begin
        count_reg <= count_reg - 1'b1;
        if (count_reg == 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      quotient_reg <= lower;
      partial_reg  <= upper[DIVISOR_W-1:0];
      divisor_reg  <= divisor;
    end else if (busy_reg) begin
      quotient_reg <= {quotient_reg[DIVIDEND_W-2:0], fits};
      partial_reg  <= fits ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
    end
  end

endmodule
