// One background generator checked against the background table on shared stimulus
module tb_bg_gen_unit
  import cmb_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned MUX = 2,
    parameter int unsigned ODD_MIRROR = 0
) (
    input  logic                         clk,
    input  bg_set_e                      set,
    input  logic        [BG_INDEX_W-1:0] index,
    input  src_e                         src,
    input  logic        [     ROW_W-1:0] row,
    input  logic        [     COL_W-1:0] col,
    output int unsigned                  errors,
    output int unsigned                  checked
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned MAX_REPORTS = 5;

  int unsigned             error_count = 0;
  int unsigned             check_count = 0;
  logic        [COL_W-1:0] unit_col;
  logic        [WIDTH-1:0] data;

  assign errors   = error_count;
  assign checked  = check_count;
  assign unit_col = COL_W'(int'(col) % MUX);

  cmb_bg_gen #(
      .WIDTH     (WIDTH),
      .MUX       (MUX),
      .ODD_MIRROR(ODD_MIRROR)
  ) u_dut (
      .set  (set),
      .index(index),
      .src  (src),
      .row  (row),
      .col  (unit_col),
      .data (data)
  );

  // Bit i of pattern j of a set, from the background table
  function automatic logic pattern_bit(input int unsigned set_number, input int unsigned j,
                                       input int unsigned i, input int unsigned r,
                                       input int unsigned c);
    int unsigned p;
    p = (ODD_MIRROR != 0 && i % 2 == 1) ? i * MUX + (MUX - 1 - c) : i * MUX + c;
    case (set_number)
      0: return 1'b0;
      1: return 1'((r + p) % 2);
      2: return 1'(r % 2);
      3: return 1'(p % 2);
      4: return (j >= 1 && j <= LEVELS) ? 1'((i >> (j - 1)) & 1) : 1'b0;
      5: return (j == 1) ? 1'(i % 2) : 1'b0;
      6: begin
        if (j == 1) return i % 3 == 2;
        if (j == 2) return i % 3 == 0;
        if (j == 3) return i % 3 != 1;
        return 1'b0;
      end
      7: return (j >= 1 && j <= WIDTH) ? (i == j - 1) : 1'b0;
      8: return (j >= 1 && j <= LEVELS) ? 1'((i >> (j - 1)) & 1) : 1'b0;
      9: begin
        if (j == 1) return i % 3 == 2;
        if (j == 2) return i % 3 == 1;
        if (j == 3) return i % 3 != 0;
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] expected_data(input int unsigned set_number,
                                                     input int unsigned j, input src_e source,
                                                     input int unsigned r, input int unsigned c);
    logic [WIDTH-1:0] result;
    int unsigned pattern;
    pattern = j;
    if (source == SRC_P || source == SRC_NP) pattern = (j == 0) ? 0 : j - 1;
    for (int unsigned i = 0; i < WIDTH; i++) result[i] = pattern_bit(set_number, pattern, i, r, c);
    if (source == SRC_ND || source == SRC_NP) result = ~result;
    return result;
  endfunction

  // Sets 8 and 9 at B = 4 as printed in the specification, bit 0 first
  function automatic string printed_b4(input int unsigned set_number, input int unsigned j);
    if (set_number == 8) begin
      case (j)
        1: return "0101";
        2: return "0011";
        default: return "0000";
      endcase
    end
    case (j)
      1: return "0010";
      2: return "0100";
      3: return "0110";
      default: return "0000";
    endcase
  endfunction

  always @(negedge clk) begin
    logic [WIDTH-1:0] expected;
    string printed;
    expected = expected_data(set, index, src, row, unit_col);
    if (WIDTH == 4 && (set == BG_UCFDST || set == BG_CRCFDST) && src == SRC_D) begin
      printed = printed_b4(set, index);
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (expected[i] !== (printed[i] == "1")) begin
          error_count <= error_count + 1;
          $display("TEST FAILED");
          $error("set %0d index %0d: reference %b against the printed %s", set, index, expected,
                 printed);
        end
      end
    end
    check_count <= check_count + 1;
    if (data !== expected) begin
      error_count <= error_count + 1;
      if (error_count < MAX_REPORTS) begin
        $display("TEST FAILED");
        $error("width %0d mux %0d mirror %0d set %0d index %0d src %0d row %0d col %0d: %h, not %h",
               WIDTH, MUX, ODD_MIRROR, set, index, src, row, unit_col, data, expected);
      end
    end
  end

endmodule
