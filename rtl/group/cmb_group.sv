// One group: the sequencer with its four contexts and the collars of the group. Each collar
// follows the context selected at its launch and takes that context's op word and descriptors
// through a 4:1 mux; the collar registers them on its side. Results are read back one collar at
// a time through a two-stage registered mux.
module cmb_group
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    cmb_launch_if.group launch,
    cmb_prog_if.requester prog,
    cmb_rb_if.group readback,
    cmb_log_if.group log,
    cmb_chain_if.group chain,

    input  logic [NUM_COLLARS-1:0]                                func_rd_en,
    input  logic [NUM_COLLARS-1:0][        ADDR_W-1:0]            func_rd_addr,
    input  logic [NUM_COLLARS-1:0]                                func_wr_en,
    input  logic [NUM_COLLARS-1:0][        ADDR_W-1:0]            func_wr_addr,
    input  logic [NUM_COLLARS-1:0][        DATA_W-1:0]            func_wr_data,
    input  logic [NUM_COLLARS-1:0][        MASK_W-1:0]            func_wr_mask,
    output logic [NUM_COLLARS-1:0][        DATA_W-1:0]            func_rd_data,
    output logic [NUM_COLLARS-1:0]                                mem_test,
    output logic [NUM_COLLARS-1:0]                                mem_rd_en,
    output logic [NUM_COLLARS-1:0][        ADDR_W-1:0]            mem_rd_addr,
    output logic [NUM_COLLARS-1:0]                                mem_wr_en,
    output logic [NUM_COLLARS-1:0][        ADDR_W-1:0]            mem_wr_addr,
    output logic [NUM_COLLARS-1:0][        DATA_W-1:0]            mem_wr_data,
    output logic [NUM_COLLARS-1:0][        MASK_W-1:0]            mem_wr_mask,
    input  logic [NUM_COLLARS-1:0][        DATA_W-1:0]            mem_rd_data,
    output logic [NUM_COLLARS-1:0][MAX_SPARE_ROWS-1:0]            mem_rep_row_en,
    output logic [NUM_COLLARS-1:0][MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rep_row,
    output logic [NUM_COLLARS-1:0][MAX_SPARE_COLS-1:0]            mem_rep_col_en,
    output logic [NUM_COLLARS-1:0][MAX_SPARE_COLS-1:0][ IO_W-1:0] mem_rep_col_io,
    output logic [NUM_COLLARS-1:0]                                mem_req,
    input  logic [NUM_COLLARS-1:0]                                mem_grant
);

  localparam int unsigned NC = NUM_COLLARS;

  function automatic logic has_segments();
    for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
      if (MEM_TYPES[cmb_cfg_pkg::mem_type(
              GROUP, c
          )].spare_rows + MEM_TYPES[cmb_cfg_pkg::mem_type(
              GROUP, c
          )].spare_cols > 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  localparam logic HAS_SEGMENTS = has_segments();

  cmb_op_if op_bus[NC] ();
  cmb_mem_if func_bus[NC] ();
  cmb_mem_if mem_bus[NC] ();

  op_word_t [NUM_CONTEXTS-1:0] ctx_op;
  logic [NUM_CONTEXTS-1:0] ctx_desc_valid;
  desc_t [NUM_CONTEXTS-1:0] ctx_desc;
  logic [NUM_CONTEXTS-1:0] ctx_test;
  logic [NUM_CONTEXTS-1:0] ctx_done;
  logic [NUM_CONTEXTS-1:0] ctx_hold;
  logic [NUM_CONTEXTS-1:0] ctx_grant_expire;

  logic [NC-1:0] member;
  logic [NC-1:0][CTX_W-1:0] select;
  logic [NC-1:0][SESSION_W-1:0] session;
  logic [NC-1:0] test_en;
  logic clear;
  logic aborting;
  logic repair_mode;
  logic [PASS_W-1:0] max_passes;
  logic golden;
  logic transparent;
  logic infield;
  logic [GRANT_TIMEOUT_W-1:0] grant_timeout;

  logic [NC-1:0] collar_busy;
  logic [NC-1:0] collar_restore;
  logic [NC-1:0] collar_fail;
  logic [NC-1:0] collar_retest;
  logic [NC-1:0] collar_grant_wait;
  logic [NC-1:0] collar_grant_event;
  logic [COLLAR_W:0] event_count;
  logic [COLLAR_W:0] grant_events;
  logic [NC-1:0] retest;
  result_t [NC-1:0] collar_result;
  logic any_fail;

  // Repair chain
  logic chain_shift;
  logic chain_capture;
  logic chain_update;
  logic chain_si;
  logic [NC:0] chain_link;
  logic [NC-1:0] collar_chain_update;
  repair_t [NC-1:0] collar_chain_value;
  // A segment reads only its own type's spares and address bits
  /* verilator lint_off UNUSEDSIGNAL */
  repair_t [NC-1:0] collar_repair_value;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rb_req;
  logic [COLLAR_W-1:0] rb_collar;
  logic rb_rsp_valid;
  result_t rb_rsp;

  // Diagnosis log: fail collector, log hold and queue thresholds
  cmb_fail_if fail_bus[NC] ();
  logic seq_held;
  logic seq_stopped;
  logic log_hold;
  logic [NC-1:0] collar_threshold;
  logic [NUM_CONTEXTS-1:0] ctx_threshold;

  cmb_fail_collect #(
      .GROUP(GROUP)
  ) u_collect (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .held    (seq_stopped),
      .fail    (fail_bus),
      .log     (log),
      .log_hold(log_hold)
  );

  // The sequencer takes its reset through a register of its own, so the reset port drives a
  // single flop and the sequencer enters and leaves reset one cycle after the rest of the group.
  logic seq_rst_n;

  always_ff @(posedge clk) begin
    seq_rst_n <= rst_n;
  end

  // A queue threshold holds only the context that its collar follows
  always_comb begin
    ctx_threshold = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (member[c] && collar_threshold[c]) begin
        ctx_threshold[select[c]] = 1'b1;
      end
    end
  end

  // Hold sources
  assign ctx_hold = {NUM_CONTEXTS{launch.hold || log_hold}} | ctx_threshold;

  cmb_group_seq #(
      .GROUP(GROUP)
  ) u_seq (
      .clk             (clk),
      .rst_n           (seq_rst_n),
      .test_start      (clear),
      .launch          (launch.launch),
      .launch_ctx      (launch.launch_ctx),
      .launch_collars  (launch.launch_collars),
      .hold            (ctx_hold),
      .abort_req       (launch.abort),
      .transparent     (transparent),
      .infield         (infield),
      .grant_timeout   (grant_timeout),
      .collar_busy     (collar_busy),
      .collar_restore  (collar_restore),
      .collar_test     (mem_test),
      .collar_wait     (collar_grant_wait),
      .prog            (prog),
      .ctx_op          (ctx_op),
      .ctx_desc_valid  (ctx_desc_valid),
      .ctx_desc        (ctx_desc),
      .ctx_test        (ctx_test),
      .ctx_grant_expire(ctx_grant_expire),
      .ctx_busy        (launch.ctx_busy),
      .ctx_done        (ctx_done),
      .held            (seq_held),
      .stopped         (seq_stopped)
  );

  assign launch.held = seq_held;

  assign launch.ctx_done = ctx_done;

  // Batch membership, set at launch and kept until the batch's context is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member <= '0;
      select <= '0;
      session <= '0;
      test_en <= '0;
      clear <= 1'b0;
      aborting <= 1'b0;
      repair_mode <= 1'b0;
      max_passes <= '0;
      golden <= 1'b0;
      transparent <= 1'b0;
      infield <= 1'b0;
      grant_timeout <= '0;
    end else begin
      clear <= launch.test_start;
      aborting <= launch.abort;
      repair_mode <= launch.repair_mode;
      max_passes <= launch.max_passes;
      golden <= launch.golden;
      transparent <= launch.transparent;
      infield <= launch.infield;
      grant_timeout <= launch.grant_timeout;
      for (int unsigned c = 0; c < NC; c++) begin
        test_en[c] <= member[c] && ctx_test[select[c]];
        if (member[c] && ctx_done[select[c]]) begin
          member[c] <= 1'b0;
        end
        if (launch.launch && launch.launch_collars[c]) begin
          member[c]  <= 1'b1;
          select[c]  <= launch.launch_ctx;
          session[c] <= launch.launch_session;
        end
      end
    end
  end

  // Collars
  for (genvar c = 0; c < NC; c++) begin : g_collar
    assign op_bus[c].op = member[c] ? ctx_op[select[c]] : '0;
    assign op_bus[c].desc_valid = member[c] && ctx_desc_valid[select[c]];
    assign op_bus[c].desc = ctx_desc[select[c]];
    assign op_bus[c].test_en = test_en[c];
    assign op_bus[c].session = session[c];
    assign op_bus[c].clear = clear;
    assign op_bus[c].aborting = aborting;
    assign op_bus[c].repair_mode = repair_mode;
    assign op_bus[c].max_passes = max_passes;
    assign op_bus[c].golden = golden;
    assign op_bus[c].transparent = transparent;
    assign op_bus[c].infield = infield;
    assign op_bus[c].grant_expire = member[c] && ctx_grant_expire[select[c]];

    assign collar_busy[c] = op_bus[c].busy;
    assign collar_restore[c] = op_bus[c].restore_need;
    assign collar_fail[c] = op_bus[c].fail;
    assign collar_retest[c] = op_bus[c].retest;
    assign collar_result[c] = op_bus[c].result;
    assign collar_threshold[c] = fail_bus[c].threshold;
    assign collar_grant_wait[c] = member[c] && op_bus[c].grant_wait;
    assign collar_grant_event[c] = op_bus[c].grant_event;

    // Functional side
    assign func_bus[c].rd_en = func_rd_en[c];
    assign func_bus[c].rd_addr = func_rd_addr[c];
    assign func_bus[c].wr_en = func_wr_en[c];
    assign func_bus[c].wr_addr = func_wr_addr[c];
    assign func_bus[c].wr_data = func_wr_data[c];
    assign func_bus[c].wr_mask = func_wr_mask[c];
    assign func_bus[c].rep_row_en = '0;
    assign func_bus[c].rep_row = '0;
    assign func_bus[c].rep_col_en = '0;
    assign func_bus[c].rep_col_io = '0;
    assign func_rd_data[c] = func_bus[c].rd_data;

    // Macro side
    assign mem_rd_en[c] = mem_bus[c].rd_en;
    assign mem_rd_addr[c] = mem_bus[c].rd_addr;
    assign mem_wr_en[c] = mem_bus[c].wr_en;
    assign mem_wr_addr[c] = mem_bus[c].wr_addr;
    assign mem_wr_data[c] = mem_bus[c].wr_data;
    assign mem_wr_mask[c] = mem_bus[c].wr_mask;
    assign mem_bus[c].rd_data = mem_rd_data[c];
    assign mem_rep_row_en[c] = mem_bus[c].rep_row_en;
    assign mem_rep_row[c] = mem_bus[c].rep_row;
    assign mem_rep_col_en[c] = mem_bus[c].rep_col_en;
    assign mem_rep_col_io[c] = mem_bus[c].rep_col_io;

    // ROM types get the signature collar
    if (is_rom(cmb_cfg_pkg::mem_type(GROUP, c))) begin : g_rom
      cmb_rom_collar #(
          .TYPE  (cmb_cfg_pkg::mem_type(GROUP, c)),
          .GOLDEN(cmb_cfg_pkg::rom_golden(GROUP, c))
      ) u_collar (
          .clk         (clk),
          .rst_n       (rst_n),
          .op          (op_bus[c].collar),
          .func        (func_bus[c].slave),
          .mem         (mem_bus[c].master),
          .fail        (fail_bus[c].collar),
          .test_mode   (mem_test[c]),
          .mem_req     (mem_req[c]),
          .mem_grant   (mem_grant[c]),
          .chain_update(collar_chain_update[c]),
          .chain_value (collar_chain_value[c]),
          .repair_value(collar_repair_value[c])
      );
    end else begin : g_sram
      cmb_collar #(
          .TYPE(cmb_cfg_pkg::mem_type(GROUP, c))
      ) u_collar (
          .clk         (clk),
          .rst_n       (rst_n),
          .op          (op_bus[c].collar),
          .func        (func_bus[c].slave),
          .mem         (mem_bus[c].master),
          .fail        (fail_bus[c].collar),
          .test_mode   (mem_test[c]),
          .mem_req     (mem_req[c]),
          .mem_grant   (mem_grant[c]),
          .chain_update(collar_chain_update[c]),
          .chain_value (collar_chain_value[c]),
          .repair_value(collar_repair_value[c])
      );
    end
  end

  // Repair chain: commands and si are registered here because the chain
  // crosses the floorplan. Bits move from the last repairable collar towards
  // the first, whose segment drives so.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_shift   <= 1'b0;
      chain_capture <= 1'b0;
      chain_update  <= 1'b0;
      chain_si      <= 1'b0;
    end else begin
      chain_shift   <= chain.shift;
      chain_capture <= chain.capture;
      chain_update  <= chain.update;
      chain_si      <= chain.si;
    end
  end

  assign chain_link[NC] = chain_si;

  for (genvar c = 0; c < NC; c++) begin : g_chain
    localparam int unsigned SEG_TYPE = cmb_cfg_pkg::mem_type(GROUP, c);
    if (MEM_TYPES[SEG_TYPE].spare_rows + MEM_TYPES[SEG_TYPE].spare_cols > 0) begin : g_seg
      cmb_chain_seg #(
          .TYPE(SEG_TYPE)
      ) u_seg (
          .clk         (clk),
          .rst_n       (rst_n),
          .shift       (chain_shift),
          .capture     (chain_capture),
          .update      (chain_update),
          .si          (chain_link[c+1]),
          .so          (chain_link[c]),
          .repair_value(collar_repair_value[c]),
          .chain_update(collar_chain_update[c]),
          .chain_value (collar_chain_value[c])
      );
    end else begin : g_pass
      assign chain_link[c] = chain_link[c+1];
      assign collar_chain_update[c] = 1'b0;
      assign collar_chain_value[c] = '0;
    end
  end

  // A group without repairable collars passes si straight through
  assign chain.so = HAS_SEGMENTS ? chain_link[0] : chain.si;

  // Group fail flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_fail <= 1'b0;
    end else begin
      any_fail <= |collar_fail;
    end
  end

  assign launch.any_fail = any_fail;

  // Grant events of this cycle, counted into a register
  always_comb begin
    event_count = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      event_count += (COLLAR_W + 1)'(collar_grant_event[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_events <= '0;
    end else begin
      grant_events <= event_count;
    end
  end

  assign launch.grant_events = grant_events;

  // Re-tests of the batch whose context is done this cycle
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      retest[c] = member[c] && ctx_done[select[c]] && collar_retest[c];
    end
  end

  assign launch.retest = retest;

  // Readback: request register, then the collar mux register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_req <= 1'b0;
      rb_collar <= '0;
      rb_rsp_valid <= 1'b0;
      rb_rsp <= '0;
    end else begin
      rb_req <= readback.req;
      if (readback.req) begin
        rb_collar <= readback.collar;
      end
      rb_rsp_valid <= rb_req;
      if (rb_req) begin
        rb_rsp <= (32'(rb_collar) < NC) ? collar_result[rb_collar] : '0;
      end
    end
  end

  assign readback.rsp_valid = rb_rsp_valid;
  assign readback.rsp = rb_rsp;

endmodule
