// Register slice with a skid entry, full throughput, registered ready
module pud_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg             main_valid_reg;
  reg [WIDTH-1:0] main_data_reg;
  reg             skid_valid_reg;
  reg [WIDTH-1:0] skid_data_reg;
  reg             s_ready_reg;

  // The state steps without the reset gating, because reset overrides them,
  // and the data registers may load in reset
  wire push = s_valid && s_ready_reg;
  wire pop = main_valid_reg && m_ready;

  // Nothing is offered or taken while in reset
  assign s_ready = rst_n && s_ready_reg;
  assign m_valid = rst_n && main_valid_reg;
  assign m_data = main_data_reg;

  // Skid entry fills only when the output stalls, and ready follows it
  wire take_main = pop || !main_valid_reg;
  wire skid_valid_next = take_main ? 1'b0 : (skid_valid_reg || push);

  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else begin
      if (take_main) main_valid_reg <= skid_valid_reg || push;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg    <= !skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (take_main) begin
      main_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (push && !take_main) skid_data_reg <= s_data;
  end

endmodule
