// =============================================================================
// tb_estop.sv: emergency-stop path testbench
// =============================================================================

module tb_estop;

  import sl_pkg::*;
  import sl_estop_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint MaxCycles = 4_000_000;
  localparam int unsigned CoreTenths = 25;
  localparam int unsigned PortTenths = 64;
  localparam int unsigned SinkDepth = EstopFifoDepth;
  localparam int unsigned GapTicks = 3;
  localparam int unsigned QuietCycles = 400;

  // Core cycles from the arrival of a stop's first word to that word on the
  // outputs, for an egress with nothing else to send
  localparam int unsigned IdleLatencyMax = 3;

  localparam int KindGood = 0;
  localparam int KindBad = 1;
  localparam int KindClose = 2;

  localparam logic [19:0] RegForwarded = 20'h00200;
  localparam logic [19:0] RegInjected = 20'h00204;
  localparam logic [19:0] RegTruncated = 20'h00208;
  localparam logic [19:0] RegTooLong = 20'h0020C;
  localparam logic [19:0] RegBadEnd = 20'h00210;
  localparam logic [19:0] RegInjCtrl = 20'h00220;
  localparam logic [19:0] RegTemplate = 20'h00240;

  localparam byte unsigned DaBytes[6] = '{8'h01, 8'h80, 8'hC2, 8'h00, 8'h00, 8'h3E};

  // The end word of a stop the core cut, written from the rules
  localparam sl_estop_word_t CutWord = '{
      data: '0,
      nbytes: 4'd0,
      first: 1'b0,
      last: 1'b1,
      bad: 1'b1
  };

  // ===========================================================================
  // Stop records
  // ===========================================================================

  class stop_rec;
    int                            id;
    int                            src;
    int                            index;
    longint                        arrival;
    longint                        start_pos;
    logic           [NumPorts-1:0] bound;
    logic           [NumPorts-1:0] idle;
    logic           [NumPorts-1:0] pending;
    sl_estop_word_t                words      [$];
    bit                            sent;
    bit                            maybe_sent;
  endclass

  typedef struct {
    bit             idle;
    sl_estop_word_t word;
  } wire_item_t;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic           [NumPorts-1:0] port_up;
  logic           [NumPorts-1:0] mask;
  logic           [NumPorts-1:0] in_valid;
  sl_estop_word_t                in_word   [NumPorts];
  logic           [NumPorts-1:0] in_ready;
  logic           [NumPorts-1:0] out_valid;
  sl_estop_word_t                out_word  [NumPorts];
  logic           [NumPorts-1:0] out_ready;
  logic           [FifoCntW-1:0] out_free  [NumPorts];
  logic                          inj_valid;
  sl_estop_inj_t                 inj;
  logic                          inj_ready;
  logic                          rx_event;
  sl_cfg_req_t                   cfg_req;
  sl_cfg_rsp_t                   cfg_rsp;

  sl_estop dut (
      .clk_i      (clk),
      .rst_n_i    (rst_n),
      .port_up_i  (port_up),
      .mask_i     (mask),
      .in_valid_i (in_valid),
      .in_i       (in_word),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_word),
      .out_ready_i(out_ready),
      .out_free_i (out_free),
      .inj_valid_i(inj_valid),
      .inj_i      (inj),
      .inj_ready_o(inj_ready),
      .rx_event_o (rx_event),
      .cfg_req_i  (cfg_req),
      .cfg_rsp_o  (cfg_rsp)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int     errors = 0;
  string  first_error = "";
  longint cycle = 0;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 30) $display("ERROR at %0t (cycle %0d): %s", $time, cycle, msg);
  endfunction

  function automatic string word_text(sl_estop_word_t w);
    return $sformatf(
        "{data %016h, bytes %0d, first %0b, last %0b, bad %0b}",
        w.data,
        w.nbytes,
        w.first,
        w.last,
        w.bad
    );
  endfunction

  // ===========================================================================
  // Knobs set by the tests
  // ===========================================================================

  logic           [NumPorts-1:0] link_want;
  int                            up_delay       [NumPorts];
  logic           [NumPorts-1:0] stall;
  logic           [NumPorts-1:0] mask_want;
  int                            jitter_pct;
  int                            tick_phase_set [NumPorts];
  bit                            tick_phase_req;
  wire_item_t                    wire_q         [NumPorts] [$];
  sl_estop_word_t                direct_q       [NumPorts] [$];
  sl_estop_inj_t                 inj_q          [       $];

  // ===========================================================================
  // Crossings and sinks, driven on falling edges
  // ===========================================================================

  logic           [NumPorts-1:0] link_up;
  int                            up_count       [NumPorts];
  int                            tick_acc       [NumPorts];
  sl_estop_word_t                xq             [NumPorts] [$];
  int                            sink_drained   [NumPorts];
  bit                            withhold       [NumPorts];

  // Written by the monitor at rising edges, read here
  logic           [NumPorts-1:0] in_taken;
  bit                            inj_taken;
  int                            sink_pushed    [NumPorts];

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      bit tick;

      // Link and port state
      if (!link_want[p] || !rst_n) begin
        link_up[p]  = 1'b0;
        port_up[p]  = 1'b0;
        up_count[p] = 0;
      end else if (!link_up[p]) begin
        link_up[p]  = 1'b1;
        up_count[p] = up_delay[p];
      end
      if (link_up[p]) begin
        if (up_count[p] > 0) up_count[p]--;
        else port_up[p] = 1'b1;
      end

      // Crossing: taken words leave, a link that is down holds nothing
      if (in_taken[p] && xq[p].size() > 0) void'(xq[p].pop_front());
      if (!link_up[p]) begin
        xq[p].delete();
        direct_q[p].delete();
      end
      while (direct_q[p].size() > 0) xq[p].push_back(direct_q[p].pop_front());

      // Port clock ticks
      if (tick_phase_req) tick_acc[p] = tick_phase_set[p];
      tick_acc[p] += CoreTenths;
      tick = (tick_acc[p] >= PortTenths);
      if (tick) tick_acc[p] -= PortTenths;
      if (tick && wire_q[p].size() > 0) begin
        wire_item_t item;
        item = wire_q[p].pop_front();
        if (!item.idle && link_up[p]) xq[p].push_back(item.word);
      end

      // Sink: the crossing toward the egress MAC, drained at line rate
      if (!link_up[p]) begin
        sink_drained[p] = sink_pushed[p];
      end else if (tick && !stall[p] && sink_pushed[p] > sink_drained[p]) begin
        sink_drained[p]++;
      end

      // Inputs of the design
      withhold[p] = (jitter_pct > 0) && (($urandom % 100) < jitter_pct);
      in_valid[p] = link_up[p] && (xq[p].size() > 0) && !withhold[p];
      in_word[p]  = (xq[p].size() > 0) ? xq[p][0] : '0;
      if (link_up[p]) begin
        int level;
        level        = sink_pushed[p] - sink_drained[p];
        out_free[p]  = FifoCntW'(SinkDepth - level);
        out_ready[p] = (level < SinkDepth);
      end else begin
        out_free[p]  = '0;
        out_ready[p] = 1'b0;
      end
    end
    tick_phase_req = 0;

    if (inj_taken && inj_q.size() > 0) void'(inj_q.pop_front());
    inj_valid = (inj_q.size() > 0);
    inj       = (inj_q.size() > 0) ? inj_q[0] : '0;
    mask      = mask_want;
  end

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef enum int {
    MwIdle,
    MwStop,
    MwSkip
  } mw_state_e;

  mw_state_e             mw_state      [      NumSrc];
  int                    mw_count      [      NumSrc];
  stop_rec               mw_cur        [      NumSrc];
  longint                wcyc          [      NumSrc] [$];
  stop_rec               src_stops     [      NumSrc] [$];
  stop_rec               exp_q         [    NumPorts] [$];
  stop_rec               all_stops     [           $];
  int                    next_stop_id;

  // Egress copies in progress
  bit                    in_copy       [    NumPorts];
  int                    cand          [    NumPorts] [$];
  sl_estop_word_t        got           [    NumPorts] [$];
  longint                copy_start    [    NumPorts];
  longint                last_out      [    NumPorts];

  // Shadow of the registers, updated when a write is answered
  bit                    sh_enable;
  logic           [31:0] sh_template   [TemplateRegs];

  // Counts for the counters and the checks
  int                    n_too_long;
  int                    n_bad_end;
  int                    n_trunc_seen;
  int                    n_drops;
  int                    n_abandoned;
  int                    n_ambiguous;
  int                    n_rx_expected;
  int                    n_rx_seen;
  int                    n_trunc_at    [    NumPorts];
  int                    n_copies_at   [    NumPorts];
  int                    n_words_at    [    NumPorts];
  int                    lat_checked;
  int                    lat_max;
  int                    lat_hist      [           8];

  function automatic void model_reset();
    for (int s = 0; s < NumSrc; s++) begin
      mw_state[s] = MwIdle;
      mw_count[s] = 0;
      mw_cur[s]   = null;
      wcyc[s].delete();
      src_stops[s].delete();
    end
    for (int e = 0; e < NumPorts; e++) begin
      exp_q[e].delete();
      in_copy[e] = 0;
      cand[e].delete();
      got[e].delete();
      n_trunc_at[e]  = 0;
      n_copies_at[e] = 0;
      n_words_at[e]  = 0;
      last_out[e]    = -100;
    end
    all_stops.delete();
    sh_enable = 0;
    for (int r = 0; r < TemplateRegs; r++) sh_template[r] = '0;
    n_too_long    = 0;
    n_bad_end     = 0;
    n_trunc_seen  = 0;
    n_drops       = 0;
    n_abandoned   = 0;
    n_ambiguous   = 0;
    n_rx_expected = 0;
    n_rx_seen     = 0;
  endfunction

  // ===========================================================================
  // Rules of the buffers
  // ===========================================================================

  // Word position pos of a source was written at or before a cycle
  function automatic bit written_by(int src, longint pos, longint by_cycle);
    return (pos < wcyc[src].size()) && (wcyc[src][pos] <= by_cycle);
  endfunction

  // A newer stop of the same source took the entry of x back: only possible
  // once four newer stops have arrived, and for the generator only after its
  // hold time
  function automatic bit reclaimed_by(stop_rec x, longint by_cycle);
    for (int i = x.index + EntriesPerSrc; i < src_stops[x.src].size(); i++) begin
      stop_rec y;
      y = src_stops[x.src][i];
      if (y.arrival > by_cycle) break;
      if (x.src != GenSrc || (y.arrival - x.arrival) >= HoldCycles) return 1;
    end
    return 0;
  endfunction

  // A copy that has not started may be dropped once its first word is gone
  function automatic bit droppable(stop_rec x, longint at);
    if (x.src != GenSrc && written_by(x.src, x.start_pos + RingWords, at - 2)) return 1;
    return reclaimed_by(x, at - 2);
  endfunction

  // A copy may end early after k words once the word it needed is gone
  function automatic bit cut_allowed(stop_rec x, int k, longint at);
    if (x.src != GenSrc && written_by(x.src, x.start_pos + k + RingWords, at - 2)) return 1;
    return reclaimed_by(x, at - 2);
  endfunction

  function automatic void store_word(int s, sl_estop_word_t w);
    mw_cur[s].words.push_back(w);
    wcyc[s].push_back(cycle);
  endfunction

  function automatic bit egress_idle(int e);
    return port_up[e] && !in_copy[e] && (exp_q[e].size() == 0) &&
        (sink_pushed[e] - sink_drained[e] < SinkDepth - 2) && (cycle - last_out[e] > 4);
  endfunction

  function automatic stop_rec new_stop(int s, logic [NumPorts-1:0] bound);
    stop_rec x;
    x = new();
    x.id = next_stop_id++;
    x.src = s;
    x.index = src_stops[s].size();
    x.arrival = cycle;
    x.start_pos = wcyc[s].size();
    x.bound = bound;
    x.pending = bound;
    x.idle = '0;
    for (int e = 0; e < NumPorts; e++) begin
      if (bound[e]) begin
        if (egress_idle(e)) x.idle[e] = 1'b1;
        exp_q[e].push_back(x);
      end
    end
    src_stops[s].push_back(x);
    all_stops.push_back(x);
    return x;
  endfunction

  // One ingress port at one rising edge
  function automatic void model_ingress(int p, bit taken, sl_estop_word_t w, bit up);
    logic [NumPorts-1:0] bound;
    if (taken && w.last) n_rx_expected++;
    if (!up) begin
      if (mw_state[p] == MwStop) store_word(p, CutWord);
      mw_state[p] = MwIdle;
      return;
    end
    if (!taken) return;
    if (mw_state[p] == MwStop) begin
      if (w.first) begin
        fail($sformatf("port %0d: test sent a first word inside a stop", p));
      end else if (mw_count[p] == StopMaxWords && !(w.last && w.nbytes == 0)) begin
        store_word(p, CutWord);
        n_too_long++;
        mw_state[p] = w.last ? MwIdle : MwSkip;
      end else begin
        store_word(p, w);
        mw_count[p]++;
        mw_state[p] = w.last ? MwIdle : MwStop;
      end
    end else if (w.first) begin
      bound = mask & port_up & ~(NumPorts'(1) << p);
      mw_cur[p] = new_stop(p, bound);
      store_word(p, w);
      mw_count[p] = 1;
      mw_state[p] = w.last ? MwIdle : MwStop;
    end else if (w.last) begin
      mw_state[p] = MwIdle;
    end
  endfunction

  // Words of an injected stop, from the template in effect when it was taken
  function automatic void model_inject(sl_estop_inj_t request);
    byte unsigned        bytes  [InjBytes];
    logic         [15:0] handle;
    stop_rec             x;
    for (int b = 0; b < InjBytes; b++) bytes[b] = sh_template[b/4][8*(b%4)+:8];
    handle = 16'(request.stream);
    bytes[14] = handle[15:8];
    bytes[15] = handle[7:0];
    bytes[16] = 8'(request.reason);
    x = new_stop(GenSrc, mask & port_up);
    for (int j = 0; j < (InjBytes + 7) / 8; j++) begin
      sl_estop_word_t w;
      w = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * j + b < InjBytes) w.data[8*b+:8] = bytes[8*j+b];
      end
      w.nbytes = (8 * j + 8 <= InjBytes) ? 4'd8 : 4'(InjBytes - 8 * j);
      w.first  = (j == 0);
      w.last   = (8 * j + 8 >= InjBytes);
      x.words.push_back(w);
    end
  endfunction

  // ===========================================================================
  // Egress copies
  // ===========================================================================

  function automatic void finish_copy(int e);
    int             idx;
    int             chosen;
    bit             cut;
    sl_estop_word_t w;
    stop_rec        x;
    idx    = got[e].size() - 1;
    w      = got[e][idx];
    chosen = -1;
    cut    = 0;
    for (int i = 0; i < cand[e].size(); i++) begin
      x = exp_q[e][cand[e][i]];
      if (x.words.size() > idx && x.words[idx] === w) begin
        chosen = cand[e][i];
        // The core may have cut the copy at the very word the ingress ended with
        if (w === CutWord && cut_allowed(x, idx, cycle)) n_ambiguous++;
        break;
      end
      if (w === CutWord && idx >= 1 && cut_allowed(x, idx, cycle)) begin
        chosen = cand[e][i];
        cut = 1;
        break;
      end
    end
    if (chosen < 0) begin
      x = exp_q[e][cand[e][0]];
      fail($sformatf(
           "egress %0d: copy of stop %0d from source %0d ends after %0d words with %s",
           e,
           x.id,
           x.src,
           idx,
           word_text(
               w
           )
           ));
      chosen = cand[e][0];
    end
    for (int j = 0; j < chosen; j++) begin
      exp_q[e][j].pending[e] = 1'b0;
      n_drops++;
    end
    x = exp_q[e][chosen];
    x.pending[e] = 1'b0;
    x.sent = 1;
    n_copies_at[e]++;
    if (cut) begin
      n_trunc_seen++;
      n_trunc_at[e]++;
    end
    if (x.idle[e]) begin
      int latency;
      latency = int'(copy_start[e] - x.arrival);
      lat_checked++;
      if (latency > lat_max) lat_max = latency;
      lat_hist[latency<7?latency : 7]++;
      if (latency > IdleLatencyMax) begin
        fail($sformatf(
             "egress %0d: stop %0d reached an idle egress after %0d cycles", e, x.id, latency));
      end
    end
    for (int j = 0; j <= chosen; j++) void'(exp_q[e].pop_front());
    in_copy[e] = 0;
    cand[e].delete();
    got[e].delete();
  endfunction

  function automatic void out_word_seen(int e, sl_estop_word_t w);
    int idx;
    int keep[$];
    if (w.last && w.bad) n_bad_end++;
    last_out[e] = cycle;
    n_words_at[e]++;
    if (!in_copy[e]) begin
      if (!w.first) begin
        fail($sformatf("egress %0d: word outside a stop %s", e, word_text(w)));
        return;
      end
      cand[e].delete();
      for (int i = 0; i < exp_q[e].size(); i++) begin
        stop_rec x;
        x = exp_q[e][i];
        if (x.words.size() > 0 && x.words[0] === w) cand[e].push_back(i);
        if (!droppable(x, cycle)) break;
      end
      if (cand[e].size() == 0) begin
        fail($sformatf("egress %0d: stop not expected, first word %s", e, word_text(w)));
        return;
      end
      in_copy[e] = 1;
      copy_start[e] = cycle;
      got[e].delete();
      got[e].push_back(w);
    end else begin
      got[e].push_back(w);
      idx = got[e].size() - 1;
      for (int i = 0; i < cand[e].size(); i++) begin
        stop_rec x;
        x = exp_q[e][cand[e][i]];
        if (x.words.size() > idx && (x.words[idx] === w || w === CutWord))
          keep.push_back(cand[e][i]);
      end
      if (keep.size() == 0) begin
        stop_rec x;
        x = exp_q[e][cand[e][0]];
        if (x.words.size() > idx) begin
          fail($sformatf(
               "egress %0d: stop %0d word %0d is %s, expected %s",
               e,
               x.id,
               idx,
               word_text(
                   w
               ),
               word_text(
                   x.words[idx]
               )
               ));
        end else begin
          fail($sformatf(
               "egress %0d: stop %0d word %0d %s before the ingress wrote it",
               e,
               x.id,
               idx,
               word_text(
                   w
               )
               ));
        end
        in_copy[e] = 0;
        return;
      end
      cand[e] = keep;
    end
    if (w.last) finish_copy(e);
  endfunction

  // A port that goes down gives up its copy and every stop waiting for it
  function automatic void abandon(int e);
    if (in_copy[e]) begin
      for (int i = 0; i < cand[e].size(); i++) exp_q[e][cand[e][i]].maybe_sent = 1;
      in_copy[e] = 0;
      cand[e].delete();
      got[e].delete();
    end
    for (int i = 0; i < exp_q[e].size(); i++) begin
      exp_q[e][i].pending[e] = 1'b0;
      exp_q[e][i].maybe_sent = 1;
      n_abandoned++;
    end
    exp_q[e].delete();
  endfunction

  // Injected stops that still hold a slot
  function automatic int gen_live();
    int live;
    live = 0;
    for (int i = 0; i < src_stops[GenSrc].size(); i++) begin
      if (src_stops[GenSrc][i].pending != '0) live++;
    end
    return live;
  endfunction

  // ===========================================================================
  // Monitor, at rising edges
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int gen_live_before;

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      in_taken[p] = in_valid[p] && in_ready[p];
      if (out_valid[p] && out_ready[p]) sink_pushed[p]++;
    end
    inj_taken = inj_valid && inj_ready;

    gen_live_before = gen_live();
    if (!rst_n) begin
      // The first edge applies the reset to flops that start unknown
      if (cycle > 1 && out_valid !== '0) fail("output during core reset");
    end else begin
      // Egresses first: a stop arriving at this edge cannot leave at it
      for (int e = 0; e < NumPorts; e++) begin
        if (!port_up[e]) begin
          abandon(e);
          if (out_valid[e]) fail($sformatf("egress %0d: word while the port is down", e));
        end else if (out_valid[e]) begin
          if (!out_ready[e]) fail($sformatf("egress %0d: word offered without room", e));
          out_word_seen(e, out_word[e]);
        end
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (in_valid[p] && !in_ready[p]) fail($sformatf("port %0d: ingress word refused", p));
        model_ingress(p, in_valid[p] && in_ready[p], in_word[p], port_up[p]);
      end

      if (inj_valid && inj_ready && sh_enable) model_inject(inj);
      if (inj_valid && !inj_ready) begin
        if (!sh_enable) fail("request refused while injection is off");
        else if (gen_live_before < EntriesPerSrc) begin
          fail($sformatf("request refused with %0d injected stops in flight", gen_live_before));
        end
      end

      if (rx_event) n_rx_seen++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Words of one stop frame as the receive MAC gives them, FCS removed
  function automatic void build_stop(int nbytes, int kind, int id, output sl_estop_word_t words[$]);
    byte unsigned bytes  [$];
    int           nwords;
    words.delete();
    for (int b = 0; b < nbytes; b++) begin
      if (b < 6) bytes.push_back(DaBytes[b]);
      else if (b == 6) bytes.push_back(8'(id >> 8));
      else if (b == 7) bytes.push_back(8'(id));
      else bytes.push_back(8'($urandom));
    end
    if (kind == KindClose) begin
      // Cut by the receive MAC: whole words, then an empty bad word
      while (bytes.size() % 8 != 0) bytes.push_back(8'($urandom));
    end
    nwords = (bytes.size() + 7) / 8;
    for (int j = 0; j < nwords; j++) begin
      sl_estop_word_t w;
      w = '0;
      for (int b = 0; b < 8 && 8 * j + b < bytes.size(); b++) w.data[8*b+:8] = bytes[8*j+b];
      w.nbytes = (8 * j + 8 <= bytes.size()) ? 4'd8 : 4'(bytes.size() - 8 * j);
      w.first  = (j == 0);
      w.last   = (j == nwords - 1) && (kind != KindClose);
      w.bad    = w.last && (kind == KindBad);
      words.push_back(w);
    end
    if (kind == KindClose) words.push_back(CutWord);
  endfunction

  function automatic void send_words(int p, sl_estop_word_t words[$], int gap = GapTicks);
    foreach (words[j]) wire_q[p].push_back('{idle: 1'b0, word: words[j]});
    repeat (gap) wire_q[p].push_back('{idle: 1'b1, word: '0});
  endfunction

  function automatic int send_stop(int p, int nbytes, int kind = KindGood, int gap = GapTicks);
    sl_estop_word_t words[$];
    int id;
    id = next_stop_id + 1000 * (p + 1) + ($urandom % 1000);
    build_stop(nbytes, kind, id, words);
    send_words(p, words, gap);
    return id;
  endfunction

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Waits until every queue is empty and the outputs have been quiet a while
  task automatic wait_quiet(int quiet = QuietCycles);
    int idle_for;
    idle_for = 0;
    while (idle_for < quiet) begin
      bit busy;
      @(negedge clk);
      busy = (inj_q.size() > 0) || (out_valid != '0);
      for (int p = 0; p < NumPorts; p++) begin
        if (wire_q[p].size() > 0 || xq[p].size() > 0 || direct_q[p].size() > 0) busy = 1;
      end
      idle_for = busy ? 0 : idle_for + 1;
    end
  endtask

  task automatic port_down(int p);
    @(negedge clk);
    link_want[p] = 1'b0;
    wire_q[p].delete();
  endtask

  task automatic port_up_after(int p, int delay);
    @(negedge clk);
    up_delay[p]  = delay;
    link_want[p] = 1'b1;
  endtask

  task automatic wait_port_up(int p);
    while (!port_up[p]) @(negedge clk);
  endtask

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  bit cfg_busy = 0;

  task automatic cfg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output bit err, output logic [31:0] rdata);
    int waited;
    waited = 0;
    while (cfg_busy) @(negedge clk);
    cfg_busy = 1;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = wdata;
    do begin
      @(negedge clk);
      waited++;
    end while (!cfg_rsp.done && waited < CfgTimeoutCycles);
    if (!cfg_rsp.done) fail($sformatf("no answer at 0x%05h", addr));
    err   = cfg_rsp.err;
    rdata = cfg_rsp.rdata;
    if (write && !err) begin
      if (addr == RegInjCtrl) sh_enable = wdata[0];
      if (addr >= RegTemplate && addr < RegTemplate + 4 * TemplateRegs) begin
        sh_template[(addr-RegTemplate)/4] = wdata;
      end
    end
    // The request is held through the edge that samples the answer
    @(negedge clk);
    if (cfg_rsp.done) fail("done held for more than one cycle");
    cfg_req = '0;
    @(negedge clk);
    cfg_busy = 0;
  endtask

  task automatic cfg_expect(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            input bit want_err, input logic [31:0] want_rdata);
    bit          err;
    logic [31:0] rdata;
    cfg_access(write, addr, wdata, err, rdata);
    if (err != want_err) begin
      fail($sformatf("access at 0x%05h: err %0d, want %0d", addr, err, want_err));
    end
    if (!write && !want_err && rdata !== want_rdata) begin
      fail($sformatf("read at 0x%05h: 0x%08h, want 0x%08h", addr, rdata, want_rdata));
    end
  endtask

  task automatic cfg_read(input logic [19:0] addr, output logic [31:0] rdata);
    bit err;
    cfg_access(0, addr, '0, err, rdata);
    if (err) fail($sformatf("read at 0x%05h answered an error", addr));
  endtask

  task automatic enable_injection(bit random_template);
    cfg_expect(1, RegInjCtrl, 32'h1, 0, 0);
    for (int r = 0; r < TemplateRegs; r++) begin
      cfg_expect(1, RegTemplate + 20'(4 * r), random_template ? $urandom : 32'(r * 32'h01010101), 0,
                 0);
    end
  endtask

  // ===========================================================================
  // Final checks
  // ===========================================================================

  // Counts a counter must hold, from the model and what left the outputs
  task automatic check_counters();
    int          fwd_min;
    int          fwd_max;
    int          inj_min;
    int          inj_max;
    int          trunc_min;
    int          trunc_max;
    logic [31:0] value;
    fwd_min = 0;
    fwd_max = 0;
    inj_min = 0;
    inj_max = 0;
    foreach (all_stops[i]) begin
      stop_rec x;
      x = all_stops[i];
      if (x.src == GenSrc) begin
        if (x.sent) inj_min++;
        if (x.sent || x.maybe_sent) inj_max++;
      end else begin
        if (x.sent) fwd_min++;
        if (x.sent || x.maybe_sent) fwd_max++;
      end
    end
    trunc_min = n_trunc_seen + n_drops;
    trunc_max = trunc_min + n_abandoned + n_ambiguous;

    cfg_read(RegForwarded, value);
    if (value < fwd_min || value > fwd_max) begin
      fail($sformatf("ESTOP_FORWARDED %0d, model %0d to %0d", value, fwd_min, fwd_max));
    end
    cfg_read(RegInjected, value);
    if (value < inj_min || value > inj_max) begin
      fail($sformatf("ESTOP_INJECTED %0d, model %0d to %0d", value, inj_min, inj_max));
    end
    cfg_read(RegTruncated, value);
    if (value < trunc_min || value > trunc_max) begin
      fail($sformatf("ESTOP_TRUNCATED %0d, model %0d to %0d", value, trunc_min, trunc_max));
    end
    cfg_read(RegTooLong, value);
    if (value != n_too_long) fail($sformatf("ESTOP_TOO_LONG %0d, model %0d", value, n_too_long));
    cfg_read(RegBadEnd, value);
    if (value != n_bad_end) fail($sformatf("ESTOP_BAD_END %0d, model %0d", value, n_bad_end));
    $display(
        "counters: forwarded %0d..%0d, injected %0d..%0d, truncated %0d..%0d, too long %0d, bad end %0d",
        fwd_min, fwd_max, inj_min, inj_max, trunc_min, trunc_max, n_too_long, n_bad_end);
  endtask

  // Every stop still expected must have lost its first word
  task automatic finish_test();
    for (int p = 0; p < NumPorts; p++) stall[p] = 0;
    wait_quiet();
    for (int e = 0; e < NumPorts; e++) begin
      if (in_copy[e]) fail($sformatf("egress %0d: copy never ended", e));
      for (int i = 0; i < exp_q[e].size(); i++) begin
        stop_rec x;
        x = exp_q[e][i];
        if (droppable(x, cycle)) begin
          n_drops++;
          x.pending[e] = 1'b0;
        end else begin
          fail($sformatf("egress %0d: stop %0d from source %0d never arrived", e, x.id, x.src));
        end
      end
      exp_q[e].delete();
    end
    check_counters();
    if (n_rx_seen != n_rx_expected) begin
      fail($sformatf("%0d received-stop events, model %0d", n_rx_seen, n_rx_expected));
    end
    $display("stops %0d, copies per egress %p, truncated %0d, dropped %0d, abandoned %0d",
             all_stops.size(), n_copies_at, n_trunc_seen, n_drops, n_abandoned);
    $display("first-word latency at idle egresses: %0d checked, at most %0d cycles, histogram %p",
             lat_checked, lat_max, lat_hist);
  endtask

  `include "tb_estop_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all_ports";
    cfg_req = '0;
    link_want = '1;
    mask_want = '1;
    stall = '0;
    jitter_pct = 0;
    tick_phase_req = 0;
    in_taken = '0;
    inj_taken = 0;
    next_stop_id = 1;
    lat_checked = 0;
    lat_max = 0;
    for (int i = 0; i < 8; i++) lat_hist[i] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      up_delay[p] = 0;
      up_count[p] = 0;
      tick_acc[p] = $urandom % PortTenths;
      tick_phase_set[p] = 0;
      sink_pushed[p] = 0;
      sink_drained[p] = 0;
    end
    model_reset();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int p = 0; p < NumPorts; p++) wait_port_up(p);
    repeat (2) @(negedge clk);

    run_test(test);
    finish_test();

    repeat (10) @(negedge clk);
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
