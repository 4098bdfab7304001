module tb_front_chest_sizes;

  // the front_chest bench, run on back-to-back frames of different sizes
  tb_front_chest u_bench ();

endmodule
