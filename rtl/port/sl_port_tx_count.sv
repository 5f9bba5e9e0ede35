// =============================================================================
// sl_port_tx_count.sv: frames sent and lost on one egress port
// =============================================================================

module sl_port_tx_count
  import sl_pkg::*;
#(
    parameter int unsigned SentW = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic                         port_up_i,
    // Cells pushed into the transmit crossings
    input  logic        [NumClasses-1:0] push_i,
    // Only the marks and the length of the first cell are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_tx_cell_t                  cell_i       [NumClasses],
    /* verilator lint_on UNUSEDSIGNAL */
    // Frames sent, counted by the egress MAC
    input  logic        [     SentW-1:0] sent_i       [NumClasses],
    output logic        [   TxSentW-1:0] sent_frames_o,
    output logic        [        LenW:0] sent_bytes_o,
    output logic        [   TxLostW-1:0] lost_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // A stored frame of at least 54 bytes holds two cells, so a crossing holds
  // at most half its depth in whole frames, with one more on the line
  localparam int unsigned InFlightDepth = TxCellFifoDepth;
  localparam int unsigned IdxW = $clog2(InFlightDepth);
  localparam int unsigned CntW = IdxW + 1;

  // ===========================================================================
  // Frames in flight, per class
  // ===========================================================================

  // Every frame whose last cell has entered a transmit crossing waits here with
  // its length until the egress MAC counts it as sent. When the port goes down
  // the frames still waiting are lost, and the reference follows the MAC's
  // count, which the port's reset clears.
  logic [NumClasses-1:0] push_end;
  logic [NumClasses-1:0] sent_pend;
  logic [NumClasses-1:0] pop;
  logic [      LenW-1:0] push_len    [NumClasses];
  logic [      LenW-1:0] open_len_q  [NumClasses];
  logic [      LenW-1:0] len_q       [NumClasses] [InFlightDepth];
  logic [      IdxW-1:0] wr_idx_q    [NumClasses];
  logic [      IdxW-1:0] rd_idx_q    [NumClasses];
  logic [      CntW-1:0] count_q     [NumClasses];
  logic [     SentW-1:0] ref_q       [NumClasses];

  logic [   TxSentW-1:0] sent_frames;
  logic [        LenW:0] sent_bytes;
  logic [   TxLostW-1:0] lost;

  always_comb begin
    sent_frames = '0;
    sent_bytes  = '0;
    lost        = '0;
    for (int c = 0; c < NumClasses; c++) begin
      push_end[c]  = push_i[c] && cell_i[c].last;
      push_len[c]  = cell_i[c].first ? cell_i[c].meta.len : open_len_q[c];
      sent_pend[c] = (sent_i[c] != ref_q[c]);
      pop[c]       = port_up_i && sent_pend[c] && (count_q[c] != '0);
      if (pop[c]) begin
        sent_frames = sent_frames + TxSentW'(1);
        sent_bytes  = sent_bytes + (LenW + 1)'(len_q[c][rd_idx_q[c]]);
      end
      if (!port_up_i) begin
        lost = lost + TxLostW'(count_q[c]) + TxLostW'(push_end[c]);
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        wr_idx_q[c] <= '0;
        rd_idx_q[c] <= '0;
        count_q[c]  <= '0;
        ref_q[c]    <= '0;
      end else if (!port_up_i) begin
        wr_idx_q[c] <= '0;
        rd_idx_q[c] <= '0;
        count_q[c]  <= '0;
        ref_q[c]    <= sent_i[c];
      end else begin
        wr_idx_q[c] <= wr_idx_q[c] + IdxW'(push_end[c]);
        rd_idx_q[c] <= rd_idx_q[c] + IdxW'(pop[c]);
        count_q[c]  <= count_q[c] + CntW'(push_end[c]) - CntW'(pop[c]);
        ref_q[c]    <= ref_q[c] + SentW'(pop[c]);
      end
    end

    // Lengths, not reset
    always_ff @(posedge clk_i) begin
      if (push_i[c] && cell_i[c].first) begin
        open_len_q[c] <= cell_i[c].meta.len;
      end
      if (push_end[c]) begin
        len_q[c][wr_idx_q[c]] <= push_len[c];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sent_frames_o <= '0;
      sent_bytes_o  <= '0;
      lost_o        <= '0;
    end else begin
      sent_frames_o <= sent_frames;
      sent_bytes_o  <= sent_bytes;
      lost_o        <= lost;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    `SL_ASSERT_NEVER(InFlightOverflow,
                     port_up_i && push_end[c] && !pop[c] && (count_q[c] == CntW'(InFlightDepth)),
                     clk_i, rst_n_i)
    `SL_ASSERT_NEVER(SentUnknownFrame, port_up_i && sent_pend[c] && (count_q[c] == '0), clk_i,
                     rst_n_i)
    `SL_ASSERT(SentOneStep, port_up_i && sent_pend[c] |-> (sent_i[c] - ref_q[c]) <= SentW'(2),
               clk_i, rst_n_i)
  end

endmodule
