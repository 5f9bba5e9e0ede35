// =============================================================================
// sl_time_replica.sv: port-domain copy of core time
// =============================================================================

`include "sl_assert.svh"

module sl_time_replica
  import sl_pkg::*;
  import sl_time_pkg::*;
(
    // Core domain
    input  logic         clk_core_i,
    input  logic         rst_core_n_i,
    input  sl_time_ctl_t ctl_i,
    output logic         locked_o,
    // Port domain
    input  logic         clk_port_i,
    input  logic         rst_port_n_i,
    output sl_tstamp_t   time_o
);

  // ===========================================================================
  // Sample launch, core domain
  // ===========================================================================

  // A sample leaves at a strobe once the port has seen the one before. The
  // port echoes the request it has seen rather than toggling an acknowledge
  // of its own, so either side can be reset alone without a lasting mismatch.
  logic          core_req_q;
  logic          core_echo;
  logic          core_idle;
  logic          core_launch;
  logic          hold_valid_q;
  sl_time_word_t hold_q;
  sl_time_msg_t  hold_msg;

  assign core_idle   = (core_echo == core_req_q);
  assign core_launch = ctl_i.strobe && core_idle;

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      core_req_q   <= 1'b0;
      hold_valid_q <= 1'b0;
    end else if (core_launch) begin
      core_req_q   <= ~core_req_q;
      hold_valid_q <= ctl_i.valid;
    end
  end

  // The word is held while a request is in flight and is not reset: a reset
  // of the core clears only the valid bit, so a capture at that moment sees
  // either the old message or an invalid one.
  always_ff @(posedge clk_core_i) begin
    if (core_launch) begin
      hold_q.sample    <= ctl_i.sample;
      hold_q.rate      <= ctl_i.rate;
      hold_q.rate_step <= ctl_i.rate_step;
      hold_q.offset    <= ctl_i.offset;
      hold_q.epoch     <= ctl_i.epoch;
    end
  end

  assign hold_msg = '{valid: hold_valid_q, word: hold_q};

  // ===========================================================================
  // Sample arrival, port domain
  // ===========================================================================

  logic port_req;
  logic port_seen_q;
  logic port_arrive;

  sl_sync u_req_sync (
      .clk_i  (clk_port_i),
      .rst_n_i(rst_port_n_i),
      .d_i    (core_req_q),
      .q_o    (port_req)
  );

  always_ff @(posedge clk_port_i or negedge rst_port_n_i) begin
    if (!rst_port_n_i) begin
      port_seen_q <= 1'b0;
    end else begin
      port_seen_q <= port_req;
    end
  end

  assign port_arrive = port_req ^ port_seen_q;

  sl_sync u_echo_sync (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .d_i    (port_seen_q),
      .q_o    (core_echo)
  );

  // ===========================================================================
  // Tracking loop
  // ===========================================================================

  logic port_locked;

  sl_time_loop u_loop (
      .clk_i   (clk_port_i),
      .rst_n_i (rst_port_n_i),
      .arrive_i(port_arrive),
      .msg_i   (hold_msg),
      .time_o  (time_o),
      .locked_o(port_locked)
  );

  sl_sync u_locked_sync (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .d_i    (port_locked),
      .q_o    (locked_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(LaunchKnown, core_launch, clk_core_i, rst_core_n_i)
  `SL_ASSERT_KNOWN(ArriveKnown, port_arrive, clk_port_i, rst_port_n_i)
  `SL_ASSERT(HoldStable, !core_idle |=> $stable(hold_q), clk_core_i, rst_core_n_i)
  `SL_COVER(MissedStrobeCover, ctl_i.strobe && !core_idle, clk_core_i, rst_core_n_i)

endmodule
