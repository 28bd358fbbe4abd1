// HARQ job reports
//
// Blocks leave the table in job order, and a job whose LAST_CB block leaves
// is reported in the next cycle, as before, unless some of its blocks are
// parked and their resume reads have not completed. Such a job waits by its
// slot, and the last of those reads marks it for a report in the next free
// cycle. A slot counts its parked blocks from their write-back to their read.
module pud_harq_jobs #(
    parameter SLOT_W = 4,
    parameter SLOTS = 16,
    parameter COUNT_W = 9,
    parameter ERR_W = 8,
    parameter AXI_BIT = 2,
    parameter ABORT_BIT = 4
) (
    input wire clk,
    input wire rst_n,

    input wire              retire,
    input wire              retire_parked,
    input wire              retire_last,
    input wire              retire_error,
    input wire [SLOT_W-1:0] retire_slot,

    input wire              done_valid,
    input wire [SLOT_W-1:0] done_slot,
    input wire              error_valid,
    input wire [SLOT_W-1:0] error_slot,

    input wire abort,

    output wire              err_valid,
    output wire [SLOT_W-1:0] err_slot,
    output wire [ ERR_W-1:0] err_flags
);

  localparam [ERR_W-1:0] AXI_ERROR = 1 << AXI_BIT;
  localparam [ERR_W-1:0] ABORT = 1 << ABORT_BIT;
  localparam [SLOTS-1:0] ONE = 1;

  reg job_error_reg;
  reg [COUNT_W-1:0] parked_reg[0:SLOTS-1];
  reg [SLOTS-1:0] waiting_reg;
  reg [SLOTS-1:0] error_reg;
  reg [SLOTS-1:0] pending_reg;

  reg err_valid_reg;
  reg [SLOT_W-1:0] err_slot_reg;
  reg [ERR_W-1:0] err_flags_reg;

  // Errors of the job at the head of the table, in job order
  wire job_error = job_error_reg || retire_error;
  wire job_retire = retire && retire_last;

  wire [SLOTS-1:0] clear;
  wire [SLOTS-1:0] parked_zero;
  wire [SLOTS-1:0] parked_none;
  wire [SLOTS-1:0] parked_one;
  wire [SLOTS-1:0] resumed;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire up = retire && retire_parked && (retire_slot == slot);
      wire down = done_valid && (done_slot == slot);
      (* keep *) wire [COUNT_W-1:0] parked_up = parked_reg[slot] + 1'b1;
      (* keep *) wire [COUNT_W-1:0] parked_down = parked_reg[slot] - 1'b1;

      // With a read completing, the count ends at 0 if it held 1, or 0 and a
      // park retires in the same cycle
      assign parked_none[slot] = (parked_reg[slot] == {COUNT_W{1'b0}});
      assign parked_one[slot] = (parked_reg[slot] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      assign parked_zero[slot] = up ? parked_none[slot] : parked_one[slot];
      assign resumed[slot] = waiting_reg[slot] && down && parked_zero[slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          parked_reg[slot] <= {COUNT_W{1'b0}};
        end else begin
          case ({
            up, down
          })
            2'b10:   parked_reg[slot] <= parked_up;
            2'b01:   parked_reg[slot] <= parked_down;
            default: parked_reg[slot] <= parked_reg[slot];
          endcase
        end
      end
    end
  endgenerate

  // The retire comes late in the cycle from the B channel, so the count test
  // is formed from the registered counts: a streamed LAST_CB block finds none
  // parked, or the last one read back in the same cycle
  wire last_read_now = done_valid && (done_slot == retire_slot) && parked_one[retire_slot];
  wire direct = job_retire && !retire_parked && (parked_none[retire_slot] || last_read_now);
  wire [SLOTS-1:0] retire_bit = ONE << retire_slot;
  wire [SLOTS-1:0] error_bit = error_valid ? (ONE << error_slot) : {SLOTS{1'b0}};

  // Lowest pending slot
  reg [SLOT_W-1:0] pick;
  reg [SLOTS-1:0] pick_bit;
  integer i;
  always @(*) begin
    pick = {SLOT_W{1'b0}};
    pick_bit = {SLOTS{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (pending_reg[i]) begin
        pick = i[SLOT_W-1:0];
        pick_bit = ONE << i;
      end
    end
  end

  wire pending_out = !direct && (pending_reg != {SLOTS{1'b0}});
  assign clear = (direct ? retire_bit : {SLOTS{1'b0}}) | (pending_out ? pick_bit : {SLOTS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      job_error_reg <= 1'b0;
      waiting_reg   <= {SLOTS{1'b0}};
      error_reg     <= {SLOTS{1'b0}};
      pending_reg   <= {SLOTS{1'b0}};
      err_valid_reg <= 1'b0;
    end else begin
      if (retire) job_error_reg <= job_error && !retire_last;
      waiting_reg <= (waiting_reg & ~resumed) | ((job_retire && !direct) ? retire_bit : {SLOTS{1'b0}});
      error_reg <= (error_reg | error_bit | ((job_retire && job_error) ? retire_bit : {SLOTS{1'b0}})) & ~clear;
      pending_reg <= (pending_reg | resumed) & ~(pending_out ? pick_bit : {SLOTS{1'b0}});
      err_valid_reg <= direct || pending_out;
    end
  end

  always @(posedge clk) begin
    if (direct) begin
      err_slot_reg <= retire_slot;
      err_flags_reg <= ((job_error || error_reg[retire_slot]) ? AXI_ERROR : {ERR_W{1'b0}}) |
          (abort ? ABORT : {ERR_W{1'b0}});
    end else if (pending_out) begin
      err_slot_reg <= pick;
      err_flags_reg <= (error_reg[pick] ? AXI_ERROR : {ERR_W{1'b0}}) | (abort ? ABORT : {ERR_W{1'b0}});
    end
  end

  assign err_valid = err_valid_reg;
  assign err_slot  = err_slot_reg;
  assign err_flags = err_flags_reg;

endmodule
