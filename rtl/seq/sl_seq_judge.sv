// =============================================================================
// sl_seq_judge.sv: vector recovery decision of one frame
// =============================================================================

module sl_seq_judge
  import sl_pkg::*;
  import sl_seq_pkg::*;
(
    input  logic                      restart_i,
    input  logic     [  HistLenW-1:0] hist_len_i,
    input  logic     [      SeqW-1:0] seq_i,
    input  logic     [      SeqW-1:0] latest_i,
    input  logic     [MaxHistory-1:0] hist_i,
    output seq_cls_e                  cls_o,
    output logic     [  HistIdxW-1:0] shift_o,
    output logic     [  HistIdxW-1:0] slot_o
);

  logic [    SeqW-1:0] ahead_by;
  logic [    SeqW-1:0] behind_by;
  logic [HistLenW-1:0] length;
  logic                ahead;
  logic                rogue;
  logic                seen;

  // Distance modulo the number space, so a wrap needs no special case. The
  // distance behind is taken unsigned, which keeps -32768 out of range.
  always_comb begin
    ahead_by  = seq_i - latest_i;
    behind_by = latest_i - seq_i;
    length    = (hist_len_i == '0) ? HistLenW'(1) : hist_len_i;
    ahead     = !ahead_by[SeqW-1] && (ahead_by != '0);
    if (ahead) begin
      rogue = (ahead_by[SeqW-1:HistLenW] != '0) || (ahead_by[HistLenW-1:0] >= length);
    end else begin
      rogue = (behind_by[SeqW-1:HistLenW] != '0) || (behind_by[HistLenW-1:0] >= length);
    end
    shift_o = ahead_by[HistIdxW-1:0];
    slot_o  = behind_by[HistIdxW-1:0];
    seen    = hist_i[slot_o];
  end

  always_comb begin
    if (restart_i) cls_o = ClsReset;
    else if (rogue) cls_o = ClsRogue;
    else if (!ahead) cls_o = seen ? ClsDuplicate : ClsLate;
    else if (shift_o == HistIdxW'(1)) cls_o = ClsInOrder;
    else cls_o = ClsAhead;
  end

endmodule
