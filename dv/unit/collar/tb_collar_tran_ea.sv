// Transparent collar bench on the ECC type ea
module tb_collar_tran_ea;
  tb_collar_tran #(
      .TYPE(cmb_pkg::TYPE_EA)
  ) u_bench ();
endmodule
