// Pass, coverage and allocation checks for every cmb_ra instance
module cmb_ra_checker
  import cmb_pkg::*;
#(
    parameter  int unsigned TYPE   = 0,
    parameter  int unsigned ORDERS = 1,
    localparam int unsigned PICKS  = 2 * MEM_TYPES[TYPE].spare_cols
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 start,
    input repair_t              live,
    input logic                 fail_valid,
    input logic    [ ROW_W-1:0] fail_row,
    input logic    [DATA_W-1:0] fail_vector,
    input logic                 finish,
    input logic                 done,
    input logic                 new_alloc,
    input logic                 unrepairable,
    input repair_t              solution,
    input logic                 stage_valid   [ PICKS],
    input logic                 stage_start   [ PICKS],
    input logic                 stage_finish  [ PICKS],
    input logic                 sub_alive     [ORDERS],
    input logic    [       2:0] sub_rows_taken[ORDERS],
    input logic    [       1:0] sub_cols_taken[ORDERS],

    // Pick stages and sub-analyzers, for the facts that make the proof inductive
    input logic                                         in_start,
    input logic    [MEM_TYPES[TYPE].width-1:0]          stage_bits    [ PICKS],
    input logic    [                  IO_W-1:0]         stage_io      [ PICKS] [PICKS],
    input logic    [                 PICKS-1:0]         stage_found   [ PICKS],
    input logic    [                       2:0]         free_rows,
    input logic    [                       1:0]         free_cols,
    input logic    [                 ROW_W-1:0]         sub_new_rows  [ORDERS] [MEM_TYPES[TYPE].spare_rows],
    input logic    [                  IO_W-1:0]         sub_new_cols  [ORDERS] [MEM_TYPES[TYPE].spare_cols]
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;
  localparam int unsigned LATENCY = 2 * SPARE_COLS + 5;

  // Fails of the open pass, and of the pass waiting for its result
  logic                 pass_open;
  logic                 pass_end;
  repair_t              open_live;
  logic    [ ROW_W-1:0] open_rows    [$];
  logic    [DATA_W-1:0] open_vectors [$];
  repair_t              ended_live;
  logic    [ ROW_W-1:0] ended_rows   [$];
  logic    [DATA_W-1:0] ended_vectors[$];

  assign pass_end = finish && (pass_open || start);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_open <= 1'b0;
      open_rows.delete();
      open_vectors.delete();
    end else begin
      if (start) begin
        open_live = live;
        open_rows.delete();
        open_vectors.delete();
      end
      if (fail_valid && (pass_open || start)) begin
        open_rows.push_back(fail_row);
        open_vectors.push_back(fail_vector);
      end
      if (pass_end) begin
        ended_live = open_live;
        ended_rows = open_rows;
        ended_vectors = open_vectors;
      end
      pass_open <= start ? !finish : pass_open && !finish;
    end
  end

  function automatic logic row_live(input spare_row_t spare);
    return spare.enable && !spare.retired;
  endfunction

  function automatic logic col_live(input spare_col_t spare);
    return spare.enable && !spare.retired;
  endfunction

  // A fail is covered only by a spare that the solution enables and that was
  // free at the start, because the pass ran with the live spares applied
  logic uncovered_fail;
  logic any_fail;

  always_comb begin
    uncovered_fail = 1'b0;
    any_fail = ended_rows.size() != 0;
    foreach (ended_rows[f]) begin
      for (int unsigned b = 0; b < WIDTH; b++) begin
        if (ended_vectors[f][b]) begin
          logic covered;
          covered = 1'b0;
          for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
            if (row_live(
                    solution.rows[i]
                ) && !ended_live.rows[i].enable && solution.rows[i].row == ended_rows[f])
              covered = 1'b1;
          end
          for (int unsigned j = 0; j < SPARE_COLS; j++) begin
            if (col_live(
                    solution.cols[j]
                ) && !ended_live.cols[j].enable && solution.cols[j].io == IO_W'(b))
              covered = 1'b1;
          end
          if (!covered) uncovered_fail = 1'b1;
        end
      end
    end
  end

  // Spare bookkeeping of the solution against the live register
  logic spare_reused;
  logic duplicate_new;
  logic retire_unreplaced;
  logic spare_changed;
  logic beyond_set;
  logic retired_now;

  always_comb begin
    spare_reused = 1'b0;
    duplicate_new = 1'b0;
    retire_unreplaced = 1'b0;
    spare_changed = 1'b0;
    beyond_set = 1'b0;
    retired_now = 1'b0;

    for (int unsigned i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (i >= SPARE_ROWS) begin
        if (solution.rows[i] != '0) beyond_set = 1'b1;
      end else begin
        if (solution.rows[i].enable != ended_live.rows[i].enable
            || solution.rows[i].retired != ended_live.rows[i].retired)
          spare_changed = 1'b1;
        // a new spare comes from a free one; a retired one stays as it was
        if (solution.rows[i].enable && !ended_live.rows[i].enable
            && (solution.rows[i].retired || ended_live.rows[i].retired))
          spare_reused = 1'b1;
        if (ended_live.rows[i].retired && solution.rows[i] != ended_live.rows[i])
          spare_reused = 1'b1;
        if (row_live(ended_live.rows[i]) && solution.rows[i].retired) begin
          logic replaced;
          retired_now = 1'b1;
          replaced = 1'b0;
          for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
            if (row_live(
                    solution.rows[k]
                ) && !ended_live.rows[k].enable && solution.rows[k].row == ended_live.rows[i].row)
              replaced = 1'b1;
          end
          if (!replaced) retire_unreplaced = 1'b1;
        end
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          if (k != i && row_live(
                  solution.rows[i]
              ) && row_live(
                  solution.rows[k]
              ) && !ended_live.rows[i].enable && solution.rows[i].row == solution.rows[k].row) begin
            duplicate_new = 1'b1;
          end
        end
      end
    end

    for (int unsigned j = 0; j < MAX_SPARE_COLS; j++) begin
      if (j >= SPARE_COLS) begin
        if (solution.cols[j] != '0) beyond_set = 1'b1;
      end else begin
        if (solution.cols[j].enable != ended_live.cols[j].enable
            || solution.cols[j].retired != ended_live.cols[j].retired)
          spare_changed = 1'b1;
        if (solution.cols[j].enable && !ended_live.cols[j].enable
            && (solution.cols[j].retired || ended_live.cols[j].retired))
          spare_reused = 1'b1;
        if (ended_live.cols[j].retired && solution.cols[j] != ended_live.cols[j])
          spare_reused = 1'b1;
        if (col_live(ended_live.cols[j]) && solution.cols[j].retired) begin
          logic replaced;
          retired_now = 1'b1;
          replaced = 1'b0;
          for (int unsigned k = 0; k < SPARE_COLS; k++) begin
            if (col_live(
                    solution.cols[k]
                ) && !ended_live.cols[k].enable && solution.cols[k].io == ended_live.cols[j].io)
              replaced = 1'b1;
          end
          if (!replaced) retire_unreplaced = 1'b1;
        end
        for (int unsigned k = 0; k < SPARE_COLS; k++) begin
          if (k != j && col_live(
                  solution.cols[j]
              ) && col_live(
                  solution.cols[k]
              ) && !ended_live.cols[j].enable && solution.cols[j].io == solution.cols[k].io) begin
            duplicate_new = 1'b1;
          end
        end
      end
    end
  end

  // Flags presented at the ports; bit n is n + 1 cycles old
  logic [PICKS:0] sent_valid;
  logic [PICKS:0] sent_start;
  logic [PICKS:0] sent_finish;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_valid  <= '0;
      sent_start  <= '0;
      sent_finish <= '0;
    end else begin
      sent_valid  <= {sent_valid[PICKS-1:0], fail_valid};
      sent_start  <= {sent_start[PICKS-1:0], start};
      sent_finish <= {sent_finish[PICKS-1:0], finish};
    end
  end

  // Reset state until the first start, and the result until the first done
  logic started;
  logic done_seen;
  logic subs_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b0;
      done_seen <= 1'b0;
    end else begin
      if (start) started <= 1'b1;
      if (done) done_seen <= 1'b1;
    end
  end

  always_comb begin
    subs_reset = 1'b1;
    for (int unsigned s = 0; s < ORDERS; s++) begin
      if (sub_alive[s] !== 1'b1 || sub_rows_taken[s] !== '0 || sub_cols_taken[s] !== '0)
        subs_reset = 1'b0;
    end
  end

  // Timing of the result
  a_done_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> ##LATENCY done);
  a_done_from_finish :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(pass_end, LATENCY));
  a_start_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> ##1 !start [* LATENCY]);

  // Reset state
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> subs_reset && !done);
  a_reset_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_seen && !done |-> !new_alloc && !unrepairable && solution == '0);

  // The pick stages are a delay line that holds nothing from before reset
  for (genvar k = 0; k < PICKS; k++) begin : g_stage
    a_stage_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        {stage_valid[k], stage_start[k], stage_finish[k]}
        === {sent_valid[k+1], sent_start[k+1], sent_finish[k+1]})
    else $error("pick stage %0d does not hold the flags presented %0d cycles before", k, k + 2);
  end

  // Coverage of the pass's fails
  a_repaired_covered :
  assert property (@(posedge clk) disable iff (!rst_n) done && !unrepairable |-> !uncovered_fail);
  a_clean_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !unrepairable && !new_alloc |-> !any_fail);

  // Allocation rules
  a_new_alloc_flag :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> new_alloc == spare_changed);
  a_unrepairable_live :
  assert property (@(posedge clk) disable iff (!rst_n) done && unrepairable |-> !spare_changed);
  a_spare_reused :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !spare_reused);
  a_duplicate_new :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !duplicate_new);
  a_retire_replaced :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !retire_unreplaced);
  a_beyond_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !beyond_set);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {done, new_alloc, unrepairable}
  ));

  // Pick order of every valid stage, and the sub-analyzers' own spares
  logic picks_ordered;
  logic start_pending;
  logic subs_counted;
  logic subs_distinct;

  always_comb begin
    picks_ordered = 1'b1;
    start_pending = in_start;
    for (int unsigned k = 0; k < PICKS; k++) begin
      if (stage_start[k]) start_pending = 1'b1;
      if (stage_valid[k] === 1'b1) begin
        for (int unsigned j = 0; j < PICKS; j++) begin
          if (j > k && stage_found[k][j]) picks_ordered = 1'b0;
          if (j <= k && stage_bits[k] != '0 && !stage_found[k][j]) picks_ordered = 1'b0;
          if (stage_found[k][j]) begin
            if (stage_io[k][j] >= IO_W'(WIDTH)) picks_ordered = 1'b0;
            for (int unsigned b = 0; b < WIDTH; b++) begin
              if (stage_bits[k][b] && IO_W'(b) <= stage_io[k][j]) picks_ordered = 1'b0;
            end
            for (int unsigned i = 0; i < j; i++) begin
              if (!stage_found[k][i] || stage_io[k][i] >= stage_io[k][j]) picks_ordered = 1'b0;
            end
          end
        end
      end
    end

    subs_counted  = 1'b1;
    subs_distinct = 1'b1;
    for (int unsigned s = 0; s < ORDERS; s++) begin
      if (!start_pending && (sub_rows_taken[s] > free_rows || sub_cols_taken[s] > free_cols)) begin
        subs_counted = 1'b0;
      end
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        for (int unsigned m = 0; m < k; m++) begin
          if (3'(k) < sub_rows_taken[s] && sub_new_rows[s][k] == sub_new_rows[s][m]) begin
            subs_distinct = 1'b0;
          end
        end
      end
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        if (2'(k) < sub_cols_taken[s] && sub_new_cols[s][k] >= IO_W'(WIDTH)) subs_distinct = 1'b0;
        for (int unsigned m = 0; m < k; m++) begin
          if (2'(k) < sub_cols_taken[s] && sub_new_cols[s][k] == sub_new_cols[s][m]) begin
            subs_distinct = 1'b0;
          end
        end
      end
    end
  end

  a_picks :
  assert property (@(posedge clk) disable iff (!rst_n) picks_ordered);
  // A restart on its way down the pick stages has already changed the free
  // counts, so the sub-analyzers are held to them only with none in flight
  a_sub_counts :
  assert property (@(posedge clk) disable iff (!rst_n) subs_counted);
  a_sub_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) subs_distinct);

  c_unrepairable :
  cover property (@(posedge clk) disable iff (!rst_n) done && unrepairable);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) done && retired_now);

endmodule

bind cmb_ra cmb_ra_checker #(
    .TYPE  (TYPE),
    .ORDERS(ORDERS)
) u_ra_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .live          (live),
    .fail_valid    (fail_valid),
    .fail_row      (fail_row),
    .fail_vector   (fail_vector),
    .finish        (finish),
    .done          (done),
    .new_alloc     (new_alloc),
    .unrepairable  (unrepairable),
    .solution      (solution),
    .stage_valid   (stage_valid),
    .stage_start   (stage_start),
    .stage_finish  (stage_finish),
    .sub_alive     (sub_alive),
    .sub_rows_taken(sub_rows_taken),
    .sub_cols_taken(sub_cols_taken),
    .in_start      (in_start),
    .stage_bits    (stage_bits),
    .stage_io      (stage_io),
    .stage_found   (stage_found),
    .free_rows     (free_rows),
    .free_cols     (free_cols),
    .sub_new_rows  (sub_new_rows),
    .sub_new_cols  (sub_new_cols)
);

