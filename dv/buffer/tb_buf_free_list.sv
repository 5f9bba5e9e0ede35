// =============================================================================
// tb_buf_free_list.sv: free list testbench at full return rate
// =============================================================================

module tb_buf_free_list;

  import sl_pkg::*;
  import sl_buf_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   alloc_valid;
  logic [      CellW-1:0] alloc_cell;
  logic                   alloc_take;
  logic [NumRetLanes-1:0] ret_valid;
  logic [      CellW-1:0] ret_cell    [NumRetLanes];
  logic [   CellCntW-1:0] free_count;
  logic                   free_empty;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  sl_buf_free_list dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .alloc_valid_o(alloc_valid),
      .alloc_cell_o (alloc_cell),
      .alloc_take_i (alloc_take),
      .ret_valid_i  (ret_valid),
      .ret_cell_i   (ret_cell),
      .free_count_o (free_count),
      .free_empty_o (free_empty)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  int     held        [       $];
  bit     is_held     [NumCells];
  longint cycle;
  int     errors;
  string  first_error;
  longint misses;

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $error("[%0d] %s", cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int take_random();
    int i;
    int c;
    i = int'($urandom_range(held.size() - 1));
    c = held[i];
    held[i] = held[held.size()-1];
    void'(held.pop_back());
    is_held[c] = 1'b0;
    return c;
  endfunction

  // One cycle: up to two returns and an optional allocation. The allocation
  // is counted as missed when it was wanted and the list offered nothing.
  task automatic step(int n_ret, bit want_alloc);
    @(negedge clk);
    if (free_count != CellCntW'(NumCells - held.size())) begin
      fail($sformatf("free count %0d, model %0d", free_count, NumCells - held.size()));
    end
    if (free_empty != (held.size() == NumCells)) begin
      fail($sformatf("empty flag %0b with %0d cells held", free_empty, held.size()));
    end
    ret_valid  <= '0;
    alloc_take <= 1'b0;
    for (int l = 0; l < NumRetLanes; l++) begin
      if (l < n_ret && held.size() > 0) begin
        ret_valid[l] <= 1'b1;
        ret_cell[l]  <= CellW'(take_random());
      end
    end
    if (want_alloc) begin
      if (alloc_valid) begin
        int c;
        c = int'(alloc_cell);
        alloc_take <= 1'b1;
        if (is_held[c]) fail($sformatf("cell %0d handed out while held", c));
        is_held[c] = 1'b1;
        held.push_back(c);
      end else begin
        misses++;
      end
    end
    @(posedge clk);
    cycle++;
    if (cycle > 200000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    bit seen [NumCells];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    misses = 0;
    foreach (is_held[c]) is_held[c] = 1'b0;
    rst_n = 1'b0;
    alloc_take = 1'b0;
    ret_valid = '0;
    ret_cell[0] = '0;
    ret_cell[1] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < 3; round++) begin
      // fill: allocations only, down to a few free cells
      while (held.size() < NumCells - 16) step(0, 1'b1);
      if (misses != 0)
        fail($sformatf("round %0d: %0d allocations missed while filling", round, misses));

      // two returns and one allocation every cycle
      misses = 0;
      while (held.size() >= 2) step(2, 1'b1);
      if (misses != 0)
        fail($sformatf("round %0d: %0d allocations missed at full return rate", round, misses));
      misses = 0;
    end

    // random mix
    for (int i = 0; i < 20000; i++) begin
      step(int'($urandom_range(2)), 1'($urandom_range(1)));
    end

    // give everything back, then take every cell exactly once
    while (held.size() > 0) step(2, 1'b0);
    repeat (8) step(0, 1'b0);
    foreach (seen[c]) seen[c] = 1'b0;
    misses = 0;
    while (held.size() < NumCells && misses < 64) step(0, 1'b1);
    foreach (held[i]) begin
      if (seen[held[i]]) fail($sformatf("cell %0d handed out twice", held[i]));
      seen[held[i]] = 1'b1;
    end
    if (held.size() != NumCells) fail($sformatf("only %0d cells could be taken", held.size()));
    while (held.size() > 0) step(2, 1'b0);
    repeat (8) step(0, 1'b0);
    if (free_count != CellCntW'(NumCells)) fail($sformatf("free count %0d at the end", free_count));

    $display("cycles %0d", cycle);
    end_test(errors, first_error);
  end

endmodule
