// =============================================================================
// tb_queue_mgr.sv: queue manager unit testbench
// =============================================================================

module tb_queue_mgr;
  import sl_pkg::*;
  import qm_tb_pkg::*;
  import seq_ref_pkg::*;
  import tb_verdict_pkg::*;

  // Result FIFO depth per context, used only to keep the lanes from blocking
  localparam int ResDepth = 4;
  localparam int SettleCycles = 5;
  localparam int CfgTimeout = 64;
  localparam int StartLatency = 6;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic           [ NumPorts-1:0] port_up;
  logic           [          1:0] res_valid;
  sl_cls_out_t                    res_data        [       2];
  logic           [          1:0] res_ready;
  logic                           done_valid;
  sl_frame_done_t                 done_data;
  logic                           done_ready;
  logic                           refset_valid;
  logic           [    CellW-1:0] refset_head;
  logic           [      PortW:0] refset_count;
  logic                           free_valid;
  sl_free_req_t                   free_data;
  logic                           free_ready;
  logic                           rd_done_valid;
  sl_rd_done_t                    rd_done_data;
  logic           [  TxSentW-1:0] tx_frames       [NumPorts];
  logic           [       LenW:0] tx_bytes        [NumPorts];
  logic           [  TxLostW-1:0] tx_lost         [NumPorts];
  logic           [ NumPorts-1:0] rx_refused;
  logic           [ NumPorts-1:0] rx_lost;
  logic           [NumQueues-1:0] q_nonempty      [NumPorts];
  logic           [     LenW-1:0] q_head_len      [NumPorts] [NumQueues];
  logic           [ NumPorts-1:0] deq_valid;
  logic           [   QueueW-1:0] deq_queue       [NumPorts];
  logic           [ NumPorts-1:0] deq_preemptable;
  logic           [ NumPorts-1:0] rd_start_valid;
  sl_rd_start_t                   rd_start        [NumPorts];
  sl_cfg_req_t                    cfg_req;
  sl_cfg_rsp_t                    cfg_rsp;
  sl_cfg_req_t                    seq_cfg_req;
  sl_cfg_rsp_t                    seq_cfg_rsp;
  logic                           oc_valid;
  sl_wd_outcome_t                 oc_data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sl_queue_mgr dut (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .port_up_i        (port_up),
      .res_valid_i      (res_valid),
      .res_i            (res_data),
      .res_ready_o      (res_ready),
      .done_valid_i     (done_valid),
      .done_i           (done_data),
      .done_ready_o     (done_ready),
      .refset_valid_o   (refset_valid),
      .refset_head_o    (refset_head),
      .refset_count_o   (refset_count),
      .free_valid_o     (free_valid),
      .free_o           (free_data),
      .free_ready_i     (free_ready),
      .rd_done_valid_i  (rd_done_valid),
      .rd_done_i        (rd_done_data),
      .tx_frames_i      (tx_frames),
      .tx_bytes_i       (tx_bytes),
      .tx_lost_i        (tx_lost),
      .rx_refused_i     (rx_refused),
      .rx_lost_i        (rx_lost),
      .q_nonempty_o     (q_nonempty),
      .q_head_len_o     (q_head_len),
      .deq_valid_i      (deq_valid),
      .deq_queue_i      (deq_queue),
      .deq_preemptable_i(deq_preemptable),
      .rd_start_valid_o (rd_start_valid),
      .rd_start_o       (rd_start),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp),
      .seq_cfg_req_i    (seq_cfg_req),
      .seq_cfg_rsp_o    (seq_cfg_rsp),
      .oc_valid_o       (oc_valid),
      .oc_o             (oc_data)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  int                         now;
  int                         errors;
  int                         max_cycles;
  string                      test_name;

  // stimulus knobs
  bit                         gen_auto;
  bit                         gen_pause;
  bit                         hold_done;
  bit                         deq_pause;
  bit                         rd_pause;
  logic        [NumPorts-1:0] deq_block;
  int                         done_rate;
  int                         free_rate;
  int                         deq_rate;
  int                         err_rate;
  int                         lost_rate;
  int                         stale_rate;
  int                         late_rate;
  int                         wd_rate;
  int                         nodest_rate;
  int                         queue_span;
  int                         max_cells;
  int                         lane_pressure;

  // frames
  qm_frame                    frames          [int];
  qm_frame                    done_q          [       $];
  qm_frame                    inflight        [       $];
  int                         next_id;
  int                         next_head;
  bit                         live_head       [int];
  int                         frame_num       [  NumCtx];

  // result lanes
  res_item_t                  pend_res        [  NumCtx] [        $];
  int                         res_next_idx    [  NumCtx];
  int                         delivered       [  NumCtx];
  int                         consumed        [  NumCtx];
  res_item_t                  lane_item       [       2];
  // results taken by the design and not yet joined, with their index
  res_item_t                  held_res        [  NumCtx] [        $];
  int                         held_idx        [  NumCtx] [        $];
  bit                         lane_busy       [       2];
  bit                         lane_safe       [       2];
  int                         lane_ctx        [       2];

  // model queues and counters
  model_desc_t                mq              [NumPorts] [NumQueues] [$];
  longint                     occ             [NumPorts] [NumQueues];
  longint                     limit           [NumPorts] [NumQueues];
  int                         frz             [NumPorts] [NumQueues];
  int                         frz_acc         [NumPorts] [NumQueues];
  int                         frz_full        [NumPorts] [NumQueues];
  int                         last_deq        [NumPorts] [NumQueues];
  bit                         port_up_m       [NumPorts];
  int                         flush_left      [NumPorts] [NumQueues];
  int                         port_since      [NumPorts];
  longint                     c_rx_frames     [NumPorts];
  longint                     c_rx_bytes      [NumPorts];
  longint                     c_drop_err      [NumPorts];
  longint                     c_drop_ovf      [NumPorts];
  longint                     c_drop_nodest   [NumPorts];
  longint                     c_tx_frames     [NumPorts];
  longint                     c_tx_bytes      [NumPorts];
  longint                     c_drop_down     [NumPorts];
  longint                     c_drop_full     [NumPorts] [NumQueues];
  longint                     pair_total;

  // expectations
  int                         exp_free        [int];
  int                         exp_refset_head [       $];
  int                         exp_refset_count[       $];
  deq_exp_t                   exp_start       [NumPorts] [        $];
  rd_pend_t                   rd_pend         [       $];
  int                         rd_sel;
  int                         last_rd_done;
  int                         head_owner      [int];

  // configuration driver
  cfg_acc_t                   cfg_q           [       $];
  bit                         cfg_active;
  bit                         cfg_to_seq;
  bit                         cfg_drop;
  int                         cfg_start;
  int                         cfg_next;

  // handshake flags from the last observation
  bit                         done_taken;
  bit                         lane_taken      [       2];

  // coverage tallies
  int                         n_full;
  int                         n_down_enq;
  int                         n_flushed;
  int                         n_multicast;
  int                         n_stale;
  int                         n_wait;
  int                         n_refill_check;
  int                         n_abandoned;
  int                         n_tx_lost;
  int                         n_refused;
  int                         n_rx_lost;
  int                         n_lane_block;
  int                         n_up_flushed;
  int                         n_behind;

  // ===========================================================================
  // Reporting
  // ===========================================================================

  localparam int unsigned MaxErrors = 100;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", now, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // ===========================================================================
  // Sequence unit reference and stream outcomes
  // ===========================================================================

  seq_ref         sref;
  sl_wd_outcome_t exp_oc          [$];
  // failed outcomes of voided on-time results, in no fixed order
  sl_wd_outcome_t exp_void        [$];
  int             n_void_outcomes;
  bit             stream_override;
  sl_fwd_result_t stream_res;
  int             n_recovery;
  int             n_numbered;
  int             n_outcomes;

  // ===========================================================================
  // Frame generation
  // ===========================================================================

  function automatic int alloc_head();
    int h;
    do begin
      h = next_head;
      next_head = (next_head + 1) % NumCells;
    end while (live_head.exists(
        h
    ));
    live_head[h] = 1'b1;
    return h;
  endfunction

  function automatic int ctx_index(int port, bit pre);
    return port * NumClasses + int'(pre);
  endfunction

  // Addresses that the register block sends to the sequence unit
  function automatic bit is_seq_addr(logic [CfgAddrW-1:0] addr);
    if (addr[19:8] == 12'h003) return 1'b1;
    if (addr[19:17] == 3'b001 && addr[5:3] == 3'b111) return 1'b1;
    return addr[19:16] == 4'h6 && addr[5];
  endfunction

  function automatic void push_result(int ctx, sl_cls_out_t item, int release_at, bit stale = 0);
    res_item_t r;
    r.item = item;
    r.release_at = release_at;
    r.stale = stale;
    pend_res[ctx].push_back(r);
    res_next_idx[ctx]++;
  endfunction

  // An on-time result that no frame takes is voided, and its frame is
  // reported to the watchdog as failed (interface section 9.2)
  function automatic void expect_void(sl_fwd_result_t r);
    if (r.is_stream && r.wd_pending) begin
      exp_void.push_back('{stream: r.stream, pending: 1'b1, window: r.wd_window,
                         reason: DropFrameErr});
    end
  endfunction

  // A result taken while its port is down, or a stale one, is voided. Any
  // other is held until its frame passes the join or the port goes down.
  function automatic void take_result(int ctx, res_item_t r);
    if (r.stale || !port_up[r.item.port]) begin
      expect_void(r.item.result);
    end else begin
      held_res[ctx].push_back(r);
      held_idx[ctx].push_back(delivered[ctx]);
    end
  endfunction

  // Builds a frame end with its result; results (and stale ones ahead of it)
  // go to the classifier lanes, the frame end to the done queue.
  function automatic qm_frame make_frame(int port, bit pre, logic [NumPorts-1:0] mask, int queue,
                                         int ncells, sl_rx_err_e err, bit hdr_lost, bit no_result,
                                         int nstale, int res_delay);
    qm_frame     f;
    sl_cls_out_t item;
    int          ctx;
    // An abort follows a port reset, which flushed its result, and the join
    // neither waits for nor takes a result for it
    if (err == RxErrAbort) no_result = 1'b1;
    f = new(next_id++);
    ctx = ctx_index(port, pre);
    f.port = port;
    f.preemptable = pre;
    f.frame_num = frame_num[ctx];
    frame_num[ctx] = (frame_num[ctx] + 1) % 256;
    f.ncells = ncells;
    if (ncells == 0) f.len = (err == RxErrNone) ? 0 : $urandom_range(0, 21);
    else f.len = (ncells - 1) * CellBytes + $urandom_range(1, CellBytes);
    f.head = alloc_head();
    head_owner[f.head] = f.id;
    f.err = err;
    f.hdr_lost = hdr_lost;
    f.no_result = no_result;
    f.res = '0;
    f.res.frame_num = FrameNumW'(f.frame_num);
    f.res.egress_mask = mask;
    f.res.queue_id = QueueW'(queue);
    f.res.is_stream = 1'($urandom_range(0, 1));
    f.res.stream = StreamW'($urandom);
    f.res.tag_mask = NumPorts'($urandom);
    f.res.rtag_valid = 1'($urandom_range(0, 1));
    f.res.rtag_seq = SeqW'($urandom);
    f.res.seq_gen = 1'($urandom_range(0, 1));
    f.res.seq_recover = 1'($urandom_range(0, 1));
    f.res.verdict = sl_verdict_e'($urandom_range(0, 5));
    f.res.drop_on_verdict = ($urandom_range(0, 99) < wd_rate);
    f.res.wd_pending = 1'($urandom_range(0, 1));
    f.res.wd_window = WdWinW'($urandom);
    if (stream_override) begin
      f.res.is_stream = stream_res.is_stream;
      f.res.stream = stream_res.stream;
      f.res.tag_mask = stream_res.tag_mask;
      f.res.rtag_valid = stream_res.rtag_valid;
      f.res.rtag_seq = stream_res.rtag_seq;
      f.res.seq_gen = stream_res.seq_gen;
      f.res.seq_recover = stream_res.seq_recover;
      f.res.drop_on_verdict = stream_res.drop_on_verdict;
    end
    f.cand = '0;
    f.cand_queue = queue;
    if (!hdr_lost && !no_result) begin
      f.cand = mask & ~(NumPorts'(1) << port);
      for (int s = 0; s < nstale; s++) begin
        item.port = PortW'(port);
        item.preemptable = pre;
        item.result = f.res;
        item.result.frame_num = FrameNumW'((f.frame_num + 255 - $urandom_range(0, 60)) % 256);
        item.result.egress_mask = NumPorts'($urandom);
        push_result(ctx, item, now, 1'b1);
        n_stale++;
      end
      item.port = PortW'(port);
      item.preemptable = pre;
      item.result = f.res;
      f.res_idx = res_next_idx[ctx];
      push_result(ctx, item, now + res_delay);
    end
    frames[f.id] = f;
    done_q.push_back(f);
    return f;
  endfunction

  function automatic sl_rx_err_e random_err();
    int k;
    k = $urandom_range(0, 6);
    case (k)
      0: return RxErrRunt;
      1: return RxErrOversize;
      2: return RxErrCrc;
      3: return RxErrXgmii;
      4: return RxErrFragment;
      5: return RxErrAbort;
      default: return RxErrOverflow;
    endcase
  endfunction

  function automatic logic [NumPorts-1:0] random_mask(int port);
    int k;
    logic [NumPorts-1:0] m;
    k = $urandom_range(0, 99);
    if (k < nodest_rate) return ($urandom_range(0, 1) != 0) ? '0 : (NumPorts'(1) << port);
    if (k < 55) return NumPorts'(1) << $urandom_range(0, NumPorts - 1);
    if (k < 80) return '1;
    m = NumPorts'($urandom);
    return m;
  endfunction

  function automatic void gen_random_frame();
    int port;
    bit pre;
    sl_rx_err_e err;
    bit lost;
    int ncells;
    int tries;
    tries = 0;
    do begin
      port = $urandom_range(0, NumPorts - 1);
      tries++;
    end while (!port_up_m[port] && tries < 50);
    if (!port_up_m[port]) return;
    pre  = 1'($urandom_range(0, 1));
    err  = RxErrNone;
    lost = 1'b0;
    if ($urandom_range(0, 99) < err_rate) err = random_err();
    if ($urandom_range(0, 99) < lost_rate) begin
      lost = 1'b1;
      if (err == RxErrNone) err = RxErrOverflow;
    end
    ncells = $urandom_range(1, max_cells);
    if (err != RxErrNone && $urandom_range(0, 3) == 0) ncells = 0;
    void'(make_frame(
        port,
        pre,
        random_mask(
            port
        ),
        $urandom_range(
            0, queue_span - 1
        ),
        ncells,
        err,
        lost,
        1'b0,
        ($urandom_range(
            0, 99
        ) < stale_rate) ? $urandom_range(
            1, 2
        ) : 0,
        ($urandom_range(
            0, 99
        ) < late_rate) ? $urandom_range(
            10, 40
        ) : $urandom_range(
            0, 3)
    ));
  endfunction

  // ===========================================================================
  // Model of the enqueue rules
  // ===========================================================================

  function automatic bit is_frame_err(sl_rx_err_e e);
    return e inside {RxErrRunt, RxErrOversize, RxErrCrc, RxErrXgmii, RxErrFragment, RxErrAbort};
  endfunction

  function automatic int popcount(logic [NumPorts-1:0] m);
    int n;
    n = 0;
    for (int p = 0; p < NumPorts; p++) n += int'(m[p]);
    return n;
  endfunction

  function automatic void retire_if_done(qm_frame f);
    int open;
    if (f.retired) return;
    open = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (f.dest[p] && f.fate[p] == 0) open++;
    end
    if (open == 0 && !exp_free.exists(f.head)) begin
      f.retired = 1'b1;
      live_head.delete(f.head);
    end
  endfunction

  function automatic void add_fate(int id, int p);
    qm_frame f;
    f = frames[id];
    f.fate[p]++;
    if (f.fate[p] != 1) fail($sformatf("frame %0d has %0d outcomes at port %0d", id, f.fate[p], p));
    if (!f.dest[p])
      fail($sformatf("frame %0d has an outcome at port %0d outside its destinations", id, p));
    retire_if_done(f);
  endfunction

  function automatic void model_take(qm_frame f);
    logic [NumPorts-1:0] dest;
    logic [NumPorts-1:0] accept;
    int q;
    int n;
    model_desc_t d;

    c_rx_frames[f.port]++;
    c_rx_bytes[f.port] += longint'(f.len);
    f.dest = '0;
    dest = f.res.egress_mask & ~(NumPorts'(1) << f.port);
    q = int'(f.res.queue_id);

    f.numbered = 1'b0;
    if (is_frame_err(f.err)) begin
      c_drop_err[f.port]++;
      f.reason = DropFrameErr;
    end else if (f.err == RxErrOverflow || f.hdr_lost || f.no_result) begin
      c_drop_ovf[f.port]++;
      f.reason = DropOverflow;
    end else if (dest == '0) begin
      c_drop_nodest[f.port]++;
      f.reason = DropNoDest;
    end else if (f.res.drop_on_verdict &&
                 (f.res.verdict == VerdictEarly || f.res.verdict == VerdictLate)) begin
      // watchdog drop, counted per stream once that region exists
      f.reason = DropWatchdog;
    end else begin
      // Recovery judges tagged frames of its streams. A frame that passes
      // takes the next generated number of its stream.
      f.reason = DropNone;
      if (f.res.is_stream && f.res.seq_recover && f.res.rtag_valid) begin
        if (ref_discards(sref.judge(int'(f.res.stream), int'(f.res.rtag_seq)))) begin
          f.reason = DropRecovery;
          n_recovery++;
        end
      end
      if (f.reason == DropNone) begin
        f.dest = dest;
        if (f.res.is_stream && f.res.seq_gen) begin
          f.numbered = 1'b1;
          f.number   = sref.take_number(int'(f.res.stream));
          n_numbered++;
        end
      end
    end

    // Every stream frame with a result reports its outcome to the watchdog
    if (!f.hdr_lost && !f.no_result && f.res.is_stream) begin
      sl_wd_outcome_t oc;
      oc.stream  = f.res.stream;
      oc.pending = f.res.wd_pending;
      oc.window  = f.res.wd_window;
      oc.reason  = f.reason;
      exp_oc.push_back(oc);
    end

    accept = '0;
    f.refused = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (f.dest[p]) begin
        if (!port_up_m[p]) begin
          c_drop_down[p]++;
          n_down_enq++;
          f.fate[p]++;
        end else if (mq[p][q].size() >= DescPerQueue || occ[p][q] + longint'(f.ncells) > limit[p][q]) begin
          f.refused[p] = 1'b1;
          c_drop_full[p][q]++;
          n_full++;
          f.fate[p]++;
        end else begin
          accept[p] = 1'b1;
          if (port_marked(p)) n_behind++;
        end
      end
    end
    pair_total += longint'(popcount(f.dest));

    n = popcount(accept);
    f.accepted = accept;
    for (int p = 0; p < NumPorts; p++) begin
      if (accept[p]) begin
        d.desc.head = CellW'(f.head);
        d.desc.len = LenW'(f.len);
        d.desc.multicast = (n > 1);
        d.desc.is_stream = f.res.is_stream;
        d.desc.stream = f.res.stream;
        d.desc.insert_tag = f.res.tag_mask[p];
        d.desc.seq = f.numbered ? SeqW'(f.number) : (f.res.rtag_valid ? f.res.rtag_seq : '0);
        d.desc.ingress_port = PortW'(f.port);
        d.ncells = f.ncells;
        d.frame_id = f.id;
        mq[p][q].push_back(d);
        occ[p][q] += longint'(f.ncells);
      end
    end
    if (n >= 2) begin
      exp_refset_head.push_back(f.head);
      exp_refset_count.push_back(n);
      n_multicast++;
    end
    if (n == 0 && f.ncells > 0) exp_free[f.head] = f.ncells;
    retire_if_done(f);
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================

  function automatic bit lane_pick(int lane, output int ctx);
    int start;
    int c;
    int extra;
    start = $urandom_range(0, NumCtx - 1);
    for (int k = 0; k < NumCtx; k++) begin
      c = (start + k) % NumCtx;
      if (pend_res[c].size() == 0) continue;
      if (pend_res[c][0].release_at > now) continue;
      if (lane_busy[1-lane] && lane_ctx[1-lane] == c && lane == 0) continue;
      extra = (lane == 1 && lane_busy[0] && lane_ctx[0] == c) ? 1 : 0;
      lane_safe[lane] = (delivered[c] - consumed[c] + extra) < ResDepth;
      if (!lane_safe[lane] && (lane == 0 || $urandom_range(0, 99) >= lane_pressure)) continue;
      ctx = c;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drive();
    int c;
    // done
    if (done_taken) begin
      done_valid = 1'b0;
      done_taken = 1'b0;
    end
    if (!done_valid && !hold_done && done_q.size() > 0 && $urandom_range(0, 99) < done_rate) begin
      done_valid = 1'b1;
      done_data.port = PortW'(done_q[0].port);
      done_data.preemptable = done_q[0].preemptable;
      done_data.head = (done_q[0].ncells == 0) ? CellW'($urandom) : CellW'(done_q[0].head);
      done_data.ncells = FrameCellW'(done_q[0].ncells);
      done_data.fend.frame_num = FrameNumW'(done_q[0].frame_num);
      done_data.fend.len = LenW'(done_q[0].len);
      done_data.fend.err = done_q[0].err;
      done_data.fend.hdr_lost = done_q[0].hdr_lost;
    end

    // classifier lanes
    for (int l = 0; l < 2; l++) begin
      if (lane_taken[l]) begin
        lane_busy[l]  = 1'b0;
        lane_taken[l] = 1'b0;
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (!lane_busy[l] && $urandom_range(0, 99) < 80 && lane_pick(l, c)) begin
        lane_busy[l] = 1'b1;
        lane_ctx[l]  = c;
        res_data[l]  = pend_res[c][0].item;
        lane_item[l] = pend_res[c][0];
        void'(pend_res[c].pop_front());
      end
    end
    for (int l = 0; l < 2; l++) res_valid[l] = lane_busy[l];

    // scheduler
    for (int p = 0; p < NumPorts; p++) begin
      deq_valid[p] = 1'b0;
      if (deq_pause || deq_block[p] || !port_up_m[p] || !port_up[p] || port_marked(p)) continue;
      if (exp_start[p].size() >= 2 || $urandom_range(0, 99) >= deq_rate) continue;
      begin
        int start;
        int q;
        bit found;
        bit want_empty;
        found = 1'b0;
        want_empty = ($urandom_range(0, 99) < 3);
        start = $urandom_range(0, NumQueues - 1);
        for (int k = 0; k < NumQueues && !found; k++) begin
          q = (start + k) % NumQueues;
          // A pop can only help a frame still in the pipeline, so it may
          // overlap frames that the model accepted but not one it refused.
          // The popped entry must already be in the ring.
          if (want_empty) begin
            if (frz[p][q] != 0 || mq[p][q].size() != 0) continue;
          end else begin
            if (frz_full[p][q] != 0 || mq[p][q].size() <= frz_acc[p][q]) continue;
          end
          found = 1'b1;
          deq_valid[p] = 1'b1;
          deq_queue[p] = QueueW'(q);
          deq_preemptable[p] = 1'($urandom_range(0, 1));
        end
      end
    end

    // reader completions
    rd_done_valid = 1'b0;
    if (!rd_pause && rd_pend.size() > 0 && $urandom_range(0, 99) < 70) begin
      for (int i = 0; i < rd_pend.size(); i++) begin
        if (rd_pend[i].due <= now && frz_full[rd_pend[i].port][rd_pend[i].queue] == 0) begin
          rd_done_valid = 1'b1;
          rd_sel = i;
          rd_done_data.port = PortW'(rd_pend[i].port);
          rd_done_data.queue_id = QueueW'(rd_pend[i].queue);
          rd_done_data.ncells = FrameCellW'(rd_pend[i].ncells);
          rd_done_data.len = LenW'(rd_pend[i].len);
          rd_done_data.abandoned = !port_up_m[rd_pend[i].port];
          break;
        end
      end
    end

    // The port reports a completed frame as sent, or now and then as lost in
    // its transmit crossing, and refuses a received frame now and then
    rx_refused = '0;
    rx_lost    = '0;
    for (int p = 0; p < NumPorts; p++) begin
      tx_frames[p] = '0;
      tx_bytes[p]  = '0;
      tx_lost[p]   = '0;
      if (!rd_pause && $urandom_range(0, 99) == 0) begin
        rx_refused[p] = 1'b1;
      end
      if (!rd_pause && $urandom_range(0, 199) == 0) begin
        rx_lost[p] = 1'b1;
      end
    end
    if (rd_done_valid && !rd_done_data.abandoned) begin
      if ($urandom_range(0, 7) == 0) begin
        tx_lost[rd_done_data.port] = TxLostW'(1);
      end else begin
        tx_frames[rd_done_data.port] = TxSentW'(1);
        tx_bytes[rd_done_data.port]  = (LenW + 1)'(rd_done_data.len);
      end
    end

    free_ready = ($urandom_range(0, 99) < free_rate);

    // configuration bus, routed as the register block does
    if (cfg_drop) begin
      cfg_req.valid = 1'b0;
      seq_cfg_req.valid = 1'b0;
      cfg_drop = 1'b0;
    end
    if (!cfg_active && cfg_q.size() > 0 && now >= cfg_next) begin
      sl_cfg_req_t req;
      cfg_active = 1'b1;
      cfg_start  = now;
      cfg_to_seq = is_seq_addr(cfg_q[0].addr);
      req.valid  = 1'b1;
      req.write  = cfg_q[0].write;
      req.addr   = cfg_q[0].addr;
      req.wdata  = cfg_q[0].wdata;
      if (cfg_to_seq) seq_cfg_req = req;
      else cfg_req = req;
    end

    if (gen_auto && !gen_pause && done_q.size() < 6) gen_random_frame();
  endfunction

  // ===========================================================================
  // Observe
  // ===========================================================================

  function automatic void observe_reader();
    // dequeues issued in this cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (deq_valid[p]) begin
        int q;
        q = int'(deq_queue[p]);
        last_deq[p][q] = now;
        if (mq[p][q].size() > 0) begin
          deq_exp_t e;
          e.start.desc = mq[p][q][0].desc;
          e.start.queue_id = QueueW'(q);
          e.start.preemptable = deq_preemptable[p];
          e.ncells = mq[p][q][0].ncells;
          e.frame_id = mq[p][q][0].frame_id;
          e.issued = now;
          exp_start[p].push_back(e);
          void'(mq[p][q].pop_front());
        end
      end
    end

    // completion sent in this cycle
    if (rd_done_valid) begin
      int i;
      int p;
      int q;
      i = rd_sel;
      p = rd_pend[i].port;
      q = rd_pend[i].queue;
      occ[p][q] -= longint'(rd_pend[i].ncells);
      if (rd_done_data.abandoned) begin
        c_drop_down[p]++;
        n_abandoned++;
      end else if (tx_lost[p] != '0) begin
        c_drop_down[p]++;
        n_tx_lost++;
      end else begin
        c_tx_frames[p]++;
        c_tx_bytes[p] += longint'(rd_pend[i].len);
      end
      add_fate(rd_pend[i].frame_id, p);
      rd_pend.delete(i);
      last_rd_done = now;
    end

    // frames refused at ingress
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_refused[p]) begin
        c_rx_frames[p]++;
        c_drop_ovf[p]++;
        n_refused++;
      end
      if (rx_lost[p]) begin
        c_rx_frames[p]++;
        c_drop_err[p]++;
        n_rx_lost++;
      end
    end

    // read starts
    for (int p = 0; p < NumPorts; p++) begin
      if (rd_start_valid[p]) begin
        if (exp_start[p].size() == 0) begin
          fail($sformatf("port %0d: read start without a dequeue of a filled queue", p));
        end else begin
          deq_exp_t e;
          rd_pend_t r;
          e = exp_start[p].pop_front();
          if (rd_start[p] !== e.start) begin
            fail($sformatf("port %0d: read start %p, expected %p", p, rd_start[p], e.start));
          end
          r.port = p;
          r.queue = int'(e.start.queue_id);
          r.ncells = e.ncells;
          r.len = int'(e.start.desc.len);
          r.frame_id = e.frame_id;
          r.due = now + $urandom_range(1, 25);
          rd_pend.push_back(r);
        end
      end
      if (exp_start[p].size() > 0 && now - exp_start[p][0].issued > StartLatency) begin
        fail($sformatf(
             "port %0d: read start missing for the dequeue at %0d", p, exp_start[p][0].issued));
        void'(exp_start[p].pop_front());
      end
    end
  endfunction

  function automatic void observe_free();
    int h;
    bit found;
    if (!(free_valid && free_ready)) return;
    h = int'(free_data.head);
    if (exp_free.exists(h)) begin
      if (int'(free_data.ncells) != exp_free[h] || free_data.multicast !== 1'b0) begin
        fail($sformatf("free of head %0d: %p, expected %0d cells unicast", h, free_data, exp_free[h]
             ));
      end
      exp_free.delete(h);
      retire_if_done(frames[head_owner[h]]);
      return;
    end
    // a flushed descriptor, marked when its port went down
    found = 1'b0;
    for (int p = 0; p < NumPorts && !found; p++) begin
      for (int q = 0; q < NumQueues && !found; q++) begin
        if (flush_left[p][q] > 0 && int'(mq[p][q][0].desc.head) == h) begin
          found = 1'b1;
          if (int'(free_data.ncells) != mq[p][q][0].ncells ||
              free_data.multicast !== mq[p][q][0].desc.multicast) begin
            fail($sformatf(
                 "flush free of head %0d: %p, expected %0d cells multicast %0d",
                 h,
                 free_data,
                 mq[p][q][0].ncells,
                 mq[p][q][0].desc.multicast
                 ));
          end
          occ[p][q] -= longint'(mq[p][q][0].ncells);
          c_drop_down[p]++;
          n_flushed++;
          if (port_up_m[p]) n_up_flushed++;
          flush_left[p][q]--;
          add_fate(mq[p][q][0].frame_id, p);
          void'(mq[p][q].pop_front());
        end
      end
    end
    if (!found) fail($sformatf("unexpected free of head %0d: %p", h, free_data));
  endfunction

  function automatic void observe_cfg();
    cfg_acc_t a;
    sl_cfg_rsp_t rsp;
    if ((cfg_rsp.done && !(cfg_active && !cfg_to_seq)) ||
        (seq_cfg_rsp.done && !(cfg_active && cfg_to_seq))) begin
      fail("configuration answer without an access");
    end
    if (!cfg_active) return;
    rsp = cfg_to_seq ? seq_cfg_rsp : cfg_rsp;
    if (!rsp.done) begin
      if (now - cfg_start > CfgTimeout) begin
        fail($sformatf("no configuration answer for address 0x%05h", cfg_q[0].addr));
        cfg_active = 1'b0;
        cfg_drop   = 1'b1;
        void'(cfg_q.pop_front());
      end
      return;
    end
    a = cfg_q.pop_front();
    cfg_active = 1'b0;
    cfg_drop = 1'b1;
    cfg_next = now + 2;
    if (rsp.err !== a.exp_err) begin
      fail($sformatf(
           "address 0x%05h write %0d: err %0b, expected %0b", a.addr, a.write, rsp.err, a.exp_err));
    end else if (a.check_data && rsp.rdata !== a.exp_data) begin
      fail($sformatf("address 0x%05h: read 0x%08h, expected 0x%08h", a.addr, rsp.rdata, a.exp_data
           ));
    end
    if (a.write && !a.exp_err && a.limit_port >= 0) begin
      limit[a.limit_port][a.limit_queue] = longint'(a.wdata) & ((64'd1 << CellCntW) - 1);
    end
    if (a.write && !a.exp_err && a.seq_ctrl_stream >= 0) begin
      sref.write_ctrl(a.seq_ctrl_stream, a.wdata);
    end
  endfunction

  function automatic void observe_state();
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_up_m[p] || now - port_since[p] < 4 || port_marked(p)) continue;
      for (int q = 0; q < NumQueues; q++) begin
        if (frz[p][q] != 0 || now - last_deq[p][q] < 3) continue;
        if (q_nonempty[p][q] !== (mq[p][q].size() > 0)) begin
          fail(
              $sformatf(
              "queue %0d.%0d: nonempty %b, model holds %0d", p, q, q_nonempty[p][q], mq[p][q].size()
              ));
        end else if (mq[p][q].size() > 0) begin
          n_refill_check++;
          if (q_head_len[p][q] !== mq[p][q][0].desc.len) begin
            fail($sformatf(
                 "queue %0d.%0d: head length %0d, expected %0d",
                 p,
                 q,
                 q_head_len[p][q],
                 mq[p][q][0].desc.len
                 ));
          end
        end
      end
    end
  endfunction

  function automatic void observe();
    // lanes
    for (int l = 0; l < 2; l++) begin
      if (res_valid[l]) begin
        if (res_ready[l]) begin
          lane_taken[l] = 1'b1;
          take_result(lane_ctx[l], lane_item[l]);
          delivered[lane_ctx[l]]++;
        end else begin
          n_lane_block++;
          if (lane_safe[l])
            fail($sformatf("lane %0d refused with room in context %0d", l, lane_ctx[l]));
        end
      end
    end

    // reader side first: it acts on the state ahead of a frame taken now
    observe_reader();

    // frame end taken
    if (done_valid && done_ready) begin
      qm_frame f;
      f = done_q.pop_front();
      done_taken = 1'b1;
      f.hs_cycle = now;
      if (f.cand != '0) begin
        for (int p = 0; p < NumPorts; p++) if (f.cand[p]) frz[p][f.cand_queue]++;
      end
      model_take(f);
      for (int p = 0; p < NumPorts; p++) begin
        if (f.accepted[p]) frz_acc[p][f.cand_queue]++;
        if (f.refused[p]) frz_full[p][f.cand_queue]++;
      end
      inflight.push_back(f);
    end
    if (done_valid && !done_ready) n_wait++;

    // frames past the join
    if (done_ready) begin
      foreach (inflight[i]) begin
        if (!inflight[i].fired && inflight[i].hs_cycle < now) begin
          int c;
          inflight[i].fired = 1'b1;
          inflight[i].settle_at = now + SettleCycles;
          c = ctx_index(inflight[i].port, inflight[i].preemptable);
          if (!inflight[i].hdr_lost && !inflight[i].no_result &&
              consumed[c] < inflight[i].res_idx + 1) begin
            consumed[c] = inflight[i].res_idx + 1;
            while (held_idx[c].size() > 0 && held_idx[c][0] < consumed[c]) begin
              void'(held_idx[c].pop_front());
              void'(held_res[c].pop_front());
            end
          end
        end
      end
    end
    while (inflight.size() > 0 && inflight[0].fired && inflight[0].settle_at <= now) begin
      qm_frame f;
      f = inflight.pop_front();
      if (f.cand != '0) begin
        for (int p = 0; p < NumPorts; p++) if (f.cand[p]) frz[p][f.cand_queue]--;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (f.accepted[p]) frz_acc[p][f.cand_queue]--;
        if (f.refused[p]) frz_full[p][f.cand_queue]--;
      end
    end

    // reference counts
    if (refset_valid) begin
      if (exp_refset_head.size() == 0) begin
        fail($sformatf("unexpected refset head %0d count %0d", refset_head, refset_count));
      end else begin
        int h;
        int n;
        h = exp_refset_head.pop_front();
        n = exp_refset_count.pop_front();
        if (int'(refset_head) != h || int'(refset_count) != n) begin
          fail($sformatf(
               "refset head %0d count %0d, expected head %0d count %0d",
               refset_head,
               refset_count,
               h,
               n
               ));
        end
      end
    end

    // stream outcomes, one per stream frame in enqueue order, and the failed
    // outcomes of voided results between them
    if (oc_valid) begin
      int k;
      n_outcomes++;
      k = -1;
      if (exp_oc.size() == 0 || oc_data !== exp_oc[0]) begin
        foreach (exp_void[i]) begin
          if (k < 0 && oc_data === exp_void[i]) k = i;
        end
      end
      if (k >= 0) begin
        exp_void.delete(k);
        n_void_outcomes++;
      end else if (exp_oc.size() == 0) begin
        fail($sformatf("outcome %p without a stream frame", oc_data));
      end else begin
        sl_wd_outcome_t e;
        e = exp_oc.pop_front();
        if (oc_data !== e) fail($sformatf("outcome %p, expected %p", oc_data, e));
      end
    end

    observe_free();
    observe_cfg();
    observe_state();
  endfunction

  // Drive at the falling edge, observe once the inputs have settled; the
  // scenario code runs between rising edges
  bit engine_on;

  initial begin
    engine_on = 1'b0;
    wait (engine_on);
    forever begin
      @(negedge clk);
      drive();
      #1;
      observe();
      now++;
      if (now > max_cycles) begin
        $display("TEST FAILED: cycle limit %0d reached", max_cycles);
        $fatal(1, "cycle limit reached");
      end
    end
  end

  // The scenario wakes after the rising edge has settled, so the port state it
  // changes never races the DUT's own sampling of that edge
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================

  function automatic bit traffic_idle();
    if (done_q.size() > 0 || done_valid || inflight.size() > 0) return 1'b0;
    if (lane_busy[0] || lane_busy[1]) return 1'b0;
    for (int c = 0; c < NumCtx; c++) if (pend_res[c].size() > 0) return 1'b0;
    if (exp_free.size() > 0 || exp_refset_head.size() > 0 || exp_oc.size() > 0) return 1'b0;
    if (exp_void.size() > 0) return 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (exp_start[p].size() > 0) return 1'b0;
      if (!port_up_m[p]) for (int q = 0; q < NumQueues; q++) if (mq[p][q].size() > 0) return 1'b0;
      if (port_marked(p)) return 1'b0;
    end
    return !free_valid;
  endfunction

  // The queues of a port still hold frames marked for the flush
  function automatic bit port_marked(int p);
    for (int q = 0; q < NumQueues; q++) if (flush_left[p][q] > 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_idle(string what);
    int t0;
    t0 = now;
    gen_pause = 1'b1;
    while (!traffic_idle()) begin
      step();
      if (now - t0 > 20000) begin
        fail($sformatf("no idle state while %s", what));
        $display("TEST FAILED: hang while %s", what);
        $fatal(1);
      end
    end
    run(SettleCycles + 3);
  endtask

  function automatic void cfg_push(logic [CfgAddrW-1:0] addr, bit write, logic [31:0] wdata,
                                   bit exp_err, bit check_data, logic [31:0] exp_data);
    cfg_acc_t a;
    a.addr = addr;
    a.write = write;
    a.wdata = wdata;
    a.exp_err = exp_err;
    a.check_data = check_data;
    a.exp_data = exp_data;
    a.limit_port = -1;
    a.limit_queue = -1;
    a.seq_ctrl_stream = -1;
    cfg_q.push_back(a);
  endfunction

  task automatic cfg_drain();
    int t0;
    t0 = now;
    while (cfg_q.size() > 0 || cfg_active) begin
      step();
      if (now - t0 > 100000) begin
        $display("TEST FAILED: configuration accesses hang");
        $fatal(1);
      end
    end
  endtask

  function automatic logic [CfgAddrW-1:0] port_reg(int p, int off);
    return CfgAddrW'(32'h10000 + p * 32'h400 + off);
  endfunction

  function automatic logic [CfgAddrW-1:0] cnt_reg(int p, int off);
    return CfgAddrW'(32'h50000 + p * 32'h100 + off);
  endfunction

  function automatic logic [CfgAddrW-1:0] stream_reg(int s, int off);
    return CfgAddrW'(32'h20000 + s * 32'h40 + off);
  endfunction

  function automatic logic [CfgAddrW-1:0] stream_cnt_reg(int s, int off);
    return CfgAddrW'(32'h60000 + s * 32'h40 + off);
  endfunction

  // Settings, status and counters of up to max_streams streams that frames or
  // writes have reached
  function automatic void seq_reads(int max_streams);
    int list[$];
    for (int s = 0; s < NumStreams; s++) if (sref.touched[s]) list.push_back(s);
    list.shuffle();
    for (int i = 0; i < list.size() && i < max_streams; i++) begin
      int st;
      st = list[i];
      cfg_push(stream_reg(st, 'h38), 0, 0, 0, 1, sref.read_ctrl(st));
      cfg_push(stream_reg(st, 'h3C), 0, 0, 0, 1, sref.read_status(st));
      for (int c = 0; c < NumRefCounters; c++) begin
        cfg_push(stream_cnt_reg(st, 'h20 + 4 * c), 0, 0, 0, 1, sref.read_count(st, c));
      end
    end
  endfunction

  task automatic set_seq_ctrl(int st, int hist_len);
    cfg_acc_t a;
    a.addr = stream_reg(st, 'h38);
    a.write = 1'b1;
    a.wdata = 32'(hist_len);
    a.exp_err = 1'b0;
    a.check_data = 1'b0;
    a.exp_data = '0;
    a.limit_port = -1;
    a.limit_queue = -1;
    a.seq_ctrl_stream = st;
    cfg_q.push_back(a);
    cfg_drain();
  endtask

  task automatic set_limit(int p, int q, int value);
    cfg_acc_t a;
    a.addr = port_reg(p, 'h80 + 4 * q);
    a.write = 1'b1;
    a.wdata = value;
    a.exp_err = 1'b0;
    a.check_data = 1'b0;
    a.exp_data = '0;
    a.limit_port = p;
    a.limit_queue = q;
    a.seq_ctrl_stream = -1;
    cfg_q.push_back(a);
    cfg_drain();
  endtask

  // Stops traffic and the reader, then reads every register of the unit
  task automatic checkpoint(string what);
    bit saved_deq;
    bit saved_rd;
    saved_deq = deq_pause;
    saved_rd  = rd_pause;
    deq_pause = 1'b1;
    rd_pause  = 1'b1;
    wait_idle(what);
    run(8);
    for (int p = 0; p < NumPorts; p++) begin
      cfg_push(cnt_reg(p, 'h00), 0, 0, 0, 1, 32'(c_rx_frames[p]));
      cfg_push(cnt_reg(p, 'h04), 0, 0, 0, 1, c_rx_bytes[p][31:0]);
      cfg_push(cnt_reg(p, 'h08), 0, 0, 0, 1, c_rx_bytes[p][63:32]);
      cfg_push(cnt_reg(p, 'h10), 0, 0, 0, 1, 32'(c_drop_err[p]));
      cfg_push(cnt_reg(p, 'h14), 0, 0, 0, 1, 32'(c_drop_ovf[p]));
      cfg_push(cnt_reg(p, 'h18), 0, 0, 0, 1, 32'(c_drop_nodest[p]));
      cfg_push(cnt_reg(p, 'h20), 0, 0, 0, 1, 32'(c_tx_frames[p]));
      cfg_push(cnt_reg(p, 'h24), 0, 0, 0, 1, c_tx_bytes[p][31:0]);
      cfg_push(cnt_reg(p, 'h28), 0, 0, 0, 1, c_tx_bytes[p][63:32]);
      cfg_push(cnt_reg(p, 'h30), 0, 0, 0, 1, 32'(c_drop_down[p]));
      for (int q = 0; q < NumQueues; q++) begin
        cfg_push(CfgAddrW'(32'h58000 + p * 32'h100 + 4 * q), 0, 0, 0, 1, 32'(c_drop_full[p][q]));
        cfg_push(port_reg(p, 'h80 + 4 * q), 0, 0, 0, 1, 32'(limit[p][q]));
        cfg_push(port_reg(p, 'hC0 + 4 * q), 0, 0, 0, 1, 32'(occ[p][q]));
        cfg_push(port_reg(p, 'hE0 + 4 * q), 0, 0, 0, 1, 32'(mq[p][q].size()));
      end
    end
    seq_reads(16);
    cfg_drain();
    deq_pause = saved_deq;
    rd_pause  = saved_rd;
    gen_pause = 1'b0;
    $display("[%0d] checkpoint %s: %0d frames, %0d errors", now, what, next_id, errors);
  endtask

  task automatic port_down(int p);
    port_up[p]   = 1'b0;
    port_up_m[p] = 1'b0;
    for (int q = 0; q < NumQueues; q++) flush_left[p][q] = mq[p][q].size();
    for (int pre = 0; pre < NumClasses; pre++) begin
      int c;
      c = ctx_index(p, 1'(pre));
      foreach (held_res[c][i]) expect_void(held_res[c][i].item.result);
      held_res[c].delete();
      held_idx[c].delete();
      pend_res[c].delete();
      frame_num[c] = 0;
      consumed[c] = 0;
      delivered[c] = 0;
      res_next_idx[c] = 0;
    end
  endtask

  task automatic port_up_again(int p);
    port_up[p] = 1'b1;
    port_up_m[p] = 1'b1;
    port_since[p] = now;
  endtask

  // Every queue is read out and every reader finishes
  task automatic drain_all(string what);
    int t0;
    bit busy;
    wait_idle(what);
    for (int p = 0; p < NumPorts; p++) if (!port_up_m[p]) port_up_again(p);
    deq_pause = 1'b0;
    rd_pause = 1'b0;
    deq_block = '0;
    deq_rate = 60;
    t0 = now;
    do begin
      step();
      busy = rd_pend.size() > 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (exp_start[p].size() > 0) busy = 1'b1;
        for (int q = 0; q < NumQueues; q++) if (mq[p][q].size() > 0) busy = 1'b1;
      end
      if (now - t0 > 200000) begin
        $display("TEST FAILED: queues do not drain");
        $fatal(1);
      end
    end while (busy);
    checkpoint(what);
  endtask

  // ===========================================================================
  // Directed frames
  // ===========================================================================

  function automatic qm_frame unicast(int src, int dst, int q, int ncells);
    return make_frame(src, 1'b0, NumPorts'(1) << dst, q, ncells, RxErrNone, 1'b0, 1'b0, 0, 0);
  endfunction

  // Offers the frames built so far back to back, their results already queued
  task automatic release_burst();
    int saved_free;
    run(ResDepth * NumCtx / 2 + 10);
    saved_free = free_rate;
    free_rate  = 100;
    done_rate  = 100;
    hold_done  = 1'b0;
    while (done_q.size() > 0) step();
    free_rate = saved_free;
  endtask

  task automatic fill_queue(int src, int dst, int q, int cells_total, int cells_each);
    int left;
    left = cells_total;
    hold_done = 1'b1;
    while (left > 0) begin
      int n;
      n = (left > cells_each) ? cells_each : left;
      void'(unicast(src, dst, q, n));
      left -= n;
      if (done_q.size() >= 12) release_burst();
      hold_done = 1'b1;
    end
    release_burst();
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic test_random(int nframes);
    int next_cp;
    int next_reset;
    next_cp = nframes / 4;
    next_reset = nframes / 6 + $urandom_range(0, 50);
    // Set the limits before traffic starts. The model judges a frame when its
    // end is taken, a few cycles ahead of the design, so it cannot follow a
    // limit written while frames are being admitted.
    for (int p = 0; p < NumPorts; p++) begin
      for (int q = 0; q < 3; q++) begin
        if ($urandom_range(0, 1) != 0) set_limit(p, q, $urandom_range(8, 120));
      end
    end
    gen_auto = 1'b1;
    while (next_id < nframes) begin
      step();
      free_rate = (now % 500 < 60) ? 20 : 85;
      deq_rate  = (now % 900 < 300) ? 5 : 40;
      if (next_id >= next_reset) begin
        int p;
        wait_idle("port down");
        p = $urandom_range(0, NumPorts - 1);
        port_down(p);
        gen_pause = 1'b0;
        run($urandom_range(30, 300));
        wait_idle("port up");
        port_up_again(p);
        gen_pause  = 1'b0;
        next_reset = next_id + nframes / 6 + $urandom_range(0, 50);
      end
      if (next_id >= next_cp) begin
        checkpoint("random");
        next_cp = next_id + nframes / 4;
      end
    end
    gen_auto = 1'b0;
    drain_all("random end");
  endtask

  task automatic test_limits();
    int a;
    int b;
    int c;
    a = 1;
    b = 2 % NumPorts;
    c = 3 % NumPorts;
    deq_pause = 1'b1;
    rd_pause = 1'b1;
    free_rate = 100;

    // exact fit, then one cell over
    set_limit(a, 3, 40);
    hold_done = 1'b1;
    repeat (4) void'(unicast(0, a, 3, 10));
    void'(unicast(0, a, 3, 1));
    release_burst();
    checkpoint("exact limit");

    // back to back into a nearly full queue
    set_limit(b, 4, 30);
    fill_queue(0, b, 4, 25, 25);
    hold_done = 1'b1;
    void'(unicast(0, b, 4, 3));
    void'(unicast(1, b, 4, 2));
    void'(unicast(c, b, 4, 1));
    void'(unicast(0, b, 4, 1));
    release_burst();
    checkpoint("back to back at the limit");

    // a rejected frame followed by one that fits
    set_limit(b, 6, 20);
    fill_queue(0, b, 6, 15, 15);
    hold_done = 1'b1;
    void'(unicast(0, b, 6, 6));
    void'(unicast(1, b, 6, 5));
    void'(unicast(c, b, 6, 1));
    release_burst();
    checkpoint("rejection then fit");

    // descriptor ring full
    hold_done = 1'b1;
    for (int i = 0; i < DescPerQueue + 3; i++) begin
      void'(unicast(i % NumPorts == a ? 0 : i % NumPorts, a, 5, 1));
      if (done_q.size() >= 12) release_burst();
      hold_done = 1'b1;
    end
    release_burst();
    checkpoint("ring full");

    // broadcasts with some destinations full
    set_limit(c, 5, 10);
    fill_queue(0, c, 5, 8, 8);
    hold_done = 1'b1;
    for (int i = 0; i < 4; i++) begin
      void'(make_frame(0, 1'b0, '1, 5, 1 + i, RxErrNone, 1'b0, 1'b0, 0, 0));
    end
    release_burst();
    checkpoint("broadcast partly full");

    // one cell leaves the full ring and two more frames try
    deq_pause = 1'b0;
    deq_block = ~(NumPorts'(1) << a);
    while (mq[a][5].size() == DescPerQueue) step();
    deq_pause = 1'b1;
    run(4);
    hold_done = 1'b1;
    void'(unicast(0, a, 5, 1));
    void'(unicast(0, a, 5, 1));
    release_burst();
    deq_block = '0;
    checkpoint("ring after a pop");

    // reader completions lower the occupancy before the next frames
    rd_pause  = 1'b0;
    deq_pause = 1'b0;
    run(400);
    for (int q = 0; q < NumQueues; q++) set_limit(b, q, 6);
    gen_auto   = 1'b1;
    queue_span = 2;
    max_cells  = 4;
    run(1500);
    gen_auto = 1'b0;
    drain_all("limits end");
  endtask

  task automatic test_flush();
    int a;
    int b;
    int d;
    a = 1;
    b = 2 % NumPorts;
    d = NumPorts - 1;

    // queues filled while the scheduler holds two ports
    deq_block = (NumPorts'(1) << a) | (NumPorts'(1) << b);
    gen_auto = 1'b1;
    run(800);
    gen_auto = 1'b0;
    wait_idle("fill");

    // one port down with frames queued and in the readers
    rd_pause  = 1'b1;
    deq_block = NumPorts'(1) << b;
    run(100);
    port_down(a);
    rd_pause  = 1'b0;
    gen_auto  = 1'b1;
    gen_pause = 1'b0;
    run(300);
    gen_auto = 1'b0;

    // a frame end waiting for its result when its port goes down
    wait_idle("result wait");
    begin
      qm_frame f;
      hold_done = 1'b0;
      done_rate = 100;
      f = make_frame(d, 1'b1, '1, 2, 3, RxErrNone, 1'b0, 1'b1, 0, 0);
      run(12);
      if (done_ready) fail("frame end not waiting for its result");
      port_down(d);
      run(5);
      f = make_frame(d, 1'b0, '1, 2, 2, RxErrAbort, 1'b0, 1'b1, 0, 0);
      f = make_frame(d, 1'b0, '1, 2, 0, RxErrAbort, 1'b0, 1'b1, 0, 0);
      run(20);
    end
    wait_idle("flush of two ports");
    port_up_again(a);
    port_up_again(d);
    checkpoint("after flush");

    // two ports down together with multicast frames queued in both
    deq_block = (NumPorts'(1) << a) | (NumPorts'(1) << b);
    gen_auto  = 1'b1;
    gen_pause = 1'b0;
    run(600);
    gen_auto = 1'b0;
    wait_idle("second fill");
    port_down(a);
    port_down(b);
    gen_auto  = 1'b1;
    gen_pause = 1'b0;
    run(200);
    gen_auto = 1'b0;
    wait_idle("second flush");
    port_up_again(a);
    port_up_again(b);
    deq_block = '0;
    checkpoint("after second flush");

    // results of frames lost to a reset must not join the frames after it
    wait_idle("lost frames");
    port_down(0);
    run(10);
    port_up_again(0);
    hold_done = 1'b1;
    for (int i = 0; i < 3; i++) begin
      void'(make_frame(0, 1'(i / 2), '1, 1, 2, RxErrNone, 1'b0, 1'b0, 0, 0));
    end
    run(30);
    while (done_q.size() > 0) begin
      qm_frame f;
      f = done_q.pop_front();
      frames.delete(f.id);
      live_head.delete(f.head);
    end
    port_down(0);
    run(10);
    port_up_again(0);
    for (int i = 0; i < 3; i++) begin
      void'(make_frame(0, 1'(i / 2), NumPorts'(1) << 1, 2, 1, RxErrNone, 1'b0, 1'b0, 0, 0));
    end
    release_burst();
    checkpoint("after lost frames");
    drain_all("flush end");
  endtask

  // A port goes down for a few cycles while its queues are full. Every frame
  // queued then is flushed after the port is up again, and the frames
  // enqueued meanwhile wait behind the flush and leave in order.
  task automatic test_flush_pulse();
    int a;
    a = 1;
    for (int round = 0; round < 3; round++) begin
      int width;
      int queued;
      int behind;
      longint down_before;
      width = (round == 0) ? 1 : (round == 1) ? 8 : 3;

      // queues filled while the scheduler holds the port
      deq_block = NumPorts'(1) << a;
      for (int q = 0; q < 4; q++) fill_queue(0, a, (q * 3 + round) % NumQueues, 24, 3);
      wait_idle("pulse fill");
      queued = 0;
      for (int q = 0; q < NumQueues; q++) queued += mq[a][q].size();
      down_before = c_drop_down[a];
      behind = n_behind;

      // a slow release path keeps the flush going well past the pulse
      free_rate = 8;
      port_down(a);
      run(width);
      port_up_again(a);
      deq_block = '0;
      gen_pause = 1'b0;
      hold_done = 1'b0;
      done_rate = 100;
      for (int i = 0; i < 12; i++) begin
        void'(unicast((i % 2 == 0) ? 0 : 2 % NumPorts, a, (i * 5 + round) % NumQueues, 1 + i % 3));
      end
      while (port_marked(a) && now < max_cycles) step();
      if (c_drop_down[a] - down_before != longint'(queued)) begin
        fail($sformatf(
             "pulse of %0d cycles: %0d frames flushed, %0d were queued",
             width,
             c_drop_down[a] - down_before,
             queued
             ));
      end
      if (n_behind == behind) begin
        fail($sformatf("pulse of %0d cycles: no frame was enqueued behind the flush", width));
      end
      free_rate = 85;
      drain_all("pulse end");
    end
    if (n_up_flushed == 0) fail("no frame was flushed after its port came up again");
    $display("flushed after the port came up %0d, enqueued behind a flush %0d", n_up_flushed,
             n_behind);
  endtask

  task automatic test_regs();
    // unmapped offsets, read-only writes and limits
    cfg_push(port_reg(0, 'h0A0), 0, 0, 1, 0, 0);
    cfg_push(port_reg(0, 'h000), 0, 0, 1, 0, 0);
    cfg_push(port_reg(0, 'h100), 0, 0, 1, 0, 0);
    cfg_push(port_reg(0, 'h082), 0, 0, 1, 0, 0);
    cfg_push(port_reg(NumPorts - 1, 'h0C0), 1, 5, 1, 0, 0);
    cfg_push(port_reg(NumPorts - 1, 'h0E0), 1, 5, 1, 0, 0);
    cfg_push(cnt_reg(0, 'h0C), 0, 0, 1, 0, 0);
    cfg_push(cnt_reg(0, 'h1C), 0, 0, 1, 0, 0);
    cfg_push(cnt_reg(0, 'h2C), 0, 0, 1, 0, 0);
    cfg_push(cnt_reg(0, 'h34), 0, 0, 1, 0, 0);
    cfg_push(cnt_reg(0, 'hFC), 0, 0, 1, 0, 0);
    cfg_push(cnt_reg(1, 'h00), 1, 7, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h58020), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h58000 + NumPorts * 'h100), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h50000 + NumPorts * 'h100), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h60000), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h6FFFC), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h70000), 0, 0, 1, 0, 0);
    cfg_push(CfgAddrW'(32'h00000), 0, 0, 1, 0, 0);
    cfg_push(port_reg(NumPorts, 'h080), 0, 0, 1, 0, 0);
    // sequence unit reset values, refused writes and unmapped words
    cfg_push(CfgAddrW'(32'h00300), 0, 0, 0, 1, 32'd1000);
    cfg_push(CfgAddrW'(32'h00304), 0, 0, 1, 0, 0);
    cfg_push(stream_reg(NumStreams - 1, 'h38), 0, 0, 0, 1, 0);
    cfg_push(stream_reg(0, 'h3C), 0, 0, 0, 1, 0);
    cfg_push(stream_reg(0, 'h3C), 1, 5, 1, 0, 0);
    cfg_push(stream_cnt_reg(1, 'h20), 1, 5, 1, 0, 0);
    cfg_push(stream_cnt_reg(NumStreams - 1, 'h38), 0, 0, 0, 1, 0);
    cfg_push(stream_cnt_reg(0, 'h3C), 0, 0, 1, 0, 0);
    cfg_drain();
    set_limit(0, 7, 32'hFFFF_FFFF);
    set_limit(NumPorts - 1, 0, 0);
    set_limit(1, 1, 3);
    checkpoint("register map");

    // a zero limit refuses every frame, a limit of 3 one of two
    free_rate = 100;
    hold_done = 1'b1;
    void'(unicast(1, NumPorts - 1, 0, 1));
    void'(unicast(0, 1, 1, 2));
    void'(unicast(0, 1, 1, 2));
    release_burst();
    checkpoint("small limits");

    gen_auto = 1'b1;
    run(2000);
    gen_auto = 1'b0;
    drain_all("regs end");
  endtask

  // Replicated streams from two ingress ports, judged by the sequence unit and
  // given generated numbers
  task automatic test_seq(int nnumbers);
    int                  streams[4];
    bit                  gen_of [4];
    bit                  rec_of [4];
    int                  next   [4];
    logic [NumPorts-1:0] tags   [4];

    for (int k = 0; k < 4; k++) begin
      int lens[4] = '{8, 16, 32, 1};
      streams[k] = (k * 37 + 5) % NumStreams;
      gen_of[k] = (k != 1);
      rec_of[k] = (k != 2);
      next[k] = $urandom_range(0, 65535);
      tags[k] = NumPorts'($urandom);
      set_seq_ctrl(streams[k], lens[k]);
    end

    err_rate  = 0;
    lost_rate = 0;
    for (int i = 0; i < nnumbers; i++) begin
      int k;
      int pa;
      int pb;
      logic [NumPorts-1:0] mask;
      k = $urandom_range(0, 3);
      pa = $urandom_range(0, NumPorts - 1);
      pb = (pa + $urandom_range(1, NumPorts - 1)) % NumPorts;
      stream_res = '0;
      stream_res.is_stream = 1'b1;
      stream_res.stream = StreamW'(streams[k]);
      stream_res.tag_mask = tags[k];
      stream_res.rtag_valid = ($urandom_range(0, 99) >= 3);
      stream_res.rtag_seq = SeqW'(next[k]);
      stream_res.seq_gen = gen_of[k];
      stream_res.seq_recover = rec_of[k];
      stream_override = 1'b1;
      do
      mask = NumPorts'($urandom);
      while ((mask & ~((NumPorts'(1) << pa) | (NumPorts'(1) << pb))) == '0);
      // Either replica may be cut by an error or lost. A cut one must not make
      // the other a duplicate.
      hold_done = 1'b1;
      for (int r = 0; r < 2; r++) begin
        sl_rx_err_e err;
        int         port;
        port = (r == 0) ? pa : pb;
        err  = ($urandom_range(0, 99) < 8) ? RxErrCrc : RxErrNone;
        if ($urandom_range(0, 99) < 5) continue;
        void'(make_frame(
            port,
            1'($urandom),
            mask,
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                1, 4
            ),
            err,
            1'b0,
            1'b0,
            0,
            $urandom_range(
                0, 3)
        ));
      end
      stream_override = 1'b0;
      next[k] = (next[k] + (($urandom_range(0, 99) < 3) ? $urandom_range(2, 40) : 1)) % 65536;
      if (done_q.size() >= 10) release_burst();
      if (i % 300 == 299) begin
        release_burst();
        wait_idle("seq burst");
        // a SEQ_CTRL write between bursts starts new histories
        set_seq_ctrl(streams[$urandom_range(0, 3)], $urandom_range(1, 32));
        gen_pause = 1'b0;
      end
    end
    release_burst();
    wait_idle("seq end");
    seq_reads(NumStreams);
    cfg_drain();
    if (n_recovery == 0 || n_numbered == 0) begin
      fail($sformatf("%0d recovery discards and %0d numbers", n_recovery, n_numbered));
    end
    drain_all("seq end");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int nframes;
    errors = 0;
    now = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", nframes)) nframes = 3000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;

    gen_auto = 1'b0;
    gen_pause = 1'b0;
    hold_done = 1'b0;
    deq_pause = 1'b0;
    rd_pause = 1'b0;
    deq_block = '0;
    done_rate = 70;
    free_rate = 85;
    deq_rate = 30;
    err_rate = 12;
    lost_rate = 4;
    stale_rate = 10;
    late_rate = 10;
    wd_rate = 10;
    nodest_rate = 5;
    queue_span = 4;
    max_cells = 12;
    lane_pressure = 30;
    next_id = 0;
    next_head = 0;
    pair_total = 0;
    last_rd_done = 0;
    cfg_active = 1'b0;
    cfg_to_seq = 1'b0;
    cfg_drop = 1'b0;
    cfg_next = 0;
    sref = new();
    stream_override = 1'b0;
    stream_res = '0;
    n_recovery = 0;
    n_numbered = 0;
    n_outcomes = 0;
    n_void_outcomes = 0;
    done_taken = 1'b0;
    for (int l = 0; l < 2; l++) begin
      lane_busy[l]  = 1'b0;
      lane_taken[l] = 1'b0;
      lane_safe[l]  = 1'b1;
      lane_ctx[l]   = 0;
    end
    for (int c = 0; c < NumCtx; c++) begin
      frame_num[c] = 0;
      res_next_idx[c] = 0;
      delivered[c] = 0;
      consumed[c] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_up_m[p] = 1'b1;
      port_since[p] = 0;
      c_rx_frames[p] = 0;
      c_rx_bytes[p] = 0;
      c_drop_err[p] = 0;
      c_drop_ovf[p] = 0;
      c_drop_nodest[p] = 0;
      c_tx_frames[p] = 0;
      c_tx_bytes[p] = 0;
      c_drop_down[p] = 0;
      for (int q = 0; q < NumQueues; q++) flush_left[p][q] = 0;
      for (int q = 0; q < NumQueues; q++) begin
        occ[p][q] = 0;
        limit[p][q] = longint'(NumCells);
        frz[p][q] = 0;
        frz_acc[p][q] = 0;
        frz_full[p][q] = 0;
        last_deq[p][q] = -10;
        c_drop_full[p][q] = 0;
      end
    end

    rst_n = 1'b0;
    port_up = '1;
    res_valid = '0;
    res_data[0] = '0;
    res_data[1] = '0;
    done_valid = 1'b0;
    done_data = '0;
    free_ready = 1'b0;
    rd_done_valid = 1'b0;
    rd_done_data = '0;
    rx_refused = '0;
    rx_lost = '0;
    for (int p = 0; p < NumPorts; p++) begin
      tx_frames[p] = '0;
      tx_bytes[p]  = '0;
      tx_lost[p]   = '0;
    end
    deq_valid = '0;
    deq_preemptable = '0;
    for (int p = 0; p < NumPorts; p++) deq_queue[p] = '0;
    cfg_req = '0;
    seq_cfg_req = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    engine_on = 1'b1;
    @(posedge clk);

    case (test_name)
      "random": test_random(nframes);
      "limits": test_limits();
      "flush":  test_flush();
      "pulse":  test_flush_pulse();
      "regs":   test_regs();
      "seq":    test_seq(nframes / 2);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    // every destination of every frame has exactly one outcome
    foreach (frames[id]) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (frames[id].dest[p] && frames[id].fate[p] != 1) begin
          fail($sformatf("frame %0d port %0d: %0d outcomes", id, p, frames[id].fate[p]));
        end
      end
    end
    begin
      longint total;
      total = 0;
      for (int p = 0; p < NumPorts; p++) begin
        total += c_tx_frames[p] + c_drop_down[p];
        for (int q = 0; q < NumQueues; q++) total += c_drop_full[p][q];
      end
      if (total != pair_total) begin
        fail($sformatf("destinations %0d, outcomes counted %0d", pair_total, total));
      end
    end

    $display("frames %0d, multicast %0d, queue full %0d, down at enqueue %0d, flushed %0d",
             next_id, n_multicast, n_full, n_down_enq, n_flushed);
    $display("abandoned %0d, stale results %0d, join waits %0d, lane refusals %0d, head checks %0d",
             n_abandoned, n_stale, n_wait, n_lane_block, n_refill_check);
    $display("lost in a transmit crossing %0d, refused at ingress %0d, lost at ingress %0d",
             n_tx_lost, n_refused, n_rx_lost);
    $display("stream outcomes %0d, recovery discards %0d, generated numbers %0d", n_outcomes,
             n_recovery, n_numbered);
    $display("failed outcomes of voided results %0d", n_void_outcomes);
    if (exp_oc.size() != 0) fail($sformatf("%0d stream outcomes missing", exp_oc.size()));
    if (exp_void.size() != 0) begin
      fail($sformatf("%0d failed outcomes of voided results missing", exp_void.size()));
    end
    end_test(errors, $sformatf("%0d errors", errors));
  end

endmodule
