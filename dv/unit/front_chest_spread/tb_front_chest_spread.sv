module tb_front_chest_spread;

  // the front_chest bench, run on two-path channels at the supported delay spread
  tb_front_chest u_bench ();

endmodule
