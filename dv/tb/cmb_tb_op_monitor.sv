// Compares one memory's macro ops with the reference model's op stream
module cmb_tb_op_monitor
  import cmb_pkg::*;
  import cmb_model_dpi_pkg::*;
#(
  parameter int unsigned MEM  = 0,
  parameter int unsigned TYPE = 0
) (
  input  logic              clk,
  input  longint            cycle,
  input  logic              rst_n,
  input  logic              check_en,
  input  logic              arm,
  input  logic              enabled,
  input  logic              faulty,
  input  logic              repeats,
  input  logic              quiet,
  // Transparent run: lead reads are captures, not compares, and each op keeps the
  // model's idle cycles before it, write gaps and retention delays (exactly so with
  // exact_gaps, at least so otherwise)
  input  logic              transparent,
  input  logic              exact_gaps,
  // After a transparent ABORT the restore pass follows no model stream: ops from the
  // edge after the ABORT on are counted, and reads already in flight are still checked
  input  logic              released,

  input  logic              func_rd_en,
  input  logic [ADDR_W-1:0] func_rd_addr,
  input  logic              func_wr_en,
  input  logic [ADDR_W-1:0] func_wr_addr,
  input  logic [DATA_W-1:0] func_wr_data,
  input  logic [MASK_W-1:0] func_wr_mask,
  input  logic [DATA_W-1:0] func_rd_data,

  input  logic              mem_test,
  input  logic              mem_rd_en,
  input  logic [ADDR_W-1:0] mem_rd_addr,
  input  logic              mem_wr_en,
  input  logic [ADDR_W-1:0] mem_wr_addr,
  input  logic [DATA_W-1:0] mem_wr_data,
  input  logic [MASK_W-1:0] mem_wr_mask,
  input  logic [DATA_W-1:0] mem_rd_data,

  // Repair port and the run's repair settings
  input  logic [MAX_SPARE_ROWS-1:0]            rep_row_en,
  input  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rep_row,
  input  logic [MAX_SPARE_COLS-1:0]            rep_col_en,
  input  logic [MAX_SPARE_COLS-1:0][IO_W-1:0]  rep_col_io,
  input  logic              repair_mode,
  input  int                max_passes,

  output int                seen,
  output int                expected,
  output int                errors,
  output bit                read_fail,
  output bit [DATA_W-1:0]   col_fail,
  output longint            first_cycle,
  output longint            last_cycle,
  output longint            test_cycles,
  output int                released_ops,

  // Repair outcome predicted from the reads seen, by the model's analysis
  output int                passes,
  output bit                repaired,
  output bit                unrepairable,
  output bit                pass_open,
  output bit [67:0]         repair,
  output int                fail_reads,
  output longint            fail_cycle,

  // A ROM's read words compressed as the spec's signature register does it
  output bit [DATA_W-1:0]   signature
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam mem_type_t   KIND    = MEM_TYPES[TYPE];
  localparam int unsigned LATENCY = KIND.latency;
  localparam int unsigned WIDTH   = KIND.width;
  localparam bit [DATA_W-1:0] WIDTH_MASK = (WIDTH == DATA_W) ? '1 : ((DATA_W'(1) << WIDTH) - 1);
  localparam int unsigned ERROR_PRINTS = 8;

  // Bits of each port that the type uses. The collar must drive every other bit 0 in test mode.
  localparam int unsigned ADDR_BITS = (KIND.depth > 1) ? $clog2(KIND.depth) : 1;
  localparam bit [ADDR_W-1:0] ADDR_USED = (ADDR_BITS >= ADDR_W) ? '1 : ((ADDR_W'(1) << ADDR_BITS) - 1);
  localparam bit [MASK_W-1:0] MASK_USED = (KIND.mask_bytes >= MASK_W) ? '1 :
                                          ((MASK_W'(1) << KIND.mask_bytes) - 1);
  localparam bit [MAX_SPARE_ROWS-1:0] ROW_EN_USED = (MAX_SPARE_ROWS'(1) << KIND.spare_rows) - 1;
  localparam bit [MAX_SPARE_COLS-1:0] COL_EN_USED = (MAX_SPARE_COLS'(1) << KIND.spare_cols) - 1;
  localparam int unsigned ROWS_W = MAX_SPARE_ROWS * ROW_W;
  localparam int unsigned COLS_W = MAX_SPARE_COLS * IO_W;
  localparam bit [ROWS_W-1:0] ROW_USED = (ROWS_W'(1) << (KIND.spare_rows * ROW_W)) - 1;
  localparam bit [COLS_W-1:0] COL_USED = (COLS_W'(1) << (KIND.spare_cols * IO_W)) - 1;

  typedef struct {
    longint          due;
    int              index;
    int              addr;
    bit [DATA_W-1:0] data;
    bit              lead;
  } pending_read_t;

  pending_read_t pending [$];
  int            reset_edges = 0;
  bit            pass_failed = 1'b0;

  localparam bit SPARES   = (KIND.spare_rows + KIND.spare_cols) > 0;
  localparam bit ROM      = KIND.kind == MEM_ROM;
  localparam bit TWO_PORT = KIND.kind == MEM_1R1W;

  initial begin
    seen        = 0;
    expected    = 0;
    errors      = 0;
    read_fail   = 1'b0;
    col_fail    = '0;
    first_cycle = -1;
    last_cycle  = -1;
    test_cycles = 0;
    released_ops = 0;
    passes       = 0;
    repaired     = 1'b0;
    unrepairable = 1'b0;
    pass_open    = 1'b0;
    repair       = '0;
    signature    = '0;
  end

  // The repair port shows every enabled spare that is not retired
  function automatic void check_port(input string when);
    repair_t value;
    value = repair_t'(repair);
    for (int k = 0; k < int'(KIND.spare_rows); k++) begin
      bit on;
      on = value.rows[k].enable && !value.rows[k].retired;
      if (rep_row_en[k] !== on || (on && rep_row[k] !== value.rows[k].row)) begin
        report($sformatf("%s: spare row %0d at the port %b/%0d, model %b/%0d", when, k, rep_row_en[k],
                         rep_row[k], on, value.rows[k].row));
      end
    end
    for (int k = 0; k < int'(KIND.spare_cols); k++) begin
      bit on;
      on = value.cols[k].enable && !value.cols[k].retired;
      if (rep_col_en[k] !== on || (on && rep_col_io[k] !== value.cols[k].io)) begin
        report($sformatf("%s: spare column %0d at the port %b/%0d, model %b/%0d", when, k,
                         rep_col_en[k], rep_col_io[k], on, value.cols[k].io));
      end
    end
  endfunction

  // Pass start and end, as the scheduler's repair passes define them
  function automatic void begin_pass();
    passes++;
    pass_open   = 1'b1;
    if (ROM) signature = sig_seed(TYPE);
    pass_failed = 1'b0;
    if (SPARES) cmb_ra_begin(MEM, TYPE, repair);

    // Outside the repair tests the register can be loaded from fuses or poked, which this
    // monitor does not follow
    if (repair_mode) check_port($sformatf("pass %0d", passes));
  endfunction

  function automatic void end_pass();
    bit [67:0] solution;
    int        new_alloc;
    int        no_repair;
    int        limit;

    pass_open = 1'b0;
    limit     = (max_passes < 1) ? 1 : max_passes;
    new_alloc = 0;
    no_repair = 1;
    if (SPARES) void'(cmb_ra_end(MEM, solution, new_alloc, no_repair));
    if (!repair_mode) return;
    if (!pass_failed) repaired = (passes > 1);
    else if (no_repair || !new_alloc || passes >= limit) unrepairable = 1'b1;
    else repair = solution;
  endfunction

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINTS) $error("mem %0d at cycle %0d: %s", MEM, cycle, message);
  endfunction

  // Lowest unused bit of a port that is not 0
  function automatic void unused_bit(input string port, input logic [DATA_W-1:0] value,
                                     input logic [DATA_W-1:0] used);
    logic [DATA_W-1:0] stray;
    stray = value & ~used;
    if (stray === '0) return;
    if (errors >= ERROR_PRINTS) begin
      errors++;
      return;
    end
    for (int b = 0; b < DATA_W; b++) begin
      if (stray[b] !== 1'b0) begin
        report($sformatf("test mode: %s bit %0d is %b, unused bits %h", port, b, stray[b],
                         value & ~used));
        return;
      end
    end
  endfunction

  function automatic void check_unused();
    if (!ROM) begin
      unused_bit("mem_wr_data", mem_wr_data, WIDTH_MASK);
      unused_bit("mem_wr_mask", DATA_W'(mem_wr_mask), DATA_W'(MASK_USED));
      unused_bit("mem_wr_addr", DATA_W'(mem_wr_addr), DATA_W'(ADDR_USED));
    end
    unused_bit("mem_rd_addr", DATA_W'(mem_rd_addr), DATA_W'(ADDR_USED));
    unused_bit("mem_rep_row_en", DATA_W'(rep_row_en), DATA_W'(ROW_EN_USED));
    unused_bit("mem_rep_row", DATA_W'(rep_row), DATA_W'(ROW_USED));
    unused_bit("mem_rep_col_en", DATA_W'(rep_col_en), DATA_W'(COL_EN_USED));
    unused_bit("mem_rep_col_io", DATA_W'(rep_col_io), DATA_W'(COL_USED));
  endfunction

  // Next op of the stream, checked against the pins
  function automatic void take_op(input bit write, input logic [ADDR_W-1:0] addr,
                                  input logic [DATA_W-1:0] data, input logic [MASK_W-1:0] mask,
                                  input bit paired = 1'b0);
    int              model_write;
    int              model_addr;
    bit [DATA_W-1:0] model_data;
    bit [31:0]       model_mask;
    pending_read_t   entry;

    // A re-test runs the same stream again
    if (repeats && expected > 0 && seen == expected) seen = 0;
    if (seen == 0 && expected > 0) begin_pass();
    if (seen >= expected) begin
      report($sformatf("%s at %0h beyond the %0d predicted ops", write ? "write" : "read", addr,
                       expected));
      seen++;
      return;
    end
    cmb_model_get_op(MEM, seen, model_write, model_addr, model_data, model_mask);
    if (transparent && seen > 0 && last_cycle >= 0) begin
      longint idle;
      longint gap;
      idle = cycle - last_cycle - 1;
      gap  = cmb_model_op_cycle(MEM, seen) - cmb_model_op_cycle(MEM, seen - 1) - 1;
      if (idle < gap || (exact_gaps && idle != gap)) begin
        report($sformatf("op %0d: %0d idle cycles before it, model %0d (write gap %0d)%s", seen,
                         idle, gap, cmb_model_op_gap(MEM, seen), exact_gaps ? "" : " or more"));
      end
    end
    if (first_cycle < 0) first_cycle = cycle;
    last_cycle = cycle;

    if (write != (model_write != 0) || addr !== ADDR_W'(model_addr)) begin
      report($sformatf("op %0d: %s%s at %0h, model %s at %0h", seen, paired ? "paired " : "",
                       write ? "write" : "read", addr, model_write ? "write" : "read", model_addr));
    end else if (paired != (cmb_model_op_paired(MEM, seen) != 0)) begin
      report($sformatf("op %0d: %s read at %0h, model %s", seen, paired ? "paired" : "lone", addr,
                       paired ? "a read of its own" : "a paired read"));
    end else if (write && (data !== model_data || mask !== model_mask)) begin
      report($sformatf("op %0d: write at %0h data %h mask %h, model data %h mask %h", seen, addr,
                       data, mask, model_data, model_mask));
    end else if (!write) begin
      entry.due   = cycle + LATENCY;
      entry.index = seen;
      entry.addr  = model_addr;
      entry.data  = model_data;
      entry.lead  = transparent && cmb_model_op_lead(MEM, seen) != 0;
      pending.push_back(entry);
    end
    seen++;
  endfunction

  // Whether the model's next op is a read paired with the write just taken
  function automatic bit model_pairs_next();
    if (repeats && expected > 0 && seen == expected) return 1'b0;
    return seen < expected && cmb_model_op_paired(MEM, seen) != 0;
  endfunction

  // Read port beside a write: a paired read, taken only where the model has one
  function automatic void take_paired(input logic [ADDR_W-1:0] addr,
                                      input logic [ADDR_W-1:0] write_addr);
    if (!TWO_PORT) begin
      report($sformatf("read at %0h beside a write on a single-port memory", addr));
    end else if (addr === write_addr) begin
      report($sformatf("paired read at the written address %0h", addr));
    end else if (!model_pairs_next()) begin
      report($sformatf("paired read at %0h after op %0d, which the model does not predict", addr,
                       seen - 1));
    end else begin
      take_op(1'b0, addr, '0, '0, 1'b1);
    end
  endfunction

  // A paired read that the model predicts and the pins lack is skipped, so that the ops
  // after it still line up
  function automatic void missing_paired();
    int              model_write;
    int              model_addr;
    bit [DATA_W-1:0] model_data;
    bit [31:0]       model_mask;
    if (!TWO_PORT || !model_pairs_next()) return;
    cmb_model_get_op(MEM, seen, model_write, model_addr, model_data, model_mask);
    report($sformatf("op %0d: no paired read beside the write, model reads %0h", seen, model_addr));
    seen++;
  endfunction

  always @(posedge clk) begin
    bit [DATA_W-1:0] difference;

    if (arm) begin
      seen        = 0;
      expected    = enabled ? cmb_model_op_count(MEM) : 0;
      read_fail   = 1'b0;
      col_fail    = '0;
      fail_reads  = 0;
      fail_cycle  = -1;
      first_cycle = -1;
      last_cycle  = -1;
      test_cycles = 0;
      released_ops = 0;
      pending.delete();
      passes       = 0;
      repaired     = 1'b0;
      unrepairable = 1'b0;
      pass_open    = 1'b0;
      signature    = '0;
    end

    // Reset: functional mode after the first edge, reads in flight dropped
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      pending.delete();
      pass_open = 1'b0;
      repair    = '0;
    end
    if (reset_edges > 1 && mem_test !== 1'b0) report("not in functional mode during reset");

    if (check_en && rst_n) begin
      if ($isunknown(mem_test)) report("mem_test unknown");

      // Functional mode: combinational pass-through, and a ROM's write side held at 0
      if (mem_test === 1'b0 && ROM) begin
        if (mem_rd_en !== func_rd_en || mem_rd_addr !== func_rd_addr) begin
          report("functional mode: ROM read request differs from the functional inputs");
        end
        if (mem_wr_en !== 1'b0 || mem_wr_addr !== '0 || mem_wr_data !== '0 || mem_wr_mask !== '0) begin
          report("functional mode: ROM write outputs not 0");
        end
      end else if (mem_test === 1'b0) begin
        if (mem_rd_en !== func_rd_en || mem_wr_en !== func_wr_en ||
            mem_rd_addr !== func_rd_addr || mem_wr_addr !== func_wr_addr ||
            mem_wr_data !== func_wr_data || mem_wr_mask !== func_wr_mask) begin
          report("functional mode: macro request differs from the functional inputs");
        end
      end

      // Test mode: the model's op stream, in order
      if (mem_test === 1'b1) begin
        test_cycles++;

        // Unused bits, one masked compare a cycle and the bit search only on a mismatch
        if ((mem_wr_data & ~WIDTH_MASK) !== '0 || (mem_wr_mask & ~MASK_USED) !== '0 ||
            ((mem_wr_addr | mem_rd_addr) & ~ADDR_USED) !== '0 || (rep_row_en & ~ROW_EN_USED) !== '0 ||
            (rep_row & ~ROW_USED) !== '0 || (rep_col_en & ~COL_EN_USED) !== '0 ||
            (rep_col_io & ~COL_USED) !== '0) begin
          check_unused();
        end
        if ($isunknown({mem_rd_en, mem_wr_en})) report("unknown macro enable in test mode");
        if (ROM && (mem_wr_en !== 1'b0 || mem_wr_addr !== '0 || mem_wr_data !== '0 ||
                    mem_wr_mask !== '0)) begin
          report("test mode: ROM write outputs not 0");
        end
        if ((mem_rd_en === 1'b1 || mem_wr_en === 1'b1) && quiet) report("op issued while held");
        if (released) begin
          if (mem_rd_en === 1'b1 || mem_wr_en === 1'b1) begin
            released_ops++;
            last_cycle = cycle;
          end
        end else if (mem_wr_en === 1'b1) begin
          take_op(1'b1, mem_wr_addr, mem_wr_data, mem_wr_mask);
          if (mem_rd_en === 1'b1) take_paired(mem_rd_addr, mem_wr_addr);
          else missing_paired();
        end else if (mem_rd_en === 1'b1) begin
          take_op(1'b0, mem_rd_addr, '0, '0);
        end
      end
    end

    // Unknown bits are skipped, since a two-state start turns them into values
    if (check_en && !$isunknown(mem_rd_data) && func_rd_data !== mem_rd_data) begin
      report("func_rd_data differs from mem_rd_data");
    end

    // Read data due at this edge
    while (pending.size() > 0 && pending[0].due <= cycle) begin
      if (pending[0].due == cycle) begin
        difference = (mem_rd_data ^ pending[0].data) & WIDTH_MASK;
        if ($isunknown(mem_rd_data & WIDTH_MASK)) begin
          report($sformatf("op %0d: unknown read data", pending[0].index));
        end else if (ROM) begin
          signature = cmb_dv_pkg::sig_step(WIDTH, sig_poly(TYPE), signature, mem_rd_data);
        end else if (difference != '0 && pending[0].lead) begin
          // A first read is captured, not compared; a faulty memory's shows in its signature
          if (!faulty) begin
            report($sformatf("op %0d: first read at %0h returned %h, expected %h",
                             pending[0].index, pending[0].addr, mem_rd_data & WIDTH_MASK,
                             pending[0].data));
          end
        end else if (difference != '0) begin
          int row;
          int column;
          read_fail = 1'b1;
          col_fail |= difference;
          pass_failed = 1'b1;
          cmb_model_coord(TYPE, pending[0].addr, row, column);
          if (SPARES && pass_open) cmb_ra_fail(MEM, row, difference);
          fail_reads++;
          fail_cycle = cycle;
          if (!faulty) begin
            report($sformatf("op %0d: read at %0h returned %h, expected %h", pending[0].index,
                             pending[0].addr, mem_rd_data & WIDTH_MASK, pending[0].data));
          end
        end
      end
      void'(pending.pop_front());
    end

    if (pass_open && seen == expected && pending.size() == 0) end_pass();
  end

endmodule
