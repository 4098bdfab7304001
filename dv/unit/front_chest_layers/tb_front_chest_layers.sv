module tb_front_chest_layers;

  // the front_chest bench, run on users with their own channels on every layer
  tb_front_chest u_bench ();

endmodule
