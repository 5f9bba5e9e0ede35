// =============================================================================
// sl_tb_xgmii_monitor.svh: XGMII transmit-side monitor and reassembly
// =============================================================================

typedef enum int {
  PacketExpress,
  PacketStart,
  PacketCont
} sl_tb_packet_e;

typedef enum int {
  FcsGood,
  FcsComplemented,
  FcsBad
} sl_tb_fcs_e;

// One Start to Terminate on a transmit line
class sl_tb_packet;
  sl_tb_packet_e kind;
  int            frame_count;
  int            frag_count;
  realtime       t_start;
  realtime       t_first_byte;
  realtime       t_end;
  int            bytes;
  bit            last;
  bit            is_stop;
  int unsigned   id;
endclass

// A whole frame as reassembled from the line
class sl_tb_tx_frame;
  sl_tb_bytes_t  bytes;
  bit            preemptable;
  int            fragments;
  sl_tb_fcs_e    fcs;
  realtime       t_start;
  realtime       t_first_byte;
  realtime       t_end;
  realtime       idle_from;
endclass

class sl_tb_xgmii_monitor;
  localparam int LineGap = 12;
  localparam int MaxDeficit = 3;
  localparam int MinGap = 9;
  localparam int PacketLog = 512;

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
  bit [7:0]              preamble6;
  sl_tb_bytes_t          buffer;
  int                    gap;
  int                    deficit;
  realtime               t_start;
  realtime               t_first_byte;
  realtime               t_terminate;
  realtime               word_start;
  realtime               last_edge = -1.0;
  realtime               frame_idle_from;
  sl_tb_packet           packet;

  // Reassembly of preemptable frames. The frame count restarts at 0 with a
  // reset of the port.
  int                    next_count;
  bit                    open;
  int                    open_count;
  int                    next_fragment;
  int                    open_fragments;
  sl_tb_bytes_t          open_bytes;
  realtime               open_start;
  realtime               open_first_byte;
  realtime               open_idle_from;

  // Line record and statistics
  sl_tb_packet           packets[$];
  int unsigned           frames;
  int unsigned           fragments;
  int unsigned           preempted_frames;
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

  // Bytes of the current preemptable frame on the line, earlier fragments
  // included
  function int frame_bytes_sent();
    return (open ? open_bytes.size() : 0) + buffer.size();
  endfunction

  function bit sending_preemptable();
    return state == MonData && packet != null && packet.kind != PacketExpress;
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

  function void reset_reassembly();
    open = 1'b0;
    open_bytes.delete();
  endfunction

  function void sample();
    logic [XgmiiDataW-1:0] data = vif.txd;
    logic [XgmiiCtlW-1:0]  ctl = vif.txc;

    // The word sampled now was driven at the previous edge
    word_start = last_edge >= 0.0 ? last_edge : $realtime - vif.period_ns;
    last_edge  = $realtime;

    // A port in reset transmits nothing that is checked
    if (vif.rst_n !== 1'b1) begin
      if (state != MonIdle || open) sb.egress_cut(port, open ? open_bytes : buffer);
      next_count = 0;
      state = MonIdle;
      buffer.delete();
      reset_reassembly();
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
          start_of_packet(lane);
        end else begin
          fail($sformatf("%s %02h between frames", control ? "control" : "data", code));
          state = MonDiscard;
        end
      end

      MonPreamble: begin
        last_activity = $realtime;
        if (!control && preamble_count < 5 && code == PreambleByte) begin
          preamble_count++;
        end else if (!control && preamble_count == 5) begin
          preamble6 = code;
          preamble_count++;
        end else if (!control && preamble_count == 6 && delimiter(code)) begin
          state = MonData;
        end else begin
          fail($sformatf("preamble byte %0d is %s %02h", preamble_count + 1,
                         control ? "control" : "data", code));
          state = MonDiscard;
        end
      end

      MonData: begin
        last_activity = $realtime;
        if (!control) begin
          if (buffer.size() == 0) t_first_byte = word_start + 0.8 * lane;
          buffer.push_back(code);
        end else if (code == XgmiiTerminate) begin
          end_of_packet();
        end else begin
          if (!allow_abort)
            fail($sformatf("control %02h after %0d frame bytes", code, buffer.size()));
          sb.egress_cut(port, buffer);
          buffer.delete();
          reset_reassembly();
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

  // Delimiter and preamble byte 6 give the kind of packet
  function bit delimiter(bit [7:0] code);
    packet.frame_count = -1;
    if (code == SfdExpress && preamble6 == PreambleByte) begin
      packet.kind = PacketExpress;
      return 1'b1;
    end
    for (int count = 0; count < 4; count++) begin
      if (code == SmdStart[count] && preamble6 == PreambleByte) begin
        packet.kind        = PacketStart;
        packet.frame_count = count;
        return 1'b1;
      end
      if (code == SmdCont[count])
        for (int fragment = 0; fragment < 4; fragment++)
          if (preamble6 == FragCount[fragment]) begin
            packet.kind        = PacketCont;
            packet.frame_count = count;
            packet.frag_count  = fragment;
            return 1'b1;
          end
    end
    return 1'b0;
  endfunction

  function void start_of_packet(int lane);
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

    packet         = new();
    packet.t_start = word_start + 0.8 * lane;
    state          = MonPreamble;
    preamble_count = 0;
    preamble6      = 8'h00;
    t_start        = packet.t_start;
    frame_idle_from = t_terminate;
    last_activity  = $realtime;
    buffer.delete();
  endfunction

  function void log_packet();
    packet.t_first_byte = t_first_byte;
    packet.t_end        = $realtime;
    packet.bytes        = buffer.size();
    packets.push_back(packet);
    if (packets.size() > PacketLog) void'(packets.pop_front());
  endfunction

  // Trailer of bytes: 0 none, 1 FCS of everything before, 2 mCRC
  static function int trailer_of(sl_tb_bytes_t prefix, sl_tb_bytes_t bytes);
    sl_tb_bytes_t all = prefix;
    bit [31:0]    fcs;
    bit [31:0]    seen;
    int           count;
    if (bytes.size() < 4) return 0;
    foreach (bytes[i]) all.push_back(bytes[i]);
    count = all.size() - 4;
    fcs   = sl_tb_crc::fcs(all, count);
    for (int i = 0; i < 4; i++) seen[8*i+:8] = all[count+i];
    if (seen == fcs) return 1;
    if (seen == (fcs ^ McrcXor)) return 2;
    if (seen == ~fcs) return 3;
    return 0;
  endfunction

  function void end_of_packet();
    sl_tb_tx_frame frame;
    sl_tb_bytes_t  nothing;
    int            trailer;

    state       = MonIdle;
    gap         = 1;
    t_terminate = $realtime;
    log_packet();
    fragments++;

    case (packet.kind)
      PacketExpress: begin
        frame           = new();
        frame.bytes     = buffer;
        frame.t_start   = t_start;
        frame.t_end     = $realtime;
        frame.t_first_byte = t_first_byte;
        frame.idle_from = frame_idle_from;
        frame.fragments = 1;
        trailer = trailer_of(nothing, buffer);
        frame.fcs = trailer == 1 ? FcsGood : trailer == 3 ? FcsComplemented : FcsBad;
        packet.last = 1'b1;
        deliver(frame);
      end

      PacketStart: begin
        if (packet.frame_count != next_count)
          fail($sformatf("start fragment with frame count %0d, expected %0d", packet.frame_count,
                         next_count));
        next_count = (packet.frame_count + 1) % 4;
        if (open) begin
          fail($sformatf("start fragment with frame count %0d while frame count %0d is open",
                         packet.frame_count, open_count));
          sb.egress_cut(port, open_bytes);
          reset_reassembly();
        end
        trailer = trailer_of(nothing, buffer);
        if (buffer.size() < MinFragBytes)
          fail($sformatf("fragment of %0d bytes is shorter than 64", buffer.size()));
        if (trailer == 1) begin
          frame           = new();
          frame.bytes     = buffer;
          frame.preemptable = 1'b1;
          frame.fragments = 1;
          frame.fcs       = FcsGood;
          frame.t_start   = t_start;
          frame.t_first_byte = t_first_byte;
          frame.t_end     = $realtime;
          frame.idle_from = frame_idle_from;
          packet.last     = 1'b1;
          deliver(frame);
        end else if (trailer == 2) begin
          check_cut(buffer.size() - 4);
          open            = 1'b1;
          open_count      = packet.frame_count;
          next_fragment   = 1;
          open_fragments  = 1;
          open_start      = t_start;
          open_first_byte = t_first_byte;
          open_idle_from  = frame_idle_from;
          open_bytes.delete();
          for (int i = 0; i < buffer.size() - 4; i++) open_bytes.push_back(buffer[i]);
        end else begin
          if (!allow_abort)
            fail($sformatf("start fragment of %0d bytes ends with neither FCS nor mCRC",
                           buffer.size()));
          sb.egress_cut(port, buffer);
        end
      end

      default: begin
        if (!open) begin
          fail($sformatf("continuation fragment (frame count %0d, fragment %0d) with no frame open",
                         packet.frame_count, packet.frag_count));
        end else if (packet.frame_count != open_count || packet.frag_count != next_fragment % 4) begin
          fail($sformatf("continuation fragment with counts %0d/%0d, expected %0d/%0d",
                         packet.frame_count, packet.frag_count, open_count, next_fragment % 4));
          sb.egress_cut(port, open_bytes);
          reset_reassembly();
        end else begin
          if (buffer.size() < MinFragBytes)
            fail($sformatf("fragment of %0d bytes is shorter than 64", buffer.size()));
          trailer = trailer_of(open_bytes, buffer);
          if (trailer == 2) check_cut(buffer.size() - 4);
          if (trailer == 1 && buffer.size() - 4 < MinPayloadBytes)
            fail($sformatf("last fragment carries %0d frame bytes, fewer than 60",
                           buffer.size() - 4));
          for (int i = 0; i < buffer.size() - 4; i++) open_bytes.push_back(buffer[i]);
          open_fragments++;
          next_fragment++;
          if (trailer == 1) begin
            frame           = new();
            frame.bytes     = open_bytes;
            for (int i = buffer.size() - 4; i < buffer.size(); i++) frame.bytes.push_back(buffer[i]);
            frame.preemptable = 1'b1;
            frame.fragments = open_fragments;
            frame.fcs       = FcsGood;
            frame.t_start   = open_start;
            frame.t_first_byte = open_first_byte;
            frame.t_end     = $realtime;
            frame.idle_from = open_idle_from;
            packet.last     = 1'b1;
            if (frame.bytes.size() < 124)
              fail($sformatf("frame of %0d bytes was split into %0d fragments",
                             frame.bytes.size(), frame.fragments));
            preempted_frames++;
            reset_reassembly();
            deliver(frame);
          end else if (trailer != 2) begin
            if (!allow_abort)
              fail($sformatf("continuation fragment %0d ends with neither FCS nor mCRC",
                             packet.frag_count));
            sb.egress_cut(port, open_bytes);
            reset_reassembly();
          end
        end
      end
    endcase
    buffer.delete();
  endfunction

  // A fragment is cut only after a whole 8-byte word of the frame
  function void check_cut(int bytes);
    if (bytes % 8 != 0 || bytes < MinFragBytes)
      fail($sformatf("fragment ending with an mCRC carries %0d frame bytes, not a multiple of 8 of at least 64",
                     bytes));
  endfunction

  function void deliver(sl_tb_tx_frame frame);
    packet.id      = sl_tb_frame_id(frame.bytes);
    packet.is_stop = sb.is_stop_bytes(frame.bytes);
    if (packet.is_stop) begin
      sb.egress_stop(port, frame);
      return;
    end

    // A frame cut by an underrun ends with a complemented FCS
    if (frame.fcs != FcsGood) begin
      if (!allow_abort)
        fail($sformatf("bad FCS on a frame of %0d bytes (id %0d)", frame.bytes.size(),
                       sl_tb_frame_id(frame.bytes)));
      sb.egress_cut(port, frame.bytes);
      return;
    end
    if (frame.bytes.size() < MinFrameBytes)
      fail($sformatf("frame of %0d bytes is shorter than 64", frame.bytes.size()));
    if (cov != null) cov.transmit_length(frame.bytes.size());
    if (frames == 0) first_start = frame.t_start;
    frames++;
    frame_bytes += frame.bytes.size();
    last_end = $realtime;
    sb.egress_frame(port, frame.bytes, frame.t_start, frame.idle_from, frame);
  endfunction

  // Packets that started in [from, to)
  function void packets_between(realtime from, realtime to, ref sl_tb_packet found[$]);
    found.delete();
    foreach (packets[i]) if (packets[i].t_start >= from && packets[i].t_start < to)
      found.push_back(packets[i]);
  endfunction

  // Packet on the line at instant t, or null
  function sl_tb_packet packet_at(realtime t);
    for (int i = packets.size() - 1; i >= 0; i--) begin
      if (packets[i].t_start <= t && t < packets[i].t_end) return packets[i];
      if (packets[i].t_end <= t) break;
    end
    if (state != MonIdle && packet != null && packet.t_start <= t) return packet;
    return null;
  endfunction
endclass
