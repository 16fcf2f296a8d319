// IEEE 1149.1 TAP with IDCODE, BYPASS and the 50-bit REGACC register-access scan.
// A REGACC Update-DR hands the shifted command to the JTAG bridge, unless the same
// scan captured pending, so the host's repeat of that scan is the only copy that runs.
// After a TAP reset the capture shows not done (or pending while the bridge still
// holds an older access) until the first new access, which hides the older answer.
module cmb_tap
  import cmb_pkg::*;
(
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // To the bridge, valid in Update-DR
    output logic                       upd_valid,
    output jtag_cmd_e                  upd_cmd,
    output logic      [REG_ADDR_W-1:0] upd_addr,
    output logic      [REG_DATA_W-1:0] upd_wdata,

    // From the bridge, sampled in Capture-DR
    input jtag_status_e                  cap_status,
    input logic         [REG_ADDR_W-1:0] cap_addr,
    input logic         [REG_DATA_W-1:0] cap_rdata
);

  localparam int unsigned IR_W = 4;
  localparam int unsigned IDCODE_W = 32;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REGACC = 4'h8;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'd0,
    RUN_TEST_IDLE    = 4'd1,
    SELECT_DR        = 4'd2,
    CAPTURE_DR       = 4'd3,
    SHIFT_DR         = 4'd4,
    EXIT1_DR         = 4'd5,
    PAUSE_DR         = 4'd6,
    EXIT2_DR         = 4'd7,
    UPDATE_DR        = 4'd8,
    SELECT_IR        = 4'd9,
    CAPTURE_IR       = 4'd10,
    SHIFT_IR         = 4'd11,
    EXIT1_IR         = 4'd12,
    PAUSE_IR         = 4'd13,
    EXIT2_IR         = 4'd14,
    UPDATE_IR        = 4'd15
  } tap_state_e;

  // REGACC layout, shifted least significant bit first
  typedef struct packed {
    logic [1:0]            code;
    logic [3:0]            reserved;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
  } regacc_t;

  localparam int unsigned REGACC_W = $bits(regacc_t);

  tap_state_e            state;
  tap_state_e            state_next;
  logic       [IR_W-1:0] instruction;
  logic       [IR_W-1:0] ir_shift;
  regacc_t               dr_shift;
  logic                  bypass;
  logic                  select_regacc;
  logic                  select_idcode;
  logic                  dr_out;
  regacc_t               capture_word;
  logic                  answer_hidden;
  logic                  pending_captured;

  // Controller
  always_comb begin
    state_next = state;
    unique case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_next = tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      default:          state_next = TEST_LOGIC_RESET;
    endcase
  end

  // TRST clears the controller and instruction directly, with no release synchronizer.
  // This is a reset-crossing exception: TMS is high at release, where Test-Logic-Reset
  // holds, so a release close to a TCK edge cannot move the controller anywhere else.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state       <= TEST_LOGIC_RESET;
      instruction <= IR_IDCODE;
    end else begin
      state <= state_next;
      if (state == TEST_LOGIC_RESET) begin
        instruction <= IR_IDCODE;
      end else if (state == UPDATE_IR) begin
        instruction <= ir_shift;
      end
    end
  end

  // Instruction shift
  always_ff @(posedge tck) begin
    if (state == CAPTURE_IR) begin
      ir_shift <= IR_CAPTURE;
    end else if (state == SHIFT_IR) begin
      ir_shift <= {tdi, ir_shift[IR_W-1:1]};
    end
  end

  assign select_regacc = (instruction == IR_REGACC);
  assign select_idcode = (instruction == IR_IDCODE);

  // REGACC capture word
  always_comb begin
    capture_word.code     = cap_status;
    capture_word.reserved = '0;
    capture_word.addr     = cap_addr;
    capture_word.data     = cap_rdata;
    if (answer_hidden) begin
      capture_word.code = (cap_status == JST_PENDING) ? JST_PENDING : JST_NONE;
      capture_word.addr = '0;
      capture_word.data = '0;
    end
  end

  // Data registers; IDCODE shares the low 32 bits of the REGACC register
  always_ff @(posedge tck) begin
    if (state == CAPTURE_DR) begin
      if (select_regacc) begin
        dr_shift <= capture_word;
      end else if (select_idcode) begin
        dr_shift.data <= IDCODE_W'(IDCODE);
      end
    end else if (state == SHIFT_DR) begin
      if (select_regacc) begin
        dr_shift <= {tdi, dr_shift[REGACC_W-1:1]};
      end else if (select_idcode) begin
        dr_shift.data <= {tdi, dr_shift.data[IDCODE_W-1:1]};
      end
    end
  end

  always_ff @(posedge tck) begin
    if (state == CAPTURE_DR) begin
      bypass <= 1'b0;
    end else if (state == SHIFT_DR) begin
      bypass <= tdi;
    end
  end

  // Scan status
  always_ff @(posedge tck) begin
    if (state == TEST_LOGIC_RESET) begin
      answer_hidden    <= 1'b1;
      pending_captured <= 1'b0;
    end else begin
      if (state == CAPTURE_DR && select_regacc) begin
        pending_captured <= (capture_word.code == JST_PENDING);
      end
      if (upd_valid && (upd_cmd == JCMD_READ || upd_cmd == JCMD_WRITE)) begin
        answer_hidden <= 1'b0;
      end
    end
  end

  assign upd_valid = (state == UPDATE_DR) && select_regacc && !pending_captured;
  assign upd_cmd = jtag_cmd_e'(dr_shift.code);
  assign upd_addr = dr_shift.addr;
  assign upd_wdata = dr_shift.data;

  // TDO on the falling edge
  assign dr_out = (select_regacc || select_idcode) ? dr_shift.data[0] : bypass;

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo_en <= (state == SHIFT_IR) || (state == SHIFT_DR);
      if (state == SHIFT_IR) begin
        tdo <= ir_shift[0];
      end else if (state == SHIFT_DR) begin
        tdo <= dr_out;
      end
    end
  end

endmodule
