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
    input  logic           [   StreamW-1:0] upd_stream_i   [         2],
    input  logic           [    WdWinW-1:0] upd_tag_i      [         2],
    // Frame outcomes
    input  logic                            oc_valid_i,
    input  sl_wd_outcome_t                  oc_i,
    // Retirements of the due set and pending bounds that expired
    input  logic           [NumStreams-1:0] retire_i,
    input  logic                            expire_valid_i,
    input  logic           [   StreamW-1:0] expire_stream_i,
    input  logic           [    WdWinW-1:0] expire_tag_i,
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
    input  logic                            ack_late_i,
    input  logic                            ack_good_i,
    input  logic                            ack_rearm_i,
    output logic           [NumStreams-1:0] svc_late_o,
    output logic           [NumStreams-1:0] svc_good_o,
    output logic           [NumStreams-1:0] svc_rearm_o,
    input  logic           [   StreamW-1:0] svc_stream_i,
    output sl_wd_end_e                      svc_end_o,
    output logic                            svc_drop_o,
    output logic           [    WdWinW-1:0] svc_late_tag_o,
    // State seen by the rest of the unit
    output logic           [NumStreams-1:0] armed_o,
    output logic           [    WdWinW-1:0] tag_o          [NumStreams],
    output logic           [NumStreams-1:0] missing_o
);

  typedef struct packed {
    logic             good;
    logic [PendW-1:0] pend;
  } slot_t;

  typedef struct packed {
    logic              valid;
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

  slot_t                           cur_q       [NumStreams];
  slot_t                           next_q      [NumStreams];
  closed_t                         closed_q    [NumStreams];
  logic           [    WdWinW-1:0] tag_q       [NumStreams];
  logic           [NumStreams-1:0] armed_q;
  logic           [NumStreams-1:0] quiet_q;
  logic           [NumStreams-1:0] svc_late_q;
  logic           [NumStreams-1:0] drop_q;
  logic           [NumStreams-1:0] drop_d;
  logic           [NumStreams-1:0] svc_good_q;
  logic           [NumStreams-1:0] svc_rearm_q;
  sl_wd_end_e                      svc_end_q   [NumStreams];
  logic           [    WdWinW-1:0] late_tag_q  [NumStreams];
  logic           [NumStreams-1:0] missing_q;

  slot_t                           cur_d       [NumStreams];
  slot_t                           next_d      [NumStreams];
  closed_t                         closed_d    [NumStreams];
  logic           [    WdWinW-1:0] tag_d       [NumStreams];
  logic           [NumStreams-1:0] armed_d;
  logic           [NumStreams-1:0] quiet_d;
  logic           [NumStreams-1:0] svc_late_d;
  logic           [NumStreams-1:0] svc_good_d;
  logic           [NumStreams-1:0] svc_rearm_d;
  sl_wd_end_e                      svc_end_d   [NumStreams];
  logic           [    WdWinW-1:0] late_tag_d  [NumStreams];
  logic           [NumStreams-1:0] missing_d;
  logic           [NumStreams-1:0] late_clash;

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

  // ===========================================================================
  // Next state of every stream
  // ===========================================================================

  // Within a cycle the verdicts come first, then the outcome and the bound,
  // then the retirement, so a window retiring in the cycle of its on-time
  // verdict is satisfied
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
      svc_late_d[s]  = svc_late_q[s];
      drop_d[s]      = drop_q[s];
      svc_good_d[s]  = svc_good_q[s];
      svc_rearm_d[s] = svc_rearm_q[s];
      svc_end_d[s]   = svc_end_q[s];
      late_tag_d[s]  = late_tag_q[s];
      missing_d[s]   = 1'b0;
      late_clash[s]  = 1'b0;

      // Acknowledged service requests
      if (ack_valid_i && ack_hot_i[s]) begin
        if (ack_late_i) svc_late_d[s] = 1'b0;
        if (ack_good_i) svc_good_d[s] = 1'b0;
        if (ack_rearm_i) svc_rearm_d[s] = 1'b0;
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
      end else if (oc_hit && closed_q[s].valid && oc_q.window == closed_q[s].tag) begin
        closed_d[s].pend = pend_dec(closed_d[s].pend);
        if (oc_good) begin
          closed_d[s].valid = 1'b0;
          svc_good_d[s]     = 1'b1;
        end
      end

      // Pending bound
      if (expire_valid_i && expire_stream_i == id && closed_q[s].valid &&
          expire_tag_i == closed_q[s].tag) begin
        closed_d[s].pend = '0;
      end

      // A closed window whose frames all failed, or whose bound passed, ends
      // as a late missing, once the stream's previous late missing is served
      if (closed_d[s].valid && closed_d[s].pend == '0 && !svc_late_d[s]) begin
        closed_d[s].valid = 1'b0;
        svc_late_d[s]     = 1'b1;
        late_tag_d[s]     = closed_d[s].tag;
        missing_d[s]      = 1'b1;
      end

      // Retirement
      if (retire_i[s]) begin
        if (quiet_q[s]) begin
          svc_end_d[s] = EndGood;
        end else if (cur_d[s].good) begin
          svc_end_d[s] = EndGood;
        end else if (cur_d[s].pend != '0) begin
          svc_end_d[s] = EndPending;
          if (closed_d[s].valid) begin
            late_clash[s] = late_clash[s] || svc_late_d[s];
            svc_late_d[s] = 1'b1;
            late_tag_d[s] = closed_d[s].tag;
            missing_d[s]  = 1'b1;
          end
          closed_d[s] = '{valid: 1'b1, tag: tag_q[s], pend: cur_d[s].pend};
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
      // tag moves on by two so that verdicts still in the lanes match nothing.
      // A closed window still waiting for outcomes ends as a late missing, and
      // missing events of windows already retired still go out.
      if (clear_all_i || (clear_valid_i && clear_stream_i == id)) begin
        if (closed_d[s].valid) begin
          late_clash[s] = late_clash[s] || svc_late_d[s];
          svc_late_d[s] = 1'b1;
          late_tag_d[s] = closed_d[s].tag;
          missing_d[s]  = 1'b1;
        end
        cur_d[s]    = '0;
        next_d[s]   = '0;
        closed_d[s] = '0;
        tag_d[s]    = tag_q[s] + WdWinW'(2);
        armed_d[s]  = 1'b0;
        quiet_d[s]  = 1'b0;
        drop_d[s]   = 1'b1;
      end

      // Requests left at a clear are still served for their events, but
      // re-arm nothing. The stream is armed again only once they are done.
      if (!(svc_late_d[s] || svc_good_d[s] || svc_rearm_d[s])) begin
        drop_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      armed_q     <= '0;
      quiet_q     <= '0;
      svc_late_q  <= '0;
      drop_q      <= '0;
      svc_good_q  <= '0;
      svc_rearm_q <= '0;
      missing_q   <= '0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        cur_q[s]      <= '0;
        next_q[s]     <= '0;
        closed_q[s]   <= '0;
        tag_q[s]      <= '0;
        svc_end_q[s]  <= EndGood;
        late_tag_q[s] <= '0;
      end
    end else begin
      armed_q     <= armed_d;
      quiet_q     <= quiet_d;
      svc_late_q  <= svc_late_d;
      drop_q      <= drop_d;
      svc_good_q  <= svc_good_d;
      svc_rearm_q <= svc_rearm_d;
      missing_q   <= missing_d;
      cur_q       <= cur_d;
      next_q      <= next_d;
      closed_q    <= closed_d;
      tag_q       <= tag_d;
      svc_end_q   <= svc_end_d;
      late_tag_q  <= late_tag_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign svc_late_o     = svc_late_q;
  assign svc_good_o     = svc_good_q;
  assign svc_rearm_o    = svc_rearm_q;
  assign svc_end_o      = svc_end_q[svc_stream_i];
  assign svc_drop_o     = drop_q[svc_stream_i];
  assign svc_late_tag_o = late_tag_q[svc_stream_i];
  assign armed_o        = armed_q;
  assign tag_o          = tag_q;
  assign missing_o      = missing_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A second late missing of one stream before the first was served would
  // lose an event
  `SL_ASSERT_NEVER(a_late_clash, |late_clash, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_retire_unarmed, |(retire_i & ~armed_q), clk_i, rst_n_i)

endmodule
