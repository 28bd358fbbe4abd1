// Park-or-stream decision and the order of new and resumed block commands
//
// We decide each block once, while its command is at the head of the ecmd
// input and before any engine has seen it, and push its pbit (and for a
// streaming block a lord bit of 0) to the HARQ manager. A parked command is
// taken and dropped, a streaming one is offered for dispatch and taken only
// when an engine accepts it, exactly as without preemption. Resumed commands
// from the rcmd input are offered only while no streaming ecmd head waits.
`include "pud_defs.vh"

module pud_cb_decide (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // Block commands in ring order
    input  wire                   s_ecmd_valid,
    output wire                   s_ecmd_ready,
    input  wire [`PUD_XCMD_W-1:0] s_ecmd_data,

    // Resumed block commands in park order
    input  wire                   s_rcmd_valid,
    output wire                   s_rcmd_ready,
    input  wire [`PUD_XCMD_W-1:0] s_rcmd_data,

    input wire                          urgent_valid,
    input wire [`PUD_PARK_BLOCKS_W-1:0] park_blocks,
    input wire                          resume_hold,

    // Command offered for dispatch, or to drop under quiesce. Each source
    // has its own valid and ready, so the dispatcher can judge both heads
    // ahead of the late choice between them.
    output wire                   m_cmd_valid,
    output wire                   m_cmd_head_valid,
    output wire                   m_cmd_resume_valid,
    input  wire                   m_cmd_head_ready,
    input  wire                   m_cmd_resume_ready,
    output wire [`PUD_XCMD_W-1:0] m_cmd_data,
    output wire                   m_cmd_drop,

    // Decisions in ring order, and the order of blocks on the line stream
    output wire m_pbit_valid,
    input  wire m_pbit_ready,
    output wire m_pbit_park,
    output wire m_lord_valid,
    input  wire m_lord_ready,
    output wire m_lord_resume,

    // Events
    output wire                   park_valid,
    output wire [`PUD_SLOT_W-1:0] park_slot,
    output wire [   `PUD_C_W-1:0] park_cb,
    output wire                   resume_valid,
    output wire                   urgent_pending,

    output wire idle
);

  localparam URGENT_W = `PUD_SLOT_W + 1;
  localparam PARKED_W = `PUD_SLOT_W + `PUD_C_W;

  reg [URGENT_W-1:0] urgent_count_reg;
  reg urgent_pending_reg;
  reg [PARKED_W-1:0] parked_count_reg;
  reg [`PUD_PARK_BLOCKS_W-1:0] ring_count_reg;
  reg decided_reg;
  reg pbit_held_reg;
  reg pbit_held_park_reg;
  reg lord_held_reg;
  reg lord_held_resume_reg;

  // Nothing is taken or offered in reset
  wire ecmd_valid = rst_n && s_ecmd_valid;
  wire rcmd_valid = rst_n && s_rcmd_valid;

  // Park rules for the head of ecmd
  wire head_urgent = s_ecmd_data[`PUD_XCMD_URGENT];
  wire head_harq4 = s_ecmd_data[`PUD_XCMD_HARQ4];
  wire head_last = s_ecmd_data[`PUD_ECMD_CB] == s_ecmd_data[`PUD_ECMD_C] - 1'b1;
  wire parking = urgent_count_reg != {URGENT_W{1'b0}} || parked_count_reg != {PARKED_W{1'b0}};
  wire must_park = !quiesce && !head_urgent && parking;
  wire ring_full = ring_count_reg >= park_blocks;
  wire ring_wait = must_park && head_harq4 && ring_full;

  // A head that streams was decided earlier or streams by the rules now. It
  // is decided when both bits can be pushed, and it may be dispatched in the
  // same cycle, so a run without URGENT loses no cycle here.
  wire pbit_room = !pbit_held_reg;
  wire lord_room = !lord_held_reg;
  wire head_streams = ecmd_valid && (decided_reg || !must_park);
  wire decide_stream = ecmd_valid && !decided_reg && !must_park && pbit_room && lord_room;
  wire park_take = ecmd_valid && !decided_reg && must_park && !ring_wait && pbit_room;
  wire ecmd_offer = head_streams && (decided_reg || (pbit_room && lord_room));

  // Resumed blocks go only while no streaming head waits, so the lord bits
  // stay in the order of dispatch, and not while the HARQ manager holds
  // them. A head that waits for a ring slot needs a resume to go on, so it
  // overrides the hold.
  wire resume_offer = rcmd_valid && !quiesce && !head_streams && lord_room && (!resume_hold || (ecmd_valid && ring_wait));
  wire rcmd_drop = rcmd_valid && quiesce;
  wire use_resume = !head_streams && rcmd_valid;
  wire resume_go = resume_offer && m_cmd_resume_ready;
  wire ecmd_take = ecmd_offer && m_cmd_head_ready;

  assign m_cmd_valid = ecmd_offer || resume_offer;
  assign m_cmd_head_valid = ecmd_offer;
  assign m_cmd_resume_valid = resume_offer;
  assign m_cmd_data   = use_resume ? s_rcmd_data : s_ecmd_data;
  assign m_cmd_drop   = quiesce;
  assign s_ecmd_ready = ecmd_take || park_take;
  assign s_rcmd_ready = resume_go || rcmd_drop;

  // Decision bits leave through one-entry bypass buffers, so a bit is seen
  // in the cycle it is decided and held stable while the HARQ manager stalls
  wire pbit_push = decide_stream || park_take;
  wire lord_push = decide_stream || resume_go;

  assign m_pbit_valid  = rst_n && (pbit_held_reg || pbit_push);
  assign m_pbit_park   = pbit_held_reg ? pbit_held_park_reg : park_take;
  assign m_lord_valid  = rst_n && (lord_held_reg || lord_push);
  assign m_lord_resume = lord_held_reg ? lord_held_resume_reg : resume_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_reg   <= 1'b0;
      pbit_held_reg <= 1'b0;
      lord_held_reg <= 1'b0;
    end else begin
      if (s_ecmd_ready) decided_reg <= 1'b0;
      else if (decide_stream) decided_reg <= 1'b1;
      pbit_held_reg <= m_pbit_valid && !m_pbit_ready;
      lord_held_reg <= m_lord_valid && !m_lord_ready;
    end
  end

  always @(posedge clk) begin
    if (!pbit_held_reg) pbit_held_park_reg <= park_take;
    if (!lord_held_reg) lord_held_resume_reg <= resume_go;
  end

  // Counts: URGENT jobs fetched and not fully taken, parked blocks not yet
  // resumed, and park ring slots of HARQ4 blocks
  wire urgent_done = ecmd_valid && s_ecmd_ready && head_urgent && head_last;
  wire ring_take = park_take && head_harq4;
  wire ring_give = resume_go && s_rcmd_data[`PUD_XCMD_HARQ4];

  // Each count's neighbours are formed before the late dispatch nets, which
  // only pick one. The sums are kept, or synthesis folds those nets back into
  // the adders as carries.
  (* keep *) wire [URGENT_W-1:0] urgent_up = urgent_count_reg + 1'b1;
  (* keep *) wire [URGENT_W-1:0] urgent_down = urgent_count_reg - 1'b1;
  (* keep *) wire [PARKED_W-1:0] parked_up = parked_count_reg + 1'b1;
  (* keep *) wire [PARKED_W-1:0] parked_down = parked_count_reg - 1'b1;
  (* keep *) wire [`PUD_PARK_BLOCKS_W-1:0] ring_up = ring_count_reg + 1'b1;
  (* keep *) wire [`PUD_PARK_BLOCKS_W-1:0] ring_down = ring_count_reg - 1'b1;

  // urgent_pending is kept in a register of its own beside the count, equal
  // to the count being above 0, so the HARQ manager gets it from a flop
  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_count_reg   <= {URGENT_W{1'b0}};
      urgent_pending_reg <= 1'b0;
      parked_count_reg   <= {PARKED_W{1'b0}};
      ring_count_reg     <= {`PUD_PARK_BLOCKS_W{1'b0}};
    end else begin
      case ({
        urgent_valid, urgent_done
      })
        2'b10: begin
          urgent_count_reg   <= urgent_up;
          urgent_pending_reg <= 1'b1;
        end
        2'b01: begin
          urgent_count_reg   <= urgent_down;
          urgent_pending_reg <= urgent_down != {URGENT_W{1'b0}};
        end
        default: ;
      endcase
      case ({
        park_take, resume_go
      })
        2'b10:   parked_count_reg <= parked_up;
        2'b01:   parked_count_reg <= parked_down;
        default: ;
      endcase
      case ({
        ring_take, ring_give
      })
        2'b10:   ring_count_reg <= ring_up;
        2'b01:   ring_count_reg <= ring_down;
        default: ;
      endcase
    end
  end

  // Events a cycle after the decision or dispatch
  reg                   park_valid_reg;
  reg [`PUD_SLOT_W-1:0] park_slot_reg;
  reg [   `PUD_C_W-1:0] park_cb_reg;
  reg                   resume_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid_reg   <= 1'b0;
      resume_valid_reg <= 1'b0;
    end else begin
      park_valid_reg   <= park_take;
      resume_valid_reg <= resume_go;
    end
  end

  always @(posedge clk) begin
    if (park_take) begin
      park_slot_reg <= s_ecmd_data[`PUD_ECMD_SLOT];
      park_cb_reg   <= s_ecmd_data[`PUD_ECMD_CB];
    end
  end

  assign park_valid = park_valid_reg;
  assign park_slot = park_slot_reg;
  assign park_cb = park_cb_reg;
  assign resume_valid = resume_valid_reg;
  assign urgent_pending = urgent_pending_reg;

  assign idle = !s_rcmd_valid && !pbit_held_reg && !lord_held_reg;

endmodule
