// Stand-in for cmb_sched_plan in the scheduler proofs: every result is free
module cmb_sched_plan
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic                                              transparent,
    input  logic                 [ BUDGET_W-1:0]              budget,
    input  logic                 [ NUM_MEMS-1:0]              mem_enable,
           cmb_prog_if.requester                              prog,
    output logic                                              plan_done,
    output logic                                              prog_err,
    output logic                                              budget_err,
    output logic                 [NUM_TYPES-1:0][CYCLE_W-1:0] type_cycles,
    output logic                 [NUM_TYPES-1:0]              type_part,
    output logic                 [NUM_TYPES-1:0]              type_paired,
    output logic                 [NUM_TYPES-1:0][ TYPE_W-1:0] rank_type
);

  // Left undriven on purpose; the proof script drives every undriven net with a
  // free value in each cycle (setundef -undriven -anyseq) before anything is optimized.

  assign prog.req    = 1'b0;
  assign prog.index  = '0;
  assign prog.tag    = '0;

  // The real ranking only names types of the table, and only two-port types are flagged paired
  always_comb begin
    for (int r = 0; r < NUM_TYPES; r++) begin
      assume (rank_type[r] < TYPE_W'(NUM_TYPES));
      if (!is_two_port(r)) assume (!type_paired[r]);
    end
  end

endmodule
