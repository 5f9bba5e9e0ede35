// =============================================================================
// tb_tx_mac.sv: egress MAC testbench
// =============================================================================

module tb_tx_mac;

  import sl_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real ClkHalf = 3.2;
  localparam real NsPerByte = 0.8;
  localparam int unsigned MaxCycles = 6_000_000;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcExpress = 0;
  localparam int unsigned SrcPreempt = 1;
  localparam int unsigned SrcEstop = 2;

  localparam int unsigned ErrNone = 0;
  localparam int unsigned ErrUnderrun = 1;
  localparam int unsigned ErrAbortMid = 2;
  localparam int unsigned ErrAbortLast = 3;
  localparam int unsigned ErrAbortFirst = 4;
  localparam int unsigned ErrStopBad = 5;
  localparam int unsigned ErrStopEmpty = 6;

  localparam int unsigned ModeNone = 0;
  localparam int unsigned ModeTag = 1;
  localparam int unsigned ModeTagVlan = 2;

  // ===========================================================================
  // Figures of the specification
  // ===========================================================================

  // Delimiter codes, indexed by frame count or fragment count
  localparam byte unsigned CodeExpress = 8'hD5;
  localparam byte unsigned CodePreamble = 8'h55;
  localparam byte unsigned CodeStart[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned CodeCont[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam byte unsigned CodeFrag[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  localparam logic [31:0] McrcMask = 32'h0000_FFFF;
  localparam int TrailerBytes = 4;
  localparam int MinFrag = 64;
  localparam int TailMax = 127;
  localparam int GapMin = 9;
  localparam int GapMax = 15;
  localparam int StopStartWords = 3;

  // Longest wait of an express frame or a stop behind preemptable traffic:
  // the tail that cannot be split, its mCRC and one gap
  localparam int WaitBound = TailMax + TrailerBytes + GapMax;

  // ===========================================================================
  // Expected frames
  // ===========================================================================

  class exp_frame;
    byte unsigned data      [$];
    bit           bad;
    int           exact_len;
    int           id;
    int           src;
    bit           optional;
  endclass

  exp_frame expect_q[NumSources][$];

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClkHalf) clk = ~clk;

  sl_port_cfg_t                    cfg;
  logic           [NumClasses-1:0] cell_valid;
  sl_tx_cell_t                     cell_head      [NumClasses];
  logic           [NumClasses-1:0] cell_ready;
  logic           [  FifoCntW-1:0] cell_count     [NumClasses];
  logic           [NumClasses-1:0] cell_connected;
  logic                            estop_valid;
  sl_estop_word_t                  estop;
  logic                            estop_ready;
  logic           [  FifoCntW-1:0] estop_count;
  logic                            hold;
  logic           [XgmiiDataW-1:0] txd;
  logic           [ XgmiiCtlW-1:0] txc;
  logic                            underrun;
  logic           [NumClasses-1:0] sent;
  logic           [NumClasses-1:0] want;

  assign cfg = '0;

  sl_tx_mac dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .cfg_i           (cfg),
      .cell_valid_i    (cell_valid),
      .cell_i          (cell_head),
      .cell_ready_o    (cell_ready),
      .cell_count_i    (cell_count),
      .cell_connected_i(cell_connected),
      .estop_valid_i   (estop_valid),
      .estop_i         (estop),
      .estop_ready_o   (estop_ready),
      .estop_count_i   (estop_count),
      .hold_i          (hold),
      .xgmii_txd_o     (txd),
      .xgmii_txc_o     (txc),
      .underrun_o      (underrun),
      .sent_o          (sent),
      .want_o          (want)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR at %0t: %s", $time, msg);
    if (errors >= 100) begin
      $display("TEST FAILED: %s (stopped after 100 errors)", first_error);
      $fatal(1, "stopped after 100 errors");
    end
  endfunction

  // ===========================================================================
  // Cell and estop FIFO models
  // ===========================================================================

  sl_tx_cell_t                     fifo              [NumClasses] [$];
  sl_tx_cell_t                     pend              [NumClasses] [$];
  int                              pend_wait         [NumClasses] [$];
  sl_estop_word_t                  estop_fifo        [         $];
  sl_estop_word_t                  estop_pend        [         $];
  int                              estop_fifo_id     [         $];
  int                              estop_pend_id     [         $];
  bit                              flush_req = 1'b0;
  int                              cycle = 0;

  // Cells or stop words still allowed into a crossing, or -1 for no limit
  int                              cell_allow        [NumClasses];
  int                              estop_allow;

  // Frame number of every cell, and the frame left open by the cells taken
  int                              fifo_id           [NumClasses] [$];
  int                              pend_id           [NumClasses] [$];
  int                              taken_id          [NumClasses];
  bit                              taken_open        [NumClasses];

  // Words of each stop, and those that have entered the crossing
  int                              stop_words        [int];
  int                              stop_pushed       [int];

  // A disconnect loses every cell queued for its class and shows no cell until
  // it ends. Cells queued during it appear with the reconnect, as they do when
  // the crossing's core side leaves reset.
  logic           [NumClasses-1:0] disconnect = '0;
  logic           [NumClasses-1:0] disconnected = '0;
  int                              cuts_expected = 0;
  int                              cuts_possible = 0;

  // Wire position of the current cycle, and the cycle each frame was ready in
  longint                          mon_pos = 0;
  longint                          ready_pos         [int];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (flush_req) begin
      for (int c = 0; c < NumClasses; c++) begin
        fifo[c].delete();
        pend[c].delete();
        pend_wait[c].delete();
        fifo_id[c].delete();
        pend_id[c].delete();
        taken_open[c] = 1'b0;
      end
      estop_fifo.delete();
      estop_pend.delete();
      estop_fifo_id.delete();
      estop_pend_id.delete();
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (cell_ready[c]) begin
          if (fifo[c].size() == 0) begin
            fail("cell taken from an empty FIFO");
          end else begin
            taken_id[c]   = fifo_id[c].pop_front();
            taken_open[c] = !fifo[c][0].last && !fifo[c][0].aborted;
            void'(fifo[c].pop_front());
          end
        end
        if (disconnect[c] && !disconnected[c]) begin
          lose_cells(c);
          fifo[c].delete();
          pend[c].delete();
          pend_wait[c].delete();
          fifo_id[c].delete();
          pend_id[c].delete();
        end
        disconnected[c] = disconnect[c];
        if (pend[c].size() != 0 && !disconnect[c] && cell_allow[c] != 0) begin
          if (pend_wait[c][0] > 0) begin
            pend_wait[c][0]--;
          end else if (fifo[c].size() < TxCellFifoDepth) begin
            fifo[c].push_back(pend[c].pop_front());
            fifo_id[c].push_back(pend_id[c].pop_front());
            void'(pend_wait[c].pop_front());
            if (cell_allow[c] > 0) cell_allow[c]--;
          end
        end
      end
      if (estop_ready) begin
        if (estop_fifo.size() == 0) begin
          fail("estop word taken from an empty FIFO");
        end else begin
          void'(estop_fifo.pop_front());
          void'(estop_fifo_id.pop_front());
        end
      end
      if (estop_pend.size() != 0 && estop_fifo.size() < EstopFifoDepth && estop_allow != 0) begin
        int id;
        id = estop_pend_id.pop_front();
        estop_fifo.push_back(estop_pend.pop_front());
        estop_fifo_id.push_back(id);
        if (estop_allow > 0) estop_allow--;
        // A stop is ready once four words or all of them are in the crossing
        stop_pushed[id]++;
        if (stop_pushed[id] == ((stop_words[id] < StopStartWords) ? stop_words[id]
                                                                   : StopStartWords)) begin
          ready_pos[id] = mon_pos;
        end
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      cell_valid[c]     <= (fifo[c].size() != 0);
      cell_head[c]      <= (fifo[c].size() != 0) ? fifo[c][0] : '0;
      cell_count[c]     <= FifoCntW'(fifo[c].size());
      cell_connected[c] <= !disconnect[c];
    end
    estop_valid <= (estop_fifo.size() != 0);
    estop       <= (estop_fifo.size() != 0) ? estop_fifo[0] : '0;
    estop_count <= FifoCntW'(estop_fifo.size());
  end

  // Expectations at a disconnect. The frame whose cells were partly taken must
  // end cut, a frame whose first cell is at the head may have been started,
  // and every other frame with cells in the FIFO is lost.
  function automatic void lose_cells(int c);
    int keep = -1;
    int lost[$];
    exp_frame e;
    if (taken_open[c]) begin
      keep = taken_id[c];
      e = find_expect(c, keep);
      if (e != null) begin
        e.bad = 1'b1;
        e.exact_len = -1;
        cuts_expected++;
      end
      taken_open[c] = 1'b0;
    end else if (fifo[c].size() != 0 && fifo[c][0].first) begin
      keep = fifo_id[c][0];
      e = find_expect(c, keep);
      if (e != null) begin
        e.bad = 1'b1;
        e.exact_len = -1;
        e.optional = 1'b1;
        cuts_possible++;
      end
    end
    for (int i = 0; i < fifo_id[c].size(); i++)
    if (fifo_id[c][i] != keep) lost.push_back(fifo_id[c][i]);
    for (int i = 0; i < pend_id[c].size(); i++)
    if (pend_id[c][i] != keep) lost.push_back(pend_id[c][i]);
    for (int i = expect_q[c].size() - 1; i >= 0; i--) begin
      foreach (lost[k]) begin
        if (expect_q[c][i].id == lost[k]) begin
          expect_q[c].delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic exp_frame find_expect(int src, int id);
    for (int i = 0; i < expect_q[src].size(); i++)
    if (expect_q[src][i].id == id) return expect_q[src][i];
    return null;
  endfunction

  initial begin
    for (int c = 0; c < NumClasses; c++) begin
      cell_valid[c]     = 1'b0;
      cell_head[c]      = '0;
      cell_count[c]     = '0;
      cell_connected[c] = 1'b1;
      taken_id[c]       = -1;
      taken_open[c]     = 1'b0;
      cell_allow[c]     = -1;
    end
    estop_valid = 1'b0;
    estop       = '0;
    estop_count = '0;
    estop_allow = -1;
  end

  // ===========================================================================
  // Reference model: tag insertion, padding and FCS
  // ===========================================================================

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, const ref byte unsigned bytes[$],
                                            input int from, input int n);
    for (int i = from; i < from + n; i++) begin
      for (int b = 0; b < 8; b++) begin
        if ((crc[0] ^ bytes[i][b]) == 1'b1) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] ref_crc(const ref byte unsigned bytes[$], input int n);
    return crc_bytes(32'hFFFF_FFFF, bytes, 0, n);
  endfunction

  function automatic void build_wire(const ref byte unsigned stored[$], input bit insert,
                                     input logic [15:0] handle, input logic [15:0] seq,
                                     ref byte unsigned wire_bytes[$]);
    int pos;
    wire_bytes.delete();
    pos = (stored[12] == 8'h81 && stored[13] == 8'h00) ? 16 : 12;
    for (int i = 0; i < stored.size(); i++) begin
      if (insert && i == pos) begin
        wire_bytes.push_back(8'h88);
        wire_bytes.push_back(8'hB5);
        wire_bytes.push_back(handle[15:8]);
        wire_bytes.push_back(handle[7:0]);
        wire_bytes.push_back(seq[15:8]);
        wire_bytes.push_back(seq[7:0]);
      end
      wire_bytes.push_back(stored[i]);
    end
    while (wire_bytes.size() < 60) wire_bytes.push_back(8'h00);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int next_id = 0;
  int underruns_expected = 0;

  // Queue one frame on a source: express 0, preemptable 1, estop 2. For a
  // stop, err_cell is the word that carries bad or after which the FIFO runs
  // dry, and the words after a bad one are never sent.
  task automatic send_frame(int src, int len, int mode, int err = ErrNone, int err_cell = 2,
                            int stall = 0);
    byte unsigned stored[$];
    exp_frame e;
    logic [15:0] handle;
    logic [15:0] seq;
    int ncells;

    for (int i = 0; i < len; i++) stored.push_back(8'($urandom));
    if (len > 13) begin
      if (mode == ModeTagVlan) begin
        stored[12] = 8'h81;
        stored[13] = 8'h00;
      end else if (stored[12] == 8'h81) begin
        stored[12] = 8'h08;
      end
    end
    // frame number in the payload for the log and the protocol cases
    if (len > 20) begin
      stored[18] = 8'(next_id >> 8);
      stored[19] = 8'(next_id);
    end
    handle = 16'($urandom);
    seq = 16'($urandom);

    e = new();
    e.id = next_id++;
    e.src = src;
    e.bad = (err != ErrNone);
    e.exact_len = -1;
    e.optional = 1'b0;
    build_wire(stored, (mode != ModeNone) && (src != SrcEstop), handle, seq, e.data);
    if (err == ErrUnderrun || err == ErrAbortMid || err == ErrAbortLast) begin
      e.exact_len = (src == SrcEstop) ? 8 * err_cell : 32 * err_cell;
    end
    if (err == ErrStopBad || err == ErrStopEmpty) begin
      e.exact_len = (8 * (err_cell + 1) < len) ? 8 * (err_cell + 1) : len;
    end
    if (err == ErrUnderrun) underruns_expected++;
    if (err != ErrAbortFirst) expect_q[src].push_back(e);

    if (src == SrcEstop) begin
      int nwords = (len + 7) / 8;
      if ((err == ErrStopBad || err == ErrStopEmpty) && err_cell < nwords) nwords = err_cell + 1;
      // A stop cut by the core or the ingress ends with an empty bad word
      stop_words[e.id]  = nwords + ((err == ErrStopEmpty) ? 1 : 0);
      stop_pushed[e.id] = 0;
      for (int w = 0; w < nwords; w++) begin
        sl_estop_word_t word;
        word.data   = {$urandom, $urandom};
        word.nbytes = 4'((len - 8 * w) >= 8 ? 8 : len - 8 * w);
        for (int b = 0; b < int'(word.nbytes); b++) word.data[8*b+:8] = stored[8*w+b];
        word.first = (w == 0);
        word.last  = (w == nwords - 1) && (err != ErrStopEmpty);
        word.bad   = (err == ErrStopBad) && (w == nwords - 1);
        estop_pend.push_back(word);
        estop_pend_id.push_back(e.id);
      end
      if (err == ErrStopEmpty) begin
        sl_estop_word_t word;
        word      = '0;
        word.last = 1'b1;
        word.bad  = 1'b1;
        estop_pend.push_back(word);
        estop_pend_id.push_back(e.id);
      end
      return;
    end

    ncells = (len + CellBytes - 1) / CellBytes;
    for (int k = 0; k < ncells; k++) begin
      sl_tx_cell_t c;
      int n;
      n = (len - CellBytes * k) >= CellBytes ? CellBytes : len - CellBytes * k;
      for (int w = 0; w < CellBits / 32; w++) c.data[32*w+:32] = $urandom;
      for (int b = 0; b < n; b++) c.data[8*b+:8] = stored[CellBytes*k+b];
      c.nbytes = CellByteW'(n);
      c.first = (k == 0);
      c.last = (k == ncells - 1);
      c.aborted = ((err == ErrAbortMid || err == ErrAbortLast) && k == err_cell)
                  || (err == ErrAbortFirst && k == 0);
      c.meta.insert_tag = (mode != ModeNone);
      c.meta.handle = handle;
      c.meta.seq = seq;
      c.meta.len = LenW'(len);
      pend[src].push_back(c);
      pend_id[src].push_back(e.id);
      pend_wait[src].push_back((err == ErrUnderrun && k == err_cell) ? stall : 0);
    end
  endtask

  // ===========================================================================
  // XGMII decoder, receiver model and scoreboard
  // ===========================================================================

  `include "tb_tx_mac_rx.svh"

  // ===========================================================================
  // Frame counts
  // ===========================================================================

  // Every frame whose last cell the MAC takes counts once as sent: a good
  // frame in the cycle before its Terminate reaches the output, a frame that
  // went wrong as its last cell is taken. A reset loses the frames between.
  longint ended_count[NumClasses];
  longint sent_count [NumClasses];
  bit     term_due;

  initial begin
    for (int c = 0; c < NumClasses; c++) begin
      ended_count[c] = 0;
      sent_count[c]  = 0;
    end
    term_due = 1'b0;
  end

  function automatic bit has_terminate(logic [XgmiiDataW-1:0] data, logic [XgmiiCtlW-1:0] ctl);
    for (int l = 0; l < XgmiiLanes; l++) begin
      if (ctl[l] && data[8*l+:8] == XgmiiTerminate) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    bit due;
    due = 1'b0;
    if (!rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        ended_count[c] = 0;
        sent_count[c]  = 0;
      end
    end else begin
      if (term_due && !has_terminate(txd, txc)) begin
        fail("a frame counted as sent has no Terminate in the next cycle");
      end
      for (int c = 0; c < NumClasses; c++) begin
        bit last_taken;
        last_taken = cell_ready[c] && cell_valid[c] && cell_head[c].last;
        if (last_taken) ended_count[c]++;
        if (sent[c]) begin
          sent_count[c]++;
          if (!last_taken) due = 1'b1;
        end
        if (sent_count[c] > ended_count[c]) begin
          fail($sformatf(
               "class %0d counts %0d frames sent but only %0d last cells taken",
               c,
               sent_count[c],
               ended_count[c]
               ));
        end
      end
    end
    term_due = due;
  end

  task automatic check_sent_counts(string what);
    for (int c = 0; c < NumClasses; c++) begin
      if (sent_count[c] != ended_count[c]) begin
        fail($sformatf(
             "%s: class %0d counts %0d frames sent for %0d last cells taken",
             what,
             c,
             sent_count[c],
             ended_count[c]
             ));
      end
    end
  endtask

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================

  function automatic int outstanding();
    int n = 0;
    for (int s = 0; s < NumSources; s++) begin
      for (int i = 0; i < expect_q[s].size(); i++) if (!expect_q[s][i].optional) n++;
    end
    for (int c = 0; c < NumClasses; c++) n += pend[c].size() + fifo[c].size();
    n += estop_pend.size() + estop_fifo.size();
    return n;
  endfunction

  task automatic wait_drain(int limit = 400_000);
    int waited = 0;
    while (outstanding() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding() != 0) fail($sformatf("frames still pending after %0d cycles", limit));
    repeat (20) @(posedge clk);
    check_sent_counts("drained");
    for (int s = 0; s < NumSources; s++) begin
      for (int i = expect_q[s].size() - 1; i >= 0; i--) begin
        if (expect_q[s][i].optional) expect_q[s].delete(i);
      end
    end
  endtask

  task automatic check_line_rate(string what);
    longint total;
    if (gap_late != 0) fail($sformatf("%s: %0d late starts at full load", what, gap_late));
    total = 12 * longint'(gap_exact);
    if (gap_sum > total + 3 || gap_sum + 3 < total) begin
      fail($sformatf("%s: gap sum %0d over %0d gaps, mean not 12", what, gap_sum, gap_exact));
    end
    $display(
        "%s: %0d fragments and frames, gaps %0d..%0d, mean %0.4f bytes, lane 0/4 starts %0d/%0d",
        what, mon_frames, gap_min, gap_max, real'(gap_sum) / real'(gap_exact > 0 ? gap_exact : 1),
        mon_lane_count[0], mon_lane_count[1]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "tb_tx_mac_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);

    if (test == "all" || test == "sweep") test_sweep();
    if (test == "all" || test == "short") test_short();
    if (test == "all" || test == "linerate") test_line_rate();
    if (test == "all" || test == "errors") test_errors();
    if (test == "all" || test == "priority") test_priority();
    if (test == "all" || test == "estop") test_estop();
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "disconnect") test_disconnect();
    if (test == "all" || test == "random") test_random();
    if (test == "all" || test == "frag_sweep") test_frag_sweep();
    if (test == "all" || test == "hold") test_hold();
    if (test == "all" || test == "tail_wait") test_tail_wait();
    if (test == "all" || test == "stop_tail") test_stop_tail();
    if (test == "all" || test == "stop_start") test_stop_start();
    if (test == "all" || test == "stop_empty_end") test_stop_empty_end();
    if (test == "all" || test == "mixed_rate") test_mixed_rate();
    if (test == "all" || test == "linerate_mixed") test_linerate_mixed();
    if (test == "all" || test == "frag_reset") test_frag_reset();
    if (test == "all" || test == "protocol") test_protocol();
    if (test == "all" || test == "frag_random") test_frag_random();

    report_waits(test);
    for (int c = 0; c < NumClasses; c++) begin
      $display("class %0d: %0d frames counted as sent", c, sent_count[c]);
    end
    end_test(errors, $sformatf("%s (%0d errors)", first_error, errors));
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= MaxCycles);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $fatal(1, "watchdog");
  end

endmodule
