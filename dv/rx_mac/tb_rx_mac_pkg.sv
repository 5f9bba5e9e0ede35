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
    bit noise;
    int ctl_pos;
    byte unsigned wbytes[$];
    byte unsigned drive_bytes[$];

    // Filled by the driver
    bit actual_lane4;
    bit sfd_seen;
    sl_tstamp_t sfd_time;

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
    endfunction

    function void build();
      byte unsigned content[$];
      bit [31:0] fcs;
      int body;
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
      fcs = ~ref_crc_register(content);
      if (bad_crc) fcs[$urandom_range(31)] ^= 1'b1;
      wbytes = content;
      for (int b = 0; b < 4; b++) wbytes.push_back(fcs[8*b+:8]);
      if (len < 4) begin
        wbytes = {};
        for (int b = 0; b < len; b++) wbytes.push_back(fcs[8*b+:8]);
      end
      if (fe_pos >= 0 && fe_pos < wbytes.size()) wbytes[fe_pos] = XgmiiError;
      // An idle inside the data ends the frame there, the rest is noise
      drive_bytes = wbytes;
      if (ctl_pos >= 0 && ctl_pos < wbytes.size()) begin
        while (wbytes.size() > ctl_pos) void'(wbytes.pop_back());
      end else begin
        ctl_pos = -1;
      end
    endfunction

    // Reference behaviour of the ingress MAC for this frame
    function void predict(sl_port_cfg_t cfg);
      int L;
      bit xgmii;
      bit crc_ok;
      byte unsigned tmp[$];
      L = wbytes.size();
      xgmii = (pre_bad_pos >= 0) || bad_sfd || (fe_pos >= 0 && fe_pos < L) || (ctl_pos >= 0);
      crc_ok = (ref_crc_register(wbytes) == RefResidue);
      estop = cfg.estop_enable && L >= 6 &&
          {wbytes[0], wbytes[1], wbytes[2], wbytes[3], wbytes[4], wbytes[5]} == cfg.estop_da;
      vlan = 0;
      tag_at12 = 0;
      tag_at16 = 0;
      if (L >= 22) begin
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
      else if (kind != FrameExpress) err = RxErrFragment;
      else err = RxErrNone;
    endfunction

    function string describe();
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
        bit ctl;
        value = PreambleByte;
        ctl   = 1'b0;
        if (p == 6 && f.kind == FramePreCont) value = FragCount[f.frag_code];
        if (p == f.pre_bad_pos) begin
          if (f.pre_fe) begin
            value = XgmiiError;
            ctl   = 1'b1;
          end else begin
            value = value ^ 8'h10;
          end
        end
        if (f.noise && p == 3) begin
          value = XgmiiIdle;
          ctl   = 1'b1;
        end
        put(value, ctl);
      end
      case (f.kind)
        FramePreStart: sfd = SmdStart[f.smd_code];
        FramePreCont:  sfd = SmdCont[f.smd_code];
        default:       sfd = SfdExpress;
      endcase
      if (f.bad_sfd) sfd = 8'hD4;
      put(sfd, 1'b0, f.id);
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
  endclass

  class tb_estop_frame;
    byte unsigned bytes[$];
    bit bad;
    bit closed_empty;
  endclass

endpackage
