// Transparent datapath of a transparent-capable SRAM collar. The read marked lead at each word
// captures the content c, and the later ops at that word work on c XOR their pattern: a write
// drives it and a read expects it. The c of every lead read is compressed into the prediction
// register of its order in a signature pass, or into the element signature E in a march pass,
// and E is compared with its prediction once the pass's last step has been issued. We also
// follow the pattern that our words are left under, so that after an ABORT the restore pass
// reads each word under its own pattern and we can tell whether we need that pass at all.
module cmb_tran_path
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    launch,
    input  logic                                    enable,
    input  logic                                    aborting,
    input  logic        [            SESSION_W-1:0] session,
    // Pass, loaded with the front's current pass
    input  logic                                    pass_start,
    input  logic                                    pend_signature,
    input  order_e                                  pend_order,
    input  logic                                    pend_restore,
    input  logic        [           ELEM_IDX_W-1:0] cur_elem,
    input  bg_set_e                                 cur_set,
    input  logic        [           BG_INDEX_W-1:0] cur_index,
    // Issue stage and read pipe of the collar
    input  logic                                    issue,
    input  logic                                    read_issue,
    // The op's valid, write, mask and index bits are the collar's business
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_word_t                                op_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MEM_TYPES[TYPE].latency:0] read_valid,
    input  logic        [MEM_TYPES[TYPE].width-1:0] rd_data,
    // Patterns of the op at the issue stage and of the read at the capture stage
    input  logic        [MEM_TYPES[TYPE].width-1:0] write_pattern,
    input  logic        [MEM_TYPES[TYPE].width-1:0] read_pattern,
    output bg_set_e                                 read_set,
    output logic        [           BG_INDEX_W-1:0] read_index,
    output src_e                                    read_src,
    output logic        [MEM_TYPES[TYPE].width-1:0] write_data,
    output logic                                    lead_return,
    output logic        [MEM_TYPES[TYPE].width-1:0] expect_data,
    // Restore after an ABORT
    output logic                                    restore_need,
    // Verdicts and records
    output logic                                    busy,
    output logic                                    fail,
    output logic                                    mute,
    output logic                                    record_valid,
    output fail_entry_t                             record_entry
);

  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned DEPTH = MT.depth;
  localparam int unsigned LATENCY = MT.latency;
  localparam logic [DATA_W-1:0] POLY_FULL = sig_poly(TYPE);
  localparam logic [DATA_W-1:0] SEED_FULL = sig_seed(TYPE);
  localparam logic [WIDTH-1:0] POLY = POLY_FULL[WIDTH-1:0];
  localparam logic [WIDTH-1:0] SEED = SEED_FULL[WIDTH-1:0];
  localparam int unsigned STEP_W = $clog2(DEPTH + 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DEPTH - 1);
  localparam int unsigned RECORD_DIFF_W = 32;
  localparam int unsigned DIFF_W = (WIDTH < RECORD_DIFF_W) ? WIDTH : RECORD_DIFF_W;
  localparam int unsigned LEVELS = clog2_of(WIDTH);

  // Cycles from the final op at the issue stage to the compare. The compare reads E in the only
  // cycle in which the pass's last lead read is in and the next pass's first one is not yet.
  localparam int unsigned CLOSE_DELAY = LATENCY + 3;

  if (!is_transparent(TYPE)) begin : g_bad_type
    $error("cmb_tran_path: TYPE must be transparent-capable");
  end

  typedef enum logic [1:0] {
    TARGET_E    = 2'd0,
    TARGET_UP   = 2'd1,
    TARGET_DOWN = 2'd2
  } target_e;

  typedef struct packed {
    logic    lead;
    logic    seed;
    target_e target;
  } lead_tag_t;

  typedef struct packed {
    bg_set_e               set;
    logic [BG_INDEX_W-1:0] index;
    src_e                  src;
  } pattern_t;

  localparam pattern_t SOLID_D = '{set: BG_SOLID, index: '0, src: SRC_D};

  // Whether a pattern is zero at every word of this type
  function automatic logic is_solid(input pattern_t pattern);
    logic [BG_INDEX_W-1:0] level;
    if (pattern.src == SRC_ND || pattern.src == SRC_NP) begin
      return 1'b0;
    end
    level = pattern.index;
    if (pattern.src == SRC_P && level != '0) begin
      level = level - BG_INDEX_W'(1);
    end
    case (pattern.set)
      BG_SOLID:              return 1'b1;
      BG_ROW_STRIPE:         return MT.rows == 1;
      BG_UCFST, BG_UCFDST:   return level == '0 || level > BG_INDEX_W'(LEVELS);
      BG_RCFST:              return level == '0 || level > BG_INDEX_W'(1);
      BG_CRCFST, BG_CRCFDST: return level == '0 || level > BG_INDEX_W'(3);
      BG_CCFST:              return level == '0 || level > BG_INDEX_W'(WIDTH);
      default:               return 1'b0;
    endcase
  endfunction

  // Current pass
  logic                          pass_signature;
  order_e                        pass_order;
  logic                          pass_restore;
  logic      [       STEP_W-1:0] steps;
  logic      [       STEP_W-1:0] step_now;
  logic                          final_op;

  // Lead reads
  target_e                       read_target;
  lead_tag_t                     tags            [LATENCY+1];
  logic      [        WIDTH-1:0] content;
  logic                          compress;
  logic                          compress_seed;
  target_e                       compress_target;
  logic      [        WIDTH-1:0] sig_up;
  logic      [        WIDTH-1:0] sig_down;
  logic      [        WIDTH-1:0] sig_elem;

  // Verdict
  logic      [  CLOSE_DELAY-1:0] closing;
  order_e                        close_order;
  logic                          close_restore;
  logic      [   ELEM_IDX_W-1:0] close_elem;
  logic      [        WIDTH-1:0] prediction;
  logic                          verdict_due;
  logic                          verdict_fail;
  logic                          verdict_restore;
  logic      [   ELEM_IDX_W-1:0] verdict_elem;
  logic      [       DIFF_W-1:0] verdict_diff;
  logic      [RECORD_DIFF_W-1:0] record_diff;
  logic                          mute_q;

  // Patterns left in the words
  logic                          write_now;
  src_e                          write_src;
  logic                          written;
  src_e                          last_src;
  pattern_t                      resting;
  pattern_t                      latest;

  // ---------------------------------------------------------------------------
  // Pass and step count

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_signature <= 1'b0;
      pass_order     <= ORDER_UP;
      pass_restore   <= 1'b0;
    end else if (pass_start) begin
      pass_signature <= pend_signature;
      pass_order     <= (pend_order == ORDER_DOWN) ? ORDER_DOWN : ORDER_UP;
      pass_restore   <= pend_restore;
    end
  end

  // A pass cut short by ABORT never issues its final step, so it is never compared
  assign step_now = op_q.first ? '0 : steps;
  assign final_op = enable && issue && op_q.last && !pass_signature && (step_now == LAST_STEP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
    end else if (issue) begin
      steps <= op_q.last ? step_now + STEP_W'(1) : step_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Patterns of the words
  //
  // The resting pattern is that of the last write of the last pass with a write that we
  // completed. In a pass we take part in, the words of the steps already issued hold the
  // pattern of the pass's last write instead, until the pass completes.

  assign write_now = enable && issue && op_q.write && !pass_restore;
  assign write_src = write_now ? op_q.src : last_src;
  assign latest    = '{set: cur_set, index: cur_index, src: last_src};

  always_ff @(posedge clk) begin
    if (!rst_n || clear || launch) begin
      written  <= 1'b0;
      last_src <= SRC_D;
      resting  <= SOLID_D;
    end else if (final_op && pass_restore) begin
      written <= 1'b0;
      resting <= SOLID_D;
    end else if (final_op && (written || write_now)) begin
      written <= 1'b0;
      resting <= '{set: cur_set, index: cur_index, src: write_src};
    end else if (write_now) begin
      written  <= 1'b1;
      last_src <= op_q.src;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_need <= 1'b0;
    end else begin
      restore_need <= !is_solid(resting) || (written && !is_solid(latest));
    end
  end

  // A restore read takes the pattern its word holds, and a restore write puts c back
  always_comb begin
    if (!pass_restore) begin
      {read_set, read_index, read_src} = {cur_set, cur_index, op_q.src};
    end else if (written && op_q.written) begin
      {read_set, read_index, read_src} = latest;
    end else begin
      {read_set, read_index, read_src} = resting;
    end
  end

  // ---------------------------------------------------------------------------
  // Write data and lead tags

  assign write_data = content ^ (pass_restore ? '0 : write_pattern);

  // A lead read feeds E in a march pass and the prediction of its order in a signature pass
  always_comb begin
    if (!pass_signature) begin
      read_target = TARGET_E;
    end else if (pass_order == ORDER_DOWN) begin
      read_target = TARGET_DOWN;
    end else begin
      read_target = TARGET_UP;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      tags[0] <= '{lead: enable && op_q.lead, seed: op_q.first, target: read_target};
    end
    for (int unsigned k = 1; k <= LATENCY; k++) begin
      if (read_valid[k-1]) begin
        tags[k] <= tags[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture and expected data

  assign lead_return = read_valid[LATENCY] && tags[LATENCY].lead;
  assign expect_data = content ^ read_pattern;

  always_ff @(posedge clk) begin
    if (lead_return) begin
      content <= rd_data ^ read_pattern;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compress        <= 1'b0;
      compress_seed   <= 1'b0;
      compress_target <= TARGET_E;
    end else begin
      compress <= lead_return;
      if (lead_return) begin
        compress_seed   <= tags[LATENCY].seed;
        compress_target <= tags[LATENCY].target;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction registers and element signature

  cmb_misr #(
      .WIDTH(WIDTH),
      .POLY (POLY),
      .SEED (SEED)
  ) u_sig_up (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (1'b0),
      .clear    (clear),
      .shift    (compress && compress_target == TARGET_UP),
      .restart  (compress_seed),
      .data     (content),
      .signature(sig_up)
  );

  cmb_misr #(
      .WIDTH(WIDTH),
      .POLY (POLY),
      .SEED (SEED)
  ) u_sig_down (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (1'b0),
      .clear    (clear),
      .shift    (compress && compress_target == TARGET_DOWN),
      .restart  (compress_seed),
      .data     (content),
      .signature(sig_down)
  );

  cmb_misr #(
      .WIDTH(WIDTH),
      .POLY (POLY),
      .SEED (SEED)
  ) u_sig_elem (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (1'b0),
      .clear    (clear),
      .shift    (compress && compress_target == TARGET_E),
      .restart  (compress_seed),
      .data     (content),
      .signature(sig_elem)
  );

  // ---------------------------------------------------------------------------
  // Element compare

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing <= '0;
    end else begin
      closing <= {closing[CLOSE_DELAY-2:0], final_op};
    end
  end

  always_ff @(posedge clk) begin
    if (final_op) begin
      close_order   <= pass_order;
      close_restore <= pass_restore;
      close_elem    <= cur_elem;
    end
  end

  assign prediction = (close_order == ORDER_DOWN) ? sig_down : sig_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_due <= 1'b0;
    end else begin
      verdict_due <= closing[CLOSE_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (closing[CLOSE_DELAY-1]) begin
      verdict_fail    <= sig_elem != prediction;
      verdict_diff    <= DIFF_W'(sig_elem ^ prediction);
      verdict_restore <= close_restore;
      verdict_elem    <= close_elem;
    end
  end

  // The record goes out a cycle after the verdict, in the slot of the next pass's first read,
  // which is a lead read and makes no record of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail         <= 1'b0;
      record_valid <= 1'b0;
    end else begin
      record_valid <= verdict_due && verdict_fail && !verdict_restore;
      if (clear) begin
        fail <= 1'b0;
      end else if (verdict_due && verdict_fail) begin
        fail <= 1'b1;
      end
    end
  end

  assign record_diff = RECORD_DIFF_W'(verdict_diff);

  // The verdict registers hold until the next pass's compare, so the entry needs no register
  assign record_entry = '{
          session: session,
          addr: record_diff[12:0],
          elem: verdict_elem,
          iteration: '0,
          op_index: '0,
          paired: 1'b1,
          syndrome: '{
              low_bit: record_diff[20:13],
              high_bit: record_diff[28:21],
              count: {1'b0, record_diff[31:29]}
          }
      };

  assign busy = compress | (|closing) | verdict_due | record_valid;

  // ---------------------------------------------------------------------------
  // No records from the ABORT on

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mute_q <= 1'b0;
    end else if (launch) begin
      mute_q <= enable && aborting;
    end else if (enable && aborting) begin
      mute_q <= 1'b1;
    end
  end

  assign mute = mute_q || (enable && aborting);

endmodule
