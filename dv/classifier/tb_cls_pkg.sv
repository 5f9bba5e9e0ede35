// =============================================================================
// tb_cls_pkg.sv: classifier reference model
// =============================================================================

package tb_cls_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Table geometry and set hashes
  // ===========================================================================

  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = NumStreams / Ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned OvfEntries = 16;

  typedef logic [59:0] key_t;

  // Mask i gives set bit i as the parity of key & mask (DA in bits 47:0)
  localparam key_t MaskA[6] = '{
      60'hBA5_4AB5_905B_4E73,
      60'hD0B_67B7_7A78_2EFD,
      60'h01D_1996_A7D9_5F76,
      60'hAF2_5C90_7DF5_F951,
      60'h934_0BE3_3082_6FD9,
      60'h57D_CBA1_19C3_2EFC
  };

  localparam key_t MaskB[6] = '{
      60'h372_296D_9C67_90F9,
      60'h20D_9A02_A7DC_4B86,
      60'h3D6_EB97_58A3_C0B8,
      60'hCD7_0091_09B8_4714,
      60'h2F6_B0D9_7D95_C327,
      60'h918_E34F_9DA7_5065
  };

  function automatic int unsigned set_of(key_t key, bit table_b);
    int unsigned set = 0;
    for (int i = 0; i < SetBits; i++) begin
      key_t mask = table_b ? MaskB[i] : MaskA[i];
      set |= int'(^(key & mask)) << i;
    end
    return set;
  endfunction

  function automatic key_t key_of_hdr(sl_hdr_rec_t hdr);
    logic [11:0] vid = hdr.vlan_valid ? hdr.vlan_tci[11:0] : 12'h000;
    return {vid, hdr.da};
  endfunction

  // ===========================================================================
  // Lookup state
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic [NumPorts-1:0] mask;
    logic [NumPorts-1:0] tag_mask;
    logic [2:0]          queue_id;
    logic                seq_gen;
    logic                seq_recover;
    logic                drop_on_verdict;
  } fwd_t;

  // Everything a lookup result depends on
  class cls_state;
    fwd_t                fwd         [NumStreams];
    logic [NumPorts-1:0] default_mask[  NumPorts];
    logic [        23:0] pcp_map     [  NumPorts];
    int                  owner       [     key_t];

    function new();
      for (int s = 0; s < NumStreams; s++) fwd[s] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        default_mask[p] = '1;
        pcp_map[p]      = 24'hFA_C688;
      end
    endfunction

    function cls_state copy();
      cls_state other = new();
      other.fwd          = fwd;
      other.default_mask = default_mask;
      other.pcp_map      = pcp_map;
      other.owner        = owner;
      return other;
    endfunction

    function sl_cls_out_t eval(sl_hdr_rec_t hdr, int port);
      sl_cls_out_t                out = '0;
      logic        [NumPorts-1:0] ingress = NumPorts'(1) << port;
      bit                         hit = 0;
      int                         stream = 0;
      int                         pcp;
      key_t                       key;

      out.port              = PortW'(port);
      out.preemptable       = hdr.preemptable;
      out.result.frame_num  = hdr.frame_num;
      out.result.verdict    = VerdictNone;
      out.result.rtag_valid = hdr.rtag_valid;
      out.result.rtag_seq   = hdr.rtag_seq;
      if (hdr.void_rec) return out;

      if (hdr.rtag_valid) begin
        if (hdr.rtag_handle < NumStreams && fwd[hdr.rtag_handle].valid) begin
          hit    = 1;
          stream = int'(hdr.rtag_handle);
        end
      end else begin
        key = key_of_hdr(hdr);
        if (owner.exists(key) && fwd[owner[key]].valid) begin
          hit    = 1;
          stream = owner[key];
        end
      end

      if (hit) begin
        out.result.egress_mask     = fwd[stream].mask & ~ingress;
        out.result.queue_id        = fwd[stream].queue_id;
        out.result.is_stream       = 1'b1;
        out.result.stream          = StreamW'(stream);
        out.result.tag_mask        = fwd[stream].tag_mask;
        out.result.seq_gen         = fwd[stream].seq_gen;
        out.result.seq_recover     = fwd[stream].seq_recover;
        out.result.drop_on_verdict = fwd[stream].drop_on_verdict;
      end else begin
        pcp                    = hdr.vlan_valid ? int'(hdr.vlan_tci[15:13]) : 0;
        out.result.egress_mask = default_mask[port] & ~ingress;
        out.result.queue_id    = pcp_map[port][3*pcp+:3];
      end
      return out;
    endfunction
  endclass

  // ===========================================================================
  // Key placement
  // ===========================================================================

  class cls_model;
    cls_state                cur;
    key_t                    key          [NumStreams];
    bit                      installed    [NumStreams];
    bit                      no_room      [NumStreams];
    int                      place        [NumStreams];
    int                      occupied_a   [      Sets];
    int                      occupied_b   [      Sets];
    int                      occupied_ovf;
    logic     [NumPorts-1:0] fwd_stage    [NumStreams];

    function new();
      cur = new();
      for (int s = 0; s < NumStreams; s++) begin
        key[s]       = '0;
        installed[s] = 0;
        no_room[s]   = 0;
        place[s]     = 0;
        fwd_stage[s] = '0;
      end
      foreach (occupied_a[i]) occupied_a[i] = 0;
      foreach (occupied_b[i]) occupied_b[i] = 0;
      occupied_ovf = 0;
    endfunction

    function void release_slot(int s);
      if (!installed[s]) return;
      case (place[s])
        0: occupied_a[set_of(key[s], 0)]--;
        1: occupied_b[set_of(key[s], 1)]--;
        default: occupied_ovf--;
      endcase
      cur.owner.delete(key[s]);
      installed[s] = 0;
    endfunction

    // A stream that already holds the key keeps its place. Otherwise the old
    // key is removed first and the new one goes to table A, B or overflow.
    function bit install(int s, key_t new_key);
      int a = set_of(new_key, 0);
      int b = set_of(new_key, 1);
      if (installed[s] && key[s] == new_key) return 1;
      release_slot(s);
      no_room[s] = 0;
      if (cur.owner.exists(new_key)) begin
        no_room[s] = 1;
        return 0;
      end
      if (occupied_a[a] < Ways) begin
        occupied_a[a]++;
        place[s] = 0;
      end else if (occupied_b[b] < Ways) begin
        occupied_b[b]++;
        place[s] = 1;
      end else if (occupied_ovf < OvfEntries) begin
        occupied_ovf++;
        place[s] = 2;
      end else begin
        no_room[s] = 1;
        return 0;
      end
      installed[s]       = 1;
      key[s]             = new_key;
      cur.owner[new_key] = s;
      return 1;
    endfunction

    function void remove(int s);
      release_slot(s);
      no_room[s] = 0;
    endfunction

    function logic [31:0] status(int s);
      logic [31:0] word = '0;
      word[0] = installed[s];
      word[1] = no_room[s];
      if (installed[s]) word[3:2] = 2'(place[s]);
      return word;
    endfunction

    function void commit_fwd(int s, logic [31:0] ctrl);
      cur.fwd[s].valid           = ctrl[31];
      cur.fwd[s].mask            = fwd_stage[s];
      cur.fwd[s].tag_mask        = ctrl[16+:NumPorts];
      cur.fwd[s].queue_id        = ctrl[2:0];
      cur.fwd[s].seq_gen         = ctrl[8];
      cur.fwd[s].seq_recover     = ctrl[9];
      cur.fwd[s].drop_on_verdict = ctrl[10];
    endfunction

    function logic [31:0] fwd_ctrl_word(int s);
      logic [31:0] word = '0;
      word[2:0]          = cur.fwd[s].queue_id;
      word[8]            = cur.fwd[s].seq_gen;
      word[9]            = cur.fwd[s].seq_recover;
      word[10]           = cur.fwd[s].drop_on_verdict;
      word[16+:NumPorts] = cur.fwd[s].tag_mask;
      word[31]           = cur.fwd[s].valid;
      return word;
    endfunction
  endclass

  // ===========================================================================
  // Expected results
  // ===========================================================================

  // Headers taken while a change is in flight may see the state before or
  // after it
  class cls_window;
    cls_state old_state;
    cls_state new_state;
  endclass

  class cls_expect;
    sl_hdr_rec_t hdr;
    int          port;
    sl_cls_out_t result;
    cls_window   window;
    bit          optional;
    longint      cycle;
  endclass

endpackage
