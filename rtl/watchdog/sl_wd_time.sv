// =============================================================================
// sl_wd_time.sv: engine time, steps and the held interval
// =============================================================================

`include "sl_assert.svh"

module sl_wd_time
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    // Engine time is kept in whole nanoseconds
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_time_t               ptp_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   ptp_time_valid_i,
    input  logic     [       31:0] rearm_thresh_i,
    output logic                   started_o,
    output logic     [TimeNsW-1:0] engine_o,
    output logic     [TimeNsW-1:0] gate_o,
    output logic                   step_o,
    output logic                   amb_valid_o,
    output logic     [TimeNsW-1:0] amb_lo_o,
    output logic     [TimeNsW-1:0] amb_hi_o
);

  // ===========================================================================
  // Differences
  // ===========================================================================

  // Engine time is the largest core time seen, taken one cycle after the
  // input. A new time is compared with the engine time plus and less the
  // threshold, and a step loads the new time into the engine in the same
  // edge, so the step output and the stepped engine time appear together and
  // the deadline engine is cleared before any close can retire on the stepped
  // time. The bounds are formed in two halves from a copy of the engine time,
  // which keeps the engine register's fan-out off their carry chains. They lag
  // the engine time by three cycles, which moves them by a few nanoseconds.
  logic               valid_q;
  logic [TimeNsW-1:0] time_q;
  logic [       31:0] thresh_q;
  logic               loaded_q;
  logic               started_q;
  logic [TimeNsW-1:0] engine_q;
  logic [TimeNsW-1:0] engine_copy_q;
  logic [       32:0] upper_lo_q;
  logic [       32:0] lower_lo_q;
  logic [       31:0] engine_hi_q;
  logic [TimeNsW-1:0] upper_q;
  logic [TimeNsW-1:0] lower_q;
  logic               above_upper;
  logic               below_lower;
  logic               step_d;
  logic               step_q;

  // The bounds follow the engine time three cycles later, so no step is
  // taken in the three cycles after a step or after the first time is loaded
  logic [        1:0] settle_q;

  assign above_upper = time_below(upper_q, time_q);
  assign below_lower = time_below(time_q, lower_q);
  assign step_d = valid_q && started_q && !step_q && (settle_q == '0) && (above_upper || below_lower);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q  <= 1'b0;
      step_q   <= 1'b0;
      settle_q <= '0;
    end else begin
      valid_q <= ptp_time_valid_i;
      step_q  <= step_d;
      if (step_q || (!loaded_q && valid_q)) begin
        settle_q <= 2'd3;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // Bounds saturate at the ends of the time range
  always_ff @(posedge clk_i) begin
    time_q        <= ptp_time_i.ns;
    thresh_q      <= rearm_thresh_i;
    engine_copy_q <= engine_q;
    upper_lo_q    <= {1'b0, engine_copy_q[31:0]} + {1'b0, thresh_q};
    lower_lo_q    <= {1'b0, engine_copy_q[31:0]} - {1'b0, thresh_q};
    engine_hi_q   <= engine_copy_q[63:32];
    if (engine_hi_q == '1 && upper_lo_q[32]) begin
      upper_q <= '1;
    end else begin
      upper_q <= {engine_hi_q + 32'(upper_lo_q[32]), upper_lo_q[31:0]};
    end
    if (engine_hi_q == '0 && lower_lo_q[32]) begin
      lower_q <= '0;
    end else begin
      lower_q <= {engine_hi_q - 32'(lower_lo_q[32]), lower_lo_q[31:0]};
    end
  end

  // ===========================================================================
  // Engine time and steps
  // ===========================================================================

  logic               forward;
  logic               backward;
  logic [TimeNsW-1:0] engine_test_q;
  logic               holding_q;
  logic               amb_valid_q;
  logic [TimeNsW-1:0] amb_lo_q;
  logic [TimeNsW-1:0] amb_hi_q;

  assign forward  = valid_q && time_below(engine_test_q, time_q);
  assign backward = valid_q && time_below(time_q, engine_test_q);

  // The first valid time is loaded a cycle before started rises, so a unit
  // that takes engine time while the engine has not started holds the start
  // time when it starts. A step and a forward move both load the time. The
  // engine's own tests and the held interval take a register copy of engine
  // time, because engine time itself fans out to every unit of the watchdog.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      loaded_q      <= 1'b0;
      started_q     <= 1'b0;
      engine_q      <= '0;
      engine_test_q <= '0;
    end else begin
      started_q <= loaded_q;
      if (!loaded_q) begin
        if (valid_q) begin
          loaded_q      <= 1'b1;
          engine_q      <= time_q;
          engine_test_q <= time_q;
        end
      end else if (step_d || forward) begin
        engine_q      <= time_q;
        engine_test_q <= time_q;
      end
    end
  end

  // While the time is held, a stamp between the new time and the engine time
  // may belong to either pass over that interval and gets no verdict. The
  // interval is kept for frames in flight until the next step. The step clears
  // it a cycle late to keep the step test off these registers, and the
  // interval is hidden in that cycle.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      holding_q   <= 1'b0;
      amb_valid_q <= 1'b0;
      amb_lo_q    <= '0;
      amb_hi_q    <= '0;
    end else if (step_q) begin
      holding_q   <= 1'b0;
      amb_valid_q <= 1'b0;
    end else if (loaded_q) begin
      if (forward) begin
        holding_q <= 1'b0;
      end else if (backward) begin
        holding_q <= 1'b1;
        if (!holding_q) begin
          amb_valid_q <= 1'b1;
          amb_lo_q    <= time_q;
          amb_hi_q    <= engine_test_q;
        end else if (time_below(time_q, amb_lo_q)) begin
          amb_lo_q <= time_q;
        end
      end else if (valid_q) begin
        holding_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Gate time
  // ===========================================================================

  // Engine time less the close delay, in two halves
  logic [       32:0] gate_lo_q;
  logic [       31:0] gate_hi_q;
  logic [TimeNsW-1:0] gate_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      gate_lo_q <= '0;
      gate_hi_q <= '0;
      gate_q    <= '0;
    end else begin
      gate_lo_q <= {1'b0, engine_q[31:0]} - 33'(CloseDelayNs);
      gate_hi_q <= engine_q[63:32];
      gate_q    <= {gate_hi_q - 32'(gate_lo_q[32]), gate_lo_q[31:0]};
    end
  end

  assign started_o   = started_q;
  assign engine_o    = engine_q;
  assign gate_o      = gate_q;
  assign step_o      = step_q;
  assign amb_valid_o = amb_valid_q && !step_q;
  assign amb_lo_o    = amb_lo_q;
  assign amb_hi_o    = amb_hi_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_engine_monotonic, loaded_q && !step_d |=> engine_q >= $past(engine_q), clk_i,
             rst_n_i)
  `SL_ASSERT(a_started_loaded, started_q |-> loaded_q, clk_i, rst_n_i)
  `SL_ASSERT(a_engine_copy, engine_test_q == engine_q, clk_i, rst_n_i)

endmodule
