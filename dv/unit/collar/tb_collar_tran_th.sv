// Transparent collar bench on the two-port type th, at latency 3
module tb_collar_tran_th;
  tb_collar_tran #(
      .TYPE(cmb_pkg::TYPE_TH)
  ) u_bench ();
endmodule
