// =============================================================================
// sl_estop_egress.sv: copy of stops toward one egress crossing
// =============================================================================

`include "sl_assert.svh"

module sl_estop_egress
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    input  logic                  port_up_i,
    // Oldest stop waiting for this egress
    input  logic                  sel_valid_i,
    input  logic [    EntryW-1:0] sel_entry_i,
    input  logic [      PtrW-1:0] sel_start_i,
    // Rings
    input  logic [    NumSrc-1:0] write_i,
    input  logic [      PtrW-1:0] wp_i         [NumSrc],
    input  logic [NumEntries-1:0] reclaim_i,
    // Egress crossing
    input  logic [  FifoCntW-1:0] out_free_i,
    input  logic                  pending_i,
    // Read lane
    output logic                  claim_o,
    output logic                  want_o,
    output logic [      SrcW-1:0] src_o,
    output logic [     RingW-1:0] addr_o,
    output logic                  end_o,
    input  logic                  grant_i,
    input  logic                  word_last_i,
    output logic                  issue_o,
    // Entry bookkeeping
    output logic                  take_o,
    output logic                  hold_o,
    output logic [    EntryW-1:0] hold_entry_o,
    output logic                  first_o,
    output logic [    EntryW-1:0] first_entry_o,
    output logic                  trunc_o
);

  localparam logic [PtrW-1:0] RingSpan = PtrW'(RingWords);

  typedef enum logic [1:0] {
    EgIdle,
    EgCopy,
    EgEnd
  } eg_state_e;

  // ===========================================================================
  // Current copy
  // ===========================================================================

  eg_state_e              state_q;
  eg_state_e              state_d;
  logic      [EntryW-1:0] entry_q;
  logic      [EntryW-1:0] entry_d;
  logic      [  PtrW-1:0] rp_q;
  logic      [  PtrW-1:0] rp_d;
  logic                   sent_q;
  logic                   sent_d;

  logic                   taking;
  logic                   copying;
  logic      [EntryW-1:0] cur_entry;
  logic      [  SrcW-1:0] cur_src;
  logic      [  PtrW-1:0] cur_rp;
  logic                   cur_sent;
  logic                   from_gen;
  logic      [  PtrW-1:0] src_wp;
  logic                   avail;
  logic                   room;
  logic                   issue;
  logic                   overwrite;
  logic                   reclaim;
  logic                   trunc;

  // An idle egress starts on the selected stop in the same cycle
  assign taking = (state_q == EgIdle) && sel_valid_i;
  assign copying = taking || (state_q == EgCopy);
  assign cur_entry = taking ? sel_entry_i : entry_q;
  assign cur_src = cur_entry[EntryW-1:EntryLocalW];
  assign cur_rp = taking ? sel_start_i : rp_q;
  assign cur_sent = !taking && sent_q;
  assign from_gen = (cur_src == SrcW'(GenSrc));

  // Sources and entries are padded to a power of two, so each read stays in range
  logic [(1<<SrcW)-1:0] write_all;
  logic [PtrW-1:0] wp_all[1<<SrcW];
  logic [(1<<EntryW)-1:0] reclaim_all;

  always_comb begin
    write_all   = (1 << SrcW)'(write_i);
    reclaim_all = (1 << EntryW)'(reclaim_i);
    for (int unsigned s = 0; s < (1 << SrcW); s++) begin
      wp_all[s] = (s < NumSrc) ? wp_i[s] : '0;
    end
  end

  assign src_wp = wp_all[cur_src];

  // Generator slots are whole from the request on
  assign avail = from_gen || (cur_rp != src_wp);

  // The word in the lane register is pushed this cycle but not yet counted in
  // the free slots
  assign room = (out_free_i > FifoCntW'(pending_i));
  assign issue = grant_i && room && port_up_i;

  // ===========================================================================
  // Truncation
  // ===========================================================================

  // A word read in the cycle its slot is overwritten still holds the old data,
  // so only a copy that reads nothing then has fallen a whole ring behind. A
  // copy whose last word is read as its entry is taken back is whole.
  assign overwrite = !from_gen && write_all[cur_src] && (cur_rp == (src_wp ^ RingSpan));
  assign reclaim = reclaim_all[cur_entry];
  assign trunc = port_up_i && copying && ((overwrite && !issue) ||
                                          (reclaim && !(issue && word_last_i)));

  always_comb begin
    state_d = state_q;
    entry_d = entry_q;
    rp_d    = rp_q;
    sent_d  = sent_q;

    if (!port_up_i) begin
      state_d = EgIdle;
    end else if (state_q == EgEnd) begin
      if (issue) begin
        state_d = EgIdle;
      end
    end else if (copying) begin
      entry_d = cur_entry;
      if (trunc) begin
        // A copy that sent nothing is dropped, one that did ends with the bad flag
        state_d = (cur_sent || issue) ? EgEnd : EgIdle;
      end else if (issue && word_last_i) begin
        state_d = EgIdle;
      end else begin
        state_d = EgCopy;
        rp_d    = issue ? cur_rp + PtrW'(1) : cur_rp;
        sent_d  = cur_sent || issue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= EgIdle;
      entry_q <= '0;
      rp_q    <= '0;
      sent_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      entry_q <= entry_d;
      rp_q    <= rp_d;
      sent_q  <= sent_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The lane's slot is claimed by a copy under way whether or not it can read
  // now, so the lane picks an address from state alone
  assign claim_o       = copying || (state_q == EgEnd);
  assign want_o        = (copying && avail) || (state_q == EgEnd);
  assign src_o         = cur_src;
  assign addr_o        = cur_rp[RingW-1:0];
  assign end_o         = (state_q == EgEnd);
  assign issue_o       = issue;
  assign take_o        = taking && port_up_i;
  assign hold_o        = (state_q == EgCopy);
  assign hold_entry_o  = entry_q;
  assign first_o       = copying && issue && !cur_sent;
  assign first_entry_o = cur_entry;
  assign trunc_o       = trunc;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(IssueGranted, issue_o |-> grant_i && want_o, clk_i, rst_n_i)
  `SL_ASSERT(WantClaimed, want_o |-> claim_o, clk_i, rst_n_i)
  `SL_ASSERT(WithinRing, state_q == EgCopy && !from_gen |-> (src_wp - rp_q) <= RingSpan, clk_i,
             rst_n_i)
  `SL_ASSERT(ReadWritten, issue_o && copying && !from_gen |-> cur_rp != src_wp, clk_i, rst_n_i)
  `SL_ASSERT(RoomCounted, issue_o |-> out_free_i != '0, clk_i, rst_n_i)

endmodule
