// Pattern tracker of the transparent program check. We keep the pattern that each organization
// (adjacent, interleaved, sub-array) holds after the elements taken so far, and refuse an element
// whose first read does not read it, a loop whose next iteration would not read what the body
// leaves, a loop that leaves a pattern that depends on the type, and an END with any pattern other
// than solid D. Inside a loop the patterns are compared with the loop index left open.
module cmb_prog_pattern
  import cmb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              take,
    input  logic              march,
    input  logic              is_end,
    input  logic              in_loop,
    input  logic              loop_begin,
    input  logic              loop_end,
    input  logic        [2:0] orgs,
    input  logic              first_read,
    input  logic              has_write,
    input  pattern_t          read_start,
    input  pattern_t          read_open,
    input  pattern_t          read_next,
    input  pattern_t          write_start,
    input  pattern_t          write_open,
    input  loop_mode_e        after_mode,
    input  logic signed [8:0] after_last,
    input  logic signed [3:0] reach_2,
    input  logic signed [3:0] reach_3,
    input  logic signed [3:0] reach_5,
    output logic              bad
);

  localparam int unsigned ORGS = 3;
  localparam pattern_t SOLID_D = '0;

  typedef struct packed {
    pattern_t after;
    logic     bad;
  } exit_t;

  // Pattern that a loop leaves in one organization, from the pattern its last iteration leaves.
  // Under a fixed count a relative level becomes the fixed level of the last iteration; under
  // counts that depend on the width only a level beyond every width's range may remain, as the
  // zero pattern.
  function automatic exit_t exit_of(
      input pattern_t left, input loop_mode_e mode, input logic signed [8:0] last,
      input logic signed [BG_INDEX_W:0] at_2, input logic signed [BG_INDEX_W:0] at_3,
      input logic signed [BG_INDEX_W:0] at_5);
    logic     [BG_INDEX_W+1:0] fixed_level;
    pattern_t                  after;
    logic                      after_bad;
    fixed_level = (BG_INDEX_W + 2)'(left.level) + (BG_INDEX_W + 2)'(last);
    after = left;
    after_bad = 1'b0;
    if (left.set != BG_SOLID) begin
      if (mode == LOOP_FIXED) begin
        if (left.relative) begin
          if ((left.level < at_2) || fixed_level[BG_INDEX_W] ||
              ((left.set == BG_RCFST) && (left.level >= at_3)) ||
              ((left.set inside {BG_CRCFST, BG_CRCFDST}) && (left.level >= at_5))) begin
            after = '{set: BG_SOLID, relative: 1'b0, level: '0, inverse: left.inverse};
          end else begin
            after.relative = 1'b0;
            after.level = $signed(fixed_level[BG_INDEX_W:0]);
          end
        end
      end else if (left.relative && (left.level >= at_2) &&
                   (((mode == LOOP_LOG2B) && (left.set == BG_UCFST)) ||
                    ((mode == LOOP_B) && (left.set == BG_CCFST)))) begin
        after = '{set: BG_SOLID, relative: 1'b0, level: '0, inverse: left.inverse};
      end else begin
        after_bad = 1'b1;
      end
    end
    return '{after: after, bad: after_bad};
  endfunction

  // Carried state
  pattern_t                   kept          [ORGS];
  pattern_t                   loop_read     [ORGS];
  logic        [    ORGS-1:0] body_seen;
  logic        [    ORGS-1:0] body_wrote;
  loop_mode_e                 loop_mode;
  logic signed [         8:0] loop_last;
  logic signed [         3:0] loop_reach_2;
  logic signed [         3:0] loop_reach_3;
  logic signed [         3:0] loop_reach_5;

  // Loop count of the element that opens a loop, and of the open loop
  logic signed [BG_INDEX_W:0] own_2;
  logic signed [BG_INDEX_W:0] own_3;
  logic signed [BG_INDEX_W:0] own_5;
  logic signed [BG_INDEX_W:0] open_2;
  logic signed [BG_INDEX_W:0] open_3;
  logic signed [BG_INDEX_W:0] open_5;

  pattern_t                   kept_next     [ORGS];
  pattern_t                   loop_read_next[ORGS];
  logic        [    ORGS-1:0] seen_next;
  logic        [    ORGS-1:0] wrote_next;
  logic        [    ORGS-1:0] org_bad;

  assign own_2  = (BG_INDEX_W + 1)'(reach_2);
  assign own_3  = (BG_INDEX_W + 1)'(reach_3);
  assign own_5  = (BG_INDEX_W + 1)'(reach_5);
  assign open_2 = (BG_INDEX_W + 1)'(loop_reach_2);
  assign open_3 = (BG_INDEX_W + 1)'(loop_reach_3);
  assign open_5 = (BG_INDEX_W + 1)'(loop_reach_5);

  for (genvar o = 0; o < ORGS; o++) begin : g_org
    logic     runs;
    logic     seen_before;
    logic     first_in_body;
    pattern_t expected;
    pattern_t left;
    exit_t    write_own;
    exit_t    write_loop;
    exit_t    kept_loop;
    exit_t    leaves;
    logic     read_bad;
    logic     wrap_bad;
    logic     end_bad;

    assign runs = march && orgs[o];
    assign seen_before = body_seen[o] && !loop_begin;
    assign first_in_body = in_loop && !seen_before;

    // First read: at loop index 0 outside loops and in the first body element of the organization
    assign expected = (first_in_body || !in_loop) ? read_start : read_open;
    assign read_bad = runs && !(first_read && (expected == kept[o]));

    // Pattern left by the element, and the first body read for the loop end
    assign left = (runs && has_write) ? (in_loop ? write_open : write_start) : kept[o];
    assign seen_next[o] = in_loop && (seen_before || runs);
    assign loop_read_next[o] = (runs && first_in_body) ? read_next : loop_read[o];
    assign wrap_bad = seen_next[o] && (loop_read_next[o] != left);

    // An organization that reads in the body without writing keeps its pattern past the loop
    assign wrote_next[o] = in_loop && ((body_wrote[o] && !loop_begin) || (runs && has_write));

    // After the loop. Each source and count is worked out in parallel and picked last, so the
    // level adder does not wait for the queue head's selects. A loop end that writes the
    // organization leaves its open write pattern. One that does not can only close a loop begun
    // earlier, because a single-element loop that does not write it leaves its pattern alone.
    assign write_own = exit_of(write_open, after_mode, after_last, own_2, own_3, own_5);
    assign write_loop = exit_of(write_open, loop_mode, loop_last, open_2, open_3, open_5);
    assign kept_loop = exit_of(kept[o], loop_mode, loop_last, open_2, open_3, open_5);
    assign leaves = (runs && has_write) ? (loop_begin ? write_own : write_loop) : kept_loop;

    assign kept_next[o] = (loop_end && wrote_next[o]) ? leaves.after : left;
    assign end_bad = is_end && (kept[o] != SOLID_D);
    assign org_bad[o] = read_bad || (loop_end && seen_next[o] && wrap_bad) ||
        (loop_end && wrote_next[o] && leaves.bad) || end_bad;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        kept[o] <= SOLID_D;
        loop_read[o] <= SOLID_D;
      end else if (take) begin
        kept[o] <= kept_next[o];
        loop_read[o] <= loop_read_next[o];
      end
    end
  end

  assign bad = |org_bad;

  // Read only inside a loop, after its begin element has loaded them, so START leaves them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      body_seen <= '0;
      body_wrote <= '0;
      loop_mode <= LOOP_FIXED;
      loop_last <= '0;
      loop_reach_2 <= '0;
      loop_reach_3 <= '0;
      loop_reach_5 <= '0;
    end else if (take) begin
      body_seen  <= seen_next;
      body_wrote <= wrote_next;
      if (loop_begin) begin
        loop_mode <= after_mode;
        loop_last <= after_last;
        loop_reach_2 <= reach_2;
        loop_reach_3 <= reach_3;
        loop_reach_5 <= reach_5;
      end
    end
  end

endmodule
