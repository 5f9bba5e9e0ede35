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
    output logic     [      SeqW-1:0] latest_o,
    output logic     [MaxHistory-1:0] hist_o,
    output logic     [  HistIdxW-1:0] lost_o
);

  logic [    SeqW-1:0] ahead_by;
  logic [    SeqW-1:0] behind_by;
  logic [HistLenW-1:0] length;
  logic                ahead;
  logic                rogue;
  logic [HistIdxW-1:0] shift;
  logic [HistIdxW-1:0] slot;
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
    shift = ahead_by[HistIdxW-1:0];
    slot  = behind_by[HistIdxW-1:0];
    seen  = hist_i[slot];
  end

  always_comb begin
    cls_o    = ClsNone;
    latest_o = latest_i;
    hist_o   = hist_i;
    lost_o   = '0;

    if (restart_i) begin
      cls_o    = ClsReset;
      latest_o = seq_i;
      hist_o   = MaxHistory'(1);
    end else if (rogue) begin
      cls_o = ClsRogue;
    end else if (!ahead) begin
      if (seen) begin
        cls_o = ClsDuplicate;
      end else begin
        cls_o  = ClsLate;
        hist_o = hist_i | (MaxHistory'(1) << slot);
      end
    end else begin
      cls_o    = (shift == HistIdxW'(1)) ? ClsInOrder : ClsAhead;
      latest_o = seq_i;
      hist_o   = (hist_i << shift) | MaxHistory'(1);
      lost_o   = shift - HistIdxW'(1);
    end
  end

endmodule
