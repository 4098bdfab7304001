// The mapper sees through an assign and then loads the reset input with every
// register that takes it in, which puts a buffer in front of the gates that hold
// the block's ports low. A kept module is a boundary that it cannot see through.
(* keep_hierarchy *)
module bnc_reset_copy (
    input  logic i_rst_n,
    output logic o_rst_n
);

  assign o_rst_n = i_rst_n;

endmodule
