// Proof harness: one repairable collar run pass after pass as a group and the scheduler run it,
// with free read data, checked against one chosen cell
module cmb_ra_pass_formal
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = TYPE_FA
) (
    input logic                 clk,
    input logic                 reset_request,
    input logic                 start_run,
    input logic                 launch_ready,
    input logic                 abort_request,
    input logic                 repair_mode,
    input logic    [PASS_W-1:0] max_passes,
    input logic                 chain_update,
    input repair_t              chain_value,
    input logic    [DATA_W-1:0] rd_data,
    input logic    [ ROW_W-1:0] watch_row,
    input logic    [  IO_W-1:0] watch_io
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned DEPTH = MEM_TYPES[TYPE].depth;
  localparam int unsigned ROWS = MEM_TYPES[TYPE].rows;
  localparam int unsigned LATENCY = MEM_TYPES[TYPE].latency;
  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;
  localparam int unsigned STEP_W = $clog2(DEPTH + 1);

  if (MEM_TYPES[TYPE].mux != 1 || MEM_TYPES[TYPE].row_twist != 0) begin : g_bad_type
    $error(
        "cmb_ra_pass_formal takes the address as the physical row, so it needs mux 1 and no row twist"
    );
  end

  // Reset in the first cycle, and wherever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  cmb_op_if op ();
  cmb_mem_if func ();
  cmb_mem_if mem ();
  cmb_fail_if fail ();

  logic    test_mode;
  logic    mem_req;
  repair_t repair_value;

  cmb_collar #(
      .TYPE(TYPE)
  ) u_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (op),
      .func        (func),
      .mem         (mem),
      .fail        (fail),
      .test_mode   (test_mode),
      .mem_req     (mem_req),
      .mem_grant   (1'b0),
      .chain_update(chain_update),
      .chain_value (chain_value),
      .repair_value(repair_value)
  );

  // Functional side idle, go/no-go diagnosis, and a collector that is never needed
  assign func.rd_en = 1'b0;
  assign func.rd_addr = '0;
  assign func.wr_en = 1'b0;
  assign func.wr_addr = '0;
  assign func.wr_data = '0;
  assign func.wr_mask = '0;
  assign func.rep_row_en = '0;
  assign func.rep_row = '0;
  assign func.rep_col_en = '0;
  assign func.rep_col_io = '0;
  assign fail.diag_mode = DIAG_GONOGO;
  assign fail.pop = 1'b0;

  // Every read returns free data, so every read can fail in any bits
  assign mem.rd_data = rd_data;

  // Group and context: START clears the results and puts the memory on the pending list, a
  // launch runs one pass of a read-only march, and a re-test goes back on the list when the
  // context is done
  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_LEAD,
    RUN_OPS,
    RUN_DRAIN,
    RUN_DONE
  } run_state_e;

  run_state_e              state;
  logic                    pending;
  logic                    aborting;
  logic                    power_up;
  logic       [STEP_W-1:0] step;
  logic                    launch;
  logic                    clear;

  assign clear  = start_run && state == RUN_IDLE && !op.busy;
  assign launch = launch_ready && pending && state == RUN_IDLE && !clear && !op.clear && !aborting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= RUN_IDLE;
      pending  <= 1'b0;
      aborting <= 1'b0;
      power_up <= 1'b1;
      step     <= '0;
    end else begin
      if (clear) begin
        pending  <= 1'b1;
        aborting <= 1'b0;
        power_up <= 1'b0;
      end else if (abort_request && !power_up) begin
        aborting <= 1'b1;
      end

      case (state)
        RUN_IDLE: begin
          if (launch) begin
            state   <= RUN_LEAD;
            pending <= 1'b0;
          end
        end
        RUN_LEAD: begin
          state <= RUN_OPS;
          step  <= '0;
        end
        RUN_OPS: begin
          step <= step + STEP_W'(1);
          if (step == STEP_W'(DEPTH - 1) || op.aborting) state <= RUN_DRAIN;
        end
        RUN_DRAIN: begin
          if (!op.busy) state <= RUN_DONE;
        end
        RUN_DONE: begin
          state <= RUN_IDLE;
          if (op.retest && !aborting) pending <= 1'b1;
        end
        default: state <= RUN_IDLE;
      endcase
    end
  end

  always_comb begin
    op.desc_valid = launch;
    op.desc = '0;
    op.desc.order = ORDER_UP;
    op.desc.walk = WALK_FAST_COL;
    op.desc.bg_set = BG_SOLID;
    op.desc.bg_mode = BGM_FIXED;
    op.desc.intra = INTRA_ALL;
    op.desc.loop_mode = LOOP_FIXED;

    op.op = '0;
    op.op.valid = state == RUN_OPS && !op.aborting;
    op.op.first = step == '0;
    op.op.last = 1'b1;
    op.op.src = SRC_D;
  end

  // The group registers test_en, clear and the abort flag, so test_en stays high up to the last op.
  // The context stops on the registered flag, as the real one does, so the collar always sees the
  // abort before test_en falls.
  logic test_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op.test_en  <= 1'b0;
      op.clear    <= 1'b0;
      op.aborting <= 1'b0;
      test_en_q   <= 1'b0;
    end else begin
      op.test_en <= launch || state == RUN_LEAD || (op.op.valid && step != STEP_W'(DEPTH - 1));
      op.clear <= clear;
      op.aborting <= aborting;
      test_en_q <= op.test_en;
    end
  end

  assign op.session = '0;
  assign op.repair_mode = repair_mode;
  assign op.max_passes = max_passes;
  assign op.transparent = 1'b0;
  assign op.infield = 1'b0;
  assign op.grant_expire = 1'b0;

  // Environment: one mode and one watched cell of the type for the trace, and a repair load only
  // at power-up
  logic              first_mode;
  logic [PASS_W-1:0] first_max_passes;
  logic [ ROW_W-1:0] first_watch_row;
  logic [  IO_W-1:0] first_watch_io;

  always_ff @(posedge clk) begin
    first_mode       <= repair_mode;
    first_max_passes <= max_passes;
    first_watch_row  <= watch_row;
    first_watch_io   <= watch_io;
  end

  always_comb begin
    if (started) begin
      assume (repair_mode == first_mode && max_passes == first_max_passes);
      assume (watch_row == first_watch_row && watch_io == first_watch_io);
    end
    assume (watch_row < ROW_W'(ROWS) && watch_io < IO_W'(WIDTH));
    if (!(rst_n && power_up)) assume (!chain_update);
  end

  // Reads at the pins, delayed to the cycle in which their data returns
  logic [LATENCY-1:0] read_valid;
  logic [ ADDR_W-1:0] read_addr  [LATENCY];
  logic               read_back;
  logic [  WIDTH-1:0] read_fail;
  logic               watch_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid[0] <= mem.rd_en && test_mode;
      for (int unsigned k = 1; k < LATENCY; k++) read_valid[k] <= read_valid[k-1];
    end
    read_addr[0] <= mem.rd_addr;
    for (int unsigned k = 1; k < LATENCY; k++) read_addr[k] <= read_addr[k-1];
  end

  // A solid background of D reads as 0, so every bit read as 1 is a fail
  assign read_back = read_valid[LATENCY-1];
  assign read_fail = read_back ? rd_data[WIDTH-1:0] : '0;
  assign watch_fail = read_back && read_addr[LATENCY-1] == ADDR_W'(first_watch_row)
      && rd_data[first_watch_io];

  // Fails since START, reads and fails of the last pass, launches since START
  // and the register at the start of the last pass
  logic                 seen;
  logic                 seen_last;
  logic    [STEP_W-1:0] reads_last;
  logic                 failed_last;
  logic    [PASS_W-1:0] launches;
  repair_t              begin_value;
  logic                 pass_begin;

  assign pass_begin = op.test_en && !test_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen        <= 1'b0;
      seen_last   <= 1'b0;
      reads_last  <= '0;
      failed_last <= 1'b0;
      launches    <= '0;
      begin_value <= '0;
    end else if (op.clear) begin
      seen        <= 1'b0;
      seen_last   <= 1'b0;
      reads_last  <= '0;
      failed_last <= 1'b0;
      launches    <= '0;
    end else begin
      if (watch_fail) seen <= 1'b1;
      if (pass_begin) begin
        seen_last   <= 1'b0;
        reads_last  <= '0;
        failed_last <= 1'b0;
        begin_value <= repair_value;
        if (launches != '1) launches <= launches + PASS_W'(1);
      end else begin
        if (watch_fail) seen_last <= 1'b1;
        if (read_fail != '0) failed_last <= 1'b1;
        if (read_back) reads_last <= reads_last + STEP_W'(1);
      end
    end
  end

  // The watched cell lies on a live spare of the register
  logic covered;

  always_comb begin
    covered = 1'b0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if (repair_value.rows[i].enable && !repair_value.rows[i].retired
          && repair_value.rows[i].row == first_watch_row) begin
        covered = 1'b1;
      end
    end
    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      if (repair_value.cols[j].enable && !repair_value.cols[j].retired
          && repair_value.cols[j].io == first_watch_io) begin
        covered = 1'b1;
      end
    end
  end

  // The status is checked where it is reported: REPAIRED as it rises, and a re-test once busy
  // drops after the soft repair
  logic [PASS_W-1:0] pass_limit;
  logic              repaired_q;
  logic              busy_q;
  logic              repaired_now;
  logic              retest_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repaired_q <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      repaired_q <= op.result.repaired;
      busy_q     <= op.busy;
    end
  end

  assign pass_limit   = (max_passes == '0) ? PASS_W'(1) : max_passes;
  assign repaired_now = op.result.repaired && !repaired_q;
  assign retest_now   = op.retest && !op.busy && busy_q;

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      a_repaired_covered : assert (!repaired_now || !seen || covered);
      a_repaired_checked : assert (!repaired_now || repair_value == begin_value);
      a_repaired_clean : assert (!repaired_now || (!failed_last && launches > PASS_W'(1)));
      a_repaired_or_unrepairable : assert (!(op.result.repaired && op.result.unrepairable));
      a_retest_covered : assert (!retest_now || !seen_last || covered);
      a_retest_limit : assert (!retest_now || launches < pass_limit);
      a_launch_limit : assert (!pass_begin || launches < pass_limit);
    end
  end

  // The end of a whole clean re-test after a soft repair that covered the watched cell
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      c_repaired_second :
      cover (repaired_now && launches == PASS_W'(2) && seen && reads_last == STEP_W'(DEPTH));
    end
  end

endmodule
