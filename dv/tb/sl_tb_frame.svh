// =============================================================================
// sl_tb_frame.svh: log, CRC-32 and Ethernet frame
// =============================================================================

typedef byte unsigned sl_tb_bytes_t[$];

typedef class sl_tb_expect;
typedef class sl_tb_wd_judgement;
typedef class sl_tb_stop;
typedef class sl_tb_model;

// =============================================================================
// Counter bounds
// =============================================================================

typedef struct {
  longint lo;
  longint hi;
} sl_tb_range_t;

function automatic string sl_tb_range_text(sl_tb_range_t range);
  return (range.lo == range.hi) ? $sformatf("%0d", range.lo) :
      $sformatf("%0d..%0d", range.lo, range.hi);
endfunction

// =============================================================================
// Error log
// =============================================================================

class sl_tb_log;
  static int unsigned errors;
  static int unsigned max_errors = 20;
  static string       first_reason = "";
  static longint      max_cycles = 2_000_000;

  static function void error(string msg);
    errors++;
    if (errors == 1) first_reason = msg;
    // Reported with $display so that the run goes on to the counter checks; the
    // end of the test calls $fatal once for all of them
    if (errors <= max_errors) $display("ERROR: [%0.1f ns] %s", $realtime, msg);
  endfunction

  static function void info(string msg);
    $display("[%0.1f ns] %s", $realtime, msg);
  endfunction
endclass

// =============================================================================
// CRC-32 of IEEE 802.3, reflected, table driven
// =============================================================================

class sl_tb_crc;
  static bit [31:0] lut[256];
  static bit        ready;

  static function void init();
    for (int i = 0; i < 256; i++) begin
      bit [31:0] value = 32'(i);
      for (int bit_index = 0; bit_index < 8; bit_index++)
        value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      lut[i] = value;
    end
    ready = 1'b1;
  endfunction

  // Frame check sequence of the first count bytes
  static function bit [31:0] fcs(sl_tb_bytes_t data, int count);
    bit [31:0] crc = '1;
    if (!ready) init();
    for (int i = 0; i < count; i++) crc = lut[crc[7:0]^data[i]] ^ (crc >> 8);
    return ~crc;
  endfunction

  static function void append(ref sl_tb_bytes_t data);
    bit [31:0] value = fcs(data, data.size());
    for (int i = 0; i < 4; i++) data.push_back(value[8*i+:8]);
  endfunction

  // True when the last four bytes are the FCS of the rest
  static function bit check(sl_tb_bytes_t data);
    bit [31:0] value;
    if (data.size() < 5) return 1'b0;
    value = fcs(data, data.size() - 4);
    for (int i = 0; i < 4; i++) if (data[data.size()-4+i] != value[8*i+:8]) return 1'b0;
    return 1'b1;
  endfunction
endclass

// =============================================================================
// Frame
// =============================================================================

