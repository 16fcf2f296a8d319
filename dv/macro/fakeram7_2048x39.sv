// Simulation model of the ASAP7 platform macro fakeram7_2048x39: one port, output held between reads.
// Cells named in cmb_macro_fault_pkg read their stuck value.
module fakeram7_2048x39
  import cmb_macro_fault_pkg::*;
(
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  logic [38:0] storage[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= (storage[addr_in] & ~lb_stuck_mask[addr_in]) | (lb_stuck_value[addr_in] & lb_stuck_mask[addr_in]);
    end
  end

endmodule
