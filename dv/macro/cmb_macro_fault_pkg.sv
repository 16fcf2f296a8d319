// Stuck cells of the fakeram7_2048x39 model, set by the testbench
package cmb_macro_fault_pkg;

  logic [38:0] lb_stuck_mask [2048] = '{default: '0};
  logic [38:0] lb_stuck_value[2048] = '{default: '0};

  function automatic void stick_lb(input logic [10:0] word, input logic [5:0] io, input bit value);
    lb_stuck_mask[word][io]  = 1'b1;
    lb_stuck_value[word][io] = value;
  endfunction

  function automatic void clear_lb();
    for (int word = 0; word < 2048; word++) begin
      lb_stuck_mask[word]  = '0;
      lb_stuck_value[word] = '0;
    end
  endfunction

endpackage
