// Control outputs of the synthesized netlist are known once reset ends
module pud_regs_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire enable,
    input wire quiesce,
    input wire slot_free_valid,
    input wire irq
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        enable,
        quiesce,
        slot_free_valid,
        irq
      }
  ))
  else $error("unknown control output after reset");

endmodule

bind pud_regs pud_regs_known_chk u_known_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .enable         (enable),
    .quiesce        (quiesce),
    .slot_free_valid(slot_free_valid),
    .irq            (irq)
);
