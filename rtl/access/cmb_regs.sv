// Register block. An access from APB or JTAG is granted by the arbiter, decoded
// and checked against the refusal rules in the following cycle, and answered one
// cycle after that. Program RAM reads wait for the store and RESULT_SEL writes
// wait for the group's readback answer before they are acknowledged. Commands
// go out to the scheduler as one-cycle pulses, configuration as held values.
module cmb_regs
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_regs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 repair_ready,
    output logic                 irq,
           cmb_reg_if.slave      apb,
           cmb_reg_if.slave      jtag,
           cmb_ctrl_if.regs      ctrl,
           cmb_prog_host_if.regs prog,
           cmb_rb_if.regs        readback    [NUM_GROUPS],
           cmb_diag_if.regs      diag,
           cmb_fuse_if.regs      fuse
);

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h434D_0100;
  localparam int unsigned PORT_APB = 0;
  localparam int unsigned PORT_JTAG = 1;
  localparam int unsigned RESULT_SEL_W = 8;
  localparam int unsigned HOST_WORD_W = $clog2(PROG_RAM_ELEMS * ELEM_WORDS);
  localparam int unsigned SPARE_ROW_W = $bits(spare_row_t);
  localparam int unsigned SPARE_COL_W = $bits(spare_col_t);

  localparam logic [REG_DATA_W-1:0] MODE_RESET = 32'h0000_0300;
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = '1;
  localparam int unsigned PULSE_W = 16;
  localparam logic [PULSE_W-1:0] FUSE_PULSE_RESET = 16'h1000;
  localparam logic [GRANT_TIMEOUT_W-1:0] GRANT_TIMEOUT_RESET = 16'h1000;

  typedef logic [BANK_WORDS-1:0][REG_DATA_W-1:0] bank_t;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PROG_READ,
    STATE_PROG_DATA,
    STATE_FETCH
  } state_e;

  // Master ports, flattened for the arbiter
  logic [1:0] req;
  logic [1:0] write;
  logic [1:0][REG_ADDR_W-1:0] addr;
  logic [1:0][REG_DATA_W-1:0] wdata;
  logic [1:0][3:0] strb;
  logic [1:0] ack;

  logic access_start;
  logic access_write;
  // Bits 1:0 of the byte address are ignored by the register map
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_ADDR_W-1:0] access_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REG_DATA_W-1:0] access_wdata;
  logic [3:0] access_strb;
  logic access_master;
  logic access_done;
  logic [REG_DATA_W-1:0] access_rdata;
  logic access_err;

  // Decode and checks
  reg_e target;
  logic [BANK_W-1:0] bank_word;
  logic read_only;
  logic config_reg;
  logic refused;
  logic write_ok;
  logic [REG_DATA_W-1:0] read_value;
  logic [NUM_CMDS-1:0] command;
  logic command_valid;
  logic busy_view;
  logic [NUM_ERRS-1:0] error_event;
  logic [NUM_CMDS-1:0] command_accept;
  logic [NUM_ERRS-1:0] error_view;
  logic [NUM_IRQS-1:0] irq_view;

  // Registers
  state_e state;
  logic [1:0] diag_mode;
  logic repair_mode;
  logic transparent;
  logic infield;
  logic ecc_log;
  logic [3:0] max_passes;
  logic [GRANT_TIMEOUT_W-1:0] grant_timeout;
  logic [BUDGET_W-1:0] budget;
  logic [PROG_SEL_W-1:0] prog_sel;
  logic [NUM_IRQS-1:0] irq_enable;
  logic [NUM_MEMS-1:0] mem_enable;
  logic [PULSE_W-1:0] fuse_pulse;
  bank_t mem_enable_padded;
  logic [RESULT_SEL_W-1:0] result_sel;
  logic [NUM_CMDS-1:0] command_pulse;
  logic prog_wr;
  logic prog_rd;
  logic log_pop;

  // Diagnosis log view
  logic log_empty;
  logic log_full;
  logic log_take;
  logic log_pop_accept;
  logic log_live;
  logic [1:0][REG_DATA_W-1:0] log_words;
  logic [1:0][REG_DATA_W-1:0] log_record;

  // Results window
  logic fetch;
  logic fetched;
  logic window_clear;
  result_t result;
  bank_t col_fail_padded;

  // Timer and grant status
  logic [PERIOD_W-1:0] period;
  logic [TIMER_COUNT_W-1:0] timer_runs;
  logic [TIMER_COUNT_W-1:0] timer_overruns;
  logic [GRANT_ERRS_W-1:0] grant_errs;
  logic grant_clean;

  // Arbiter
  assign req = {jtag.req, apb.req};
  assign write = {jtag.write, apb.write};
  assign addr = {jtag.addr, apb.addr};
  assign wdata = {jtag.wdata, apb.wdata};
  assign strb = {jtag.strb, apb.strb};
  assign apb.ack = ack[PORT_APB];
  assign jtag.ack = ack[PORT_JTAG];
  assign apb.rdata = access_rdata;
  assign jtag.rdata = access_rdata;
  assign apb.err = access_err;
  assign jtag.err = access_err;

  cmb_reg_arbiter u_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .write        (write),
      .addr         (addr),
      .wdata        (wdata),
      .strb         (strb),
      .ack          (ack),
      .access_start (access_start),
      .access_write (access_write),
      .access_addr  (access_addr),
      .access_wdata (access_wdata),
      .access_strb  (access_strb),
      .access_master(access_master),
      .access_done  (access_done)
  );

  cmb_regs_decode u_decode (
      .addr      (access_addr),
      .target    (target),
      .bank_word (bank_word),
      .read_only (read_only),
      .config_reg(config_reg)
  );

  // Command decode
  assign command = access_wdata[NUM_CMDS-1:0];
  assign command_valid = $onehot(command) && (access_wdata[REG_DATA_W-1:NUM_CMDS] == '0);

  // Refusal rules
  always_comb begin
    refused = 1'b0;
    error_event = '0;
    command_accept = '0;
    if (target == REG_NONE) begin
      refused = 1'b1;
    end else if (access_write) begin
      if (read_only || access_strb != 4'hF) begin
        refused = 1'b1;
      end else if (config_reg && busy_view) begin
        refused = 1'b1;
      end else if (target == REG_FUSE_PULSE && fuse.burning) begin
        refused = 1'b1;
      end else if (target == REG_LOG_POP && access_wdata[0] && !log_live) begin
        refused = 1'b1;
      end else if (target == REG_RESULT_SEL &&
                   access_wdata[RESULT_SEL_W-1:0] >= RESULT_SEL_W'(NUM_MEMS)) begin
        refused = 1'b1;
      end else if (target == REG_CTRL) begin
        if (!command_valid) begin
          refused = 1'b1;
          error_event[ERR_CMD] = 1'b1;
        end else if ((command[CMD_START] || command[CMD_BURN]) && !repair_ready) begin
          refused = 1'b1;
          error_event[ERR_NOT_READY] = 1'b1;
        end else if ((command[CMD_START] || command[CMD_BURN]) && (busy_view || fuse.burning)) begin
          refused = 1'b1;
        end else begin
          command_accept = command;
        end
      end
    end
  end

  assign write_ok = access_start && access_write && !refused;

  // Read data
  assign mem_enable_padded = bank_t'(mem_enable);
  assign col_fail_padded = bank_t'(result.col_fail);

  always_comb begin
    read_value = '0;
    case (target)
      REG_ID: read_value = ID_VALUE;
      REG_STATUS: begin
        read_value[0] = busy_view;
        read_value[1] = ctrl.done;
        read_value[2] = ctrl.paused;
        read_value[3] = ctrl.aborted;
        read_value[4] = ctrl.done && !ctrl.aborted && !ctrl.any_fail && grant_clean;
        read_value[5] = ctrl.any_fail;
        read_value[6] = log_full;
        read_value[7] = repair_ready;
        read_value[8] = fuse.busy;
        read_value[9] = error_view != '0;
      end
      REG_ERROR: read_value[NUM_ERRS-1:0] = error_view;
      REG_MODE: begin
        read_value[1:0] = diag_mode;
        read_value[4] = repair_mode;
        read_value[5] = transparent;
        read_value[6] = infield;
        read_value[7] = ecc_log;
        read_value[11:8] = max_passes;
      end
      REG_BUDGET: read_value[BUDGET_W-1:0] = budget;
      REG_PROG_SEL: read_value[PROG_SEL_W-1:0] = prog_sel;
      REG_IRQ_EN: read_value[NUM_IRQS-1:0] = irq_enable;
      REG_IRQ_STATUS: read_value[NUM_IRQS-1:0] = irq_view;
      REG_CYCLES_LO: read_value = ctrl.cycles[REG_DATA_W-1:0];
      REG_CYCLES_HI: read_value[CYCLE_W-REG_DATA_W-1:0] = ctrl.cycles[CYCLE_W-1:REG_DATA_W];
      REG_SESSIONS: read_value[SESSION_W-1:0] = ctrl.sessions;
      REG_GROUP_FAIL: read_value[NUM_GROUPS-1:0] = ctrl.group_fail;
      REG_PERIOD: read_value[PERIOD_W-1:0] = period;
      REG_TIMER_RUNS: read_value[TIMER_COUNT_W-1:0] = timer_runs;
      REG_TIMER_OVERRUNS: read_value[TIMER_COUNT_W-1:0] = timer_overruns;
      REG_MEM_EN: read_value = mem_enable_padded[bank_word];
      REG_LOG_DATA0: begin
        if (!log_empty) begin
          read_value[0+:SESSION_W] = diag.head.entry.session;
          read_value[10+:MEM_NUM_W] = diag.head.mem;
          read_value[18+:ADDR_W] = diag.head.entry.addr;
          read_value[31] = 1'b1;
        end
      end
      REG_LOG_DATA1: read_value = log_record[0];
      REG_LOG_DATA2: read_value = log_record[1];
      REG_LOG_STATUS: begin
        read_value[5:0] = log_empty ? '0 : diag.count;
        read_value[8]   = diag.drained;
        read_value[9]   = log_full;
      end
      REG_GRANT_TIMEOUT: read_value[GRANT_TIMEOUT_W-1:0] = grant_timeout;
      REG_GRANT_ERRS: read_value[GRANT_ERRS_W-1:0] = grant_errs;
      REG_RESULT_SEL: read_value[RESULT_SEL_W-1:0] = result_sel;
      REG_RESULT_STATUS: begin
        read_value[0] = result.tested;
        read_value[1] = result.fail;
        read_value[2] = result.repaired;
        read_value[3] = result.unrepairable;
        read_value[4+:PASS_W] = result.passes;
        read_value[8] = result.grant_timeout;
        read_value[9] = result.grant_lost;
        read_value[16+:SESSION_W] = result.session;
      end
      REG_RESULT_ROW01: begin
        read_value[0+:SPARE_ROW_W]  = result.repair.rows[0];
        read_value[16+:SPARE_ROW_W] = result.repair.rows[1];
      end
      REG_RESULT_ROW23: begin
        read_value[0+:SPARE_ROW_W]  = result.repair.rows[2];
        read_value[16+:SPARE_ROW_W] = result.repair.rows[3];
      end
      REG_RESULT_COL: begin
        read_value[0+:SPARE_COL_W]  = result.repair.cols[0];
        read_value[16+:SPARE_COL_W] = result.repair.cols[1];
      end
      REG_RESULT_ECC0: begin
        read_value[0+:ECC_COUNT_W]  = result.ecc.ce;
        read_value[16+:ECC_COUNT_W] = result.ecc.due;
      end
      REG_RESULT_ECC1: begin
        read_value[0+:ECC_COUNT_W]  = result.ecc.mis;
        read_value[16+:ECC_COUNT_W] = result.ecc.und;
      end
      REG_RESULT_COLFAIL: read_value = col_fail_padded[bank_word];
      REG_FUSE_PULSE: read_value[PULSE_W-1:0] = fuse_pulse;
      REG_FUSE_STATUS: begin
        read_value[7:0]   = fuse.images;
        read_value[15:8]  = fuse.bad_images;
        read_value[24:16] = fuse.next_word;
        read_value[27:25] = fuse.burn_result;
      end
      default: read_value = '0;
    endcase
  end

  // Access sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      access_done <= 1'b0;
      access_rdata <= '0;
      access_err <= 1'b0;
      prog_rd <= 1'b0;
    end else begin
      access_done <= 1'b0;
      prog_rd <= 1'b0;
      case (state)
        STATE_IDLE: begin
          if (access_start) begin
            if (!refused && !access_write && target == REG_PROG_RAM) begin
              prog_rd <= 1'b1;
              state   <= STATE_PROG_READ;
            end else if (write_ok && target == REG_RESULT_SEL) begin
              state <= STATE_FETCH;
            end else begin
              access_done  <= 1'b1;
              access_err   <= refused;
              access_rdata <= (refused || access_write) ? '0 : read_value;
            end
          end
        end
        STATE_PROG_READ: begin
          state <= STATE_PROG_DATA;
        end
        STATE_PROG_DATA: begin
          access_done <= 1'b1;
          access_err <= 1'b0;
          access_rdata <= prog.rdata;
          state <= STATE_IDLE;
        end
        STATE_FETCH: begin
          if (fetched) begin
            access_done <= 1'b1;
            access_err <= 1'b0;
            access_rdata <= '0;
            state <= STATE_IDLE;
          end
        end
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // Program RAM port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_wr <= 1'b0;
    end else begin
      prog_wr <= write_ok && target == REG_PROG_RAM;
    end
  end

  assign prog.wr = prog_wr;
  assign prog.rd = prog_rd;
  assign prog.addr = access_addr[2+:HOST_WORD_W];
  assign prog.wdata = access_wdata;
  assign prog.prog_sel = prog_sel;

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_mode <= MODE_RESET[1:0];
      repair_mode <= MODE_RESET[4];
      transparent <= MODE_RESET[5];
      infield <= MODE_RESET[6];
      ecc_log <= MODE_RESET[7];
      max_passes <= MODE_RESET[11:8];
      grant_timeout <= GRANT_TIMEOUT_RESET;
      budget <= BUDGET_RESET;
      prog_sel <= PROG_MARCH_CM;
      irq_enable <= '0;
      mem_enable <= '1;
      fuse_pulse <= FUSE_PULSE_RESET;
      result_sel <= '0;
    end else if (write_ok) begin
      case (target)
        REG_MODE: begin
          diag_mode   <= access_wdata[1:0];
          repair_mode <= access_wdata[4];
          transparent <= access_wdata[5];
          infield     <= access_wdata[6];
          ecc_log     <= access_wdata[7];
          max_passes  <= access_wdata[11:8];
        end
        REG_GRANT_TIMEOUT: grant_timeout <= access_wdata[GRANT_TIMEOUT_W-1:0];
        REG_BUDGET: budget <= access_wdata[BUDGET_W-1:0];
        REG_PROG_SEL: prog_sel <= access_wdata[PROG_SEL_W-1:0];
        REG_IRQ_EN: irq_enable <= access_wdata[NUM_IRQS-1:0];
        REG_MEM_EN: begin
          for (int unsigned w = 0; w < BANK_WORDS; w++) begin
            for (int unsigned b = 0; b < REG_DATA_W; b++) begin
              if (w * REG_DATA_W + b < NUM_MEMS && bank_word == BANK_W'(w)) begin
                mem_enable[w*REG_DATA_W+b] <= access_wdata[b];
              end
            end
          end
        end
        REG_RESULT_SEL: result_sel <= access_wdata[RESULT_SEL_W-1:0];
        REG_FUSE_PULSE: fuse_pulse <= access_wdata[PULSE_W-1:0];
        default: ;
      endcase
    end
  end

  // Commands, errors, interrupts and the period timer
  cmb_regs_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .repair_ready  (repair_ready),
      .access_start  (access_start),
      .command_accept(command_accept),
      .error_event   (error_event),
      .error_clear   (write_ok && target == REG_ERROR),
      .irq_clear     (write_ok && target == REG_IRQ_STATUS),
      .clear_bits    (access_wdata[NUM_ERRS-1:0]),
      .irq_enable    (irq_enable),
      .period_write  (write_ok && target == REG_PERIOD),
      .period_wdata  (access_wdata[PERIOD_W-1:0]),
      .log_empty     (log_empty),
      .log_full_event(diag.full_event),
      .sched_busy    (ctrl.busy),
      .done_pulse    (ctrl.done_pulse),
      .prog_err      (ctrl.prog_err),
      .budget_err    (ctrl.budget_err),
      .mode_err      (ctrl.mode_err),
      .grant_events  (ctrl.grant_events),
      .fuse_busy     (fuse.busy),
      .burn_err      (fuse.burn_err),
      .image_err     (fuse.image_err),
      .command_pulse (command_pulse),
      .busy_view     (busy_view),
      .error_view    (error_view),
      .irq_view      (irq_view),
      .irq           (irq),
      .grant_errs    (grant_errs),
      .grant_clean   (grant_clean),
      .period        (period),
      .timer_runs    (timer_runs),
      .timer_overruns(timer_overruns)
  );

  assign ctrl.start = command_pulse[CMD_START];
  assign ctrl.abort = command_pulse[CMD_ABORT];
  assign ctrl.abort_early = access_start && command_accept[CMD_ABORT];
  assign ctrl.pause = command_pulse[CMD_PAUSE];
  assign ctrl.resume = command_pulse[CMD_RESUME];
  assign ctrl.cont = command_pulse[CMD_CONTINUE];
  assign fuse.burn = command_pulse[CMD_BURN];
  assign fuse.pulse_width = fuse_pulse;
  assign ctrl.budget = budget;
  assign ctrl.mem_enable = mem_enable;
  assign ctrl.prog_sel = prog_sel;
  assign ctrl.diag_mode = diag_mode_e'(diag_mode);
  assign ctrl.repair_mode = repair_mode;
  assign ctrl.max_passes = max_passes;
  assign ctrl.transparent = transparent;
  assign ctrl.infield = infield;
  assign ctrl.grant_timeout = grant_timeout;

  // Diagnosis log
  assign diag.diag_mode = diag_mode_e'(diag_mode);
  assign diag.ecc_log = ecc_log;
  assign diag.start = command_pulse[CMD_START];
  assign diag.cont = command_pulse[CMD_CONTINUE];
  assign diag.pop = log_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_pop <= 1'b0;
    end else begin
      log_pop <= log_pop_accept;
    end
  end

  // Log snapshots. The log still shows what an accepted START removes until
  // its clear, two cycles after the command pulse, so the register view hides
  // it from the pulse on.
  assign log_empty = (diag.count == '0) || diag.clearing;
  assign log_full = diag.full && !diag.clearing;
  assign log_take = access_start && !access_write && target == REG_LOG_DATA0;
  assign log_pop_accept = write_ok && target == REG_LOG_POP && access_wdata[0];

  always_comb begin
    log_words = '0;
    log_words[0][0+:ELEM_IDX_W] = diag.head.entry.elem;
    log_words[0][6+:ITER_W] = diag.head.entry.iteration;
    log_words[0][18:16] = diag.head.entry.op_index;
    log_words[0][19] = diag.head.entry.paired;
    log_words[1][0+:IO_W] = diag.head.entry.syndrome.low_bit;
    log_words[1][8+:IO_W] = diag.head.entry.syndrome.high_bit;
    log_words[1][16+:SYND_COUNT_W] = diag.head.entry.syndrome.count;
  end

  cmb_regs_snapshot #(
      .WIDTH(2 * REG_DATA_W)
  ) u_snapshot (
      .clk       (clk),
      .rst_n     (rst_n),
      .clearing  (diag.clearing),
      .take      (log_take),
      .pop       (log_pop_accept),
      .master    (access_master),
      .head_valid(!log_empty),
      .head      (log_words),
      .record    (log_record),
      .live      (log_live)
  );

  // Results window
  assign fetch = write_ok && target == REG_RESULT_SEL;
  assign window_clear = ctrl.start;

  cmb_results_window u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .fetch    (fetch),
      .fetch_mem(access_wdata[MEM_W-1:0]),
      .clear    (window_clear),
      .fetched  (fetched),
      .result   (result),
      .readback (readback)
  );

endmodule
