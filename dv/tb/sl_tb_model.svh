// =============================================================================
// sl_tb_model.svh: register map and transaction-level reference model
// =============================================================================

// =============================================================================
// Register map
// =============================================================================

localparam bit [19:0] RegId             = 20'h0_0000;
localparam bit [19:0] RegVersion        = 20'h0_0004;
localparam bit [19:0] RegBuild0         = 20'h0_0008;
localparam bit [19:0] RegBuild1         = 20'h0_000C;
localparam bit [19:0] RegScratch        = 20'h0_0010;
localparam bit [19:0] RegIrqStatus      = 20'h0_0020;
localparam bit [19:0] RegIrqEnable      = 20'h0_0024;
localparam bit [19:0] RegMaxFrameLen    = 20'h0_0030;
localparam bit [19:0] RegEstopDaLo      = 20'h0_0034;
localparam bit [19:0] RegEstopDaHi      = 20'h0_0038;
localparam bit [19:0] RegEstopCtrl      = 20'h0_003C;
localparam bit [19:0] RegEstopMask      = 20'h0_0040;
localparam bit [19:0] RegFreeCells      = 20'h0_0044;
localparam bit [19:0] RegPortStatus     = 20'h0_0048;
localparam bit [19:0] RegTimeStepThresh = 20'h0_0050;
localparam bit [19:0] RegRearmThresh    = 20'h0_0054;

localparam bit [31:0] IdValue           = 32'h534C_5453;
localparam bit [31:0] VersionValue      = 32'h0001_0000;
localparam bit [23:0] PcpMapIdentity    = 24'hFA_C688;

localparam bit [1:0]  RespOkay          = 2'b00;
localparam bit [1:0]  RespSlvErr        = 2'b10;

function automatic bit [19:0] reg_port(int port, int offset);
  return 20'(32'h1_0000 + port * 32'h400 + offset);
endfunction

