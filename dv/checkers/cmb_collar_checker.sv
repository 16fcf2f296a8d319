// Collar assertions: macro bus rules, read-to-result timing, busy and mode switch
module cmb_collar_checker
  import cmb_pkg::*;
#(
  parameter int unsigned TYPE = 0
) (
  input logic              clk,
  input logic              rst_n,

  // Group side
  input logic              test_en,
  input logic              op_valid,
  input logic              op_first,
  input logic              desc_valid,
  input logic              clear,
  input logic              busy,

  // Collar internals
  input logic              op_accept,
  input logic              issue,
  input logic              result_valid,
  input logic              test_mode,

  // Functional side
  input logic              func_rd_en,
  input logic [ADDR_W-1:0] func_rd_addr,
  input logic              func_wr_en,
  input logic [ADDR_W-1:0] func_wr_addr,
  input logic [DATA_W-1:0] func_wr_data,
  input logic [MASK_W-1:0] func_wr_mask,
  input logic [DATA_W-1:0] func_rd_data,

  // Macro side
  input logic              mem_rd_en,
  input logic [ADDR_W-1:0] mem_rd_addr,
  input logic              mem_wr_en,
  input logic [ADDR_W-1:0] mem_wr_addr,
  input logic [DATA_W-1:0] mem_wr_data,
  input logic [MASK_W-1:0] mem_wr_mask,
  input logic [DATA_W-1:0] mem_rd_data
);

  localparam int unsigned LATENCY = MEM_TYPES[TYPE].latency;
  localparam bit SINGLE_PORT = MEM_TYPES[TYPE].kind != MEM_1R1W;

  // Cycles from a read at the macro pins to its registered result
  localparam int unsigned READ_TO_RESULT = LATENCY + 3;

  localparam int unsigned REQUEST_W = 2 + 2 * ADDR_W + DATA_W + MASK_W;

  logic                      first_op;
  logic                      desc_seen;
  logic                      issue_q;
  logic                      busy_q;
  logic                      test_mode_q;
  logic [READ_TO_RESULT-1:0] read_history;
  logic [     REQUEST_W-1:0] func_request;
  logic [     REQUEST_W-1:0] mem_request;

  assign first_op = op_valid && op_first;

  // A descriptor must arrive before each pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seen <= 1'b0;
    end else if (desc_valid) begin
      desc_seen <= 1'b1;
    end else if (first_op) begin
      desc_seen <= 1'b0;
    end
  end

  // Last cycle's state, and the reads of the last cycles (bit k is k+1 cycles ago)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q      <= 1'b0;
      busy_q       <= 1'b0;
      test_mode_q  <= 1'b0;
      read_history <= '0;
    end else begin
      issue_q      <= issue;
      busy_q       <= busy;
      test_mode_q  <= test_mode;
      read_history <= {read_history[READ_TO_RESULT-2:0], test_mode && mem_rd_en};
    end
  end

  assign func_request = {
    func_rd_en, func_rd_addr, func_wr_en, func_wr_addr, func_wr_data, func_wr_mask
  };
  assign mem_request = {mem_rd_en, mem_rd_addr, mem_wr_en, mem_wr_addr, mem_wr_data, mem_wr_mask};

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Macro bus rules
  a_single_port :
  assert property (test_mode && SINGLE_PORT |-> !(mem_rd_en && mem_wr_en))
  else $error("collar: both enables on a single-port macro in test mode");

  a_one_op :
  assert property (test_mode |-> !(mem_rd_en && mem_wr_en))
  else $error("collar: more than one macro op in a cycle");

  a_op_from_issue :
  assert property (test_mode && (mem_rd_en || mem_wr_en) |-> issue_q)
  else $error("collar: macro op without an issued op");

  a_issue_to_pins :
  assert property (issue |=> test_mode && (mem_rd_en || mem_wr_en))
  else $error("collar: issued op missing at the macro pins");

  // Read to compare result
  a_read_result :
  assert property (test_mode && mem_rd_en |-> ##READ_TO_RESULT result_valid)
  else $error("collar: read result not %0d cycles after the read", READ_TO_RESULT);

  a_result_from_read :
  assert property (result_valid |-> read_history[READ_TO_RESULT-1])
  else $error("collar: read result without a read %0d cycles before", READ_TO_RESULT);

  // Functional mode
  a_passthrough :
  assert property (!test_mode |-> func_request == mem_request)
  else $error("collar: functional bus not passed through");

  a_read_data :
  assert property (func_rd_data === mem_rd_data)
  else $error("collar: read data not passed through");

  // Busy
  a_busy_accept :
  assert property (op_accept |=> busy)
  else $error("collar: accepted op not covered by busy");

  a_busy_read :
  assert property (test_mode && mem_rd_en |-> busy [* READ_TO_RESULT])
  else $error("collar: read in flight not covered by busy");

  a_busy_write :
  assert property (test_mode && mem_wr_en |-> busy)
  else $error("collar: write in flight not covered by busy");

  // Mode and group protocol
  a_no_op_idle :
  assert property (op_valid |-> test_en)
  else $error("collar: op while test_en is low");

  a_mode_switch :
  assert property (test_mode != test_mode_q |-> !busy_q)
  else $error("collar: mode switched with an op in flight");

  // Functional mode after every edge in reset, checked through the reset itself
  a_reset_mode :
  assert property (disable iff (1'b0) !rst_n |=> !test_mode)
  else $error("collar: still in test mode after a clock edge in reset");

  a_desc_lead :
  assert property (desc_valid |-> !first_op ##1 !first_op)
  else $error("collar: descriptor less than two cycles before the first op");

  a_desc_before_pass :
  assert property (first_op && test_en |-> desc_seen)
  else $error("collar: pass started without a descriptor");

  a_clear_idle :
  assert property (clear |-> !busy)
  else $error("collar: results cleared with an op in flight");

endmodule

bind cmb_collar cmb_collar_checker #(
  .TYPE(TYPE)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .test_en     (op.test_en),
  .op_valid    (op.op.valid),
  .op_first    (op.op.first),
  .desc_valid  (op.desc_valid),
  .clear       (op.clear),
  .busy        (op.busy),
  .op_accept   (op_accept),
  .issue       (issue),
  .result_valid(result_valid),
  .test_mode   (test_mode),
  .func_rd_en  (func.rd_en),
  .func_rd_addr(func.rd_addr),
  .func_wr_en  (func.wr_en),
  .func_wr_addr(func.wr_addr),
  .func_wr_data(func.wr_data),
  .func_wr_mask(func.wr_mask),
  .func_rd_data(func.rd_data),
  .mem_rd_en   (mem.rd_en),
  .mem_rd_addr (mem.rd_addr),
  .mem_wr_en   (mem.wr_en),
  .mem_wr_addr (mem.wr_addr),
  .mem_wr_data (mem.wr_data),
  .mem_wr_mask (mem.wr_mask),
  .mem_rd_data (mem.rd_data)
);
