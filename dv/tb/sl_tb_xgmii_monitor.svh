// =============================================================================
// sl_tb_xgmii_monitor.svh: XGMII transmit-side monitor and framing checks
// =============================================================================

class sl_tb_xgmii_monitor;
  localparam int LineGap = 12;
  localparam int MaxDeficit = 3;
  localparam int MinGap = 9;

  typedef enum int {
    MonIdle,
    MonPreamble,
    MonData,
    MonDiscard
  } state_e;

  virtual sl_tb_xgmii_if vif;
  sl_tb_scoreboard       sb;
  sl_tb_coverage         cov;
  int                    port;
  bit                    allow_abort;
  bit                    trace;

  state_e                state;
  int                    preamble_count;
  sl_tb_bytes_t          buffer;
  int                    gap;
  int                    deficit;
  realtime               t_start;
  realtime               t_terminate;

  // Statistics
  int unsigned           frames;
  longint unsigned       frame_bytes;
  realtime               first_start;
  realtime               last_end;
  realtime               last_activity;
  int unsigned           gap_sum;
  int unsigned           gap_count;
  int unsigned           lane4_starts;
  int                    min_gap = 1000;

  function new(int port, virtual sl_tb_xgmii_if vif);
    this.port = port;
    this.vif  = vif;
    gap       = 1000;
    trace     = $test$plusargs("TRACE_GAPS");
  endfunction

  function bit quiet(realtime span);
    return state == MonIdle && $realtime - last_activity >= span;
  endfunction

  function bit in_frame();
    return state == MonData;
  endfunction

  function int bytes_in_frame();
    return buffer.size();
  endfunction

  function void fail(string msg);
    sl_tb_log::error($sformatf("egress port %0d: %s", port, msg));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    logic [XgmiiDataW-1:0] data = vif.txd;
    logic [XgmiiCtlW-1:0]  ctl = vif.txc;

    // A port in reset transmits nothing that is checked
    if (vif.rst_n !== 1'b1) begin
      if (state != MonIdle) sb.egress_cut(port, buffer);
      state = MonIdle;
      buffer.delete();
      gap           = 1000;
      deficit       = 0;
      last_activity = $realtime;
      return;
    end

    if ($isunknown({data, ctl})) begin
      fail("unknown value on txd or txc");
      return;
    end

    for (int lane = 0; lane < XgmiiLanes; lane++) lane_in(lane, ctl[lane], data[8*lane+:8]);
  endfunction

  function void lane_in(int lane, bit control, bit [7:0] code);
    case (state)
      MonIdle: begin
        if (control && code == XgmiiIdle) begin
          if (gap < 1000) gap++;
        end else if (control && code == XgmiiStart) begin
          start_of_frame(lane);
        end else begin
          fail($sformatf("%s %02h between frames", control ? "control" : "data", code));
          state = MonDiscard;
        end
      end

      MonPreamble: begin
        if (!control && preamble_count < 6 && code == PreambleByte) begin
          preamble_count++;
        end else if (!control && preamble_count == 6 && code == SfdExpress) begin
          state = MonData;
        end else begin
          fail($sformatf("preamble byte %0d is %s %02h", preamble_count + 1,
                         control ? "control" : "data", code));
          state = MonDiscard;
        end
        last_activity = $realtime;
      end

      MonData: begin
        last_activity = $realtime;
        if (!control) begin
          buffer.push_back(code);
        end else if (code == XgmiiTerminate) begin
          end_of_frame();
        end else begin
          if (!allow_abort)
            fail($sformatf("control %02h after %0d frame bytes", code, buffer.size()));
          sb.egress_cut(port, buffer);
          buffer.delete();
          state = MonDiscard;
        end
      end

      default: begin
        // Resynchronise on the next idle
        last_activity = $realtime;
        if (control && code == XgmiiIdle) begin
          state = MonIdle;
          gap   = 1000;
        end
      end
    endcase
  endfunction

  function void start_of_frame(int lane);
    if (lane != 0 && lane != 4) fail($sformatf("Start in lane %0d", lane));
    if (lane == 4) lane4_starts++;
    if (cov != null) cov.transmit_start(lane);

    // Gap from the Terminate, kept to a mean of 12 by the deficit idle count
    if (gap < 1000) begin
      if (gap < MinGap) fail($sformatf("gap of %0d bytes", gap));
      if (trace) sl_tb_log::info($sformatf("egress port %0d: gap %0d lane %0d", port, gap, lane));
      deficit += LineGap - gap;
      if (deficit < 0) deficit = 0;
      if (deficit > MaxDeficit)
        fail($sformatf("gap of %0d bytes takes the mean below 12 (deficit %0d)", gap, deficit));
      gap_sum += gap;
      gap_count++;
      if (gap < min_gap) min_gap = gap;
    end else begin
      deficit = 0;
    end

    state          = MonPreamble;
    preamble_count = 0;
    t_start        = $realtime;
    last_activity  = $realtime;
    buffer.delete();
  endfunction

  function void end_of_frame();
    realtime idle_from = t_terminate;
    state       = MonIdle;
    gap         = 1;
    t_terminate = $realtime;

    // A frame cut by an underrun ends with a complemented FCS
    if (!sl_tb_crc::check(buffer)) begin
      if (!allow_abort)
        fail($sformatf("bad FCS on a frame of %0d bytes (id %0d)", buffer.size(),
                       sl_tb_frame_id(buffer)));
      sb.egress_cut(port, buffer);
      buffer.delete();
      return;
    end
    if (buffer.size() < MinFrameBytes)
      fail($sformatf("frame of %0d bytes is shorter than 64", buffer.size()));
    if (cov != null) cov.transmit_length(buffer.size());
    if (frames == 0) first_start = t_start;
    frames++;
    frame_bytes += buffer.size();
    last_end = $realtime;
    sb.egress_frame(port, buffer, t_start, idle_from);
    buffer.delete();
  endfunction
endclass
