module tb_front_chest_isolation;

  // the front_chest bench, run on frame pairs that differ in one user's channel
  tb_front_chest u_bench ();

endmodule
