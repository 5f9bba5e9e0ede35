// =============================================================================
// tb_gate_start.sv: testbench of the first cycle start search
// =============================================================================

module tb_gate_start;

  import sl_pkg::*;
  import sl_gate_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NumRandom = 3000;
  localparam int unsigned DoneTimeoutCycles = 200;

  int unsigned               errors = 0;
  int unsigned               checks = 0;
  int unsigned               n_rem_zero = 0;
  int unsigned               n_rem_last = 0;
  int unsigned               n_base_ahead = 0;
  int unsigned               n_aborts = 0;
  int unsigned               latency_min = DoneTimeoutCycles;
  int unsigned               latency_max = 0;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      start = 1'b0;
  logic                      abort = 1'b0;
  logic        [TimeNsW-1:0] now = '0;
  logic        [TimeNsW-1:0] base = '0;
  logic        [ CycleW-1:0] cycle_time = MinCycleNs;
  logic                      done;
  logic        [TimeNsW-1:0] time_out;

  always #1.25 clk = ~clk;

  sl_gate_start u_dut (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .start_i(start),
      .abort_i(abort),
      .now_i  (now),
      .base_i (base),
      .cycle_i(cycle_time),
      .done_o (done),
      .time_o (time_out)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // First cycle start at or after the request time plus the lead
  function automatic longint unsigned first_start(
      longint unsigned request, longint unsigned base_ns, longint unsigned cycle_ns);
    longint unsigned target;
    longint unsigned rem;
    target = request + ChangeLeadNs;
    if (target < base_ns) return base_ns;
    rem = (target - base_ns) % cycle_ns;
    return (rem == 0) ? target : target + (cycle_ns - rem);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // One search, started on a falling edge with the inputs held until done
  task automatic run(longint unsigned request, longint unsigned base_ns, longint unsigned cycle_ns,
                     string label);
    longint unsigned expected;
    longint unsigned target;
    int unsigned     waited = 0;
    expected = first_start(request, base_ns, cycle_ns);
    target   = request + ChangeLeadNs;
    if (target < base_ns) n_base_ahead++;
    else if ((target - base_ns) % cycle_ns == 0) n_rem_zero++;
    else if ((target - base_ns) % cycle_ns == cycle_ns - 1) n_rem_last++;

    @(negedge clk);
    now = request;
    base = base_ns;
    cycle_time = CycleW'(cycle_ns);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    now   = '0;
    while (!done && waited < DoneTimeoutCycles) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!done) begin
      fail($sformatf("%s: no result after %0d cycles", label, waited));
      return;
    end
    if (waited < latency_min) latency_min = waited;
    if (waited > latency_max) latency_max = waited;
    if (time_out != expected) begin
      fail($sformatf(
           "%s: request %0d base %0d cycle %0d gave %0d, expected %0d",
           label,
           request,
           base_ns,
           cycle_ns,
           time_out,
           expected
           ));
    end
    @(negedge clk);
    if (done) fail($sformatf("%s: done held for more than one cycle", label));
  endtask

  // A search abandoned in its division, then one that must not see its state
  task automatic run_aborted(longint unsigned request, longint unsigned base_ns,
                             longint unsigned cycle_ns, int unsigned abort_after);
    @(negedge clk);
    now = request;
    base = base_ns;
    cycle_time = CycleW'(cycle_ns);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (abort_after) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    if (done) fail("done after an abort");
    n_aborts++;
  endtask

  // Target minus base of exactly k cycles plus an offset
  function automatic longint unsigned base_for(longint unsigned request, longint unsigned cycle_ns,
                                               longint unsigned k, longint unsigned offset);
    return request + ChangeLeadNs - (k * cycle_ns + offset);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  longint unsigned edge_cycles[] = '{
      MinCycleNs,
      MinCycleNs + 1,
      32'h0000_FFFF,
      32'h0001_0000,
      32'h0001_FFFF,
      32'h0012_3456,
      32'h3B9A_CA00,
      32'h7FFF_0000,
      32'h7FFF_FFFF,
      MaxCycleNs
  };

  initial begin
    longint unsigned request;
    longint unsigned cycle_ns;
    longint unsigned k;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Remainder of zero and of the cycle time less one, with few and with
    // many cycles since the base, up to a difference near 2^63
    foreach (edge_cycles[i]) begin
      cycle_ns = edge_cycles[i];
      request  = 64'd1_000_000_000;
      run(request, base_for(request, cycle_ns, 0, 0), cycle_ns, "base at target");
      run(request, base_for(request, cycle_ns, 1, 0), cycle_ns, "zero, one cycle");
      run(request, base_for(request, cycle_ns, 0, cycle_ns - 1), cycle_ns, "last, no cycle");
      run(request, base_for(request, cycle_ns, 1, cycle_ns - 1), cycle_ns, "last, one cycle");
      run(request, base_for(request, cycle_ns, 0, 1), cycle_ns, "one past base");
      request = 64'h7FFF_FFFF_0000_0000 + $urandom;
      k = (request / cycle_ns) - 1;
      run(request, base_for(request, cycle_ns, k, 0), cycle_ns, "zero, many cycles");
      run(request, base_for(request, cycle_ns, k - 1, cycle_ns - 1), cycle_ns, "last, many cycles");
      run(request, 0, cycle_ns, "base at zero");
      run(request, request + ChangeLeadNs + 1, cycle_ns, "base ahead");
      run(request, 64'hFFFF_FFFF_FFFF_FF00, cycle_ns, "base far ahead");
    end

    // Random cycle times and distances, each also on the two edges of its
    // remainder
    for (int iter = 0; iter < NumRandom; iter++) begin
      case ($urandom_range(
          3, 0
      ))
        0: cycle_ns = $urandom_range(32'h0001_0000, MinCycleNs);
        1: cycle_ns = MaxCycleNs - $urandom_range(32'h0001_0000, 0);
        default: cycle_ns = $urandom_range(MaxCycleNs, MinCycleNs);
      endcase
      request = {$urandom, $urandom} >> $urandom_range(63, 1);
      k = {$urandom, $urandom} % ((request + ChangeLeadNs) / cycle_ns + 1);
      case ($urandom_range(
          5, 0
      ))
        0: run(request, base_for(request, cycle_ns, k, 0), cycle_ns, "random zero");
        1: begin
          if (k > 0) k--;
          run(request, request + ChangeLeadNs - (k * cycle_ns + cycle_ns - 1), cycle_ns,
              "random last");
        end
        2:
        run(request, request + ChangeLeadNs + $urandom_range(100000, 1), cycle_ns, "random ahead");
        default:
        run(request, base_for(request, cycle_ns, k, 0) - $urandom_range(cycle_ns, 0), cycle_ns,
            "random");
      endcase
    end

    // Aborts at every point of the division, each followed by a full search
    for (int after = 0; after < 72; after += 3) begin
      cycle_ns = $urandom_range(MaxCycleNs, MinCycleNs);
      request  = {$urandom, $urandom} >> 2;
      run_aborted(request, request / 3, cycle_ns, after);
      run(request, base_for(request, cycle_ns, 5, cycle_ns - 1), cycle_ns, "after abort");
    end

    $display("gate start: %0d checks, %0d of remainder zero, %0d of the cycle less one", checks,
             n_rem_zero, n_rem_last);
    $display("gate start: %0d with the base ahead, %0d aborts, %0d to %0d cycles", n_base_ahead,
             n_aborts, latency_min, latency_max);
    if (n_rem_zero < 50) fail("too few searches with a remainder of zero");
    if (n_rem_last < 50) fail("too few searches with a remainder of the cycle less one");
    if (n_base_ahead < 50) fail("too few searches with the base ahead");
    end_test(errors, $sformatf("%0d of %0d checks failed", errors, checks));
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    #5_000_000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_gate_start watchdog");
  end

endmodule
