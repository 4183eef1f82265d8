// Inner decoder bench on the reduced-size build of one codeword a cycle.
module tb_ldpc_one;

  tb_ldpc #(
      .CODEWORDS(1)
  ) u_bench ();

endmodule
