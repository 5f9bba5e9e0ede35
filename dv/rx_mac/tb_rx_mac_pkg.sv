// =============================================================================
// tb_rx_mac_pkg.sv: ingress MAC testbench classes
// =============================================================================

package tb_rx_mac_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Reference CRC, one bit at a time
  // ===========================================================================

  function automatic bit [31:0] ref_crc_register(const ref byte unsigned bytes[$]);
    bit [31:0] crc;
    bit        feedback;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      for (int k = 0; k < 8; k++) begin
        feedback = crc[0] ^ bytes[i][k];
        crc      = crc >> 1;
        if (feedback) crc = crc ^ 32'hEDB8_8320;
      end
    end
    return crc;
  endfunction

  localparam bit [31:0] RefResidue = 32'hDEBB_20E3;
  localparam int unsigned FracLane7 = 367002;
  localparam int unsigned FracLane3 = 157286;

  typedef enum int {
    FateNone,
    FateMust,
    FateMaybe
  } tb_fate_e;

  // ===========================================================================
  // One frame on the wire and its expected results
  // ===========================================================================

  class tb_frame;
    int id;
    bit [47:0] da;
    bit [47:0] sa;
    bit has_vlan;
    bit [15:0] tci;
    bit has_rtag;
    bit [15:0] handle;
    bit [15:0] seq;
    bit [15:0] ethertype;
    int len;
    bit lane4;
    bit lane_any;
    int gap;
    sl_frame_kind_e kind;
    int smd_code;
    int frag_code;
    bit bad_crc;
    int fe_pos;
    int pre_bad_pos;
    bit pre_fe;
    bit bad_sfd;
    int ctl_pos;
    // Control characters in preamble positions 1 to 7, the delimiter being 7
    int pre_ctl_pos[$];
    bit [7:0] pre_ctl_code[$];
    byte unsigned wbytes[$];
    byte unsigned drive_bytes[$];
    sl_frame_kind_e wire_kind;

    // Filled by the driver
    bit actual_lane4;
    bit sfd_seen;
    sl_tstamp_t sfd_time;

    // Fragments: the bytes on the wire are given, not built
    bit given;
    int plant_at[$];
    int frame_id;
    int index;

    // Expected results
    tb_fate_e cell_fate;
    tb_fate_e estop_fate;
    int frame_num;
    bit estop;
    sl_rx_err_e err;
    byte unsigned stored[$];
    byte unsigned estop_bytes[$];
    bit tag_at12;
    bit tag_at16;
    bit vlan;
    bit xgmii;
    bit count_ok;

    // Expected frame of a preemptable frame: the fragment that gives its
    // header record and stamp, and whether that record is void
    tb_frame hdr_src;
    bit void_hdr;
    bit ended;

    function new(int id);
      this.id     = id;
      fe_pos      = -1;
      pre_bad_pos = -1;
      ctl_pos     = -1;
      kind        = FrameExpress;
      frame_num   = -1;
      cell_fate   = FateNone;
      estop_fate  = FateNone;
      ethertype   = 16'h0800;
      frame_id    = -1;
      hdr_src     = this;
    endfunction

    function void add_pre_ctl(int pos, bit [7:0] code);
      pre_ctl_pos.push_back(pos);
      pre_ctl_code.push_back(code);
    endfunction

    function void clear_pre_ctl();
      pre_ctl_pos  = {};
      pre_ctl_code = {};
    endfunction

    function bit pre_ctl_at(int pos, output bit [7:0] code);
      foreach (pre_ctl_pos[i]) begin
        if (pre_ctl_pos[i] == pos) begin
          code = pre_ctl_code[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A Terminate in the preamble ends the frame before its first byte. Only
    // a Start in the word of a lane-0 Start may follow it, because a later
    // Start would begin a frame of its own.
    function bit pre_ended();
      foreach (pre_ctl_code[i]) if (pre_ctl_code[i] == XgmiiTerminate) return 1'b1;
      return 1'b0;
    endfunction

    function void build();
      byte unsigned content[$];
      bit [31:0] fcs;
      int body;
      wire_kind = kind;
      if (given) begin
        place_faults();
        return;
      end
      content = {};
      for (int b = 5; b >= 0; b--) content.push_back(da[8*b+:8]);
      for (int b = 5; b >= 0; b--) content.push_back(sa[8*b+:8]);
      if (has_vlan) begin
        content.push_back(8'h81);
        content.push_back(8'h00);
        content.push_back(tci[15:8]);
        content.push_back(tci[7:0]);
      end
      if (has_rtag) begin
        content.push_back(8'h88);
        content.push_back(8'hB5);
        content.push_back(handle[15:8]);
        content.push_back(handle[7:0]);
        content.push_back(seq[15:8]);
        content.push_back(seq[7:0]);
      end
      content.push_back(ethertype[15:8]);
      content.push_back(ethertype[7:0]);
      body = len - 4;
      while (content.size() < body) content.push_back(8'($urandom));
      while (content.size() > 0 && content.size() > body) void'(content.pop_back());
      // Tag EtherTypes where a continuation would hold them if it were a frame
      foreach (plant_at[i]) begin
        int at;
        at = plant_at[i] + 12;
        if (at + 5 < body) begin
          if ($urandom_range(1)) begin
            content[at]   = 8'h81;
            content[at+1] = 8'h00;
            at += VlanBytes;
          end
          content[at]   = 8'h88;
          content[at+1] = 8'hB5;
        end
      end
      fcs = ~ref_crc_register(content);
      if (bad_crc) fcs[$urandom_range(31)] ^= 1'b1;
      wbytes = content;
      for (int b = 0; b < 4; b++) wbytes.push_back(fcs[8*b+:8]);
      if (len < 4) begin
        wbytes = {};
        for (int b = 0; b < len; b++) wbytes.push_back(fcs[8*b+:8]);
      end
      place_faults();
    endfunction

    function void place_faults();
      if (fe_pos >= 0 && fe_pos < wbytes.size()) wbytes[fe_pos] = XgmiiError;
      // An idle inside the data ends the frame there, the rest is noise
      drive_bytes = wbytes;
      if (pre_ended()) begin
        wbytes = {};
      end else if (ctl_pos >= 0 && ctl_pos < wbytes.size()) begin
        while (wbytes.size() > ctl_pos) void'(wbytes.pop_back());
      end else begin
        ctl_pos = -1;
      end
    endfunction

    // Reference behaviour of the ingress MAC for this frame. For a fragment
    // it gives the header fields and the stored bytes of this fragment, and
    // the model of the receiver rules decides the rest.
    function void predict(sl_port_cfg_t cfg);
      int L;
      bit crc_ok;
      bit [7:0] code;
      byte unsigned tmp[$];
      L = wbytes.size();
      xgmii = (pre_bad_pos >= 0) || bad_sfd || (fe_pos >= 0 && fe_pos < L) || (ctl_pos >= 0) ||
          (pre_ctl_pos.size() != 0);
      count_ok = !(pre_bad_pos == 6) && !pre_ctl_at(6, code);
      // A delimiter that never arrives, or is not a data byte, gives an express frame
      if (bad_sfd || pre_ctl_at(7, code) || pre_ended()) kind = FrameExpress;
      crc_ok = (ref_crc_register(wbytes) == RefResidue);
      estop = (kind == FrameExpress) && cfg.estop_enable && L >= 6 &&
          {wbytes[0], wbytes[1], wbytes[2], wbytes[3], wbytes[4], wbytes[5]} == cfg.estop_da;
      vlan = 0;
      tag_at12 = 0;
      tag_at16 = 0;
      if (L >= 22 && kind != FramePreCont) begin
        vlan = ({wbytes[12], wbytes[13]} == 16'h8100);
        if (!estop) begin
          tag_at16 = vlan && ({wbytes[16], wbytes[17]} == 16'h88B5);
          tag_at12 = ({wbytes[12], wbytes[13]} == 16'h88B5);
        end
      end
      tmp = wbytes;
      for (int i = 0; i < RtagBytes; i++) begin
        if (tag_at12) tmp.delete(12);
        if (tag_at16) tmp.delete(16);
      end
      stored = {};
      for (int i = 0; i < int'(tmp.size()) - 4; i++) stored.push_back(tmp[i]);
      estop_bytes = {};
      for (int i = 0; i < L - 4; i++) estop_bytes.push_back(wbytes[i]);
      if (xgmii) err = RxErrXgmii;
      else if (!crc_ok) err = RxErrCrc;
      else if (L < 64) err = RxErrRunt;
      else if (L > int'(cfg.max_frame_len)) err = RxErrOversize;
      else err = RxErrNone;
    endfunction

    function string describe();
      if (frame_id >= 0)
        return $sformatf(
            "fragment %0d (frame %0d part %0d) len %0d lane4 %0d kind %0d count %0d/%0d err %0d",
            id,
            frame_id,
            index,
            wbytes.size(),
            actual_lane4,
            kind,
            smd_code,
            frag_code,
            err
        );
      return $sformatf(
          "frame %0d len %0d lane4 %0d kind %0d err %0d vlan %0d rtag %0d estop %0d",
          id,
          len,
          actual_lane4,
          kind,
          err,
          has_vlan,
          has_rtag,
          estop
      );
    endfunction
  endclass

  // ===========================================================================
  // Preemptable frames and their fragments
  // ===========================================================================

  function automatic bit [31:0] ref_mcrc(const ref byte unsigned bytes[$]);
    return ~ref_crc_register(bytes) ^ 32'h0000_FFFF;
  endfunction

  function automatic bit [31:0] trailer_of(const ref byte unsigned bytes[$]);
    int n;
    n = bytes.size();
    return {bytes[n-1], bytes[n-2], bytes[n-3], bytes[n-4]};
  endfunction

  // Cut points of a frame of len wire bytes: every fragment but the last
  // holds at least 60 frame bytes and its mCRC, and the last at least 64
  // bytes with the FCS. An empty list leaves the frame whole.
  function automatic void random_cuts(int len, int max_frags, output int cuts[$]);
    int pos;
    cuts = {};
    pos  = 0;
    if ($urandom_range(7) == 0) return;
    while (cuts.size() + 1 < max_frags && len - pos >= 60 + 64) begin
      int room;
      int step;
      room = len - pos - 64;
      case ($urandom_range(
          3
      ))
        0: step = 60;
        1: step = 60 + $urandom_range((room - 60 < 16) ? room - 60 : 16);
        default: step = $urandom_range(room, 60);
      endcase
      pos += step;
      cuts.push_back(pos);
      if ($urandom_range(5) == 0) break;
    end
  endfunction

  // Cuts that ignore the 64-byte minimum, as a faulty transmitter would make
  function automatic void short_cuts(int len, int max_frags, output int cuts[$]);
    int pos;
    cuts = {};
    pos  = 0;
    while (cuts.size() + 1 < max_frags) begin
      pos += $urandom_range(90, 1);
      if (pos >= len) break;
      cuts.push_back(pos);
    end
  endfunction

  // Fragments of one preemptable frame, with correct delimiters and mCRCs
  class tb_pframe;
    int id;
    tb_frame whole;
    int frame_count;
    int cuts[$];
    tb_frame frags[$];

    function new(int id, tb_frame whole, int frame_count);
      this.id          = id;
      this.whole       = whole;
      this.frame_count = frame_count;
    endfunction

    // Cuts the built frame and gives each fragment the next id from next_id
    function void cut(const ref int cuts_in[$], ref int next_id);
      int bounds[$];
      cuts   = cuts_in;
      bounds = {0};
      foreach (cuts[i]) bounds.push_back(cuts[i]);
      bounds.push_back(whole.wbytes.size());
      frags = {};
      for (int i = 0; i + 1 < bounds.size(); i++) begin
        tb_frame f;
        byte unsigned sofar[$];
        f           = new(next_id++);
        f.given     = 1'b1;
        f.frame_id  = id;
        f.index     = i;
        f.kind      = (i == 0) ? FramePreStart : FramePreCont;
        f.smd_code  = frame_count % 4;
        f.frag_code = i % 4;
        f.lane4     = $urandom_range(1);
        f.gap       = $urandom_range(1) ? 0 : $urandom_range(16);
        for (int b = bounds[i]; b < bounds[i+1]; b++) f.wbytes.push_back(whole.wbytes[b]);
        if (i + 2 < bounds.size()) begin
          bit [31:0] mcrc;
          sofar = {};
          for (int b = 0; b < bounds[i+1]; b++) sofar.push_back(whole.wbytes[b]);
          mcrc = ref_mcrc(sofar);
          for (int b = 0; b < 4; b++) f.wbytes.push_back(mcrc[8*b+:8]);
        end
        f.len = f.wbytes.size();
        frags.push_back(f);
      end
    endfunction
  endclass

  // ===========================================================================
  // Receiver rules of the fragment protocol
  // ===========================================================================

  typedef enum int {
    RxResync,
    RxIdle,
    RxOpen,
    RxDiscard
  } tb_rx_state_e;

  // Written from the action table of the receiver rules. Each call takes the
  // next item on the wire and returns the frames that it opens or ends.
  class tb_rx_model;
    tb_rx_state_e state;
    int frame_count;
    int expect_count;
    tb_frame open;
    byte unsigned open_data[$];
    int next_num;
    int next_id;
    sl_port_cfg_t cfg;
    tb_frame ends[$];
    tb_frame news[$];
    tb_frame by_frame[int][$];

    // Counts of what the rules did, for coverage
    int delivered;
    int counted;
    int closed;
    int orphans;
    int silent;
    int appended;
    int short_frags;

    function new();
      state    = RxResync;
      next_num = 0;
      next_id  = 1_000_000;
    endfunction

    function void reset();
      state = RxResync;
      open = null;
      next_num = 0;
    endfunction

    // The link went down: an open frame never ends
    function void link_down();
      state = RxResync;
      open  = null;
    endfunction

    function tb_frame new_frame(tb_frame src, bit orphan);
      tb_frame e;
      e           = new(next_id++);
      e.kind      = FramePreStart;
      e.hdr_src   = src;
      e.void_hdr  = orphan || (src.wbytes.size() < HeaderBytes);
      e.frame_num = next_num++;
      e.frame_id  = src.frame_id;
      e.len       = src.wbytes.size();
      e.cell_fate = FateMust;
      e.err       = RxErrNone;
      e.stored    = {};
      news.push_back(e);
      by_frame[src.frame_id].push_back(e);
      return e;
    endfunction

    function void finish(tb_frame e, sl_rx_err_e err);
      e.err   = err;
      e.ended = 1'b1;
      ends.push_back(e);
      if (err == RxErrNone) delivered++;
      else counted++;
    endfunction

    function void close_open();
      finish(open, RxErrFragment);
      closed++;
      open = null;
    endfunction

    function void add_stored(tb_frame e, tb_frame f);
      foreach (f.stored[i]) e.stored.push_back(f.stored[i]);
    endfunction

    // Start or appended continuation: the trailer decides. The trailer is the
    // last four frame bytes received, which reach into the earlier fragments
    // when this one is shorter.
    function void judge(tb_frame e, tb_frame f, bit start);
      byte unsigned data[$];
      byte unsigned stream[$];
      bit [31:0] crc;
      bit fcs_ok;
      bit mcrc_ok;
      int n;
      int total;
      n = f.wbytes.size();
      if (start) open_data = {};
      stream = open_data;
      foreach (f.wbytes[b]) stream.push_back(f.wbytes[b]);
      data = stream;
      for (int b = 0; b < 4 && data.size() > 0; b++) void'(data.pop_back());
      crc = ref_crc_register(data);
      fcs_ok = (stream.size() >= 4) && (trailer_of(stream) == ~crc);
      mcrc_ok = (stream.size() >= 4) && (trailer_of(stream) == (~crc ^ 32'h0000_FFFF));
      data = open_data;
      for (int b = 0; b < n - 4; b++) data.push_back(f.wbytes[b]);
      total = open_data.size() + n;
      if (start) total = n;
      if (total > 4095) total = 4095;
      add_stored(e, f);
      e.len = total;
      open  = null;
      if (f.xgmii) begin
        finish(e, RxErrXgmii);
        state = RxDiscard;
      end else if (fcs_ok) begin
        if (total < MinFrameBytes) finish(e, RxErrRunt);
        else if (total > int'(cfg.max_frame_len)) finish(e, RxErrOversize);
        else if (!start && n < MinFragBytes) finish(e, RxErrFragment);
        else finish(e, RxErrNone);
        state = RxIdle;
      end else if (!mcrc_ok) begin
        finish(e, RxErrCrc);
        state = RxDiscard;
      end else if (total > int'(cfg.max_frame_len)) begin
        finish(e, RxErrOversize);
        state = RxDiscard;
      end else if (n < MinFragBytes) begin
        short_frags++;
        finish(e, RxErrFragment);
        state = RxDiscard;
      end else begin
        state        = RxOpen;
        open         = e;
        open_data    = data;
        expect_count = start ? 1 : (f.frag_code + 1) % 4;
      end
      frame_count = f.smd_code;
    endfunction

    function void orphan(tb_frame f);
      tb_frame e;
      e = new_frame(f, 1'b1);
      add_stored(e, f);
      finish(e, RxErrFragment);
      orphans++;
    endfunction

    function void fragment(tb_frame f);
      ends = {};
      news = {};
      if (f.kind == FramePreStart) begin
        tb_frame e;
        if (state == RxOpen) close_open();
        e = new_frame(f, 1'b0);
        judge(e, f, 1'b1);
        return;
      end
      unique case (state)
        RxOpen: begin
          if (f.smd_code == frame_count && f.count_ok && f.frag_code == expect_count) begin
            appended++;
            judge(open, f, 1'b0);
            return;
          end
          close_open();
          if (f.smd_code != frame_count) orphan(f);
        end
        RxIdle:  orphan(f);
        RxDiscard: begin
          if (f.smd_code != frame_count) orphan(f);
          else silent++;
        end
        default: silent++;
      endcase
      state       = RxDiscard;
      frame_count = f.smd_code;
    endfunction
  endclass

  // ===========================================================================
  // XGMII word stream builder
  // ===========================================================================

  typedef struct {
    bit [XgmiiDataW-1:0] data;
    bit [XgmiiCtlW-1:0]  ctl;
    int                  sfd_id;
    int                  term_lane;
  } tb_word_t;

  class tb_xgmii_builder;
    tb_word_t words[$];
    bit [XgmiiDataW-1:0] cur_data;
    bit [XgmiiCtlW-1:0] cur_ctl;
    int cur_sfd;
    int cur_term;
    int cur_lane;
    longint pos;
    longint last_term;
    // Start lane against terminate lane, counted at the shortest gap
    int min_gap_bins[2][8];
    int starts[2];

    function new();
      cur_lane  = 0;
      cur_sfd   = -1;
      cur_term  = -1;
      pos       = 0;
      last_term = -4;
    endfunction

    function void put(bit [7:0] data, bit ctl, int sfd_id = -1);
      cur_data[8*cur_lane+:8] = data;
      cur_ctl[cur_lane] = ctl;
      if (sfd_id >= 0) cur_sfd = sfd_id;
      cur_lane++;
      pos++;
      if (cur_lane == XgmiiLanes) begin
        words.push_back('{cur_data, cur_ctl, cur_sfd, cur_term});
        cur_lane = 0;
        cur_sfd  = -1;
        cur_term = -1;
      end
    endfunction

    function void idle(longint count);
      for (longint i = 0; i < count; i++) put(XgmiiIdle, 1'b1);
    endfunction

    function void flush();
      while (cur_lane != 0) put(XgmiiIdle, 1'b1);
    endfunction

    function void add_frame(tb_frame f);
      longint start;
      bit [7:0] sfd;
      bit [7:0] sfd_code;
      bit sfd_ctl;
      bit min_gap;
      start = ((last_term / 4) + 1) * 4;
      if (start < pos) start = ((pos + 3) / 4) * 4;
      min_gap = (f.gap == 0);
      start   = ((start + f.gap + 3) / 4) * 4;
      if (!f.lane_any && (((start % 8) == 4) != f.lane4)) begin
        start += 4;
        min_gap = 0;
      end
      if (start != ((last_term / 4) + 1) * 4) min_gap = 0;
      idle(start - pos);
      f.actual_lane4 = ((start % 8) == 4);
      starts[f.actual_lane4]++;
      if (min_gap && last_term >= 0) min_gap_bins[f.actual_lane4][last_term%8]++;

      put(XgmiiStart, 1'b1);
      for (int p = 1; p <= 6; p++) begin
        bit [7:0] value;
        bit [7:0] code;
        bit ctl;
        value = PreambleByte;
        ctl   = 1'b0;
        if (p == 6 && f.wire_kind == FramePreCont) value = FragCount[f.frag_code];
        if (p == f.pre_bad_pos) begin
          if (f.pre_fe) begin
            value = XgmiiError;
            ctl   = 1'b1;
          end else begin
            value = value ^ 8'h10;
          end
        end
        if (f.pre_ctl_at(p, code)) begin
          value = code;
          ctl   = 1'b1;
        end
        put(value, ctl);
      end
      case (f.wire_kind)
        FramePreStart: sfd = SmdStart[f.smd_code];
        FramePreCont:  sfd = SmdCont[f.smd_code];
        default:       sfd = SfdExpress;
      endcase
      if (f.bad_sfd) sfd = 8'hD4;
      sfd_ctl = f.pre_ctl_at(7, sfd_code);
      if (sfd_ctl) sfd = sfd_code;
      put(sfd, sfd_ctl, f.id);
      foreach (f.drive_bytes[i]) begin
        if (i == f.ctl_pos) put(XgmiiIdle, 1'b1);
        else put(f.drive_bytes[i], (i == f.fe_pos));
      end
      cur_term  = cur_lane;
      last_term = pos;
      put(XgmiiTerminate, 1'b1);
    endfunction
  endclass

  // ===========================================================================
  // Observed frames
  // ===========================================================================

  class tb_cell_frame;
    byte unsigned bytes[$];
    sl_frame_end_t fend;
    bit preemptable;
    int ncells;
    int first_num;
    int last_nbytes;
  endclass

  class tb_estop_frame;
    byte unsigned bytes[$];
    bit bad;
    bit closed_empty;
  endclass

endpackage