function automatic bit [19:0] reg_default_mask(int port);
  return reg_port(port, 'h000);
endfunction

function automatic bit [19:0] reg_pcp_map(int port);
  return reg_port(port, 'h004);
endfunction

function automatic bit [19:0] reg_queue_limit(int port, int queue);
  return reg_port(port, 'h080 + 4 * queue);
endfunction

function automatic bit [19:0] reg_queue_occupancy(int port, int queue);
  return reg_port(port, 'h0C0 + 4 * queue);
endfunction

function automatic bit [19:0] reg_queue_depth(int port, int queue);
  return reg_port(port, 'h0E0 + 4 * queue);
endfunction

function automatic bit [19:0] reg_stream(int stream, int offset);
  return 20'(32'h2_0000 + stream * 32'h40 + offset);
endfunction

localparam int StreamKeyDaLo  = 'h00;
localparam int StreamKeyDaHi  = 'h04;
localparam int StreamKeyCtrl  = 'h08;
localparam int StreamKeyStat  = 'h0C;
localparam int StreamFwdMask  = 'h10;
localparam int StreamFwdCtrl  = 'h14;

function automatic bit [19:0] reg_counter(int port, int offset);
  return 20'(32'h5_0000 + port * 32'h100 + offset);
endfunction

localparam int CntRxFrames    = 'h00;
localparam int CntRxBytesLo   = 'h04;
localparam int CntRxBytesHi   = 'h08;
localparam int CntFrameErr    = 'h10;
localparam int CntOverflow    = 'h14;
localparam int CntNoDest      = 'h18;
localparam int CntTxFrames    = 'h20;
localparam int CntTxBytesLo   = 'h24;
localparam int CntTxBytesHi   = 'h28;
localparam int CntPortDown    = 'h30;

function automatic bit [19:0] reg_queue_full(int port, int queue);
  return 20'(32'h5_8000 + port * 32'h100 + queue * 4);
endfunction

// =============================================================================
// Reference model
// =============================================================================

class sl_tb_model;
  localparam int Ports = NumPorts;
  localparam int Streams = NumStreams;

  // Configuration mirror
  int                     max_frame_len;
  bit [NumPorts-1:0]      default_mask[NumPorts];
  bit [23:0]              pcp_map[NumPorts];
  bit [NumQueues-1:0]     queue_preempt[NumPorts];
  longint                 queue_limit[NumPorts][NumQueues];
  bit [31:0]              stage_da_lo[NumStreams];
  bit [31:0]              stage_da_hi[NumStreams];
  bit [NumPorts-1:0]      stage_fwd_mask[NumStreams];
  bit                     key_installed[NumStreams];
  bit [47:0]              key_da[NumStreams];
  bit [11:0]              key_vid[NumStreams];
  bit [NumPorts-1:0]      fwd_mask[NumStreams];
  bit [31:0]              fwd_ctrl[NumStreams];
  bit [47:0]              estop_da;
  bit                     estop_enable;

  // Each setting of QUEUE_PREEMPT with the issue and response of its write
  realtime                preempt_issued[NumPorts][$];
  realtime                preempt_answered[NumPorts][$];
  bit [NumQueues-1:0]     preempt_value[NumPorts][$];

  // Units of the new features
  sl_tb_time              clock_model;
  sl_tb_watchdog          wd;
  sl_tb_estop             estop;
  sl_tb_seq               seq;
  sl_tb_gates             gates;
  realtime                write_issued;

  // Receive reassembly state per port
  localparam int RxResync = 0;
  localparam int RxIdle = 1;
  localparam int RxAssembling = 2;
  localparam int RxDiscarding = 3;
  int                     rx_state[NumPorts];
  int                     rx_count[NumPorts];
  int                     rx_next[NumPorts];

  // Conditions that make per-destination drops possible or certain
  bit                     egress_down[NumPorts];
  bit                     egress_unsure[NumPorts];
  bit                     ingress_unsure[NumPorts];
  bit                     congested[NumPorts];
  bit                     exhausted;

  // Counter bounds
  sl_tb_range_t           rx_frames[NumPorts];
  longint                 rx_bytes[NumPorts];
  bit                     rx_bytes_known[NumPorts];
  sl_tb_range_t           frame_err[NumPorts];
  sl_tb_range_t           overflow[NumPorts];
  sl_tb_range_t           no_dest[NumPorts];
  sl_tb_range_t           port_down[NumPorts];
  sl_tb_range_t           queue_full[NumPorts][NumQueues];
  bit                     multicast_may_drop;

  function new();
    estop = new();
    seq   = new();
    reset_config();
    reset_counters();
  endfunction

  function void attach(sl_tb_time clock_model, sl_tb_watchdog wd, sl_tb_gates gates);
    this.clock_model = clock_model;
    this.wd          = wd;
    this.gates       = gates;
  endfunction

  // Resets of the new units' state along with a core reset
  function void core_reset_units();
    estop.core_reset();
    seq.core_reset();
    if (wd != null) wd.core_reset();
    if (gates != null) gates.core_reset();
    foreach (rx_state[p]) rx_state[p] = RxResync;
  endfunction

  function bit [NumPorts-1:0] down_mask();
    bit [NumPorts-1:0] mask;
    foreach (egress_down[p]) mask[p] = egress_down[p];
    return mask;
  endfunction

  function bit [NumPorts-1:0] unsure_mask();
    bit [NumPorts-1:0] mask;
    foreach (egress_unsure[p]) mask[p] = egress_unsure[p];
    return mask;
  endfunction

  function void reset_config();
    max_frame_len = MaxFrameDefault;
    estop_da      = '0;
    estop_enable  = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      default_mask[p]  = '1;
      pcp_map[p]       = PcpMapIdentity;
      queue_preempt[p] = '0;
      note_preempt(p, '0, $realtime);
      for (int q = 0; q < NumQueues; q++) queue_limit[p][q] = NumCells;
    end
    for (int s = 0; s < NumStreams; s++) begin
      stage_da_lo[s]    = '0;
      stage_da_hi[s]    = '0;
      stage_fwd_mask[s] = '0;
      key_installed[s]  = 1'b0;
      key_da[s]         = '0;
      key_vid[s]        = '0;
      fwd_mask[s]       = '0;
      fwd_ctrl[s]       = '0;
    end
  endfunction

  function void reset_counters();
    for (int p = 0; p < NumPorts; p++) begin
      rx_frames[p]      = '{0, 0};
      rx_bytes[p]       = 0;
      rx_bytes_known[p] = 1'b1;
      frame_err[p]      = '{0, 0};
      overflow[p]       = '{0, 0};
      no_dest[p]        = '{0, 0};
      port_down[p]      = '{0, 0};
      for (int q = 0; q < NumQueues; q++) queue_full[p][q] = '{0, 0};
    end
    multicast_may_drop = 1'b0;
    estop.reset_counters();
    seq.reset_counters();
    if (wd != null) wd.reset_counters();
  endfunction

  // ===========================================================================
  // Classes of a queue over time
  // ===========================================================================

  function void note_preempt(int port, bit [NumQueues-1:0] value, realtime issued);
    preempt_issued[port].push_back(issued);
    preempt_answered[port].push_back($realtime);
    preempt_value[port].push_back(value);
  endfunction

  // Classes in which a frame of the queue that arrived from 'from' and
  // started on the line at 'to' may leave, bit 1 for the preemptable class
  // and bit 0 for the express class. A frame takes the class in force when
  // it is selected. A write is certain from its response and may apply from
  // its issue.
  function bit [1:0] classes_between(int port, int queue, realtime from, realtime to);
    bit [1:0] classes = '0;
    int       last = 0;
    for (int i = 0; i < preempt_issued[port].size(); i++)
      if (preempt_answered[port][i] <= from) last = i;
    classes[preempt_value[port][last][queue]] = 1'b1;
    for (int i = last + 1; i < preempt_issued[port].size(); i++)
      if (preempt_issued[port][i] <= to) classes[preempt_value[port][i][queue]] = 1'b1;
    return classes;
  endfunction

  // ===========================================================================
  // Register writes that were answered OKAY
  // ===========================================================================

  function void write(bit [19:0] addr, bit [31:0] data);
    int port;
    int offset;
    int stream;

    if (addr == RegMaxFrameLen) begin
      max_frame_len = data[11:0];
      if (max_frame_len < MinFrameBytes) max_frame_len = MinFrameBytes;
      if (max_frame_len > MaxFrameLimit) max_frame_len = MaxFrameLimit;
    end else if (addr == RegEstopDaLo) begin
      estop_da[31:0] = data;
    end else if (addr == RegEstopDaHi) begin
      estop_da[47:32] = data[15:0];
    end else if (addr == RegEstopCtrl) begin
      estop_enable = data[0];
    end else if (addr == RegEstopMask) begin
      estop.mask = data[NumPorts-1:0];
    end else if (addr == RegInjCtrl) begin
      estop.inject_enable = data[0];
    end else if (addr >= RegInjTemplate && addr < RegInjTemplate + 4 * InjTemplateWords) begin
      estop.template_words[(addr - RegInjTemplate) / 4] = data;
    end else if (addr == RegWdCtrl) begin
      wd.log_on_time = data[0];
    end else if (addr == RegRearmThresh) begin
      wd.rearm_thresh = data;
    end else if (addr == RegSeqTick) begin
      seq.tick_ns = data;
    end else if (addr >= 20'h4_0000 && addr < 20'h4_0000 + NumPorts * 20'h800) begin
      gates.write(addr, data);
    end else if (addr >= 20'h1_0000 && addr < 20'h1_0000 + NumPorts * 20'h400) begin
      gates.write(addr, data);
      port   = (addr - 20'h1_0000) / 20'h400;
      offset = (addr - 20'h1_0000) % 20'h400;
      if (offset == 'h000) default_mask[port] = data[NumPorts-1:0];
      else if (offset == 'h004) pcp_map[port] = data[23:0];
      else if (offset == 'h040) begin
        queue_preempt[port] = data[NumQueues-1:0];
        note_preempt(port, data[NumQueues-1:0], write_issued);
      end
      else if (offset >= 'h080 && offset < 'h0A0) queue_limit[port][(offset-'h080)/4] = data;
    end else if (addr >= 20'h2_0000 && addr < 20'h2_0000 + NumStreams * 20'h40) begin
      stream = (addr - 20'h2_0000) / 20'h40;
      offset = (addr - 20'h2_0000) % 20'h40;
      case (offset)
        StreamKeyDaLo: stage_da_lo[stream] = data;
        StreamKeyDaHi: stage_da_hi[stream] = data;
        StreamKeyCtrl: begin
          key_installed[stream] = data[0];
          if (data[0]) begin
            key_da[stream]  = {stage_da_hi[stream][15:0], stage_da_lo[stream]};
            key_vid[stream] = stage_da_hi[stream][27:16];
          end
        end
        StreamFwdMask: stage_fwd_mask[stream] = data[NumPorts-1:0];
        StreamFwdCtrl: begin
          fwd_ctrl[stream] = data;
          fwd_mask[stream] = stage_fwd_mask[stream];
        end
        StreamSeqCtrl: seq.write_ctrl(stream, data);
        StreamWdStartLo, StreamWdStartHi, StreamWdPeriod, StreamWdWindow, StreamWdCtrl:
          wd.write_stream(stream, offset, data, write_issued);
        default: ;
      endcase
    end
  endfunction

  // ===========================================================================
  // Frame contents
  // ===========================================================================

  // Bytes held in the buffer: the frame without its FCS and R-tag
  function int stored_len(sl_tb_frame frame, bit rtag);
    return frame.len - FcsBytes - (rtag ? RtagBytes : 0);
  endfunction

  function int cells_of(int bytes);
    return (bytes + CellBytes - 1) / CellBytes;
  endfunction

  // Frame as it leaves one egress port
  function sl_tb_bytes_t egress_bytes(sl_tb_bytes_t data, bit vlan, bit rtag, bit insert,
                                      bit [15:0] handle, bit [15:0] seq);
    sl_tb_bytes_t body;
    int           offset = vlan ? 16 : 12;

    for (int i = 0; i < data.size() - FcsBytes; i++) body.push_back(data[i]);
    if (rtag) for (int i = 0; i < RtagBytes; i++) body.delete(offset);
    if (insert) begin
      body.insert(offset, EtherTypeRtag[15:8]);
      body.insert(offset + 1, EtherTypeRtag[7:0]);
      body.insert(offset + 2, handle[15:8]);
      body.insert(offset + 3, handle[7:0]);
      body.insert(offset + 4, seq[15:8]);
      body.insert(offset + 5, seq[7:0]);
    end
    while (body.size() < MinPayloadBytes) body.push_back(8'h00);
    sl_tb_crc::append(body);
    return body;
  endfunction

  // ===========================================================================
  // Receive rules of preemptable fragments
  // ===========================================================================

  function void count_frame_error(int port);
    rx_frames[port].lo++;
    rx_frames[port].hi++;
    frame_err[port].lo++;
    frame_err[port].hi++;
    rx_bytes_known[port] = 1'b0;
  endfunction

  // A fragment sent by the testbench. Returns 1 when it is a whole frame to
  // forward; otherwise it is counted or dropped here. Reassembly of several
  // fragments sent by the testbench is not modelled.
  function bit fragment(sl_tb_frame frame);
    int        port = frame.ingress;
    int        count = -1;
    int        index = -1;
    bit        start = 1'b0;
    bit        fcs_ok = sl_tb_crc::check(frame.data) && frame.xgmii_error_at < 0;
    bit        mcrc_ok = 1'b0;
    bit [31:0] value;

    for (int c = 0; c < 4; c++) begin
      if (frame.delimiter == SmdStart[c] && frame.preamble6 == PreambleByte) begin
        start = 1'b1;
        count = c;
      end
      if (frame.delimiter == SmdCont[c]) begin
        count = c;
        for (int f = 0; f < 4; f++) if (frame.preamble6 == FragCount[f]) index = f;
      end
    end
    if (frame.data.size() > 4 && frame.xgmii_error_at < 0) begin
      value = sl_tb_crc::fcs(frame.data, frame.data.size() - 4) ^ McrcXor;
      mcrc_ok = 1'b1;
      for (int i = 0; i < 4; i++)
        if (frame.data[frame.data.size()-4+i] != value[8*i+:8]) mcrc_ok = 1'b0;
    end

    // Unknown delimiters are frame errors. A continuation without a fragment
    // count code has an unexpected count.
    frame.drop_reason = DropFrameErr;
    if (count < 0) begin
      count_frame_error(port);
      return 1'b0;
    end

    if (start) begin
      if (rx_state[port] == RxAssembling) count_frame_error(port);
      if (fcs_ok) begin
        rx_state[port]    = RxIdle;
        frame.drop_reason = 0;
        return 1'b1;
      end
      if (mcrc_ok) begin
        sl_tb_log::error($sformatf("model: %s opens a reassembly, which the testbench does not model",
                                   frame.describe()));
        rx_state[port] = RxAssembling;
        rx_count[port] = count;
        rx_next[port]  = 1;
        return 1'b0;
      end
      count_frame_error(port);
      rx_state[port] = RxDiscarding;
      rx_count[port] = count;
      return 1'b0;
    end

    case (rx_state[port])
      RxAssembling: begin
        if (count == rx_count[port] && index == rx_next[port] % 4 && (fcs_ok || mcrc_ok))
          sl_tb_log::error($sformatf("model: %s continues a reassembly, which the testbench does not model",
                                     frame.describe()));
        if (count != rx_count[port]) count_frame_error(port);
        count_frame_error(port);
        rx_state[port] = RxDiscarding;
        rx_count[port] = count;
      end
      RxIdle: begin
        count_frame_error(port);
        rx_state[port] = RxDiscarding;
        rx_count[port] = count;
      end
      RxDiscarding: begin
        if (count != rx_count[port]) begin
          count_frame_error(port);
          rx_count[port] = count;
        end else begin
          frame.drop_reason = -1;
        end
      end
      default: begin
        frame.drop_reason = -1;
        rx_state[port]    = RxDiscarding;
        rx_count[port]    = count;
      end
    endcase
    return 1'b0;
  endfunction

  // ===========================================================================
  // Forwarding decision, taken when the frame starts on the wire
  // ===========================================================================

  function void decide(sl_tb_frame frame);
    sl_tb_bytes_t      data = frame.data;
    bit [47:0]         da;
    bit                vlan;
    bit [15:0]         tci;
    bit                rtag;
    bit [15:0]         handle;
    bit [15:0]         seq;
    bit [11:0]         vid;
    bit [2:0]          pcp;
    int                offset;
    int                stream = -1;
    bit [NumPorts-1:0] mask;
    int                queue;
    bit [NumPorts-1:0] tag_mask = '0;
    int                cells;
    int                destinations = 0;
    int                port = frame.ingress;
    bit                header = data.size() >= HeaderBytes &&
                                (frame.xgmii_error_at < 0 || frame.xgmii_error_at >= HeaderBytes);
    bit                wd_may_drop = 1'b0;

    frame.drop_reason     = 0;
    frame.counted_certain = 1'b0;

    // Receive data ignored while the port is held down
    if (frame.ignored) begin
      frame.drop_reason = -1;
      return;
    end

    // A control character in the preamble or the delimiter is an XGMII
    // error, and a Terminate there leaves an empty express frame
    if (frame.preamble_ctl_at >= 0 && frame.delimiter != SfdExpress)
      sl_tb_log::error($sformatf("model: %s has a control character in the preamble of a fragment, which the testbench does not model",
                                 frame.describe()));
    if (frame.preamble_cut()) begin
      frame.counted_certain = 1'b1;
      frame.drop_reason     = DropFrameErr;
      count_frame_error(port);
      return;
    end

    // Emergency stops bypass the buffer. A fragment is never a stop.
    for (int i = 0; i < 6 && i < data.size(); i++) da = {da[39:0], data[i]};
    if (estop_enable && da == estop_da && data.size() >= 6 && frame.delimiter == SfdExpress) begin
      frame.drop_reason = -2;
      void'(estop.received_stop(frame, down_mask(), unsure_mask()));
      rx_frames[port].hi++;
      rx_bytes_known[port] = 1'b0;
      return;
    end

    // Fragments follow the receive rules
    if (frame.delimiter != SfdExpress && !fragment(frame)) return;

    frame.counted_certain = 1'b1;
    rx_frames[port].lo++;
    rx_frames[port].hi++;

    // Header fields
    if (data.size() >= 18) begin
      offset = 12;
      vlan   = {data[12], data[13]} == EtherTypeVlan;
      tci    = vlan ? {data[14], data[15]} : 16'h0;
      if (vlan) offset += VlanBytes;
      rtag   = data.size() >= offset + 6 && {data[offset], data[offset+1]} == EtherTypeRtag;
      handle = rtag ? {data[offset+2], data[offset+3]} : 16'h0;
      seq    = rtag ? {data[offset+4], data[offset+5]} : 16'h0;
      vid    = tci[11:0];
      pcp    = tci[15:13];

      // Stream identification
      if (rtag) begin
        if (handle < NumStreams && fwd_ctrl[handle][31]) stream = handle;
      end else begin
        for (int s = 0; s < NumStreams; s++)
          if (key_installed[s] && key_da[s] == da && key_vid[s] == vid) begin
            if (fwd_ctrl[s][31]) stream = s;
            break;
          end
      end
    end
    frame.vlan_seen = vlan;
    frame.rtag_seen = rtag;
    frame.is_stream = stream >= 0;
    frame.stream    = stream;

    // The watchdog judges every stream frame whose header arrived, including
    // frames that fail later
    if (stream >= 0 && header && wd != null) frame.wd = wd.judge(frame, stream);

    // Frame errors
    if (frame.len < MinFrameBytes || frame.len > max_frame_len || !sl_tb_crc::check(data) ||
        frame.xgmii_error_at >= 0 || frame.preamble_ctl_at >= 0) begin
      frame.drop_reason = DropFrameErr;
      frame_err[port].lo++;
      frame_err[port].hi++;
      rx_bytes_known[port] = 1'b0;
      return;
    end

    frame.stored_len = stored_len(frame, rtag);
    rx_bytes[port] += frame.stored_len;

    if (stream >= 0) begin
      mask     = fwd_mask[stream];
      queue    = fwd_ctrl[stream][2:0];
      tag_mask = fwd_ctrl[stream][16+:NumPorts];
      frame.generate_seq = fwd_ctrl[stream][8];
      frame.recover      = fwd_ctrl[stream][9] && rtag;
    end else begin
      mask  = default_mask[port];
      queue = pcp_map[port][3*pcp+:3];
    end
    mask[port]      = 1'b0;
    frame.queue     = queue;
    frame.fanout    = $countones(mask);
    frame.tag_mask  = tag_mask;

    if (mask == '0) begin
      frame.drop_reason = DropNoDest;
      no_dest[port].lo++;
      no_dest[port].hi++;
      return;
    end

    // Drop on verdict: early and late frames, never one without a verdict
    if (stream >= 0 && fwd_ctrl[stream][10] && frame.wd != null) begin
      int early_late = frame.wd.allowed & (VerdictBitEarly | VerdictBitLate);
      if (early_late != 0 && early_late == frame.wd.allowed) begin
        frame.drop_reason = DropWatchdog;
        frame.wd.drop_sure = 1'b1;
        wd.drop_watchdog[stream].lo++;
        wd.drop_watchdog[stream].hi++;
        return;
      end
      if (early_late != 0) begin
        wd_may_drop = 1'b1;
        frame.wd.drop_may = 1'b1;
        wd.drop_watchdog[stream].hi++;
        if (frame.generate_seq || frame.recover)
          sl_tb_log::error($sformatf("model: %s may be dropped on its verdict, which leaves its sequence number unknown",
                                     frame.describe()));
      end
    end

    // A recovery frame that its port may not take leaves the later decisions
    // of its stream unknown
    if (frame.recover && ingress_unsure[port])
      sl_tb_log::error($sformatf("sequence model: %s starts before its port shows up after a reset, which leaves its recovery decision unknown",
                                 frame.describe()));

    // Per destination
    cells = cells_of(frame.stored_len);
    for (int egress = 0; egress < NumPorts; egress++) begin
      sl_tb_expect entry;
      if (!mask[egress]) continue;
      destinations++;
      if (egress_down[egress]) begin
        port_down[egress].lo++;
        port_down[egress].hi++;
        frame.certain_down[egress] = 1'b1;
        continue;
      end
      if (cells > queue_limit[egress][queue]) begin
        queue_full[egress][queue].lo++;
        queue_full[egress][queue].hi++;
        frame.certain_full[egress] = 1'b1;
        continue;
      end
      entry           = new();
      entry.frame     = frame;
      entry.egress    = egress;
      entry.queue     = queue;
      entry.tag_added = stream >= 0 && tag_mask[egress];
      entry.bytes     = egress_bytes(data, vlan, rtag, entry.tag_added, 16'(stream), seq);
      entry.may_drop  = egress_unsure[egress] || congested[egress] || exhausted || wd_may_drop;
      entry.wd_may    = wd_may_drop;
      if (egress_unsure[egress]) port_down[egress].hi++;
      if (congested[egress] || exhausted) queue_full[egress][queue].hi++;
      frame.dest[egress] = entry;
    end
    if (exhausted) overflow[port].hi++;
    if (destinations > 1)
      foreach (frame.dest[e])
        if (frame.dest[e] != null && frame.dest[e].may_drop) multicast_may_drop = 1'b1;
  endfunction

  // ===========================================================================
  // Decisions at the end of a frame, in the order the core takes frame ends
  // ===========================================================================

  // Returns 1 when the frame is now dropped under reason 5
  function bit frame_end(sl_tb_frame frame);
    int s = frame.stream;

    // A failed frame withdraws its on-time verdict
    if (frame.wd != null && frame.drop_reason == DropFrameErr) wd.withdraw(frame.wd, 1'b1);
    if (frame.drop_reason != 0 || !frame.is_stream || frame.uncertain) return 1'b0;

    if (frame.recover) begin
      frame.seq_judged = 1'b1;
      if (!seq.judge(s, frame.seq, $realtime, frame.describe())) begin
        frame.drop_reason = DropRecovery;
        for (int egress = 0; egress < NumPorts; egress++) begin
          if (frame.certain_down[egress]) begin
            port_down[egress].lo--;
            port_down[egress].hi--;
          end
          if (frame.certain_full[egress]) begin
            queue_full[egress][frame.queue].lo--;
            queue_full[egress][frame.queue].hi--;
          end
        end
        return 1'b1;
      end
    end

    // Every replica of a frame carries the same generated number
    if (frame.generate_seq) begin
      frame.seq_out = seq.generate_number(s);
      foreach (frame.dest[egress])
        if (frame.dest[egress] != null)
          frame.dest[egress].bytes = egress_bytes(frame.data, frame.vlan_seen, frame.rtag_seen,
                                                  frame.dest[egress].tag_added, 16'(s),
                                                  frame.seq_out);
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // A frame cut by a reset of its port
  // ===========================================================================

  // A reset up to this many port cycles after the delimiter comes before the
  // frame's first word, and with it the header record, is formed
  localparam int RecordCutCycles = 5;

  // Port cycles are counted from the edge that samples the delimiter to the
  // edge after which the reset is asserted
  function void record_cut(sl_tb_frame frame, realtime at, realtime period_ns);
    if (frame.ended || frame.wd == null) return;
    if (int'((at - frame.t_sfd) / period_ns) > RecordCutCycles) return;
    wd.forget(frame.wd);
    frame.wd = null;
  endfunction

  // ===========================================================================
  // A frame whose fate a reset has made unknown
  // ===========================================================================

  function void make_uncertain(sl_tb_frame frame, bit overflow_possible);
    int port = frame.ingress;
    bit left = 1'b0;
    if (frame.uncertain) return;
    frame.uncertain = 1'b1;
    rx_bytes_known[port] = 1'b0;

    // Judged at its end, but a port reset may still discard it before the core
    foreach (frame.dest[egress]) if (frame.dest[egress] != null && frame.dest[egress].done) left = 1'b1;
    if (frame.seq_judged && !left && !frame.before_core_reset)
      sl_tb_log::error($sformatf("sequence model: %s ended shortly before a reset of its port, which leaves its recovery decision unknown",
                                 frame.describe()));

    if (frame.counted_certain) begin
      rx_frames[port].lo--;
      case (frame.drop_reason)
        DropFrameErr: frame_err[port].lo--;
        DropNoDest:   no_dest[port].lo--;
        default:      ;
      endcase
    end else begin
      rx_frames[port].hi++;
    end
    frame_err[port].hi++;
    if (overflow_possible) overflow[port].hi++;
    if (frame.drop_reason == 0) begin
      for (int egress = 0; egress < NumPorts; egress++) begin
        if (frame.dest[egress] == null || frame.dest[egress].done) continue;
        if (!frame.dest[egress].may_drop) begin
          frame.dest[egress].may_drop = 1'b1;
          port_down[egress].hi++;
          queue_full[egress][frame.queue].hi++;
        end
      end
    end
  endfunction
endclass
