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
    input  logic         [NumStreams-1:0] svc_good_i,
    input  logic         [NumStreams-1:0] svc_rearm_i,
    input  logic         [NumStreams-1:0] svc_pending_i,
    output logic         [   StreamW-1:0] svc_stream_o,
    input  sl_wd_end_e                    svc_end_i,
    input  logic                          svc_drop_i,
    output logic                          ack_valid_o,
    output logic         [NumStreams-1:0] ack_hot_o,
    output logic                          ack_good_o,
    output logic                          ack_rearm_o,
    // Late missing events of the store, and windows moved into it
    input  logic                          late_valid_i,
    input  logic         [   StreamW-1:0] late_stream_i,
    input  logic         [  KeptIdxW-1:0] late_index_i,
    input  logic                          late_stale_i,
    output logic                          late_take_o,
    output logic                          late_done_o,
    output logic         [  KeptIdxW-1:0] late_done_index_o,
    input  logic         [   TimeNsW-1:0] late_close_i,
    input  logic                          room_i,
    output logic                          handoff_valid_o,
    output logic         [   StreamW-1:0] handoff_stream_o,
    output logic         [   TimeNsW-1:0] handoff_close_o,
    // Windows dropped by a new configuration or a time step
    input  logic                          clear_valid_i,
    input  logic         [   StreamW-1:0] clear_stream_i,
    input  logic                          clear_all_i,
    // Re-armed windows that the store found already resolved
    input  logic                          void_valid_i,
    input  logic         [   StreamW-1:0] void_stream_i,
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
    // Missing events and counter steps
    output logic                          ev_valid_o,
    output sl_wd_event_t                  ev_o,
    input  logic                          ev_ready_i,
    output logic                          cnt_valid_o,
    output sl_wd_cnt_t                    cnt_o,
    input  logic                          cnt_ready_i,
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
  localparam int unsigned Stages = 5;
  // Decode of the acting stream, by group and member
  localparam int unsigned AckGroupSize = 16;
  localparam int unsigned AckGroups = NumStreams / AckGroupSize;
  localparam int unsigned AckMemberW = $clog2(AckGroupSize);

  // ===========================================================================
  // Pick
  // ===========================================================================

  // One request a cycle is picked, the late missing offered by the store
  // first, then the lowest stream, leaving out the streams already picked or
  // in the pipeline. Within a stream a good resolution goes before the
  // re-arm. A re-arm that moves a window into the store waits while the
  // store has no room for it. The pick is registered before the window is
  // read. The streams in the pipeline are kept in a register that follows
  // the stages, which keeps the decode of six stream numbers off the pick.
  logic [    Stages-1:0] stage_valid;
  logic [   StreamW-1:0] stage_stream  [Stages];
  logic [NumStreams-1:0] busy_q;
  logic [NumStreams-1:0] busy_enter;
  logic [NumStreams-1:0] busy_leave;
  logic [NumStreams-1:0] any_free;
  logic [NumStreams-1:0] late_hot;
  logic [NumStreams-1:0] any_hot;
  logic                  late_free;
  logic [     StreamW:0] any_pick;
  logic                  stall;
  logic                  pick_valid_q;
  logic [   StreamW-1:0] pick_stream_q;
  op_e                   pick_op_q;
  logic [  KeptIdxW-1:0] pick_index_q;
  logic                  pick_stale_q;

  always_comb begin
    late_free = late_valid_i && !busy_q[late_stream_i];
    late_hot  = NumStreams'(1) << late_stream_i;
    any_free  = (svc_good_i | (svc_rearm_i & ~(svc_pending_i &{NumStreams{!room_i}}))) & ~busy_q;
    any_hot   = lowest_one(any_free);
    any_pick  = first_stream(any_free);
  end

  // A new pick enters, the last stage leaves when it acts, and a pick that a
  // step clears leaves as well. A late missing is not cleared by a step,
  // because its record in the store waits for it.
  always_comb begin
    busy_enter = '0;
    busy_leave = '0;
    if (!stall && !clear_all_i && (late_free || any_pick[StreamW])) begin
      busy_enter = late_free ? late_hot : any_hot;
    end
    if (!stall && stage_valid[Stages-1]) begin
      busy_leave[stage_stream[Stages-1]] = 1'b1;
    end
    if (clear_all_i && pick_valid_q && pick_op_q != OpLate) begin
      busy_leave[pick_stream_q] = 1'b1;
    end
  end

  assign late_take_o = !stall && !clear_all_i && late_free;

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
      pick_valid_q <= pick_valid_q && stall && (pick_op_q == OpLate);
    end else if (!stall) begin
      pick_valid_q <= late_free || any_pick[StreamW];
    end
  end

  // A late missing whose stream is committed or stepped before it is taken
  // still gives its event, but changes no count
  logic pick_clear;

  assign pick_clear = clear_all_i || (clear_valid_i && clear_stream_i == pick_stream_q);

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      if (late_free) begin
        pick_stream_q <= late_stream_i;
        pick_op_q     <= OpLate;
        pick_index_q  <= late_index_i;
        pick_stale_q  <= late_stale_i || (clear_valid_i && clear_stream_i == late_stream_i);
      end else begin
        pick_stream_q <= any_pick[StreamW-1:0];
        pick_op_q     <= (|(any_hot & svc_good_i)) ? OpGood : OpRearm;
        pick_index_q  <= '0;
        pick_stale_q  <= 1'b0;
      end
    end else begin
      pick_stale_q <= pick_stale_q || pick_clear;
    end
  end

  logic take;

  assign take         = pick_valid_q && !stall && (!clear_all_i || pick_op_q == OpLate);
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
  // halves of the sums, stage 3 the full sums and stage 4 acts. A request of
  // a stream that is cleared meanwhile still gives its missing event and
  // moves its window into the store, but changes nothing else.
  logic [Stages-1:0] kill;
  logic [Stages-1:0] drop_q;

  always_comb begin
    for (int unsigned i = 0; i < Stages; i++) begin
      kill[i] = clear_all_i || (clear_valid_i && clear_stream_i == stage_stream[i]);
    end
  end

  op_e                       op_q         [Stages];
  sl_wd_end_e                end_q        [Stages];
  logic       [KeptIdxW-1:0] index_q      [Stages];
  sl_wd_win_t                win_q        [Stages];

  logic       [    OffW-1:0] off_close_q;
  logic       [    OffW-1:0] off_close;
  logic       [    OffW-1:0] off_next_q;
  logic       [        32:0] close_lo_q;
  logic       [        32:0] open_lo_q;
  logic       [        32:0] next_lo_q;
  logic       [ TimeNsW-1:0] close_q;
  logic       [ TimeNsW-1:0] open_next_q;
  logic       [ TimeNsW-1:0] close_next_q;

  logic       [        31:0] off_close_hi;
  logic       [        31:0] close_hi_q   [     2];
  logic       [        31:0] next_hi_q    [     2];
  sl_wd_win_t                win_read;

  assign win_read = win_rdata;

  // The close of the window in the RAM is its open plus its width, and the
  // next close adds the period as well. Late missings take their close from
  // the store.
  assign off_close    = off_close_q;
  assign off_close_hi = {{(TimeNsW - OffW) {off_close[OffW-1]}}, off_close[OffW-1:32]};

  // Sums of stages 1 and 2, each from a prefix adder
  logic [OffW-1:0] off_width;
  logic [OffW-1:0] off_next;
  logic [    32:0] close_lo;
  logic [    32:0] open_lo;
  logic [    32:0] next_lo;
  logic [    31:0] close_hi  [2];
  logic [    31:0] next_hi   [2];

  always_comb begin
    off_width = OffW'(win_q[1].width);
    off_next  = OffW'(fast_sum(TimeNsW'(off_width), TimeNsW'(win_q[1].period), 1'b0));

    close_lo  = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(off_close[31:0]), 1'b0));
    open_lo   = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(win_q[2].period), 1'b0));
    next_lo   = 33'(fast_sum(TimeNsW'(win_q[2].open[31:0]), TimeNsW'(off_next_q[31:0]), 1'b0));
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
      drop_q[0]      <= (pick_op_q == OpLate) ? (pick_stale_q || pick_clear) :
          (svc_drop_i || (clear_valid_i && clear_stream_i == pick_stream_q));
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
      index_q[0]      <= pick_index_q;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_stream[i] <= stage_stream[i-1];
        op_q[i]         <= op_q[i-1];
        end_q[i]        <= end_q[i-1];
        index_q[i]      <= index_q[i-1];
      end
      win_q[1] <= win_read;
      for (int unsigned i = 2; i < Stages; i++) begin
        win_q[i] <= win_q[i-1];
      end

      // Stage 1: offsets of the close and of the next close from the open
      off_close_q <= off_width;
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
  logic                     ready;
  logic                     do_step;
  logic       [  MissW-1:0] miss_q     [NumStreams];
  logic       [  MissW-1:0] miss_new;

  assign act = stage_valid[Stages-1];
  assign dropped = drop_q[Stages-1] || kill[Stages-1];
  assign act_stream = stage_stream[Stages-1];
  assign act_op = op_q[Stages-1];
  assign act_end = end_q[Stages-1];
  assign act_win = win_q[Stages-1];
  assign missing    = (act_op == OpLate) || (act_op == OpRearm && act_end == EndMissing &&
                                             !act_win.quiet);
  assign need_link = (act_op == OpRearm) && !dropped;
  assign need_event = missing;
  assign ready = (!need_link || link_ready_i) && (!need_event || (ev_ready_i && cnt_ready_i));
  assign do_step = act && ready;
  assign stall = act && !ready;

  // Changes of the count in window order. While a window of the stream
  // waits in the store, the ends of its later windows are folded into a
  // held sequence: the misses ahead of its first good window, whether it
  // holds a good window, and the misses after its last good window. The
  // waiting window's own end applies first and the held sequence after it.
  typedef struct packed {
    logic             good;
    logic [MissW-1:0] head;
    logic [MissW-1:0] tail;
  } held_t;

  logic  [NumStreams-1:0] hold_q;
  held_t                  held_read;
  held_t                  held_write;

  // The acting stream's state is read a stage ahead. No other action of the
  // stream can change it meanwhile, and a clear drops the action.
  logic                   read_hold_q;
  logic                   read_good_q;
  logic  [     MissW-1:0] read_count_q;
  logic  [     MissW-1:0] read_head_q;
  logic  [     MissW-1:0] read_tail_q;

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      read_hold_q  <= hold_q[stage_stream[Stages-2]];
      read_count_q <= miss_q[stage_stream[Stages-2]];
    end
  end

  sl_ram_1r1w #(
      .Width($bits(held_t)),
      .Depth(NumStreams)
  ) u_held (
      .clk_i  (clk_i),
      .we_i   (do_step && !dropped),
      .waddr_i(act_stream),
      .wdata_i(held_write),
      .re_i   (!stall && stage_valid[Stages-2]),
      .raddr_i(stage_stream[Stages-2]),
      .rdata_o(held_read)
  );

  assign read_good_q = held_read.good;
  assign read_head_q = held_read.head;
  assign read_tail_q = held_read.tail;

  function automatic logic [MissW-1:0] miss_inc(logic [MissW-1:0] value);
    return (value == '1) ? value : value + MissW'(1);
  endfunction

  function automatic logic [MissW-1:0] miss_add(logic [MissW-1:0] a, logic [MissW-1:0] b);
    logic [MissW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MissW] ? '1 : sum[MissW-1:0];
  endfunction

  logic             own_good;
  logic             window_end;
  logic             resolve;
  logic             start_hold;
  logic             reach;
  logic [MissW-1:0] thresh;
  logic [MissW-1:0] own_count;
  logic [MissW-1:0] head_sum;
  logic             hold_new;
  logic             good_new;
  logic [MissW-1:0] head_new;
  logic [MissW-1:0] tail_new;
  logic             start_q;

  always_comb begin
    thresh     = MissW'(act_win.thresh);
    own_good   = act_op == OpGood || (act_op == OpRearm && act_end == EndGood && !act_win.quiet);
    window_end = act_op == OpRearm && act_end != EndPending && !act_win.quiet;
    resolve    = act_op == OpGood || act_op == OpLate;
    start_hold = act_op == OpRearm && act_end == EndPending && !read_hold_q;

    // Own end
    own_count  = missing ? miss_inc(read_count_q) : own_good ? '0 : read_count_q;
    head_sum   = miss_add(own_count, read_head_q);

    miss_new   = own_count;
    reach      = missing && own_count == thresh && own_count != read_count_q;
    hold_new   = read_hold_q || start_hold;
    good_new   = read_good_q && read_hold_q;
    head_new   = read_hold_q ? read_head_q : '0;
    tail_new   = read_hold_q ? read_tail_q : '0;

    if (read_hold_q && resolve) begin
      // Waiting window resolved, then the held sequence
      miss_new = read_good_q ? read_tail_q : head_sum;
      reach    = reach || (own_count < thresh && read_head_q < thresh && head_sum >= thresh);
      hold_new = 1'b0;
      good_new = 1'b0;
      head_new = '0;
      tail_new = '0;
    end else if (read_hold_q && window_end) begin
      // Later window held. A run that reaches the threshold without the
      // waiting window alarms at once.
      miss_new = read_count_q;
      if (!missing) begin
        good_new = 1'b1;
        tail_new = '0;
        reach    = 1'b0;
      end else if (!read_good_q) begin
        head_new = miss_inc(read_head_q);
        reach    = head_new == thresh && head_new != read_head_q;
      end else begin
        tail_new = miss_inc(read_tail_q);
        reach    = tail_new == thresh && tail_new != read_tail_q;
      end
    end
  end

  assign held_write = '{good: good_new, head: head_new, tail: tail_new};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      start_q <= 1'b0;
      hold_q  <= '0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        miss_q[s] <= '0;
      end
    end else begin
      start_q <= do_step && !dropped && start_hold;
      if (do_step && !dropped) begin
        miss_q[act_stream] <= miss_new;
        hold_q[act_stream] <= hold_new;
      end

      // A window found resolved at its move into the store holds nothing
      if (void_valid_i && start_q) begin
        hold_q[void_stream_i] <= 1'b0;
      end

      // A step drops the held sequences and a commit the stream's count too.
      // A held sequence is read only while its stream holds, and starts
      // empty with the hold.
      if (clear_all_i) begin
        hold_q <= '0;
      end
      if (clear_valid_i) begin
        miss_q[clear_stream_i] <= '0;
        hold_q[clear_stream_i] <= 1'b0;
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
          stamp: '{ns: (act_op == OpLate) ? late_close_i : close_q, frac: '0},
          locked: time_valid_i
      };
  assign cnt_valid_o = do_step && need_event;
  assign cnt_o = '{stream: act_stream, index: CntMissing};

  // A window that closed with pending frames moves into the store, also when
  // its stream was cleared meanwhile. The store frees a late missing's record
  // once its event has left.
  assign handoff_valid_o = do_step && (act_op == OpRearm) && (act_end == EndPending);
  assign handoff_stream_o = act_stream;
  assign handoff_close_o = close_q;
  assign late_done_o = do_step && (act_op == OpLate);
  assign late_done_index_o = index_q[Stages-1];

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
  assign ack_good_o = (act_op == OpGood);
  assign ack_rearm_o = (act_op == OpRearm);

  assign alarm_valid_o = do_step && !dropped && reach && act_win.critical && (act_win.thresh != '0);
  assign alarm_stream_o = act_stream;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(a_act_known, stage_valid, clk_i, rst_n_i)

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
