// =============================================================================
// sl_wd_due.sv: due set and start-delimiter gating of closes
// =============================================================================

`include "sl_assert.svh"

module sl_wd_due
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    // Engine time, and the same less the close delay a few cycles later
    input  logic [  CloseLoW-1:0] engine_lo_i,
    input  logic [   TimeNsW-1:0] gate_time_i,
    // Ports
    input  logic [  NumPorts-1:0] port_up_i,
    input  logic [ FrameNumW-1:0] sfd_count_i    [NumPorts],
    output logic [  NumPorts-1:0] session_o,
    // Judge requests taken, from the two verdict lanes
    input  logic [           1:0] taken_valid_i,
    input  logic [     PortW-1:0] taken_port_i   [       2],
    input  logic [           1:0] taken_session_i,
    // New entries
    input  logic                  ins_valid_i,
    input  logic [   StreamW-1:0] ins_stream_i,
    input  logic [   TimeNsW-1:0] ins_close_i,
    output logic                  ins_ready_o,
    // Removal of one stream's entry, or of all
    input  logic                  remove_valid_i,
    input  logic [   StreamW-1:0] remove_stream_i,
    input  logic                  clear_all_i,
    // Retirements
    output logic [NumStreams-1:0] retire_o
);

  // ===========================================================================
  // Ports: counts taken, sessions and settling
  // ===========================================================================

  logic [FrameNumW-1:0] sfd_q      [NumPorts];
  logic [FrameNumW-1:0] taken_q    [NumPorts];
  logic [ NumPorts-1:0] session_q;
  logic [ NumPorts-1:0] port_up_q;
  logic [   UpAgeW-1:0] up_age_q   [NumPorts];
  logic [ NumPorts-1:0] port_ready;

  // A request counts only when its port has stayed up since the lane took it.
  // The session of a port changes whenever the port goes down or up.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      session_q <= '0;
      port_up_q <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        sfd_q[p]    <= '0;
        taken_q[p]  <= '0;
        up_age_q[p] <= '0;
      end
    end else begin
      port_up_q <= port_up_i;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        logic [1:0] steps;
        steps = '0;
        for (int unsigned l = 0; l < 2; l++) begin
          if (taken_valid_i[l] && taken_port_i[l] == PortW'(p) &&
              taken_session_i[l] == session_q[p]) begin
            steps = steps + 2'd1;
          end
        end
        sfd_q[p] <= sfd_count_i[p];
        if (!port_up_i[p]) begin
          taken_q[p]  <= '0;
          up_age_q[p] <= '0;
        end else begin
          taken_q[p] <= taken_q[p] + FrameNumW'(steps);
          if (up_age_q[p] != UpAgeW'(UpSettle)) begin
            up_age_q[p] <= up_age_q[p] + UpAgeW'(1);
          end
        end
        if (port_up_q[p] != port_up_i[p]) begin
          session_q[p] <= !session_q[p];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_ready[p] = port_up_i[p] && (up_age_q[p] == UpAgeW'(UpSettle));
    end
  end

  assign session_o = session_q;

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [DueEntries-1:0]               valid_q;
  logic [   StreamW-1:0]               stream_q   [DueEntries];
  logic [  CloseLoW-1:0]               close_q    [DueEntries];
  logic [DueEntries-1:0]               passed_q;
  logic [DueEntries-1:0][NumPorts-1:0] wait_q;
  logic [ FrameNumW-1:0]               count_q    [DueEntries] [NumPorts];

  logic [DueEntries-1:0]               passed_now;
  logic [DueEntries-1:0]               qualify;
  logic [DueEntries-1:0][NumPorts-1:0] reached;
  logic [DueEntries-1:0]               removed;

  // Each entry's close is compared in its low bits. An entry is loaded at most
  // two slots ahead of its close, or already passed, so the difference never
  // wraps before it is taken as passed.
  logic [  CloseLoW-1:0]               gate_lo;

  assign gate_lo = engine_lo_i - CloseLoW'(CloseDelayNs);

  always_comb begin
    for (int unsigned e = 0; e < DueEntries; e++) begin
      logic [CloseLoW-1:0] ahead;
      ahead         = gate_lo - close_q[e];
      passed_now[e] = valid_q[e] && !passed_q[e] && !ahead[CloseLoW-1];
      for (int unsigned p = 0; p < NumPorts; p++) begin
        logic [FrameNumW-1:0] behind;
        behind        = taken_q[p] - count_q[e][p];
        reached[e][p] = !behind[FrameNumW-1];
      end
      qualify[e] = valid_q[e] && passed_q[e] && ((wait_q[e] & ~reached[e]) == '0);
      removed[e] = remove_valid_i && valid_q[e] && (stream_q[e] == remove_stream_i);
    end
  end

  always_comb begin
    retire_o = '0;
    for (int unsigned e = 0; e < DueEntries; e++) begin
      if (qualify[e] && !removed[e]) begin
        retire_o[stream_q[e]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Insertion
  // ===========================================================================

  // One entry a cycle goes into the lowest free place. Its close is compared
  // in full here, so an overdue close is passed from the start.
  logic [DueEntries-1:0] free;
  logic [   DueIdxW-1:0] free_idx;
  logic                  free_found;
  logic                  ins_passed;

  always_comb begin
    logic [DueEntries-1:0] lowest;
    free   = ~valid_q;
    lowest = free << 1;
    for (int unsigned span = 1; span < DueEntries; span = span * 2) begin
      lowest = lowest | (lowest << span);
    end
    lowest = free & ~lowest;
    free_found = |free;
    free_idx = '0;
    for (int unsigned e = 0; e < DueEntries; e++) begin
      if (lowest[e]) begin
        free_idx |= DueIdxW'(e);
      end
    end
  end

  assign ins_ready_o = free_found;
  assign ins_passed  = gate_time_i >= ins_close_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q  <= '0;
      passed_q <= '0;
      wait_q   <= '0;
    end else if (clear_all_i) begin
      valid_q  <= '0;
      passed_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < DueEntries; e++) begin
        if (qualify[e] || removed[e]) begin
          valid_q[e] <= 1'b0;
        end
        if (passed_now[e]) begin
          passed_q[e] <= 1'b1;
          wait_q[e]   <= port_ready;
        end else begin
          wait_q[e] <= wait_q[e] & ~reached[e] & port_up_i;
        end
      end
      if (ins_valid_i && ins_ready_o) begin
        valid_q[free_idx]  <= 1'b1;
        passed_q[free_idx] <= ins_passed;
        wait_q[free_idx]   <= ins_passed ? port_ready : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < DueEntries; e++) begin
      if (passed_now[e]) begin
        count_q[e] <= sfd_q;
      end
    end
    if (ins_valid_i && ins_ready_o) begin
      stream_q[free_idx] <= ins_stream_i;
      close_q[free_idx]  <= ins_close_i[CloseLoW-1:0];
      count_q[free_idx]  <= sfd_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [DueEntries-1:0] ins_twice;

  always_comb begin
    for (int unsigned e = 0; e < DueEntries; e++) begin
      ins_twice[e] = valid_q[e] && !qualify[e] && (stream_q[e] == ins_stream_i);
    end
  end

  `SL_ASSERT_NEVER(a_one_entry_per_stream, ins_valid_i && ins_ready_o && (|ins_twice), clk_i,
                   rst_n_i)

endmodule