// Repair status of a collar against every fail read since START
module cmb_ra_repair_checker
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear,
    input logic                                test_en,
    input logic                                busy,
    input logic                                retest,
    input logic                                repaired,
    input logic                                unrepairable,
    input logic    [               PASS_W-1:0] max_passes,
    input repair_t                             repair_value,
    input logic                                read_valid,
    input logic    [                ROW_W-1:0] read_row,
    input logic    [MEM_TYPES[TYPE].width-1:0] read_fail
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;

  // Failing bits per physical row since START, and in the last pass
  logic    [WIDTH-1:0] seen_rows   [logic [ROW_W-1:0]];
  logic    [WIDTH-1:0] last_rows   [logic [ROW_W-1:0]];
  logic                failed_last;
  logic    [ PASS_W:0] launches;
  logic                test_en_q;
  logic                busy_q;
  logic                repaired_q;
  repair_t             begin_value;
  logic                pass_begin;

  assign pass_begin = test_en && !test_en_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_rows.delete();
      last_rows.delete();
      failed_last <= 1'b0;
      launches    <= '0;
      test_en_q   <= 1'b0;
      busy_q      <= 1'b0;
      repaired_q  <= 1'b0;
      begin_value <= '0;
    end else begin
      test_en_q  <= test_en;
      busy_q     <= busy;
      repaired_q <= repaired;
      if (clear) begin
        seen_rows.delete();
        last_rows.delete();
        failed_last <= 1'b0;
        launches    <= '0;
      end else if (pass_begin) begin
        last_rows.delete();
        failed_last <= 1'b0;
        begin_value <= repair_value;
        launches    <= launches + 1'b1;
      end else if (read_valid && read_fail != '0) begin
        seen_rows[read_row] = (seen_rows.exists(read_row) ? seen_rows[read_row] : '0) | read_fail;
        last_rows[read_row] = (last_rows.exists(read_row) ? last_rows[read_row] : '0) | read_fail;
        failed_last <= 1'b1;
      end
    end
  end

  function automatic logic on_live_spare(input repair_t value, input logic [ROW_W-1:0] row,
                                         input int unsigned io);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if (value.rows[i].enable && !value.rows[i].retired && value.rows[i].row == row) hit = 1'b1;
    end
    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      if (value.cols[j].enable && !value.cols[j].retired && value.cols[j].io == IO_W'(io))
        hit = 1'b1;
    end
    return hit;
  endfunction

  // The status is checked where it is reported: REPAIRED as it rises, and a
  // re-test once busy drops after the soft repair. The cells are compared in a
  // clocked block, because Verilator cannot order a combinational read of the
  // maps, so these two results are asserted a cycle later.
  logic repaired_now;
  logic retest_now;
  logic repaired_late;
  logic retest_late;
  logic seen_uncovered;
  logic last_uncovered;

  assign repaired_now = repaired && !repaired_q;
  assign retest_now   = retest && !busy && busy_q;

  always @(posedge clk) begin
    repaired_late  <= rst_n && repaired_now;
    retest_late    <= rst_n && retest_now;
    seen_uncovered <= 1'b0;
    last_uncovered <= 1'b0;
    if (repaired_now) begin
      foreach (seen_rows[row]) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (seen_rows[row][b] && !on_live_spare(repair_value, row, b)) seen_uncovered <= 1'b1;
        end
      end
    end
    if (retest_now) begin
      foreach (last_rows[row]) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (last_rows[row][b] && !on_live_spare(repair_value, row, b)) last_uncovered <= 1'b1;
        end
      end
    end
  end

  logic [PASS_W:0] pass_limit;

  assign pass_limit = (max_passes == '0) ? (PASS_W + 1)'(1) : (PASS_W + 1)'(max_passes);

  a_repaired_covered :
  assert property (@(posedge clk) disable iff (!rst_n) repaired_late |-> !seen_uncovered)
  else $error("collar: REPAIRED with a failing cell of this START on no live spare");
  a_repaired_checked :
  assert property (@(posedge clk) disable iff (!rst_n) repaired_now |-> repair_value == begin_value)
  else $error("collar: REPAIRED with a repair register other than the one the re-test ran with");
  a_repaired_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      repaired_now |-> !failed_last && launches > (PASS_W + 1)'(1))
  else $error("collar: REPAIRED without a clean re-test");
  a_repaired_or_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n) !(repaired && unrepairable));
  a_retest_covered :
  assert property (@(posedge clk) disable iff (!rst_n) retest_late |-> !last_uncovered)
  else $error("collar: re-test asked for with a fail of the pass on no live spare");
  a_retest_limit :
  assert property (@(posedge clk) disable iff (!rst_n) retest_now |-> launches < pass_limit);
  // MODE can change between runs, so the limit is taken at each launch
  a_launch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pass_begin |-> launches < pass_limit);

  c_repaired_after_retest :
  cover property (@(posedge clk) disable iff (!rst_n) repaired_now && launches == (PASS_W + 1)'(2));

endmodule

bind cmb_collar cmb_ra_repair_checker #(
    .TYPE(TYPE)
) u_ra_repair_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (op.clear),
    .test_en     (op.test_en),
    .busy        (op.busy),
    .retest      (op.retest),
    .repaired    (op.result.repaired),
    .unrepairable(op.result.unrepairable),
    .max_passes  (op.max_passes),
    .repair_value(repair_value),
    .read_valid  (capture_valid),
    .read_row    (capture_log.row),
    .read_fail   (capture_data ^ capture_expect)
);
