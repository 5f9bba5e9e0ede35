// =============================================================================
// sl_time_core.sv: core copy of replica time, offsets and epochs
// =============================================================================

`include "sl_assert.svh"

module sl_time_core
  import sl_pkg::*;
  import sl_time_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_n_i,
    input  sl_time_t        ptp_time_i,
    input  logic            ptp_time_valid_i,
    output sl_time_ctl_t    ctl_o,
    output sl_time_epochs_t epochs_o
);

  localparam int unsigned HalfW = AccHalfW;
  localparam int unsigned LeadW = RateW + 3;
  localparam int unsigned ConvW = RateW + 2 + 8;
  localparam int unsigned ConvFracW = 8;
  localparam int unsigned ConvHalfW = ConvW / 2;
  localparam int unsigned ConvStages = 4;
  localparam int unsigned SwitchW = $clog2(SwitchLag + 3);
  localparam int unsigned FineLoW = TimeFineW - 16;
  localparam int unsigned DepLoW = HalfW - FineLoW;
  localparam int unsigned DepW = AccW - FineLoW;
  localparam int unsigned DepBlockW = 16;
  localparam int unsigned DepBlocks = DepW / DepBlockW;
  localparam int unsigned HalfBlockW = DepBlockW / 2;
  localparam logic [DepBlockW-1:0] SmallLimit = DepBlockW'(DepartLimit);
  localparam int unsigned PartW = 32;
  localparam int unsigned Parts = AccW / PartW;
  localparam int unsigned StagedPieceW = 20;
  localparam logic [AccHalfW-1:0] SlopeLimit = AccHalfW'(1) << (TimeFineW - 2);

  // 2.5 ns per core cycle and 6.4 ns per port period, the rates until the
  // first measurement
  localparam logic [RateW-1:0] RateNominal = RateW'(64'd10737418240);
  localparam logic [RateW-1:0] RatePortNominal = RateW'(64'd27487790694);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic [AccW-1:0] ptp_q;
  logic            ptp_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ptp_q       <= '0;
      ptp_valid_q <= 1'b0;
    end else begin
      ptp_valid_q <= ptp_time_valid_i;
      // Loaded only while valid, which keeps it apart from the other blocks'
      // registers of the same input in synthesis, whose loads would
      // otherwise join its own
      if (ptp_time_valid_i) begin
        ptp_q <= {ptp_time_i, 16'h0000};
      end
    end
  end

  // ===========================================================================
  // Rate
  // ===========================================================================

  logic [RateW-1:0] rate_q;
  logic             meas_update;
  logic [RateW-1:0] meas_rate;

  sl_time_rate u_rate (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .time_lo_i   (ptp_q[TimeFineW-16+:IncW]),
      .time_valid_i(ptp_valid_q),
      .rate_i      (rate_q),
      .update_o    (meas_update),
      .rate_o      (meas_rate)
  );

  // Pending rate, the next step toward it and that step's value per nominal
  // port period. The port value is 2.56 times the core value, as
  // 2 + 2^-1 + 2^-4 - 2^-9 - 2^-11 - 2^-14 + 2^-19 + 2^-21 (0.02 ppm low),
  // and the core value travels beside it, so that a strobe takes a matching
  // pair. Eight fraction bits below the rate's own keep the truncation of the
  // small terms under 2^-37 ns. A step is usable only if it was made from the
  // rate in use, so the
  // stages are marked stale from a take until the new rate has gone through.
  logic                             pend_q;
  logic [     RateW-1:0]            pend_rate_q;
  logic [     RateW-1:0]            rate_above_q;
  logic [     RateW-1:0]            rate_below_q;
  logic [           2:0]            fresh_q;
  logic [     RateW-1:0]            next_rate_q;
  logic                             next_final_q;
  logic                             next_ok_q;
  logic [     ConvW-1:0]            next_wide;
  logic [           3:0][ConvW-1:0] conv1_q;
  logic [           1:0][ConvW-1:0] conv2_q;
  logic [ConvStages-1:0][RateW-1:0] conv_src_q;
  logic [ConvStages-1:0]            conv_final_q;
  logic [ConvStages-1:0]            conv_ok_q;
  logic [     RateW-1:0]            port_next_q;

  logic                             strobe_next;
  logic                             take_rate;
  logic                             stale;
  logic [     RateW-1:0]            switch_rate_q;
  logic [   SwitchW-1:0]            switch_q;
  logic                             switch_now;
  logic [     RateW-1:0]            rate_port_q;

  assign switch_now = (switch_q == SwitchW'(1));
  assign stale      = take_rate || (switch_q != '0) || (fresh_q != '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rate_above_q <= RateNominal + RateChangeMax;
      rate_below_q <= RateNominal - RateChangeMax;
      fresh_q      <= '0;
      next_rate_q  <= RateNominal;
      next_final_q <= 1'b1;
      next_ok_q    <= 1'b0;
    end else begin
      rate_above_q <= rate_q + RateChangeMax;
      rate_below_q <= rate_q - RateChangeMax;
      // The bounds follow a new rate one edge after it
      fresh_q      <= {fresh_q[1:0], switch_now};
      next_ok_q    <= pend_q && !stale;
      if (pend_rate_q > rate_above_q) begin
        next_rate_q  <= rate_above_q;
        next_final_q <= 1'b0;
      end else if (pend_rate_q < rate_below_q) begin
        next_rate_q  <= rate_below_q;
        next_final_q <= 1'b0;
      end else begin
        next_rate_q  <= pend_rate_q;
        next_final_q <= 1'b1;
      end
    end
  end

  assign next_wide = ConvW'(next_rate_q);

  // The eight shifted rates are reduced to four in carry-save form, so the
  // first stage has no carry chain. A difference a - b is taken as a + ~b + 1,
  // and the three ones and the rounding of the extra fraction bits make up
  // one constant term.
  localparam logic [ConvW-1:0] ConvConst = ConvW'(3 + (1 << (ConvFracW - 1)));

  logic [5:0][ConvW-1:0] conv_term;
  logic [2:0][ConvW-1:0] term_sum;
  logic [2:0][ConvW-1:0] term_carry;

  assign conv_term[0] = next_wide << (ConvFracW + 1);
  assign conv_term[1] = next_wide << (ConvFracW - 1);
  assign conv_term[2] = next_wide << (ConvFracW - 4);
  assign conv_term[3] = next_wide >> (19 - ConvFracW);
  assign conv_term[4] = next_wide >> (21 - ConvFracW);
  assign conv_term[5] = ~(next_wide >> (9 - ConvFracW));

  assign term_sum[0] = conv_term[0] ^ conv_term[1] ^ conv_term[2];
  assign term_carry[0] = ((conv_term[0] & conv_term[1]) | (conv_term[0] & conv_term[2]) |
                          (conv_term[1] & conv_term[2])) << 1;
  assign term_sum[1] = conv_term[3] ^ conv_term[4] ^ conv_term[5];
  assign term_carry[1] = ((conv_term[3] & conv_term[4]) | (conv_term[3] & conv_term[5]) |
                          (conv_term[4] & conv_term[5])) << 1;
  assign term_sum[2] = ~(next_wide >> (11 - ConvFracW)) ^ ~(next_wide >> (14 - ConvFracW)) ^
      ConvConst;
  assign term_carry[2] = ((~(next_wide >> (11 - ConvFracW)) & ~(next_wide >> (14 - ConvFracW))) |
                          (~(next_wide >> (11 - ConvFracW)) & ConvConst) |
                          (~(next_wide >> (14 - ConvFracW)) & ConvConst)) << 1;

  // The four terms are reduced to two in the same way. The last sum takes two
  // edges, its lower half first.
  logic [ConvW-1:0] save1_sum;
  logic [ConvW-1:0] save1_carry;
  logic [ConvW-1:0] save2_sum;
  logic [ConvW-1:0] save2_carry;

  assign save1_sum = conv1_q[0] ^ conv1_q[1] ^ conv1_q[2];
  assign save1_carry = ((conv1_q[0] & conv1_q[1]) | (conv1_q[0] & conv1_q[2]) |
                        (conv1_q[1] & conv1_q[2])) << 1;
  assign save2_sum = save1_sum ^ save1_carry ^ conv1_q[3];
  assign save2_carry = ((save1_sum & save1_carry) | (save1_sum & conv1_q[3]) |
                        (save1_carry & conv1_q[3])) << 1;

  logic [      ConvHalfW:0] conv3_lo_q;
  logic [ConvW-1:ConvHalfW] conv3_a_q;
  logic [ConvW-1:ConvHalfW] conv3_b_q;
  logic [ConvW-1:ConvHalfW] conv3_hi;

  assign conv3_hi = conv3_a_q + conv3_b_q + (ConvW - ConvHalfW)'(conv3_lo_q[ConvHalfW]);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      conv1_q      <= '0;
      conv2_q      <= '0;
      conv3_lo_q   <= '0;
      conv3_a_q    <= '0;
      conv3_b_q    <= '0;
      conv_src_q   <= '0;
      conv_final_q <= '0;
      conv_ok_q    <= '0;
      port_next_q  <= RatePortNominal;
    end else begin
      conv1_q[0] <= term_sum[0] ^ term_carry[0] ^ term_sum[1];
      conv1_q[1] <= ((term_sum[0] & term_carry[0]) | (term_sum[0] & term_sum[1]) |
                     (term_carry[0] & term_sum[1])) << 1;
      conv1_q[2] <= term_carry[1] ^ term_sum[2] ^ term_carry[2];
      conv1_q[3] <= ((term_carry[1] & term_sum[2]) | (term_carry[1] & term_carry[2]) |
                     (term_sum[2] & term_carry[2])) << 1;
      conv2_q[0] <= save2_sum;
      conv2_q[1] <= save2_carry;
      conv3_lo_q <= {1'b0, conv2_q[0][ConvHalfW-1:0]} + {1'b0, conv2_q[1][ConvHalfW-1:0]};
      conv3_a_q <= conv2_q[0][ConvW-1:ConvHalfW];
      conv3_b_q <= conv2_q[1][ConvW-1:ConvHalfW];
      port_next_q <= RateW'({conv3_hi, conv3_lo_q[ConvHalfW-1:0]} >> ConvFracW);
      conv_src_q <= {conv_src_q[ConvStages-2:0], next_rate_q};
      conv_final_q <= {conv_final_q[ConvStages-2:0], next_final_q};
      conv_ok_q <= {conv_ok_q[ConvStages-2:0] & {(ConvStages - 1) {!stale}}, next_ok_q && !stale};
    end
  end

  // Strobe interval and the sweep restart
  logic [StrideW-1:0] stride_cnt_q;
  logic [ SweepW-1:0] sweep_cnt_q;
  logic [ SweepW-1:0] lfsr_q;
  logic [StrideW-1:0] gap_q;

  assign strobe_next = (stride_cnt_q == gap_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stride_cnt_q <= '0;
      sweep_cnt_q  <= '0;
      lfsr_q       <= '1;
      gap_q        <= StrideW'(Stride - 1);
    end else begin
      stride_cnt_q <= strobe_next ? '0 : stride_cnt_q + 1'b1;
      if (strobe_next) begin
        sweep_cnt_q <= sweep_cnt_q + 1'b1;
        if (sweep_cnt_q == '1) begin
          // x^6 + x^5 + 1
          lfsr_q <= {lfsr_q[SweepW-2:0], lfsr_q[SweepW-1] ^ lfsr_q[SweepW-2]};
          gap_q  <= StrideW'(Stride - 1) + StrideW'(lfsr_q);
        end else begin
          gap_q <= StrideW'(Stride - 1);
        end
      end
    end
  end

  // Rate switch at a strobe: the strobe word carries the new port rate, and
  // the copy takes the new core rate SwitchLag increments after the sampled
  // edge. No switch is announced at a strobe before a longer gap, so the next
  // strobe comes before the switch and the one after it well behind, and no
  // sample extends the copy across a switch.
  assign take_rate = strobe_next && conv_ok_q[ConvStages-1] && (sweep_cnt_q != '1);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pend_q        <= 1'b0;
      pend_rate_q   <= RateNominal;
      switch_rate_q <= RateNominal;
      switch_q      <= '0;
      rate_q        <= RateNominal;
      rate_port_q   <= RatePortNominal;
    end else begin
      if (meas_update) begin
        pend_q      <= 1'b1;
        pend_rate_q <= meas_rate;
      end else if (take_rate && conv_final_q[ConvStages-1]) begin
        pend_q <= 1'b0;
      end

      if (take_rate) begin
        switch_q      <= SwitchW'(SwitchLag + 2);
        switch_rate_q <= conv_src_q[ConvStages-1];
        rate_port_q   <= port_next_q;
      end else if (switch_q != '0) begin
        switch_q <= switch_q - 1'b1;
      end
      if (switch_now) begin
        rate_q <= switch_rate_q;
      end
    end
  end

  // ===========================================================================
  // Copy of replica time
  // ===========================================================================

  // The copy is held in three parts, and the carry out of each lower part is
  // added to the part above at the next edge, so that no carry chain is longer
  // than a part. After edge k it stands for ptp time at edge k-1, as the input
  // register.
  logic [    Parts-1:0][PartW-1:0] copy_part_q;
  logic [    Parts-1:1][      1:0] copy_cy_q;
  logic                            seeded_q;
  logic                            seed;
  logic                            land_q;
  logic [DepBlocks-1:0][      1:0] land_half_q;
  logic [     AccW-1:0]            off_q;
  logic [     AccW-1:0]            off_in;
  logic [     AccW-1:0]            rate_in;
  logic [    Parts-1:0][PartW+1:0] part_sum;

  assign seed = ptp_valid_q && !seeded_q;

  // Offset, each half block of it gated by its own landing flag
  always_comb begin
    off_in = '0;
    for (int b = 0; b < DepBlocks; b++) begin
      for (int h = 0; h < 2; h++) begin
        if (land_half_q[b][h]) begin
          off_in[FineLoW+b*DepBlockW+h*HalfBlockW+:HalfBlockW] =
              off_q[FineLoW+b*DepBlockW+h*HalfBlockW+:HalfBlockW];
        end
      end
    end
  end

  assign rate_in = AccW'(rate_q);

  // Each part sums the copy, the rate and the offset in carry-save form, and
  // the carry held for it, 0 to 2. The two rows are summed by a prefix tree.
  // The held carry enters as the free low bit of the carry row, set for 1 or
  // 2, and as the carry in, set for 2. That is exact because the carry out of
  // a part is never 3.
  for (genvar k = 0; k < Parts; k++) begin : g_part
    logic [PartW-1:0] save_sum;
    logic [PartW-1:0] save_carry;
    logic [      1:0] carry_in;
    logic [PartW-1:0] row_sum;
    logic             row_carry;

    assign save_sum = copy_part_q[k] ^ rate_in[k*PartW+:PartW] ^ off_in[k*PartW+:PartW];
    assign save_carry = (copy_part_q[k] & rate_in[k*PartW+:PartW]) |
        (copy_part_q[k] & off_in[k*PartW+:PartW]) |
        (rate_in[k*PartW+:PartW] & off_in[k*PartW+:PartW]);

    if (k == 0) begin : g_first
      assign carry_in = 2'd0;
    end else begin : g_upper
      assign carry_in = copy_cy_q[k];
    end

    sl_prefix_add #(
        .Width(PartW)
    ) u_add (
        .a_i    (save_sum),
        .b_i    ({save_carry[PartW-2:0], carry_in != 2'd0}),
        .carry_i(carry_in[1]),
        .sum_o  (row_sum),
        .carry_o(row_carry)
    );

    // The top carry-save bit and the tree's carry out both weigh 2^PartW
    assign part_sum[k] = {
      save_carry[PartW-1] & row_carry, save_carry[PartW-1] ^ row_carry, row_sum
    };
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      copy_part_q <= '0;
      copy_cy_q   <= '0;
      seeded_q    <= 1'b0;
    end else if (seed) begin
      copy_part_q <= ptp_q;
      copy_cy_q   <= '0;
      seeded_q    <= 1'b1;
    end else begin
      for (int k = 0; k < Parts; k++) begin
        copy_part_q[k] <= part_sum[k][PartW-1:0];
      end
      for (int k = 1; k < Parts; k++) begin
        copy_cy_q[k] <= part_sum[k-1][PartW+1:PartW];
      end
      seeded_q <= ptp_valid_q;
    end
  end

  // ===========================================================================
  // Departure and offsets
  // ===========================================================================

  // Slope of the departure, the change of ptp time in one cycle less the
  // rate, taken only while it is below a quarter of a ns, which leaves out
  // steps. Half a slope more than the edges the departure takes to land is
  // the prediction added to it: while ptp time runs away from the copy, the
  // offsets then leave it in a band around zero instead of on one side.
  logic [HalfW-1:0] ptp_prev_q;
  logic             ptp_prev_valid_q;
  logic [HalfW-1:0] slope_q;
  logic             slope_ok_q;
  logic [HalfW-1:0] pred_q;
  logic [HalfW-1:0] slope_save_sum;
  logic [HalfW-1:0] slope_save_carry;
  logic [HalfW-2:0] slope_majority;
  logic [HalfW-1:0] slope_ptp;
  logic [HalfW-1:0] slope_prev;
  logic [HalfW-1:0] slope_rate;
  logic [HalfW-1:0] slope;
  // The carry out of the slope is not part of it
  /* verilator lint_off UNUSEDSIGNAL */
  logic             slope_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slope in carry-save form, then one sum by a prefix tree. A carry select
  // in this stage would be folded back into one chain by synthesis. Both
  // subtrahends are taken as ~b + 1, and the two ones enter as the free low
  // carry bit and the carry in.
  assign slope_ptp = ptp_q[HalfW-1:0];
  assign slope_prev = ~ptp_prev_q;
  assign slope_rate = ~HalfW'(rate_q);
  assign slope_save_sum = slope_ptp ^ slope_prev ^ slope_rate;
  assign slope_majority = (HalfW - 1)'((slope_ptp & slope_prev) | (slope_ptp & slope_rate) |
      (slope_prev & slope_rate));
  assign slope_save_carry = {slope_majority, 1'b1};

  sl_prefix_add #(
      .Width(HalfW)
  ) u_slope_add (
      .a_i    (slope_save_sum),
      .b_i    (slope_save_carry),
      .carry_i(1'b1),
      .sum_o  (slope),
      .carry_o(slope_carry)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ptp_prev_q       <= '0;
      ptp_prev_valid_q <= 1'b0;
      slope_q          <= '0;
      slope_ok_q       <= 1'b0;
      pred_q           <= '0;
    end else begin
      ptp_prev_q       <= ptp_q[HalfW-1:0];
      ptp_prev_valid_q <= ptp_valid_q;
      slope_q          <= slope;
      slope_ok_q       <= ptp_valid_q && ptp_prev_valid_q;
      if (slope_ok_q && ((slope_q + SlopeLimit) < (SlopeLimit << 1))) begin
        pred_q <= slope_q + HalfW'(signed'(slope_q) >>> 1);
      end else begin
        pred_q <= '0;
      end
    end
  end

  // The departure is ptp time less the copy plus the prediction, over bits
  // FineLoW and up. It leaves out the copy's fraction below 2^-16 ns, which
  // ptp time lacks; the offsets are whole 2^-16 ns anyway, and the copy keeps
  // less than 2^-15 ns of residue. The copy's held carries and the
  // prediction's sign are taken as -b = ~b + 1 and sext(p) = (p ^ s) - s for
  // the sign bit s, with all the ones in a constant, so that nothing fans out
  // along the upper bits.
  localparam logic [DepW-1:0] DepConst = DepW'(1) - (DepW'(1) << (DepLoW - 1)) -
      (DepW'(3) << (PartW - FineLoW)) - (DepW'(3) << (2 * PartW - FineLoW));

  logic [DepW-1:0] dep_ptp;
  logic [DepW-1:0] dep_copy;
  logic [DepW-1:0] dep_pred;
  logic [DepW-1:0] dep_carry;
  logic [DepW-1:0] dep_save1_sum;
  logic [DepW-1:0] dep_save1_carry;
  logic [DepW-1:0] dep_save2_sum;
  logic [DepW-1:0] dep_save2_carry;
  logic [DepW-1:0] dep_save3_sum;
  logic [DepW-1:0] dep_save3_carry;

  assign dep_ptp  = ptp_q[AccW-1:FineLoW];
  assign dep_copy = ~{copy_part_q[2], copy_part_q[1], copy_part_q[0][PartW-1:FineLoW]};
  assign dep_pred = DepW'({~pred_q[HalfW-1], pred_q[HalfW-2:FineLoW]});

  always_comb begin
    dep_carry = '0;
    for (int k = 1; k < Parts; k++) begin
      dep_carry[k*PartW-FineLoW+:2] = ~copy_cy_q[k];
    end
  end

  assign dep_save1_sum = dep_ptp ^ dep_copy ^ dep_pred;
  assign dep_save1_carry = ((dep_ptp & dep_copy) | (dep_ptp & dep_pred) |
                            (dep_copy & dep_pred)) << 1;
  assign dep_save2_sum = dep_save1_sum ^ dep_save1_carry ^ dep_carry;
  assign dep_save2_carry = ((dep_save1_sum & dep_save1_carry) | (dep_save1_sum & dep_carry) |
                            (dep_save1_carry & dep_carry)) << 1;
  assign dep_save3_sum = dep_save2_sum ^ dep_save2_carry ^ DepConst;
  assign dep_save3_carry = ((dep_save2_sum & dep_save2_carry) | (dep_save2_sum & DepConst) |
                            (dep_save2_carry & DepConst)) << 1;

  // Sum of the two by blocks. The first block is summed outright, and every
  // other block for both carries into it, with flags of each result. The next
  // stage picks them by the carries. The picks cannot be made here, because
  // synthesis would fold them back into one carry chain.
  logic [DepBlockW:0] dep_first;
  logic [DepBlocks-1:1][1:0][DepBlockW:0] dep_block;

  assign dep_first = {1'b0, dep_save3_sum[DepBlockW-1:0]} + {1'b0, dep_save3_carry[DepBlockW-1:0]};

  for (genvar b = 1; b < DepBlocks; b++) begin : g_dep_block
    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign dep_block[b][c] = {1'b0, dep_save3_sum[b*DepBlockW+:DepBlockW]} +
          {1'b0, dep_save3_carry[b*DepBlockW+:DepBlockW]} + (DepBlockW + 1)'(c);
    end
  end

  logic [DepBlockW-1:0]                     dep_first_q;
  logic                                     dep_first_cy_q;
  logic                                     dep_first_small_q;
  logic                                     dep_first_large_q;
  logic [          1:0]                     dep_first_nonzero_q;
  logic [DepBlocks-1:1][1:0][DepBlockW-1:0] dep_block_q;
  logic [DepBlocks-1:1][1:0]                dep_block_cy_q;
  logic [DepBlocks-1:1][1:0][          1:0] dep_block_zero_q;
  logic [DepBlocks-1:1][1:0]                dep_block_ones_q;
  logic                                     dep_ok_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      dep_first_q         <= '0;
      dep_first_cy_q      <= 1'b0;
      dep_first_small_q   <= 1'b0;
      dep_first_large_q   <= 1'b0;
      dep_first_nonzero_q <= '0;
      dep_block_q         <= '0;
      dep_block_cy_q      <= '0;
      dep_block_zero_q    <= '0;
      dep_block_ones_q    <= '0;
      dep_ok_q            <= 1'b0;
    end else begin
      dep_first_q       <= dep_first[DepBlockW-1:0];
      dep_first_cy_q    <= dep_first[DepBlockW];
      dep_first_small_q <= (dep_first[DepBlockW-1:0] <= SmallLimit);
      dep_first_large_q <= (dep_first[DepBlockW-1:0] >= -SmallLimit);
      for (int h = 0; h < 2; h++) begin
        dep_first_nonzero_q[h] <= (dep_first[h*HalfBlockW+:HalfBlockW] != '0);
      end
      for (int b = 1; b < DepBlocks; b++) begin
        for (int c = 0; c < 2; c++) begin
          dep_block_q[b][c]    <= dep_block[b][c][DepBlockW-1:0];
          dep_block_cy_q[b][c] <= dep_block[b][c][DepBlockW];
          for (int h = 0; h < 2; h++) begin
            dep_block_zero_q[b][c][h] <= (dep_block[b][c][h*HalfBlockW+:HalfBlockW] == '0);
          end
          dep_block_ones_q[b][c] <= (dep_block[b][c][DepBlockW-1:0] == '1);
        end
      end
      dep_ok_q <= ptp_valid_q && seeded_q;
    end
  end

  // Decision on the full departure. An offset lands in the copy at the next
  // edge, and the two decisions after it still see the copy without it, so
  // they are skipped.
  logic [DepBlocks-1:0][DepBlockW-1:0] dep_word;
  logic [DepBlocks-1:1][          1:0] half_zero;
  logic [DepBlocks-1:1]                block_zero;
  logic [DepBlocks-1:1]                block_ones;
  logic                                dep_small;
  logic                                issue;
  logic [          1:0]                hold_q;

  always_comb begin
    logic carry;
    carry       = dep_first_cy_q;
    dep_word[0] = dep_first_q;
    for (int b = 1; b < DepBlocks; b++) begin
      dep_word[b]   = dep_block_q[b][carry];
      half_zero[b]  = dep_block_zero_q[b][carry];
      block_zero[b] = (half_zero[b] == '1);
      block_ones[b] = dep_block_ones_q[b][carry];
      carry         = dep_block_cy_q[b][carry];
    end
  end

  // Small is within the limit either side of zero, so every block above the
  // first is zero or every one is all ones
  assign dep_small = (dep_first_small_q && (block_zero == '1)) ||
      (dep_first_large_q && (block_ones == '1));
  assign issue = dep_ok_q && !dep_small && (hold_q == '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      land_q      <= 1'b0;
      land_half_q <= '0;
      off_q       <= '0;
      hold_q      <= '0;
    end else begin
      land_q <= issue;
      // A half block that is zero adds nothing, so its flag may stay low. The
      // flags then differ from land_q and from each other, which keeps them
      // apart in synthesis, and each drives the gates of eight bits only.
      for (int h = 0; h < 2; h++) begin
        land_half_q[0][h] <= issue && dep_first_nonzero_q[h];
      end
      for (int b = 1; b < DepBlocks; b++) begin
        for (int h = 0; h < 2; h++) begin
          land_half_q[b][h] <= issue && !half_zero[b][h];
        end
      end
      // Offsets are whole 2^-16 ns, so that stamps corrected by them are exact.
      // The offset register loads every cycle and counts only with land_q.
      off_q <= {dep_word, FineLoW'(0)};
      if (issue) begin
        hold_q <= 2'd2;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Departure by plain subtraction, for the assertion
  logic [DepW-1:0] dep_check;
  logic [DepW-1:0] copy_check;

  assign copy_check = {copy_part_q[2], copy_part_q[1], copy_part_q[0][PartW-1:FineLoW]} +
      (DepW'(copy_cy_q[1]) << (PartW - FineLoW)) + (DepW'(copy_cy_q[2]) << (2 * PartW - FineLoW));
  assign dep_check = ptp_q[AccW-1:FineLoW] - copy_check + DepW'(signed'(pred_q[HalfW-1:FineLoW]));
`endif

  // ===========================================================================
  // Epoch and offset sum
  // ===========================================================================

  // The epoch counts after edge k the offsets in the copy after edge k. The
  // offset sum is formed over the two edges after an offset, by pieces.
  logic [EpochW-1:0] epoch_q;
  logic [ TimeW-1:0] tot_q;
  logic [ TimeW-1:0] tot_sum;
  logic              tot_add_q;
  logic [ TimeW-1:0] off_time;

  assign off_time = off_q[AccW-1:16];

  // The staged sums load in every cycle and are read only at the edge after
  // an offset, which keeps land_q off several hundred enables

  sl_time_add_staged #(
      .Width (TimeW),
      .PieceW(StagedPieceW)
  ) u_tot_add (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .load_i (1'b1),
      .a_i    (tot_q),
      .b_i    (off_time),
      .sum_o  (tot_sum)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      epoch_q   <= '0;
      tot_q     <= '0;
      tot_add_q <= 1'b0;
    end else begin
      if (land_q || seed) begin
        epoch_q <= epoch_q + 1'b1;
      end
      tot_add_q <= land_q;
      if (tot_add_q) begin
        tot_q <= tot_sum;
      end
    end
  end

  // ===========================================================================
  // Control word
  // ===========================================================================

  // The copy is held invalid for a while after it is seeded, which covers the
  // first offset: a seed takes ptp time of the edge before
  logic [SettleW-1:0] settle_q;
  logic               copy_valid;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      settle_q <= '0;
    end else if (seed || !seeded_q) begin
      settle_q <= '0;
    end else if (settle_q != SettleW'(SettleCycles)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign copy_valid = seeded_q && ptp_valid_q && (settle_q == SettleW'(SettleCycles));

  // Sample: the copy after edge k plus SampleLead rates, shown after edge k+3.
  // The copy after edge k stands for edge k-1, so the sample is ptp time of
  // edge k+4, the edge at which a replica takes the word.
  // Each part takes its share of the lead and its held carry at the first
  // edge, and the middle part the carry of the lowest at the second. The upper
  // part is formed for both carries of the middle one, which picks it at the
  // third.
  logic [      LeadW-1:0]            lead_q;
  logic [      Parts-1:0][  PartW:0] smp_sum;
  logic [PartW-1:FineLoW]            smp_low_q;
  logic                              smp_low_cy_q;
  logic [      PartW-1:0]            smp_mid_q;
  logic                              smp_mid_cy_q;
  logic [      PartW-1:0]            smp_top_q;
  logic [        PartW:0]            smp_mid;
  logic [PartW-1:FineLoW]            smp_low_d_q;
  logic [      PartW-1:0]            smp_mid_d_q;
  logic                              smp_mid_d_cy_q;
  logic [            1:0][PartW-1:0] smp_top_d_q;
  logic [     EpochW-1:0]            epoch_d1_q;
  logic [     EpochW-1:0]            epoch_d2_q;
  logic [      TimeW-1:0]            tot_al_q;
  logic                              valid_d1_q;
  logic                              valid_d2_q;
  logic [      TimeW-1:0]            smp_full;

  assign smp_sum[0] = {1'b0, copy_part_q[0]} + (PartW + 1)'(lead_q[PartW-1:0]);
  assign smp_sum[1] = {1'b0, copy_part_q[1]} + (PartW + 1)'(lead_q[LeadW-1:PartW]) +
      (PartW + 1)'(copy_cy_q[1]);
  assign smp_sum[2] = {1'b0, copy_part_q[2]} + (PartW + 1)'(copy_cy_q[2]);
  assign smp_mid = {1'b0, smp_mid_q} + (PartW + 1)'(smp_low_cy_q);
  assign smp_full = {smp_top_d_q[smp_mid_d_cy_q], smp_mid_d_q, smp_low_d_q};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      lead_q         <= '0;
      smp_low_q      <= '0;
      smp_low_cy_q   <= 1'b0;
      smp_mid_q      <= '0;
      smp_mid_cy_q   <= 1'b0;
      smp_top_q      <= '0;
      smp_low_d_q    <= '0;
      smp_mid_d_q    <= '0;
      smp_mid_d_cy_q <= 1'b0;
      smp_top_d_q    <= '0;
      epoch_d1_q     <= '0;
      epoch_d2_q     <= '0;
      tot_al_q       <= '0;
      valid_d1_q     <= 1'b0;
      valid_d2_q     <= 1'b0;
      ctl_o          <= '0;
    end else begin
      lead_q          <= LeadW'(rate_q) * LeadW'(SampleLead);
      smp_low_q       <= smp_sum[0][PartW-1:FineLoW];
      smp_low_cy_q    <= smp_sum[0][PartW];
      smp_mid_q       <= smp_sum[1][PartW-1:0];
      smp_mid_cy_q    <= smp_sum[1][PartW];
      smp_top_q       <= smp_sum[2][PartW-1:0];
      smp_low_d_q     <= smp_low_q;
      smp_mid_d_q     <= smp_mid[PartW-1:0];
      smp_mid_d_cy_q  <= smp_mid[PartW];
      smp_top_d_q[0]  <= smp_top_q + PartW'(smp_mid_cy_q);
      smp_top_d_q[1]  <= smp_top_q + PartW'(smp_mid_cy_q) + PartW'(1);
      epoch_d1_q      <= epoch_q;
      epoch_d2_q      <= epoch_d1_q;
      tot_al_q        <= tot_q;
      valid_d1_q      <= copy_valid;
      valid_d2_q      <= valid_d1_q;

      ctl_o.strobe    <= strobe_next;
      ctl_o.valid     <= valid_d2_q;
      ctl_o.sample    <= smp_full;
      ctl_o.rate      <= take_rate ? port_next_q : rate_port_q;
      ctl_o.rate_step <= take_rate;
      ctl_o.offset    <= tot_al_q;
      ctl_o.epoch     <= epoch_d2_q;
    end
  end

  // ===========================================================================
  // Epoch history
  // ===========================================================================

  // Correction of age a is the sum of the a newest offsets; the sums take two
  // edges, and offsets are at least three edges apart
  logic                            hist_add_q;
  logic [    TimeW-1:0]            hist_off_q;
  logic [EpochHist-1:0][TimeW-1:0] corr_q;
  logic [EpochHist-1:1][TimeW-1:0] corr_sum;
  logic [EpochHist-1:0]            hist_valid_q;
  logic [   EpochW-1:0]            hist_epoch_q;
  logic                            hist_clear_q;

  for (genvar age = 1; age < EpochHist; age++) begin : g_hist_add
    sl_time_add_staged #(
        .Width (TimeW),
        .PieceW(StagedPieceW)
    ) u_add (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .load_i (1'b1),
        .a_i    (corr_q[age-1]),
        .b_i    (off_time),
        .sum_o  (corr_sum[age])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hist_add_q   <= 1'b0;
      hist_off_q   <= '0;
      corr_q       <= '0;
      hist_valid_q <= '0;
      hist_epoch_q <= '0;
      hist_clear_q <= 1'b0;
    end else begin
      hist_add_q   <= land_q;
      hist_clear_q <= seed;
      hist_off_q   <= off_time;
      if (hist_add_q) begin
        corr_q[0] <= hist_off_q;
        for (int age = 1; age < EpochHist; age++) begin
          corr_q[age] <= corr_sum[age];
        end
        hist_valid_q <= {hist_valid_q[EpochHist-2:0], 1'b1};
        hist_epoch_q <= epoch_q;
      end
      // A seed starts a time base that no earlier one relates to
      if (hist_clear_q) begin
        hist_valid_q <= '0;
        hist_epoch_q <= epoch_q;
      end
    end
  end

  assign epochs_o.epoch      = hist_epoch_q;
  assign epochs_o.hist_valid = hist_valid_q;
  assign epochs_o.corr       = corr_q;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (Parts != 3 || Parts * PartW != AccW) begin : g_part_check
    $error("sl_time_core holds the copy in three parts of PartW bits");
  end

  if (DepartLimit >= (1 << DepBlockW)) begin : g_limit_check
    $error("sl_time_core needs the departure limit within the first block");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(OffsetSpacing, land_q |=> !land_q ##1 !land_q, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(SeedWithOffset, seed && land_q, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(BlockWithoutOffset, (land_half_q != '0) && !land_q, clk_i, rst_n_i)
  `SL_ASSERT(OffsetExact, off_q[AccW-1:FineLoW] == $past(dep_check, 2), clk_i, rst_n_i)
  `SL_ASSERT(SlopeExact, slope == ptp_q[HalfW-1:0] - ptp_prev_q - HalfW'(rate_q), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(ClearWithAdd, hist_clear_q && hist_add_q, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(CtlStrobeKnown, ctl_o.strobe, clk_i, rst_n_i)
  `SL_ASSERT(CtlKnown, ctl_o.strobe |-> !$isunknown(ctl_o), clk_i, rst_n_i)
  `SL_ASSERT(OneSwitchAtATime, take_rate |-> (switch_q == '0), clk_i, rst_n_i)
  `SL_COVER(OffsetCover, land_q, clk_i, rst_n_i)
  `SL_COVER(RateSwitchCover, take_rate, clk_i, rst_n_i)

endmodule
