// =============================================================================
// sl_tb_xgmii_driver.svh: XGMII receive-side driver and port reset
// =============================================================================

typedef class sl_tb_scoreboard;

class sl_tb_xgmii_driver;
  localparam int LineGap = 12;
  localparam int MaxDeficit = 3;
  localparam int LongIdle = 1 << 30;

  virtual sl_tb_xgmii_if vif;
  virtual sl_tb_xgmii_if loop_from;
  sl_tb_scoreboard       sb;
  sl_tb_coverage         cov;
  sl_tb_time             clock_model;
  int                    port;

  sl_tb_frame            queue[$];
  sl_tb_frame            current;
  bit [8:0]              lanes[$];
  int                    lane_index;
  realtime               last_step;
  int                    gap;
  int                    deficit;
  bit                    hold;

  // Port reset request
  int                    reset_cycles;
  bit                    reset_cut;
  bit                    reset_active;
  sl_tb_frame            after_reset;
  realtime               reset_start;
  event                  frame_started;
  event                  reset_released;
  int unsigned           resets;

  // Statistics
  int unsigned           frames_sent;
  longint unsigned       wire_bytes;
  realtime               first_start;
  realtime               last_end;

  function new(int port, virtual sl_tb_xgmii_if vif);
    this.port = port;
    this.vif  = vif;
    gap       = LongIdle;
  endfunction

  function bit busy();
    return current != null || queue.size() != 0 || reset_cycles != 0;
  endfunction

  function void send(sl_tb_frame frame);
    frame.ingress = port;
    queue.push_back(frame);
  endfunction

  // Reset the port for cycles port clocks from the next edge. With cut set the
  // frame on the wire stops at once, otherwise its tail follows the release.
  // first is started in the first cycle after the release when the line is free.
  function void request_reset(int cycles, bit cut, sl_tb_frame first = null);
    if (first != null) first.ingress = port;
    reset_cycles = cycles;
    reset_cut    = cut;
    after_reset  = first;
  endfunction

  task run();
    vif.rxd <= {XgmiiLanes{XgmiiIdle}};
    vif.rxc <= '1;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void load(sl_tb_frame frame, int lane);
    lanes.delete();
    lanes.push_back({1'b1, XgmiiStart});
    repeat (5) lanes.push_back({1'b0, PreambleByte});
    lanes.push_back({1'b0, frame.preamble6});
    lanes.push_back({1'b0, frame.delimiter});
    foreach (frame.data[i]) lanes.push_back({1'b0, frame.data[i]});
    if (frame.xgmii_error_at >= 0 && frame.xgmii_error_at < frame.data.size())
      lanes[8+frame.xgmii_error_at] = {1'b1, XgmiiError};
    if (frame.preamble_ctl_at >= 1 && frame.preamble_ctl_at <= 7)
      lanes[frame.preamble_ctl_at] = {1'b1, frame.preamble_ctl};
    lanes.push_back({1'b1, XgmiiTerminate});

    // The word holding the delimiter is sampled at the edge after it is driven
    current          = frame;
    lane_index       = 0;
    frame.t_start    = $realtime;
    frame.start_lane = lane;
    frame.sfd_lane   = (lane + 7) % XgmiiLanes;
    frame.t_sfd      = $realtime + (lane == 0 ? 1 : 2) * vif.period_ns;
    frame.started    = 1'b1;
    if (frames_sent == 0) first_start = $realtime;
    frames_sent++;
    wire_bytes += frame.len + 8;
    if (cov != null) cov.frame_start(sl_tb_coverage::Receive, lane, frame.len);
    sb.frame_started(frame);
    ->frame_started;
  endfunction

  // Mean gap of 12 with the deficit idle count of IEEE 802.3 clause 46
  function bit may_start();
    sl_tb_frame next;
    int         wanted;
    if (hold || reset_active || queue.size() == 0) return 1'b0;
    next = queue[0];
    if ($realtime < next.not_before) return 1'b0;
    if (next.immediate) return 1'b1;
    wanted = next.gap;
    if (gap >= wanted) begin
      deficit = (deficit > gap - wanted) ? deficit - (gap - wanted) : 0;
      return 1'b1;
    end
    if (wanted >= LineGap && deficit + wanted - gap <= MaxDeficit) begin
      deficit += wanted - gap;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reset point on the receive line: idle, preamble, header or later
  function int reset_phase();
    int bytes;
    if (current == null) return 0;
    bytes = current.data.size() + 9 - lanes.size() - 8;
    if (bytes <= 0) return 1;
    if (bytes <= HeaderBytes) return 2;
    return 3;
  endfunction

  function void step();
    logic [XgmiiDataW-1:0] data;
    logic [XgmiiCtlW-1:0]  ctl;
    bit   [8:0]            lane_code;
    bit                    released = 1'b0;

    last_step = $realtime;

    // Reset sequence
    if (reset_cycles > 0 && !reset_active) begin
      reset_active = 1'b1;
      reset_start  = $realtime;
      vif.rst_n <= 1'b0;
      if (clock_model != null) clock_model.port_reset(port, 1'b1);
      if (resets++ > 0 && cov != null) cov.port_reset(reset_phase());
      sb.ingress_reset(port, current, vif.period_ns);
      if (reset_cut && current != null) begin
        current.cut = 1'b1;
        lanes.delete();
        current = null;
        gap     = LongIdle;
      end
    end else if (reset_active && --reset_cycles == 0) begin
      reset_active = 1'b0;
      released     = 1'b1;
      sb.release_time[port] = $realtime;
      vif.rst_n <= 1'b1;
      if (clock_model != null) clock_model.port_reset(port, 1'b0);
      if (after_reset != null) begin
        if (current == null) after_reset.immediate = 1'b1;
        queue.push_front(after_reset);
        after_reset = null;
      end
      ->reset_released;
    end

    // Lanes of this word
    for (int lane = 0; lane < XgmiiLanes; lane++) begin
      if (lanes.size() == 0 && current == null && (lane == 0 || lane == 4) &&
          (queue.size() == 0 || queue[0].force_lane < 0 || queue[0].force_lane == lane) &&
          may_start())
        load(queue.pop_front(), lane);
      if (lanes.size() > 0) begin
        lane_code = lanes.pop_front();
        if (lane_index == 8) current.t_first_byte = $realtime + 0.8 * lane;
        lane_index++;
        // The last lane ends the frame, whatever control characters came before
        if (lane_code == {1'b1, XgmiiTerminate} && lanes.size() == 0) begin
          current.t_end = $realtime;
          current.ended = 1'b1;
          last_end      = $realtime;
          sb.frame_ended(current);
          current       = null;
          gap           = 1;
        end
      end else begin
        lane_code = {1'b1, XgmiiIdle};
        if (reset_active || released) gap = LongIdle;
        else if (gap < LongIdle) gap++;
      end
      data[8*lane+:8] = lane_code[7:0];
      ctl[lane]       = lane_code[8];
    end

    // A looped port repeats another port's transmit line, one word later
    if (loop_from != null && !reset_active) begin
      data = loop_from.txd;
      ctl  = loop_from.txc;
      if ($isunknown({data, ctl})) begin
        data = {XgmiiLanes{XgmiiIdle}};
        ctl  = '1;
      end
    end

    vif.rxd <= data;
    vif.rxc <= ctl;
  endfunction
endclass
