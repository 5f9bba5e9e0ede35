// =============================================================================
// tb_wd_rx_delay.sv: start-delimiter to delimiter count delay of a port
// =============================================================================

module tb_wd_rx_delay;

  import sl_pkg::*;

  localparam realtime CorePeriod = 2.5ns;
  localparam realtime PortPeriod = 6.4ns;
  localparam int unsigned Frames = 400;

  // Delay the watchdog allows from a start delimiter to its count in the
  // core, before it samples the counts. The simulated synchronizer never
  // takes the extra core cycle of a metastable first stage, and the
  // watchdog's engine time trails core time by at least that cycle, so the
  // measured delay must stay within the close delay.
  localparam realtime CloseDelay = 32ns;

  // ===========================================================================
  // Clocks and the port
  // ===========================================================================

  logic                            clk_core = 1'b0;
  logic                            clk_port = 1'b0;
  logic                            rst_core_n;
  logic                            rst_port_n;
  logic           [XgmiiDataW-1:0] rxd;
  logic           [ XgmiiCtlW-1:0] rxc;
  logic                            port_up;
  logic                            hdr_valid;
  sl_hdr_rec_t                     hdr;
  logic                            cell_valid;
  sl_rx_cell_t                     rx_cell;
  logic                            estop_in_valid;
  sl_estop_word_t                  estop_in;
  logic           [ FrameNumW-1:0] sfd_count;
  sl_port_cfg_t                    cfg;
  sl_tx_cell_t                     eg_cell         [NumClasses];

  initial begin
    #(1.37ns);
    forever #(CorePeriod / 2) clk_core = ~clk_core;
  end

  initial begin
    forever #(PortPeriod / 2) clk_port = ~clk_port;
  end

  assign cfg = '{
          max_frame_len: LenW'(MaxFrameDefault),
          estop_da: 48'h0180_C200_00FF,
          estop_enable: 1'b0
      };

  /* verilator lint_off PINCONNECTEMPTY */
  sl_port u_port (
      .clk_core_i       (clk_core),
      .rst_core_n_i     (rst_core_n),
      .cfg_i            (cfg),
      .port_up_o        (port_up),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .hdr_ready_i      (1'b1),
      .cell_valid_o     (cell_valid),
      .cell_o           (rx_cell),
      .cell_ready_i     (1'b1),
      .estop_in_valid_o (estop_in_valid),
      .estop_in_o       (estop_in),
      .estop_in_ready_i (1'b1),
      .eg_valid_i       ('0),
      .eg_cell_i        (eg_cell),
      .eg_ready_o       (),
      .eg_free_o        (),
      .estop_out_valid_i(1'b0),
      .estop_out_i      ('0),
      .estop_out_ready_o(),
      .estop_out_free_o (),
      .hold_i           (1'b0),
      .time_ctl_i       ('0),
      .time_locked_o    (),
      .sfd_count_o      (sfd_count),
      .clk_port_i       (clk_port),
      .rst_port_n_i     (rst_port_n),
      .xgmii_rxd_i      (rxd),
      .xgmii_rxc_i      (rxc),
      .xgmii_txd_o      (),
      .xgmii_txc_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Each frame's start delimiter time is the port edge that takes its word,
  // plus 0.8 ns a lane, as the receive MAC stamps it
  realtime sfd_time  [$];
  realtime hdr_time  [$];
  realtime worst;
  realtime best;
  realtime hdr_worst;
  realtime hdr_best;
  int      errors;

  task automatic idle(int words);
    repeat (words) begin
      @(posedge clk_port);
      rxd <= {XgmiiLanes{XgmiiIdle}};
      rxc <= '1;
    end
  endtask

  task automatic frame(bit lane4, int words);
    @(posedge clk_port);
    if (!lane4) begin
      rxd <= {SfdExpress, {6{PreambleByte}}, XgmiiStart};
      rxc <= 8'h01;
      // The word is taken at the next edge
      sfd_time.push_back($realtime + PortPeriod + 7 * 0.8ns);
      hdr_time.push_back($realtime + PortPeriod + 7 * 0.8ns);
    end else begin
      rxd <= {{3{PreambleByte}}, XgmiiStart, {4{XgmiiIdle}}};
      rxc <= 8'h1F;
      @(posedge clk_port);
      rxd <= {32'h0100_5E00, SfdExpress, {3{PreambleByte}}};
      rxc <= 8'h00;
      sfd_time.push_back($realtime + PortPeriod + 3 * 0.8ns);
      hdr_time.push_back($realtime + PortPeriod + 3 * 0.8ns);
    end
    repeat (words) begin
      @(posedge clk_port);
      rxd <= {$urandom, $urandom};
      rxc <= 8'h00;
    end
    @(posedge clk_port);
    rxd <= {{7{XgmiiIdle}}, XgmiiTerminate};
    rxc <= 8'hFF;
  endtask

  // The count is seen where the core samples it
  logic [FrameNumW-1:0] seen_q;

  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      if (sfd_count != seen_q) begin
        realtime delay;
        if (sfd_time.size() == 0) begin
          $error("delimiter count moved with no frame");
          errors++;
        end else begin
          delay = $realtime - sfd_time.pop_front();
          if (delay > worst) worst = delay;
          if (best == 0 || delay < best) best = delay;
        end
      end
      seen_q <= sfd_count;
    end
  end

  // Header records as the core's arbiter sees them
  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1 && hdr_valid === 1'b1) begin
      realtime delay;
      if (hdr_time.size() == 0) begin
        $error("header record with no frame");
        errors++;
      end else begin
        delay = $realtime - hdr_time.pop_front();
        if (delay > hdr_worst) hdr_worst = delay;
        if (hdr_best == 0 || delay < hdr_best) hdr_best = delay;
      end
    end
  end

  initial begin
    rxd        = {XgmiiLanes{XgmiiIdle}};
    rxc        = '1;
    rst_core_n = 1'b0;
    rst_port_n = 1'b0;
    seen_q     = '0;
    for (int c = 0; c < NumClasses; c++) eg_cell[c] = '0;
    #100ns;
    rst_core_n = 1'b1;
    rst_port_n = 1'b1;
    wait (port_up === 1'b1);
    idle(20);
    for (int i = 0; i < Frames; i++) begin
      frame(i[0], 8 + $urandom_range(8));
      idle(2 + $urandom_range(7));
    end
    idle(40);
    if (sfd_time.size() != 0) begin
      $error("%0d frames were not counted", sfd_time.size());
      errors++;
    end
    $display("start delimiter to its count in the core: %0.1f ns to %0.1f ns over %0d frames",
             best / 1ns, worst / 1ns, Frames);
    $display("start delimiter to its header record in the core: %0.1f ns to %0.1f ns",
             hdr_best / 1ns, hdr_worst / 1ns);
    if (hdr_time.size() != 0) begin
      $error("%0d frames gave no header record", hdr_time.size());
      errors++;
    end
    if (worst > CloseDelay) begin
      $error("the delay exceeds the close delay of %0.1f ns", CloseDelay / 1ns);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
