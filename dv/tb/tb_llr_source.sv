// LLR stream driver from a beat file, with random gaps and stall counts
module tb_llr_source #(
    parameter int LANES = 16,
    parameter int SALT = 7
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  longint              cycle,
    input  int                  seed,
    input  int                  gap_percent,
    input  wire                 enable,
    output logic                m_axis_tvalid,
    input  wire                 m_axis_tready,
    output logic [ LANES*8-1:0] m_axis_tdata,
    output logic [   LANES-1:0] m_axis_tkeep,
    output logic [         1:0] m_axis_tuser,
    output logic                m_axis_tlast,
    output logic                done
);

  logic   [        1:0] beat_user      [$];
  logic                 beat_last      [$];
  logic   [  LANES-1:0] beat_keep      [$];
  logic   [LANES*8-1:0] beat_data      [$];

  // Per beat transfer cycle, per job offer cycles and stalls
  longint               transfer_cycle [$];
  int                   job_first_beat [$];
  longint               job_stalls     [$];
  longint               start_stalls   [$];

  int unsigned          state = 32'h8765_4321 ^ (SALT * 32'h9E37_79B9);
  int                   index;
  int                   job;

  // After a reset of the block alone we offer the rest of the open job and
  // then start again from the first beat
  bit                   rewind = 1'b0;
  int                   leftover = 0;

  task automatic rewind_at_job_start();
    rewind   = 1'b1;
    leftover = 0;
  endtask

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  task automatic load(input string path);
    int fd;
    int fields;
    logic [1:0] user;
    logic last;
    logic [LANES-1:0] keep;
    logic [LANES*8-1:0] data;
    beat_user.delete();
    beat_last.delete();
    beat_keep.delete();
    beat_data.delete();
    job_first_beat.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return;
    end
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h\n", user, last, keep, data);
      if (fields != 4) break;
      if (user[1]) job_first_beat.push_back(beat_data.size());
      beat_user.push_back(user);
      beat_last.push_back(last);
      beat_keep.push_back(keep);
      beat_data.push_back(data);
    end
    $fclose(fd);
  endtask

  function automatic int job_of_beat(input int beat);
    int result = 0;
    for (int j = 0; j < job_first_beat.size(); j++) if (job_first_beat[j] <= beat) result = j;
    return result;
  endfunction

  assign done = (index == beat_data.size());

  always @(posedge clk) begin
    if (!rst_n) begin
      index <= 0;
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tkeep <= '0;
      m_axis_tuser <= '0;
      m_axis_tlast <= 1'b0;
      transfer_cycle.delete();
      job_stalls.delete();
      start_stalls.delete();
      for (int j = 0; j < job_first_beat.size(); j++) begin
        job_stalls.push_back(0);
        start_stalls.push_back(0);
      end
      if (seed != 0) state <= seed ^ (SALT * 32'h9E37_79B9);
    end else begin
      int next;
      next = index;
      if (m_axis_tvalid && m_axis_tready) begin
        if (rewind) leftover++;
        else transfer_cycle.push_back(cycle);
        next = index + 1;
      end
      if (rewind && !(m_axis_tvalid && !m_axis_tready) &&
          (next >= beat_data.size() || beat_user[next][1])) begin
        rewind = 1'b0;
        next = 0;
        transfer_cycle.delete();
        foreach (job_stalls[j]) begin
          job_stalls[j]   = 0;
          start_stalls[j] = 0;
        end
      end
      if (m_axis_tvalid && !m_axis_tready) begin
        job_stalls[job_of_beat(index)]++;
        if (m_axis_tuser[1]) start_stalls[job_of_beat(index)]++;
      end else if (enable && next < beat_data.size() && (next_random() % 100) >= gap_percent)
      begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata  <= beat_data[next];
        m_axis_tkeep  <= beat_keep[next];
        m_axis_tuser  <= beat_user[next];
        m_axis_tlast  <= beat_last[next];
      end else begin
        m_axis_tvalid <= 1'b0;
      end
      index <= next;
    end
  end

endmodule
