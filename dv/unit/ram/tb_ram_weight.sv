// Weight RAM access testbench top

module tb_ram_weight;
  tb_ram_shared #(
      .DEPTH(ery_pkg::ANOMALY_RAM_WORDS),
      .ROW_W(ery_pkg::ANOMALY_RAM_W)
  ) u_tb ();
endmodule
