// =============================================================================
// tb_cdc_fifo.sv: testbench of the asynchronous FIFO
// =============================================================================

module tb_cdc_fifo #(
    parameter int unsigned Depth = 8
);

  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned CntW = $clog2(Depth) + 1;
  localparam int unsigned DataW = 32;

  // Edges of a side during which it may still see the other side connected
  // after that side's reset asserts: two synchronizer stages plus one for the
  // asynchronous arrival.
  localparam int unsigned DetectEdges = 3;

  localparam int unsigned NumEvents = 24;
  localparam int unsigned ReconnectLimitNs = 3000;
  localparam int unsigned WatchdogNs = 2_000_000;

  typedef logic [DataW-1:0] data_t;

  typedef struct {
    int unsigned seq;
    int unsigned epoch;
    bit          doomed;
  } item_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                   wr_clk;
  logic                   rd_clk;
  logic                   wr_rst_n;
  logic                   rd_rst_n;
  logic                   wr_valid;
  data_t                  wr_data;
  logic                   wr_ready;
  logic        [CntW-1:0] wr_free;
  logic                   wr_connected;
  logic                   rd_valid;
  data_t                  rd_data;
  logic                   rd_ready;
  logic        [CntW-1:0] rd_count;
  logic                   rd_connected;

  realtime                wr_half;
  realtime                rd_half;
  int unsigned            errors = 0;
  int unsigned            reads = 0;
  int unsigned            writes = 0;

  // Scoreboard state
  item_t                  accepted                  [$];
  int unsigned            next_seq = 1;
  int unsigned            epoch = 0;
  bit                     in_event = 1'b0;
  bit                     wr_seen_event = 1'b0;
  int unsigned            wr_edges_since_rd_rst = 0;
  int unsigned            rd_edges_since_wr_rst = 0;
  int unsigned            rd_edges_since_event = 0;
  int unsigned            wr_edges_since_event = 0;
  int unsigned            wr_prob = 50;
  int unsigned            rd_prob = 50;
  bit                     traffic_on = 1'b1;
  bit                     wr_prev_rst_n = 1'b0;
  bit                     rd_prev_rst_n = 1'b0;
  bit                     wr_prev_connected = 1'b0;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sl_cdc_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) dut (
      .wr_clk_i      (wr_clk),
      .wr_rst_n_i    (wr_rst_n),
      .wr_valid_i    (wr_valid),
      .wr_data_i     (wr_data),
      .wr_ready_o    (wr_ready),
      .wr_free_o     (wr_free),
      .wr_connected_o(wr_connected),
      .rd_clk_i      (rd_clk),
      .rd_rst_n_i    (rd_rst_n),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_ready_i    (rd_ready),
      .rd_count_o    (rd_count),
      .rd_connected_o(rd_connected)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%0t: %s", $realtime, msg);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Occupancy the testbench knows for certain: live items of the current epoch
  function automatic int unsigned live_items();
    int unsigned count = 0;
    foreach (accepted[idx]) begin
      if (!accepted[idx].doomed && accepted[idx].epoch == epoch) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  initial begin
    int unsigned wr_period_ps;
    int unsigned rd_period_ps;
    if (!$value$plusargs("wr_period_ps=%d", wr_period_ps)) wr_period_ps = 2500;
    if (!$value$plusargs("rd_period_ps=%d", rd_period_ps)) rd_period_ps = 6400;
    // Offset of a few ppm up to a few hundred ppm on each clock
    wr_half = (wr_period_ps + $urandom_range(3)) / 2000.0;
    rd_half = (rd_period_ps + $urandom_range(3)) / 2000.0;
    $display("tb_cdc_fifo: depth %0d, write half period %0.3f ns, read half period %0.3f ns",
             Depth, wr_half, rd_half);
  end

  tb_clock_reset u_wr_side (
      .half_period_i(wr_half),
      .clk_o        (wr_clk),
      .rst_n_o      (wr_rst_n)
  );

  tb_clock_reset u_rd_side (
      .half_period_i(rd_half),
      .clk_o        (rd_clk),
      .rst_n_o      (rd_rst_n)
  );

  // ===========================================================================
  // Writer
  // ===========================================================================

  // The writer offers a new item whenever it feels like it and keeps it until
  // taken. It offers one in the first cycle after its own reset ends.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
      wr_data  <= '0;
    end else begin
      // Counts are checked before this edge's transfer enters the model
      if (wr_connected && rd_connected && !in_event) begin
        if (int'(wr_free) > int'(Depth) - int'(live_items())) begin
          fail($sformatf("free count %0d overstates, %0d items held", wr_free, live_items()));
        end
      end
      if (wr_valid && wr_ready) begin
        accepted.push_back('{seq: wr_data, epoch: epoch, doomed: in_event && !wr_seen_event});
        writes++;
        if (in_event && wr_edges_since_rd_rst > DetectEdges && !rd_rst_n) begin
          fail("write accepted while the read side is in reset");
        end
      end
      if (!wr_prev_rst_n || (traffic_on && (!wr_valid || wr_ready) && chance(wr_prob))) begin
        wr_valid <= 1'b1;
        wr_data  <= next_seq;
        next_seq++;
      end else if (wr_valid && wr_ready) begin
        wr_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reader
  // ===========================================================================

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ready <= 1'b0;
    end else begin
      if (wr_connected && rd_connected && !in_event) begin
        if (int'(rd_count) > int'(live_items())) begin
          fail($sformatf("count %0d overstates, %0d items held", rd_count, live_items()));
        end
      end
      if (rd_valid && rd_ready) begin
        check_read(rd_data);
      end
      rd_ready <= !rd_prev_rst_n || chance(rd_prob);
    end
  end

  task automatic check_read(data_t value);
    int found = -1;
    reads++;
    foreach (accepted[idx]) begin
      if (accepted[idx].seq == value) begin
        found = idx;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("read %0d was never written or was read before", value));
      return;
    end
    for (int idx = 0; idx < found; idx++) begin
      if (accepted[idx].epoch >= accepted[found].epoch && !accepted[idx].doomed) begin
        fail($sformatf(
             "item %0d lost before %0d without a reset between them", accepted[idx].seq, value));
      end
    end
    if (accepted[found].doomed) begin
      fail($sformatf("read %0d, which was written while a reset was being seen", value));
    end
    if (accepted[found].epoch != epoch && rd_edges_since_event > DetectEdges) begin
      fail($sformatf("read %0d from before a reset after the reset was seen", value));
    end
    if (!wr_rst_n && rd_edges_since_wr_rst > DetectEdges) begin
      fail("read taken while the write side is in reset");
    end
    repeat (found + 1) void'(accepted.pop_front());
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge wr_clk) begin
    wr_edges_since_rd_rst <= rd_rst_n ? 0 : wr_edges_since_rd_rst + 1;
    wr_prev_rst_n <= wr_rst_n;
    // Writes after the write side has dropped its connection belong to the new
    // epoch. A side still about to connect when the other side's reset asserts
    // can connect for a few edges, so being unconnected counts as having seen
    // the event only after those edges.
    wr_edges_since_event <= wr_edges_since_event + 1;
    if (in_event && (!wr_rst_n || (wr_prev_connected && !wr_connected) ||
                     (!wr_connected && wr_edges_since_event > DetectEdges))) begin
      wr_seen_event <= 1'b1;
    end
    wr_prev_connected <= wr_connected;
    if (wr_rst_n) begin
      if (!rd_rst_n && wr_edges_since_rd_rst > DetectEdges) begin
        if (wr_connected || wr_ready || wr_free != 0) begin
          fail("write side still connected while the read side is in reset");
        end
      end
      if (wr_connected && !wr_prev_connected && wr_free != CntW'(Depth)) begin
        fail($sformatf("write side reconnected with %0d free slots", wr_free));
      end
    end
  end

  always @(posedge rd_clk) begin
    rd_edges_since_wr_rst <= wr_rst_n ? 0 : rd_edges_since_wr_rst + 1;
    rd_edges_since_event <= rd_edges_since_event + 1;
    rd_prev_rst_n <= rd_rst_n;
    if (rd_rst_n) begin
      if (!wr_rst_n && rd_edges_since_wr_rst > DetectEdges) begin
        if (rd_connected || rd_valid || rd_count != 0) begin
          fail("read side still connected while the write side is in reset");
        end
      end
    end
  end

  task automatic start_event();
    epoch++;
    in_event = 1'b1;
    wr_seen_event = 1'b0;
    wr_edges_since_event = 0;
    rd_edges_since_event = 0;
  endtask

  task automatic wait_connected();
    realtime start;
    start = $realtime;
    while (!(wr_connected && rd_connected)) begin
      #1;
      if ($realtime - start > ReconnectLimitNs) begin
        fail("no reconnection after the resets ended");
        return;
      end
    end
    in_event = 1'b0;
  endtask

  task automatic run_traffic(int unsigned ns);
    realtime start;
    start = $realtime;
    while ($realtime - start < ns) begin
      wr_prob = $urandom_range(100);
      rd_prob = $urandom_range(100);
      #($urandom_range(50, 400));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Resets start released and assert at once, so that every flop sees an edge
  initial begin
    int unsigned kind;
    #0.5;
    u_wr_side.assert_now();
    u_rd_side.assert_now();
    #0.5;
    // Both sides leave reset in either order
    fork
      u_wr_side.release_after($urandom_range(2, 20));
      u_rd_side.release_after($urandom_range(2, 20));
    join
    wait_connected();
    run_traffic(2000);

    for (int unsigned event_idx = 0; event_idx < NumEvents; event_idx++) begin
      kind = $urandom_range(4);
      case (kind)
        0: begin
          u_wr_side.assert_in_cycle();
          start_event();
          u_wr_side.release_after($urandom_range(0, 30));
        end
        1: begin
          u_rd_side.assert_in_cycle();
          start_event();
          u_rd_side.release_after($urandom_range(0, 30));
        end
        2: begin
          // Overlapping resets
          fork
            begin
              u_wr_side.assert_in_cycle();
              start_event();
              u_wr_side.release_after($urandom_range(0, 30));
            end
            begin
              #($urandom_range(0, 40));
              u_rd_side.assert_in_cycle();
              start_event();
              u_rd_side.release_after($urandom_range(0, 30));
            end
          join
        end
        3: begin
          // Shortest pulse on the write side, released at the next edge
          u_wr_side.assert_in_cycle();
          start_event();
          @(posedge wr_clk);
          #0.05 u_wr_side.release_now();
        end
        default: begin
          u_rd_side.assert_in_cycle();
          start_event();
          @(posedge rd_clk);
          #0.05 u_rd_side.release_now();
        end
      endcase
      wait_connected();
      run_traffic($urandom_range(300, 3000));
    end

    // Drain
    traffic_on = 1'b0;
    wait (!wr_valid);
    rd_prob = 100;
    #2000;
    if (live_items() != 0) fail($sformatf("%0d items never arrived", live_items()));
    if (reads < 1000) fail($sformatf("only %0d items read", reads));

    $display("tb_cdc_fifo: %0d writes, %0d reads, %0d resets", writes, reads, NumEvents);
    end_test(errors, $sformatf("%0d errors", errors));
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    #(WatchdogNs);
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_cdc_fifo watchdog");
  end

endmodule
