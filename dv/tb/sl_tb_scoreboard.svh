// =============================================================================
// sl_tb_scoreboard.svh: delivery, order and byte checks
// =============================================================================

class sl_tb_scoreboard;
  localparam int Lists = NumPorts * NumPorts * NumQueues;
  localparam int RecentFrames = 64;

  sl_tb_model      model;
  sl_tb_expect     pending[Lists][$];
  sl_tb_frame      frames[int unsigned];
  sl_tb_frame      recent[NumPorts][$];

  // Delivery record of the current counter epoch
  int unsigned     delivered[NumPorts];
  int unsigned     delivered_uncertain[NumPorts];
  longint          delivered_bytes[NumPorts];
  int unsigned     cut_frames[NumPorts];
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
