// One analyzer with the tasks that drive a pass and check its result
module tb_ra_smoke_unit
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input logic clk,
    input logic rst_n
);

  logic                 start;
  repair_t              live;
  logic                 fail_valid;
  logic    [ ROW_W-1:0] fail_row;
  logic    [DATA_W-1:0] fail_vector;
  logic                 finish;
  logic                 done;
  logic                 new_alloc;
  logic                 unrepairable;
  repair_t              solution;
  int                   errors;

  cmb_ra #(
      .TYPE(TYPE)
  ) u_ra (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .live        (live),
      .fail_valid  (fail_valid),
      .fail_row    (fail_row),
      .fail_vector (fail_vector),
      .finish      (finish),
      .done        (done),
      .new_alloc   (new_alloc),
      .unrepairable(unrepairable),
      .solution    (solution)
  );

  initial begin
    start = 1'b0;
    live = '0;
    fail_valid = 1'b0;
    fail_row = '0;
    fail_vector = '0;
    finish = 1'b0;
    errors = 0;
  end

  task automatic begin_pass(input repair_t value);
    @(negedge clk);
    start = 1'b1;
    live  = value;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Start and the first fail in one cycle
  task automatic begin_pass_with_fail(input repair_t value, input int unsigned row,
                                      input logic [DATA_W-1:0] vector);
    @(negedge clk);
    start = 1'b1;
    live = value;
    fail_valid = 1'b1;
    fail_row = ROW_W'(row);
    fail_vector = vector;
    @(negedge clk);
    start = 1'b0;
    fail_valid = 1'b0;
  endtask

  // The last fail in the cycle of finish
  task automatic last_fail(input int unsigned row, input logic [DATA_W-1:0] vector);
    finish = 1'b1;
    fail(row, vector);
  endtask

  task automatic fail(input int unsigned row, input logic [DATA_W-1:0] vector);
    fail_valid = 1'b1;
    fail_row = ROW_W'(row);
    fail_vector = vector;
    @(negedge clk);
    fail_valid = 1'b0;
  endtask

  task automatic end_pass(input string name, input logic expect_new,
                          input logic expect_unrepairable, input repair_t expect_solution);
    int cycles;
    if (!finish) begin
      finish = 1'b1;
      @(negedge clk);
    end
    finish = 1'b0;
    cycles = 1;
    while (!done && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    if (!done) begin
      $error("%s: no done", name);
      errors++;
    end else if (new_alloc !== expect_new || unrepairable !== expect_unrepairable
                 || solution !== expect_solution) begin
      $error("%s: new_alloc %b unrepairable %b solution %h, expected %b %b %h", name, new_alloc,
             unrepairable, solution, expect_new, expect_unrepairable, expect_solution);
      errors++;
    end else begin
      $display("%s: passed", name);
    end
  endtask

endmodule
