// =============================================================================
// sl_gate_window.sv: current gate entry, look-ahead, hold and fit check
// =============================================================================

`include "sl_assert.svh"

module sl_gate_window
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       run_i,
    input  logic                       enable_keep_i,
    input  logic       [   RemLoW-1:0] now_lo_i,
    input  logic       [   RemHiW-1:0] now_hi_i,
    input  logic       [         31:0] hold_advance_i,
    input  logic       [         31:0] latency_comp_i,
    input  logic       [   CycleW-1:0] oper_cycle_i,
    input  logic                       step_check_i,
    input  logic                       freeze_i,
    input  logic                       jump_i,
    input  logic                       judge_i,
    input  logic                       push_valid_i,
    input  gate_slot_t                 push_i,
    output logic                       space_o,
    output logic                       push_o,
    input  logic                       swap_live_i,
    input  logic                       swap_new_i,
    input  logic                       swap_armed_i,
    input  logic                       swap_force_i,
    input  logic       [     EndW-1:0] swap_time_i,
    input  logic                       bound_i,
    output logic                       cut_o,
    output logic                       commit_o,
    output logic                       commit_half_o,
    output logic                       step_o,
    output logic       [NumQueues-1:0] gates_o,
    output logic                       hold_o,
    output logic       [   EntryW-1:0] index_o,
    input  logic       [     LenW-1:0] head_len_i    [NumQueues],
    input  logic       [NumQueues-1:0] close_known_i,
    input  logic       [NumQueues-1:0] close_never_i,
    input  logic       [   AvailW-1:0] close_avail_i [NumQueues],
    output logic       [NumQueues-1:0] fit_o
);

  localparam int unsigned NumPipes = NumSlots + 1;
  localparam int unsigned SwapPipe = NumSlots;
  localparam int unsigned DiffW = RemLoW + 1;
  localparam int unsigned PosW = $clog2(NumSlots + 1);

  localparam logic signed [RemW-1:0] RemMax = {1'b0, {(RemW - 1) {1'b1}}};

  // An idle window holds one entry with every gate open and no end
  localparam gate_slot_t IdleSlot = '{
      end_ns: '0,
      gates: '1,
      hold: 1'b0,
      index: '0,
      half: 1'b0,
      first: 1'b0,
      endless: 1'b1
  };

  // Stage results of one slot's time arithmetic
  typedef struct packed {
    logic               valid_a;
    logic [DiffW-1:0]   diff_lo;
    logic               valid_b;
    logic [RemW-1:0]    rem;
    logic               valid_c;
    logic               ended;
    logic               in_advance;
    logic               cut;
    logic               ahead;
    logic               behind;
    logic [AvailW-1:0]  avail;
    logic               valid_d;
    logic [Avail5W-1:0] avail5;
  } pipe_t;

  // ===========================================================================
  // Slots
  // ===========================================================================

  gate_slot_t                slot_q   [NumSlots];
  gate_slot_t                slot_d   [NumSlots];
  logic       [NumSlots-1:0] used_q;
  logic       [NumSlots-1:0] used_d;
  pipe_t                     pipe_q   [NumPipes];
  pipe_t                     pipe_next[NumPipes];
  pipe_t                     pipe_d   [NumSlots];

  // ===========================================================================
  // Time left to each slot's end
  // ===========================================================================

  // Stage A takes the low bits, stage B the high bits, stage C compares,
  // stage D scales. A slot's results move with the slot.
  logic       [    EndW-1:0] pipe_end [NumPipes];
  logic                      pipe_inf [NumPipes];
  logic                      pipe_live[NumPipes];

  for (genvar k = 0; k < NumPipes; k++) begin : g_pipe_in
    if (k < NumSlots) begin : g_slot
      assign pipe_end[k]  = slot_q[k].end_ns;
      assign pipe_inf[k]  = slot_q[k].endless;
      assign pipe_live[k] = used_q[k];
    end else begin : g_swap
      // The change time, or while it is computed the earliest it can be. A
      // new time starts the stages afresh.
      assign pipe_end[k]  = swap_time_i;
      assign pipe_inf[k]  = 1'b0;
      assign pipe_live[k] = swap_live_i && !swap_new_i;
    end
  end

  // The difference is split after SplitW bits. The upper part is taken with
  // and without the borrow of the lower part in parallel, so that no carry
  // chain runs the full width ahead of the clamp.
  localparam int unsigned SplitW = 16;
  localparam int unsigned UpW = RemW + 1 - SplitW;

  function automatic logic [AvailW-1:0] clamp_avail(logic signed [RemW-1:0] rem,
                                                    logic [31:0] latency);
    logic [SplitW:0] low;
    logic [ UpW-1:0] up_rem;
    logic [ UpW-1:0] up_latency;
    logic [ UpW-1:0] up_plain;
    logic [ UpW-1:0] up_borrow;
    logic            neg;
    logic            over;
    low        = {1'b0, rem[SplitW-1:0]} - {1'b0, latency[SplitW-1:0]};
    up_rem     = {rem[RemW-1], rem[RemW-1:SplitW]};
    up_latency = UpW'(latency[31:SplitW]);
    up_plain   = up_rem - up_latency;
    up_borrow  = up_rem - up_latency - UpW'(1);
    if (low[SplitW]) begin
      neg  = up_borrow[UpW-1];
      over = |up_borrow[UpW-2:0];
    end else begin
      neg  = up_plain[UpW-1];
      over = |up_plain[UpW-2:0];
    end
    if (neg) begin
      return '0;
    end else if (over || |low[SplitW-1:AvailW]) begin
      return '1;
    end
    return low[AvailW-1:0];
  endfunction

  // Carry out of a + b + carry_in, as a prefix tree. The compares of stage C
  // feed the registered search and step terms, so they are built this way
  // rather than as the ripple chain that synthesis makes of a plain compare.
  function automatic logic carry_out(logic [RemW-1:0] a, logic [RemW-1:0] b, logic carry_in);
    logic [RemW-1:0] gen;
    logic [RemW-1:0] prop;
    gen    = a & b;
    prop   = a | b;
    gen[0] = gen[0] || (prop[0] && carry_in);
    for (int unsigned span = 1; span < RemW; span = span * 2) begin
      for (int unsigned i = RemW - 1; i >= span; i--) begin
        gen[i]  = gen[i] || (prop[i] && gen[i-span]);
        prop[i] = prop[i] && prop[i-span];
      end
    end
    return gen[RemW-1];
  endfunction

  // a - b - borrow_in on RemLoW bits with the borrow out on top, as a prefix
  // tree. The change time reaches stage A late, through the engine's select,
  // so neither stage A nor stage B waits on a ripple chain behind it.
  function automatic logic [RemLoW:0] low_diff(logic [RemLoW-1:0] a, logic [RemLoW-1:0] b,
                                               logic borrow_in);
    logic [RemLoW-1:0] half;
    logic [RemLoW-1:0] gen;
    logic [RemLoW-1:0] prop;
    half   = a ^ ~b;
    gen    = a & ~b;
    prop   = a | ~b;
    gen[0] = gen[0] || (prop[0] && !borrow_in);
    for (int unsigned span = 1; span < RemLoW; span = span * 2) begin
      for (int unsigned i = RemLoW - 1; i >= span; i--) begin
        gen[i]  = gen[i] || (prop[i] && gen[i-span]);
        prop[i] = prop[i] && prop[i-span];
      end
    end
    return {!gen[RemLoW-1], half ^ {gen[RemLoW-2:0], !borrow_in}};
  endfunction

  // Signed a >= b, as the carry of a - b with both sign bits flipped
  function automatic logic at_least(logic [RemW-1:0] a, logic [RemW-1:0] b);
    localparam logic [RemW-1:0] Sign = {1'b1, {(RemW - 1) {1'b0}}};
    return carry_out(a ^ Sign, ~(b ^ Sign), 1'b1);
  endfunction

  for (genvar k = 0; k < NumPipes; k++) begin : g_pipe
    logic [RemHiW-1:0] diff_hi;

    assign diff_hi = RemHiW'(low_diff(
        RemLoW'(pipe_end[k][RemW-1:RemLoW]), RemLoW'(now_hi_i), pipe_q[k].diff_lo[RemLoW]
    ));

    always_comb begin
      pipe_next[k] = pipe_q[k];

      // Stage A
      pipe_next[k].valid_a = pipe_live[k];
      pipe_next[k].diff_lo = low_diff(pipe_end[k][RemLoW-1:0], now_lo_i, 1'b0);

      // Stage B
      pipe_next[k].valid_b = pipe_live[k] && pipe_q[k].valid_a;
      pipe_next[k].rem = pipe_inf[k] ? RemMax : {diff_hi, pipe_q[k].diff_lo[RemLoW-1:0]};

      // Stage C. A cut slot takes the change's results, and its step flags are
      // not looked at before the change commits and the next entry brings
      // its own, so the change's pipeline has none.
      pipe_next[k].valid_c = pipe_live[k] && pipe_q[k].valid_b;
      pipe_next[k].ended = signed'(pipe_q[k].rem) <= 0;
      pipe_next[k].in_advance = signed'(pipe_q[k].rem) <= signed'(RemW'(hold_advance_i));
      pipe_next[k].cut = at_least(pipe_q[k].rem, pipe_q[SwapPipe].rem);

      // Behind is the sign of rem + cycle, which cannot overflow one more bit
      if (k < NumSlots) begin
        pipe_next[k].ahead = !at_least(RemW'(oper_cycle_i), pipe_q[k].rem);
        pipe_next[k].behind = pipe_q[k].rem[RemW-1] ^
            carry_out(pipe_q[k].rem, RemW'(oper_cycle_i), 1'b0);
      end else begin
        pipe_next[k].ahead  = 1'b0;
        pipe_next[k].behind = 1'b0;
      end
      pipe_next[k].avail   = clamp_avail(pipe_q[k].rem, latency_comp_i);

      // Stage D
      pipe_next[k].valid_d = pipe_live[k] && pipe_q[k].valid_c;
      pipe_next[k].avail5  = {pipe_q[k].avail, 2'b00} + Avail5W'(pipe_q[k].avail);
    end
  end

  // ===========================================================================
  // Advance and cut
  // ===========================================================================

  // The slot update is decided from registered terms: the slots in use, the
  // slot that the cut search finds, and whether the current entry has ended
  // or stepped. Each term is formed a cycle ahead from the source that its
  // slot takes, so the search and the advance start from registers. Copies
  // of the terms each decide the selects of one share of the slot words, so
  // that no select net drives the whole window.
  localparam int unsigned NumCopies = 8;
  localparam int unsigned WordW = $bits(gate_slot_t) + $bits(pipe_t);

  typedef struct packed {
    logic used;
    logic hit;
    logic stop;
    logic ended;
    logic stepped;
  } slot_ctl_t;

  typedef struct packed {
    logic [NumSlots-1:0] used;
    logic [NumSlots-1:0] first;
    logic                ended;
    logic                stepped;
  } window_ctl_t;

  typedef struct packed {
    logic cut_on;
    logic forced;
    logic check;
    logic frozen;
    logic push;
  } window_in_t;

  typedef struct packed {
    logic                cut;
    logic [PosW-1:0]     cut_pos;
    logic                step;
    logic                still;
    logic                advance;
    logic                push;
    logic [NumSlots-1:0] take_swap;
    logic [NumSlots-1:0] take_own;
    logic [NumSlots-1:0] take_next;
    logic [NumSlots-1:0] take_push;
    logic [NumSlots-1:0] slot_live;
  } window_sel_t;

  typedef struct packed {
    gate_slot_t slot;
    pipe_t      pipe;
  } slot_word_t;

  localparam window_ctl_t CtlIdle = '{
      used: NumSlots'(1),
      first: '0,
      ended: 1'b0,
      stepped: 1'b0
  };

  // A slot that is in use but not settled stops the search for the cut
  function automatic slot_ctl_t slot_terms(logic used, logic valid, logic cut_at_end, logic ended,
                                           logic off, logic endless);
    slot_ctl_t terms;
    terms.used    = used;
    terms.hit     = used && valid && cut_at_end;
    terms.stop    = used && !valid;
    terms.ended   = used && valid && ended;
    terms.stepped = used && !endless && valid && off;
    return terms;
  endfunction

  // The first slot that ends at or after the change time is cut there. Slots
  // are looked at in order, and a slot whose arithmetic has not settled stops
  // the search.
  function automatic logic [NumSlots-1:0] first_cut(logic [NumSlots-1:0] hit,
                                                    logic [NumSlots-1:0] stop);
    logic                ready_to_cut;
    logic                cut_found;
    logic [NumSlots-1:0] first;
    ready_to_cut = 1'b1;
    cut_found    = 1'b0;
    first        = '0;
    for (int j = 0; j < NumSlots; j++) begin
      if (ready_to_cut && !cut_found) begin
        if (hit[j]) begin
          cut_found = 1'b1;
          first[j]  = 1'b1;
        end else if (stop[j]) begin
          ready_to_cut = 1'b0;
        end
      end
    end
    return first;
  endfunction

  // A slot cut while it ends takes the change at once, so the slot behind it
  // is not taken.
  //
  // A time step shows as a current entry that ended more than a cycle ago or
  // ends more than a cycle from now. It is seen in the same stage as the end
  // of the entry, so the entry is held from that cycle on, and then through
  // the restart.
  function automatic window_sel_t decide(window_ctl_t ctl, window_in_t cond, logic run);
    window_sel_t                sel;
    logic        [NumSlots-1:0] found;
    logic                       cut_found;
    logic                       earlier;
    logic        [    PosW-1:0] cut_pos;
    logic        [NumSlots-1:0] cut_at;
    logic        [NumSlots-1:0] cut_past;
    logic        [    PosW-1:0] count;
    logic        [  NumSlots:0] fill_at;

    found = ctl.first;
    if (cond.forced) begin
      found = NumSlots'(ctl.used[0]);
    end
    cut_found = |found;
    cut_pos   = '0;
    for (int j = 0; j < NumSlots; j++) begin
      if (found[j]) begin
        cut_pos = PosW'(j);
      end
    end

    sel.cut     = cond.cut_on && cut_found;
    sel.cut_pos = cut_pos;
    earlier     = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      cut_at[i]   = sel.cut && found[i];
      cut_past[i] = sel.cut && earlier;
      earlier     = earlier || found[i];
    end

    sel.step    = cond.check && ctl.stepped;
    sel.still   = sel.step || cond.frozen;
    sel.advance = run && !cut_at[0] && !sel.still && ctl.used[1] && ctl.ended;

    count = '0;
    for (int j = 0; j < NumSlots; j++) begin
      count = count + PosW'(ctl.used[j]);
    end
    sel.push = cond.push && !sel.cut;
    for (int i = 0; i <= NumSlots; i++) begin
      fill_at[i] = sel.push && (count == PosW'(i));
    end

    // Each slot takes one of its sources: shift on advance, rewrite the slot
    // that a cut falls in, then add the pushed entry behind the others
    for (int j = 0; j < NumSlots; j++) begin
      logic stay_keep;
      logic next_swap;
      logic next_keep;
      logic next_used;
      stay_keep = !cut_at[j] && !cut_past[j] && !fill_at[j];
      if (j + 1 < NumSlots) begin
        next_swap = cut_at[j+1];
        next_keep = !cut_at[j+1] && !cut_past[j+1] && !fill_at[j+1];
        next_used = ctl.used[j+1] && !cut_past[j+1];
      end else begin
        next_swap = 1'b0;
        next_keep = 1'b0;
        next_used = 1'b0;
      end
      sel.take_swap[j] = sel.advance ? next_swap : cut_at[j];
      sel.take_own[j]  = !sel.advance && stay_keep;
      sel.take_next[j] = sel.advance && next_keep;
      sel.take_push[j] = sel.advance ? fill_at[j+1] : fill_at[j];
      sel.slot_live[j] = sel.advance ? next_used : ctl.used[j] && !cut_past[j];
    end
    return sel;
  endfunction

  // Selects of one share of the slot words
  typedef struct packed {
    logic                advance;
    logic [NumSlots-1:0] take_swap;
    logic [NumSlots-1:0] take_own;
    logic [NumSlots-2:0] take_next;
    logic [NumSlots-1:0] take_push;
  } word_sel_t;

  // Copy 0 decides the outputs, the slots in use and the terms themselves,
  // and each further copy the selects of one share of the slot words. The
  // copies and their selects are kept apart in synthesis, which would
  // otherwise join the equal registers or their logic and drive every
  // share from one net. Their gates are formed again back to the kept
  // inputs and terms.
  (* dont_touch = "true" *)window_ctl_t ctl_q   [NumCopies+1];
  (* dont_touch = "true" *)word_sel_t   word_sel[  NumCopies];
  (* keep *)window_ctl_t ctl_d;
  (* keep *)window_in_t  win_on;

  window_in_t  win_in;
  window_sel_t sel;
  slot_word_t  word_d  [   NumSlots];
  slot_word_t  cand    [  NumCopies] [NumSlots];

  // The stages of a new change time are not valid before they settle, and
  // the first cycle with it still holds the last time's
  assign win_in = '{
          cut_on: run_i && swap_armed_i && !swap_new_i && pipe_q[SwapPipe].valid_d,
          forced: swap_force_i,
          check: run_i && step_check_i,
          frozen: freeze_i || jump_i,
          push: run_i && push_valid_i
      };

  // The slot words load only while the engine runs, so their selects take
  // it as running
  assign win_on = '{
          cut_on: swap_armed_i && !swap_new_i && pipe_q[SwapPipe].valid_d,
          forced: swap_force_i,
          check: step_check_i,
          frozen: freeze_i || jump_i,
          push: push_valid_i
      };

  assign sel = decide(ctl_q[0], win_in, run_i);

  for (genvar r = 0; r < NumCopies; r++) begin : g_copy
    // A copy reads only the selects of the slot words
    /* verilator lint_off UNUSEDSIGNAL */
    window_sel_t copy_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    assign copy_sel = decide(ctl_q[r+1], win_on, 1'b1);
    assign word_sel[r] = '{
            advance: copy_sel.advance,
            take_swap: copy_sel.take_swap,
            take_own: copy_sel.take_own,
            take_next: copy_sel.take_next[NumSlots-2:0],
            take_push: copy_sel.take_push
        };

    always_comb begin
      for (int j = 0; j < NumSlots; j++) begin
        gate_slot_t source_slot;
        pipe_t      next_pipe;
        if (j + 1 < NumSlots) begin
          source_slot = word_sel[r].advance ? slot_q[j+1] : slot_q[j];
          next_pipe   = {$bits(pipe_t) {word_sel[r].take_next[j]}} & pipe_next[j+1];
        end else begin
          source_slot = slot_q[j];
          next_pipe   = '0;
        end

        cand[r][j].slot = source_slot;
        if (word_sel[r].take_swap[j]) begin
          cand[r][j].slot.end_ns  = swap_time_i;
          cand[r][j].slot.endless = 1'b0;
        end
        if (word_sel[r].take_push[j]) begin
          cand[r][j].slot = push_i;
        end

        cand[r][j].pipe = ({$bits(pipe_t) {word_sel[r].take_own[j]}} & pipe_next[j]) | next_pipe |
            ({$bits(pipe_t) {word_sel[r].take_swap[j]}} & pipe_next[SwapPipe]);
      end
    end
  end

  // Bit b of a slot word is updated by copy b * NumCopies / WordW
  for (genvar j = 0; j < NumSlots; j++) begin : g_word
    for (genvar b = 0; b < WordW; b++) begin : g_bit
      assign word_d[j][b] = cand[b*NumCopies/WordW][j][b];
    end
    assign slot_d[j] = word_d[j].slot;
    assign pipe_d[j] = word_d[j].pipe;
    assign used_d[j] = sel.take_push[j] || sel.slot_live[j];
  end

  // Terms of each slot's next source
  always_comb begin
    slot_ctl_t                own        [NumSlots];
    slot_ctl_t                swap;
    slot_ctl_t                push_terms;
    slot_ctl_t                terms;
    logic      [NumSlots-1:0] hit;
    logic      [NumSlots-1:0] stop;
    for (int j = 0; j < NumSlots; j++) begin
      own[j] = slot_terms(
        used_q[j],
        pipe_next[j].valid_c,
        pipe_next[j].cut,
        pipe_next[j].ended,
        pipe_next[j].ahead || pipe_next[j].behind,
        slot_q[j].endless
      );
    end
    swap = slot_terms(
      1'b1,
      pipe_next[SwapPipe].valid_c,
      pipe_next[SwapPipe].cut,
      pipe_next[SwapPipe].ended,
      1'b0,
      1'b0
    );
    push_terms = slot_terms(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);

    ctl_d = '0;
    for (int j = 0; j < NumSlots; j++) begin
      terms = ({$bits(slot_ctl_t) {sel.take_own[j]}} & own[j]) |
          ({$bits(slot_ctl_t) {sel.take_swap[j]}} & swap) |
          ({$bits(slot_ctl_t) {sel.take_push[j]}} & push_terms);
      if (j + 1 < NumSlots) begin
        terms = terms | ({$bits(slot_ctl_t) {sel.take_next[j]}} & own[j+1]);
      end
      ctl_d.used[j] = used_d[j];
      hit[j]        = terms.hit;
      stop[j]       = terms.stop;
      if (j == 0) begin
        ctl_d.ended   = terms.ended;
        ctl_d.stepped = terms.stepped;
      end
    end
    ctl_d.first = first_cut(hit, stop);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      used_q <= 3'b001;
      for (int j = 0; j < NumSlots; j++) begin
        slot_q[j] <= IdleSlot;
        pipe_q[j] <= '0;
      end
      pipe_q[SwapPipe] <= '0;
      for (int r = 0; r <= NumCopies; r++) begin
        ctl_q[r] <= CtlIdle;
      end
    end else if (!run_i) begin
      used_q <= 3'b001;
      for (int j = 0; j < NumSlots; j++) begin
        slot_q[j] <= IdleSlot;
        pipe_q[j] <= '0;
      end
      pipe_q[SwapPipe] <= '0;
      for (int r = 0; r <= NumCopies; r++) begin
        ctl_q[r] <= CtlIdle;
      end
    end else begin
      used_q <= used_d;
      for (int j = 0; j < NumSlots; j++) begin
        slot_q[j] <= slot_d[j];
        pipe_q[j] <= pipe_d[j];
      end
      pipe_q[SwapPipe] <= pipe_next[SwapPipe];
      for (int r = 0; r <= NumCopies; r++) begin
        ctl_q[r] <= ctl_d;
      end
    end
  end

  logic            cut;
  logic [PosW-1:0] cut_pos;
  logic            step;
  logic            still;
  logic            advance;
  logic            push;
  logic [PosW-1:0] count;

  assign cut     = sel.cut;
  assign cut_pos = sel.cut_pos;
  assign step    = sel.step;
  assign still   = sel.still;
  assign advance = sel.advance;
  assign push    = sel.push;

  always_comb begin
    count = '0;
    for (int j = 0; j < NumSlots; j++) begin
      count = count + PosW'(used_q[j]);
    end
  end

  assign space_o = (count < PosW'(NumSlots));
  assign push_o = push;

  assign cut_o = cut;
  assign commit_o = advance && slot_q[1].first;
  assign commit_half_o = slot_q[1].half;

  assign step_o = step;

  // ===========================================================================
  // Gates and hold
  // ===========================================================================

  // Hold is asserted for an entry with its hold bit, and HOLD_ADVANCE ahead of
  // the next entry when that one has it. It follows the slots as they will
  // stand after this cycle's advance, so it changes with the gates.
  //
  // After a short entry the walker can fall behind, and the next entry may
  // not be in the window yet. Hold then keeps its value until that entry
  // arrives, because dropping it would open a gap the schedule never has.
  // Hold also keeps its value while the entry is held for a time step.
  //
  // Hold crosses into the port from this flop. It takes the enable as it
  // stands after this cycle's register write, so that clearing the enable
  // drops hold on the same edge.
  logic hold_q;
  logic hold_d;

  always_comb begin
    int unsigned now_slot;
    logic        next_known;
    now_slot   = advance ? 1 : 0;
    next_known = used_q[now_slot+1] && !(cut && cut_pos <= PosW'(now_slot));
    hold_d     = hold_q;
    if (!still) begin
      if (slot_q[now_slot].hold) begin
        hold_d = 1'b1;
      end else if (pipe_q[now_slot].valid_c && !pipe_q[now_slot].in_advance) begin
        hold_d = 1'b0;
      end else if (pipe_q[now_slot].valid_c && next_known) begin
        hold_d = slot_q[now_slot+1].hold;
      end
    end
    if (!run_i || !enable_keep_i) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign gates_o = run_i ? slot_q[0].gates : '1;
  assign hold_o  = hold_q;
  assign index_o = run_i ? slot_q[0].index : '0;

  // ===========================================================================
  // Fit before the gate closes
  // ===========================================================================

  // A queue's gate closes at the first slot that shuts it. When every slot
  // keeps it open, the close beyond the window is taken, and until that is
  // known, the end of the last slot that has settled. A pending change
  // closes every gate at the change time at the latest. No frame fits while
  // the time steps.
  localparam logic [Avail5W-1:0] RoomMax = '1;

  logic [ NumSlots-1:0] settled;
  logic                 judge;
  logic                 bound_ok_pre;
  logic [NumQueues-1:0] fit_q;

  for (genvar j = 0; j < NumSlots; j++) begin : g_settled
    assign settled[j] = used_q[j] && pipe_q[j].valid_d;
  end

  assign judge = judge_i && !step;

  // The earliest change time and the change time are both bounds, so a new
  // change time may replace the earliest one stage by stage. Only the first
  // time of a change must settle before it is used.
  logic bound_ready_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bound_ready_q <= 1'b0;
    end else begin
      bound_ready_q <= bound_i && (bound_ready_q || pipe_q[SwapPipe].valid_d);
    end
  end

  assign bound_ok_pre = !bound_i || bound_ready_q || pipe_q[SwapPipe].valid_d;

  for (genvar q = 0; q < NumQueues; q++) begin : g_fit
    logic [ Need4W-1:0] need4;
    logic [Avail5W-1:0] room;
    logic [Avail5W-1:0] close_room5;
    logic               room_ok;
    logic               bound_ok;
    logic               fit_d;

    assign need4 = need4_of(head_len_i[q]);
    assign close_room5 = {close_avail_i[q], 2'b00} + Avail5W'(close_avail_i[q]);

    // A slot whose stages have not settled yet is passed over, so that the
    // room is taken from an earlier end of the open row
    always_comb begin
      room_ok = settled[0];
      if (used_q[1] && !slot_q[1].gates[q]) begin
        room = pipe_q[0].avail5;
      end else if (used_q[2] && !slot_q[2].gates[q]) begin
        room = settled[1] ? pipe_q[1].avail5 : pipe_q[0].avail5;
      end else if (close_known_i[q]) begin
        room    = close_never_i[q] ? RoomMax : close_room5;
        room_ok = 1'b1;
      end else if (settled[2]) begin
        room = pipe_q[2].avail5;
      end else if (settled[1]) begin
        room = pipe_q[1].avail5;
      end else begin
        room = pipe_q[0].avail5;
      end
    end

    assign bound_ok = bound_ok_pre && (!bound_i || (Avail5W'(need4) <= pipe_q[SwapPipe].avail5));

    // An entry without an end never closes its gates
    assign fit_d = slot_q[0].gates[q] && judge && bound_ok
                   && (slot_q[0].endless || (room_ok && (Avail5W'(need4) <= room)));

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        fit_q[q] <= 1'b0;
      end else begin
        fit_q[q] <= fit_d;
      end
    end
  end

  // A disabled engine has no schedule, so no gate ever closes
  assign fit_o = fit_q | {NumQueues{!run_i}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every copy of the terms matches the slots as they stand
  window_ctl_t ctl_now;

  always_comb begin
    slot_ctl_t                terms;
    logic      [NumSlots-1:0] hit;
    logic      [NumSlots-1:0] stop;
    ctl_now = '0;
    for (int j = 0; j < NumSlots; j++) begin
      terms = slot_terms(
        used_q[j],
        pipe_q[j].valid_c,
        pipe_q[j].cut,
        pipe_q[j].ended,
        pipe_q[j].ahead || pipe_q[j].behind,
        slot_q[j].endless
      );
      ctl_now.used[j] = terms.used;
      hit[j] = terms.hit;
      stop[j] = terms.stop;
      if (j == 0) begin
        ctl_now.ended   = terms.ended;
        ctl_now.stepped = terms.stepped;
      end
    end
    ctl_now.first = first_cut(hit, stop);
  end

  for (genvar r = 0; r <= NumCopies; r++) begin : g_ctl_check
    `SL_ASSERT(a_ctl_copy, ctl_q[r] == ctl_now, clk_i, rst_n_i)
  end

  // Slots are filled from the front
  `SL_ASSERT(a_slots_packed, used_q inside {3'b000, 3'b001, 3'b011, 3'b111}, clk_i, rst_n_i)
  `SL_ASSERT(a_current_slot, run_i |-> used_q[0], clk_i, rst_n_i)
  `SL_ASSERT(a_push_room, push |-> count < PosW'(NumSlots) || advance, clk_i, rst_n_i)
  `SL_ASSERT(a_one_endless, used_q[1] |-> !slot_q[1].endless, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_gates_known, {gates_o, hold_o}, clk_i, rst_n_i)
  `SL_ASSERT(a_no_hold_disabled, !run_i |-> !hold_o, clk_i, rst_n_i)
  `SL_ASSERT(a_held_on_step, still && enable_keep_i |=> $stable(gates_o) && $stable(hold_o), clk_i,
             rst_n_i)
  `SL_ASSERT_KNOWN(a_fit_known, fit_o, clk_i, rst_n_i)
`endif

endmodule
