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
  int unsigned     delivered_uncertain[NumPorts];
  longint          delivered_bytes[NumPorts];
  int unsigned     cut_frames[NumPorts];
  int unsigned     estop_delivered[NumPorts];
  int unsigned     missing[NumPorts][NumQueues];
  longint          missing_bytes[NumPorts];
  int unsigned     uncertain_frames;
  int unsigned     outstanding;
  int unsigned     started;
  int unsigned     mismatches;

  // A frame that ended this long before a port reset may still be lost by it
  realtime         reset_reach_ns = 2000.0;

  function new(sl_tb_model model);
    this.model = model;
  endfunction

  function int index(int egress, int ingress, int queue);
    return (egress * NumPorts + ingress) * NumQueues + queue;
  endfunction

  function void reset_epoch();
    for (int p = 0; p < NumPorts; p++) begin
      delivered[p]           = 0;
      delivered_uncertain[p] = 0;
      delivered_bytes[p]     = 0;
      cut_frames[p]          = 0;
      estop_delivered[p]     = 0;
      missing_bytes[p]       = 0;
      for (int q = 0; q < NumQueues; q++) missing[p][q] = 0;
    end
    uncertain_frames = 0;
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
  function void ingress_reset(int port, sl_tb_frame current);
    realtime now = $realtime;
    foreach (recent[port][i]) begin
      sl_tb_frame frame = recent[port][i];
      if (frame.started && (!frame.ended || now - frame.t_end < reset_reach_ns)) relax(frame);
    end
    if (current != null) relax(current);
    model.egress_unsure[port]  = 1'b1;
    model.ingress_unsure[port] = 1'b1;
    flush_egress(port);
  endfunction

  // After a core reset every frame not yet delivered is unknown, and the
  // counters start again
  function void core_reset();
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
  // frames that arrive after the selection still go first. Its bound is the
  // first moment after its own arrival and its class being free at which no
  // express frame held the class. An express frame holds it from admission to
  // 200 ns before its end.
  localparam realtime AdmitNs = 400.0;
  localparam realtime SelectNs = 200.0;
  localparam realtime IdleNs = 40.0;

  bit              priority_check[NumPorts];
  int unsigned     priority_starts;
  int unsigned     priority_contested;
  int unsigned     priority_close;
  int unsigned     priority_errors;
  bit              wire_used[NumPorts];
  realtime         wire_start[NumPorts];
  realtime         wire_end[NumPorts];
  bit              wire_preempt[NumPorts];
  int              wire_cells[NumPorts];
  realtime         class_bound[NumPorts][2];

  // Preemptable class and the express frames that held it
  bit              preempt_used[NumPorts];
  realtime         preempt_end[NumPorts];
  int              preempt_cells[NumPorts];
  realtime         preempt_select[NumPorts];
  realtime         express_hold_from[NumPorts][$];
  realtime         express_hold_until[NumPorts][$];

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

  // Earliest time at which a preemptable frame can have been selected. Sets
  // held when an express frame admitted by then had still not started.
  function realtime preempt_selection(int port, sl_tb_expect entry, realtime t_start,
                                      output sl_tb_expect held);
    realtime from = entry.frame.t_end;
    bit      moved;

    // Own arrival, own class free, idle line
    if (preempt_used[port]) begin
      realtime ready = preempt_end[port] - SelectNs;
      if (preempt_cells[port] <= TxDeqMaxCells && preempt_select[port] < ready)
        ready = preempt_select[port];
      if (ready > from) from = ready;
    end
    if ((!wire_used[port] || t_start - wire_end[port] > IdleNs) && t_start - SelectNs > from)
      from = t_start - SelectNs;

    // Express frames that have left
    do begin
      moved = 1'b0;
      for (int i = 0; i < express_hold_from[port].size(); i++)
        if (express_hold_from[port][i] <= from && from < express_hold_until[port][i]) begin
          from  = express_hold_until[port][i];
          moved = 1'b1;
        end
    end while (moved);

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
    sl_tb_expect held;

    if (preempt) class_select = preempt_selection(port, entry, t_start, held);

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
      preempt_select[port] = class_select;
    end else if (entry.frame.t_end + AdmitNs < t_end - SelectNs) begin
      express_hold_from[port].push_back(entry.frame.t_end + AdmitNs);
      express_hold_until[port].push_back(t_end - SelectNs);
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

  function void egress_cut(int port, sl_tb_bytes_t bytes);
    int unsigned id = sl_tb_frame_id(bytes);
    cut_frames[port]++;
    if (id != 0 && frames.exists(id)) frames[id].seen[port] = 1'b1;
  endfunction

  function void egress_frame(int port, sl_tb_bytes_t bytes, realtime t_start,
                            realtime idle_from);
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

    // Emergency stops bypass the queues and leave on every other port
    if (frame.drop_reason == -2) begin
      if (port == frame.ingress)
        sl_tb_log::error($sformatf("egress port %0d: %s left on its ingress port", port,
                                   frame.describe()));
      estop_delivered[port]++;
      return;
    end

    // Queues and receive crossings are cleared by a core reset
    if (frame.before_core_reset && core_release_time >= 0.0 && t_start > core_release_time)
      sl_tb_log::error($sformatf("egress port %0d: %s, received before the core reset, left after it at %0.1f ns",
                                 port, frame.describe(), t_start));

    if (entry == null) begin
      if (frame.uncertain && port != frame.ingress) begin
        delivered[port]++;
        delivered_uncertain[port]++;
        return;
      end
      sl_tb_log::error($sformatf("egress port %0d: %s is not for this port (drop reason %0d)",
                                 port, frame.describe(), frame.drop_reason));
      return;
    end

    if (priority_check[port]) check_priority(port, entry, t_start, $realtime);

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
        missing[port][skipped.queue]++;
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
    entry.done = 1'b1;
    delivered[port]++;
    delivered_bytes[port] += frame.stored_len;
    if (frame.uncertain) delivered_uncertain[port]++;
    if (entry.tag_added && cov != null) cov.tag_inserted(frame.has_vlan);
    compare(port, frame, entry.bytes, bytes);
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
        missing[entry.egress][entry.queue]++;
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
