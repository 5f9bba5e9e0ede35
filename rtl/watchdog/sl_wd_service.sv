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
    input  logic         [NumStreams-1:0] svc_rearm_i,
    input  logic         [NumStreams-1:0] svc_pending_i,
    output logic         [   StreamW-1:0] svc_stream_o,
    input  sl_wd_end_e                    svc_end_i,
    input  logic                          svc_drop_i,
    output logic                          ack_valid_o,
    output logic         [NumStreams-1:0] ack_hot_o,
    output logic                          ack_rearm_o,
    // Decided windows of the store, and windows moved into it
    input  logic                          late_valid_i,
    input  logic         [   StreamW-1:0] late_stream_i,
    input  logic         [  KeptIdxW-1:0] late_index_i,
    input  logic                          late_good_i,
    output logic                          late_take_o,
    output logic                          late_done_o,
    output logic         [  KeptIdxW-1:0] late_done_index_o,
    input  logic         [   TimeNsW-1:0] late_close_i,
    input  logic                          room_i,
    output logic                          handoff_valid_o,
    output logic         [   StreamW-1:0] handoff_stream_o,
    output logic         [   TimeNsW-1:0] handoff_close_o,
    input  logic                          alloc_valid_i,
    input  logic         [   StreamW-1:0] alloc_stream_i,
    input  logic         [  KeptIdxW-1:0] alloc_index_i,
    // Commits, which drop open windows and clear the count, and time steps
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
    OpRearm,
    OpClear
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

  // One request a cycle is picked, the decided window offered by the store
  // first, then the re-arm or owed clear of the lowest stream, leaving out
  // the streams already picked or in the pipeline. A re-arm that moves a
  // window into the store waits while the store has no room for it. The pick
  // is registered before the window is read. The streams in the pipeline are
  // kept in a register that follows the stages, which keeps the decode of six
  // stream numbers off the pick.
  logic [    Stages-1:0] stage_valid;
  logic [   StreamW-1:0] stage_stream  [Stages];
  logic [NumStreams-1:0] busy_q;
  logic [NumStreams-1:0] busy_enter;
  logic [NumStreams-1:0] busy_leave;
  logic [NumStreams-1:0] clear_req_q;
  logic [NumStreams-1:0] pre_q;
  logic [NumStreams-1:0] after_q;
  logic [NumStreams-1:0] rearm_ok;
  logic [NumStreams-1:0] clear_ok;
  logic [NumStreams-1:0] any_free;
  logic [NumStreams-1:0] late_hot;
  logic [NumStreams-1:0] any_hot;
  logic                  late_free;
  logic [     StreamW:0] any_pick;
  logic                  any_clear;
  logic                  stall;
  logic                  pick_valid_q;
  logic [   StreamW-1:0] pick_stream_q;
  op_e                   pick_op_q;
  logic [  KeptIdxW-1:0] pick_index_q;

  // A stream that owes a clear re-arms only the window declared before it
  always_comb begin
    late_free = late_valid_i && !busy_q[late_stream_i];
    late_hot  = NumStreams'(1) << late_stream_i;
    rearm_ok  = svc_rearm_i & ~(svc_pending_i &{NumStreams{!room_i}}) & (~clear_req_q | pre_q);
    clear_ok  = clear_req_q & ~pre_q;
    any_free  = (rearm_ok | clear_ok) & ~busy_q;
    any_hot   = lowest_one(any_free);
    any_pick  = first_stream(any_free);
    any_clear = |(any_hot & clear_ok);
  end

  // A new pick enters, the last stage leaves when it acts, and a re-arm that
  // a step clears at the pick leaves as well. A decided window and a clear
  // stay, because a record in the store or an owed clear waits for them.
  always_comb begin
    busy_enter = '0;
    busy_leave = '0;
    if (!stall && !clear_all_i && (late_free || any_pick[StreamW])) begin
      busy_enter = late_free ? late_hot : any_hot;
    end
    if (!stall && stage_valid[Stages-1]) begin
      busy_leave[stage_stream[Stages-1]] = 1'b1;
    end
    if (clear_all_i && pick_valid_q && pick_op_q == OpRearm) begin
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
      pick_valid_q <= pick_valid_q && stall && (pick_op_q != OpRearm);
    end else if (!stall) begin
      pick_valid_q <= late_free || any_pick[StreamW];
    end
  end

  // A commit in the cycle of the take drops the re-arm's link
  logic pick_clear;

  assign pick_clear = clear_valid_i && clear_stream_i == pick_stream_q;

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      if (late_free) begin
        pick_stream_q <= late_stream_i;
        pick_op_q     <= late_good_i ? OpGood : OpLate;
        pick_index_q  <= late_index_i;
      end else begin
        pick_stream_q <= any_pick[StreamW-1:0];
        pick_op_q     <= any_clear ? OpClear : OpRearm;
        pick_index_q  <= '0;
      end
    end
  end

  logic take;

  assign take         = pick_valid_q && !stall && (!clear_all_i || pick_op_q != OpRearm);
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
  // halves of the sums, stage 3 the full sums and stage 4 acts. A re-arm of a
  // stream that is committed or stepped meanwhile re-arms nothing, but still
  // gives its missing event and moves its window into the store, and its end
  // counts in its place, ahead of a commit's clear. A clear acts as a
  // satisfied window that gives no event, no link and no acknowledgement. The
  // drop bit gates only a re-arm, and the other operations carry it unread.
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
      drop_q[0]      <= svc_drop_i || pick_clear;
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

  // ===========================================================================
  // Window order of the miss count
  // ===========================================================================

  // Every window of a stream that waits in the store is on its stream's
  // list, oldest first, linked to the waiting records before and after it.
  // Each record keeps the ends of the windows that follow it up to the next
  // waiting record: whether one was good, the misses ahead of the first good
  // window and the misses after the last one (equal without a good window).
  // A window end known at its re-arm joins the newest record's ends, or the
  // count when none waits. A decided record joins its own end and its ends
  // to the record before it, or to the count when it is the oldest. The ends
  // join associatively, so the count follows the window order whatever the
  // order of the decisions. A commit's clear joins as a satisfied window,
  // behind every window declared before the commit. Steps and commits leave
  // the lists as they are, because every window that closed before them
  // still ends in its place.
  typedef struct packed {
    logic             good;
    logic [MissW-1:0] head;
    logic [MissW-1:0] tail;
  } ends_t;

  typedef struct packed {
    logic                valid;
    logic [KeptIdxW-1:0] index;
  } link_t;

  // A record keeps the alarm settings of its window, because the window state
  // holds those of a later commit once the stream has been armed again
  typedef struct packed {
    ends_t              after;
    link_t              older;
    link_t              newer;
    logic               critical;
    logic [ThreshW-1:0] thresh;
  } record_t;

  record_t                  record_q       [KeptEntries];
  logic    [NumStreams-1:0] newest_valid_q;
  logic    [  KeptIdxW-1:0] newest_index_q [ NumStreams];

  // The acting stream's list is read two stages ahead and the ends a stage
  // ahead. No other action of the stream can change them meanwhile, and a
  // record moved in is linked within a cycle of its re-arm.
  link_t                    target_q;
  link_t                    target_act_q;
  link_t                    newer_read_q;
  link_t                    newer_act_q;
  logic                     target_good_q;
  logic    [     MissW-1:0] target_head_q;
  ends_t                    own_ends_q;
  logic    [     MissW-1:0] tail_in_q;
  logic                     own_critical_q;
  logic    [   ThreshW-1:0] own_thresh_q;

  // Record by index, by AND and OR, because an index of KeptIdxW bits can
  // pass the last record
  function automatic record_t record_at(logic [KeptIdxW-1:0] index, record_t records[KeptEntries]);
    record_t value;
    value = '0;
    for (int unsigned e = 0; e < KeptEntries; e++) begin
      if (index == KeptIdxW'(e)) value |= records[e];
    end
    return value;
  endfunction

  // Each read uses either the links or the ends
  /* verilator lint_off UNUSEDSIGNAL */
  record_t links_read;
  record_t target_read;
  record_t own_read;
  /* verilator lint_on UNUSEDSIGNAL */

  assign links_read  = record_at(index_q[Stages-3], record_q);
  assign target_read = record_at(target_q.index, record_q);
  assign own_read    = record_at(index_q[Stages-2], record_q);

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      // Stage 2: a record's neighbours, or the stream's newest record
      if (op_q[Stages-3] == OpRearm || op_q[Stages-3] == OpClear) begin
        target_q.valid <= newest_valid_q[stage_stream[Stages-3]];
        target_q.index <= newest_index_q[stage_stream[Stages-3]];
      end else begin
        target_q <= links_read.older;
      end
      newer_read_q <= links_read.newer;

      // Stage 3: the ends to join, the count and the settings
      target_act_q <= target_q;
      newer_act_q <= newer_read_q;
      target_good_q <= target_q.valid && target_read.after.good;
      target_head_q <= target_read.after.head;
      own_ends_q <= (op_q[Stages-2] == OpRearm || op_q[Stages-2] == OpClear) ? '0 : own_read.after;
      tail_in_q <= target_q.valid ? target_read.after.tail : miss_q[stage_stream[Stages-2]];
      own_critical_q <= own_read.critical;
      own_thresh_q <= own_read.thresh;
    end
  end

  function automatic logic [MissW-1:0] miss_run(logic [MissW-1:0] earlier, logic [MissW-1:0] later);
    logic [MissW+1:0] sum;
    sum = {2'b0, earlier} + {2'b0, later} + (MissW + 2)'(1);
    return (sum > (MissW + 2)'({MissW{1'b1}})) ? '1 : sum[MissW-1:0];
  endfunction

  logic              own_good;
  logic              known;
  logic              decided;
  logic              apply;
  logic              left_known;
  logic              reach_join;
  logic              reach_lead;
  logic              reach;
  logic              critical;
  logic  [MissW-1:0] thresh;
  logic  [MissW-1:0] run;
  ends_t             joined;

  // The acting window's end, then the ends after its record when it was
  // decided, join the target's ends.
  //
  // A run alarms once, when the count reaches the threshold in window order,
  // and so only once every window back to the last satisfied one or clear
  // has ended. The misses of a summary that follow a good window in it have
  // a known count, and are checked as they join. Its leading misses do not,
  // until the window ahead of them ends. A miss that joins the count, or a
  // summary that holds a good window, is checked against the run it joins.
  // A decided good record makes the leading misses of its own ends known,
  // and they are checked from zero.
  //
  // A decided record is judged by its own settings. A clear lies between any
  // two windows of different settings, so a run that it completes, and its
  // own leading misses, lie within them.
  always_comb begin
    decided = act_op == OpLate || act_op == OpGood;
    critical = decided ? own_critical_q : act_win.critical;
    thresh = MissW'(decided ? own_thresh_q : act_win.thresh);
    own_good    = act_op == OpGood || act_op == OpClear ||
        (act_op == OpRearm && act_end == EndGood && !act_win.quiet);
    known = own_good || missing;
    apply = do_step && known;
    run = miss_run(tail_in_q, own_ends_q.head);
    joined.good = target_good_q || own_good || own_ends_q.good;
    joined.head = (target_good_q || own_good) ? target_head_q : run;
    joined.tail = (own_good || own_ends_q.good) ? own_ends_q.tail : run;
    left_known = !target_act_q.valid || target_good_q;
    reach_join = missing && left_known && tail_in_q < thresh && run >= thresh;
    reach_lead = own_good && own_ends_q.head >= thresh;
    reach = reach_join || reach_lead;
  end

  // Links and settings of a window moved into the store, a cycle after its
  // re-arm acted
  link_t               handoff_older_q;
  logic                handoff_critical_q;
  logic  [ThreshW-1:0] handoff_thresh_q;

  always_ff @(posedge clk_i) begin
    if (do_step) begin
      handoff_older_q    <= target_act_q;
      handoff_critical_q <= act_win.critical;
      handoff_thresh_q   <= act_win.thresh;
    end
  end

  // ===========================================================================
  // Clears owed by commits
  // ===========================================================================

  // A commit's clear goes behind every window declared before it. When the
  // stream has nothing waiting and nothing under way, the count is cleared
  // at once. Otherwise a clear is owed, behind the stream's re-arm when one
  // waits (pre). A window declared while the clear is owed puts a second
  // clear behind its re-arm (after), so a stream owes at most
  // [re-arm] clear [re-arm clear]. Commits with no declared window between
  // them owe one clear. Only one operation of a stream is in the pipeline at
  // a time, so the owed state moves on when its operation acts. A re-arm
  // acts after its pick unless a step drops the pick.
  logic [NumStreams-1:0] clear_hit;
  logic [NumStreams-1:0] clear_done;
  logic [NumStreams-1:0] rearm_done;
  logic                  direct;

  always_comb begin
    clear_hit = clear_valid_i ? NumStreams'(1) << clear_stream_i : '0;
    clear_done = (do_step && act_op == OpClear) ? ack_hot_o : '0;
    rearm_done = (do_step && act_op == OpRearm) ? ack_hot_o : '0;
    direct     = clear_valid_i && !newest_valid_q[clear_stream_i] &&
        !svc_rearm_i[clear_stream_i] && !busy_q[clear_stream_i] &&
        !clear_req_q[clear_stream_i] && !(alloc_valid_i && alloc_stream_i == clear_stream_i);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      clear_req_q <= '0;
      pre_q       <= '0;
      after_q     <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic owed;
        logic pre;
        logic after;
        logic waiting;
        owed    = clear_req_q[s];
        pre     = pre_q[s] && !rearm_done[s];
        after   = after_q[s];
        waiting = svc_rearm_i[s] && !rearm_done[s];
        if (clear_done[s]) begin
          owed  = after_q[s];
          pre   = after_q[s];
          after = 1'b0;
        end
        if (clear_hit[s] && !direct) begin
          if (!owed) begin
            owed = 1'b1;
            pre  = waiting;
          end else if (!pre && waiting) begin
            after = 1'b1;
          end
        end
        clear_req_q[s] <= owed;
        pre_q[s]       <= pre;
        after_q[s]     <= after;
      end
    end
  end

  // ===========================================================================
  // Lists and counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      newest_valid_q <= '0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        miss_q[s]         <= '0;
        newest_index_q[s] <= '0;
      end
      for (int unsigned e = 0; e < KeptEntries; e++) begin
        record_q[e] <= '0;
      end
    end else begin
      // Window ends
      if (apply) begin
        if (target_act_q.valid) begin
          record_q[target_act_q.index].after <= joined;
        end else begin
          miss_q[act_stream] <= joined.tail;
        end
      end

      // A decided record leaves its list
      if (apply && decided) begin
        if (target_act_q.valid) begin
          record_q[target_act_q.index].newer <= newer_act_q;
        end
        if (newer_act_q.valid) begin
          record_q[newer_act_q.index].older <= target_act_q;
        end else begin
          newest_valid_q[act_stream] <= target_act_q.valid;
          newest_index_q[act_stream] <= target_act_q.index;
        end
      end

      // A record joins its stream's list as the newest
      if (alloc_valid_i) begin
        record_q[alloc_index_i] <= '{
            after: '0,
            older: handoff_older_q,
            newer: '0,
            critical: handoff_critical_q,
            thresh: handoff_thresh_q
        };
        if (handoff_older_q.valid) begin
          record_q[handoff_older_q.index].newer <= '{valid: 1'b1, index: alloc_index_i};
        end
        newest_valid_q[alloc_stream_i] <= 1'b1;
        newest_index_q[alloc_stream_i] <= alloc_index_i;
      end

      // A commit of an idle stream clears its count at once
      if (direct) begin
        miss_q[clear_stream_i] <= '0;
      end
    end
  end

  assign miss_rdata_o = miss_q[miss_raddr_i];

  // ===========================================================================
  // Requests out
  // ===========================================================================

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
  // its stream was committed meanwhile. The store frees a decided window's
  // record once its end is applied.
  assign handoff_valid_o = do_step && (act_op == OpRearm) && (act_end == EndPending);
  assign handoff_stream_o = act_stream;
  assign handoff_close_o = close_q;
  assign late_done_o = do_step && decided;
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

  // The stream state takes only the acknowledgement of a re-arm
  assign ack_valid_o = do_step;
  assign ack_rearm_o = (act_op == OpRearm);

  assign alarm_valid_o = apply && reach && critical && (thresh != '0);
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

  // A record is linked in the cycle after the re-arm that moved it
  `SL_ASSERT(a_alloc_after_handoff, alloc_valid_i |-> $past(handoff_valid_o), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_lists_apart, apply && decided && alloc_valid_i && alloc_stream_i == act_stream,
                   clk_i, rst_n_i)

  // Owed clears. A clear is never picked ahead of the re-arm declared before
  // it, and a re-arm of a stream that owes a clear is picked only as that
  // re-arm. The waiting re-arm of pre and after stays requested until it acts.
  logic pick_enter;
  logic pick_owed;

  assign pick_enter = !stall && !clear_all_i && !late_free && any_pick[StreamW];
  assign pick_owed  = clear_req_q[any_pick[StreamW-1:0]];

  `SL_ASSERT_NEVER(a_clear_pick_pre, pick_enter && any_clear && pre_q[any_pick[StreamW-1:0]],
                   clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_clear_pick_owed, pick_enter && any_clear && !pick_owed, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_rearm_pick_owed,
                   pick_enter && !any_clear && pick_owed && !pre_q[any_pick[StreamW-1:0]], clk_i,
                   rst_n_i)
  `SL_ASSERT_NEVER(a_pre_owed, |(pre_q & ~clear_req_q), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_after_owed, |(after_q & ~(clear_req_q & ~pre_q)), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_pre_waits, |(pre_q & ~svc_rearm_i), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_after_waits, |(after_q & ~svc_rearm_i), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_clear_act_owed, |(clear_done & ~clear_req_q), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_direct_idle, direct && (|(busy_enter & clear_hit)), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_direct_apply, direct && act && act_stream == clear_stream_i, clk_i, rst_n_i)

`ifndef SYNTHESIS
  // Records on a list and their streams, kept for the checks below
  logic [KeptEntries-1:0] sim_listed_q;
  logic [    StreamW-1:0] sim_owner_q     [KeptEntries];
  logic                   sim_newest_good;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sim_listed_q <= '0;
    end else begin
      if (apply && decided) begin
        sim_listed_q[index_q[Stages-1]] <= 1'b0;
      end
      if (alloc_valid_i) begin
        sim_listed_q[alloc_index_i] <= 1'b1;
        sim_owner_q[alloc_index_i]  <= alloc_stream_i;
      end
    end
  end

  always_comb begin
    sim_newest_good = 1'b1;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (newest_valid_q[s] && !(sim_listed_q[newest_index_q[s]] &&
                                 sim_owner_q[newest_index_q[s]] == StreamW'(s))) begin
        sim_newest_good = 1'b0;
      end
    end
  end

  // A decided record's end is applied once, from its own stream's list, and
  // the links it follows stay within that list
  `SL_ASSERT(
      a_apply_listed,
      !(apply && decided) || (sim_listed_q[index_q[Stages-1]] && sim_owner_q[index_q[Stages-1]] == act_stream),
      clk_i, rst_n_i)
  `SL_ASSERT(
      a_target_listed,
      !(apply && target_act_q.valid) || (sim_listed_q[target_act_q.index] && sim_owner_q[target_act_q.index] == act_stream),
      clk_i, rst_n_i)
  `SL_ASSERT(
      a_newer_listed,
      !(apply && decided && newer_act_q.valid) || (sim_listed_q[newer_act_q.index] && sim_owner_q[newer_act_q.index] == act_stream),
      clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_alloc_listed, alloc_valid_i && sim_listed_q[alloc_index_i], clk_i, rst_n_i)
  `SL_ASSERT(a_newest_listed, sim_newest_good, clk_i, rst_n_i)

  // Whether the last run of the count, and of each summary that holds a
  // good window, has reached the threshold at some join. The run of a
  // summary without a good window has no known count and is kept clear, and
  // so is a run under a threshold of 0, because a clear can change the
  // threshold that the next run is judged by.
  logic [KeptEntries-1:0] sim_tail_hit_q;
  logic [ NumStreams-1:0] sim_count_hit_q;
  logic                   sim_left_hit;
  logic                   sim_joined_hit;
  logic                   sim_joined_known;

  always_comb begin
    sim_left_hit = target_act_q.valid ? sim_tail_hit_q[target_act_q.index] :
        sim_count_hit_q[act_stream];
    if (own_ends_q.good) begin
      sim_joined_hit = decided && sim_tail_hit_q[index_q[Stages-1]];
    end else if (own_good) begin
      sim_joined_hit = reach_lead && thresh != '0;
    end else begin
      sim_joined_hit = left_known && (sim_left_hit || reach_join);
    end
    sim_joined_known = !target_act_q.valid || joined.good;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sim_tail_hit_q  <= '0;
      sim_count_hit_q <= '0;
    end else begin
      if (apply) begin
        if (target_act_q.valid) begin
          sim_tail_hit_q[target_act_q.index] <= sim_joined_hit;
        end else begin
          sim_count_hit_q[act_stream] <= sim_joined_hit;
        end
      end
      if (alloc_valid_i) begin
        sim_tail_hit_q[alloc_index_i] <= 1'b0;
      end
      if (direct) begin
        sim_count_hit_q[clear_stream_i] <= 1'b0;
      end
    end
  end

  // Every run crosses the threshold at one join only, and a run with a known
  // count stands at the threshold or above exactly when it has crossed it.
  // The tail that a decided record carries over from its own ends may follow
  // a clear, and was checked against its own settings when it joined.
  `SL_ASSERT_NEVER(a_run_crossed_once, apply && reach_join && sim_left_hit, clk_i, rst_n_i)
  `SL_ASSERT(
      a_run_crossed_known,
      !(apply && sim_joined_known && thresh != '0 && !(decided && own_ends_q.good)) || sim_joined_hit == (joined.tail >= thresh),
      clk_i, rst_n_i)
`endif

endmodule
