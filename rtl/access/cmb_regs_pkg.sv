// Register names and field positions of the register block
package cmb_regs_pkg;

  // Banks of eight words: MEM_EN and RESULT_COLFAIL
  localparam int unsigned BANK_WORDS = 8;
  localparam int unsigned BANK_W = $clog2(BANK_WORDS);

  // Decoded register
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_ERROR,
    REG_MODE,
    REG_BUDGET,
    REG_PROG_SEL,
    REG_IRQ_EN,
    REG_IRQ_STATUS,
    REG_CYCLES_LO,
    REG_CYCLES_HI,
    REG_SESSIONS,
    REG_GROUP_FAIL,
    REG_PERIOD,
    REG_TIMER_RUNS,
    REG_TIMER_OVERRUNS,
    REG_MEM_EN,
    REG_LOG_DATA0,
    REG_LOG_DATA1,
    REG_LOG_DATA2,
    REG_LOG_STATUS,
    REG_LOG_POP,
    REG_GRANT_TIMEOUT,
    REG_GRANT_ERRS,
    REG_RESULT_SEL,
    REG_RESULT_STATUS,
    REG_RESULT_COLFAIL,
    REG_RESULT_ROW01,
    REG_RESULT_ROW23,
    REG_RESULT_COL,
    REG_RESULT_ECC0,
    REG_RESULT_ECC1,
    REG_FUSE_PULSE,
    REG_FUSE_STATUS,
    REG_PROG_RAM
  } reg_e;


  localparam int unsigned CMD_START = 0;
  localparam int unsigned CMD_ABORT = 1;
  localparam int unsigned CMD_PAUSE = 2;
  localparam int unsigned CMD_RESUME = 3;
  localparam int unsigned CMD_CONTINUE = 4;
  localparam int unsigned CMD_BURN = 5;
  localparam int unsigned NUM_CMDS = 6;

  localparam int unsigned ERR_PROG = 0;
  localparam int unsigned ERR_BUDGET = 1;
  localparam int unsigned ERR_NOT_READY = 2;
  localparam int unsigned ERR_CMD = 3;
  localparam int unsigned ERR_BURN = 4;
  localparam int unsigned ERR_IMAGE = 5;
  localparam int unsigned ERR_MODE = 6;
  localparam int unsigned ERR_GRANT = 7;
  localparam int unsigned NUM_ERRS = 8;

  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_LOG_FULL = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned NUM_IRQS = 3;

endpackage
