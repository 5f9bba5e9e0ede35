// =============================================================================
// tb_clock_reset.sv: clock and reset of one crossing side
// =============================================================================

module tb_clock_reset (
    input var realtime half_period_i,
    output logic    clk_o = 1'b0,
    // Starts released, so that its first assertion is an edge
    output logic    rst_n_o = 1'b1
);

  // ===========================================================================
  // Clock
  // ===========================================================================

  // The clock starts at a random phase, after the testbench has set the half
  // period at time zero
  initial begin
    #0.001;
    #($urandom_range(1000) / 100.0);
    forever #(half_period_i) clk_o = ~clk_o;
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic assert_now();
    rst_n_o = 1'b0;
  endtask

  task automatic release_now();
    rst_n_o = 1'b1;
  endtask

  // Asserts at a random point of the cycle after the next rising edge
  task automatic assert_in_cycle();
    @(posedge clk_o);
    #(half_period_i * ($urandom_range(20, 80) / 50.0));
    rst_n_o = 1'b0;
  endtask

  // Release as a reset synchronizer would, just after an edge of its own clock
  // and never before the reset has covered one edge
  task automatic release_after(int unsigned cycles);
    repeat (cycles + 1) @(posedge clk_o);
    @(negedge clk_o);
    rst_n_o = 1'b1;
  endtask

  task automatic pulse(int unsigned cycles);
    assert_in_cycle();
    release_after(cycles);
  endtask

endmodule
