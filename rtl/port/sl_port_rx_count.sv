// =============================================================================
// sl_port_rx_count.sv: frames lost in the receive crossing
// =============================================================================

module sl_port_rx_count
  import sl_pkg::*;
#(
    parameter int unsigned CountW = 6
) (
    input  logic              clk_i,
    input  logic              rst_n_i,
    input  logic              port_up_i,
    // Cells taken from the receive crossing
    input  logic              pop_i,
    input  logic              pop_preemptable_i,
    input  logic              pop_last_i,
    // Frames whose first cell entered the crossing, counted by the port
    input  logic [CountW-1:0] entered_i,
    output logic              lost_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Frames taken by the buffer
  // ===========================================================================

  // The buffer writer stores a port's cells while its registered copy of the
  // port's state is up and discards them otherwise. Frame starts are tracked
  // per class on the same terms, so every frame counted here is one that the
  // writer ends with a completion of its own.
  logic                  up_q;
  logic [NumClasses-1:0] start_q;
  logic                  taken;

  assign taken = up_q && pop_i && start_q[pop_preemptable_i];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      up_q    <= 1'b0;
      start_q <= '1;
    end else begin
      up_q <= port_up_i;
      if (!up_q) begin
        start_q <= '1;
      end else if (pop_i) begin
        start_q[pop_preemptable_i] <= pop_last_i;
      end
    end
  end

  // ===========================================================================
  // Reference and lost frames
  // ===========================================================================

  // The reference follows the port's count while the port is down, when the
  // port's reset clears that count, and steps with every frame taken while it
  // is up. In the first cycle that the port is seen down the count still
  // holds its value from before the reset, because its synchronizer is deeper
  // than the link's. The frames it shows beyond the reference never reached
  // the writer and are reported one a cycle.
  //
  // The count can trail the reference by a frame that entered the crossing
  // just before the reset, as the two synchronizers resolve apart. Every
  // frame counted after that one entered later still, so a negative
  // difference reports nothing.
  logic [CountW-1:0] ref_q;
  logic [CountW-1:0] ahead;
  logic              went_down;
  logic [CountW-1:0] pending_q;

  assign ahead     = entered_i - ref_q - CountW'(taken);
  assign went_down = up_q && !port_up_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ref_q     <= '0;
      pending_q <= '0;
    end else begin
      if (!up_q && !port_up_i) begin
        ref_q <= entered_i;
      end else begin
        ref_q <= ref_q + CountW'(taken);
      end

      if (went_down && !ahead[CountW-1]) begin
        pending_q <= ahead;
      end else if (pending_q != '0) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  assign lost_o = pending_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The crossing holds at most one frame start per cell, and the port is down
  // for longer than the report takes
  `SL_ASSERT(LostBound, went_down && !ahead[CountW-1] |-> ahead <= CountW'(RxCellFifoDepth + 2),
             clk_i, rst_n_i)
  `SL_ASSERT_NEVER(LostOverlap, went_down && (pending_q != '0), clk_i, rst_n_i)
  `SL_ASSERT(LostWhileDown, lost_o |-> !port_up_i, clk_i, rst_n_i)
  `SL_ASSERT(TakenWhileUp, taken |-> up_q, clk_i, rst_n_i)

endmodule
