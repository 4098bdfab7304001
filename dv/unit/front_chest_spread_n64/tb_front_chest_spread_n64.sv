module tb_front_chest_spread_n64;

  // the front_chest bench, run on two-path channels N/64 samples apart in every interval
  tb_front_chest u_bench ();

endmodule
