// Shift network at 384 lanes: every s for a set of lifting sizes
module tb_shift;

  localparam LANES = 384;
  localparam WIDTH = 10;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg [8:0] zc = 9'd2;
  reg [8:0] s = 9'd0;
  reg [LANES*WIDTH-1:0] in_data = '0;
  wire [LANES*WIDTH-1:0] out_data;

  pud_shift #(
      .LANES(LANES),
      .WIDTH(WIDTH)
  ) dut (
      .clk     (clk),
      .zc      (zc),
      .s       (s),
      .in_data (in_data),
      .out_data(out_data)
  );

  bind pud_shift pud_shift_chk #(
      .LANES (LANES),
      .WIDTH (WIDTH),
      .CTRL_W(CTRL_W)
  ) u_shift_chk (
      .clk     (clk),
      .zc      (zc),
      .s       (s),
      .in_data (in_data),
      .out_data(out_data)
  );

  function automatic [LANES*WIDTH-1:0] rotate(input [LANES*WIDTH-1:0] data, input int size,
                                              input int amount);
    for (int lane = 0; lane < LANES; lane++) begin
      rotate[lane*WIDTH+:WIDTH] = (lane < size) ? data[((lane + amount) % size)*WIDTH+:WIDTH] : '0;
    end
  endfunction

  int sizes[] = '{2, 3, 7, 15, 16, 52, 128, 208, 240, 352, 383, 384};
  logic [LANES*WIDTH-1:0] expected[$];
  int checked = 0;
  int errors = 0;

  initial begin
    foreach (sizes[n]) begin
      for (int shift = 0; shift < sizes[n]; shift++) begin
        zc <= sizes[n];
        s  <= shift;
        for (int lane = 0; lane < LANES; lane++) in_data[lane*WIDTH+:WIDTH] <= $urandom;
        @(posedge clk);
      end
    end
    repeat (4) @(posedge clk);
    $display("%0d rotations checked, %0d errors", checked, errors);
    if (errors == 0) $display("shift test passed");
    else $error("shift test failed");
    $finish;
  end

  // Output three cycles after the input
  logic [LANES*WIDTH-1:0] pipe[0:2];
  logic [2:0] live = '0;
  always @(posedge clk) begin
    pipe[0] <= rotate(in_data, zc, s);
    pipe[1] <= pipe[0];
    pipe[2] <= pipe[1];
    live <= {live[1:0], 1'b1};
    if (live[2]) begin
      checked++;
      if (out_data !== pipe[2]) begin
        errors++;
        if (errors < 5) $error("zc %0d: output differs from rotation", zc);
      end
    end
  end

endmodule
