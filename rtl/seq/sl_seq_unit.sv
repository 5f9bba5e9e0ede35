// =============================================================================
// sl_seq_unit.sv: sequence generation and vector recovery per stream
// =============================================================================

`include "sl_assert.svh"

module sl_seq_unit
  import sl_pkg::*;
  import sl_seq_pkg::*;
(
    input  logic                      clk_i,
    // Only the assertions' disable clause reads the reset outside the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // stream frames at the decision stage
    input  logic                      frame_valid_i,
    input  logic                      frame_drop_i,
    input  logic        [StreamW-1:0] frame_stream_i,
    input  logic                      frame_gen_i,
    input  logic                      frame_recover_i,
    input  logic                      frame_tagged_i,
    input  logic        [   SeqW-1:0] frame_seq_i,
    // decision, one cycle later
    output logic                      discard_o,
    output logic                      gen_valid_o,
    output logic        [   SeqW-1:0] gen_seq_o,
    // configuration bus
    output logic                      hold_o,
    input  sl_cfg_req_t               cfg_req_i,
    output sl_cfg_rsp_t               cfg_rsp_o
);

  // Copies of the bypass select, one per slice of the entry, keep the select
  // nets short
  localparam int unsigned SliceW = 16;
  localparam int unsigned NumSlices = (EntryW + SliceW - 1) / SliceW;

  // One-hot source of the entry in stage 2; none of them gives zero
  typedef struct packed {
    logic stage3;
    logic write_back;
    logic ram;
  } fwd_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic            acc_valid;
  seq_acc_t        acc;
  logic            acc_taken;
  logic            rd_valid;
  logic     [31:0] rd_data;
  logic            tick;

  sl_seq_regs u_regs (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_req_i  (cfg_req_i),
      .cfg_rsp_o  (cfg_rsp_o),
      .acc_valid_o(acc_valid),
      .acc_o      (acc),
      .acc_taken_i(acc_taken),
      .rd_valid_i (rd_valid),
      .rd_data_i  (rd_data),
      .tick_o     (tick)
  );

  // An access waits for a cycle without a frame to judge, and asks the
  // enqueue pipeline to leave one free
  assign hold_o = acc_valid;

  // ===========================================================================
  // Per-stream flops
  // ===========================================================================

  logic      [      AgeW-1:0] age_q          [NumStreams];
  logic      [NumStreams-1:0] rec_known_q;
  logic      [NumStreams-1:0] entry_known_q;

  // ===========================================================================
  // Stage 1: read
  // ===========================================================================

  logic                       s1_frame;
  logic                       s1_valid;
  logic      [   StreamW-1:0] s1_stream;
  logic      [NumStreams-1:0] s1_select;
  logic                       s1_after;
  fwd_t                       s1_fwd;

  logic                       s2_valid_q;
  logic                       s2_frame_q;
  logic                       s2_write_q;
  logic      [   StreamW-1:0] s2_stream_q;
  logic      [NumStreams-1:0] s2_select_q;
  logic                       s2_after_q;
  fwd_t                       s2_fwd_q       [ NumSlices];
  logic                       s2_gen_q;
  logic                       s2_recover_q;
  logic      [      SeqW-1:0] s2_seq_q;
  seq_acc_e                   s2_reg_q;
  logic      [ CountIdxW-1:0] s2_count_idx_q;
  seq_ctrl_t                  s2_ctrl_q;

  logic                       s3_valid_q;
  logic      [   StreamW-1:0] s3_stream_q;

  // Frames dropped under reasons 1 to 4, and stream frames that neither take
  // a number nor carry a tag to recover, pass without an operation
  assign s1_frame  = frame_valid_i && !frame_drop_i &&
      (frame_gen_i || (frame_recover_i && frame_tagged_i));
  assign acc_taken = acc_valid && !s1_frame;
  assign s1_valid = s1_frame || acc_taken;
  assign s1_stream = s1_frame ? frame_stream_i : acc.stream;

  // The entry comes from stage 3 when it holds the same stream, else from the
  // write-back register, else from the RAM. An entry never written since reset
  // reads as zero.
  // The source is found for the frame's stream and for the access's stream
  // alike, and the frame's decode only picks one, so that the late frame
  // inputs do not run through the stream compares and the flag lookup.
  logic frame_after;
  logic acc_after;
  fwd_t frame_fwd;
  fwd_t acc_fwd;

  always_comb begin
    frame_after = s2_valid_q && s2_stream_q == frame_stream_i;
    frame_fwd   = '0;
    if (frame_after) begin
      frame_fwd.stage3 = 1'b1;
    end else if (s3_valid_q && s3_stream_q == frame_stream_i) begin
      frame_fwd.write_back = 1'b1;
    end else if (entry_known_q[frame_stream_i]) begin
      frame_fwd.ram = 1'b1;
    end

    acc_after = s2_valid_q && s2_stream_q == acc.stream;
    acc_fwd   = '0;
    if (acc_after) begin
      acc_fwd.stage3 = 1'b1;
    end else if (s3_valid_q && s3_stream_q == acc.stream) begin
      acc_fwd.write_back = 1'b1;
    end else if (entry_known_q[acc.stream]) begin
      acc_fwd.ram = 1'b1;
    end

    s1_after  = s1_frame ? frame_after : acc_after;
    s1_fwd    = s1_frame ? frame_fwd : acc_fwd;
    s1_select = s1_valid ? (NumStreams'(1) << s1_stream) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s2_valid_q  <= 1'b0;
      s2_frame_q  <= 1'b0;
      s2_write_q  <= 1'b0;
      s2_select_q <= '0;
    end else begin
      s2_valid_q  <= s1_valid;
      s2_frame_q  <= s1_frame;
      s2_write_q  <= acc_taken && acc.write;
      s2_select_q <= s1_select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_stream_q    <= s1_stream;
      s2_after_q     <= s1_after;
      s2_gen_q       <= frame_gen_i;
      s2_recover_q   <= frame_recover_i && frame_tagged_i;
      s2_seq_q       <= frame_seq_i;
      s2_reg_q       <= acc.reg_kind;
      s2_count_idx_q <= acc.count;
      s2_ctrl_q      <= acc.ctrl;
      for (int i = 0; i < NumSlices; i++) s2_fwd_q[i] <= s1_fwd;
    end
  end

  // ===========================================================================
  // Stage 2: judge
  // ===========================================================================

  seq_entry_t                ram_rdata;
  seq_entry_t                s3_entry;
  seq_entry_t                wb_entry_q;
  logic       [  EntryW-1:0] base_bits;
  seq_entry_t                base;
  logic       [    AgeW-1:0] age_read;
  logic                      rec_known_read;
  logic       [    AgeW-1:0] age;
  logic                      rec_known;
  logic                      expired;
  logic                      restart;
  seq_cls_e                  judged_cls;
  logic       [HistIdxW-1:0] judged_shift;
  logic       [HistIdxW-1:0] judged_slot;
  seq_cls_e                  cls;
  logic                      accept;
  logic                      gen_step;
  logic       [    IncW-1:0] inc            [NumCounters];

  logic                      s3_accept_q;
  logic                      s3_write_q;
  logic                      s3_tick_q;

  always_comb begin
    for (int i = 0; i < NumSlices; i++) begin
      for (int b = i * SliceW; b < (i + 1) * SliceW && b < EntryW; b++) begin
        base_bits[b] = (s2_fwd_q[i].stage3 && s3_entry[b]) ||
            (s2_fwd_q[i].write_back && wb_entry_q[b]) || (s2_fwd_q[i].ram && ram_rdata[b]);
      end
    end
    base = seq_entry_t'(base_bits);
  end

  // The flops of a stream take the decision of its frame one cycle later, in
  // stage 3, so a frame of the same stream right behind it takes the age and
  // the recovery flag from stage 3
  always_comb begin
    age_read       = '0;
    rec_known_read = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      age_read       = age_read | (s2_select_q[s] ? age_q[s] : '0);
      rec_known_read = rec_known_read | (s2_select_q[s] && rec_known_q[s]);
    end
    age       = age_read;
    rec_known = rec_known_read;
    if (s2_after_q && s3_accept_q) begin
      age       = AgeW'(s3_tick_q);
      rec_known = 1'b1;
    end else if (s2_after_q && s3_write_q) begin
      rec_known = 1'b0;
    end
    expired = (base.state.timeout != '0) && (age >= base.state.timeout);
    restart = !rec_known || expired;
  end

  sl_seq_judge u_judge (
      .restart_i (restart),
      .hist_len_i(base.state.hist_len),
      .seq_i     (s2_seq_q),
      .latest_i  (base.state.latest),
      .hist_i    (base.state.hist),
      .cls_o     (judged_cls),
      .shift_o   (judged_shift),
      .slot_o    (judged_slot)
  );

  always_comb begin
    cls      = (s2_frame_q && s2_recover_q) ? judged_cls : ClsNone;
    accept   = cls_accepts(cls);
    gen_step = s2_frame_q && s2_gen_q && !(cls inside {ClsDuplicate, ClsRogue});
  end

  // Counter steps. A jump ahead by d skips d - 1 numbers.
  always_comb begin
    inc                  = '{default: '0};
    inc[CntPassed]       = IncW'(accept);
    inc[CntDuplicate]    = IncW'(cls == ClsDuplicate);
    inc[CntOutOfOrder]   = IncW'(cls inside {ClsAhead, ClsLate});
    inc[CntRogue]        = IncW'(cls == ClsRogue);
    inc[CntLost]         = (cls == ClsAhead) ? judged_shift - IncW'(1) : '0;
    inc[CntResets]       = IncW'((cls == ClsReset) && rec_known && expired);
    inc[CntDropRecovery] = IncW'(cls inside {ClsDuplicate, ClsRogue});
  end

  // The number is given for every frame of a generating stream, so that the
  // descriptor's select does not wait for the decision. A discarded frame
  // leaves its number unused.
  assign discard_o   = cls inside {ClsDuplicate, ClsRogue};
  assign gen_valid_o = s2_frame_q && s2_gen_q;
  assign gen_seq_o   = base.state.gen;

  // Entries written since reset. A RAM read of the stream in the same cycle
  // is replaced by the bypass, so setting the flag here is early enough.
  for (genvar s = 0; s < NumStreams; s++) begin : g_entry_known
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        entry_known_q[s] <= 1'b0;
      end else if (s2_select_q[s]) begin
        entry_known_q[s] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 3: apply, count and write
  // ===========================================================================

  logic                         s3_access_q;
  logic        [NumStreams-1:0] s3_select_q;
  seq_acc_e                     s3_reg_q;
  logic        [ CountIdxW-1:0] s3_count_idx_q;
  seq_entry_t                   s3_base_q;
  seq_ctrl_t                    s3_ctrl_q;
  logic        [      SeqW-1:0] s3_seq_q;
  seq_cls_e                     s3_cls_q;
  logic        [  HistIdxW-1:0] s3_shift_q;
  logic        [  HistIdxW-1:0] s3_slot_q;
  logic                         s3_rec_known_q;
  logic                         s3_gen_step_q;
  logic                         s3_take_seq_q;
  seq_state_t                   s3_state;
  logic        [      IncW-1:0] s3_inc_q       [NumCounters];
  seq_counts_t                  s3_sums;

  logic                         wb_valid_q;
  logic        [   StreamW-1:0] wb_stream_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s3_valid_q    <= 1'b0;
      s3_access_q   <= 1'b0;
      s3_select_q   <= '0;
      s3_cls_q      <= ClsNone;
      s3_accept_q   <= 1'b0;
      s3_write_q    <= 1'b0;
      s3_gen_step_q <= 1'b0;
      s3_take_seq_q <= 1'b0;
      s3_tick_q     <= 1'b0;
      wb_valid_q    <= 1'b0;
    end else begin
      s3_valid_q    <= s2_valid_q;
      s3_access_q   <= s2_valid_q && !s2_frame_q;
      s3_select_q   <= s2_select_q;
      s3_cls_q      <= cls;
      s3_accept_q   <= accept;
      s3_write_q    <= s2_write_q;
      s3_gen_step_q <= gen_step;
      s3_take_seq_q <= cls inside {ClsReset, ClsInOrder, ClsAhead};
      s3_tick_q     <= tick;
      wb_valid_q    <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_stream_q    <= s2_stream_q;
      s3_reg_q       <= s2_reg_q;
      s3_count_idx_q <= s2_count_idx_q;
      s3_base_q      <= base;
      s3_ctrl_q      <= s2_ctrl_q;
      s3_seq_q       <= s2_seq_q;
      s3_shift_q     <= judged_shift;
      s3_slot_q      <= judged_slot;
      s3_inc_q       <= inc;
      s3_rec_known_q <= rec_known || accept;
    end
    if (s3_valid_q) begin
      wb_stream_q <= s3_stream_q;
      wb_entry_q  <= s3_entry;
    end
  end

  // The decision of stage 2 is applied here, which keeps the history shift
  // and the adders of the generator and counters off the judge's path
  always_comb begin
    s3_state = s3_base_q.state;
    if (s3_take_seq_q) s3_state.latest = s3_seq_q;
    unique case (s3_cls_q)
      ClsReset: s3_state.hist = MaxHistory'(1);
      ClsInOrder, ClsAhead: begin
        s3_state.hist = (s3_base_q.state.hist << s3_shift_q) | MaxHistory'(1);
      end
      ClsLate:  s3_state.hist = s3_base_q.state.hist | (MaxHistory'(1) << s3_slot_q);
      default:  ;
    endcase
    s3_state.gen = s3_base_q.state.gen + SeqW'(s3_gen_step_q);
    if (s3_write_q) begin
      s3_state.hist_len = s3_ctrl_q.hist_len;
      s3_state.timeout  = s3_ctrl_q.timeout;
    end
  end

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      logic [CountHalfW:0] low_sum;
      low_sum = (CountHalfW + 1)'(s3_base_q.counts[i].low) + (CountHalfW + 1)'(s3_inc_q[i]);
      s3_sums[i].low = low_sum[CountHalfW-1:0];
      s3_sums[i].carry = low_sum[CountHalfW];
      s3_sums[i].high = s3_base_q.counts[i].high + CountHalfW'(s3_base_q.counts[i].carry);
    end
  end

  assign s3_entry.state  = s3_state;
  assign s3_entry.counts = s3_sums;

  sl_ram_1r1w #(
      .Width(EntryW),
      .Depth(NumStreams)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (s3_valid_q),
      .waddr_i(s3_stream_q),
      .wdata_i(s3_entry),
      .re_i   (s1_valid),
      .raddr_i(s1_stream),
      .rdata_o(ram_rdata)
  );

  // Per-stream flops. An accepted frame restarts the age, which has counted
  // the ticks of its own cycle and this one since. A SEQ_CTRL write forgets
  // the history, so the next frame starts a new one.
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic here;
    logic saturated;

    assign here      = s3_select_q[s];
    assign saturated = age_q[s] == '1;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        age_q[s]       <= '0;
        rec_known_q[s] <= 1'b0;
      end else begin
        if (here && s3_accept_q) begin
          age_q[s] <= AgeW'(s3_tick_q) + AgeW'(tick);
        end else if (tick && !saturated) begin
          age_q[s] <= age_q[s] + AgeW'(1);
        end
        if (here && s3_accept_q) begin
          rec_known_q[s] <= 1'b1;
        end else if (here && s3_write_q) begin
          rec_known_q[s] <= 1'b0;
        end
      end
    end
  end

  // Read data of an access. A read changes nothing, so its values are those
  // taken from the bypass.
  always_comb begin
    rd_data = '0;
    unique case (s3_reg_q)
      AccCtrl: begin
        rd_data[CtrlLenLsb+:HistLenW]     = s3_base_q.state.hist_len;
        rd_data[CtrlTimeoutLsb+:TimeoutW] = s3_base_q.state.timeout;
      end
      AccStatus: begin
        rd_data[StatusGenLsb+:SeqW]    = s3_base_q.state.gen;
        rd_data[StatusLatestLsb+:SeqW] = s3_rec_known_q ? s3_base_q.state.latest : '0;
      end
      AccCount: begin
        for (int i = 0; i < NumCounters; i++) begin
          if (s3_count_idx_q == CountIdxW'(i)) rd_data = count_value(s3_base_q.counts[i]);
        end
      end
      default: rd_data = '0;
    endcase
  end

  assign rd_valid = s3_access_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // No stage uses the RAM data of a same-cycle write or of an unwritten entry
  `SL_ASSERT_KNOWN(a_base_known, s2_valid_q ? base : '0, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_write_known, s3_valid_q ? s3_entry : '0, clk_i, rst_n_i)
  `SL_ASSERT(a_select_onehot, $onehot0(s2_select_q) && (s2_valid_q == (s2_select_q != '0)), clk_i,
             rst_n_i)
  `SL_ASSERT(a_fwd_onehot, s2_valid_q |-> $onehot0(s2_fwd_q[0]), clk_i, rst_n_i)
  `SL_ASSERT(a_fwd_stage3,
             s2_valid_q && s2_fwd_q[0].stage3 |-> s3_valid_q && s3_stream_q == s2_stream_q, clk_i,
             rst_n_i)
  `SL_ASSERT(a_fwd_write_back,
             s2_valid_q && s2_fwd_q[0].write_back |-> wb_valid_q && wb_stream_q == s2_stream_q,
             clk_i, rst_n_i)
  `SL_ASSERT(a_hist_len, s2_valid_q |-> base.state.hist_len <= HistLenW'(MaxHistory), clk_i,
             rst_n_i)
  `SL_ASSERT(a_accept_latest,
             s3_valid_q && s3_accept_q |-> s3_entry.state.hist[0] && s3_rec_known_q, clk_i, rst_n_i)
  `SL_ASSERT(a_discard_judged, discard_o |-> s2_frame_q && s2_recover_q && !restart, clk_i, rst_n_i)
  `SL_ASSERT(a_access_slot, acc_taken |-> !s1_frame, clk_i, rst_n_i)

endmodule
