// =============================================================================
// sl_tb_scoreboard.svh: delivery, order and byte checks
// =============================================================================

class sl_tb_scoreboard;
  localparam int Lists = NumPorts * NumPorts * NumQueues;
  localparam int RecentFrames = 64;

  sl_tb_model      model;
  sl_tb_coverage   cov;
  sl_tb_expect     pending[Lists][$];
  sl_tb_frame      frames[int unsigned];
  sl_tb_frame      recent[NumPorts][$];

  // Delivery record of the current counter epoch
  int unsigned     delivered[NumPorts];
  int unsigned     delivered_core_reset[NumPorts];
  longint          delivered_bytes[NumPorts];
  realtime         delivered_end[NumPorts][$];
  realtime         egress_reset_at[NumPorts][$];
  int unsigned     cut_unsure[NumPorts];
  int unsigned     missing[NumPorts][NumQueues];
  int unsigned     missing_unsure[NumPorts];
  longint          missing_bytes[NumPorts];
  int unsigned     uncertain_frames;
  int unsigned     wd_may_missing;
  int unsigned     outstanding;
  int unsigned     started;
  int unsigned     mismatches;
  int unsigned     replicas_swapped;

  // A frame that ended this long before a port reset may still be lost by it
  realtime         reset_reach_ns = 2000.0;

  // A frame whose Terminate is on the transmit output less than this before
  // a reset of its port may be counted under reason 7 instead of TX_FRAMES
  localparam realtime RaceWindowNs = 10.0;

  // Frame ends waiting to be taken in the core's order
  sl_tb_frame      ends[$];
  realtime         stream_end_at[int];
  int              stream_end_port[int];
  sl_tb_frame      stream_end_frame[int];
  localparam realtime OrderTieNs = 40.0;

  // Replicas of one number that ended within OrderTieNs on two ports. The
  // model accepts the first it takes, and the core may take the other first.
  sl_tb_frame      replica_kept[int unsigned];
  sl_tb_expect     replica_aside[int unsigned][$];

  // Accepted frames of recovery streams per egress port and stream
  sl_tb_expect     stream_order[int][$];

  // Transmit lines looped back into another port's receive line
  int              loop_to[NumPorts];

  // Ports whose preemptable queues must leave in fragment format
  bit              fragments_required[NumPorts];

  // Frames that left in the class their queue had before a write of
  // QUEUE_PREEMPT, and frames that left in another class than the frame
  // before them from the same ingress port and queue
  int unsigned     class_kept;
  int unsigned     class_switches;
  int              last_class[Lists];

  function new(sl_tb_model model);
    this.model = model;
    foreach (loop_to[p]) loop_to[p] = -1;
    foreach (last_class[i]) last_class[i] = -1;
  endfunction

  function int index(int egress, int ingress, int queue);
    return (egress * NumPorts + ingress) * NumQueues + queue;
  endfunction

  function void reset_epoch();
    for (int p = 0; p < NumPorts; p++) begin
      delivered[p]            = 0;
      delivered_core_reset[p] = 0;
      delivered_bytes[p]      = 0;
      cut_unsure[p]           = 0;
      missing_unsure[p]       = 0;
      missing_bytes[p]        = 0;
      delivered_end[p].delete();
      egress_reset_at[p].delete();
      for (int q = 0; q < NumQueues; q++) missing[p][q] = 0;
    end
    uncertain_frames = 0;
    wd_may_missing   = 0;
  endfunction

  // ===========================================================================
  // Ingress
  // ===========================================================================

  // Line-rate check: an egress port may not idle past the longest gap while a
  // frame for it has been in the switch for longer than this
  bit              line_rate_check;
  realtime         line_rate_latency_ns = 2000.0;
  realtime         release_time[NumPorts];
  realtime         core_release_time = -1.0;

  function void frame_started(sl_tb_frame frame);
    // A Start in the cycle of the release meets the port's internal reset
    if (frame.t_start == release_time[frame.ingress]) frame.ignored = 1'b1;
    model.decide(frame);
    if (frame.drop_reason == 0 && cov != null) cov.destinations(frame.fanout);
    if (model.ingress_unsure[frame.ingress]) relax(frame);
    frames[frame.id] = frame;
    started++;
    recent[frame.ingress].push_back(frame);
    if (recent[frame.ingress].size() > RecentFrames) void'(recent[frame.ingress].pop_front());
    for (int egress = 0; egress < NumPorts; egress++) begin
      if (frame.dest[egress] == null) continue;
      pending[index(egress, frame.ingress, frame.queue)].push_back(frame.dest[egress]);
      frame.dest[egress].owed = !frame.dest[egress].may_drop;
      if (frame.dest[egress].owed) outstanding++;
    end
  endfunction

  // ===========================================================================
  // Frame ends
  // ===========================================================================

  function void frame_ended(sl_tb_frame frame);
    ends.push_back(frame);
  endfunction

  // Ends of one instant are taken lower port first. Where the core may take
  // them in another order, frame_end and swap_replicas decide what is owed.
  function void take_ends();
    sl_tb_frame batch[$];
    if (ends.size() == 0) return;
    batch = ends;
    ends.delete();
    for (int i = 1; i < batch.size(); i++)
      for (int j = i; j > 0; j--) begin
        sl_tb_frame a = batch[j-1];
        sl_tb_frame b = batch[j];
        if (a.t_end < b.t_end || (a.t_end == b.t_end && a.ingress <= b.ingress)) break;
        batch[j-1] = b;
        batch[j]   = a;
      end
    foreach (batch[i]) frame_end(batch[i]);
  endfunction

  function void frame_end(sl_tb_frame frame);
    int         s = frame.stream;
    sl_tb_frame partner = null;
    if (frame.drop_reason == 0 && frame.is_stream && (frame.recover || frame.generate_seq)) begin
      if (stream_end_at.exists(s) && stream_end_port[s] != frame.ingress &&
          frame.t_end - stream_end_at[s] < OrderTieNs) begin
        if (is_replica(stream_end_frame[s], frame)) partner = stream_end_frame[s];
        else
          sl_tb_log::error($sformatf("sequence model: %s ended %0.1f ns after a frame of stream %0d on port %0d, too close to know their order",
                                     frame.describe(), frame.t_end - stream_end_at[s], s,
                                     stream_end_port[s]));
      end
      stream_end_at[s]    = frame.t_end;
      stream_end_port[s]  = frame.ingress;
      stream_end_frame[s] = frame;
    end
    if (model.frame_end(frame)) begin
      bit swappable = partner != null && partner.drop_reason == 0;
      for (int egress = 0; egress < NumPorts; egress++) begin
        sl_tb_expect entry = frame.dest[egress];
        if (entry == null) continue;
        settle(entry);
        unlist(entry);
        if (swappable) replica_aside[frame.id].push_back(entry);
        frame.dest[egress] = null;
      end
      if (swappable) replica_kept[frame.id] = partner;
      return;
    end
    if (frame.recover && frame.seq_judged)
      foreach (frame.dest[egress])
        if (frame.dest[egress] != null)
          stream_order[egress * NumStreams + s].push_back(frame.dest[egress]);
  endfunction

  // Replicas of one number on a recovery stream, the second not yet paired.
  // Either order of the two leaves the same state and counters.
  function bit is_replica(sl_tb_frame first, sl_tb_frame second);
    return first.recover && second.recover && !first.generate_seq && !second.generate_seq &&
        first.seq_judged && first.seq == second.seq && !first.uncertain && !second.uncertain &&
        !replica_kept.exists(first.id) && !replica_pair(first);
  endfunction

  function bit replica_pair(sl_tb_frame frame);
    foreach (replica_kept[id]) if (replica_kept[id] == frame) return 1'b1;
    return 1'b0;
  endfunction

  function void unlist(sl_tb_expect entry);
    int list = index(entry.egress, entry.frame.ingress, entry.queue);
    foreach (pending[list][i])
    if (pending[list][i] == entry) begin
      pending[list].delete(i);
      break;
    end
  endfunction

  // The core took first the replica that the model discarded. The two change
  // places, unless the kept one has left somewhere already.
  function bit swap_replicas(sl_tb_frame dropped);
    sl_tb_frame kept;
    int         s = dropped.stream;
    if (!replica_kept.exists(dropped.id)) return 1'b0;
    kept = replica_kept[dropped.id];
    if (kept.drop_reason != 0 || kept.uncertain || dropped.uncertain) return 1'b0;
    foreach (kept.dest[egress])
    if (kept.dest[egress] != null && kept.dest[egress].done) return 1'b0;

    // Counts of reasons 6 and 7 follow the accepted replica
    for (int egress = 0; egress < NumPorts; egress++) begin
      if (kept.certain_down[egress]) begin
        model.port_down[egress].lo--;
        model.port_down[egress].hi--;
      end
      if (kept.certain_full[egress]) begin
        model.queue_full[egress][kept.queue].lo--;
        model.queue_full[egress][kept.queue].hi--;
      end
      if (dropped.certain_down[egress]) begin
        model.port_down[egress].lo++;
        model.port_down[egress].hi++;
      end
      if (dropped.certain_full[egress]) begin
        model.queue_full[egress][dropped.queue].lo++;
        model.queue_full[egress][dropped.queue].hi++;
      end
    end

    // Owed entries, and the recovery order at each egress port
    foreach (replica_aside[dropped.id][i]) begin
      sl_tb_expect entry = replica_aside[dropped.id][i];
      sl_tb_expect other = kept.dest[entry.egress];
      int          key = entry.egress * NumStreams + s;
      int          list = index(entry.egress, dropped.ingress, entry.queue);
      int          at = pending[list].size();
      if (other != null) entry.may_drop |= other.may_drop;
      foreach (pending[list][j])
      if (pending[list][j].frame.t_start > dropped.t_start) begin
        at = j;
        break;
      end
      pending[list].insert(at, entry);
      entry.owed = !entry.may_drop;
      if (entry.owed) outstanding++;
      dropped.dest[entry.egress] = entry;
      at = stream_order[key].size();
      foreach (stream_order[key][j])
      if (stream_order[key][j] == other || stream_order[key][j].frame.t_end > dropped.t_end) begin
        at = j;
        break;
      end
      stream_order[key].insert(at, entry);
    end
    for (int egress = 0; egress < NumPorts; egress++) begin
      sl_tb_expect entry = kept.dest[egress];
      int          key = egress * NumStreams + s;
      if (entry == null) continue;
      settle(entry);
      unlist(entry);
      foreach (stream_order[key][j])
      if (stream_order[key][j] == entry) begin
        stream_order[key].delete(j);
        break;
      end
      kept.dest[egress] = null;
    end
    kept.drop_reason    = DropRecovery;
    dropped.drop_reason = 0;
    replica_kept.delete(dropped.id);
    replica_aside.delete(dropped.id);
    replicas_swapped++;
    return 1'b1;
  endfunction

  // An entry stops counting as expected exactly once
  function void settle(sl_tb_expect entry);
    if (!entry.owed) return;
    entry.owed = 1'b0;
    outstanding--;
  endfunction

  function void relax(sl_tb_frame frame, bit overflow_possible = 1'b0);
    if (frame.uncertain || frame.drop_reason < 0) return;
    for (int egress = 0; egress < NumPorts; egress++)
      if (frame.dest[egress] != null) settle(frame.dest[egress]);
    model.make_uncertain(frame, overflow_possible);
    uncertain_frames++;
  endfunction

  // Entries still queued for an egress port become droppable
  function void flush_egress(int port);
    model.estop.egress_reset(port);
    for (int ingress = 0; ingress < NumPorts; ingress++)
      for (int queue = 0; queue < NumQueues; queue++) begin
        int list = index(port, ingress, queue);
        for (int i = 0; i < pending[list].size(); i++) begin
          sl_tb_expect entry = pending[list][i];
          if (entry.may_drop) continue;
          entry.may_drop = 1'b1;
          settle(entry);
          model.port_down[port].hi++;
        end
      end
  endfunction

  // A port reset loses the frame on its receive line, frames that may not have
  // reached the core yet, and everything queued for its transmit side
  function void ingress_reset(int port, sl_tb_frame current, realtime period_ns);
    realtime now = $realtime;
    foreach (recent[port][i]) model.record_cut(recent[port][i], now, period_ns);
    foreach (recent[port][i]) begin
      sl_tb_frame frame = recent[port][i];
      if (frame.started && (!frame.ended || now - frame.t_end < reset_reach_ns)) begin
        if (frame.wd != null) model.wd.withdraw(frame.wd, frame == current || !frame.ended);
        relax(frame);
      end
    end
    if (current != null) begin
      if (current.wd != null) model.wd.withdraw(current.wd, 1'b1);
      if (current.stop != null) model.estop.ingress_cut(current.stop);
      relax(current);
    end
    model.rx_state[port] = model.RxResync;
    egress_reset_at[port].push_back(now);
    model.egress_unsure[port]  = 1'b1;
    model.ingress_unsure[port] = 1'b1;
    flush_egress(port);
  endfunction

  // After a core reset every frame not yet delivered is unknown, and the
  // counters start again
  function void core_reset();
    model.core_reset_units();
    model.reset_counters();
    model.reset_config();
    reset_epoch();
    foreach (frames[id]) begin
      sl_tb_frame frame = frames[id];
      bit open = !frame.ended;
      for (int egress = 0; egress < NumPorts; egress++)
        if (frame.dest[egress] != null && !frame.dest[egress].done) open = 1'b1;
      if (!open) continue;
      frame.uncertain         = 1'b0;
      frame.counted_certain   = 1'b0;
      frame.before_core_reset = 1'b1;
      relax(frame, 1'b1);
    end
  endfunction

  // ===========================================================================
  // Strict priority at an egress port
  // ===========================================================================

  // A frame of a queue served first is an error once it has been admitted
  // before the earliest time at which the started frame can have been
  // selected. Admission is given 400 ns from the Terminate, and a class is
  // given 200 ns before the end of its frame on the line for four cells, gap,
  // preamble and crossing.
  //
  // A preemptable frame can be selected long before its start, because express
  // frames that arrive after the selection still go first. Each class selects
  // on its own, so its bound is the first moment after its own arrival and its
  // class being free.
  //
  // Express frames sent inside a preemptable frame delay its end but not the
  // moment its class was free. The next preemptable frame can then be selected
  // before that end, which is allowed for one frame per port: the frame after
  // it is bounded without this allowance.
  localparam realtime AdmitNs = 400.0;
  localparam realtime SelectNs = 200.0;
  localparam realtime IdleNs = 40.0;

  bit              priority_check[NumPorts];
  int unsigned     priority_starts;
  int unsigned     priority_contested;
  int unsigned     priority_close;
  int unsigned     priority_errors;
  int unsigned     priority_early;
  bit              wire_used[NumPorts];
  realtime         wire_start[NumPorts];
  realtime         wire_end[NumPorts];
  bit              wire_preempt[NumPorts];
  int              wire_cells[NumPorts];
  realtime         class_bound[NumPorts][2];

  // Preemptable class
  bit              preempt_used[NumPorts];
  realtime         preempt_end[NumPorts];
  int              preempt_cells[NumPorts];
  realtime         preempt_select[NumPorts];
  realtime         preempt_free[NumPorts];

  // Express frames on the line
  realtime         express_start[NumPorts][$];
  realtime         express_end[NumPorts][$];
  localparam int ExpressKept = 64;

  // True when queue first is served ahead of queue second at the port
  function bit outranks(int port, int first, int second);
    bit first_preempt = model.queue_preempt[port][first];
    bit second_preempt = model.queue_preempt[port][second];
    if (first_preempt != second_preempt) return !first_preempt;
    return first > second;
  endfunction

  // Earliest time at which the frame starting at t_start can have been
  // selected, judged from the frame on the line before it
  function realtime selection_bound(int port, bit preempt, realtime t_start);
    realtime bound;
    if (!wire_used[port] || t_start - wire_end[port] > IdleNs) bound = t_start;
    else if (wire_preempt[port] != preempt) bound = wire_start[port];
    else if (wire_cells[port] > TxDeqMaxCells) bound = wire_end[port];
    else bound = class_bound[port][preempt] < wire_end[port] ? class_bound[port][preempt] :
        wire_end[port];
    return bound - SelectNs;
  endfunction

  // Moment at which the preemptable frame on the line from t_start to t_end
  // had SelectNs of its own time on the line left, counted back from its end
  // past the express frames sent inside it
  function realtime own_time_left(int port, realtime t_start, realtime t_end);
    realtime left = SelectNs;
    realtime at = t_end;
    for (int i = express_start[port].size() - 1; i >= 0; i--) begin
      if (express_start[port][i] <= t_start) break;
      if (express_end[port][i] > at) continue;
      if (at - express_end[port][i] >= left) break;
      left -= at - express_end[port][i];
      at = express_start[port][i];
    end
    return at - left;
  endfunction

  // Earliest time at which a preemptable frame can have been selected. Sets
  // held when an express frame admitted by then had still not started. With
  // early set, the class may have been free before the previous frame's
  // express wait.
  function realtime preempt_selection(int port, sl_tb_expect entry, realtime t_start, bit early,
                                      output sl_tb_expect held);
    realtime from = entry.frame.t_end;

    // Own arrival, own class free, idle line
    if (preempt_used[port]) begin
      realtime ready = early ? preempt_free[port] : preempt_end[port] - SelectNs;
      if (preempt_cells[port] <= TxDeqMaxCells && preempt_select[port] < ready)
        ready = preempt_select[port];
      if (ready > from) from = ready;
    end
    if ((!wire_used[port] || t_start - wire_end[port] > IdleNs) && t_start - SelectNs > from)
      from = t_start - SelectNs;

    // Express frames still waiting
    held = null;
    for (int ingress = 0; ingress < NumPorts; ingress++)
      for (int queue = 0; queue < NumQueues; queue++) begin
        int list = index(port, ingress, queue);
        if (model.queue_preempt[port][queue]) continue;
        for (int i = 0; i < pending[list].size(); i++) begin
          sl_tb_expect other = pending[list][i];
          if (other.done || other.may_drop || !other.frame.ended) continue;
          if (other.frame.t_end + AdmitNs <= from) held = other;
        end
      end
    return from;
  endfunction

  function void check_priority(int port, sl_tb_expect entry, realtime t_start, realtime t_end);
    bit          contested = 1'b0;
    bit          close = 1'b0;
    bit          preempt = model.queue_preempt[port][entry.queue];
    realtime     bound = selection_bound(port, preempt, t_start);
    realtime     class_select = bound;
    realtime     strict_select = bound;
    sl_tb_expect held;
    sl_tb_expect held_early;

    if (preempt) begin
      strict_select = preempt_selection(port, entry, t_start, 1'b0, held);
      class_select  = preempt_selection(port, entry, t_start, 1'b1, held_early);
      if (class_select < strict_select) priority_early++;
    end

    priority_starts++;
    class_bound[port][preempt] = bound + SelectNs;
    wire_used[port]    = 1'b1;
    wire_start[port]   = t_start;
    wire_end[port]     = t_end;
    wire_preempt[port] = preempt;
    wire_cells[port]   = model.cells_of(entry.frame.stored_len);
    if (preempt) begin
      preempt_used[port]   = 1'b1;
      preempt_end[port]    = t_end;
      preempt_cells[port]  = wire_cells[port];
      preempt_select[port] = strict_select;
      preempt_free[port]   = own_time_left(port, t_start, t_end);
    end else begin
      express_start[port].push_back(t_start);
      express_end[port].push_back(t_end);
      if (express_start[port].size() > ExpressKept) begin
        void'(express_start[port].pop_front());
        void'(express_end[port].pop_front());
      end
    end

    for (int ingress = 0; ingress < NumPorts; ingress++)
      for (int queue = 0; queue < NumQueues; queue++) begin
        int      list = index(port, ingress, queue);
        realtime limit = bound;
        if (queue == entry.queue) continue;
        if (model.queue_preempt[port][queue] == preempt) limit = class_select;
        for (int i = 0; i < pending[list].size(); i++) begin
          sl_tb_expect other = pending[list][i];
          realtime     admitted;
          if (other.done || other.may_drop || !other.frame.ended) continue;
          admitted = other.frame.t_end + AdmitNs;
          if (!outranks(port, queue, entry.queue)) begin
            if (admitted < limit) contested = 1'b1;
            continue;
          end
          if (admitted >= limit) begin
            if (other.frame.t_end < t_start) close = 1'b1;
            continue;
          end
          priority_errors++;
          sl_tb_log::error($sformatf(
                           "egress port %0d: %s from queue %0d (%s) started at %0.1f ns, selected after %0.1f ns, while %s of queue %0d (%s) had ended at %0.1f ns",
                           port, entry.frame.describe(), entry.queue,
                           preempt ? "preemptable" : "express", t_start, limit,
                           other.frame.describe(), queue,
                           model.queue_preempt[port][queue] ? "preemptable" : "express",
                           other.frame.t_end));
          return;
        end
      end

    if (held != null) begin
      priority_errors++;
      sl_tb_log::error($sformatf(
                       "egress port %0d: %s from queue %0d (preemptable) started at %0.1f ns, although %s of queue %0d (express) had waited since %0.1f ns, before the frame can have been selected",
                       port, entry.frame.describe(), entry.queue, t_start,
                       held.frame.describe(), held.queue, held.frame.t_end + AdmitNs));
      return;
    end
    if (contested) priority_contested++;
    if (close) priority_close++;
  endfunction

  // ===========================================================================
  // Egress
  // ===========================================================================

  function bit is_stop_bytes(sl_tb_bytes_t bytes);
    return model.estop.is_stop(bytes);
  endfunction

  function void egress_stop(int port, sl_tb_tx_frame tx);
    model.estop.egress(port, tx);
  endfunction

  function bit port_in_reset(int port);
    int last = egress_reset_at[port].size() - 1;
    return last >= 0 && egress_reset_at[port][last] > release_time[port];
  endfunction

  // A frame that left whole, for TX_FRAMES and TX_BYTES
  function void count_delivered(int port, sl_tb_frame frame, int stored_len);
    delivered[port]++;
    delivered_bytes[port] += stored_len;
    if (frame.before_core_reset) delivered_core_reset[port]++;
    else delivered_end[port].push_back($realtime);
  endfunction

  // Frames that left whole with their Terminate driven within the race
  // window of a reset of the port. The monitor takes a word one port cycle
  // after the edge that drives it.
  function int unsigned race_frames(int port, realtime period_ns);
    int unsigned count = 0;
    foreach (egress_reset_at[port][r]) begin
      realtime reset_at = egress_reset_at[port][r];
      foreach (delivered_end[port][i]) begin
        realtime driven = delivered_end[port][i] - period_ns;
        if (driven < reset_at - 0.001 && driven > reset_at - RaceWindowNs + 0.001) count++;
      end
    end
    return count;
  endfunction

  function void egress_cut(int port, sl_tb_bytes_t bytes);
    int unsigned id = sl_tb_frame_id(bytes);
    if (model.estop.is_stop(bytes)) begin
      model.estop.cut(port, bytes);
      return;
    end
    // A frame cut by a reset of its port is counted under reason 7. Any other
    // cut comes from a core reset or an underrun, which TX_FRAMES may count.
    if (!port_in_reset(port)) cut_unsure[port]++;
    if (id != 0 && frames.exists(id)) frames[id].seen[port] = 1'b1;
  endfunction

  function void egress_frame(int port, sl_tb_bytes_t bytes, realtime t_start,
                            realtime idle_from, sl_tb_tx_frame tx = null);
    int unsigned id = sl_tb_frame_id(bytes);
    sl_tb_frame  frame;
    sl_tb_expect entry;
    int          list;
    int          position = -1;

    if (id == 0 || !frames.exists(id)) begin
      string head = "";
      for (int i = 0; i < 24 && i < bytes.size(); i++) head = {head, $sformatf(" %02h", bytes[i])};
      sl_tb_log::error($sformatf("egress port %0d: a frame of %0d bytes matches no frame sent:%s",
                                 port, bytes.size(), head));
      return;
    end
    frame = frames[id];
    if (frame.seen[port]) begin
      sl_tb_log::error($sformatf("egress port %0d: %s left twice", port, frame.describe()));
      return;
    end
    frame.seen[port] = 1'b1;
    entry = frame.dest[port];
    if (entry == null && swap_replicas(frame)) entry = frame.dest[port];

    // Queues and receive crossings are cleared by a core reset
    if (frame.before_core_reset && core_release_time >= 0.0 && t_start > core_release_time)
      sl_tb_log::error($sformatf("egress port %0d: %s, received before the core reset, left after it at %0.1f ns",
                                 port, frame.describe(), t_start));

    if (entry == null) begin
      if (frame.uncertain && port != frame.ingress) begin
        count_delivered(port, frame, model.stored_len(frame, frame.rtag_seen));
        return;
      end
      sl_tb_log::error($sformatf("egress port %0d: %s is not for this port (drop reason %0d)",
                                 port, frame.describe(), frame.drop_reason));
      return;
    end

    if (priority_check[port]) check_priority(port, entry, t_start, $realtime);
    if (tx != null) check_format(port, entry, tx);
    if (frame.recover && frame.seq_judged) check_stream_order(port, entry);

    // Order within the ingress port and queue
    list = index(port, frame.ingress, entry.queue);
    for (int i = 0; i < pending[list].size(); i++)
      if (pending[list][i] == entry) begin
        position = i;
        break;
      end
    if (position < 0) begin
      if (!frame.uncertain)
        sl_tb_log::error($sformatf("egress port %0d: %s arrived after a later frame", port,
                                   frame.describe()));
    end else begin
      for (int i = 0; i < position; i++) begin
        sl_tb_expect skipped = pending[list][0];
        skipped.missing = 1'b1;
        if (skipped.wd_may) wd_may_missing++;
        missing[port][skipped.queue]++;
        if (skipped.frame.uncertain && !skipped.wd_may) missing_unsure[port]++;
        missing_bytes[port] += skipped.frame.stored_len;
        if (!skipped.may_drop) begin
          settle(skipped);
          sl_tb_log::error($sformatf("egress port %0d: %s lost or overtaken by %s", port,
                                     skipped.frame.describe(), frame.describe()));
        end
        void'(pending[list].pop_front());
      end
      void'(pending[list].pop_front());
    end

    if (line_rate_check && idle_from > 0.0 && t_start - idle_from > 19.2 &&
        t_start - 19.2 > frame.t_end + line_rate_latency_ns)
      sl_tb_log::error($sformatf("egress port %0d idled %0.1f ns although %s had arrived %0.1f ns earlier",
                                 port, t_start - idle_from, frame.describe(), t_start - frame.t_end));

    settle(entry);
    entry.done  = 1'b1;
    entry.t_out = t_start;
    if (tx != null) entry.fragments = tx.fragments;
    count_delivered(port, frame, frame.stored_len);
    if (entry.tag_added && cov != null) cov.tag_inserted(frame.has_vlan);
    compare(port, frame, entry.bytes, bytes);
    if (loop_to[port] >= 0) loop_frame(port, frame, bytes, tx);
  endfunction

  // A frame sent on a looped line arrives again on the other port's receive
  // line, one word later, and is owed there from then on
  function void loop_frame(int port, sl_tb_frame frame, sl_tb_bytes_t bytes, sl_tb_tx_frame tx);
    sl_tb_frame again = new();
    again.id         = frame.id;
    again.ingress    = loop_to[port];
    again.len        = bytes.size();
    again.data       = bytes;
    again.da         = frame.da;
    again.sa         = frame.sa;
    again.has_vlan   = frame.has_vlan;
    again.tci        = frame.tci;
    again.started    = 1'b1;
    again.ended      = 1'b1;
    again.t_start    = tx != null ? tx.t_start : $realtime;
    again.t_sfd      = again.t_start;
    again.t_end      = $realtime;
    frame_started(again);
    frame_ended(again);
  endfunction

  // Express queues leave whole in express format. Preemptable queues leave
  // as fragments where the port requires it. A frame keeps the class of its
  // queue at its selection, which may be any setting between its arrival and
  // its start.
  function void check_format(int port, sl_tb_expect entry, sl_tb_tx_frame tx);
    bit [1:0] classes = model.classes_between(port, entry.queue, entry.frame.t_start, tx.t_start);
    bit [1:0] at_start = model.classes_between(port, entry.queue, tx.t_start, tx.t_start);
    int       list = index(port, entry.frame.ingress, entry.queue);
    if (tx.preemptable && !classes[1]) begin
      sl_tb_log::error($sformatf("egress port %0d: %s of express queue %0d left as %0d preemptable fragments",
                                 port, entry.frame.describe(), entry.queue, tx.fragments));
    end else if (!tx.preemptable && !classes[0] && fragments_required[port]) begin
      sl_tb_log::error($sformatf("egress port %0d: %s of preemptable queue %0d left with the express delimiter",
                                 port, entry.frame.describe(), entry.queue));
    end
    if (!at_start[tx.preemptable]) class_kept++;
    if (last_class[list] >= 0 && last_class[list] != int'(tx.preemptable)) class_switches++;
    last_class[list] = int'(tx.preemptable);
  endfunction

  // Accepted frames of a recovery stream leave in the order they were taken
  function void check_stream_order(int port, sl_tb_expect entry);
    int key = port * NumStreams + entry.frame.stream;
    int position = -1;
    if (!stream_order.exists(key)) return;
    foreach (stream_order[key][i]) if (stream_order[key][i] == entry) begin
      position = i;
      break;
    end
    if (position < 0) return;
    for (int i = 0; i < position; i++)
      if (!stream_order[key][i].done && !stream_order[key][i].may_drop)
        sl_tb_log::error($sformatf("egress port %0d: %s of stream %0d left ahead of %s, accepted before it",
                                   port, entry.frame.describe(), entry.frame.stream,
                                   stream_order[key][i].frame.describe()));
    for (int i = 0; i <= position; i++) void'(stream_order[key].pop_front());
  endfunction

  function void compare(int port, sl_tb_frame frame, sl_tb_bytes_t expected, sl_tb_bytes_t seen);
    int first = -1;
    for (int i = 0; i < expected.size() && i < seen.size(); i++)
      if (expected[i] != seen[i]) begin
        first = i;
        break;
      end
    if (first < 0 && expected.size() == seen.size()) return;
    mismatches++;
    if (first < 0)
      sl_tb_log::error($sformatf("egress port %0d: %s has %0d bytes, expected %0d", port,
                                 frame.describe(), seen.size(), expected.size()));
    else
      sl_tb_log::error($sformatf(
                       "egress port %0d: %s byte %0d is %02h, expected %02h (%0d bytes, expected %0d, received %0.1f to %0.1f ns)",
                       port, frame.describe(), first, seen[first], expected[first], seen.size(),
                       expected.size(), frame.t_start, frame.t_end));
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  // Entries never delivered: an error unless droppable
  function void close();
    int unsigned reported = 0;
    for (int list = 0; list < Lists; list++) begin
      while (pending[list].size() > 0) begin
        sl_tb_expect entry = pending[list].pop_front();
        entry.missing = 1'b1;
        if (entry.wd_may) wd_may_missing++;
        missing[entry.egress][entry.queue]++;
        if (entry.frame.uncertain && !entry.wd_may) missing_unsure[entry.egress]++;
        missing_bytes[entry.egress] += entry.frame.stored_len;
        if (!entry.may_drop) begin
          settle(entry);
          if (reported++ < 10)
            sl_tb_log::error($sformatf("egress port %0d: %s never left (queue %0d)",
                                       entry.egress, entry.frame.describe(), entry.queue));
        end
      end
    end
    if (reported > 10)
      sl_tb_log::error($sformatf("%0d frames in all never left", reported));
  endfunction

  function int unsigned missing_at(int port);
    int unsigned total = 0;
    for (int q = 0; q < NumQueues; q++) total += missing[port][q];
    return total;
  endfunction
endclass
