// =============================================================================
// sl_time_pkg.sv: constants and types of the time replicas
// =============================================================================

package sl_time_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  // Accumulators hold ns and a 32-bit fraction
  localparam int unsigned AccW = TimeNsW + TimeFineW;
  localparam int unsigned AccHalfW = AccW / 2;

  // Lower word of ptp time seen by the rate measurement, in 2^-16 ns
  localparam int unsigned IncW = 32;

  // Sample error in 2^-16 ns, covering +-128 ns
  localparam int unsigned ErrW = 24;

  // Frequency trim of a replica in 2^-32 ns per port cycle, +-0.031 ns
  localparam int unsigned TrimW = 28;

  // ===========================================================================
  // Core copy
  // ===========================================================================

  // Sample strobe every 17 core cycles. Each strobe moves the launch phase
  // against the port clock by 41/64 of a port period (64 core cycles are 25
  // port cycles), close to the golden section, so that a run of strobes
  // spreads its phases evenly. After every 64 strobes the next one comes 1
  // to 63 cycles later, by a 6-bit LFSR, which starts the sweep at a new
  // phase; without it the spread stays uneven for microseconds at some
  // clock ratios, and the loop cannot average the error away.
  localparam int unsigned Stride = 17;
  localparam int unsigned SweepW = 6;
  localparam int unsigned StrideW = $clog2(Stride + (1 << SweepW));

  // Departure of the copy from ptp time that is sent as an offset: above
  // 0.1 ns, in 2^-16 ns
  localparam logic [AccHalfW-TimeFineW+15:0] DepartLimit = 6553;

  // Cycles the copy is held invalid after it is seeded
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  // Rate windows of 2^3 and 2^10 core cycles
  localparam int unsigned FastWinW = 3;
  localparam int unsigned FineWinW = 10;

  // Largest change of the increment from one core cycle to the next that
  // still counts as a rate, 1/16 ns; anything larger is a step
  localparam logic [IncW-1:0] IncJumpLimit = IncW'(4096);

  // Largest increment measured, 256 ns per core cycle
  localparam int unsigned IncMaxW = 24;

  // Departure of a fast window mean from the rate in use that replaces it at
  // once, 2^-12 ns per core cycle in 2^-(16+FastWinW) ns
  localparam int unsigned FastLimit = 1 << (16 + FastWinW - 12);

  // The copy takes a new rate SwitchLag core cycles after the strobe that
  // announces it, about when the replicas can take it (7.5 port cycles after
  // the strobe), and the replicas make up the part of a port cycle between
  // the two. A rate moves by at most 2^-6 ns per core cycle at one strobe,
  // and the offsets carry the departure until it has followed.
  localparam int unsigned SwitchLag = 19;
  localparam logic [RateW-1:0] RateChangeMax = RateW'(1) << (TimeFineW - 6);

  // A sample extends the copy by this many core cycles of rate
  localparam int unsigned SampleLead = 5;

  // ===========================================================================
  // Replica loop
  // ===========================================================================

  // Samples of one half window of the phase detector
  localparam int unsigned HalfSamples = 32;
  localparam int unsigned HalfCntW = $clog2(HalfSamples);

  // Port cycles without a sample after which the replica unlocks
  localparam int unsigned SampleTimeout = 64;
  localparam int unsigned TimeoutW = $clog2(SampleTimeout + 1);

  // A single sample further than 8 ns from the replica is a slip
  localparam logic signed [ErrW-1:0] SlipLimit = ErrW'(8 * 65536);

  // Lock once LockStep half windows have passed since acquisition and the
  // window error is at most 0.5 ns; unlock on a window error over 1 ns and go
  // back to RelockStep of the schedule. The window error swings by a tenth of
  // a ns or more with the spread of the launch phases in the window, so it
  // only guards the lock and does not time it.
  localparam int unsigned GainSteps = 17;
  localparam int unsigned StepW = $clog2(GainSteps);
  localparam int unsigned LockStep = 10;
  localparam int unsigned RelockStep = 4;
  localparam logic signed [ErrW-1:0] LockLimit = ErrW'(32768);
  localparam logic signed [ErrW-1:0] UnlockLimit = ErrW'(65536);

  // Rate changes of less than 1 ns per port period are caught up
  localparam int unsigned RateStepW = 33;

  // Gain schedule, one entry per half window after acquisition. The phase
  // gain is in 1/64; the frequency gain is the trim change in 2^-34 ns per
  // port cycle for each 2^-16 ns of window error, which is the loop's
  // frequency gain divided by the 212.5 port cycles of one half window.
  localparam int unsigned PhaseGainW = 8;
  localparam int unsigned FreqGainW = 11;
  localparam int unsigned FreqGainFracW = 2;

  localparam logic [GainSteps-1:0][PhaseGainW-1:0] PhaseGain = {
    8'd8,
    8'd12,
    8'd12,
    8'd16,
    8'd16,
    8'd20,
    8'd24,
    8'd24,
    8'd32,
    8'd32,
    8'd40,
    8'd48,
    8'd56,
    8'd64,
    8'd96,
    8'd96,
    8'd64
  };

  localparam logic [GainSteps-1:0][FreqGainW-1:0] FreqGain = {
    11'd10,
    11'd12,
    11'd14,
    11'd19,
    11'd28,
    11'd38,
    11'd48,
    11'd58,
    11'd77,
    11'd116,
    11'd154,
    11'd193,
    11'd308,
    11'd463,
    11'd771,
    11'd1079,
    11'd0
  };

  // ===========================================================================
  // Sample message
  // ===========================================================================

  typedef struct packed {
    sl_time_t sample;
    logic [RateW-1:0]  rate;
    logic              rate_step;
    logic [TimeW-1:0]  offset;
    logic [EpochW-1:0] epoch;
  } sl_time_word_t;

  typedef struct packed {
    logic          valid;
    sl_time_word_t word;
  } sl_time_msg_t;

endpackage
