// CORDIC testbench top at the MHT width

module tb_gl_cordic_mht;
  tb_gl_cordic #(.W(ery_gl_pkg::GL_MHT_W)) u_tb ();
endmodule
