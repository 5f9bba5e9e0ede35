// =============================================================================
// sl_wd_service.sv: re-arms, missing events and miss counts
// =============================================================================

`include "sl_assert.svh"

module sl_wd_service
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic                          time_valid_i,
    // Requests of the stream state
    input  logic         [NumStreams-1:0] svc_late_i,
    input  logic         [NumStreams-1:0] svc_good_i,
    input  logic         [NumStreams-1:0] svc_rearm_i,
    output logic         [   StreamW-1:0] svc_stream_o,
    input  sl_wd_end_e                    svc_end_i,
    input  logic                          svc_drop_i,
    input  logic         [    WdWinW-1:0] svc_late_tag_i,
    output logic                          ack_valid_o,
    output logic         [NumStreams-1:0] ack_hot_o,
    output logic                          ack_late_o,
    output logic                          ack_good_o,
    output logic                          ack_rearm_o,
    // Windows dropped by a new configuration or a time step
    input  logic                          clear_valid_i,
    input  logic         [   StreamW-1:0] clear_stream_i,
    input  logic                          clear_all_i,
    // Window state, own copy
    input  logic                          win_we_i,
    input  logic         [   StreamW-1:0] win_waddr_i,
    input  sl_wd_win_t                    win_wdata_i,
    output logic                          win_req_o,
    output logic         [   StreamW-1:0] win_req_addr_o,
    output sl_wd_win_t                    win_req_data_o,
    // Next close toward the wheel
    output logic                          link_req_o,
    output logic                          link_valid_o,
    output logic         [   StreamW-1:0] link_stream_o,
    output logic         [   TimeNsW-1:0] link_close_o,
    input  logic                          link_ready_i,
    // Missing events, counter steps and pending bounds
    output logic                          ev_valid_o,
    output sl_wd_event_t                  ev_o,
    input  logic                          ev_ready_i,
    output logic                          cnt_valid_o,
    output sl_wd_cnt_t                    cnt_o,
    input  logic                          cnt_ready_i,
    output logic                          bound_valid_o,
    output logic         [   StreamW-1:0] bound_stream_o,
    output logic         [    WdWinW-1:0] bound_tag_o,
    output logic         [ DeadlineW-1:0] bound_time_o,
    input  logic                          bound_ready_i,
    // Consecutive misses and the alarm threshold
    output logic                          alarm_valid_o,
    output logic         [   StreamW-1:0] alarm_stream_o,
    input  logic         [   StreamW-1:0] miss_raddr_i,
    output logic         [     MissW-1:0] miss_rdata_o
);

  typedef enum logic [1:0] {
    OpLate,
    OpGood,
    OpRearm
  } op_e;

  localparam int unsigned OffW = 35;
  // Copies of the select of the close offset, one per slice
  localparam int unsigned OffSliceW = 12;
  localparam int unsigned OffSlices = (OffW + OffSliceW - 1) / OffSliceW;
  localparam int unsigned Stages = 5;
  // Decode of the acting stream, by group and member
  localparam int unsigned AckGroupSize = 16;
  localparam int unsigned AckGroups = NumStreams / AckGroupSize;
  localparam int unsigned AckMemberW = $clog2(AckGroupSize);

  // ===========================================================================
  // Pick
  // ===========================================================================

  // One request a cycle is picked, late missings of any stream first, then
  // the lowest stream, leaving out the streams already picked or in the
  // pipeline. Within a stream a late missing goes before a good resolution,
  // and both before the re-arm. The pick is registered before the window is
  // read. The streams in the pipeline are kept in a register that follows
  // the stages, which keeps the decode of six stream numbers off the pick.
  logic [    Stages-1:0] stage_valid;
  logic [   StreamW-1:0] stage_stream  [Stages];
  logic [NumStreams-1:0] busy_q;
  logic [NumStreams-1:0] busy_enter;
  logic [NumStreams-1:0] busy_leave;
  logic [NumStreams-1:0] late_free;
  logic [NumStreams-1:0] any_free;
  logic [NumStreams-1:0] late_hot;
  logic [NumStreams-1:0] any_hot;
  logic [     StreamW:0] late_pick;
  logic [     StreamW:0] any_pick;
  logic                  stall;
  logic                  pick_valid_q;
  logic [   StreamW-1:0] pick_stream_q;
  op_e                   pick_op_q;

  always_comb begin
    late_free = svc_late_i & ~busy_q;
    any_free  = (svc_late_i | svc_good_i | svc_rearm_i) & ~busy_q;
    late_hot  = lowest_one(late_free);
    any_hot   = lowest_one(any_free);
    late_pick = first_stream(late_free);
    any_pick  = first_stream(any_free);
  end

  // A new pick enters, the last stage leaves when it acts, and a pick that a
  // step clears leaves as well
  always_comb begin
    busy_enter = '0;
    busy_leave = '0;
    if (!stall && !clear_all_i && any_pick[StreamW]) begin
      busy_enter = late_pick[StreamW] ? late_hot : any_hot;
    end
    if (!stall && stage_valid[Stages-1]) begin
      busy_leave[stage_stream[Stages-1]] = 1'b1;
    end
    if (clear_all_i && pick_valid_q) begin
      busy_leave[pick_stream_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~busy_leave) | busy_enter;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pick_valid_q <= 1'b0;
    end else if (clear_all_i) begin
      pick_valid_q <= 1'b0;
    end else if (!stall) begin
      pick_valid_q <= any_pick[StreamW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      if (late_pick[StreamW]) begin
        pick_stream_q <= late_pick[StreamW-1:0];
        pick_op_q     <= OpLate;
      end else begin
        pick_stream_q <= any_pick[StreamW-1:0];
        pick_op_q     <= (|(any_hot & svc_good_i)) ? OpGood : OpRearm;
      end
    end
  end

  logic take;

  assign take         = pick_valid_q && !stall && !clear_all_i;
  assign svc_stream_o = pick_stream_q;

  logic [WinW-1:0] win_rdata;

  sl_ram_1r1w #(
      .Width(WinW),
      .Depth(NumStreams)
  ) u_win (
      .clk_i  (clk_i),
      .we_i   (win_we_i),
      .waddr_i(win_waddr_i),
      .wdata_i(win_wdata_i),
      .re_i   (take),
      .raddr_i(pick_stream_q),
      .rdata_o(win_rdata)
  );

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  // Stage 0 has the window from the RAM, stage 1 the offsets, stage 2 the low
  // halves of the sums, stage 3 the full sums and stage 4 acts. A request of a stream that is
  // cleared meanwhile still gives its missing event, but changes nothing else.
  logic [Stages-1:0] kill;
  logic [Stages-1:0] drop_q;

  always_comb begin
    for (int unsigned i = 0; i < Stages; i++) begin
      kill[i] = clear_all_i || (clear_valid_i && clear_stream_i == stage_stream[i]);
    end
  end

  op_e                      op_q         [   Stages];
  sl_wd_end_e               end_q        [   Stages];
  logic       [ WdWinW-1:0] late_tag_q   [   Stages];
  sl_wd_win_t               win_q        [   Stages];

  logic       [   OffW-1:0] off_back_q   [        4];
  logic       [        3:0] back_hot_q   [OffSlices];
  logic       [   OffW-1:0] off_close;
  logic       [   OffW-1:0] off_next_q;
  logic       [       32:0] close_lo_q;
  logic       [       32:0] open_lo_q;
  logic       [       32:0] next_lo_q;
  logic       [TimeNsW-1:0] close_q;
  logic       [TimeNsW-1:0] open_next_q;
  logic       [TimeNsW-1:0] close_next_q;

  logic       [       31:0] off_close_hi;
  logic       [       31:0] close_hi_q   [        2];
  logic       [       31:0] next_hi_q    [        2];
  logic       [        1:0] back_q;
  sl_wd_win_t               win_read;

  assign win_read = win_rdata;

  // A late missing lies one to three windows behind the window in the RAM.
  // The window is registered as read, and the offset of the close from its
  // open is formed for every choice in the next stage, each into its own
  // register, and selected in the stage after. Synthesis shares the carry
  // chain of subtractors that feed one register behind an operand select.
  always_comb begin
    for (int unsigned s = 0; s < OffSlices; s++) begin
      for (int unsigned b = s * OffSliceW; b < (s + 1) * OffSliceW && b < OffW; b++) begin
        off_close[b] = (back_hot_q[s][0] && off_back_q[0][b]) ||
            (back_hot_q[s][1] && off_back_q[1][b]) || (back_hot_q[s][2] && off_back_q[2][b]) ||
            (back_hot_q[s][3] && off_back_q[3][b]);
      end
    end
  end

  assign off_close_hi = {{(TimeNsW - OffW) {off_close[OffW-1]}}, off_close[OffW-1:32]};

  // Sums of stages 1 and 2, each from a prefix adder. The third offset
  // subtracts twice and once the period, reduced to two operands by a row of
  // full adders, with the two ones of both complements as the free low bit and
  // the carry in.
  logic [OffW-1:0] off_width;
  logic [OffW-1:0] off_period_n;
  logic [OffW-1:0] off_double_n;
  logic [OffW-1:0] back_three_sum;
  logic [OffW-1:0] back_three_carry;
  logic [OffW-1:0] off_back         [1:3];
  logic [OffW-1:0] off_next;
  logic [    32:0] close_lo;
  logic [    32:0] open_lo;
  logic [    32:0] next_lo;
  logic [    31:0] close_hi         [  2];
  logic [    31:0] next_hi          [  2];

  always_comb begin
    off_width = OffW'(win_q[1].width);
    off_period_n = ~OffW'(win_q[1].period);
    off_double_n = ~(OffW'(win_q[1].period) << 1);
    back_three_sum = off_width ^ off_period_n ^ off_double_n;
    back_three_carry = {
      (off_width[OffW-2:0] & off_period_n[OffW-2:0]) |
          (off_width[OffW-2:0] & off_double_n[OffW-2:0]) |
          (off_period_n[OffW-2:0] & off_double_n[OffW-2:0]),
      1'b1
    };
    off_back[1] = OffW'(fast_sum(TimeNsW'(off_width), TimeNsW'(off_period_n), 1'b1));
    off_back[2] = OffW'(fast_sum(TimeNsW'(off_width), TimeNsW'(off_double_n), 1'b1));
    off_back[3] = OffW'(fast_sum(TimeNsW'(back_three_sum), TimeNsW'(back_three_carry), 1'b1));
    off_next = OffW'(fast_sum(TimeNsW'(off_width), TimeNsW'(win_q[1].period), 1'b0));

    close_lo = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(off_close[31:0]), 1'b0));
    open_lo = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(win_q[2].period), 1'b0));
    next_lo = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(off_next_q[31:0]), 1'b0));
    for (int unsigned k = 0; k < 2; k++) begin
      close_hi[k] = 32'(fast_sum(TimeNsW'(win_q[2].open[63:32]), TimeNsW'(off_close_hi), 1'(k)));
      next_hi[k] =
          32'(fast_sum(TimeNsW'(win_q[2].open[63:32]), TimeNsW'(off_next_q[OffW-1:32]), 1'(k)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_valid <= '0;
      drop_q      <= '0;
    end else if (!stall) begin
      stage_valid[0] <= take;
      drop_q[0]      <= svc_drop_i || (clear_valid_i && clear_stream_i == pick_stream_q);
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_valid[i] <= stage_valid[i-1];
        drop_q[i]      <= drop_q[i-1] || kill[i-1];
      end
    end else begin
      drop_q <= drop_q | kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      stage_stream[0] <= pick_stream_q;
      op_q[0]         <= pick_op_q;
      end_q[0]        <= svc_end_i;
      late_tag_q[0]   <= svc_late_tag_i;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_stream[i] <= stage_stream[i-1];
        op_q[i]         <= op_q[i-1];
        end_q[i]        <= end_q[i-1];
        late_tag_q[i]   <= late_tag_q[i-1];
      end
      win_q[1] <= win_read;
      back_q   <= 2'(win_read.tag - late_tag_q[0]);
      for (int unsigned i = 2; i < Stages; i++) begin
        win_q[i] <= win_q[i-1];
      end

      // Stage 1: offsets of the close and of the next close from the open
      off_back_q[0] <= off_width;
      for (int unsigned k = 1; k < 4; k++) begin
        off_back_q[k] <= off_back[k];
      end
      for (int unsigned s = 0; s < OffSlices; s++) begin
        back_hot_q[s] <= (op_q[1] != OpLate) ? 4'b0001 : 4'b0001 << back_q;
      end
      off_next_q <= off_next;

      // Stage 2: low halves, and the high halves of the closes for either
      // carry, each into its own register
      close_lo_q <= close_lo;
      open_lo_q <= open_lo;
      next_lo_q <= next_lo;
      close_hi_q <= close_hi;
      next_hi_q <= next_hi;

      // Stage 3: carry selects of the high halves
      close_q <= {close_lo_q[32] ? close_hi_q[1] : close_hi_q[0], close_lo_q[31:0]};
      open_next_q <= {win_q[3].open[63:32] + 32'(open_lo_q[32]), open_lo_q[31:0]};
      close_next_q <= {next_lo_q[32] ? next_hi_q[1] : next_hi_q[0], next_lo_q[31:0]};
    end
  end

  // ===========================================================================
  // Actions
  // ===========================================================================

  logic                     act;
  logic                     dropped;
  logic       [StreamW-1:0] act_stream;
  op_e                      act_op;
  sl_wd_end_e               act_end;
  sl_wd_win_t               act_win;
  logic                     missing;
  logic                     need_link;
  logic                     need_event;
  logic                     need_bound;
  logic                     ready;
  logic                     do_step;
  logic       [  MissW-1:0] miss_q     [NumStreams];
  logic       [  MissW-1:0] miss_now;
  logic       [  MissW-1:0] miss_new;

  assign act = stage_valid[Stages-1];
  assign dropped = drop_q[Stages-1] || kill[Stages-1];
  assign act_stream = stage_stream[Stages-1];
  assign act_op = op_q[Stages-1];
  assign act_end = end_q[Stages-1];
  assign act_win = win_q[Stages-1];
  assign miss_now = miss_q[act_stream];
  assign missing    = (act_op == OpLate) || (act_op == OpRearm && act_end == EndMissing &&
                                             !act_win.quiet);
  assign need_link = (act_op == OpRearm) && !dropped;
  assign need_event = missing;
  assign need_bound = (act_op == OpRearm) && (act_end == EndPending) && !dropped;
  assign ready      = (!need_link || link_ready_i) && (!need_event || (ev_ready_i && cnt_ready_i)) &&
      (!need_bound || bound_ready_i);
  assign do_step = act && ready;
  assign stall = act && !ready;

  always_comb begin
    miss_new = miss_now;
    if (missing) begin
      miss_new = (miss_now == '1) ? miss_now : miss_now + MissW'(1);
    end else if (act_op == OpGood || (act_op == OpRearm && act_end == EndGood && !act_win.quiet)) begin
      miss_new = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        miss_q[s] <= '0;
      end
    end else begin
      if (do_step && !dropped) begin
        miss_q[act_stream] <= miss_new;
      end
      if (clear_valid_i) begin
        miss_q[clear_stream_i] <= '0;
      end
    end
  end

  assign miss_rdata_o = miss_q[miss_raddr_i];

  always_comb begin
    win_req_o                   = do_step && need_link;
    win_req_addr_o              = act_stream;
    win_req_data_o              = act_win;
    win_req_data_o.open         = open_next_q;
    win_req_data_o.tag          = act_win.tag + WdWinW'(1);
    win_req_data_o.quiet        = 1'b0;
    win_req_data_o.quiet_before = act_win.quiet;
  end

  assign link_req_o = act && need_link;
  assign link_valid_o = do_step && need_link;
  assign link_stream_o = act_stream;
  assign link_close_o = close_next_q;

  assign ev_valid_o = do_step && need_event;
  assign ev_o = '{
          stream: act_stream,
          verdict: VerdictMissing,
          port: '0,
          stamp: '{ns: close_q, frac: '0},
          locked: time_valid_i
      };
  assign cnt_valid_o = do_step && need_event;
  assign cnt_o = '{stream: act_stream, index: CntMissing};

  assign bound_valid_o = do_step && need_bound;
  assign bound_stream_o = act_stream;
  assign bound_tag_o = act_win.tag;
  assign bound_time_o = close_q[DeadlineW-1:0] + DeadlineW'(PendBoundNs);

  // The acting stream is decoded from the stage before into a group and a
  // member register, so the acknowledgement reaches every stream through one
  // gate rather than a compare of the stream number
  logic [   AckGroups-1:0] act_group_q;
  logic [AckGroupSize-1:0] act_member_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      act_group_q  <= '0;
      act_member_q <= '0;
    end else if (!stall) begin
      act_group_q  <= AckGroups'(1) << stage_stream[Stages-2][StreamW-1:AckMemberW];
      act_member_q <= AckGroupSize'(1) << stage_stream[Stages-2][AckMemberW-1:0];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      ack_hot_o[s] = act_group_q[s/AckGroupSize] && act_member_q[s%AckGroupSize];
    end
  end

  assign ack_valid_o = do_step;
  assign ack_late_o = (act_op == OpLate);
  assign ack_good_o = (act_op == OpGood);
  assign ack_rearm_o = (act_op == OpRearm);

  assign alarm_valid_o  = do_step && !dropped && missing && act_win.critical && (act_win.thresh != '0) &&
      (miss_new == MissW'(act_win.thresh)) && (miss_now != miss_new);
  assign alarm_stream_o = act_stream;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_late_back,
             !(stage_valid[0] && op_q[0] == OpLate) || (win_read.tag - late_tag_q[0]) <= WdWinW'(3),
             clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_act_known, stage_valid, clk_i, rst_n_i)
  `SL_ASSERT(a_back_onehot, stage_valid[2] |-> $onehot(back_hot_q[0]), clk_i, rst_n_i)

  // The busy register against the streams of the pick and the stages
  logic [NumStreams-1:0] busy_held;

  always_comb begin
    busy_held = '0;
    for (int unsigned i = 0; i < Stages; i++) begin
      if (stage_valid[i]) busy_held[stage_stream[i]] = 1'b1;
    end
    if (pick_valid_q) busy_held[pick_stream_q] = 1'b1;
  end

  `SL_ASSERT(a_busy_held, busy_q == busy_held, clk_i, rst_n_i)
  `SL_ASSERT(a_ack_hot, !act || ack_hot_o == NumStreams'(1) << act_stream, clk_i, rst_n_i)

endmodule
