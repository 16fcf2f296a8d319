// Request and grant handshake at the top's ports, on the collar side and on the functional side
module cmb_grant_checker #(
  parameter int unsigned MEMS = 1
) (
  input logic            clk,
  input logic            rst_n,
  input logic            check_en,
  // MODE.INFIELD as the host last wrote it; MODE is refused while busy, so it is the run's
  input logic            infield,
  // Functional-side rules per memory, cleared by a test that breaks them on purpose
  input logic [MEMS-1:0] functional_check,
  input logic [MEMS-1:0] mem_req,
  input logic [MEMS-1:0] mem_grant,
  input logic [MEMS-1:0] mem_test
);

  for (genvar m = 0; m < MEMS; m++) begin : g_mem

    // Collar side
    a_req_known :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en) !$isunknown(mem_req[m]))
    else $error("grant checker: mem %0d request unknown", m);

    a_req_after_low_grant :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
                     $rose(mem_req[m]) |-> !$past(mem_grant[m]))
    else $error("grant checker: mem %0d request rose after the grant was sampled high", m);

    a_test_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
                     infield && $rose(mem_test[m]) |-> $past(mem_req[m] && mem_grant[m]))
    else $error("grant checker: mem %0d took the macro without request and grant", m);

    a_req_held_in_test :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
                     infield && mem_test[m] |-> mem_req[m])
    else $error("grant checker: mem %0d in test mode with its request low", m);

    a_req_falls_after_test :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
                     $fell(mem_req[m]) |-> !mem_test[m])
    else $error("grant checker: mem %0d request fell with the macro still taken", m);

    a_req_low_outside_infield :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en) !infield |-> !mem_req[m])
    else $error("grant checker: mem %0d request high with INFIELD clear", m);

    // The first edge with reset low drops the request, so from the second one on it is low
    a_req_reset :
    assert property (@(posedge clk) disable iff (!check_en)
                     !rst_n && $past(!rst_n) |-> mem_req[m] === 1'b0)
    else $error("grant checker: mem %0d request high during reset", m);

    // Functional side
    a_grant_rises_with_req :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en || !functional_check[m])
                     $rose(mem_grant[m]) |-> $past(mem_req[m]))
    else $error("grant checker: mem %0d grant rose without a request", m);

    a_grant_falls_after_req :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en || !functional_check[m])
                     $fell(mem_grant[m]) |-> !$past(mem_req[m]))
    else $error("grant checker: mem %0d grant fell with the request high", m);

  end

endmodule

bind tb_top cmb_grant_checker #(
  .MEMS(NUM_MEMS)
) u_grant_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .check_en        (check_en),
  .infield         (tb_mode[MODE_INFIELD]),
  .functional_check(grant_functional_check),
  .mem_req         (mem_req),
  .mem_grant       (mem_grant),
  .mem_test        (mem_test)
);