class sl_tb_frame;
  localparam bit [15:0] PayloadType = 16'h88B6;

  static int unsigned next_id = 1;

  // Contents
  int unsigned        id;
  int                 ingress;
  bit [47:0]          da;
  bit [47:0]          sa;
  bit                 has_vlan;
  bit [15:0]          tci;
  bit                 has_rtag;
  bit [15:0]          handle;
  bit [15:0]          seq;
  int                 len;
  sl_tb_bytes_t       data;

  // Faults
  bit                 bad_fcs;
  int                 xgmii_error_at = -1;
  bit [7:0]           preamble6 = sl_pkg::PreambleByte;
  bit [7:0]           delimiter = sl_pkg::SfdExpress;
  int                 preamble_ctl_at = -1;
  bit [7:0]           preamble_ctl = sl_pkg::XgmiiSequence;

  // Placement on the wire
  int                 gap = 12;
  bit                 immediate;
  int                 force_lane = -1;
  realtime            not_before;

  // Verdict and scoreboard state
  int                 drop_reason;
  int                 queue;
  bit                 is_stream;
  int                 stream;
  int                 fanout;
  int                 stored_len;
  bit                 uncertain;
  bit                 ignored;
  bit                 before_core_reset;
  bit                 counted_certain;
  sl_tb_expect        dest[sl_pkg::NumPorts];
  bit                 seen[sl_pkg::NumPorts];
  bit                 certain_down[sl_pkg::NumPorts];
  bit                 certain_full[sl_pkg::NumPorts];

  // Features of the new units
  real                stamp;
  sl_tb_wd_judgement  wd;
  sl_tb_stop          stop;
  bit                 recover;
  bit                 generate_seq;
  bit [15:0]          seq_out;
  bit                 seq_judged;
  bit [sl_pkg::NumPorts-1:0] tag_mask;
  bit                 vlan_seen;
  bit                 rtag_seen;

  // Driver record. The delimiter is sampled at t_sfd, and the first DA byte
  // is on the line from t_first_byte, lane time included.
  realtime            t_start;
  realtime            t_end;
  realtime            t_sfd;
  realtime            t_first_byte;
  int                 start_lane;
  int                 sfd_lane;
  bit                 started;
  bit                 ended;
  bit                 cut;

  function new();
    id = next_id++;
  endfunction

  function void push16(ref sl_tb_bytes_t bytes, input bit [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  // Lay out DA, SA, tags, EtherType, id, fill and FCS to len bytes
  function void build();
    sl_tb_bytes_t bytes;
    int           body = len - 4;
    bit [31:0]    value;

    for (int i = 5; i >= 0; i--) bytes.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(sa[8*i+:8]);
    if (has_vlan) begin
      push16(bytes, sl_pkg::EtherTypeVlan);
      push16(bytes, tci);
    end
    if (has_rtag) begin
      push16(bytes, sl_pkg::EtherTypeRtag);
      push16(bytes, handle);
      push16(bytes, seq);
    end
    push16(bytes, PayloadType);
    for (int i = 3; i >= 0; i--) bytes.push_back(id[8*i+:8]);

    while (bytes.size() < body) begin
      value = $urandom();
      for (int i = 0; i < 4 && bytes.size() < body; i++) bytes.push_back(value[8*i+:8]);
    end
    while (bytes.size() > body && bytes.size() > 0) void'(bytes.pop_back());

    value = sl_tb_crc::fcs(bytes, bytes.size());
    if (bad_fcs) value ^= 32'h1 << $urandom_range(31, 0);
    for (int i = 0; i < 4; i++) bytes.push_back(value[8*i+:8]);
    data = bytes;
  endfunction

  // A Terminate in the preamble ends the frame before its first byte
  function bit preamble_cut();
    return preamble_ctl_at >= 0 && preamble_ctl == sl_pkg::XgmiiTerminate;
  endfunction

  function string describe();
    return $sformatf("frame %0d (port %0d, %0d bytes%s%s)", id, ingress, len,
                     has_vlan ? $sformatf(", VLAN %04h", tci) : "",
                     has_rtag ? $sformatf(", R-tag %0d/%0d", handle, seq) : "");
  endfunction
endclass

// =============================================================================
// One frame expected at one egress port
// =============================================================================

class sl_tb_expect;
  sl_tb_frame   frame;
  int           egress;
  int           queue;
  sl_tb_bytes_t bytes;
  bit           tag_added;
  bit           may_drop;
  bit           wd_may;
  realtime      t_out;
  int           fragments;
  bit           owed;
  bit           done;
  bit           missing;
endclass

// Frame id carried after the tags and the EtherType, or 0 when absent
function automatic int unsigned sl_tb_frame_id(sl_tb_bytes_t bytes);
  int offset = 12;
  if (bytes.size() < 18) return 0;
  if ({bytes[offset], bytes[offset+1]} == sl_pkg::EtherTypeVlan) offset += 4;
  if (bytes.size() >= offset + 2 && {bytes[offset], bytes[offset+1]} == sl_pkg::EtherTypeRtag)
    offset += 6;
  if (bytes.size() < offset + 6) return 0;
  if ({bytes[offset], bytes[offset+1]} != sl_tb_frame::PayloadType) return 0;
  return {bytes[offset+2], bytes[offset+3], bytes[offset+4], bytes[offset+5]};
endfunction
