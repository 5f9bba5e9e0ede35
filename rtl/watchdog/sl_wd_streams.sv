// =============================================================================
// sl_wd_streams.sv: per-stream window satisfaction state
// =============================================================================

`include "sl_assert.svh"

module sl_wd_streams
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    // On-time frames of the two verdict lanes
    input  logic           [           1:0] upd_valid_i,
    input  logic           [   StreamW-1:0] upd_stream_i      [         2],
    input  logic           [    WdWinW-1:0] upd_tag_i         [         2],
    // Frame outcomes
    input  logic                            oc_valid_i,
    input  sl_wd_outcome_t                  oc_i,
    // Retirements of the due set
    input  logic           [NumStreams-1:0] retire_i,
    // Arming and clearing
    input  logic                            arm_valid_i,
    input  logic           [   StreamW-1:0] arm_stream_i,
    input  logic                            arm_quiet_i,
    input  logic                            clear_valid_i,
    input  logic           [   StreamW-1:0] clear_stream_i,
    input  logic                            clear_all_i,
    // Service requests and their acknowledgements
    input  logic                            ack_valid_i,
    input  logic           [NumStreams-1:0] ack_hot_i,
    input  logic                            ack_rearm_i,
    output logic           [NumStreams-1:0] svc_rearm_o,
    output logic           [NumStreams-1:0] svc_pending_o,
    input  logic           [   StreamW-1:0] svc_stream_i,
    output sl_wd_end_e                      svc_end_o,
    output logic                            svc_drop_o,
    // Windows closed with pending frames, moved into the store at their
    // re-arm
    input  logic                            handoff_valid_i,
    input  logic           [   StreamW-1:0] handoff_stream_i,
    input  logic           [   TimeNsW-1:0] handoff_close_i,
    output logic                            alloc_next_o,
    output logic                            alloc_valid_o,
    output logic           [   StreamW-1:0] alloc_stream_o,
    output logic           [    WdWinW-1:0] alloc_tag_o,
    output logic           [     PendW-1:0] alloc_pend_o,
    output logic                            alloc_ended_o,
    output logic                            alloc_good_o,
    output logic                            alloc_stepped_o,
    output logic           [   TimeNsW-1:0] alloc_close_o,
    // Registered outcomes toward the store
    output logic                            oc_valid_o,
    output logic           [   StreamW-1:0] oc_stream_o,
    output logic           [    WdWinW-1:0] oc_window_o,
    output logic                            oc_good_o,
    // Missing flags of the store
    input  logic           [           1:0] kept_flag_valid_i,
    input  logic           [   StreamW-1:0] kept_flag_stream_i[         2],
    output logic           [           1:0] kept_flag_ready_o,
    // State seen by the rest of the unit
    output logic           [NumStreams-1:0] armed_o,
    output logic           [    WdWinW-1:0] tag_o             [NumStreams],
    output logic           [NumStreams-1:0] missing_o,
    output logic                            any_missing_o
);

  typedef struct packed {
    logic             good;
    logic [PendW-1:0] pend;
  } slot_t;

  // A window that closed with pending frames waits here until its re-arm
  // moves it into the store. It may end meanwhile, good or failed. A step
  // restarts its bound.
  typedef struct packed {
    logic              valid;
    logic              ended;
    logic              good;
    logic              stepped;
    logic [WdWinW-1:0] tag;
    logic [PendW-1:0]  pend;
  } closed_t;

  localparam logic [PendW-1:0] PendMax = '1;

  // A saturated count stays saturated, and such a window waits for a good
  // frame or its bound
  function automatic logic [PendW-1:0] pend_add(logic [PendW-1:0] pend, logic [1:0] count);
    logic [PendW:0] sum;
    sum = {1'b0, pend} + (PendW + 1)'(count);
    return sum[PendW] ? PendMax : sum[PendW-1:0];
  endfunction

  function automatic logic [PendW-1:0] pend_dec(logic [PendW-1:0] pend);
    return (pend == '0 || pend == PendMax) ? pend : pend - PendW'(1);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  slot_t                           cur_q            [NumStreams];
  slot_t                           next_q           [NumStreams];
  closed_t                         closed_q         [NumStreams];
  logic           [    WdWinW-1:0] tag_q            [NumStreams];
  logic           [NumStreams-1:0] armed_q;
  logic           [NumStreams-1:0] quiet_q;
  logic           [NumStreams-1:0] drop_q;
  logic           [NumStreams-1:0] drop_d;
  logic           [NumStreams-1:0] svc_rearm_q;
  sl_wd_end_e                      svc_end_q        [NumStreams];
  logic           [NumStreams-1:0] missing_q;

  slot_t                           cur_d            [NumStreams];
  slot_t                           next_d           [NumStreams];
  closed_t                         closed_d         [NumStreams];
  logic           [    WdWinW-1:0] tag_d            [NumStreams];
  logic           [NumStreams-1:0] armed_d;
  logic           [NumStreams-1:0] quiet_d;
  logic           [NumStreams-1:0] svc_rearm_d;
  sl_wd_end_e                      svc_end_d        [NumStreams];
  logic           [NumStreams-1:0] missing_d;
  logic           [NumStreams-1:0] slot_busy;

  // Hand-off of the re-armed stream, a cycle after the service engine acts
  logic                            handoff_q;
  logic           [   StreamW-1:0] handoff_stream_q;
  logic           [   TimeNsW-1:0] handoff_close_q;

  // ===========================================================================
  // Outcome register
  // ===========================================================================

  logic                            oc_valid_q;
  // Only pending outcomes are taken
  /* verilator lint_off UNUSEDSIGNAL */
  sl_wd_outcome_t                  oc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            oc_good;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      oc_valid_q <= 1'b0;
    end else begin
      oc_valid_q <= oc_valid_i && oc_i.pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (oc_valid_i) begin
      oc_q <= oc_i;
    end
  end

  assign oc_good = (oc_q.reason != DropFrameErr) && (oc_q.reason != DropOverflow);

  assign oc_valid_o = oc_valid_q;
  assign oc_stream_o = oc_q.stream;
  assign oc_window_o = oc_q.window;
  assign oc_good_o = oc_good;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      handoff_q <= 1'b0;
    end else begin
      handoff_q <= handoff_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff_valid_i) begin
      handoff_stream_q <= handoff_stream_i;
      handoff_close_q  <= handoff_close_i;
    end
  end

  // ===========================================================================
  // Next state of every stream
  // ===========================================================================

  // Within a cycle the verdicts come first, then the outcome, then the
  // retirement, so a window retiring in the cycle of its on-time verdict is
  // satisfied
  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      logic [StreamW-1:0] id;
      logic [1:0] add_cur;
      logic [1:0] add_next;
      logic oc_hit;

      id             = StreamW'(s);
      cur_d[s]       = cur_q[s];
      next_d[s]      = next_q[s];
      closed_d[s]    = closed_q[s];
      tag_d[s]       = tag_q[s];
      armed_d[s]     = armed_q[s];
      quiet_d[s]     = quiet_q[s];
      drop_d[s]      = drop_q[s];
      svc_rearm_d[s] = svc_rearm_q[s];
      svc_end_d[s]   = svc_end_q[s];
      missing_d[s]   = 1'b0;
      slot_busy[s]   = 1'b0;

      // Acknowledged service requests
      if (ack_valid_i && ack_hot_i[s] && ack_rearm_i) begin
        svc_rearm_d[s] = 1'b0;
      end

      // On-time verdicts
      add_cur  = '0;
      add_next = '0;
      for (int unsigned l = 0; l < 2; l++) begin
        if (upd_valid_i[l] && upd_stream_i[l] == id) begin
          if (upd_tag_i[l] == tag_q[s]) add_cur = add_cur + 2'd1;
          if (upd_tag_i[l] == tag_q[s] + WdWinW'(1)) add_next = add_next + 2'd1;
        end
      end
      cur_d[s].pend = pend_add(cur_d[s].pend, add_cur);
      next_d[s].pend = pend_add(next_d[s].pend, add_next);

      // Outcomes turn a pending frame good or take it away
      oc_hit = oc_valid_q && oc_q.stream == id;
      if (oc_hit && oc_q.window == tag_q[s]) begin
        cur_d[s].pend = pend_dec(cur_d[s].pend);
        cur_d[s].good = cur_d[s].good || oc_good;
      end else if (oc_hit && oc_q.window == tag_q[s] + WdWinW'(1)) begin
        next_d[s].pend = pend_dec(next_d[s].pend);
        next_d[s].good = next_d[s].good || oc_good;
      end
      if (oc_hit && closed_q[s].valid && !closed_q[s].ended && oc_q.window == closed_q[s].tag) begin
        closed_d[s].pend = pend_dec(closed_d[s].pend);
        if (oc_good) begin
          closed_d[s].ended = 1'b1;
          closed_d[s].good  = 1'b1;
        end else if (closed_d[s].pend == '0) begin
          closed_d[s].ended = 1'b1;
          missing_d[s]      = 1'b1;
        end
      end

      // The window moves into the store
      if (handoff_q && handoff_stream_q == id) begin
        closed_d[s] = '0;
      end

      // Retirement
      if (retire_i[s]) begin
        if (quiet_q[s]) begin
          svc_end_d[s] = EndGood;
        end else if (cur_d[s].good) begin
          svc_end_d[s] = EndGood;
        end else if (cur_d[s].pend != '0) begin
          svc_end_d[s] = EndPending;
          slot_busy[s] = closed_d[s].valid;
          closed_d[s] = '{
              valid: 1'b1,
              ended: 1'b0,
              good: 1'b0,
              stepped: 1'b0,
              tag: tag_q[s],
              pend: cur_d[s].pend
          };
        end else begin
          svc_end_d[s] = EndMissing;
          missing_d[s] = 1'b1;
        end
        svc_rearm_d[s] = 1'b1;
        cur_d[s]       = next_d[s];
        next_d[s]      = '0;
        tag_d[s]       = tag_q[s] + WdWinW'(1);
        quiet_d[s]     = 1'b0;
      end

      // Arming
      if (arm_valid_i && arm_stream_i == id) begin
        armed_d[s] = 1'b1;
        quiet_d[s] = arm_quiet_i;
      end

      // A new configuration or a time step drops every window still open. The
      // tag of an armed stream moves on by two so that verdicts still in the
      // lanes match nothing. An unarmed stream gives no verdicts, and keeping
      // its tag bounds how far the tag moves while a closed window waits for
      // its re-arm.
      // A closed window keeps waiting for its outcomes, and missing events of
      // windows already retired still go out. Their ends still count in
      // window order, ahead of a commit's clear of the count.
      if (clear_all_i || (clear_valid_i && clear_stream_i == id)) begin
        cur_d[s]   = '0;
        next_d[s]  = '0;
        tag_d[s]   = tag_q[s] + (armed_q[s] ? WdWinW'(2) : WdWinW'(0));
        armed_d[s] = 1'b0;
        quiet_d[s] = 1'b0;
        drop_d[s]  = 1'b1;
      end
      if (clear_all_i) begin
        closed_d[s].stepped = 1'b1;
      end

      // A re-arm left at a clear is still served for its event and its move
      // into the store, but re-arms nothing. The stream is armed again only
      // once it is done.
      if (!svc_rearm_d[s]) begin
        drop_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      armed_q     <= '0;
      quiet_q     <= '0;
      drop_q      <= '0;
      svc_rearm_q <= '0;
      missing_q   <= '0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        cur_q[s]     <= '0;
        next_q[s]    <= '0;
        closed_q[s]  <= '0;
        tag_q[s]     <= '0;
        svc_end_q[s] <= EndGood;
      end
    end else begin
      armed_q     <= armed_d;
      quiet_q     <= quiet_d;
      drop_q      <= drop_d;
      svc_rearm_q <= svc_rearm_d;
      missing_q   <= missing_d;
      cur_q       <= cur_d;
      next_q      <= next_d;
      closed_q    <= closed_d;
      tag_q       <= tag_d;
      svc_end_q   <= svc_end_d;
    end
  end

  // ===========================================================================
  // Hand-off to the store
  // ===========================================================================

  // The window leaves as it stands after this cycle's outcome and clears,
  // which the stream's own next state applies in the same way. It takes a
  // record also when it was decided on its way.
  closed_t             moved;
  logic                moved_hit;
  logic    [PendW-1:0] moved_pend;

  always_comb begin
    moved = closed_q[handoff_stream_q];
    moved_hit       = oc_valid_q && oc_q.stream == handoff_stream_q && moved.valid &&
        !moved.ended && oc_q.window == moved.tag;
    moved_pend = moved_hit ? pend_dec(moved.pend) : moved.pend;
    alloc_next_o = handoff_q;
    alloc_valid_o = handoff_q && moved.valid;
    alloc_stream_o = handoff_stream_q;
    alloc_tag_o = moved.tag;
    alloc_pend_o = moved_pend;
    alloc_ended_o = moved.ended || (moved_hit && (oc_good || moved_pend == '0));
    alloc_good_o = moved.good || (moved_hit && oc_good);
    alloc_stepped_o = moved.stepped || clear_all_i;
    alloc_close_o = handoff_close_q;
  end

  // ===========================================================================
  // Missing flags
  // ===========================================================================

  // A flag of the store waits while its stream already pulses, so that every
  // missing window gives a pulse of its own. Lane 1 also yields to lane 0.
  // The interrupt is formed from the registered flags and the two lanes,
  // which keeps the decode of the lanes off its path.
  always_comb begin
    kept_flag_ready_o[0] = !missing_q[kept_flag_stream_i[0]];
    kept_flag_ready_o[1] = !missing_q[kept_flag_stream_i[1]] &&
        !(kept_flag_valid_i[0] && kept_flag_ready_o[0] &&
          kept_flag_stream_i[0] == kept_flag_stream_i[1]);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      missing_o[s] = missing_q[s];
      for (int unsigned l = 0; l < 2; l++) begin
        if (kept_flag_valid_i[l] && kept_flag_ready_o[l] && kept_flag_stream_i[l] == StreamW'(s)) begin
          missing_o[s] = 1'b1;
        end
      end
    end
    any_missing_o = (|missing_q) || (|(kept_flag_valid_i & kept_flag_ready_o));
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      svc_pending_o[s] = svc_end_q[s] == EndPending;
    end
  end

  assign svc_rearm_o = svc_rearm_q;
  assign svc_end_o   = svc_end_q[svc_stream_i];
  assign svc_drop_o  = drop_q[svc_stream_i];
  assign armed_o     = armed_q;
  assign tag_o       = tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A stream retires its next window only after the re-arm that moved the
  // last one out
  `SL_ASSERT_NEVER(a_slot_busy, |slot_busy, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_retire_unarmed, |(retire_i & ~armed_q), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_handoff_retire, handoff_q && retire_i[handoff_stream_q], clk_i, rst_n_i)
  `SL_ASSERT(a_handoff_closed, !handoff_q || moved.valid, clk_i, rst_n_i)

endmodule
