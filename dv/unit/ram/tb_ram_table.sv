// Delta-eta table access testbench top

module tb_ram_table;
  tb_ram_shared #(
      .DEPTH(ery_pkg::DETA_RAM_WORDS),
      .ROW_W(ery_pkg::DETA_RAM_W)
  ) u_tb ();
endmodule
