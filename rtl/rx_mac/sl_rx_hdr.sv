// =============================================================================
// sl_rx_hdr.sv: frame routing, numbering and header records
// =============================================================================

`include "sl_assert.svh"

module sl_rx_hdr
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_n_i,
    input  logic               link_up_i,
    input  logic               word_valid_i,
    // The word error and the start fields used by the rules arrive as the plan
    // and the error
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_rx_word_t        word_i,
    input  sl_rx_start_t       start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The two words that follow word_i, one and two cycles ahead of it. Only
    // their data, ends and byte counts are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               ahead1_valid_i,
    input  sl_rx_word_t        ahead1_i,
    input  logic               ahead2_valid_i,
    input  sl_rx_word_t        ahead2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl_rx_plan_e        plan_i,
    input  logic               close_i,
    input  logic               more_i,
    input  sl_rx_err_e         err_i,
    input  logic               estop_match_i,
    input  logic               cell_room_i,
    input  logic               cell_room_pair_i,
    output logic         [1:0] reserve_o,
    output logic               refused_o,
    output logic               beat_valid_o,
    output sl_rx_beat_t        beat_o,
    output logic               hdr_valid_o,
    output sl_hdr_rec_t        hdr_o,
    input  logic               hdr_ready_i,
    output logic               hdr_push_o
);

  localparam int unsigned DaBytes = 6;
  localparam logic [WordByteW-1:0] HeaderTailBytes = WordByteW'(HeaderBytes - 2 * WordBytes);

  // ===========================================================================
  // Routing at the first word
  // ===========================================================================

  // Express frames, start fragments and counted orphan continuations are new
  // frames with a number of their own. A start fragment reserves a second
  // cell slot so that its first cell is never cut, because the cell crossing
  // numbers frames in the order of their first cells. The stop match comes
  // from the stop path, which sees the word a cycle earlier.
  logic                         estop_hit;
  logic                         new_frame;
  logic                         room;
  sl_rx_route_t                 route_q;
  sl_rx_route_t                 route_new;
  sl_rx_route_t                 route_cur;
  sl_rx_route_t                 open_route_q;
  logic                         open_hdr_lost_q;
  logic         [FrameNumW-1:0] frame_num_q;
  logic                         take;

  assign estop_hit = estop_match_i && (plan_i == PlanExpress);
  assign take = word_valid_i && word_i.first && link_up_i;
  assign new_frame = (plan_i == PlanExpress) || (plan_i == PlanStart) || (plan_i == PlanOrphan);
  assign room = (plan_i == PlanStart) ? cell_room_pair_i : cell_room_i;

  always_comb begin
    route_new = '0;
    route_new.preemptable = (plan_i != PlanExpress);
    if (plan_i == PlanAppend) begin
      route_new = open_route_q;
    end else if (new_frame) begin
      route_new.estop     = link_up_i && estop_hit;
      route_new.to_cell   = link_up_i && !estop_hit && room;
      route_new.frame_num = frame_num_q;
    end
  end

  assign route_cur = route_gate(word_i.first ? route_new : route_q, link_up_i);

  always_comb begin
    reserve_o = '0;
    if (take && new_frame && route_new.to_cell) begin
      reserve_o = (plan_i == PlanStart) ? 2'd2 : 2'd1;
    end
  end

  // A new frame without room is refused here and counted as an overflow
  assign refused_o = take && new_frame && !estop_hit && !room;

  // ===========================================================================
  // Header record at the first word
  // ===========================================================================

  // The record of a new frame is formed and pushed at its first word, from
  // that word and the two words behind it in the decode and check stages, so
  // the core can count the frame from here on. A frame that ends before the
  // header is complete, and an orphan continuation, get a void record. A
  // record that finds the output register full is lost, and the frame is
  // then dropped at its end.
  logic        [XgmiiDataW-1:0] bytes0;
  logic        [XgmiiDataW-1:0] bytes1;
  logic        [XgmiiDataW-1:0] bytes2;
  logic                         header_bytes;
  logic                         hdr_want;
  logic                         hdr_full;
  logic                         hdr_void;
  logic                         hdr_room;
  logic                         hdr_push;
  logic                         hdr_lost_now;
  logic                         hdr_lost_frame;
  logic                         hdr_lost_q;
  logic                         is_vlan;
  logic                         rtag_at12;
  logic                         rtag_at16;
  sl_hdr_rec_t                  rec;

  assign bytes0 = word_i.data;
  assign bytes1 = ahead1_i.data;
  assign bytes2 = ahead2_i.data;

  // Continuations carry no header
  assign header_bytes = (plan_i == PlanExpress) || (plan_i == PlanStart);

  assign hdr_want = take && new_frame && route_cur.to_cell;
  assign hdr_full = header_bytes && !word_i.last && !ahead1_i.last &&
      (!ahead2_i.last || (ahead2_i.nbytes >= HeaderTailBytes));
  assign hdr_void = !hdr_full;
  assign hdr_room = !hdr_valid_o || hdr_ready_i;
  assign hdr_push = hdr_want && hdr_room;
  assign hdr_lost_now = hdr_want && !hdr_room;

  always_comb begin
    if (word_i.first) begin
      hdr_lost_frame = (plan_i == PlanAppend) ? open_hdr_lost_q : hdr_lost_now;
    end else begin
      hdr_lost_frame = hdr_lost_q;
    end
  end

  assign is_vlan   = (field16(bytes1, 4) == EtherTypeVlan);
  assign rtag_at12 = (field16(bytes1, 4) == EtherTypeRtag);
  assign rtag_at16 = is_vlan && (field16(bytes2, 0) == EtherTypeRtag);

  always_comb begin
    rec             = '0;
    rec.frame_num   = route_cur.frame_num;
    rec.void_rec    = hdr_void;
    rec.preemptable = route_cur.preemptable;
    rec.lane4       = start_i.lane4;
    rec.ts          = start_i.ts;
    for (int b = 0; b < DaBytes; b++) begin
      rec.da[8*(DaBytes-1-b)+:8] = bytes0[8*b+:8];
    end
    if (!hdr_void) begin
      rec.vlan_valid = is_vlan;
      rec.vlan_tci   = is_vlan ? field16(bytes1, 6) : '0;
      if (rtag_at16) begin
        rec.rtag_valid  = 1'b1;
        rec.rtag_handle = field16(bytes2, 2);
        rec.rtag_seq    = field16(bytes2, 4);
      end else if (rtag_at12) begin
        rec.rtag_valid  = 1'b1;
        rec.rtag_handle = field16(bytes1, 6);
        rec.rtag_seq    = field16(bytes2, 0);
      end
    end
  end

  // ===========================================================================
  // Fragment flags
  // ===========================================================================

  sl_rx_frag_t frag;

  always_comb begin
    frag.cont   = (start_i.kind == FramePreCont);
    frag.append = (plan_i == PlanAppend);
    frag.close  = word_i.first && close_i;
    frag.more   = word_i.last && more_i;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic        beat_valid_q;
  sl_rx_beat_t beat_q;
  logic        hdr_valid_q;
  sl_hdr_rec_t hdr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      route_q         <= '0;
      open_route_q    <= '0;
      open_hdr_lost_q <= 1'b0;
      frame_num_q     <= '0;
      hdr_lost_q      <= 1'b0;
      beat_valid_q    <= 1'b0;
      hdr_valid_q     <= 1'b0;
    end else begin
      beat_valid_q <= word_valid_i;
      if (word_valid_i) begin
        route_q    <= route_cur;
        hdr_lost_q <= hdr_lost_frame;
      end else begin
        route_q <= route_gate(route_q, link_up_i);
      end
      if (word_valid_i && word_i.last && more_i) begin
        open_route_q    <= route_cur;
        open_hdr_lost_q <= hdr_lost_frame;
      end else begin
        open_route_q <= route_gate(open_route_q, link_up_i);
      end
      if (reserve_o != '0) begin
        frame_num_q <= frame_num_q + 1'b1;
      end
      if (!link_up_i) begin
        hdr_valid_q <= 1'b0;
      end else if (hdr_push) begin
        hdr_valid_q <= 1'b1;
      end else if (hdr_ready_i) begin
        hdr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      beat_q.first    <= word_i.first;
      beat_q.last     <= word_i.last;
      beat_q.nbytes   <= word_i.nbytes;
      beat_q.data     <= word_i.data;
      beat_q.route    <= route_cur;
      beat_q.frag     <= frag;
      beat_q.err      <= err_i;
      beat_q.hdr_lost <= hdr_lost_frame;
    end
    if (hdr_push) begin
      hdr_q <= rec;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;
  assign hdr_valid_o  = hdr_valid_q && link_up_i;
  assign hdr_o        = hdr_q;
  assign hdr_push_o   = hdr_push;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(HdrPushWithRoom, hdr_push |-> hdr_room, clk_i, rst_n_i)
  `SL_ASSERT(HdrPushAtFirst, hdr_push |-> word_valid_i && word_i.first, clk_i, rst_n_i)
  `SL_ASSERT(Ahead1Follows, take && !word_i.last |-> ahead1_valid_i && !ahead1_i.first, clk_i,
             rst_n_i)
  `SL_ASSERT(Ahead2Follows,
             take && !word_i.last && !ahead1_i.last |-> ahead2_valid_i && !ahead2_i.first, clk_i,
             rst_n_i)
  `SL_ASSERT(HdrHold, hdr_valid_o && !hdr_ready_i && link_up_i |=> $stable(hdr_q)
                      && (hdr_valid_o || !link_up_i), clk_i, rst_n_i)
  `SL_ASSERT(HdrNotWhileDown, hdr_valid_o |-> link_up_i, clk_i, rst_n_i)
  `SL_ASSERT(EstopNoCells, route_cur.estop |-> !route_cur.to_cell, clk_i, rst_n_i)
  `SL_ASSERT(RefusedNoCells, refused_o |-> !route_cur.to_cell && !route_cur.estop, clk_i, rst_n_i)

endmodule
