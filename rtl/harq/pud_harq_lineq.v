// Line queue in RAM with a two-entry output buffer, same ports as pud_fifo
//
// Words go into a 1R1W RAM and are read ahead into a two-entry output buffer,
// so the head is always registered and a word can leave every cycle. A read
// is only started when the buffer has room for it, counting the word that is
// still on its way out of the RAM.
module pud_harq_lineq #(
    parameter WIDTH   = 257,
    parameter DEPTH   = 40,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];

  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [LEVEL_W-1:0] stored_reg;
  reg fetch_reg;
  reg [1:0] held_reg;
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] next_reg;

  wire [WIDTH-1:0] ram_data;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = rst_n && (level_reg != LEVEL_FULL);
  assign m_valid = rst_n && (held_reg != 2'd0);
  assign m_data  = head_reg;
  assign level   = level_reg;

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      ptr_inc = (ptr == PTR_LAST) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Read ahead while the output buffer has room. The pop comes late through
  // the reset-gated m_valid, so the room is worked out from registers for
  // both cases and the pop only picks one.
  wire [1:0] held_after_pop = held_reg - {1'b0, pop};
  wire [1:0] claimed_stay = held_reg + {1'b0, fetch_reg};
  wire [1:0] claimed_pop = held_reg - 1'b1 + {1'b0, fetch_reg};
  wire [1:0] claimed = pop ? claimed_pop : claimed_stay;
  wire room = pop ? (claimed_pop < 2'd2) : (claimed_stay < 2'd2);
  wire fetch = (stored_reg != {LEVEL_W{1'b0}}) && room;

  // Count neighbours, kept apart from the late push, pop and fetch
  (* keep *) wire [LEVEL_W-1:0] level_up = level_reg + 1'b1;
  (* keep *) wire [LEVEL_W-1:0] level_down = level_reg - 1'b1;
  (* keep *) wire [LEVEL_W-1:0] stored_up = stored_reg + 1'b1;
  (* keep *) wire [LEVEL_W-1:0] stored_down = stored_reg - 1'b1;

  pud_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  // Output buffer
  always @(posedge clk) begin
    if (pop) begin
      head_reg <= (held_reg == 2'd2) ? next_reg : ram_data;
    end else if (fetch_reg && held_reg == 2'd0) begin
      head_reg <= ram_data;
    end
    if (fetch_reg && held_after_pop == 2'd1 && !(pop && held_reg == 2'd1)) begin
      next_reg <= ram_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
      stored_reg <= {LEVEL_W{1'b0}};
      fetch_reg  <= 1'b0;
      held_reg   <= 2'd0;
    end else begin
      if (push) wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      if (fetch) rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      case ({
        push, pop
      })
        2'b10:   level_reg <= level_up;
        2'b01:   level_reg <= level_down;
        default: level_reg <= level_reg;
      endcase
      case ({
        push, fetch
      })
        2'b10:   stored_reg <= stored_up;
        2'b01:   stored_reg <= stored_down;
        default: stored_reg <= stored_reg;
      endcase
      fetch_reg <= fetch;
      held_reg  <= claimed;
    end
  end

endmodule
