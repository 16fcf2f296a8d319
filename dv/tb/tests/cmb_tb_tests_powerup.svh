// Outputs gated by the asynchronous reset: power-up with no clock, and a reset that meets a strobe

// While set, any change of a gated output away from 0 is an error
bit    powerup_watch = 1'b0;
string powerup_phase = "";

always @(efuse_rd or efuse_pgm or irq or repair_ready) begin
  if (powerup_watch && {efuse_rd, efuse_pgm, irq, repair_ready} !== 4'b0000) begin
    fail($sformatf("%s: efuse_rd %b efuse_pgm %b irq %b repair_ready %b with rst_n low", powerup_phase,
                   efuse_rd, efuse_pgm, irq, repair_ready));
  end
end

function automatic void gated_outputs_low(input string what);
  if ({efuse_rd, efuse_pgm, irq, repair_ready} !== 4'b0000) begin
    fail($sformatf("%s: efuse_rd %b efuse_pgm %b irq %b repair_ready %b", what, efuse_rd, efuse_pgm,
                   irq, repair_ready));
  end
endfunction

// Stop the clock low after the edge that set the outputs in high_before
// (efuse_rd, efuse_pgm, irq, repair_ready), assert rst_n, and check that they
// fall with no edge. The clock then runs again with reset held for a few edges.
task automatic reset_with_clock_held(input string what, input logic [3:0] high_before);
  #0.2ns;
  force clk = 1'b0;
  #0.5ns;
  if (({efuse_rd, efuse_pgm, irq, repair_ready} & high_before) !== high_before) begin
    fail($sformatf("%s: efuse_rd %b efuse_pgm %b irq %b repair_ready %b before reset, expected %b high",
                   what, efuse_rd, efuse_pgm, irq, repair_ready, high_before));
  end
  powerup_phase = what;
  rst_n = 1'b0;
  #0.1ns;
  gated_outputs_low(what);
  powerup_watch = 1'b1;
  #50ns;
  powerup_watch = 1'b0;
  release clk;
  repeat (4) @(posedge clk);
  gated_outputs_low({what, ", after edges in reset"});
endtask

task automatic test_powerup(input int seed);
  logic [31:0] status;
  bit          from_x;
  int          blown;
  from_x = $test$plusargs("powerup_x");

  // Power-up: rst_n fell at 1 ps and the clock has not risen yet. Hold it
  // for 100 ns; in four states the flops behind the gates are still unknown.
  force clk = 1'b0;
  if (cycle != 0) fail($sformatf("clock held after %0d edges", cycle));
  #0.1ns;
  powerup_phase = "power-up";
  gated_outputs_low("power-up, no clock edge");
  if (from_x && !$isunknown({dut.fuse_rd, dut.fuse_pgm})) begin
    fail($sformatf("power-up: eFuse strobe flops %b %b are known before any edge", dut.fuse_rd,
                   dut.fuse_pgm));
  end
  powerup_watch = 1'b1;
  #100ns;
  powerup_watch = 1'b0;
  gated_outputs_low("power-up, 100 ns without a clock");
  release clk;
  power_up();

  // A read strobe of the power-up load cut by reset
  reset_with_clock_held("reset with the clock held", 4'b0001);
  rst_n <= 1'b1;
  do begin
    @(posedge clk);
    #0.1ns;
  end while (efuse_rd !== 1'b1);
  reset_with_clock_held("reset on a read strobe", 4'b1000);
  if (cycle == 0) fail("no clock edge after the hold");
  rst_n <= 1'b1;
  @(posedge clk);
  wait_repair_ready();

  // A program pulse of a burn and a raised interrupt cut by reset
  model_setup(2);
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  fuse_reset_and_load("empty array");
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_plan(m, s, MODEL_FUSE_LOAD, 1 + s));
  end
  registers_with_plan("repairs for the burn");
  if (irq !== 1'b0) fail("irq high with nothing pending");
  reg_write(REG_IRQ_EN, 32'h7);
  reg_write(REG_CTRL, 32'h3, 1'b1);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) fail("irq low after a refused command with IRQ_EN.ERROR set");
  reg_write(REG_FUSE_PULSE, FUSE_PULSE_CYCLES);
  reg_write(REG_CTRL, CMD_BURN);
  wait (efuse.pulses >= 3);
  do begin
    @(posedge clk);
    #0.1ns;
  end while (efuse_pgm !== 1'b1);
  blown = efuse.blown;
  reset_with_clock_held("reset in a program pulse", 4'b0110);
  if (efuse.blown != blown) fail("the pulse cut by reset blew its fuse");
  rst_n <= 1'b1;
  @(posedge clk);
  model_from_efuse();
  wait_repair_ready();
  reg_read(REG_STATUS, status);
  if (status[ST_FUSE_BUSY] !== 1'b0 || status[ST_REPAIR_READY] !== 1'b1) begin
    fail($sformatf("STATUS %h after the reset in a burn", status));
  end
  reg_expect(REG_IRQ_EN, 32'h0, 32'h7, "IRQ_EN after reset");
  efuse.clear();
endtask
