// CORDIC testbench top at the MET width

module tb_gl_cordic_met;
  tb_gl_cordic #(.W(ery_gl_pkg::GL_MET_W)) u_tb ();
endmodule
