// Address decode of the register block: the register an access names, the
// word within a bank, and the two classes that the refusal rules need.
module cmb_regs_decode
  import cmb_pkg::*;
  import cmb_regs_pkg::*;
(
    // Bits 1:0 of the byte address are ignored by the register map
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_ADDR_W-1:0] addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_e                  target,
    output logic [    BANK_W-1:0] bank_word,
    output logic                  read_only,
    output logic                  config_reg
);

  localparam int unsigned WORD_W = REG_ADDR_W - 2;
  localparam int unsigned HOST_WORD_W = $clog2(PROG_RAM_ELEMS * ELEM_WORDS);

  // Word offsets of single registers
  localparam logic [WORD_W-1:0] OFFSET_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_CTRL = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_STATUS = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_ERROR = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_MODE = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_BUDGET = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_PROG_SEL = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_IRQ_EN = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_IRQ_STATUS = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_CYCLES_LO = WORD_W'('h024 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_CYCLES_HI = WORD_W'('h028 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_SESSIONS = WORD_W'('h02C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_GROUP_FAIL = WORD_W'('h030 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_PERIOD = WORD_W'('h034 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_TIMER_RUNS = WORD_W'('h038 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_TIMER_OVERRUNS = WORD_W'('h03C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_LOG_DATA0 = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_LOG_DATA1 = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_LOG_DATA2 = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_LOG_STATUS = WORD_W'('h06C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_LOG_POP = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_GRANT_TIMEOUT = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_GRANT_ERRS = WORD_W'('h078 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_SEL = WORD_W'('h080 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_STATUS = WORD_W'('h084 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_ROW01 = WORD_W'('h088 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_ROW23 = WORD_W'('h08C >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_COL = WORD_W'('h090 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_ECC0 = WORD_W'('h094 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_RESULT_ECC1 = WORD_W'('h098 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_FUSE_PULSE = WORD_W'('h0C0 >> 2);
  localparam logic [WORD_W-1:0] OFFSET_FUSE_STATUS = WORD_W'('h0C4 >> 2);

  // Banks of eight words and the program RAM window, by their upper address bits
  localparam int unsigned BANK_TAG_W = REG_ADDR_W - BANK_W - 2;
  localparam logic [BANK_TAG_W-1:0] BANK_MEM_EN = BANK_TAG_W'('h040 >> 5);
  localparam logic [BANK_TAG_W-1:0] BANK_COLFAIL = BANK_TAG_W'('h0A0 >> 5);
  localparam int unsigned PROG_TAG_W = REG_ADDR_W - HOST_WORD_W - 2;
  localparam logic [PROG_TAG_W-1:0] PROG_WINDOW = PROG_TAG_W'('h400 >> 9);

  // Address decode
  always_comb begin
    logic [WORD_W-1:0] word;
    word = addr[REG_ADDR_W-1:2];
    bank_word = word[BANK_W-1:0];
    target = REG_NONE;
    if (word[WORD_W-1:HOST_WORD_W] == PROG_WINDOW) begin
      target = REG_PROG_RAM;
    end else if (word[WORD_W-1:BANK_W] == BANK_MEM_EN) begin
      target = REG_MEM_EN;
    end else if (word[WORD_W-1:BANK_W] == BANK_COLFAIL) begin
      target = REG_RESULT_COLFAIL;
    end else begin
      case (word)
        OFFSET_ID: target = REG_ID;
        OFFSET_CTRL: target = REG_CTRL;
        OFFSET_STATUS: target = REG_STATUS;
        OFFSET_ERROR: target = REG_ERROR;
        OFFSET_MODE: target = REG_MODE;
        OFFSET_BUDGET: target = REG_BUDGET;
        OFFSET_PROG_SEL: target = REG_PROG_SEL;
        OFFSET_IRQ_EN: target = REG_IRQ_EN;
        OFFSET_IRQ_STATUS: target = REG_IRQ_STATUS;
        OFFSET_CYCLES_LO: target = REG_CYCLES_LO;
        OFFSET_CYCLES_HI: target = REG_CYCLES_HI;
        OFFSET_SESSIONS: target = REG_SESSIONS;
        OFFSET_GROUP_FAIL: target = REG_GROUP_FAIL;
        OFFSET_PERIOD: target = REG_PERIOD;
        OFFSET_TIMER_RUNS: target = REG_TIMER_RUNS;
        OFFSET_TIMER_OVERRUNS: target = REG_TIMER_OVERRUNS;
        OFFSET_LOG_DATA0: target = REG_LOG_DATA0;
        OFFSET_LOG_DATA1: target = REG_LOG_DATA1;
        OFFSET_LOG_DATA2: target = REG_LOG_DATA2;
        OFFSET_LOG_STATUS: target = REG_LOG_STATUS;
        OFFSET_LOG_POP: target = REG_LOG_POP;
        OFFSET_GRANT_TIMEOUT: target = REG_GRANT_TIMEOUT;
        OFFSET_GRANT_ERRS: target = REG_GRANT_ERRS;
        OFFSET_RESULT_SEL: target = REG_RESULT_SEL;
        OFFSET_RESULT_STATUS: target = REG_RESULT_STATUS;
        OFFSET_RESULT_ROW01: target = REG_RESULT_ROW01;
        OFFSET_RESULT_ROW23: target = REG_RESULT_ROW23;
        OFFSET_RESULT_COL: target = REG_RESULT_COL;
        OFFSET_RESULT_ECC0: target = REG_RESULT_ECC0;
        OFFSET_RESULT_ECC1: target = REG_RESULT_ECC1;
        OFFSET_FUSE_PULSE: target = REG_FUSE_PULSE;
        OFFSET_FUSE_STATUS: target = REG_FUSE_STATUS;
        default: target = REG_NONE;
      endcase
    end
  end

  always_comb begin
    case (target)
      REG_ID, REG_STATUS, REG_CYCLES_LO, REG_CYCLES_HI, REG_SESSIONS, REG_GROUP_FAIL,
      REG_TIMER_RUNS, REG_TIMER_OVERRUNS, REG_GRANT_ERRS,
      REG_LOG_DATA0, REG_LOG_DATA1, REG_LOG_DATA2, REG_LOG_STATUS,
      REG_RESULT_STATUS, REG_RESULT_COLFAIL, REG_RESULT_ROW01, REG_RESULT_ROW23, REG_RESULT_COL,
      REG_RESULT_ECC0, REG_RESULT_ECC1, REG_FUSE_STATUS:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  always_comb begin
    case (target)
      REG_MODE, REG_BUDGET, REG_PROG_SEL, REG_MEM_EN, REG_GRANT_TIMEOUT, REG_PROG_RAM:
      config_reg = 1'b1;
      default: config_reg = 1'b0;
    endcase
  end

endmodule
