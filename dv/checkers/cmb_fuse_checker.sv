// Assertions on the fuse controller's eFuse port and on the chain walk
module cmb_fuse_ctrl_checker
  import cmb_pkg::*;
#(
  parameter int unsigned STATE_W = 5,
  parameter int unsigned SCAN_END = 12
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [STATE_W-1:0]      state,
  input logic                    ready,
  input logic                    busy,
  input logic                    burning,
  input logic [EFUSE_ADDR_W:0]   burn_start,
  input logic [EFUSE_ADDR_W-1:0] efuse_addr,
  input logic                    efuse_rd,
  input logic                    efuse_pgm,
  input logic [EFUSE_BIT_W-1:0]  efuse_bit
);

  no_pulse_outside_burn :
  assert property (@(posedge clk) disable iff (!rst_n) efuse_pgm |-> burning);

  no_pulse_below_free_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   efuse_pgm |-> {1'b0, efuse_addr} >= burn_start);

  no_read_during_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(efuse_pgm && efuse_rd));

  pulse_target_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   efuse_pgm |-> $stable(efuse_addr) && $stable(efuse_bit));

  pulse_target_held_after :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $fell(efuse_pgm) |-> $stable(efuse_addr) && $stable(efuse_bit));

  ready_only_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(ready) |-> $past(state) == STATE_W'(SCAN_END));

  ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> ready);

  ready_means_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !busy || burning);

  burning_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) burning |-> busy);

endmodule

module cmb_fuse_walk_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       start,
  input logic [2:0] mode,
  input logic       running,
  input logic       dead,
  input logic       chain_shift
);

  localparam logic [2:0] MODE_LOAD = 3'd0;
  localparam logic [2:0] MODE_MATCH = 3'd3;
  localparam logic [2:0] MODE_SIZE = 3'd4;
  localparam logic [2:0] MODE_CHECK = 3'd1;

  // Chain length from the table: per spare two flag bits and the address
  function automatic int unsigned chain_length();
    int unsigned total;
    int unsigned kind;
    total = 0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      kind = mem_type(m / NUM_COLLARS, m % NUM_COLLARS);
      total += MEM_TYPES[kind].spare_rows * (2 + clog2_of(MEM_TYPES[kind].rows));
      total += MEM_TYPES[kind].spare_cols * (2 + clog2_of(MEM_TYPES[kind].width));
    end
    return total;
  endfunction

  localparam int unsigned CHAIN_LENGTH = chain_length();

  int unsigned shifts;
  logic [2:0] walk_mode;
  logic was_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shifts <= 0;
      walk_mode <= '0;
      was_running <= 1'b0;
    end else begin
      was_running <= running;
      if (start && !running) begin
        shifts <= 0;
        walk_mode <= mode;
      end else if (chain_shift) begin
        shifts <= shifts + 1;
      end
    end
  end

  // A walk that shifts the chain shifts it exactly once per bit, so a rotation
  // leaves the chain as it was; a load or check stops early only on a bad image
  full_walk_shift_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   was_running && !running && walk_mode != MODE_SIZE && walk_mode != MODE_CHECK &&
                   (walk_mode != MODE_LOAD || !dead) |->
                   ##1 shifts == CHAIN_LENGTH);

  no_shift_without_chain_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_shift |-> walk_mode != MODE_SIZE && walk_mode != MODE_CHECK);

  shifts_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) chain_shift |=> !chain_shift [* 3]);

  match_finishes_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
                   was_running && !running && walk_mode == MODE_MATCH |-> ##1
                   shifts == CHAIN_LENGTH);

endmodule

bind cmb_fuse_ctrl cmb_fuse_ctrl_checker #(
  .STATE_W ($bits(state)),
  .SCAN_END(int'(ST_SCAN_END))
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .state     (state),
  .ready     (ready),
  .busy      (busy),
  .burning   (burning),
  .burn_start(burn_start),
  .efuse_addr(efuse_addr),
  .efuse_rd  (efuse_rd),
  .efuse_pgm (efuse_pgm),
  .efuse_bit (efuse_bit)
);

bind cmb_fuse_walk cmb_fuse_walk_checker u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .start      (start),
  .mode       (mode),
  .running    (running),
  .dead       (dead),
  .chain_shift(chain_shift)
);
