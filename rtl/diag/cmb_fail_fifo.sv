// Fail queue of one collar. Failing results from the comparator are filtered by
// the diagnosis mode and queued with the log tag they carried through the
// pipeline, so each entry keeps the session captured at issue. The threshold
// flag holds the group's contexts early enough that the fails still in flight
// always fit; the depth is the slack plus the hold loop (doc/diag.rst). A transparent
// collar also queues its signature records, which first-fail does not filter. A collar whose
// type has a code pushes from its ECC stage, a cycle further down the pipe.
module cmb_fail_fifo
  import cmb_pkg::*;
#(
    parameter int unsigned LATENCY   = 1,
    parameter bit          SIGNATURE = 1'b0,
    parameter bit          ECC       = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              arm,
    input logic              result_valid,
    input logic              result_fail,
    input fail_entry_t       result_entry,
    input logic              mute,
    input logic              record_valid,
    input fail_entry_t       record_entry,
          cmb_fail_if.collar fail
);

  // Entries above which the threshold flag rises, and the queue depth. A signature record
  // lands a cycle after the last read result of the hold loop, and the ECC stage adds a cycle.
  localparam int unsigned SLACK = 2;
  localparam int unsigned HOLD_LOOP = 8 + LATENCY + (SIGNATURE ? 1 : 0) + (ECC ? 1 : 0);
  localparam int unsigned DEPTH = SLACK + HOLD_LOOP;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  diag_mode_e                mode;
  logic                      logged;
  logic                      push_read;
  logic                      push_record;
  logic                      push;
  logic                      pop;
  logic        [  PTR_W-1:0] wr_ptr;
  logic        [  PTR_W-1:0] rd_ptr;
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] count_next;
  logic                      threshold;
  fail_entry_t               storage     [DEPTH];

  // Mode register at the collar end of the group's broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode <= DIAG_GONOGO;
    end else begin
      mode <= fail.diag_mode;
    end
  end

  // Mode filter
  always_comb begin
    case (mode)
      DIAG_FULL_LOG:   push_read = result_valid && result_fail;
      DIAG_FIRST_FAIL: push_read = result_valid && result_fail && !logged;
      default:         push_read = 1'b0;
    endcase
    push_read = push_read && !mute;
    push_record = SIGNATURE && record_valid && !mute
               && (mode == DIAG_FULL_LOG || mode == DIAG_FIRST_FAIL);
    push = push_read || push_record;
  end

  // First fail of the session; a launch or START rearms it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      logged <= '0;
    end else if (clear || arm) begin
      logged <= '0;
    end else if (push_read) begin
      logged <= 1'b1;
    end
  end

  // Queue
  assign pop = fail.pop;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      threshold <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LAST_SLOT) ? '0 : wr_ptr + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LAST_SLOT) ? '0 : rd_ptr + PTR_W'(1);
      end
      count     <= count_next;
      threshold <= count_next > COUNT_W'(SLACK);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      storage[wr_ptr] <= push_record ? record_entry : result_entry;
    end
  end

  assign fail.valid     = count != '0;
  assign fail.more      = count > COUNT_W'(1);
  assign fail.entry     = storage[rd_ptr];
  assign fail.threshold = threshold;

endmodule
