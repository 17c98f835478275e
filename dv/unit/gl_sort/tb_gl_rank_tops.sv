// Merge testbench sizes

module tb_gl_rank_pair;
  tb_gl_rank #(
      .N(2),
      .S(4),
      .K(4),
      .LANES(1),
      .ET_W(3)
  ) tb ();
endmodule

module tb_gl_rank_odd;
  tb_gl_rank #(
      .N(3),
      .S(6),
      .K(8),
      .LANES(2),
      .ET_W(4)
  ) tb ();
endmodule

module tb_gl_rank_short;
  tb_gl_rank #(
      .N(5),
      .S(2),
      .K(7),
      .LANES(2),
      .ET_W(5)
  ) tb ();
endmodule

module tb_gl_rank_jet;
  tb_gl_rank #(
      .N(6),
      .S(12),
      .K(12),
      .LANES(4),
      .ET_W(3)
  ) tb ();
endmodule
