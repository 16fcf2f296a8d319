// Redundancy analysis of one repairable memory. Each failing read passes
// through a short pipeline that takes out its lowest failing IOs, then every
// sub-analyzer updates its own spare allocation in one cycle with equality
// compares only. After the pass ends, the live sub-analyzer that needs the
// fewest new spares is merged into the live repair register as the solution.
module cmb_ra
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  repair_t              live,
    input  logic                 fail_valid,
    input  logic    [ ROW_W-1:0] fail_row,
    // Bits at and above the type's width are 0 by rule and never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [DATA_W-1:0] fail_vector,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 finish,
    output logic                 done,
    output logic                 new_alloc,
    output logic                 unrepairable,
    output repair_t              solution
);

  localparam int unsigned WIDTH = MEM_TYPES[TYPE].width;
  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;
  localparam int unsigned PICKS = 2 * SPARE_COLS;
  localparam int unsigned ROW_CNT_W = 3;
  localparam int unsigned COL_CNT_W = 2;
  localparam int unsigned SPARES_W = 3;

  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned result;
    result = 1;
    for (int unsigned i = 1; i <= k; i++) result = result * (n - k + i) / i;
    return result;
  endfunction

  localparam int unsigned ORDERS = binomial(SPARE_ROWS + SPARE_COLS, SPARE_ROWS);

  if (SPARE_ROWS == 0 || SPARE_COLS == 0) begin : g_no_spares
    $error("cmb_ra needs a type with spare rows and spare columns");
  end

  // Input register and live spares
  logic                    in_valid;
  logic                    in_start;
  logic                    in_finish;
  logic    [    ROW_W-1:0] in_row;
  logic    [    WIDTH-1:0] in_bits;
  repair_t                 live_q;
  logic    [ROW_CNT_W-1:0] free_rows;
  logic    [COL_CNT_W-1:0] free_cols;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      in_start  <= 1'b0;
      in_finish <= 1'b0;
      live_q    <= '0;
    end else begin
      in_valid  <= fail_valid;
      in_start  <= start;
      in_finish <= finish;
      if (start) live_q <= live;
    end
  end

  // Fail data is qualified by the valid flags all the way, so it has no reset
  always_ff @(posedge clk) begin
    in_row  <= fail_row;
    in_bits <= fail_vector[WIDTH-1:0];
  end

  // Free spares of the pass; ready well before the start reaches the
  // sub-analyzers
  logic [ROW_CNT_W-1:0] free_rows_count;
  logic [COL_CNT_W-1:0] free_cols_count;

  always_comb begin
    free_rows_count = '0;
    free_cols_count = '0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      free_rows_count += ROW_CNT_W'(!live_q.rows[i].enable && !live_q.rows[i].retired);
    end
    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      free_cols_count += COL_CNT_W'(!live_q.cols[j].enable && !live_q.cols[j].retired);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_rows <= '0;
      free_cols <= '0;
    end else begin
      free_rows <= free_rows_count;
      free_cols <= free_cols_count;
    end
  end

  // Lowest failing IOs, one per stage
  logic             stage_valid [PICKS];
  logic             stage_start [PICKS];
  logic             stage_finish[PICKS];
  logic [ROW_W-1:0] stage_row   [PICKS];
  logic [WIDTH-1:0] stage_bits  [PICKS];
  logic [ IO_W-1:0] stage_io    [PICKS] [PICKS];
  logic [PICKS-1:0] stage_found [PICKS];

  for (genvar k = 0; k < PICKS; k++) begin : g_pick
    logic [WIDTH-1:0] bits_in;
    logic             found;
    logic [ IO_W-1:0] io;
    logic [WIDTH-1:0] bits_out;

    if (k == 0) begin : g_first
      assign bits_in = in_bits;
    end else begin : g_next
      assign bits_in = stage_bits[k-1];
    end

    cmb_ra_pick #(
        .WIDTH(WIDTH)
    ) u_pick (
        .bits_in (bits_in),
        .found   (found),
        .io      (io),
        .bits_out(bits_out)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[k]  <= 1'b0;
        stage_start[k]  <= 1'b0;
        stage_finish[k] <= 1'b0;
      end else if (k == 0) begin
        stage_valid[k]  <= in_valid;
        stage_start[k]  <= in_start;
        stage_finish[k] <= in_finish;
      end else begin
        stage_valid[k]  <= stage_valid[k-1];
        stage_start[k]  <= stage_start[k-1];
        stage_finish[k] <= stage_finish[k-1];
      end
    end

    always_ff @(posedge clk) begin
      stage_bits[k] <= bits_out;
      if (k == 0) begin
        stage_row[k]   <= in_row;
        stage_found[k] <= PICKS'(found);
        for (int unsigned j = 0; j < PICKS; j++) stage_io[k][j] <= (j == 0) ? io : '0;
      end else begin
        stage_row[k]   <= stage_row[k-1];
        stage_found[k] <= stage_found[k-1] | (PICKS'(found) << k);
        for (int unsigned j = 0; j < PICKS; j++) begin
          stage_io[k][j] <= (j == k) ? io : stage_io[k-1][j];
        end
      end
    end
  end

  // Pass window at the sub-analyzers
  localparam int unsigned LAST = PICKS - 1;

  logic pass_open;
  logic read_valid;
  logic finish_seen;

  assign read_valid = stage_valid[LAST] && (pass_open || stage_start[LAST]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open   <= 1'b0;
      finish_seen <= 1'b0;
    end else begin
      if (stage_finish[LAST]) pass_open <= 1'b0;
      else if (stage_start[LAST]) pass_open <= 1'b1;
      finish_seen <= stage_finish[LAST] && (pass_open || stage_start[LAST]);
    end
  end

  // Sub-analyzers
  logic                 sub_alive     [ORDERS];
  logic [ROW_CNT_W-1:0] sub_rows_taken[ORDERS];
  logic [COL_CNT_W-1:0] sub_cols_taken[ORDERS];
  logic [    ROW_W-1:0] sub_new_rows  [ORDERS] [SPARE_ROWS];
  logic [     IO_W-1:0] sub_new_cols  [ORDERS] [SPARE_COLS];

  for (genvar s = 0; s < ORDERS; s++) begin : g_sub
    cmb_ra_sub #(
        .TYPE (TYPE),
        .ORDER(s)
    ) u_sub (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (stage_start[LAST]),
        .read_valid   (read_valid),
        .read_row     (stage_row[LAST]),
        .read_io      (stage_io[LAST]),
        .read_io_valid(stage_found[LAST]),
        .free_rows    (free_rows),
        .free_cols    (free_cols),
        .alive        (sub_alive[s]),
        .rows_taken   (sub_rows_taken[s]),
        .cols_taken   (sub_cols_taken[s]),
        .new_rows     (sub_new_rows[s]),
        .new_cols     (sub_new_cols[s])
    );
  end

  // New spares of each sub-analyzer: the free spares it takes and the live
  // spares on the addresses it takes, which the solution retires
  logic [SPARE_ROWS-1:0] sub_row_retires[ORDERS];
  logic [SPARE_COLS-1:0] sub_col_retires[ORDERS];
  logic [  SPARES_W-1:0] sub_new_spares [ORDERS];

  always_comb begin
    for (int unsigned s = 0; s < ORDERS; s++) begin
      for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
        sub_row_retires[s][i] = 1'b0;
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          if (ROW_CNT_W'(k) < sub_rows_taken[s] && sub_new_rows[s][k] == live_q.rows[i].row)
            sub_row_retires[s][i] = live_q.rows[i].enable && !live_q.rows[i].retired;
        end
      end
      for (int unsigned j = 0; j < SPARE_COLS; j++) begin
        sub_col_retires[s][j] = 1'b0;
        for (int unsigned k = 0; k < SPARE_COLS; k++) begin
          if (COL_CNT_W'(k) < sub_cols_taken[s] && sub_new_cols[s][k] == live_q.cols[j].io)
            sub_col_retires[s][j] = live_q.cols[j].enable && !live_q.cols[j].retired;
        end
      end

      sub_new_spares[s] = SPARES_W'(sub_rows_taken[s]) + SPARES_W'(sub_cols_taken[s]);
      for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
        sub_new_spares[s] += SPARES_W'(sub_row_retires[s][i]);
      end
      for (int unsigned j = 0; j < SPARE_COLS; j++) begin
        sub_new_spares[s] += SPARES_W'(sub_col_retires[s][j]);
      end
    end
  end

  // Ranking keys, taken once the last fail has been handled. A dead
  // sub-analyzer sorts after every live one.
  localparam int unsigned KEY_W = SPARES_W + 1;

  logic             rank_valid;
  logic [KEY_W-1:0] rank_key   [ORDERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_valid <= 1'b0;
      for (int unsigned s = 0; s < ORDERS; s++) rank_key[s] <= '0;
    end else begin
      rank_valid <= finish_seen;
      if (finish_seen) begin
        for (int unsigned s = 0; s < ORDERS; s++) rank_key[s] <= {!sub_alive[s], sub_new_spares[s]};
      end
    end
  end

  // Lowest key wins, and a tie goes to the lower order. We compare every pair
  // of keys at once and give the winner one-hot, because a compare tree with
  // an index decode behind it missed the clock in the full chip.
  logic [ORDERS-1:0] rank_less[ORDERS];
  logic [ORDERS-1:0] pick_select;

  always_comb begin
    for (int unsigned s = 0; s < ORDERS; s++) begin
      rank_less[s] = '0;
      for (int unsigned t = 0; t < s; t++) rank_less[s][t] = rank_key[s] < rank_key[t];
    end

    for (int unsigned s = 0; s < ORDERS; s++) begin
      pick_select[s] = 1'b1;
      for (int unsigned t = 0; t < ORDERS; t++) begin
        if (t < s && !rank_less[s][t]) pick_select[s] = 1'b0;
        if (t > s && rank_less[t][s]) pick_select[s] = 1'b0;
      end
    end
  end

  // Spares of the winner. They are read from the sub-analyzers a cycle after
  // the ranking, which is safe because no start may reach them before done.
  logic                 pick_found;
  logic [ROW_CNT_W-1:0] pick_rows_taken;
  logic [COL_CNT_W-1:0] pick_cols_taken;
  logic [    ROW_W-1:0] pick_new_rows   [SPARE_ROWS];
  logic [     IO_W-1:0] pick_new_cols   [SPARE_COLS];

  always_comb begin
    pick_found = 1'b0;
    pick_rows_taken = '0;
    pick_cols_taken = '0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) pick_new_rows[k] = '0;
    for (int unsigned k = 0; k < SPARE_COLS; k++) pick_new_cols[k] = '0;
    for (int unsigned s = 0; s < ORDERS; s++) begin
      pick_found |= !rank_key[s][KEY_W-1];
      pick_rows_taken |= sub_rows_taken[s] & {ROW_CNT_W{pick_select[s]}};
      pick_cols_taken |= sub_cols_taken[s] & {COL_CNT_W{pick_select[s]}};
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        pick_new_rows[k] |= sub_new_rows[s][k] & {ROW_W{pick_select[s]}};
      end
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        pick_new_cols[k] |= sub_new_cols[s][k] & {IO_W{pick_select[s]}};
      end
    end
  end

  logic                 win_valid;
  logic                 win_found;
  logic [ROW_CNT_W-1:0] win_rows_taken;
  logic [COL_CNT_W-1:0] win_cols_taken;
  logic [    ROW_W-1:0] win_new_rows   [SPARE_ROWS];
  logic [     IO_W-1:0] win_new_cols   [SPARE_COLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_found <= 1'b0;
      win_rows_taken <= '0;
      win_cols_taken <= '0;
    end else begin
      win_valid <= rank_valid;
      if (rank_valid) begin
        win_found <= pick_found;
        win_rows_taken <= pick_rows_taken;
        win_cols_taken <= pick_cols_taken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) begin
      win_new_rows <= pick_new_rows;
      win_new_cols <= pick_new_cols;
    end
  end

  // Merge into the live spares: the k-th new spare of a kind goes to the
  // k-th free one, and a live spare on a new spare's address is retired
  repair_t merged;
  logic [ROW_CNT_W-1:0] row_rank;
  logic [COL_CNT_W-1:0] col_rank;

  always_comb begin
    merged   = '0;
    row_rank = '0;
    col_rank = '0;

    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      merged.rows[i] = live_q.rows[i];
      if (!live_q.rows[i].enable && !live_q.rows[i].retired) begin
        if (row_rank < win_rows_taken) begin
          merged.rows[i].enable = 1'b1;
          for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
            if (row_rank == ROW_CNT_W'(k)) merged.rows[i].row = win_new_rows[k];
          end
        end
        row_rank += 1'b1;
      end else if (live_q.rows[i].enable && !live_q.rows[i].retired) begin
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          if (ROW_CNT_W'(k) < win_rows_taken && win_new_rows[k] == live_q.rows[i].row) begin
            merged.rows[i].enable  = 1'b0;
            merged.rows[i].retired = 1'b1;
          end
        end
      end
    end

    for (int unsigned j = 0; j < SPARE_COLS; j++) begin
      merged.cols[j] = live_q.cols[j];
      if (!live_q.cols[j].enable && !live_q.cols[j].retired) begin
        if (col_rank < win_cols_taken) begin
          merged.cols[j].enable = 1'b1;
          for (int unsigned k = 0; k < SPARE_COLS; k++) begin
            if (col_rank == COL_CNT_W'(k)) merged.cols[j].io = win_new_cols[k];
          end
        end
        col_rank += 1'b1;
      end else if (live_q.cols[j].enable && !live_q.cols[j].retired) begin
        for (int unsigned k = 0; k < SPARE_COLS; k++) begin
          if (COL_CNT_W'(k) < win_cols_taken && win_new_cols[k] == live_q.cols[j].io) begin
            merged.cols[j].enable  = 1'b0;
            merged.cols[j].retired = 1'b1;
          end
        end
      end
    end
  end

  // Result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      new_alloc <= 1'b0;
      unrepairable <= 1'b0;
      solution <= '0;
    end else begin
      done <= win_valid;
      if (win_valid) begin
        new_alloc <= win_found && (win_rows_taken != '0 || win_cols_taken != '0);
        unrepairable <= !win_found;
        solution <= merged;
        if (!win_found) begin
          solution <= '0;
          for (int unsigned i = 0; i < SPARE_ROWS; i++) solution.rows[i] <= live_q.rows[i];
          for (int unsigned j = 0; j < SPARE_COLS; j++) solution.cols[j] <= live_q.cols[j];
        end
      end
    end
  end

endmodule
