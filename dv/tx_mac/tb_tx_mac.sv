// =============================================================================
// tb_tx_mac.sv: egress MAC testbench
// =============================================================================

module tb_tx_mac;

  import sl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real ClkHalf = 3.2;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcEstop = 2;

  localparam int unsigned ErrNone = 0;
  localparam int unsigned ErrUnderrun = 1;
  localparam int unsigned ErrAbortMid = 2;
  localparam int unsigned ErrAbortLast = 3;
  localparam int unsigned ErrAbortFirst = 4;

  localparam int unsigned ModeNone = 0;
  localparam int unsigned ModeTag = 1;
  localparam int unsigned ModeTagVlan = 2;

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
  logic           [XgmiiDataW-1:0] txd;
  logic           [ XgmiiCtlW-1:0] txc;
  logic                            underrun;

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
      .estop_count_i   (FifoCntW'(EstopFifoDepth)),
      .hold_i          (1'b0),
      .xgmii_txd_o     (txd),
      .xgmii_txc_o     (txc),
      .underrun_o      (underrun)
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
  endfunction

  // ===========================================================================
  // Cell and estop FIFO models
  // ===========================================================================

  sl_tx_cell_t                     fifo              [NumClasses] [$];
  sl_tx_cell_t                     pend              [NumClasses] [$];
  int                              pend_wait         [NumClasses] [$];
  sl_estop_word_t                  estop_fifo        [         $];
  sl_estop_word_t                  estop_pend        [         $];
  bit                              flush_req = 1'b0;
  int                              cycle = 0;

  // Frame number of every cell, and the frame left open by the cells taken
  int                              fifo_id           [NumClasses] [$];
  int                              pend_id           [NumClasses] [$];
  int                              taken_id          [NumClasses];
  bit                              taken_open        [NumClasses];

  // A disconnect loses every cell queued for its class and shows no cell until
  // it ends. Cells queued during it appear with the reconnect, as they do when
  // the crossing's core side leaves reset.
  logic           [NumClasses-1:0] disconnect = '0;
  logic           [NumClasses-1:0] disconnected = '0;
  int                              cuts_expected = 0;
  int                              cuts_possible = 0;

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
        if (pend[c].size() != 0 && !disconnect[c]) begin
          if (pend_wait[c][0] > 0) begin
            pend_wait[c][0]--;
          end else if (fifo[c].size() < TxCellFifoDepth) begin
            fifo[c].push_back(pend[c].pop_front());
            fifo_id[c].push_back(pend_id[c].pop_front());
            void'(pend_wait[c].pop_front());
          end
        end
      end
      if (estop_ready) begin
        if (estop_fifo.size() == 0) fail("estop word taken from an empty FIFO");
        else void'(estop_fifo.pop_front());
      end
      if (estop_pend.size() != 0 && estop_fifo.size() < EstopFifoDepth) begin
        estop_fifo.push_back(estop_pend.pop_front());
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
    end
    estop_valid = 1'b0;
    estop       = '0;
  end

  // ===========================================================================
  // Reference model: tag insertion, padding and FCS
  // ===========================================================================

  function automatic logic [31:0] ref_crc(const ref byte unsigned bytes[$], int n);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      for (int b = 0; b < 8; b++) begin
        if ((crc[0] ^ bytes[i][b]) == 1'b1) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return crc;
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

  // Queue one frame on a source: express 0, preemptable 1, estop 2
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
    // frame number in the payload for the log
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
      e.exact_len = 32 * err_cell;
    end
    if (err == ErrUnderrun) underruns_expected++;
    if (err != ErrAbortFirst) expect_q[src].push_back(e);

    if (src == SrcEstop) begin
      for (int w = 0; w * 8 < len; w++) begin
        sl_estop_word_t word;
        word.data   = {$urandom, $urandom};
        word.nbytes = 4'((len - 8 * w) >= 8 ? 8 : len - 8 * w);
        for (int b = 0; b < int'(word.nbytes); b++) word.data[8*b+:8] = stored[8*w+b];
        word.first = (w == 0);
        word.last  = (8 * (w + 1) >= len);
        word.bad   = 1'b0;
        estop_pend.push_back(word);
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
  // XGMII monitor and gap model
  // ===========================================================================

  bit           mon_in_frame = 0;
  int           mon_pre = 0;
  byte unsigned mon_bytes            [$];
  longint       mon_pos = 0;
  longint       mon_term_pos = 0;
  bit           mon_have_term = 0;
  int           mon_prev_len = 0;
  longint       mon_first_start = -1;
  longint       mon_last_start = -1;
  int           mon_frames = 0;
  int           mon_lane_count       [2] = '{0, 0};
  int           gap_deficit = 0;
  int           gap_exact = 0;
  int           gap_late = 0;
  longint       gap_sum = 0;
  int           gap_min = 1000;
  int           gap_max = 0;
  int           underruns_seen = 0;
  int           src_seq              [$];

  // The first start of a test follows an idle line
  function automatic void gap_reset_stats();
    mon_have_term = 0;
    gap_deficit = 0;
    gap_exact = 0;
    gap_late = 0;
    gap_sum = 0;
    gap_min = 1000;
    gap_max = 0;
    mon_first_start = -1;
    mon_frames = 0;
    mon_lane_count = '{0, 0};
    src_seq.delete();
  endfunction

  // Expected idle gap: 12 bytes, rounded to put the next start in lane 0 or 4,
  // rounding down while the deficit stays at 3 or below
  function automatic void check_gap(longint start_pos);
    int gap;
    int t;
    int want;
    int next_deficit;
    gap = int'(start_pos - mon_term_pos);
    t   = mon_prev_len % 4;
    if (t == 0) begin
      want = 12;
      next_deficit = gap_deficit;
    end else if (gap_deficit + t <= 3) begin
      want = 12 - t;
      next_deficit = gap_deficit + t;
    end else begin
      want = 16 - t;
      next_deficit = gap_deficit + t - 4;
    end
    if (gap < 5) fail($sformatf("gap of %0d bytes", gap));
    if (gap == want) begin
      gap_deficit = next_deficit;
      gap_exact++;
    end else if (gap > want) begin
      gap_deficit = 0;
      gap_late++;
    end else begin
      fail($sformatf(
           "gap %0d bytes, model wants %0d (deficit %0d, length %0d)",
           gap,
           want,
           gap_deficit,
           mon_prev_len
           ));
    end
    if (gap_deficit < 0 || gap_deficit > 3) fail("deficit out of range");
    if (gap == want) begin
      gap_sum += gap;
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
  endfunction

  function automatic bit match(exp_frame e, const ref byte unsigned got[$]);
    int n;
    logic [31:0] crc;
    logic [31:0] fcs;
    n = got.size() - 4;
    if (n < 0) return 0;
    if (!e.bad) begin
      if (n != e.data.size()) return 0;
    end else begin
      if (e.exact_len >= 0 && n != e.exact_len) return 0;
      if (n > e.data.size()) return 0;
    end
    for (int i = 0; i < n; i++) if (got[i] != e.data[i]) return 0;
    crc = ref_crc(got, n);
    fcs = {got[n+3], got[n+2], got[n+1], got[n]};
    return e.bad ? (fcs == crc) : (fcs == ~crc);
  endfunction

  // A frame cut at a disconnect before it was started may never appear
  function automatic void frame_done();
    bit found = 0;
    for (int s = 0; s < NumSources && !found; s++) begin
      for (int i = 0; i < expect_q[s].size(); i++) begin
        if (match(expect_q[s][i], mon_bytes)) begin
          src_seq.push_back(s);
          repeat (i + 1) void'(expect_q[s].pop_front());
          found = 1;
          break;
        end
        if (!expect_q[s][i].optional) break;
      end
    end
    if (!found) begin
      string heads = "";
      for (int s = 0; s < NumSources; s++) begin
        if (expect_q[s].size() != 0) begin
          heads = {
            heads,
            $sformatf(
                " src%0d id %0d len %0d bad %0d;",
                s,
                expect_q[s][0].id,
                expect_q[s][0].data.size(),
                expect_q[s][0].bad
            )
          };
        end
      end
      fail($sformatf("unexpected frame of %0d bytes (expected heads:%s)", mon_bytes.size(), heads));
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      mon_in_frame  = 0;
      mon_have_term = 0;
      gap_deficit   = 0;
      if (txd != {8{XgmiiIdle}} || txc != 8'hFF) fail("output not idle in reset");
      if (cell_ready != '0 || estop_ready) fail("input taken in reset");
    end else begin
      if (underrun) underruns_seen++;
      for (int l = 0; l < XgmiiLanes; l++) begin
        byte unsigned b;
        bit c;
        longint pos;
        b   = txd[8*l+:8];
        c   = txc[l];
        pos = mon_pos + l;
        if (!mon_in_frame) begin
          if (c && b == XgmiiStart) begin
            if (l != 0 && l != 4) fail($sformatf("start in lane %0d", l));
            mon_lane_count[l/4]++;
            if (mon_have_term) check_gap(pos);
            if (mon_first_start < 0) mon_first_start = pos;
            mon_last_start = pos;
            mon_in_frame = 1;
            mon_pre = 0;
            mon_bytes.delete();
          end else if (!(c && b == XgmiiIdle)) begin
            fail($sformatf("byte %02x ctl %0d between frames", b, c));
          end
        end else if (mon_pre < 7) begin
          if (c || b != (mon_pre == 6 ? 8'hD5 : 8'h55)) fail("bad preamble");
          mon_pre++;
        end else if (!c) begin
          mon_bytes.push_back(b);
        end else if (b == XgmiiTerminate) begin
          mon_in_frame  = 0;
          mon_have_term = 1;
          mon_term_pos  = pos;
          mon_prev_len  = mon_bytes.size();
          mon_frames++;
          frame_done();
        end else begin
          fail($sformatf("control %02x inside a frame", b));
        end
      end
    end
    mon_pos += 8;
  end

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
    $display("%s: %0d frames, gaps %0d..%0d, mean %0.4f bytes, lane 0/4 starts %0d/%0d", what,
             mon_frames, gap_min, gap_max, real'(gap_sum) / real'(gap_exact > 0 ? gap_exact : 1),
             mon_lane_count[0], mon_lane_count[1]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_sweep();
    gap_reset_stats();
    for (int len = 60; len <= 1528; len++) send_frame((len / 3) % 2, len, len % 3);
    wait_drain();
    check_line_rate("sweep");
    if (mon_lane_count[0] == 0 || mon_lane_count[1] == 0) fail("a start lane was never used");
  endtask

  task automatic test_short();
    gap_reset_stats();
    for (int mode = 0; mode < 3; mode++) begin
      for (int len = 20; len <= 75; len++) send_frame(len % 2, len, mode);
    end
    wait_drain();
    check_line_rate("short and padded");
  endtask

  task automatic test_line_rate();
    int  n = 400;
    real rate;
    real want;
    gap_reset_stats();
    for (int i = 0; i < n; i++) send_frame(0, 60, ModeNone);
    wait_drain();
    check_line_rate("64-byte frames");
    if (mon_last_start - mon_first_start != 84 * (n - 1)) begin
      fail($sformatf(
           "%0d starts span %0d bytes, want %0d", n, mon_last_start - mon_first_start, 84 * (n - 1)
           ));
    end
    rate = real'(n - 1) / (real'(mon_last_start - mon_first_start) / 8.0 * 6.4e-9);
    want = 10.0e9 / (84.0 * 8.0);
    $display("64-byte frame rate %0.1f frames/s, theoretical %0.1f", rate, want);
    if (rate < want * 0.999999 || rate > want * 1.000001) fail("frame rate is not line rate");
  endtask

  task automatic test_errors();
    int frames;
    gap_reset_stats();
    underruns_expected = 0;
    underruns_seen = 0;
    for (int r = 0; r < 6; r++) begin
      int mode = r % 3;
      send_frame(0, 200, mode);
      send_frame(0, 300, mode, ErrUnderrun, 2, 60);
      send_frame(0, 100, mode);
      send_frame(1, 250, mode, ErrUnderrun, 3, 80);
      send_frame(0, 160, mode, ErrAbortMid, 2);
      send_frame(1, 97, mode, ErrAbortLast, 3);
      send_frame(0, 130, mode, ErrAbortFirst);
      send_frame(1, 61, mode);
    end
    frames = next_id;
    wait_drain();
    if (underruns_seen != underruns_expected) begin
      fail($sformatf("%0d underrun pulses, want %0d", underruns_seen, underruns_expected));
    end
    $display("errors: %0d frames on the wire, %0d underruns", mon_frames, underruns_seen);
  endtask

  task automatic test_priority();
    gap_reset_stats();
    for (int i = 0; i < 8; i++) send_frame(1, 60 + i, ModeNone);
    for (int i = 0; i < 8; i++) send_frame(0, 60 + i, ModeTag);
    wait_drain();
    for (int i = 0; i < src_seq.size(); i++) begin
      if (src_seq[i] != (i < 8 ? 0 : 1)) fail("preemptable frame sent ahead of an express frame");
    end
    if (src_seq.size() != 16) fail("priority: frames missing");
  endtask

  task automatic test_estop();
    gap_reset_stats();
    for (int i = 0; i < 4; i++) send_frame(1, 100 + i, ModeNone);
    for (int i = 0; i < 4; i++) send_frame(0, 90 + i, ModeNone);
    for (int i = 0; i < 4; i++) send_frame(SrcEstop, 40 + 17 * i, ModeNone);
    wait_drain();
    for (int i = 0; i < src_seq.size(); i++) begin
      if (i < 4 && src_seq[i] != SrcEstop) fail("estop frame not sent first");
    end
  endtask

  task automatic test_reset();
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 6; i++) send_frame(i % 2, 200 + 37 * i, i % 3);
      // assert reset part way into a frame
      do @(negedge clk); while (!mon_in_frame);
      repeat (r * 3) @(negedge clk);
      #1;
      rst_n = 1'b0;
      flush_req = 1'b1;
      #0.1;
      if (txd != {8{XgmiiIdle}} || txc != 8'hFF) fail("output not idle at once in reset");
      for (int s = 0; s < NumSources; s++) expect_q[s].delete();
      @(posedge clk);
      #0.1;
      flush_req = 1'b0;
      // a frame waits at the FIFO head while the port is still in reset
      send_frame(r % 2, 64 + r, r % 3);
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      wait_drain();
    end
  endtask

  // Crossings drop out part way into frames and come back at once with new
  // frames queued, so a cut frame that missed its disconnect would carry
  // cells of the next frame
  task automatic test_disconnect();
    int rounds = 80;
    gap_reset_stats();
    underruns_seen = 0;
    cuts_expected  = 0;
    cuts_possible  = 0;
    for (int r = 0; r < rounds; r++) begin
      int c = r % 2;
      int mode = (r / 2) % 3;
      int hold = (r % 4 < 2) ? 1 + $urandom % 2 : 1 + $urandom % 12;
      logic [NumClasses-1:0] mask = (r % 5 == 4) ? '1 : NumClasses'(1 << c);

      send_frame(c, 60 + $urandom % 40, mode);
      send_frame(c, 200 + $urandom % 600, mode);
      send_frame(c, 60 + $urandom % 100, mode);
      send_frame(1 - c, 100 + $urandom % 200, mode);
      do @(negedge clk); while (!mon_in_frame);
      if (r % 4 == 1) begin
        // the next frame waits on the idle gap at the end of this one
        do @(negedge clk); while (!(cell_ready[c] && cell_head[c].last));
        repeat ($urandom % 4) @(negedge clk);
      end else begin
        repeat ($urandom % 60) @(negedge clk);
      end

      disconnect = mask;
      @(negedge clk);
      for (int k = 0; k < NumClasses; k++) begin
        if (mask[k]) begin
          send_frame(k, 60 + $urandom % 70, mode);
          send_frame(k, 100 + $urandom % 400, mode);
        end
      end
      repeat (hold - 1) @(negedge clk);
      disconnect = '0;
      wait_drain();
    end
    if (underruns_seen < cuts_expected || underruns_seen > cuts_expected + cuts_possible) begin
      fail($sformatf(
           "%0d underrun pulses, want %0d to %0d",
           underruns_seen,
           cuts_expected,
           cuts_expected + cuts_possible
           ));
    end
    if (cuts_expected == 0) fail("no frame was cut in mid-frame");
    $display("disconnect: %0d frames on the wire, %0d cut, %0d more may be", mon_frames,
             cuts_expected, cuts_possible);
  endtask

  task automatic test_random();
    gap_reset_stats();
    for (int i = 0; i < 600; i++) begin
      int len = 60 + ($urandom % 1469);
      if ($urandom % 4 == 0) len = 14 + ($urandom % 60);
      send_frame($urandom % 2, len, (len < 20) ? ModeNone : $urandom % 3);
      if ($urandom % 8 == 0) begin
        wait_drain();
        repeat ($urandom % 5) @(posedge clk);
      end
    end
    wait_drain();
    $display("random: %0d exact and %0d late starts", gap_exact, gap_late);
  endtask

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

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1, "test %s failed", test);
    end
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= MaxCycles);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $fatal(1, "watchdog");
  end

endmodule
