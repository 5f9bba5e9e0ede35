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
    input  logic         [    WdWinW-1:0] svc_late_tag_i,
    output logic                          ack_valid_o,
    output logic         [   StreamW-1:0] ack_stream_o,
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

  typedef enum logic [2:0] {
    SvIdle,
    SvRead,
    SvLow,
    SvMid,
    SvHigh,
    SvDo
  } state_e;

  typedef enum logic [1:0] {
    OpLate,
    OpGood,
    OpRearm
  } op_e;

  localparam int unsigned OffW = 35;

  // ===========================================================================
  // Pick
  // ===========================================================================

  // The lowest stream with any request goes first. Within a stream a late
  // missing goes before a good resolution, and both before the re-arm, whose
  // close the late missing does not need.
  logic [NumStreams-1:0] any_req;
  logic [     StreamW:0] pick;
  op_e                   pick_op;

  assign any_req = svc_late_i | svc_good_i | svc_rearm_i;
  assign pick    = first_stream(any_req);

  always_comb begin
    if (svc_late_i[pick[StreamW-1:0]]) begin
      pick_op = OpLate;
    end else if (svc_good_i[pick[StreamW-1:0]]) begin
      pick_op = OpGood;
    end else begin
      pick_op = OpRearm;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  state_e                    state_q;
  op_e                       op_q;
  logic        [StreamW-1:0] stream_q;
  sl_wd_end_e                end_q;
  logic        [ WdWinW-1:0] late_tag_q;
  sl_wd_win_t                win_q;
  logic        [   WinW-1:0] win_rdata;
  logic                      win_re;
  logic                      abort;
  logic                      do_step;

  // Offsets from the open: close, and close plus period
  logic signed [   OffW-1:0] off_close_q;
  logic        [   OffW-1:0] off_next_q;
  logic        [       32:0] close_lo_q;
  logic        [       32:0] open_lo_q;
  logic        [       32:0] next_lo_q;
  logic        [TimeNsW-1:0] close_q;
  logic        [TimeNsW-1:0] open_next_q;
  logic        [TimeNsW-1:0] close_next_q;

  assign win_re       = (state_q == SvIdle) && (pick[StreamW] && !clear_all_i);
  assign svc_stream_o = stream_q;
  assign abort        = clear_all_i || (clear_valid_i && clear_stream_i == stream_q);

  sl_ram_1r1w #(
      .Width(WinW),
      .Depth(NumStreams)
  ) u_win (
      .clk_i  (clk_i),
      .we_i   (win_we_i),
      .waddr_i(win_waddr_i),
      .wdata_i(win_wdata_i),
      .re_i   (win_re),
      .raddr_i(pick[StreamW-1:0]),
      .rdata_o(win_rdata)
  );

  logic [WdWinW-1:0] back;
  logic [      33:0] back_span;

  always_comb begin
    back = win_q.tag - late_tag_q;
    unique case (back[1:0])
      2'd0:    back_span = '0;
      2'd1:    back_span = {2'b00, win_q.period};
      2'd2:    back_span = {1'b0, win_q.period, 1'b0};
      default: back_span = {1'b0, win_q.period, 1'b0} + {2'b00, win_q.period};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= SvIdle;
    end else if (abort && state_q != SvIdle) begin
      state_q <= SvIdle;
    end else begin
      unique case (state_q)
        SvIdle:  if (win_re) state_q <= SvRead;
        SvRead:  state_q <= SvLow;
        SvLow:   state_q <= SvMid;
        SvMid:   state_q <= SvHigh;
        SvHigh:  state_q <= SvDo;
        SvDo:    if (do_step) state_q <= SvIdle;
        default: state_q <= SvIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SvIdle: begin
        op_q     <= pick_op;
        stream_q <= pick[StreamW-1:0];
      end
      SvRead: begin
        end_q      <= svc_end_i;
        late_tag_q <= svc_late_tag_i;
        // A window written in the read cycle is never this stream's, because
        // only this engine re-arms a stream that has requests
        win_q      <= win_rdata;
      end
      SvLow: begin
        off_close_q <= OffW'(win_q.width) - ((op_q == OpLate) ? OffW'(back_span) : '0);
        off_next_q  <= OffW'(win_q.width) + OffW'(win_q.period);
      end
      SvMid: begin
        close_lo_q <= {1'b0, win_q.open[31:0]} + {1'b0, off_close_q[31:0]};
        open_lo_q  <= {1'b0, win_q.open[31:0]} + {1'b0, win_q.period};
        next_lo_q  <= {1'b0, win_q.open[31:0]} + {1'b0, off_next_q[31:0]};
      end
      SvHigh: begin
        close_q <= {
          win_q.open[63:32] + {{29{off_close_q[OffW-1]}}, off_close_q[34:32]} + 32'(close_lo_q[32]),
          close_lo_q[31:0]
        };
        open_next_q <= {win_q.open[63:32] + 32'(open_lo_q[32]), open_lo_q[31:0]};
        close_next_q <= {
          win_q.open[63:32] + 32'(off_next_q[34:32]) + 32'(next_lo_q[32]), next_lo_q[31:0]
        };
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Actions
  // ===========================================================================

  logic             missing;
  logic             need_link;
  logic             need_event;
  logic             need_bound;
  logic [MissW-1:0] miss_q     [NumStreams];
  logic [MissW-1:0] miss_now;
  logic [MissW-1:0] miss_new;

  assign miss_now = miss_q[stream_q];
  assign missing = (op_q == OpLate) || (op_q == OpRearm && end_q == EndMissing && !win_q.quiet);
  assign need_link = (op_q == OpRearm);
  assign need_event = missing;
  assign need_bound = (op_q == OpRearm) && (end_q == EndPending);
  assign do_step    = (state_q == SvDo) && !abort && (!need_link || link_ready_i) &&
      (!need_event || (ev_ready_i && cnt_ready_i)) && (!need_bound || bound_ready_i);

  always_comb begin
    miss_new = miss_now;
    if (missing) begin
      miss_new = (miss_now == '1) ? miss_now : miss_now + MissW'(1);
    end else if (op_q == OpGood || (op_q == OpRearm && end_q == EndGood && !win_q.quiet)) begin
      miss_new = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        miss_q[s] <= '0;
      end
    end else begin
      if (do_step) begin
        miss_q[stream_q] <= miss_new;
      end
      if (clear_valid_i) begin
        miss_q[clear_stream_i] <= '0;
      end
    end
  end

  assign miss_rdata_o = miss_q[miss_raddr_i];

  always_comb begin
    win_req_o            = do_step && need_link;
    win_req_addr_o       = stream_q;
    win_req_data_o       = win_q;
    win_req_data_o.open  = open_next_q;
    win_req_data_o.tag   = win_q.tag + WdWinW'(1);
    win_req_data_o.quiet = 1'b0;
  end

  assign link_req_o = (state_q == SvDo) && !abort && need_link;
  assign link_valid_o = link_req_o && do_step;
  assign link_stream_o = stream_q;
  assign link_close_o = close_next_q;

  assign ev_valid_o = do_step && need_event;
  assign ev_o = '{
          stream: stream_q,
          verdict: VerdictMissing,
          port: '0,
          stamp: '{ns: close_q, frac: '0},
          locked: time_valid_i
      };
  assign cnt_valid_o = do_step && need_event;
  assign cnt_o = '{stream: stream_q, index: CntMissing};

  assign bound_valid_o = do_step && need_bound;
  assign bound_stream_o = stream_q;
  assign bound_tag_o = win_q.tag;
  assign bound_time_o = close_q[DeadlineW-1:0] + DeadlineW'(PendBoundNs);

  assign ack_valid_o = do_step;
  assign ack_stream_o = stream_q;
  assign ack_late_o = (op_q == OpLate);
  assign ack_good_o = (op_q == OpGood);
  assign ack_rearm_o = (op_q == OpRearm);

  assign alarm_valid_o  = do_step && missing && win_q.critical && (win_q.thresh != '0) &&
      (miss_new == MissW'(win_q.thresh)) && (miss_now != miss_new);
  assign alarm_stream_o = stream_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_late_back, !(state_q == SvLow && op_q == OpLate) || back <= WdWinW'(3), clk_i,
             rst_n_i)

endmodule
