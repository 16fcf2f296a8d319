// Transparent collar bench on the ECC type eb
module tb_collar_tran_eb;
  tb_collar_tran #(
      .TYPE(cmb_pkg::TYPE_EB)
  ) u_bench ();
endmodule
