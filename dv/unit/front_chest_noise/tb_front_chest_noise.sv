module tb_front_chest_noise;

  // the front_chest bench, run on the sweep with the noise tolerance set
  tb_front_chest u_bench ();

endmodule
