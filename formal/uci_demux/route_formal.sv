// Data path of the UCI demultiplexer: every lane reaches exactly the classes its routes name
`include "pud_defs.vh"

module route_formal #(
    parameter LANES = 4,
    parameter BEATS = 3
) (
    input wire                     clk,
    input wire [BEATS*3-1:0]       cfg_cnt,
    input wire [BEATS*5*LANES-1:0] cfg_routes,
    input wire [BEATS-1:0]         cfg_watch_beat,
    input wire [LANES-1:0]         cfg_watch_lane,
    input wire                     beat_go,
    input wire                     lane_go,
    input wire [3:0]               out_ready
);

  localparam W = `PUD_LLR_W;
  localparam CNT_W = $clog2(LANES + 1);
  localparam IDX_W = $clog2(BEATS + 1);

  // A job of BEATS beats, taken in the first cycle and held
  reg                     started = 1'b0;
  reg [BEATS*3-1:0]       cnts;
  reg [BEATS*5*LANES-1:0] routes;
  reg [BEATS-1:0]         watch_beat;
  reg [LANES-1:0]         watch_lane;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      cnts       <= cfg_cnt;
      routes     <= cfg_routes;
      watch_beat <= cfg_watch_beat;
      watch_lane <= cfg_watch_lane;
    end
  end

  wire rst_n = started;

  // Routes as the classifier forms them: lanes past the count have none, every
  // other lane has at most one real class, and an erasure rides on HARQ-ACK
  integer b;
  integer k;
  reg legal;
  reg [4:0] r;
  always @* begin
    legal = 1'b1;
    for (b = 0; b < BEATS; b = b + 1) begin
      if (cfg_cnt[3*b+:3] == 3'd0 || cfg_cnt[3*b+:3] > LANES) legal = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        r = {cfg_routes[(5*b+4)*LANES+k], cfg_routes[(5*b+3)*LANES+k], cfg_routes[(5*b+2)*LANES+k],
             cfg_routes[(5*b+1)*LANES+k], cfg_routes[(5*b+0)*LANES+k]};
        if (k >= cfg_cnt[3*b+:3] && r != 5'd0) legal = 1'b0;
        if ({3'd0, r[0]} + r[1] + (r[2] && !r[4]) + (r[3] && !r[4]) > 4'd1) legal = 1'b0;
        if (r[4] && !r[0]) legal = 1'b0;
      end
    end
    if (!started) assume (legal);
    if (!started) assume ((cfg_watch_beat & (cfg_watch_beat - 1'b1)) == '0);
    if (!started) assume ((cfg_watch_lane & (cfg_watch_lane - 1'b1)) == '0);
  end

  // Beats and their lane classes go in independently, each in order
  reg [IDX_W-1:0] beats_sent = '0;
  reg [IDX_W-1:0] lanes_sent = '0;
  wire credit_ok;
  wire lane_pop;
  wire beat_valid = started && beat_go && credit_ok && beats_sent < BEATS;
  reg  lane_go_reg = 1'b0;
  wire lane_valid = started && lanes_sent < BEATS && lane_go_reg;

  always @(posedge clk) begin
    if (beat_valid) beats_sent <= beats_sent + 1'b1;
    if (lane_valid && lane_pop) begin
      lanes_sent  <= lanes_sent + 1'b1;
      lane_go_reg <= 1'b0;
    end else if (!lane_go_reg) begin
      lane_go_reg <= lane_go;
    end
  end

  wire [IDX_W-1:0] beat_index = (beats_sent < BEATS) ? beats_sent : '0;
  wire [IDX_W-1:0] lane_index = (lanes_sent < BEATS) ? lanes_sent : '0;
  wire [2:0] beat_cnt = cnts[3*beat_index+:3];
  reg  [LANES*W-1:0] beat_data;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (k >= beat_cnt) beat_data[W*k+:W] = 8'd0;
      else if (watch_beat[beat_index] && watch_lane[k]) beat_data[W*k+:W] = 8'd1;
      else beat_data[W*k+:W] = 8'd2;
    end
  end

  wire [5*LANES-1:0] lane_routes = routes[5*LANES*lane_index+:5*LANES];

  // Where the watched LLR must go
  reg [4:0] watched_route;
  reg       watched_exists;
  always @* begin
    watched_route = 5'd0;
    watched_exists = 1'b0;
    for (b = 0; b < BEATS; b = b + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        if (watch_beat[b] && watch_lane[k] && k < cnts[3*b+:3]) begin
          watched_exists = 1'b1;
          watched_route = {routes[(5*b+4)*LANES+k], routes[(5*b+3)*LANES+k],
                           routes[(5*b+2)*LANES+k], routes[(5*b+1)*LANES+k],
                           routes[(5*b+0)*LANES+k]};
        end
      end
    end
  end

  // Unit under proof
  wire [3:0]         out_valid;
  wire [LANES*W-1:0] out_data[0:3];
  wire [CNT_W-1:0]   out_cnt[0:3];
  wire [LANES-1:0]   unused_scr[0:2];
  wire [3:0]         unused_last;
  wire               idle;

  pud_uci_route #(
      .LLR_LANES  (LANES),
      .CLASS_DEPTH(2)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_beat_valid    (beat_valid),
      .s_beat_data     (beat_data),
      .s_beat_scr      ({LANES{1'b0}}),
      .s_beat_cnt      (beat_cnt[CNT_W-1:0]),
      .s_beat_sym_first(1'b0),
      .s_beat_job_first(beats_sent == 0),
      .s_beat_job_last (beats_sent == BEATS - 1),
      .credit_take     (beat_valid),
      .credit_ok       (credit_ok),
      .lane_valid      (lane_valid),
      .lane_pop        (lane_pop),
      .lane_ack        (lane_routes[0*LANES+:LANES]),
      .lane_csi1       (lane_routes[1*LANES+:LANES]),
      .lane_csi2       (lane_routes[2*LANES+:LANES]),
      .lane_ulsch      (lane_routes[3*LANES+:LANES]),
      .lane_zero       (lane_routes[4*LANES+:LANES]),
      .lane_last       (4'd0),
      .lane_cnt        (cnts[3*lane_index+:CNT_W]),
      .lane_sym_first  (1'b0),
      .lane_job_first  (lanes_sent == 0),
      .lane_job_last   (lanes_sent == BEATS - 1),
      .m_ack_valid     (out_valid[0]),
      .m_ack_ready     (out_ready[0]),
      .m_ack_data      (out_data[0]),
      .m_ack_scr       (unused_scr[0]),
      .m_ack_cnt       (out_cnt[0]),
      .m_ack_last      (unused_last[0]),
      .m_csi1_valid    (out_valid[1]),
      .m_csi1_ready    (out_ready[1]),
      .m_csi1_data     (out_data[1]),
      .m_csi1_scr      (unused_scr[1]),
      .m_csi1_cnt      (out_cnt[1]),
      .m_csi1_last     (unused_last[1]),
      .m_csi2_valid    (out_valid[2]),
      .m_csi2_ready    (out_ready[2]),
      .m_csi2_data     (out_data[2]),
      .m_csi2_scr      (unused_scr[2]),
      .m_csi2_cnt      (out_cnt[2]),
      .m_csi2_last     (unused_last[2]),
      .m_ulsch_valid   (out_valid[3]),
      .m_ulsch_ready   (out_ready[3]),
      .m_ulsch_data    (out_data[3]),
      .m_ulsch_cnt     (out_cnt[3]),
      .m_ulsch_last    (unused_last[3]),
      .idle            (idle)
  );

  // Count the watched LLR per class, and any value that is not 0, 1 or 2
  reg [7:0] seen = 8'd0;
  reg       bad = 1'b0;
  integer q;

  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      if (out_valid[q] && out_ready[q]) begin
        if (out_cnt[q] == 0) bad <= 1'b1;
        for (k = 0; k < LANES; k = k + 1) begin
          if (k < out_cnt[q] && out_data[q][W*k+:W] == 8'd1 && seen[2*q+:2] != 2'd2) seen[2*q+:2] <= seen[2*q+:2] + 1'b1;
          if (k < out_cnt[q] && out_data[q][W*k+:W] > 8'd2) bad <= 1'b1;
          if (k >= out_cnt[q] && out_data[q][W*k+:W] != 8'd0) bad <= 1'b1;
        end
      end
    end
  end

  // Real copies of the watched LLR per class: HARQ-ACK and CSI part 1 always
  // take the value, CSI part 2 and UL-SCH only when it is not an erasure
  wire [3:0] owed = {watched_route[3] && !watched_route[4], watched_route[2] && !watched_route[4],
                     watched_route[1], watched_route[0]};
  wire settled = beats_sent == BEATS && lanes_sent == BEATS && idle;

  always @(posedge clk) begin
    if (started) begin
      a_values : assert (!bad);
      a_ack_once : assert (seen[0+:2] <= {1'b0, owed[0] && watched_exists});
      a_csi1_once : assert (seen[2+:2] <= {1'b0, owed[1] && watched_exists});
      a_csi2_once : assert (seen[4+:2] <= {1'b0, owed[2] && watched_exists});
      a_ulsch_once : assert (seen[6+:2] <= {1'b0, owed[3] && watched_exists});
      if (settled) begin
        a_ack_arrives : assert (seen[0+:2] == {1'b0, owed[0] && watched_exists});
        a_csi1_arrives : assert (seen[2+:2] == {1'b0, owed[1] && watched_exists});
        a_csi2_arrives : assert (seen[4+:2] == {1'b0, owed[2] && watched_exists});
        a_ulsch_arrives : assert (seen[6+:2] == {1'b0, owed[3] && watched_exists});
      end
    end
  end

endmodule
