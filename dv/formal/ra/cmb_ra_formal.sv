// Proof harness: one analyzer under free passes, checked against one chosen failing cell
module cmb_ra_formal
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = TYPE_TA
) (
    input logic              clk,
    input logic              reset_request,
    input logic              start,
    input repair_t           live,
    input logic              fail_valid,
    input logic [ ROW_W-1:0] fail_row,
    input logic [DATA_W-1:0] fail_vector,
    input logic              finish,
    input logic [ ROW_W-1:0] watch_row,
    input logic [  IO_W-1:0] watch_io
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned ROWS = MEM_TYPES[TYPE].rows;
  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;
  localparam int unsigned LATENCY = 2 * SPARE_COLS + 5;

  // Reset in the first cycle, and wherever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  logic    done;
  logic    new_alloc;
  logic    unrepairable;
  repair_t solution;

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

  // The watched cell is fixed for the whole trace
  logic [ROW_W-1:0] first_watch_row;
  logic [ IO_W-1:0] first_watch_io;

  always_ff @(posedge clk) begin
    first_watch_row <= watch_row;
    first_watch_io  <= watch_io;
  end

  // Passes as the ports define them
  logic                pass_open;
  logic                pass_end;
  logic                waiting;
  logic                watch_fail;
  logic                seen;
  logic                ended_seen;
  repair_t             open_live;
  repair_t             ended_live;
  logic [LATENCY-1:0]  end_history;

  assign pass_end = finish && (pass_open || start);
  assign watch_fail = fail_valid && (pass_open || start) && fail_row == watch_row
      && fail_vector[watch_io];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open   <= 1'b0;
      waiting     <= 1'b0;
      seen        <= 1'b0;
      ended_seen  <= 1'b0;
      open_live   <= '0;
      ended_live  <= '0;
      end_history <= '0;
    end else begin
      pass_open <= start ? !finish : pass_open && !finish;
      if (start) open_live <= live;
      seen <= (seen && !start) || watch_fail;
      if (pass_end) begin
        waiting    <= 1'b1;
        ended_seen <= (seen && !start) || watch_fail;
        ended_live <= start ? live : open_live;
      end else if (done) begin
        waiting <= 1'b0;
      end
      end_history <= {end_history[LATENCY-2:0], pass_end};
    end
  end

  // Environment: one pass at a time, a well-formed register, rows and IOs of the type
  always_comb begin
    if (started) begin
      assume (watch_row == first_watch_row && watch_io == first_watch_io);
    end
    assume (watch_row < ROW_W'(ROWS) && watch_io < IO_W'(WIDTH));
    assume (fail_row < ROW_W'(ROWS));
    if (rst_n && waiting) assume (!start);
    for (int unsigned i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (i >= SPARE_ROWS) assume (live.rows[i] == '0);
      else assume (!(live.rows[i].enable && live.rows[i].retired) && live.rows[i].row < ROW_W'(ROWS));
    end
    for (int unsigned j = 0; j < MAX_SPARE_COLS; j++) begin
      if (j >= SPARE_COLS) assume (live.cols[j] == '0);
      else assume (!(live.cols[j].enable && live.cols[j].retired) && live.cols[j].io < IO_W'(WIDTH));
    end
  end

  // The watched cell lies on a spare that the solution enables and that was
  // free at the start of the pass
  logic covered;
  logic duplicate_new;

  always_comb begin
    covered = 1'b0;
    duplicate_new = 1'b0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if (solution.rows[i].enable && !solution.rows[i].retired && !ended_live.rows[i].enable
          && !ended_live.rows[i].retired && solution.rows[i].row == first_watch_row) begin
        covered = 1'b1;
      end
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        if (k != i && solution.rows[i].enable && solution.rows[k].enable
            && !ended_live.rows[i].enable && solution.rows[i].row == solution.rows[k].row) begin
          duplicate_new = 1'b1;
        end
      end
    end
    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      if (solution.cols[j].enable && !solution.cols[j].retired && !ended_live.cols[j].enable
          && !ended_live.cols[j].retired && solution.cols[j].io == first_watch_io) begin
        covered = 1'b1;
      end
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        if (k != j && solution.cols[j].enable && solution.cols[k].enable
            && !ended_live.cols[j].enable && solution.cols[j].io == solution.cols[k].io) begin
          duplicate_new = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      a_repaired_covered : assert (!(done && !unrepairable && ended_seen) || covered);
      a_clean_pass : assert (!(done && !unrepairable && !new_alloc) || !ended_seen);
      a_duplicate_new : assert (!(done && !unrepairable) || !duplicate_new);
      a_done_timing : assert (done == end_history[LATENCY-1]);
    end
  end

endmodule
