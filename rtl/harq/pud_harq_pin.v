// HARQ pin list: the regions of parked 8-bit blocks, one entry per job slot
//
// An entry covers the job's parked blocks from the oldest to the end of the
// newest, counted in 512-byte units, and holds while any of them waits for
// its resume read. Resume reads complete in block order within a job, so
// each completion moves the start of the entry on by one block. A write
// burst of another job that falls inside an active entry waits at the write
// issue until that part is released.
module pud_harq_pin #(
    parameter ADDR_W = 40,
    parameter NLINES_W = 10,
    parameter SLOT_W = 4,
    parameter SLOTS = 16,
    parameter COUNT_W = 8,
    parameter UNIT_W = 9,
    parameter LINE_BYTES_W = 5,
    parameter BLOCK_UNITS = 50
) (
    input wire clk,
    input wire rst_n,

    // a parked 8-bit block starts, and a resume read completes
    input wire                pin_valid,
    input wire [  SLOT_W-1:0] pin_slot,
    input wire [  ADDR_W-1:0] pin_addr,
    input wire [NLINES_W-1:0] pin_nlines,
    input wire                release_valid,
    input wire [  SLOT_W-1:0] release_slot,

    // the region of a write burst; bursts never cross a unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ADDR_W-1:0] query_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [SLOT_W-1:0] query_slot,
    output wire [ SLOTS-1:0] query_mask,

    output wire [SLOTS-1:0] active
);

  localparam RANGE_W = ADDR_W - UNIT_W;

  reg [COUNT_W-1:0] count_reg[0:SLOTS-1];
  reg [RANGE_W-1:0] low_reg[0:SLOTS-1];
  reg [RANGE_W-1:0] high_reg[0:SLOTS-1];

  // Region of the new pin, rounded out to whole units
  wire [ADDR_W-1:0] pin_bytes = {
    {(ADDR_W - NLINES_W - LINE_BYTES_W) {1'b0}}, pin_nlines, {LINE_BYTES_W{1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] pin_end = pin_addr + pin_bytes + {{(ADDR_W - UNIT_W) {1'b0}}, {UNIT_W{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RANGE_W-1:0] pin_low = pin_addr[ADDR_W-1:UNIT_W];
  wire [RANGE_W-1:0] pin_high = pin_end[ADDR_W-1:UNIT_W];
  wire [RANGE_W-1:0] query_unit = query_addr[ADDR_W-1:UNIT_W];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire set = pin_valid && (pin_slot == slot);
      wire clear = release_valid && (release_slot == slot);
      wire held = (count_reg[slot] != {COUNT_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[slot] <= {COUNT_W{1'b0}};
        end else begin
          count_reg[slot] <= count_reg[slot] + {{(COUNT_W - 1) {1'b0}}, set} -
              {{(COUNT_W - 1) {1'b0}}, clear};
        end
      end

      always @(posedge clk) begin
        if (set && !held) low_reg[slot] <= pin_low;
        else if (clear) low_reg[slot] <= low_reg[slot] + BLOCK_UNITS[RANGE_W-1:0];
        if (set) high_reg[slot] <= pin_high;
      end

      assign active[slot] = held;
      assign query_mask[slot] = held && (query_slot != slot) && (query_unit >= low_reg[slot]) &&
          (query_unit < high_reg[slot]);
    end
  endgenerate

endmodule
