module tb_stores_macros;

  tb_stores u_stores ();

endmodule
