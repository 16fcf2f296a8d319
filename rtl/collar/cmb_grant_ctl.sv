// Test-mode register and request and grant handshake of one collar. Without INFIELD we take
// the macro in the cycle after the launch, as in any test. In INFIELD mode we first wait for a
// low grant, raise the request, and take the macro in the cycle after the grant is sampled high,
// unless the context's deadline comes first. Either way the macro is given back only with
// nothing in flight, and the request falls with it.
module cmb_grant_ctl (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic launch,
    input  logic test_en,
    input  logic busy,
    input  logic infield,
    input  logic aborting,
    input  logic grant_expire,
    input  logic mem_grant,
    output logic test_mode,
    output logic mem_req,
    output logic take_part,
    output logic dropped,
    output logic missed,
    output logic grant_wait,
    output logic grant_event,
    output logic grant_timeout,
    output logic grant_lost
);

  typedef enum logic [2:0] {
    GRANT_IDLE = 3'd0,
    GRANT_SEEK = 3'd1,
    GRANT_ASK  = 3'd2,
    GRANT_HELD = 3'd3,
    GRANT_OUT  = 3'd4
  } grant_state_e;

  grant_state_e state;
  logic         test_mode_q;
  logic         seeking;
  logic         asking;
  logic         give_up;
  logic         expired;
  logic         take;
  logic         lost_now;
  logic         lost_seen;
  logic         release_macro;
  logic         missed_q;

  // A launch samples the grant in its own cycle, so the wait starts there
  assign seeking       = (state == GRANT_SEEK) || (state == GRANT_IDLE && launch && infield);
  assign asking        = state == GRANT_ASK;
  assign give_up       = (seeking || asking) && (aborting || !test_en);
  assign expired       = (seeking || asking) && !give_up && grant_expire;
  assign take          = asking && !give_up && !grant_expire && mem_grant;
  assign lost_now      = (state == GRANT_HELD) && !mem_grant && !lost_seen;
  assign release_macro = !test_en && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= GRANT_IDLE;
      mem_req   <= 1'b0;
      lost_seen <= 1'b0;
    end else begin
      if (launch) begin
        lost_seen <= 1'b0;
      end
      if (lost_now) begin
        lost_seen <= 1'b1;
      end

      if (give_up || expired) begin
        state   <= GRANT_OUT;
        mem_req <= 1'b0;
      end else if (seeking && !mem_grant) begin
        state   <= GRANT_ASK;
        mem_req <= 1'b1;
      end else if (seeking) begin
        state <= GRANT_SEEK;
      end else if (take) begin
        state <= GRANT_HELD;
      end else if (state == GRANT_HELD && release_macro) begin
        state   <= GRANT_IDLE;
        mem_req <= 1'b0;
      end else if (state == GRANT_OUT && !test_en) begin
        state <= GRANT_IDLE;
      end
    end
  end

  // A launch that never took the macro gives no verdict and no repair outcome at its pass end.
  // A drop in the launch cycle itself wins over the launch, and the flag is also high in the
  // cycle of the drop, which can be the pass end when test_en falls while we wait.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missed_q <= 1'b0;
    end else if (dropped) begin
      missed_q <= 1'b1;
    end else if (launch) begin
      missed_q <= 1'b0;
    end
  end

  // The mux follows this register alone, to keep the reset tree off some 300 select bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_mode_q <= 1'b0;
    end else if (infield ? take : test_en) begin
      test_mode_q <= 1'b1;
    end else if (release_macro) begin
      test_mode_q <= 1'b0;
    end
  end

  assign test_mode = test_mode_q;

  // Results and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_event   <= 1'b0;
      grant_timeout <= 1'b0;
      grant_lost    <= 1'b0;
    end else begin
      grant_event <= expired || lost_now;
      if (clear) begin
        grant_timeout <= 1'b0;
        grant_lost    <= 1'b0;
      end
      if (expired) begin
        grant_timeout <= 1'b1;
      end
      if (lost_now) begin
        grant_lost <= 1'b1;
      end
    end
  end

  assign take_part  = state != GRANT_OUT;
  assign dropped    = give_up || expired;
  assign missed     = missed_q || dropped;
  assign grant_wait = test_en && (seeking || asking);

endmodule
