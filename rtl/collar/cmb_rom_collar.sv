// ROM collar. In functional mode the read port follows the chip's own bus and the
// write port is held at 0. In test mode we walk our own depth as the SRAM collar
// does, but every op is a read and every word read is compressed into a signature
// register. When the launch ends we compare the signature with the instance's
// golden value and, on a mismatch, set FAIL and queue one signature record.
module cmb_rom_collar
  import cmb_pkg::*;
#(
    parameter int unsigned              TYPE   = TYPE_RA,
    parameter logic        [DATA_W-1:0] GOLDEN = '0
) (
    input  logic              clk,
    input  logic              rst_n,
           cmb_op_if.collar   op,
           cmb_mem_if.slave   func,
           cmb_mem_if.master  mem,
           cmb_fail_if.collar fail,
    output logic              test_mode,
    output logic              mem_req,
    input  logic              mem_grant,
    // A ROM has no spares and sits on no chain segment
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              chain_update,
    input  repair_t           chain_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output repair_t           repair_value
);

  // Type constants
  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned DEPTH = MT.depth;
  localparam int unsigned MUX = MT.mux;
  localparam int unsigned LATENCY = MT.latency;
  localparam logic [PASS_W-1:0] PASSES_MAX = '1;
  localparam logic [DATA_W-1:0] POLY_FULL = sig_poly(TYPE);
  localparam logic [DATA_W-1:0] SEED_FULL = sig_seed(TYPE);
  localparam logic [WIDTH-1:0] POLY = POLY_FULL[WIDTH-1:0];
  localparam logic [WIDTH-1:0] SEED = SEED_FULL[WIDTH-1:0];
  localparam logic [WIDTH-1:0] GOLDEN_SIG = GOLDEN[WIDTH-1:0];

  // Bits of the signature difference that a record carries
  localparam int unsigned RECORD_DIFF_W = 32;

  if (!is_rom(TYPE)) begin : g_bad_type
    $error("cmb_rom_collar: TYPE must be a ROM type");
  end

  // Pending descriptor. The front module reads its loop and signature fields, and
  // we read only the walk fields here.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                           pend_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            pend_fresh;

  // Op register and generation. Every op is a read, so the write bit, source,
  // mask and op index of the op word go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  op_word_t                        op_q;
  logic        [        ROW_W-1:0] walk_row;
  logic        [        COL_W-1:0] walk_col;
  /* verilator lint_on UNUSEDSIGNAL */

  // A ROM never pairs, so the neighbour outputs stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            pair_valid;
  logic        [       ADDR_W-1:0] pair_addr;
  logic        [        ROW_W-1:0] pair_row;
  logic        [        COL_W-1:0] pair_col;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            walk_active;
  logic        [       ADDR_W-1:0] walk_addr;
  logic                            issue;

  // Macro input register and reads waiting for the macro
  logic                            mac_rd_en;
  logic        [       ADDR_W-1:0] mac_rd_addr;
  logic        [        LATENCY:0] read_valid;
  logic                            read_pending;

  // Signature and verdict
  logic        [        WIDTH-1:0] signature;
  logic                            verdict_due;
  logic        [        WIDTH-1:0] sig_diff;
  logic        [RECORD_DIFF_W-1:0] record_diff;
  logic                            verdict_fail;

  // Signature record queue
  diag_mode_e                      diag_mode;
  logic                            record_push;
  logic                            record_valid;
  fail_entry_t                     record_entry;

  // Handshake
  logic                            take_part;
  logic                            grant_dropped;
  logic                            grant_missed;

  // Results
  logic                            busy;
  logic                            pipe_busy;
  logic                            test_en_q;
  logic                            tested;
  logic        [    SESSION_W-1:0] session;
  logic                            pass_begin;
  logic                            pass_end;
  logic                            pass_open;
  logic                            pass_aborted;
  logic                            fail_sticky;
  logic                            unrepairable;
  logic        [       PASS_W-1:0] passes;

  // ---------------------------------------------------------------------------
  // Stage 1: descriptor double buffer and op register

  cmb_collar_front #(
      .TYPE(TYPE)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (op.test_en && take_part),
      .transparent  (1'b0),
      .restore_take (1'b0),
      .desc_valid   (op.desc_valid),
      .desc         (op.desc),
      .op           (op.op),
      .pend_desc    (pend_desc),
      .pend_fresh   (pend_fresh),
      .op_q         (op_q),
      // A ROM pass has one background and no mask or pairs, and the take-part
      // decision is used inside the front module only
      /* verilator lint_off PINCONNECTEMPTY */
      .pend_take    (),
      .pend_index   (),
      .pass_start   (),
      .cur_take     (),
      .cur_set      (),
      .cur_index    (),
      .cur_pattern  (),
      .cur_elem     (),
      .cur_iteration(),
      .cur_pairs    (),
      .cur_pair_src (),
      .op_accept    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Stage 2: address

  cmb_addr_gen #(
      .DEPTH      (DEPTH),
      .MUX        (MUX),
      .ROW_TWIST  (MT.row_twist),
      .COL_REVERSE(MT.col_reverse)
  ) u_addr_gen (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep           (pend_fresh),
      .prep_order     (pend_desc.order),
      .prep_walk      (pend_desc.walk),
      .prep_complement(pend_desc.complement),
      .prep_pair      (PAIR_OFF),
      .op_valid       (op_q.valid),
      .op_first       (op_q.first),
      .op_last        (op_q.last),
      .active         (walk_active),
      .addr           (walk_addr),
      .row            (walk_row),
      .col            (walk_col),
      .pair_valid     (pair_valid),
      .pair_addr      (pair_addr),
      .pair_row       (pair_row),
      .pair_col       (pair_col)
  );

  // A shallower collar idles at the barrier once its own walk is done
  assign issue = op_q.valid && (op_q.first || walk_active);

  // ---------------------------------------------------------------------------
  // Stage 3: macro input register and read latency

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_rd_addr <= '0;
      read_valid  <= '0;
    end else begin
      if (issue) begin
        mac_rd_addr <= walk_addr;
      end
      read_valid[0] <= issue;
      for (int unsigned k = 1; k <= LATENCY; k++) begin
        read_valid[k] <= read_valid[k-1];
      end
    end
  end

  assign mac_rd_en    = read_valid[0];
  assign read_pending = |read_valid[LATENCY:1];

  // ---------------------------------------------------------------------------
  // Stage 4: capture into the signature register

  cmb_misr #(
      .WIDTH(WIDTH),
      .POLY (POLY),
      .SEED (SEED)
  ) u_misr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (pass_begin),
      .clear    (op.clear),
      .shift    (read_valid[LATENCY]),
      .restart  (1'b0),
      .data     (mem.rd_data[WIDTH-1:0]),
      .signature(signature)
  );

  // ---------------------------------------------------------------------------
  // Pass end and verdict

  // test_en falls with the last reads still in flight, so the pass ends once they are compressed
  assign pass_begin = op.test_en && !test_en_q;
  assign pass_end   = pass_open && !op.test_en && !pipe_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open <= 1'b0;
    end else if (pass_begin) begin
      pass_open <= 1'b1;
    end else if (pass_end) begin
      pass_open <= 1'b0;
    end
  end

  // The full-width difference is registered first, so the wide compare gets a cycle of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_due <= 1'b0;
    end else begin
      verdict_due <= pass_end && op.golden && !pass_aborted && !grant_missed;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_end) begin
      sig_diff <= signature ^ GOLDEN_SIG;
    end
  end

  assign verdict_fail = verdict_due && (sig_diff != '0);
  assign record_diff  = RECORD_DIFF_W'(sig_diff);

  // ---------------------------------------------------------------------------
  // Signature record queue, one entry

  // Mode register at the collar end of the group's broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_mode <= DIAG_GONOGO;
    end else begin
      diag_mode <= fail.diag_mode;
    end
  end

  assign record_push = verdict_fail && (diag_mode == DIAG_FIRST_FAIL || diag_mode == DIAG_FULL_LOG);

  always_ff @(posedge clk) begin
    if (!rst_n || op.clear) begin
      record_valid <= 1'b0;
    end else if (record_push) begin
      record_valid <= 1'b1;
    end else if (fail.pop) begin
      record_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) begin
      record_entry <= '{
          session: session,
          addr: record_diff[12:0],
          elem: SIG_RECORD_ELEM,
          iteration: '0,
          op_index: '0,
          paired: 1'b0,
          syndrome: '{
              low_bit: record_diff[20:13],
              high_bit: record_diff[28:21],
              count: {1'b0, record_diff[31:29]}
          }
      };
    end
  end

  assign fail.valid     = record_valid;
  assign fail.more      = 1'b0;
  assign fail.entry     = record_entry;
  assign fail.threshold = 1'b0;

  // ---------------------------------------------------------------------------
  // Results

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_sticky  <= 1'b0;
      pass_aborted <= 1'b0;
      passes       <= '0;
      unrepairable <= 1'b0;
    end else if (op.clear) begin
      fail_sticky  <= 1'b0;
      pass_aborted <= 1'b0;
      passes       <= '0;
      unrepairable <= 1'b0;
    end else if (pass_begin) begin
      pass_aborted <= op.aborting;
      if (passes != PASSES_MAX) begin
        passes <= passes + PASS_W'(1);
      end
    end else begin
      if (op.aborting && op.test_en) begin
        pass_aborted <= 1'b1;
      end
      if (verdict_fail) begin
        fail_sticky <= 1'b1;
        if (op.repair_mode) begin
          unrepairable <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy, mode and results

  // Busy holds through the verdict, so the context's done follows FAIL and any record
  assign pipe_busy = op_q.valid | mac_rd_en | read_pending;
  assign busy = pipe_busy | pass_end | verdict_due;

  cmb_grant_ctl u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (op.clear),
      .launch       (pass_begin),
      .test_en      (op.test_en),
      .busy         (busy),
      .infield      (op.infield),
      .aborting     (op.aborting),
      .grant_expire (op.grant_expire),
      .mem_grant    (mem_grant),
      .test_mode    (test_mode),
      .mem_req      (mem_req),
      .take_part    (take_part),
      .dropped      (grant_dropped),
      .missed       (grant_missed),
      .grant_wait   (op.grant_wait),
      .grant_event  (op.grant_event),
      .grant_timeout(op.result.grant_timeout),
      .grant_lost   (op.result.grant_lost)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_en_q <= 1'b0;
      tested    <= 1'b0;
      session   <= '0;
    end else begin
      test_en_q <= op.test_en;
      if (op.clear) begin
        tested  <= 1'b0;
        session <= '0;
      end
      if (op.test_en && !test_en_q) begin
        tested  <= 1'b1;
        session <= op.session;
      end
      // A ROM that never took its macro was not tested
      if (grant_dropped) begin
        tested <= 1'b0;
      end
    end
  end

  assign repair_value           = '0;

  assign op.busy                = busy;
  assign op.fail                = fail_sticky;
  assign op.retest              = 1'b0;
  assign op.restore_need        = 1'b0;
  assign op.result.tested       = tested;
  assign op.result.fail         = fail_sticky;
  assign op.result.session      = session;
  assign op.result.col_fail     = {{(DATA_W - WIDTH) {1'b0}}, signature};
  assign op.result.repaired     = 1'b0;
  assign op.result.unrepairable = unrepairable;
  assign op.result.passes       = passes;
  assign op.result.repair       = '0;
  assign op.result.ecc          = '0;

  // ---------------------------------------------------------------------------
  // Macro pins: reads only, and the write port and repair port at 0 in both modes

  assign mem.rd_en              = test_mode ? mac_rd_en : func.rd_en;
  assign mem.rd_addr            = test_mode ? mac_rd_addr : func.rd_addr;
  assign mem.wr_en              = 1'b0;
  assign mem.wr_addr            = '0;
  assign mem.wr_data            = '0;
  assign mem.wr_mask            = '0;

  assign func.rd_data           = mem.rd_data;

  assign mem.rep_row_en         = '0;
  assign mem.rep_row            = '0;
  assign mem.rep_col_en         = '0;
  assign mem.rep_col_io         = '0;

endmodule
