// =============================================================================
// tb_port.sv: port wrapper testbench, frame counts into the core
// =============================================================================

module tb_port;

  import sl_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real CoreHalf = 1.25;
  localparam real PortHalf = 3.2;
  localparam longint MaxCoreCycles = 8_000_000;
  localparam int unsigned StarveCycles = 160;
  localparam int unsigned ResetRounds = 80;
  localparam int unsigned StarveRounds = 40;
  localparam int unsigned RxFrames = 40;

  // A frame whose Terminate is on the line this long before the port's reset
  // is counted as sent (specification, section 6.4)
  localparam real SentWindowNs = 10.0;
  localparam real SentLatencyNs = 20.0;

  // A frame whose Terminate is received this long before the port's reset is
  // counted in the core (specification, section 6.4)
  localparam real RxWindowNs = 80.0;
  localparam int unsigned RxRounds = 300;

  // ===========================================================================
  // Clocks, resets and design
  // ===========================================================================

  logic clk_core = 1'b0;
  logic clk_port = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_port_n = 1'b0;

  always #(CoreHalf) clk_core = ~clk_core;

  initial begin
    real phase;
    phase = real'($urandom_range(0, 6399)) / 1000.0;
    #(phase);
    forever #(PortHalf) clk_port = ~clk_port;
  end

  sl_port_cfg_t                    cfg;
  logic                            port_up;
  logic                            hdr_valid;
  sl_hdr_rec_t                     hdr;
  logic                            hdr_ready;
  logic                            cell_valid;
  sl_rx_cell_t                     rx_cell;
  logic                            cell_ready;
  logic                            estop_in_valid;
  sl_estop_word_t                  estop_in;
  logic           [NumClasses-1:0] eg_valid;
  sl_tx_cell_t                     eg_cell         [NumClasses];
  logic           [NumClasses-1:0] eg_ready;
  logic           [  FifoCntW-1:0] eg_free         [NumClasses];
  logic                            estop_out_ready;
  logic           [  FifoCntW-1:0] estop_out_free;
  logic                            time_locked;
  logic           [ FrameNumW-1:0] sfd_count;
  logic                            underrun;
  logic           [NumClasses-1:0] tx_want;
  logic           [   TxSentW-1:0] tx_sent_frames;
  logic           [        LenW:0] tx_sent_bytes;
  logic           [   TxLostW-1:0] tx_lost;
  logic                            rx_refused;
  logic                            rx_lost;
  logic           [XgmiiDataW-1:0] rxd;
  logic           [ XgmiiCtlW-1:0] rxc;
  logic           [XgmiiDataW-1:0] txd;
  logic           [ XgmiiCtlW-1:0] txc;

  assign cfg.max_frame_len = LenW'(MaxFrameDefault);
  assign cfg.estop_da      = '0;
  assign cfg.estop_enable  = 1'b0;
  assign hdr_ready         = 1'b1;

  sl_port dut (
      .clk_core_i       (clk_core),
      .rst_core_n_i     (rst_core_n),
      .cfg_i            (cfg),
      .port_up_o        (port_up),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .hdr_ready_i      (hdr_ready),
      .cell_valid_o     (cell_valid),
      .cell_o           (rx_cell),
      .cell_ready_i     (cell_ready),
      .estop_in_valid_o (estop_in_valid),
      .estop_in_o       (estop_in),
      .estop_in_ready_i (1'b1),
      .eg_valid_i       (eg_valid),
      .eg_cell_i        (eg_cell),
      .eg_ready_o       (eg_ready),
      .eg_free_o        (eg_free),
      .estop_out_valid_i(1'b0),
      .estop_out_i      ('0),
      .estop_out_ready_o(estop_out_ready),
      .estop_out_free_o (estop_out_free),
      .hold_i           (1'b0),
      .time_ctl_i       ('0),
      .time_locked_o    (time_locked),
      .sfd_count_o      (sfd_count),
      .underrun_o       (underrun),
      .tx_want_o        (tx_want),
      .tx_sent_frames_o (tx_sent_frames),
      .tx_sent_bytes_o  (tx_sent_bytes),
      .tx_lost_o        (tx_lost),
      .rx_refused_o     (rx_refused),
      .rx_lost_o        (rx_lost),
      .clk_port_i       (clk_port),
      .rst_port_n_i     (rst_port_n),
      .xgmii_rxd_i      (rxd),
      .xgmii_rxc_i      (rxc),
      .xgmii_txd_o      (txd),
      .xgmii_txc_o      (txc)
  );

  // ===========================================================================
  // Failures
  // ===========================================================================

  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR at %0t: %s", $realtime, msg);
  endfunction

  // ===========================================================================
  // Receive crossing reader, core side
  // ===========================================================================

  // The reader takes cells as the buffer writer does: while its registered
  // copy of the port state is up it stores them, one frame from each first
  // cell of a class, and while that copy is down it discards them. A frame it
  // has begun to store counts in the core whatever becomes of the rest.
  bit     ready_want = 1'b1;
  bit     ready_random = 1'b0;
  bit     reader_up = 1'b0;
  bit     reader_start        [NumClasses] = '{default: 1'b1};
  longint rx_taken_acc = 0;
  longint rx_lost_acc = 0;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (reader_up && cell_valid && cell_ready) begin
        if (reader_start[rx_cell.preemptable]) rx_taken_acc++;
        reader_start[rx_cell.preemptable] = rx_cell.last;
      end
      rx_lost_acc += longint'(rx_lost);
      if (rx_lost && port_up) fail("a frame reported lost in the crossing while the port is up");
    end
    if (!reader_up) reader_start = '{default: 1'b1};
    reader_up = port_up;
    cell_ready <= !port_up || (ready_want && (!ready_random || $urandom_range(0, 1) == 1));
  end

  // ===========================================================================
  // Egress driver, core side
  // ===========================================================================

  typedef struct {
    int len;
    int cells;
    int cls;
    bit starve;
  } frame_t;

  frame_t todo              [$];
  frame_t handed            [$];
  frame_t cur;
  bit     cur_active = 1'b0;
  int     cur_cell = 0;
  int     pause = 0;
  int     starved = 0;
  longint core_cycles = 0;

  function automatic sl_tx_cell_t make_cell(frame_t f, int idx);
    sl_tx_cell_t c;
    c         = '0;
    c.data    = {(CellBits / 32) {$urandom()}};
    c.first   = (idx == 0);
    c.last    = (idx == f.cells - 1);
    c.nbytes  = c.last ? CellByteW'(f.len - CellBytes * (f.cells - 1)) : CellByteW'(CellBytes);
    c.aborted = 1'b0;
    if (c.first) c.meta.len = LenW'(f.len);
    return c;
  endfunction

  always @(posedge clk_core) begin
    core_cycles++;
    if (cur_active && eg_valid[cur.cls] && eg_ready[cur.cls]) begin
      if (cur_cell == cur.cells - 1) begin
        handed.push_back(cur);
        cur_active = 1'b0;
      end else begin
        cur_cell++;
        if (cur.starve && cur_cell == 2) begin
          pause = StarveCycles;
          starved++;
        end
      end
    end
    if (pause > 0) pause--;

    // A frame cut by the port going down is abandoned, as the reader does
    if (!port_up) cur_active = 1'b0;
    if (!cur_active && port_up && todo.size() != 0) begin
      cur        = todo.pop_front();
      cur_active = 1'b1;
      cur_cell   = 0;
    end

    eg_valid <= '0;
    for (int c = 0; c < NumClasses; c++) eg_cell[c] <= '0;
    if (cur_active && port_up && pause == 0) begin
      eg_valid[cur.cls] <= 1'b1;
      eg_cell[cur.cls]  <= make_cell(cur, cur_cell);
    end
  end

  bit epoch_starve = 1'b0;

  function automatic void add_frames(int n, int cls, bit starve);
    if (starve) epoch_starve = 1'b1;
    for (int i = 0; i < n; i++) begin
      frame_t f;
      f.len    = starve ? $urandom_range(100, 600) : $urandom_range(60, 400);
      f.cells  = (f.len + CellBytes - 1) / CellBytes;
      f.cls    = cls;
      f.starve = starve;
      todo.push_back(f);
    end
  endfunction

  // ===========================================================================
  // Counts taken in the core
  // ===========================================================================

  longint  sent_acc = 0;
  longint  bytes_acc = 0;
  longint  lost_acc = 0;
  longint  underrun_acc = 0;
  longint  refused_acc = 0;
  longint  hdr_acc = 0;

  // Time from a Terminate on the line to the core edge that counts the frame,
  // measured while no frame is lost
  bit      measure_latency = 1'b0;
  realtime latency_terms          [$];
  real     max_latency = 0.0;

  always @(posedge clk_core) begin
    if (measure_latency) begin
      for (int i = 0; i < int'(tx_sent_frames); i++) begin
        if (latency_terms.size() == 0) begin
          fail("a frame counted as sent before its Terminate");
        end else begin
          realtime taken;
          taken = latency_terms.pop_front();
          if ($realtime - taken > max_latency) max_latency = $realtime - taken;
        end
      end
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      sent_acc += longint'(tx_sent_frames);
      bytes_acc += longint'(tx_sent_bytes);
      lost_acc += longint'(tx_lost);
      underrun_acc += longint'(underrun);
      refused_acc += longint'(rx_refused);
      hdr_acc += longint'(hdr_valid && hdr_ready);
    end
  end

  // ===========================================================================
  // Transmit line monitor
  // ===========================================================================

  realtime term_times[$];

  function automatic bit has_terminate(logic [XgmiiDataW-1:0] data, logic [XgmiiCtlW-1:0] ctl);
    for (int l = 0; l < XgmiiLanes; l++) begin
      if (ctl[l] && data[8*l+:8] == XgmiiTerminate) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The output register takes its value at the edge, so the Terminate is on
  // the line from the edge itself
  always @(posedge clk_port) begin
    realtime edge_time;
    edge_time = $realtime;
    #0.01;
    if (has_terminate(txd, txc)) begin
      term_times.push_back(edge_time);
      if (measure_latency) latency_terms.push_back(edge_time);
    end
  end

  // ===========================================================================
  // Receive line driver
  // ===========================================================================

  localparam logic [XgmiiDataW-1:0] IdleWord = {XgmiiLanes{XgmiiIdle}};
  localparam logic [XgmiiDataW-1:0] StartWord = {SfdExpress, {6{PreambleByte}}, XgmiiStart};

  initial begin
    rxd = IdleWord;
    rxc = '1;
  end

  // Frames of whole words with a made-up FCS, which the crossing counts like
  // any other frame
  task automatic send_rx_frame(int words);
    send_rx_frame_cut(words, 0.0);
    @(posedge clk_port);
    rxd <= IdleWord;
    rxc <= '1;
  endtask

  // The same frame, returning a given time after its Terminate is on the line
  task automatic send_rx_frame_cut(int words, real after_ns);
    @(posedge clk_port);
    rxd <= StartWord;
    rxc <= 8'h01;
    for (int w = 0; w < words; w++) begin
      @(posedge clk_port);
      rxd <= {$urandom(), $urandom()};
      rxc <= '0;
    end
    @(posedge clk_port);
    rxd <= {{7{XgmiiIdle}}, XgmiiTerminate};
    rxc <= '1;
    @(posedge clk_port);
    rxd <= IdleWord;
    rxc <= '1;
    #(after_ns);
  endtask

  // Frames of a receive round as the port samples them: the edge that takes
  // the Start and the edge that takes the Terminate, if one was sent
  typedef struct {
    realtime start;
    realtime term;
    bit      ended;
  } rx_wire_t;

  rx_wire_t rx_wire[$];

  // An express frame or a preemptable frame of one start fragment, left open
  // on its last data word unless it ends. An ending frame returns at the edge
  // that samples its Terminate.
  task automatic send_rx_wire(int words, bit preemptable, bit ends);
    rx_wire_t w;
    @(posedge clk_port);
    rxd <= preemptable ? {SmdStart[$urandom_range(
        0, 3
    )], {6{PreambleByte}}, XgmiiStart} : StartWord;
    rxc <= 8'h01;
    w.start = $realtime + 2.0 * PortHalf;
    w.term  = 0.0;
    w.ended = 1'b0;
    for (int i = 0; i < words; i++) begin
      @(posedge clk_port);
      rxd <= {$urandom(), $urandom()};
      rxc <= '0;
    end
    if (ends) begin
      @(posedge clk_port);
      rxd <= {{7{XgmiiIdle}}, XgmiiTerminate};
      rxc <= '1;
      @(posedge clk_port);
      rxd <= IdleWord;
      rxc <= '1;
      w.term  = $realtime;
      w.ended = 1'b1;
    end
    rx_wire.push_back(w);
  endtask

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  int     window_frames = 0;
  int     window_sent = 0;
  real    min_lead_sent = 1.0e9;
  real    max_lead_lost = -1.0;

  longint sent_base = 0;
  longint bytes_base = 0;
  longint lost_base = 0;
  longint underrun_base = 0;

  task automatic wait_core(int n);
    repeat (n) @(posedge clk_core);
  endtask

  task automatic wait_up();
    int waited = 0;
    while (!port_up && waited < 10_000) begin
      @(posedge clk_core);
      waited++;
    end
    if (!port_up) fail("port does not come up");
    wait_core(20);
  endtask

  task automatic wait_drain();
    int waited = 0;
    while ((todo.size() != 0 || cur_active) && waited < 200_000) begin
      @(posedge clk_core);
      waited++;
    end
    wait_core(400);
  endtask

  // Checks one stretch of traffic and starts the next. With a reset at R,
  // frames whose Terminate came at R - 10 ns or earlier must be counted as
  // sent, frames without a Terminate before R as lost, and those between
  // either way. Without a reset every frame handed over must be sent.
  task automatic close_epoch(string what, bit was_reset, realtime reset_at, int max_underruns);
    longint sent;
    longint lost;
    longint bytes;
    longint early;
    longint late;
    longint want_bytes;
    longint events;
    sent   = sent_acc - sent_base;
    lost   = lost_acc - lost_base;
    bytes  = bytes_acc - bytes_base;
    events = underrun_acc - underrun_base;
    early  = 0;
    late   = 0;
    foreach (term_times[i]) begin
      if (!was_reset || term_times[i] <= reset_at - SentWindowNs) early++;
      else if (term_times[i] < reset_at) late++;
    end

    // Where the window was decided, for the report
    if (!epoch_starve && late == 1) begin
      real lead;
      lead = reset_at - term_times[term_times.size()-1];
      window_frames++;
      if (sent == early + 1) begin
        window_sent++;
        if (lead < min_lead_sent) min_lead_sent = lead;
      end else if (lead > max_lead_lost) begin
        max_lead_lost = lead;
      end
    end
    if (epoch_starve) begin
      // A frame cut short counts when its last cell is discarded, which the
      // line does not show, so only the balance is checked
      if (sent + lost != handed.size())
        fail($sformatf(
             "%s: %0d sent and %0d lost for %0d frames handed over", what, sent, lost, handed.size()
             ));
    end else begin
      if (sent < early || sent > early + late)
        fail($sformatf(
             "%s: %0d frames sent, %0d Terminates before the window and %0d in it",
             what,
             sent,
             early,
             late
             ));
      if (sent + lost != handed.size())
        fail($sformatf(
             "%s: %0d sent and %0d lost for %0d frames handed over", what, sent, lost, handed.size()
             ));
      want_bytes = 0;
      for (int i = 0; i < sent && i < handed.size(); i++) want_bytes += handed[i].len;
      if (bytes != want_bytes)
        fail($sformatf("%s: %0d bytes sent, the frames counted hold %0d", what, bytes, want_bytes));
    end
    if (!was_reset && lost != 0) fail($sformatf("%s: %0d frames lost without a reset", what, lost));
    if (refused_acc != 0)
      fail($sformatf("%s: %0d frames refused with no frame received", what, refused_acc));
    if (events > max_underruns)
      fail($sformatf(
           "%s: %0d underrun events for at most %0d underruns", what, events, max_underruns));
    sent_base     = sent_acc;
    lost_base     = lost_acc;
    bytes_base    = bytes_acc;
    underrun_base = underrun_acc;
    handed.delete();
    term_times.delete();
    epoch_starve = 1'b0;
  endtask

  task automatic port_reset(output realtime reset_at);
    todo.delete();
    reset_at   = $realtime;
    rst_port_n = 1'b0;
    #(real'($urandom_range(5, 200)));
    rst_port_n = 1'b1;
    wait_up();
  endtask

  // Express or preemptable traffic, one class at a time, so that no frame is
  // split and every Terminate ends a frame
  task automatic test_reset_rounds();
    realtime reset_at;
    int early_resets = 0;
    for (int round = 0; round < ResetRounds; round++) begin
      int cls;
      cls = $urandom_range(0, NumClasses - 1);
      add_frames($urandom_range(2, 12), cls, 1'b0);
      if ($urandom_range(0, 3) == 0) begin
        wait_core($urandom_range(0, 600));
      end else begin
        // Reset a few ns after a Terminate, across the counting window
        int seen;
        int waited = 0;
        seen = term_times.size();
        while (term_times.size() == seen && waited < 20_000) begin
          #0.1;
          waited++;
        end
        #(real'($urandom_range(0, 16_000)) / 1000.0);
        early_resets++;
      end
      port_reset(reset_at);
      close_epoch($sformatf("reset round %0d", round), 1'b1, reset_at, 0);
    end
    $display("reset rounds %0d, %0d of them just after a Terminate", ResetRounds, early_resets);
    $display("window: %0d frames ended within %0.1f ns of a reset, %0d counted as sent",
             window_frames, SentWindowNs, window_sent);
    $display("window: shortest lead counted as sent %0.3f ns, longest counted as lost %0.3f ns",
             min_lead_sent, max_lead_lost);
    if (window_frames == 0) fail("no frame ended inside the window");
  endtask

  task automatic test_underruns();
    realtime reset_at;
    int starved_before;

    // Every underrun is reported once while the port stays up
    starved_before = starved;
    add_frames(12, $urandom_range(0, NumClasses - 1), 1'b1);
    wait_drain();
    close_epoch("underruns", 1'b0, 0, starved - starved_before);
    if (underrun_acc - underrun_base + (starved - starved_before) == 0) fail("no underrun made");

    // A reset near an underrun never reports one of its own
    for (int round = 0; round < StarveRounds; round++) begin
      starved_before = starved;
      add_frames(1, $urandom_range(0, NumClasses - 1), 1'b1);
      wait_core($urandom_range(20, 400));
      port_reset(reset_at);
      close_epoch($sformatf("underrun reset %0d", round), 1'b1, reset_at, starved - starved_before);
    end
  endtask

  // A frame that finds the cell crossing full is refused and counted once
  task automatic test_refused();
    longint hdr_before;
    longint refused_before;
    hdr_before     = hdr_acc;
    refused_before = refused_acc;
    ready_want     = 1'b0;
    for (int i = 0; i < RxFrames; i++) send_rx_frame($urandom_range(8, 16));
    wait_core(400);
    if ((hdr_acc - hdr_before) + (refused_acc - refused_before) != RxFrames)
      fail($sformatf(
           "%0d frames received, %0d taken and %0d refused",
           RxFrames,
           hdr_acc - hdr_before,
           refused_acc - refused_before
           ));
    if (refused_acc == refused_before) fail("no frame refused");
    $display("receive: %0d frames taken, %0d refused", hdr_acc - hdr_before,
             refused_acc - refused_before);
    ready_want = 1'b1;
    wait_core(400);

    // A refused frame whose Terminate arrives before the port's reset is
    // still counted. The crossing is filled first, so that the last frame is
    // refused, and the port is reset just after that frame's Terminate.
    ready_want = 1'b0;
    for (int round = 0; round < 12; round++) begin
      realtime reset_at;
      hdr_before     = hdr_acc;
      refused_before = refused_acc;
      for (int i = 0; i < 6; i++) send_rx_frame(16);
      send_rx_frame_cut(8, real'($urandom_range(0, 6_000)) / 1000.0);
      rst_port_n = 1'b0;
      reset_at   = $realtime;
      #(real'($urandom_range(5, 100)));
      rst_port_n = 1'b1;
      wait_up();
      if ((hdr_acc - hdr_before) + (refused_acc - refused_before) != 7)
        fail($sformatf(
             "refused before reset %0d: 7 frames, %0d taken and %0d refused",
             round,
             hdr_acc - hdr_before,
             refused_acc - refused_before
             ));
    end
    ready_want = 1'b1;
    wait_core(400);
  endtask

  // Receive rounds, each ended by a port reset or by a drain. With a reset at
  // R, every frame whose Terminate was received at R - RxWindowNs or earlier
  // counts once in the core: stored by the reader, refused, or reported lost
  // in the crossing. A frame whose Terminate came later, or that the reset
  // cut, counts at most once. Without a reset every frame counts once.
  task automatic test_rx_resets();
    int  window_rounds = 0;
    int  window_counted = 0;
    int  cut_rounds = 0;
    int  held_rounds = 0;
    real min_lead_counted = 1.0e9;
    real max_lead_lost = -1.0;
    for (int round = 0; round < RxRounds; round++) begin
      longint  taken_base;
      longint  lost_base;
      longint  refused_base;
      longint  counted;
      longint  refused;
      int      early;
      int      late;
      int      cut;
      int      mode;
      bit      do_reset;
      bit      leave_open;
      realtime reset_at;

      // Reader held back for the whole round, stalling at random, or free
      mode = $urandom_range(0, 2);
      do_reset = $urandom_range(0, 5) != 0;
      if (!do_reset) mode = $urandom_range(0, 1);
      ready_want   = (mode != 2);
      ready_random = (mode == 1);
      if (mode == 2) held_rounds++;

      taken_base   = rx_taken_acc;
      lost_base    = rx_lost_acc;
      refused_base = refused_acc;
      rx_wire.delete();
      leave_open = do_reset && $urandom_range(0, 3) == 0;
      for (int i = $urandom_range(1, 8); i > 0; i--) begin
        int words;
        words = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 5) : $urandom_range(6, 40);
        send_rx_wire(words, $urandom_range(0, 1) == 1, !(leave_open && i == 1));
        if (!(leave_open && i == 1)) begin
          if (i > 1 || !do_reset) begin
            repeat ($urandom_range(1, 6)) @(posedge clk_port);
          end
        end
      end

      if (do_reset) begin
        #(real'($urandom_range(0, 150_000)) / 1000.0);
        rst_port_n = 1'b0;
        reset_at   = $realtime;
        @(posedge clk_port);
        rxd <= IdleWord;
        rxc <= '1;
        #(real'($urandom_range(5, 200)));
        rst_port_n   = 1'b1;
        ready_want   = 1'b1;
        ready_random = 1'b0;
        wait_up();
      end else begin
        ready_want   = 1'b1;
        ready_random = 1'b0;
        wait_core(600);
      end

      early = 0;
      late  = 0;
      cut   = 0;
      foreach (rx_wire[i]) begin
        if (!do_reset || (rx_wire[i].ended && rx_wire[i].term <= reset_at - RxWindowNs)) early++;
        else if (rx_wire[i].ended && rx_wire[i].term < reset_at) late++;
        else if (rx_wire[i].start < reset_at) cut++;
      end
      refused = refused_acc - refused_base;
      counted = (rx_taken_acc - taken_base) + (rx_lost_acc - lost_base) + refused;
      if (leave_open) cut_rounds++;

      if (counted < early || counted > early + late + cut)
        fail($sformatf(
             "receive round %0d: %0d frames counted, %0d ended before the window, %0d in it, %0d cut",
             round,
             counted,
             early,
             late,
             cut
             ));
      if (!do_reset && rx_lost_acc != lost_base)
        fail($sformatf("receive round %0d: frames lost without a reset", round));

      // Where the window was decided, for the report
      if (do_reset && !leave_open && refused == 0 && late == 1 && cut == 0) begin
        real lead;
        lead = reset_at - rx_wire[rx_wire.size()-1].term;
        window_rounds++;
        if (counted == early + 1) begin
          window_counted++;
          if (lead < min_lead_counted) min_lead_counted = lead;
        end else if (lead > max_lead_lost) begin
          max_lead_lost = lead;
        end
      end
    end

    $display("receive rounds %0d, %0d with the reader held back, %0d with a frame cut", RxRounds,
             held_rounds, cut_rounds);
    $display("receive: %0d frames stored, %0d refused, %0d lost in the crossing", rx_taken_acc,
             refused_acc, rx_lost_acc);
    $display("window: %0d frames ended within %0.1f ns of a reset, %0d counted", window_rounds,
             RxWindowNs, window_counted);
    $display("MEASURED port_rx: shortest lead counted %0.3f ns, longest lead not counted %0.3f ns",
             min_lead_counted, max_lead_lost);
    if (rx_lost_acc == 0) fail("no frame lost in the crossing");
    if (window_rounds == 0) fail("no frame ended inside the window");
  endtask

  initial begin
    string test_name;
    test_name = "counts";
    void'($value$plusargs("TEST=%s", test_name));
    ready_want = 1'b1;
    eg_valid   = '0;
    for (int c = 0; c < NumClasses; c++) eg_cell[c] = '0;
    #20;
    rst_core_n = 1'b1;
    #30;
    rst_port_n = 1'b1;
    wait_up();
    wait_core(2000);

    if (test_name == "rx") begin
      test_rx_resets();
      finish();
    end

    measure_latency = 1'b1;
    add_frames(40, 0, 1'b0);
    add_frames(40, 1, 1'b0);
    wait_drain();
    measure_latency = 1'b0;
    close_epoch("steady", 1'b0, 0, 0);
    $display("MEASURED port_counts: longest time from Terminate to the count %0.3f ns",
             max_latency);
    if (max_latency > SentLatencyNs)
      fail($sformatf("a frame counted %0.3f ns after its Terminate", max_latency));

    test_reset_rounds();
    test_underruns();
    test_refused();

    $display("frames sent %0d, lost %0d, underrun events %0d, refused %0d", sent_acc, lost_acc,
             underrun_acc, refused_acc);
    finish();
  end

  task automatic finish();
    end_test(errors, $sformatf("%s (%0d errors)", first_error, errors));
  endtask

  // Cycle watchdog
  initial begin
    wait (core_cycles >= MaxCoreCycles);
    $display("TEST FAILED: watchdog after %0d core cycles", MaxCoreCycles);
    $fatal(1, "watchdog");
  end

endmodule
