// =============================================================================
// sl_wd_kept.sv: closed windows waiting for outcomes
// =============================================================================

`include "sl_assert.svh"

module sl_wd_kept
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    // Engine time, the steps that restart bounds, and the commits that count
    // as moves of a waiting record
    input  logic [DeadlineW-1:0] now_i,
    input  logic                 step_i,
    input  logic                 clear_valid_i,
    input  logic [  StreamW-1:0] clear_stream_i,
    // Registered frame outcomes
    input  logic                 oc_valid_i,
    input  logic [  StreamW-1:0] oc_stream_i,
    input  logic [   WdWinW-1:0] oc_window_i,
    input  logic                 oc_good_i,
    // Windows moved in from the stream state, each announced a cycle ahead
    input  logic                 alloc_next_i,
    input  logic                 alloc_valid_i,
    input  logic [  StreamW-1:0] alloc_stream_i,
    input  logic [   WdWinW-1:0] alloc_tag_i,
    input  logic [    PendW-1:0] alloc_pend_i,
    input  logic                 alloc_ended_i,
    input  logic                 alloc_good_i,
    input  logic                 alloc_stepped_i,
    input  logic [  TimeNsW-1:0] alloc_close_i,
    output logic                 room_o,
    output logic [ KeptIdxW-1:0] alloc_index_o,
    // Missing flags, two a cycle
    output logic [          1:0] flag_valid_o,
    output logic [  StreamW-1:0] flag_stream_o  [2],
    input  logic [          1:0] flag_ready_i,
    // Decided windows toward the service engine
    output logic                 late_valid_o,
    output logic [  StreamW-1:0] late_stream_o,
    output logic [ KeptIdxW-1:0] late_index_o,
    output logic                 late_good_o,
    input  logic                 late_take_i,
    input  logic                 done_valid_i,
    input  logic [ KeptIdxW-1:0] done_index_i,
    input  logic [ KeptIdxW-1:0] close_index_i,
    output logic [  TimeNsW-1:0] close_o
);

  localparam int unsigned E = KeptEntries;
  localparam logic [PendW-1:0] PendMax = '1;
  localparam logic [MoveW-1:0] MoveMax = '1;

  // Lowest set bit by the stream vector's tree, zero-extended
  if (E > NumStreams) begin : g_entry_check
    $error("sl_wd_kept needs no more records than streams");
  end

  function automatic logic [E-1:0] lowest_entry(logic [E-1:0] bits);
    return E'(lowest_one(NumStreams'(bits)));
  endfunction

  // Highest set bit of an entry vector, alone, by a prefix tree
  function automatic logic [E-1:0] highest_entry(logic [E-1:0] bits);
    logic [E-1:0] above;
    above = bits >> 1;
    for (int unsigned span = 1; span < E; span = span * 2) begin
      above = above | (above >> span);
    end
    return bits & ~above;
  endfunction

  function automatic logic [KeptIdxW-1:0] entry_index(logic [E-1:0] hot);
    logic [KeptIdxW-1:0] index;
    index = '0;
    for (int unsigned e = 0; e < E; e++) begin
      if (hot[e]) index |= KeptIdxW'(e);
    end
    return index;
  endfunction

  function automatic logic [E-1:0] entry_hot(logic [KeptIdxW-1:0] index);
    return E'(1) << index;
  endfunction

  // Fields of the record that a one-hot vector selects. The selects are
  // formed by AND and OR, because an index of KeptIdxW bits can pass the
  // last record.
  function automatic logic [StreamW-1:0] stream_of(logic [E-1:0] hot,
                                                   logic [StreamW-1:0] streams[E]);
    logic [StreamW-1:0] value;
    value = '0;
    for (int unsigned e = 0; e < E; e++) begin
      if (hot[e]) value |= streams[e];
    end
    return value;
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  // A record waits for outcomes until it is decided good or failed. A failed
  // record then owes its missing flag. Either is then offered to the service
  // engine, which frees it once it has applied the window's end.
  logic [        E-1:0] valid_q;
  logic [        E-1:0] wait_q;
  logic [        E-1:0] good_q;
  logic [        E-1:0] flag_q;
  logic [        E-1:0] taken_q;
  logic [        E-1:0] expired_q;
  logic [        E-1:0] restarted_q;
  logic [  StreamW-1:0] stream_q      [E];
  logic [   WdWinW-1:0] tag_q         [E];
  logic [    PendW-1:0] pend_q        [E];
  logic [  TimeNsW-1:0] close_q       [E];
  logic [    MoveW-1:0] moves_q       [E];
  logic [    MoveW-1:0] moves_d       [E];

  logic [        E-1:0] valid_d;
  logic [        E-1:0] wait_d;
  logic [        E-1:0] good_d;
  logic [        E-1:0] flag_d;
  logic [        E-1:0] taken_d;
  logic [        E-1:0] restarted_d;
  logic [    PendW-1:0] pend_d        [E];

  logic [        E-1:0] oc_match;
  logic [        E-1:0] alloc_hot;
  logic [        E-1:0] flag_done;
  logic [        E-1:0] take_hot;
  logic [        E-1:0] done_hot;
  logic [DeadlineW-1:0] horizon_q;
  logic [DeadlineW-1:0] step_time_q;

  // Free place, flag lanes and late offer, each picked a cycle ahead
  logic                 free_any_q;
  logic [ KeptIdxW-1:0] free_index_q;
  logic [          1:0] lane_valid_q;
  logic [ KeptIdxW-1:0] lane_index_q  [2];
  logic [  StreamW-1:0] lane_stream_q [2];
  logic                 late_valid_q;
  logic [ KeptIdxW-1:0] late_index_q;
  logic [  StreamW-1:0] late_stream_q;
  logic                 late_good_q;

  always_comb begin
    alloc_hot = (alloc_valid_i && free_any_q) ? entry_hot(free_index_q) : '0;
    take_hot  = (late_take_i && late_valid_q) ? entry_hot(late_index_q) : '0;
    done_hot  = done_valid_i ? entry_hot(done_index_i) : '0;
    flag_done = '0;
    for (int unsigned l = 0; l < 2; l++) begin
      if (lane_valid_q[l] && flag_ready_i[l]) flag_done |= entry_hot(lane_index_q[l]);
    end
  end

  // Within a cycle an outcome goes before the bound, and both before a step
  // or commit. A step restarts the bound of the records still waiting.
  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      logic ended;
      valid_d[e] = valid_q[e];
      wait_d[e] = wait_q[e];
      good_d[e] = good_q[e];
      flag_d[e] = flag_q[e] && !flag_done[e];
      taken_d[e] = taken_q[e] || take_hot[e];
      pend_d[e] = pend_q[e];
      restarted_d[e] = restarted_q[e];
      moves_d[e] = moves_q[e];
      oc_match[e]   = oc_valid_i && valid_q[e] && wait_q[e] && stream_q[e] == oc_stream_i &&
          tag_q[e] == oc_window_i;
      ended = 1'b0;

      // Outcomes and the bound
      if (oc_match[e]) begin
        if (pend_q[e] != '0 && pend_q[e] != PendMax) begin
          pend_d[e] = pend_q[e] - PendW'(1);
        end
        if (oc_good_i) begin
          wait_d[e] = 1'b0;
          good_d[e] = 1'b1;
        end else if (pend_d[e] == '0) begin
          ended = 1'b1;
        end
      end
      if (valid_q[e] && wait_q[e] && expired_q[e] && !(oc_match[e] && oc_good_i)) begin
        ended = 1'b1;
      end
      if (ended) begin
        wait_d[e] = 1'b0;
        flag_d[e] = 1'b1;
      end

      // Ends applied
      if (done_hot[e]) begin
        valid_d[e] = 1'b0;
        taken_d[e] = 1'b0;
      end

      // Steps and commits. The sixteenth ends a record still waiting as
      // failed, because its stream's window tag has moved on by 32 by then.
      if (step_i || (clear_valid_i && stream_q[e] == clear_stream_i)) begin
        if (valid_d[e] && wait_d[e] && moves_q[e] == MoveMax) begin
          wait_d[e] = 1'b0;
          flag_d[e] = 1'b1;
        end
        moves_d[e] = (moves_q[e] == MoveMax) ? MoveMax : moves_q[e] + 1'b1;
      end
      if (step_i) begin
        restarted_d[e] = 1'b1;
      end

      // A window moved in. One that failed on its way here has had its flag.
      if (alloc_hot[e]) begin
        valid_d[e]     = 1'b1;
        wait_d[e]      = !alloc_ended_i;
        good_d[e]      = alloc_ended_i && alloc_good_i;
        flag_d[e]      = 1'b0;
        taken_d[e]     = 1'b0;
        pend_d[e]      = alloc_pend_i;
        restarted_d[e] = alloc_stepped_i;
        moves_d[e]     = '0;
      end
    end
  end

  // A record's bound runs from the close of its window, or from the last
  // re-arming step after it. Engine time less the bound is registered here,
  // and each record compares its base with it by the sign of a difference
  // whose carry comes from a prefix tree. A fresh or restarted bound is
  // compared from the next cycle.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q   <= '0;
      wait_q    <= '0;
      good_q    <= '0;
      flag_q    <= '0;
      taken_q   <= '0;
      expired_q <= '0;
      restarted_q <= '0;
    end else begin
      valid_q <= valid_d;
      wait_q <= wait_d;
      good_q <= good_d;
      flag_q <= flag_d;
      taken_q <= taken_d;
      restarted_q <= restarted_d;
      for (int unsigned e = 0; e < E; e++) begin
        logic [DeadlineW-1:0] base;
        logic [DeadlineW-1:0] past;
        base = restarted_q[e] ? step_time_q : close_q[e][DeadlineW-1:0];
        past = DeadlineW'(fast_sum(TimeNsW'(horizon_q), TimeNsW'(~base), 1'b1));
        expired_q[e] <= valid_q[e] && wait_q[e] && !past[DeadlineW-1] && !step_i && !alloc_hot[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    horizon_q <= now_i - DeadlineW'(PendBoundNs);
    if (step_i) begin
      step_time_q <= now_i;
    end
    for (int unsigned e = 0; e < E; e++) begin
      pend_q[e]  <= pend_d[e];
      moves_q[e] <= moves_d[e];
      if (alloc_hot[e]) begin
        stream_q[e] <= alloc_stream_i;
        tag_q[e]    <= alloc_tag_i;
        close_q[e]  <= alloc_close_i;
      end
    end
  end

  // ===========================================================================
  // Free place and room
  // ===========================================================================

  // The place offered in a cycle that may move a window in is left out of
  // the next pick. The announcement comes from a register, which keeps the
  // slot select of the stream state off the pick.
  logic [         E-1:0] free_cand;
  logic [KeptCountW-1:0] free_count;
  logic                  room_q;

  always_comb begin
    free_cand = ~valid_q;
    if (alloc_next_i) free_cand &= ~entry_hot(free_index_q);
    free_count = '0;
    for (int unsigned e = 0; e < E; e++) begin
      free_count = free_count + KeptCountW'(!valid_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      free_any_q   <= 1'b0;
      free_index_q <= '0;
      room_q       <= 1'b1;
    end else begin
      free_any_q   <= |free_cand;
      free_index_q <= entry_index(lowest_entry(free_cand));
      room_q       <= free_count >= KeptCountW'(KeptGuard);
    end
  end

  assign room_o        = room_q;
  assign alloc_index_o = free_index_q;

  // ===========================================================================
  // Missing flags
  // ===========================================================================

  // Lane 0 takes the lowest record that owes a flag and lane 1 the highest.
  // A lane holds its record until the stream state takes the flag. Records
  // held by either lane are left out of the picks.
  logic [E-1:0] flag_cand;
  logic [E-1:0] flag_low;
  logic [E-1:0] flag_high;
  logic [  1:0] lane_load;
  logic         flag_two;

  always_comb begin
    flag_cand = flag_q;
    for (int unsigned l = 0; l < 2; l++) begin
      if (lane_valid_q[l]) flag_cand &= ~entry_hot(lane_index_q[l]);
      lane_load[l] = !lane_valid_q[l] || flag_ready_i[l];
    end
    flag_low  = lowest_entry(flag_cand);
    flag_high = highest_entry(flag_cand);
    flag_two  = |(flag_cand & ~flag_low);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      lane_valid_q <= '0;
      for (int unsigned l = 0; l < 2; l++) begin
        lane_index_q[l]  <= '0;
        lane_stream_q[l] <= '0;
      end
    end else begin
      if (lane_load[0]) begin
        lane_valid_q[0]  <= |flag_cand;
        lane_index_q[0]  <= entry_index(flag_low);
        lane_stream_q[0] <= stream_of(flag_low, stream_q);
      end
      if (lane_load[1]) begin
        lane_valid_q[1]  <= lane_load[0] ? flag_two : |flag_cand;
        lane_index_q[1]  <= entry_index(flag_high);
        lane_stream_q[1] <= stream_of(flag_high, stream_q);
      end
    end
  end

  assign flag_valid_o  = lane_valid_q;
  assign flag_stream_o = lane_stream_q;

  // ===========================================================================
  // Decided windows
  // ===========================================================================

  // A record decided good, or failed with its flag gone out, is offered to
  // the service engine, which takes it when its stream is free and frees it
  // once it has applied the window's end
  logic [E-1:0] late_cand;

  always_comb begin
    late_cand = valid_q & ~wait_q & ~flag_q & ~taken_q;
    if (late_valid_q) late_cand &= ~entry_hot(late_index_q);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      late_valid_q  <= 1'b0;
      late_index_q  <= '0;
      late_stream_q <= '0;
      late_good_q   <= 1'b0;
    end else if (!late_valid_q || late_take_i) begin
      late_valid_q  <= |late_cand;
      late_index_q  <= entry_index(lowest_entry(late_cand));
      late_stream_q <= stream_of(lowest_entry(late_cand), stream_q);
      late_good_q   <= |(lowest_entry(late_cand) & good_q);
    end
  end

  assign late_valid_o  = late_valid_q;
  assign late_stream_o = late_stream_q;
  assign late_index_o  = late_index_q;
  assign late_good_o   = late_good_q;

  always_comb begin
    logic [E-1:0] hot;
    hot     = entry_hot(close_index_i);
    close_o = '0;
    for (int unsigned e = 0; e < E; e++) begin
      if (hot[e]) close_o |= close_q[e];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [E-1:0] alloc_twin;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      alloc_twin[e] = valid_q[e] && wait_q[e] && stream_q[e] == alloc_stream_i &&
          tag_q[e] == alloc_tag_i;
    end
  end

  // The re-arm pick keeps a free place for every window moved in
  `SL_ASSERT_NEVER(a_alloc_full, alloc_valid_i && !free_any_q, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_alloc_twin, alloc_valid_i && !alloc_ended_i && (|alloc_twin), clk_i, rst_n_i)
  `SL_ASSERT(a_oc_one_match, $onehot0(oc_match), clk_i, rst_n_i)
  `SL_ASSERT(a_take_offered, !late_take_i || late_valid_q, clk_i, rst_n_i)
  `SL_ASSERT(a_done_taken, !done_valid_i || (valid_q[done_index_i] && taken_q[done_index_i]),
             clk_i, rst_n_i)
  `SL_ASSERT(a_done_decided, !done_valid_i || !(wait_q[done_index_i] || flag_q[done_index_i]),
             clk_i, rst_n_i)
  // A record is freed only when the service engine has applied its end
  `SL_ASSERT_NEVER(a_free_done, |(valid_q & ~valid_d & ~done_hot), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_good_flag, |(good_q & (wait_q | flag_q)), clk_i, rst_n_i)
  `SL_ASSERT(a_lanes_apart, !(&lane_valid_q) || lane_index_q[0] != lane_index_q[1], clk_i, rst_n_i)
  `SL_ASSERT(a_lane_owes, !lane_valid_q[0] || flag_q[lane_index_q[0]], clk_i, rst_n_i)

endmodule
