// Repair side of an SRAM collar: the redundancy analysis and the repair register of a type with
// spares, the pass count and the REPAIRED, UNREPAIRABLE and re-test results of repair mode, and
// the macro's repair port, which follows the repair register in both modes.
module cmb_collar_repair
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    test_en,
    input  logic                                    aborting,
    input  logic                                    missed,
    input  logic                                    repair_mode,
    input  logic    [        PASS_W-1:0]            max_passes,
    // A type without spares has no repair register to update
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    chain_update,
    input  repair_t                                 chain_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    pass_begin,
    input  logic                                    pass_end,
    input  logic                                    vector_fail,
    // The analysis reads the row and the vector only in a type with spares
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [         ROW_W-1:0]            fail_row,
    input  logic    [        DATA_W-1:0]            fail_vector,
    /* verilator lint_on UNUSEDSIGNAL */
    output repair_t                                 repair_value,
    output logic                                    analysing,
    output logic                                    pass_fail,
    output logic                                    soft_allowed,
    output logic    [        PASS_W-1:0]            passes,
    output logic                                    retest,
    output logic                                    repaired,
    output logic                                    unrepairable,
    output logic    [MAX_SPARE_ROWS-1:0]            rep_row_en,
    output logic    [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rep_row,
    output logic    [MAX_SPARE_COLS-1:0]            rep_col_en,
    output logic    [MAX_SPARE_COLS-1:0][ IO_W-1:0] rep_col_io
);

  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam bit REPAIRABLE = (MT.spare_rows != 0) || (MT.spare_cols != 0);
  localparam logic [PASS_W-1:0] PASSES_MAX = '1;

  logic              pass_aborted;
  logic              pass_dropped;
  logic              ra_done;
  logic              ra_new_alloc;
  logic              ra_unrepairable;
  logic [PASS_W-1:0] pass_limit;

  if (REPAIRABLE) begin : g_repair
    repair_t ra_solution;
    logic    soft_load;

    cmb_ra #(
        .TYPE(TYPE)
    ) u_ra (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (pass_begin),
        .live        (repair_value),
        .fail_valid  (vector_fail),
        .fail_row    (fail_row),
        .fail_vector (fail_vector),
        .finish      (pass_end),
        .done        (ra_done),
        .new_alloc   (ra_new_alloc),
        .unrepairable(ra_unrepairable),
        .solution    (ra_solution)
    );

    assign soft_load = ra_done && soft_allowed;

    cmb_repair_reg #(
        .TYPE(TYPE)
    ) u_repair_reg (
        .clk         (clk),
        .rst_n       (rst_n),
        .soft_load   (soft_load),
        .soft_value  (ra_solution),
        .chain_update(chain_update),
        .chain_value (chain_value),
        .value       (repair_value)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        analysing <= 1'b0;
      end else if (pass_end) begin
        analysing <= 1'b1;
      end else if (ra_done) begin
        analysing <= 1'b0;
      end
    end
  end else begin : g_no_repair
    // Without spares a failing pass has nothing to allocate, so it ends unrepairable
    assign ra_done         = pass_end;
    assign ra_new_alloc    = 1'b0;
    assign ra_unrepairable = 1'b0;
    assign repair_value    = '0;
    assign analysing       = 1'b0;
  end

  // A pass cut short by ABORT, or one that never took the macro, is dropped, and a re-test
  // needs a pass left
  assign pass_dropped = pass_aborted || missed;
  assign pass_limit = (max_passes == '0) ? PASS_W'(1) : max_passes;
  assign soft_allowed = repair_mode && !pass_dropped && pass_fail && ra_new_alloc &&
                        !ra_unrepairable && (passes < pass_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_fail    <= 1'b0;
      pass_aborted <= 1'b0;
      passes       <= '0;
      retest       <= 1'b0;
      repaired     <= 1'b0;
      unrepairable <= 1'b0;
    end else if (clear) begin
      pass_fail    <= 1'b0;
      pass_aborted <= 1'b0;
      passes       <= '0;
      retest       <= 1'b0;
      repaired     <= 1'b0;
      unrepairable <= 1'b0;
    end else if (pass_begin) begin
      pass_fail    <= 1'b0;
      pass_aborted <= aborting;
      retest       <= 1'b0;
      if (passes != PASSES_MAX) begin
        passes <= passes + PASS_W'(1);
      end
    end else begin
      if (vector_fail) begin
        pass_fail <= 1'b1;
      end
      if (aborting && test_en) begin
        pass_aborted <= 1'b1;
      end
      if (ra_done && repair_mode && !pass_dropped) begin
        retest       <= soft_allowed;
        repaired     <= !pass_fail && (passes > PASS_W'(1));
        unrepairable <= pass_fail && !soft_allowed;
      end
    end
  end


  // Repair port from the repair register in both modes; a retired spare is off
  for (genvar i = 0; i < MAX_SPARE_ROWS; i++) begin : g_rep_row
    if (i < MT.spare_rows) begin : g_used
      assign rep_row_en[i] = repair_value.rows[i].enable && !repair_value.rows[i].retired;
      assign rep_row[i]    = repair_value.rows[i].row;
    end else begin : g_unused
      assign rep_row_en[i] = 1'b0;
      assign rep_row[i]    = '0;
    end
  end

  for (genvar j = 0; j < MAX_SPARE_COLS; j++) begin : g_rep_col
    if (j < MT.spare_cols) begin : g_used
      assign rep_col_en[j] = repair_value.cols[j].enable && !repair_value.cols[j].retired;
      assign rep_col_io[j] = repair_value.cols[j].io;
    end else begin : g_unused
      assign rep_col_en[j] = 1'b0;
      assign rep_col_io[j] = '0;
    end
  end

endmodule
