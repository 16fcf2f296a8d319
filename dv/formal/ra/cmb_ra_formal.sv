// Proof harness: one analyzer under free passes, checked against one chosen failing cell
module cmb_ra_formal
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE    = TYPE_TA,
    parameter bit          HELPERS = 1'b0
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

  // Helper invariants for the unbounded proof (HELPERS set). They tie the
  // analyzer's pipeline and sub-analyzers to delayed copies of our own pass
  // tracking, so that every property is inductive over one or two cycles.
  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned result;
    result = 1;
    for (int unsigned i = 1; i <= k; i++) result = result * (n - k + i) / i;
    return result;
  endfunction

  localparam int unsigned PICKS = 2 * SPARE_COLS;
  localparam int unsigned LAST = PICKS - 1;
  localparam int unsigned DELAY = PICKS + 1;
  localparam int unsigned ORDERS = binomial(SPARE_ROWS + SPARE_COLS, SPARE_ROWS);

  // Entry i holds the value of i + 1 cycles ago
  logic [DELAY-1:0] start_line;
  logic [DELAY-1:0] finish_line;
  logic [DELAY-1:0] valid_line;
  logic [DELAY-1:0] open_line;
  logic [DELAY-1:0] watch_line;
  logic             sub_seen;
  logic             rst_last = 1'b0;

  always_ff @(posedge clk) rst_last <= rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_line  <= '0;
      finish_line <= '0;
      valid_line  <= '0;
      open_line   <= '0;
      watch_line  <= '0;
      sub_seen    <= 1'b0;
    end else begin
      start_line  <= {start_line[DELAY-2:0], start};
      finish_line <= {finish_line[DELAY-2:0], finish};
      valid_line  <= {valid_line[DELAY-2:0], fail_valid};
      open_line   <= {open_line[DELAY-2:0], pass_open};
      watch_line  <= {watch_line[DELAY-2:0], watch_fail};
      sub_seen    <= (sub_seen && !u_ra.stage_start[LAST]) || watch_line[DELAY-1];
    end
  end

  logic [2:0] free_rows_live;
  logic [1:0] free_cols_live;
  logic       lines_match;
  logic       start_pending;
  logic       picks_ordered;
  logic       watch_in_flight;
  logic       subs_counted;
  logic       subs_distinct;
  logic       subs_cover;
  logic       ranks_match;
  logic       win_sound;
  logic       quiet_after_end;
  logic       window_line;
  logic       expect_seen;
  logic       live_formed;

  always_comb begin
    free_rows_live = '0;
    free_cols_live = '0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      free_rows_live += 3'(!open_live.rows[i].enable && !open_live.rows[i].retired);
    end
    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      free_cols_live += 2'(!open_live.cols[j].enable && !open_live.cols[j].retired);
    end

    // Our own pass window and pass ends along the delay lines
    window_line = (pass_open == (start_line[0] ? !finish_line[0] : open_line[0] && !finish_line[0]));
    for (int unsigned i = 0; i < DELAY; i++) begin
      if (end_history[i] != (finish_line[i] && (open_line[i] || start_line[i]))) window_line = 1'b0;
      if (watch_line[i] && !(valid_line[i] && (open_line[i] || start_line[i]))) window_line = 1'b0;
      if (i + 1 < DELAY && open_line[i] != (start_line[i+1] ? !finish_line[i+1]
                                            : open_line[i+1] && !finish_line[i+1])) begin
        window_line = 1'b0;
      end
    end

    // The live register of the pass obeys the same rules as the port
    live_formed = 1'b1;
    for (int unsigned i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (i >= SPARE_ROWS) begin
        if (open_live.rows[i] != '0) live_formed = 1'b0;
      end else if ((open_live.rows[i].enable && open_live.rows[i].retired)
                   || open_live.rows[i].row >= ROW_W'(ROWS)) begin
        live_formed = 1'b0;
      end
    end
    for (int unsigned j = 0; j < MAX_SPARE_COLS; j++) begin
      if (j >= SPARE_COLS) begin
        if (open_live.cols[j] != '0) live_formed = 1'b0;
      end else if ((open_live.cols[j].enable && open_live.cols[j].retired)
                   || open_live.cols[j].io >= IO_W'(WIDTH)) begin
        live_formed = 1'b0;
      end
    end

    // The watched cell failed in this pass: in a read the sub-analyzers have
    // taken, or in one on its way since the latest start
    expect_seen = sub_seen;
    for (int i = DELAY - 1; i >= 0; i--) begin
      if (start_line[i]) expect_seen = 1'b0;
      if (watch_line[i]) expect_seen = 1'b1;
    end

    // No start and no watched fail after a pass end, until its done
    quiet_after_end = 1'b1;
    for (int unsigned j = 1; j < LATENCY; j++) begin
      for (int unsigned i = 0; i < j && i < DELAY; i++) begin
        if (end_history[j] && (start_line[i] || watch_line[i])) quiet_after_end = 1'b0;
      end
    end

    // Control bits of every stage are plain delays of the ports
    lines_match = u_ra.in_start == start_line[0] && u_ra.in_finish == finish_line[0]
        && u_ra.in_valid == valid_line[0] && u_ra.pass_open == open_line[DELAY-1];
    start_pending = u_ra.in_start;
    for (int unsigned k = 0; k < PICKS; k++) begin
      if (u_ra.stage_start[k] != start_line[k+1] || u_ra.stage_finish[k] != finish_line[k+1]
          || u_ra.stage_valid[k] != valid_line[k+1]) begin
        lines_match = 1'b0;
      end
      if (u_ra.stage_start[k]) start_pending = 1'b1;
    end

    // Picks of a valid stage: found ones first, rising, below every bit left
    picks_ordered = 1'b1;
    for (int unsigned k = 0; k < PICKS; k++) begin
      if (u_ra.stage_valid[k]) begin
        for (int unsigned j = 0; j < PICKS; j++) begin
          if (j > k && u_ra.stage_found[k][j]) picks_ordered = 1'b0;
          if (j <= k && u_ra.stage_bits[k] != '0 && !u_ra.stage_found[k][j]) picks_ordered = 1'b0;
          if (u_ra.stage_found[k][j]) begin
            if (u_ra.stage_io[k][j] >= IO_W'(WIDTH)) picks_ordered = 1'b0;
            for (int unsigned b = 0; b < WIDTH; b++) begin
              if (u_ra.stage_bits[k][b] && IO_W'(b) <= u_ra.stage_io[k][j]) picks_ordered = 1'b0;
            end
            for (int unsigned i = 0; i < j; i++) begin
              if (!u_ra.stage_found[k][i] || u_ra.stage_io[k][i] >= u_ra.stage_io[k][j]) begin
                picks_ordered = 1'b0;
              end
            end
          end
        end
      end
    end

    // A failing read of the watched cell on its way to the sub-analyzers
    watch_in_flight = !watch_line[0]
        || (u_ra.in_valid && u_ra.in_row == watch_row && u_ra.in_bits[watch_io]);
    for (int unsigned k = 0; k < PICKS; k++) begin
      if (watch_line[k+1]) begin
        logic picked;
        picked = 1'b0;
        for (int unsigned j = 0; j <= k; j++) begin
          if (u_ra.stage_found[k][j] && u_ra.stage_io[k][j] == watch_io) picked = 1'b1;
        end
        if (!u_ra.stage_valid[k] || u_ra.stage_row[k] != watch_row
            || !(picked || u_ra.stage_bits[k][watch_io])) begin
          watch_in_flight = 1'b0;
        end
      end
    end

    // Sub-analyzers: counts within the free spares, distinct new spares, and
    // the watched cell covered once its read has been taken in. A restart on
    // its way down the pipeline has already changed the free counts, and the
    // sub-analyzers can then take more than is free, until the restart
    // clears them.
    subs_counted = 1'b1;
    subs_distinct = 1'b1;
    subs_cover = 1'b1;
    for (int unsigned s = 0; s < ORDERS; s++) begin
      logic hit;
      if (!start_pending && (u_ra.sub_rows_taken[s] > u_ra.free_rows
                             || u_ra.sub_cols_taken[s] > u_ra.free_cols)) begin
        subs_counted = 1'b0;
      end
      hit = 1'b0;
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        if (3'(k) < u_ra.sub_rows_taken[s] && u_ra.sub_new_rows[s][k] == watch_row) hit = 1'b1;
        for (int unsigned m = 0; m < k; m++) begin
          if (3'(k) < u_ra.sub_rows_taken[s]
              && u_ra.sub_new_rows[s][k] == u_ra.sub_new_rows[s][m]) begin
            subs_distinct = 1'b0;
          end
        end
      end
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        if (2'(k) < u_ra.sub_cols_taken[s] && u_ra.sub_new_cols[s][k] == watch_io) hit = 1'b1;
        if (2'(k) < u_ra.sub_cols_taken[s] && u_ra.sub_new_cols[s][k] >= IO_W'(WIDTH)) begin
          subs_distinct = 1'b0;
        end
        for (int unsigned m = 0; m < k; m++) begin
          if (2'(k) < u_ra.sub_cols_taken[s]
              && u_ra.sub_new_cols[s][k] == u_ra.sub_new_cols[s][m]) begin
            subs_distinct = 1'b0;
          end
        end
      end
      if (!start_pending && sub_seen && u_ra.sub_alive[s] && !hit) subs_cover = 1'b0;
    end

    // Ranking and winner, while the sub-analyzers hold the ended pass
    ranks_match = 1'b1;
    if (u_ra.rank_valid) begin
      for (int unsigned s = 0; s < ORDERS; s++) begin
        if (u_ra.rank_key[s] != {!u_ra.sub_alive[s], u_ra.sub_new_spares[s]}) ranks_match = 1'b0;
      end
    end
    win_sound = 1'b1;
    if (u_ra.win_valid && u_ra.win_found) begin
      logic hit;
      hit = 1'b0;
      if (u_ra.win_rows_taken > u_ra.free_rows || u_ra.win_cols_taken > u_ra.free_cols) begin
        win_sound = 1'b0;
      end
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        if (3'(k) < u_ra.win_rows_taken && u_ra.win_new_rows[k] == watch_row) hit = 1'b1;
        for (int unsigned m = 0; m < k; m++) begin
          if (3'(k) < u_ra.win_rows_taken && u_ra.win_new_rows[k] == u_ra.win_new_rows[m]) begin
            win_sound = 1'b0;
          end
        end
      end
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        if (2'(k) < u_ra.win_cols_taken && u_ra.win_new_cols[k] == watch_io) hit = 1'b1;
        for (int unsigned m = 0; m < k; m++) begin
          if (2'(k) < u_ra.win_cols_taken && u_ra.win_new_cols[k] == u_ra.win_new_cols[m]) begin
            win_sound = 1'b0;
          end
        end
      end
      if (ended_seen && !hit) win_sound = 1'b0;
    end
  end

  always_comb begin
    if (HELPERS && rst_n) begin
      a_lines : assert (lines_match);
      a_window_line : assert (window_line);
      a_after_reset :
      assert (rst_last || (end_history == '0 && start_line == '0 && watch_line == '0 && !waiting
                           && !sub_seen && !seen));
      a_live_copy : assert (u_ra.live_q == open_live && live_formed);
      a_free_copy :
      assert (u_ra.free_rows <= 3'(SPARE_ROWS) && u_ra.free_cols <= 2'(SPARE_COLS)
              && (u_ra.in_start || !rst_last
                  || (u_ra.free_rows == free_rows_live && u_ra.free_cols == free_cols_live)));
      a_ends :
      assert (u_ra.finish_seen == end_history[PICKS+1] && u_ra.rank_valid == end_history[PICKS+2]
              && u_ra.win_valid == end_history[PICKS+3]);
      a_waiting :
      assert (waiting == (end_history != '0) && (end_history & (end_history - 1'b1)) == '0
              && !(waiting && pass_open));
      a_quiet_after_end : assert (quiet_after_end);
      a_ended_copy : assert (!waiting || (ended_live == open_live && ended_seen == seen));
      a_picks : assert (picks_ordered);
      a_watch_flight : assert (watch_in_flight);
      a_seen_split : assert (seen == expect_seen);
      a_sub_counts : assert (subs_counted);
      a_sub_distinct : assert (subs_distinct);
      a_sub_cover : assert (subs_cover);
      a_ranks : assert (ranks_match);
      a_win : assert (win_sound);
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
