// =============================================================================
// sl_wd_lane.sv: verdict lane for one classifier lane
// =============================================================================

`include "sl_assert.svh"

module sl_wd_lane
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_n_i,
    // Judge request, WdJudgeLatency cycles ahead of its verdict
    input  logic                             jq_valid_i,
    // Frame number and void flag are not needed for a verdict
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_wd_judge_t                     jq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output sl_wd_verdict_t                   jv_o,
    // Time and stream state
    input  sl_time_epochs_t                  epochs_i,
    input  logic                             amb_valid_i,
    input  logic            [   TimeNsW-1:0] amb_lo_i,
    input  logic            [   TimeNsW-1:0] amb_hi_i,
    input  logic            [NumStreams-1:0] enable_i,
    input  logic            [NumStreams-1:0] armed_i,
    input  logic            [  NumPorts-1:0] session_i,
    // Window state writes, the same for every copy
    input  logic                             win_we_i,
    input  logic            [   StreamW-1:0] win_waddr_i,
    input  sl_wd_win_t                       win_wdata_i,
    // On-time frames, judged requests, events and counter steps
    output logic                             upd_valid_o,
    output logic            [   StreamW-1:0] upd_stream_o,
    output logic            [    WdWinW-1:0] upd_tag_o,
    output logic                             taken_valid_o,
    output logic            [     PortW-1:0] taken_port_o,
    output logic                             taken_session_o,
    output logic                             ev_valid_o,
    output sl_wd_event_t                     ev_o,
    output logic                             cnt_valid_o,
    output sl_wd_cnt_t                       cnt_o
);

  localparam int unsigned DiffW = 34;
  localparam int unsigned LoW = 40;
  localparam int unsigned HiW = TimeW - LoW;

  // ===========================================================================
  // Request stage: window read and epoch correction
  // ===========================================================================

  logic                    win_re;
  sl_wd_win_t              win_rdata;
  logic       [EpochW-1:0] age;
  logic                    epoch_ok;
  logic       [ TimeW-1:0] corr;

  // Every request reads the window, which keeps the stream's valid bit, a
  // late input, off the RAM enable
  assign win_re = jq_valid_i;

  sl_ram_1r1w #(
      .Width(WinW),
      .Depth(NumStreams)
  ) u_win (
      .clk_i  (clk_i),
      .we_i   (win_we_i),
      .waddr_i(win_waddr_i),
      .wdata_i(win_wdata_i),
      .re_i   (win_re),
      .raddr_i(jq_i.stream),
      .rdata_o(win_rdata)
  );

  // A stamp of the current epoch is used as it is, one of the history gets its
  // correction, and any other gets no verdict
  always_comb begin
    age      = epochs_i.epoch - jq_i.ts.epoch;
    corr     = '0;
    epoch_ok = (age == '0);
    for (int unsigned a = 1; a <= EpochHist; a++) begin
      if (age == EpochW'(a) && epochs_i.hist_valid[a-1]) begin
        epoch_ok = 1'b1;
        corr     = epochs_i.corr[a-1];
      end
    end
    epoch_ok = epoch_ok && jq_i.ts.locked;
  end

  logic                     s1_valid_q;
  logic                     s1_judge_q;
  logic                     s1_enabled_q;
  logic                     s1_armed_q;
  logic                     s1_epoch_ok_q;
  logic       [StreamW-1:0] s1_stream_q;
  logic       [  PortW-1:0] s1_port_q;
  logic                     s1_session_q;
  sl_time_t                 s1_stamp_q;
  logic       [  TimeW-1:0] s1_corr_q;
  logic                     s1_bypass_q;
  sl_wd_win_t               s1_bypass_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s1_valid_q <= 1'b0;
      s1_judge_q <= 1'b0;
    end else begin
      s1_valid_q <= jq_valid_i;
      s1_judge_q <= jq_valid_i && jq_i.is_stream;
    end
  end

  // A window written in the read cycle is taken from the write port
  always_ff @(posedge clk_i) begin
    if (jq_valid_i) begin
      s1_enabled_q     <= enable_i[jq_i.stream];
      s1_armed_q       <= armed_i[jq_i.stream];
      s1_epoch_ok_q    <= epoch_ok;
      s1_stream_q      <= jq_i.stream;
      s1_port_q        <= jq_i.port;
      s1_session_q     <= session_i[jq_i.port];
      s1_stamp_q       <= jq_i.ts.stamp;
      s1_corr_q        <= corr;
      s1_bypass_q      <= win_we_i && (win_waddr_i == jq_i.stream);
      s1_bypass_data_q <= win_wdata_i;
    end
  end

  // ===========================================================================
  // First half of the arithmetic
  // ===========================================================================

  // The stamp is corrected and its offset from the window open is formed in
  // two halves of 40 bits, in 2^-16 ns. The open has no fraction.
  // The alarm settings of the window serve the service engine
  /* verilator lint_off UNUSEDSIGNAL */
  sl_wd_win_t win;
  /* verilator lint_on UNUSEDSIGNAL */

  assign win = s1_bypass_q ? s1_bypass_data_q : win_rdata;

  // Synthesis builds these sums as ripple-carry chains, and a carry select
  // formed within one stage is folded back into one chain. Each sum is
  // therefore split into a low block and an upper block formed for both
  // carries, and the upper block is selected in the next stage. The low half
  // splits at the fraction, below which the open is zero.
  localparam int unsigned MidW = LoW - TimeFracW;
  localparam int unsigned SumLoW = HiW / 2;
  localparam int unsigned SumUpW = HiW - SumLoW;

  // The high half's offset base is stamp plus correction plus the open's
  // complement, its three operands reduced to two by one row of full adders
  logic [    HiW-1:0] open_hi_n;
  logic [    HiW-1:0] base_sum;
  logic [    HiW-1:0] base_carry;
  logic [   SumLoW:0] base_lo;
  logic [ SumUpW-1:0] base_up_0;
  logic [ SumUpW-1:0] base_up_1;

  logic [TimeFracW:0] frac_sum;
  logic [     MidW:0] stamp_mid_0;
  logic [     MidW:0] stamp_mid_1;
  logic [   MidW+1:0] diff_mid_0;
  logic [   MidW+1:0] diff_mid_1;
  logic [   SumLoW:0] sum_lo;
  logic [ SumUpW-1:0] sum_up_0;
  logic [ SumUpW-1:0] sum_up_1;

  always_comb begin
    frac_sum = {1'b0, s1_stamp_q[TimeFracW-1:0]} + {1'b0, s1_corr_q[TimeFracW-1:0]};
    stamp_mid_0 = {1'b0, s1_stamp_q[LoW-1:TimeFracW]} + {1'b0, s1_corr_q[LoW-1:TimeFracW]};
    stamp_mid_1 = {1'b0, s1_stamp_q[LoW-1:TimeFracW]} + {1'b0, s1_corr_q[LoW-1:TimeFracW]} +
        (MidW + 1)'(1);
    diff_mid_0 = {2'b00, s1_stamp_q[LoW-1:TimeFracW]} + {2'b00, s1_corr_q[LoW-1:TimeFracW]} -
        {2'b00, win.open[MidW-1:0]};
    diff_mid_1 = {2'b00, s1_stamp_q[LoW-1:TimeFracW]} + {2'b00, s1_corr_q[LoW-1:TimeFracW]} -
        {2'b00, win.open[MidW-1:0]} + (MidW + 2)'(1);
    sum_lo = {1'b0, s1_stamp_q[LoW+SumLoW-1:LoW]} + {1'b0, s1_corr_q[LoW+SumLoW-1:LoW]};
    sum_up_0 = s1_stamp_q[TimeW-1:LoW+SumLoW] + s1_corr_q[TimeW-1:LoW+SumLoW];
    sum_up_1 = s1_stamp_q[TimeW-1:LoW+SumLoW] + s1_corr_q[TimeW-1:LoW+SumLoW] + SumUpW'(1);

    open_hi_n = ~win.open[TimeNsW-1:MidW];
    base_sum = s1_stamp_q[TimeW-1:LoW] ^ s1_corr_q[TimeW-1:LoW] ^ open_hi_n;
    base_carry = {
      (s1_stamp_q[TimeW-2:LoW] & s1_corr_q[TimeW-2:LoW]) |
          (s1_stamp_q[TimeW-2:LoW] & open_hi_n[HiW-2:0]) |
          (s1_corr_q[TimeW-2:LoW] & open_hi_n[HiW-2:0]),
      1'b0
    };
    base_lo = {1'b0, base_sum[SumLoW-1:0]} + {1'b0, base_carry[SumLoW-1:0]};
    base_up_0 = base_sum[HiW-1:SumLoW] + base_carry[HiW-1:SumLoW];
    base_up_1 = base_sum[HiW-1:SumLoW] + base_carry[HiW-1:SumLoW] + SumUpW'(1);
  end

  logic                 s2_valid_q;
  logic                 s2_judge_q;
  logic                 s2_enabled_q;
  logic                 s2_armed_q;
  logic                 s2_epoch_ok_q;
  logic [  StreamW-1:0] s2_stream_q;
  logic [    PortW-1:0] s2_port_q;
  logic                 s2_session_q;
  logic [TimeFracW-1:0] s2_frac_q;
  logic                 s2_stamp_carry_q;
  logic                 s2_diff_carry_q;
  logic [       MidW:0] s2_stamp_mid_0_q;
  logic [       MidW:0] s2_stamp_mid_1_q;
  logic [     MidW+1:0] s2_diff_mid_0_q;
  logic [     MidW+1:0] s2_diff_mid_1_q;
  logic [   SumLoW-1:0] s2_sum_lo_q;
  logic                 s2_sum_carry_q;
  logic [   SumUpW-1:0] s2_sum_up_0_q;
  logic [   SumUpW-1:0] s2_sum_up_1_q;
  logic [   SumLoW-1:0] s2_base_lo_q;
  logic                 s2_base_carry_q;
  logic [   SumUpW-1:0] s2_base_up_0_q;
  logic [   SumUpW-1:0] s2_base_up_1_q;
  logic [   WdWinW-1:0] s2_tag_q;
  logic                 s2_quiet_q;
  logic                 s2_quiet_before_q;
  logic                 s2_odd_q;
  logic [         31:0] s2_width_q;
  logic [         31:0] s2_period_q;
  logic [         32:0] s2_wl_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s2_valid_q <= 1'b0;
      s2_judge_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_judge_q <= s1_judge_q;
    end
  end

  // The fraction's carry is kept in two copies, one for each sum it selects
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_enabled_q <= s1_enabled_q;
      s2_armed_q <= s1_armed_q;
      s2_epoch_ok_q <= s1_epoch_ok_q;
      s2_stream_q <= s1_stream_q;
      s2_port_q <= s1_port_q;
      s2_session_q <= s1_session_q;
      s2_frac_q <= frac_sum[TimeFracW-1:0];
      s2_stamp_carry_q <= frac_sum[TimeFracW];
      s2_diff_carry_q <= frac_sum[TimeFracW];
      s2_stamp_mid_0_q <= stamp_mid_0;
      s2_stamp_mid_1_q <= stamp_mid_1;
      s2_diff_mid_0_q <= diff_mid_0;
      s2_diff_mid_1_q <= diff_mid_1;
      s2_sum_lo_q <= sum_lo[SumLoW-1:0];
      s2_sum_carry_q <= sum_lo[SumLoW];
      s2_sum_up_0_q <= sum_up_0;
      s2_sum_up_1_q <= sum_up_1;
      s2_base_lo_q <= base_lo[SumLoW-1:0];
      s2_base_carry_q <= base_lo[SumLoW];
      s2_base_up_0_q <= base_up_0;
      s2_base_up_1_q <= base_up_1;
      s2_tag_q <= win.tag;
      s2_quiet_q <= win.quiet;
      s2_quiet_before_q <= win.quiet_before;
      s2_odd_q <= win.period[0] ^ win.width[0];
      s2_width_q <= win.width;
      s2_period_q <= win.period;
      s2_wl_q <= win.width_late;
    end
  end

  // Carry selects of the first half
  logic [HiW-1:0] sum_hi;
  logic [  LoW:0] stamp_lo;
  logic [LoW+1:0] diff_lo;

  always_comb begin
    sum_hi   = {s2_sum_carry_q ? s2_sum_up_1_q : s2_sum_up_0_q, s2_sum_lo_q};
    stamp_lo = {s2_stamp_carry_q ? s2_stamp_mid_1_q : s2_stamp_mid_0_q, s2_frac_q};
    diff_lo  = {s2_diff_carry_q ? s2_diff_mid_1_q : s2_diff_mid_0_q, s2_frac_q};
  end

  // ===========================================================================
  // Second half of the arithmetic
  // ===========================================================================

  // The high halves of stamp and correction were added in the first half,
  // and so was the offset base, stamp plus correction less the open less one.
  // The low half's carry is 0 or 1 for the stamp and -1, 0 or 1 for the
  // offset, taken from the top two bits of its sum; the offset adds one plus
  // that carry to the base. Only the offset's low eleven high bits are formed
  // in full; the rest are only tested for being all equal, from the base and
  // the carry into bit 10. That carry needs bits 2 to 9 of the base all set,
  // so it is formed without a carry chain.
  localparam int unsigned KeepW = TimeFracW + DiffW + 1 - LoW;

  logic [  HiW-1:0] stamp_hi;
  logic [  HiW-1:0] open_base;
  logic [      1:0] carry_in;
  logic [KeepW-1:0] keep;
  logic             low_carry;
  logic             fits;
  logic [TimeW-1:0] stamp_now;

  always_comb begin
    stamp_hi = HiW'(fast_sum(TimeNsW'(sum_hi), '0, stamp_lo[LoW]));
    stamp_now = {stamp_hi, stamp_lo[LoW-1:0]};
    open_base = {s2_base_carry_q ? s2_base_up_1_q : s2_base_up_0_q, s2_base_lo_q};
    carry_in = 2'(diff_lo[LoW+1:LoW] + 2'd1);
    keep = open_base[KeepW-1:0] + KeepW'(carry_in);
    low_carry = (&open_base[KeepW-2:2]) && (3'(open_base[1:0]) + 3'(carry_in) > 3'd3);
    fits = (open_base[HiW-1:KeepW-1] == '0 && !low_carry) || (open_base[HiW-1:KeepW-1] == '1) ||
        (open_base[HiW-1:KeepW-1] == {{(HiW - KeepW) {1'b1}}, 1'b0} && low_carry);
  end

  // Offsets of the zone edges from the open, in ns, formed from the window as
  // registered: prev_close, prev_late | early | 0, on time to width | late to
  // width_late | early to period | on time to next_close | late to next_late |
  // early to beyond
  logic signed [DiffW:0] thr      [8];
  logic        [DiffW:0] period_n;

  assign period_n = ~(DiffW + 1)'(s2_period_q);

  always_comb begin
    thr[0] = (DiffW + 1)'(fast_sum(TimeNsW'(s2_width_q), TimeNsW'(period_n), 1'b1));
    thr[1] = (DiffW + 1)'(fast_sum(TimeNsW'(s2_wl_q), TimeNsW'(period_n), 1'b1));
    thr[2] = (DiffW + 1)'(s2_width_q);
    thr[3] = (DiffW + 1)'(s2_wl_q);
    thr[4] = (DiffW + 1)'(s2_period_q);
    thr[5] = (DiffW + 1)'(fast_sum(TimeNsW'(s2_period_q), TimeNsW'(s2_width_q), 1'b0));
    thr[6] = (DiffW + 1)'(fast_sum(TimeNsW'(s2_wl_q), TimeNsW'(s2_period_q), 1'b0));
    thr[7] = (DiffW + 1)'(s2_period_q) << 1;
  end

  logic                      s3_valid_q;
  logic                      s3_judge_q;
  logic                      s3_enabled_q;
  logic                      s3_armed_q;
  logic                      s3_epoch_ok_q;
  logic        [StreamW-1:0] s3_stream_q;
  logic        [  PortW-1:0] s3_port_q;
  logic                      s3_session_q;
  sl_time_t                  s3_stamp_q;
  logic signed [    DiffW:0] s3_off_q;
  logic                      s3_fits_q;
  logic                      s3_half_q;
  logic        [ WdWinW-1:0] s3_tag_q;
  logic                      s3_quiet_q;
  logic                      s3_quiet_before_q;
  logic                      s3_odd_q;
  logic signed [    DiffW:0] s3_thr_q          [8];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s3_valid_q <= 1'b0;
      s3_judge_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_judge_q <= s2_judge_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_enabled_q      <= s2_enabled_q;
      s3_armed_q        <= s2_armed_q;
      s3_epoch_ok_q     <= s2_epoch_ok_q;
      s3_stream_q       <= s2_stream_q;
      s3_port_q         <= s2_port_q;
      s3_session_q      <= s2_session_q;
      s3_stamp_q        <= stamp_now;
      s3_off_q          <= {keep, diff_lo[LoW-1:TimeFracW]};
      s3_fits_q         <= fits;
      s3_half_q         <= diff_lo[TimeFracW-1];
      s3_tag_q          <= s2_tag_q;
      s3_quiet_q        <= s2_quiet_q;
      s3_quiet_before_q <= s2_quiet_before_q;
      s3_odd_q          <= s2_odd_q;
      s3_thr_q          <= thr;
    end
  end

  // ===========================================================================
  // Verdict stage
  // ===========================================================================

  // Zone edges are whole nanoseconds, except that on an odd gap the midpoint
  // lies half a nanosecond further, so a stamp of that nanosecond is late
  // below fraction 0x8000 and early from it on
  logic signed [   DiffW:0] off;
  logic                     in_range;
  logic                     half_low;
  logic                     amb_hit;
  logic        [       7:0] below;
  sl_verdict_e              verdict;
  logic                     on_time;
  logic        [WdWinW-1:0] window;
  logic                     counted;

  assign off = s3_off_q;
  assign in_range = s3_fits_q;
  assign half_low = s3_odd_q && !s3_half_q;
  assign amb_hit = amb_valid_i && !time_below(
      s3_stamp_q.ns, amb_lo_i
  ) && time_below(
      s3_stamp_q.ns, amb_hi_i
  );

  // Signed comparisons of the offset take the block compare of time with the
  // sign bits inverted
  logic [TimeNsW-1:0] off_key;
  logic [TimeNsW-1:0] thr_key [8];

  always_comb begin
    off_key = TimeNsW'({~off[DiffW], off[DiffW-1:0]});
    for (int unsigned i = 0; i < 8; i++) begin
      thr_key[i] = TimeNsW'({~s3_thr_q[i][DiffW], s3_thr_q[i][DiffW-1:0]});
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < 8; i++) begin
      below[i] = time_below(off_key, thr_key[i]);
    end
    // The late edges move by half a nanosecond on an odd gap
    below[1] = below[1] || (half_low && off == s3_thr_q[1]);
    below[3] = below[3] || (half_low && off == s3_thr_q[3]);
    below[6] = below[6] || (half_low && off == s3_thr_q[6]);

    verdict  = VerdictNone;
    on_time  = 1'b0;
    window   = s3_tag_q;
    if (below[0]) begin
      verdict = VerdictNone;
    end else if (below[1]) begin
      verdict = (s3_quiet_q || s3_quiet_before_q) ? VerdictNone : VerdictLate;
    end else if (off < 0) begin
      verdict = s3_quiet_q ? VerdictNone : VerdictEarly;
    end else if (below[2]) begin
      verdict = s3_quiet_q ? VerdictNone : VerdictOnTime;
      on_time = !s3_quiet_q;
    end else if (below[3]) begin
      verdict = s3_quiet_q ? VerdictNone : VerdictLate;
    end else if (below[4]) begin
      verdict = VerdictEarly;
      window  = s3_tag_q + WdWinW'(1);
    end else if (below[5]) begin
      verdict = VerdictOnTime;
      on_time = 1'b1;
      window  = s3_tag_q + WdWinW'(1);
    end else if (below[6]) begin
      verdict = VerdictLate;
      window  = s3_tag_q + WdWinW'(1);
    end else if (below[7]) begin
      verdict = VerdictEarly;
      window  = s3_tag_q + WdWinW'(2);
    end

    counted = s3_judge_q && s3_enabled_q;
    if (!counted || !s3_armed_q || !s3_epoch_ok_q || !in_range || amb_hit) begin
      verdict = VerdictNone;
      on_time = 1'b0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  sl_wd_verdict_t jv_q;
  logic           upd_valid_q;
  logic           taken_valid_q;
  logic           ev_valid_q;
  logic           cnt_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      jv_q          <= '0;
      upd_valid_q   <= 1'b0;
      taken_valid_q <= 1'b0;
      ev_valid_q    <= 1'b0;
      cnt_valid_q   <= 1'b0;
    end else begin
      jv_q.verdict  <= verdict;
      jv_q.pending  <= on_time;
      jv_q.window   <= on_time ? window : '0;
      upd_valid_q   <= on_time;
      taken_valid_q <= s3_valid_q;
      ev_valid_q    <= verdict != VerdictNone;
      cnt_valid_q   <= counted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      upd_stream_o    <= s3_stream_q;
      upd_tag_o       <= window;
      taken_port_o    <= s3_port_q;
      taken_session_o <= s3_session_q;
      ev_o.stream     <= s3_stream_q;
      ev_o.verdict    <= verdict;
      ev_o.port       <= s3_port_q;
      ev_o.stamp      <= s3_stamp_q;
      ev_o.locked     <= 1'b1;
      cnt_o.stream    <= s3_stream_q;
      unique case (verdict)
        VerdictEarly:  cnt_o.index <= CntEarly;
        VerdictOnTime: cnt_o.index <= CntOnTime;
        VerdictLate:   cnt_o.index <= CntLate;
        default:       cnt_o.index <= CntNoVerdict;
      endcase
    end
  end

  assign jv_o          = jv_q;
  assign upd_valid_o   = upd_valid_q;
  assign taken_valid_o = taken_valid_q;
  assign ev_valid_o    = ev_valid_q;
  assign cnt_valid_o   = cnt_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(a_jq_valid_known, jq_valid_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_verdict_known, jv_o, clk_i, rst_n_i)
  `SL_ASSERT(a_pending_on_time, jv_o.pending == (jv_o.verdict == VerdictOnTime), clk_i, rst_n_i)
  `SL_ASSERT(a_verdict_counted, (verdict == VerdictNone) || counted, clk_i, rst_n_i)

endmodule
