// Memory collar. In functional mode the macro pins follow the chip's own bus through a plain
// mux. In test mode we take the group's op word, walk our own depth, drive one macro op per cycle
// from a register and rebuild each read's expected data from a short tag that travels with it.
// A transparent-capable type adds the datapath of a transparent run, and a two-port collar in a
// paired pass also reads the write's neighbour in the cycle of each write.
module cmb_collar
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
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
    input  logic              chain_update,
    input  repair_t           chain_value,
    output repair_t           repair_value
);

  // Type constants
  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned DEPTH = MT.depth;
  localparam int unsigned MUX = MT.mux;
  localparam int unsigned LATENCY = MT.latency;
  localparam int unsigned MASK_BYTES = MT.mask_bytes;
  localparam int unsigned PATTERN_W = 4;

  // Byte enables of a plain write
  localparam logic [MASK_W-1:0] ALL_BYTES = MASK_W'((64'd1 << MASK_BYTES) - 64'd1);

  typedef struct packed {
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    bg_set_e               set;
    logic [BG_INDEX_W-1:0] index;
    src_e                  src;
    logic                  mask;
    logic [PATTERN_W-1:0]  pattern;
  } expect_tag_t;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [ROW_W-1:0]      row;
    logic [2:0]            op_index;
    logic                  paired;
    logic [ELEM_IDX_W-1:0] elem;
    logic [ITER_W-1:0]     iteration;
    logic [SESSION_W-1:0]  session;
  } log_tag_t;

  localparam int unsigned LOG_TAG_W = $bits(log_tag_t);

  // Pending descriptor. The front module reads most of its fields, and the bound
  // checkers read the descriptor and its take-part decision here.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                        pend_desc;
  logic                         pend_take;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pend_fresh;

  // Current pass
  bg_set_e                      cur_set;
  logic        [BG_INDEX_W-1:0] cur_index;
  logic        [ PATTERN_W-1:0] cur_pattern;
  logic        [ELEM_IDX_W-1:0] cur_elem;
  logic        [    ITER_W-1:0] cur_iteration;
  logic                         cur_pairs;
  src_e                         cur_pair_src;

  // Op register and generation. The bound checkers read the accept and the pass start,
  // and only the transparent datapath reads the op's lead bit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         op_accept;
  logic                         pass_start;
  op_word_t                     op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         walk_active;
  logic        [    ADDR_W-1:0] walk_addr;
  logic        [     ROW_W-1:0] walk_row;
  logic        [     COL_W-1:0] walk_col;
  logic                         pair_valid;
  logic        [    ADDR_W-1:0] pair_addr;
  logic        [     ROW_W-1:0] pair_row;
  logic        [     COL_W-1:0] pair_col;
  logic                         issue;
  logic                         pair_read;
  logic                         read_issue;
  logic        [     WIDTH-1:0] write_pattern;
  logic        [     WIDTH-1:0] write_bg;
  logic        [    MASK_W-1:0] pattern_bytes;
  logic        [    MASK_W-1:0] write_bytes;

  // Macro input register
  logic                         mac_rd_en;
  logic        [    ADDR_W-1:0] mac_rd_addr;
  logic                         mac_wr_en;
  logic        [    ADDR_W-1:0] mac_wr_addr;
  logic        [     WIDTH-1:0] mac_wr_data;
  logic        [    MASK_W-1:0] mac_wr_mask;

  // Reads waiting for the macro, index k is k cycles after the pins
  logic        [     LATENCY:0] read_valid;
  expect_tag_t                  read_expect     [LATENCY+1];
  log_tag_t                     read_log        [LATENCY+1];
  logic                         read_pending;

  // Read capture
  logic        [     WIDTH-1:0] expect_data;
  logic                         capture_valid;
  logic        [     WIDTH-1:0] capture_data;
  logic        [     WIDTH-1:0] capture_expect;
  log_tag_t                     capture_log;

  // Compare outputs: the fail vector with its row for the RA, the read result for the log
  logic                         vector_valid;
  logic        [     WIDTH-1:0] vector;
  logic        [ LOG_TAG_W-1:0] vector_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  log_tag_t                     vector_log;
  log_tag_t                     result_log;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         result_valid;
  logic                         result_fail;
  syndrome_t                    result_syndrome;
  logic        [ LOG_TAG_W-1:0] result_tag;
  fail_entry_t                  fail_entry;
  logic                         fail_sticky;
  logic        [     WIDTH-1:0] col_fail;

  // Transparent datapath
  logic                         tran_on;
  bg_set_e                      tran_set;
  logic        [BG_INDEX_W-1:0] tran_index;
  src_e                         tran_src;
  logic        [     WIDTH-1:0] tran_write;
  logic                         tran_lead;
  logic        [     WIDTH-1:0] tran_expect;
  logic                         tran_busy;
  logic                         tran_fail;
  logic                         tran_mute;
  logic                         tran_record;
  fail_entry_t                  tran_entry;
  logic                         restore_need;

  // Towards the fail queue: the ECC stage, or the stage-6 result in a type without a code
  logic                         log_valid;
  logic                         log_fail;
  fail_entry_t                  log_entry;
  logic                         log_record;
  logic                         ecc_busy;

  // Handshake
  logic                         take_part;
  logic                         grant_dropped;
  logic                         grant_missed;

  // Results
  logic        [           1:0] lead_tail;
  logic                         busy;
  logic                         test_en_q;
  logic                         tested;
  logic        [ SESSION_W-1:0] session;

  // Repair passes
  logic                         pass_begin;
  logic                         pass_end;
  logic                         pass_open;
  logic                         pipe_busy;
  logic                         vector_fail;
  logic                         analysing;
  // The bound cover points read the pass's fail flag and the soft-repair decision
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         pass_fail;
  logic                         soft_allowed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    PASS_W-1:0] passes;
  logic                         retest;
  logic                         repaired;
  logic                         unrepairable;

  // ---------------------------------------------------------------------------
  // Stage 1: descriptor double buffer and op register

  cmb_collar_front #(
      .TYPE(TYPE)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (op.test_en && take_part),
      .transparent  (op.transparent),
      .restore_take (restore_need),
      .desc_valid   (op.desc_valid),
      .desc         (op.desc),
      .op           (op.op),
      .pend_desc    (pend_desc),
      .pend_fresh   (pend_fresh),
      .pend_take    (pend_take),
      // The pass index and the current take-part flag are used inside the front module only
      /* verilator lint_off PINCONNECTEMPTY */
      .pend_index   (),
      .cur_take     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pass_start   (pass_start),
      .cur_set      (cur_set),
      .cur_index    (cur_index),
      .cur_pattern  (cur_pattern),
      .cur_elem     (cur_elem),
      .cur_iteration(cur_iteration),
      .cur_pairs    (cur_pairs),
      .cur_pair_src (cur_pair_src),
      .op_accept    (op_accept),
      .op_q         (op_q)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: address and write data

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
      .prep_pair      (pend_desc.pair),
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

  // Paired read beside a write, where the neighbour exists
  assign pair_read = issue && op_q.write && cur_pairs && pair_valid;
  assign read_issue = issue && (!op_q.write || pair_read);

  cmb_bg_gen #(
      .WIDTH     (WIDTH),
      .MUX       (MUX),
      .ODD_MIRROR(MT.odd_mirror)
  ) u_write_bg (
      .set  (cur_set),
      .index(cur_index),
      .src  (op_q.src),
      .row  (walk_row),
      .col  (walk_col),
      .data (write_pattern)
  );

  assign write_bg = tran_on ? tran_write : write_pattern;

  // Byte j of a masked op follows pattern bit j mod 4
  for (genvar j = 0; j < MASK_W; j++) begin : g_pattern_byte
    if (j < MASK_BYTES) begin : g_used
      assign pattern_bytes[j] = cur_pattern[j%PATTERN_W];
    end else begin : g_unused
      assign pattern_bytes[j] = 1'b0;
    end
  end

  assign write_bytes = (op_q.mask && !tran_on) ? pattern_bytes : ALL_BYTES;

  // ---------------------------------------------------------------------------
  // Stage 3: macro input register

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_wr_en   <= 1'b0;
      mac_rd_addr <= '0;
      mac_wr_addr <= '0;
      mac_wr_mask <= '0;
    end else begin
      mac_wr_en <= issue && op_q.write;
      if (read_issue) begin
        mac_rd_addr <= op_q.write ? pair_addr : walk_addr;
      end
      if (issue && op_q.write) begin
        mac_wr_addr <= walk_addr;
        mac_wr_mask <= write_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && op_q.write) begin
      mac_wr_data <= write_bg;
    end
  end

  // Tags of a read, launched with the read and delayed by the macro latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid[0] <= read_issue;
      for (int unsigned k = 1; k <= LATENCY; k++) begin
        read_valid[k] <= read_valid[k-1];
      end
    end
  end

  // The first tag stage loads every cycle, because an enable from read_issue would fan out
  // to every tag bit at the end of the issue decision; read_valid[0] marks the cycles that count.
  always_ff @(posedge clk) begin
    read_expect[0] <= '{
        row: op_q.write ? pair_row : walk_row,
        col: op_q.write ? pair_col : walk_col,
        set: op_q.write ? cur_set : tran_set,
        index: op_q.write ? cur_index : tran_index,
        src: op_q.write ? cur_pair_src : tran_src,
        mask: op_q.mask && !op_q.write,
        pattern: cur_pattern
    };
    read_log[0] <= '{
        addr: op_q.write ? pair_addr : walk_addr,
        row: op_q.write ? pair_row : walk_row,
        op_index: op_q.op_index,
        paired: op_q.write,
        elem: cur_elem,
        iteration: cur_iteration,
        session: session
    };
    for (int unsigned k = 1; k <= LATENCY; k++) begin
      if (read_valid[k-1]) begin
        read_expect[k] <= read_expect[k-1];
        read_log[k]    <= read_log[k-1];
      end
    end
  end

  assign mac_rd_en    = read_valid[0];
  assign read_pending = |read_valid[LATENCY:1];

  // ---------------------------------------------------------------------------
  // Stage 4: read data capture and expected data

  cmb_expect_gen #(
      .TYPE(TYPE)
  ) u_expect (
      .set    (read_expect[LATENCY].set),
      .index  (read_expect[LATENCY].index),
      .src    (read_expect[LATENCY].src),
      .row    (read_expect[LATENCY].row),
      .col    (read_expect[LATENCY].col),
      .mask   (read_expect[LATENCY].mask),
      .pattern(read_expect[LATENCY].pattern),
      .data   (expect_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= read_valid[LATENCY] && !tran_lead;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid[LATENCY]) begin
      capture_data   <= mem.rd_data[WIDTH-1:0];
      capture_expect <= tran_on ? tran_expect : expect_data;
      capture_log    <= read_log[LATENCY];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: compare, syndrome and column fails

  cmb_compare #(
      .WIDTH(WIDTH),
      .TAG_W(LOG_TAG_W)
  ) u_compare (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (op.clear),
      .in_valid       (capture_valid),
      .in_data        (capture_data),
      .in_expect      (capture_expect),
      .in_tag         (capture_log),
      .vector_valid   (vector_valid),
      .vector         (vector),
      .vector_tag     (vector_tag),
      .result_valid   (result_valid),
      .result_fail    (result_fail),
      .result_syndrome(result_syndrome),
      .result_tag     (result_tag),
      .fail           (fail_sticky),
      .col_fail       (col_fail)
  );

  assign result_log = log_tag_t'(result_tag);

  // ---------------------------------------------------------------------------
  // Transparent datapath, in transparent-capable types only

  if (is_transparent(TYPE)) begin : g_tran
    cmb_tran_path #(
        .TYPE(TYPE)
    ) u_tran (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (op.clear),
        .launch        (pass_begin),
        .enable        (op.transparent),
        .aborting      (op.aborting),
        .session       (session),
        .pass_start    (pass_start),
        .pend_signature(pend_desc.signature),
        .pend_order    (pend_desc.order),
        .pend_restore  (pend_desc.restore),
        .cur_elem      (cur_elem),
        .cur_set       (cur_set),
        .cur_index     (cur_index),
        .issue         (issue),
        .read_issue    (read_issue),
        .op_q          (op_q),
        .read_valid    (read_valid),
        .rd_data       (mem.rd_data[WIDTH-1:0]),
        .write_pattern (write_pattern),
        .read_pattern  (expect_data),
        .read_set      (tran_set),
        .read_index    (tran_index),
        .read_src      (tran_src),
        .write_data    (tran_write),
        .lead_return   (tran_lead),
        .expect_data   (tran_expect),
        .restore_need  (restore_need),
        .busy          (tran_busy),
        .fail          (tran_fail),
        .mute          (tran_mute),
        .record_valid  (tran_record),
        .record_entry  (tran_entry)
    );

    assign tran_on = op.transparent;
  end else begin : g_no_tran
    assign {tran_on, tran_write, tran_lead, tran_expect, tran_busy, tran_fail, tran_mute,
            tran_record, tran_entry, restore_need} = '0;
    assign {tran_set, tran_index, tran_src} = {cur_set, cur_index, op_q.src};
  end

  // ---------------------------------------------------------------------------
  // Fail queue towards the diagnosis log

  assign fail_entry = '{
          session: result_log.session,
          addr: result_log.addr,
          elem: result_log.elem,
          iteration: result_log.iteration,
          op_index: result_log.op_index,
          paired: result_log.paired,
          syndrome: result_syndrome
      };

  // ECC stages, in a type with a code
  if (has_ecc(TYPE)) begin : g_ecc
    cmb_collar_ecc #(
        .TYPE(TYPE)
    ) u_ecc (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (op.clear),
        .ecc_log     (fail.ecc_log),
        .vector_valid(vector_valid),
        .vector      (vector),
        .result_valid(result_valid),
        .result_fail (result_fail),
        .result_entry(fail_entry),
        .record_valid(tran_record),
        .log_valid   (log_valid),
        .log_fail    (log_fail),
        .log_entry   (log_entry),
        .log_record  (log_record),
        .busy        (ecc_busy),
        .counts      (op.result.ecc)
    );
  end else begin : g_no_ecc
    assign {log_valid, log_fail, log_entry, log_record} = {
      result_valid, result_fail, fail_entry, tran_record
    };
    assign ecc_busy = 1'b0;
    assign op.result.ecc = '0;
  end

  cmb_fail_fifo #(
      .LATENCY  (LATENCY),
      .SIGNATURE(is_transparent(TYPE)),
      .ECC      (has_ecc(TYPE))
  ) u_fail_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (op.clear),
      .arm         (op.test_en && !test_en_q),
      .result_valid(log_valid),
      .result_fail (log_fail),
      .result_entry(log_entry),
      .mute        (tran_mute),
      .record_valid(log_record),
      .record_entry(tran_entry),
      .fail        (fail)
  );

  // ---------------------------------------------------------------------------
  // Redundancy analysis and repair register

  // test_en may fall with the last reads still in flight, so the pass ends once they are done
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

  assign vector_fail = vector_valid && (vector != '0);
  assign vector_log  = log_tag_t'(vector_tag);

  cmb_collar_repair #(
      .TYPE(TYPE)
  ) u_repair (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (op.clear),
      .test_en     (op.test_en),
      .aborting    (op.aborting),
      .missed      (grant_missed),
      .repair_mode (op.repair_mode),
      .max_passes  (op.max_passes),
      .chain_update(chain_update),
      .chain_value (chain_value),
      .pass_begin  (pass_begin),
      .pass_end    (pass_end),
      .vector_fail (vector_fail),
      .fail_row    (vector_log.row),
      .fail_vector ({{(DATA_W - WIDTH) {1'b0}}, vector}),
      .repair_value(repair_value),
      .analysing   (analysing),
      .pass_fail   (pass_fail),
      .soft_allowed(soft_allowed),
      .passes      (passes),
      .retest      (retest),
      .repaired    (repaired),
      .unrepairable(unrepairable),
      .rep_row_en  (mem.rep_row_en),
      .rep_row     (mem.rep_row),
      .rep_col_en  (mem.rep_col_en),
      .rep_col_io  (mem.rep_col_io)
  );

  // ---------------------------------------------------------------------------
  // Busy, mode and results

  // A lead read leaves the pipe with its compress, a cycle before a compared read would, so we
  // hold busy for that cycle as well. Only a hold shows the difference, because at a pass end the
  // end cycle covers it, and the tail stays out of pipe_busy to leave the pass end where it was.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_tail <= '0;
    end else begin
      lead_tail <= {lead_tail[0], tran_lead};
    end
  end

  // The analysis after a pass counts as busy in repair mode, so the context's done follows any
  // soft repair. Without repair mode its result is not used, and the test ends without waiting.
  assign pipe_busy = op_q.valid | mac_rd_en | mac_wr_en | read_pending | capture_valid | vector_valid
                   | tran_busy | ecc_busy;
  assign busy = pipe_busy | lead_tail[1] | pass_end | (analysing && op.repair_mode);

  // Test-mode register and handshake. The macro leaves test mode at the first edge in reset,
  // and an op already at its pins completes at that edge.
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
      // A memory that never took its macro was not tested
      if (grant_dropped) begin
        tested <= 1'b0;
      end
    end
  end

  assign op.busy                = busy;
  assign op.fail                = (fail_sticky || tran_fail) && !repaired;
  assign op.retest              = retest;
  assign op.restore_need        = restore_need;
  assign op.result.tested       = tested;
  assign op.result.fail         = fail_sticky || tran_fail;
  assign op.result.session      = session;
  assign op.result.col_fail     = {{(DATA_W - WIDTH) {1'b0}}, col_fail};
  assign op.result.repaired     = repaired;
  assign op.result.unrepairable = unrepairable;
  assign op.result.passes       = passes;
  assign op.result.repair       = repair_value;

  // ---------------------------------------------------------------------------
  // Macro pins

  assign mem.rd_en              = test_mode ? mac_rd_en : func.rd_en;
  assign mem.rd_addr            = test_mode ? mac_rd_addr : func.rd_addr;
  assign mem.wr_en              = test_mode ? mac_wr_en : func.wr_en;
  assign mem.wr_addr            = test_mode ? mac_wr_addr : func.wr_addr;
  assign mem.wr_data            = test_mode ? DATA_W'(mac_wr_data) : func.wr_data;
  assign mem.wr_mask            = test_mode ? mac_wr_mask : func.wr_mask;

  assign func.rd_data           = mem.rd_data;

endmodule
