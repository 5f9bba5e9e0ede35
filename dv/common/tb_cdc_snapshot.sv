// =============================================================================
// tb_cdc_snapshot.sv: testbench of the snapshot crossing
// =============================================================================

module tb_cdc_snapshot;

  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned DataW = 48;
  localparam int unsigned NumEvents = 20;
  localparam int unsigned SettleNs = 2000;
  localparam int unsigned WatchdogNs = 2_000_000;

  typedef logic [DataW-1:0] data_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic        src_clk;
  logic        dst_clk;
  logic        src_rst_n;
  logic        dst_rst_n;
  data_t       src_data;
  data_t       dst_data;
  logic        dst_update;

  realtime     src_half;
  realtime     dst_half;
  int unsigned errors = 0;
  int unsigned updates = 0;
  int unsigned count = 0;
  bit          changing = 1'b1;

  // Every value the source has held, oldest first
  data_t       history               [$];
  int          last_index = -1;
  data_t       dst_prev = '0;
  bit          dst_reset_seen = 1'b0;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sl_cdc_snapshot #(
      .T(data_t)
  ) dut (
      .src_clk_i   (src_clk),
      .src_rst_n_i (src_rst_n),
      .src_data_i  (src_data),
      .dst_clk_i   (dst_clk),
      .dst_rst_n_i (dst_rst_n),
      .dst_data_o  (dst_data),
      .dst_update_o(dst_update)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%0t: %s", $realtime, msg);
  endfunction

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  initial begin
    int unsigned src_period_ps;
    int unsigned dst_period_ps;
    if (!$value$plusargs("src_period_ps=%d", src_period_ps)) src_period_ps = 2500;
    if (!$value$plusargs("dst_period_ps=%d", dst_period_ps)) dst_period_ps = 6400;
    src_half = (src_period_ps + $urandom_range(3)) / 2000.0;
    dst_half = (dst_period_ps + $urandom_range(3)) / 2000.0;
  end

  tb_clock_reset u_src_side (
      .half_period_i(src_half),
      .clk_o        (src_clk),
      .rst_n_o      (src_rst_n)
  );

  tb_clock_reset u_dst_side (
      .half_period_i(dst_half),
      .clk_o        (dst_clk),
      .rst_n_o      (dst_rst_n)
  );

  // ===========================================================================
  // Source values
  // ===========================================================================

  // Values are unique and never zero, so the reset value stands apart
  task automatic new_value();
    count++;
    src_data = {16'(count), 32'($urandom)};
    history.push_back(src_data);
  endtask

  initial begin
    new_value();
    forever begin
      repeat ($urandom_range(1, 40)) @(posedge src_clk);
      #0.1;
      if (changing) new_value();
    end
  end

  // ===========================================================================
  // Destination checks
  // ===========================================================================

  // A reset may start and end between two edges
  always @(negedge dst_rst_n) dst_reset_seen = 1'b1;

  always @(posedge dst_clk) begin
    int found;
    if (dst_reset_seen) begin
      dst_prev = '0;
      dst_reset_seen = 1'b0;
    end
    if (dst_rst_n) begin
      if (dst_data != dst_prev) begin
        found = -1;
        if (!dst_update) fail("value changed without an update pulse");
        for (int idx = 0; idx < history.size(); idx++) begin
          if (history[idx] == dst_data) found = idx;
        end
        if (found < 0) begin
          fail($sformatf("shows %012x, which the source never held", dst_data));
        end else if (found <= last_index) begin
          fail($sformatf("shows %012x out of order", dst_data));
        end else begin
          last_index = found;
        end
        updates++;
      end else if (dst_update) begin
        fail("update pulse without a change");
      end
    end else if (dst_data != '0) begin
      fail("value not zero in reset");
    end
    dst_prev = dst_rst_n ? dst_data : '0;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic check_converged(string when);
    changing = 1'b0;
    #(SettleNs);
    if (dst_data != src_data) begin
      fail($sformatf("%s: shows %012x, source holds %012x", when, dst_data, src_data));
    end
    changing = 1'b1;
  endtask

  // Resets start released and assert at once, so that every flop sees an edge
  initial begin
    #0.5;
    u_src_side.assert_now();
    u_dst_side.assert_now();
    #0.5;
    fork
      u_src_side.pulse($urandom_range(1, 10));
      u_dst_side.pulse($urandom_range(1, 10));
    join
    #($urandom_range(1000, 4000));
    check_converged("after the first reset");

    for (int event_idx = 0; event_idx < NumEvents; event_idx++) begin
      case ($urandom_range(
          2
      ))
        0: u_src_side.pulse($urandom_range(0, 20));
        1: begin
          u_dst_side.pulse($urandom_range(0, 20));
          // The destination starts again from zero
          last_index = -1;
        end
        default: begin
          fork
            u_src_side.pulse($urandom_range(0, 20));
            u_dst_side.pulse($urandom_range(0, 20));
          join
          last_index = -1;
        end
      endcase
      #($urandom_range(500, 4000));
      if (event_idx % 4 == 3) check_converged($sformatf("after reset %0d", event_idx));
    end
    check_converged("at the end");

    $display("tb_cdc_snapshot: %0d source values, %0d updates seen", count, updates);
    if (updates < 100) fail($sformatf("only %0d updates", updates));
    end_test(errors, $sformatf("%0d errors", errors));
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    #(WatchdogNs);
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_cdc_snapshot watchdog");
  end

endmodule
