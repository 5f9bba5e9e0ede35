// =============================================================================
// sl_cls_arb.sv: header arbitration onto two lookup lanes
// =============================================================================

`include "sl_assert.svh"

module sl_cls_arb
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic        [NumPorts-1:0] port_up_i,
    input  logic        [NumPorts-1:0] hdr_valid_i,
    input  sl_hdr_rec_t                hdr_i         [NumPorts],
    output logic        [NumPorts-1:0] hdr_ready_o,
    input  logic        [NumLanes-1:0] steal_i,
    input  logic        [NumLanes-1:0] release_i,
    input  logic        [   PortW-1:0] release_port_i[NumLanes],
    output logic        [NumLanes-1:0] lane_valid_o,
    output sl_hdr_rec_t                lane_hdr_o    [NumLanes],
    output logic        [   PortW-1:0] lane_port_o   [NumLanes]
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Ports ahead of each port in round-robin order from start
  function automatic logic [NumPorts-1:0][NumPorts-1:0] order_from(logic [PortW-1:0] start);
    logic [NumPorts-1:0][NumPorts-1:0] ahead;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned q = 0; q < NumPorts; q++) begin
        ahead[p][q] = (PortW'(q) - start) < (PortW'(p) - start);
      end
    end
    return ahead;
  endfunction

  // The order depends on registers only, so each grant is a flat AND of the
  // requests ahead of its port rather than a search along them
  function automatic logic [NumPorts-1:0] pick_from(logic [NumPorts-1:0] request,
                                                    logic [NumPorts-1:0][NumPorts-1:0] ahead);
    logic [NumPorts-1:0] pick;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      pick[p] = request[p] && !(|(request & ahead[p]));
    end
    return pick;
  endfunction

  // Grants and releases arrive late in the cycle, so they select between the
  // count stepped up and down rather than feed an adder
  function automatic logic [ResCntW-1:0] step(logic [ResCntW-1:0] count, logic up, logic down);
    if (up && !down) begin
      return count + ResCntW'(1);
    end
    if (down && !up) begin
      return count - ResCntW'(1);
    end
    return count;
  endfunction

  function automatic logic [PortW-1:0] index_of(logic [NumPorts-1:0] onehot);
    logic [PortW-1:0] index;
    index = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (onehot[p]) begin
        index |= PortW'(p);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [ ResCntW-1:0] used_q       [NumLanes];
  logic        [ ResCntW-1:0] used_d       [NumLanes];
  logic        [ ResCntW-1:0] pending_q    [NumPorts] [NumLanes];
  logic        [ ResCntW-1:0] pending_d    [NumPorts] [NumLanes];
  logic        [   PortW-1:0] start_q      [NumLanes];
  logic        [   PortW-1:0] start_d      [NumLanes];
  logic        [NumLanes-1:0] lane_valid_q;
  sl_hdr_rec_t                lane_hdr_q   [NumLanes];
  logic        [   PortW-1:0] lane_port_q  [NumLanes];

  logic        [NumLanes-1:0] lane_open;
  logic        [NumPorts-1:0] eligible     [NumLanes];
  logic        [NumPorts-1:0] grant        [NumLanes];
  logic        [   PortW-1:0] grant_port   [NumLanes];

  // ===========================================================================
  // Grants
  // ===========================================================================

  // A port is kept on one lane while it has results in flight there, so its
  // results leave in frame order even when the two lanes are stalled unevenly.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_open[l] = (used_q[l] < ResCntW'(ResFifoDepth)) && !steal_i[l];
      for (int unsigned p = 0; p < NumPorts; p++) begin
        eligible[l][p] = hdr_valid_i[p] && port_up_i[p] && (pending_q[p][NumLanes-1-l] == '0);
      end
    end

    grant[0] = lane_open[0] ? pick_from(eligible[0], order_from(start_q[0])) : '0;
    grant[1] = lane_open[1] ? pick_from(eligible[1] & ~grant[0], order_from(start_q[1])) : '0;

    for (int unsigned l = 0; l < NumLanes; l++) begin
      grant_port[l] = index_of(grant[l]);
    end
  end

  // Headers of a port that is down are taken and dropped
  assign hdr_ready_o = grant[0] | grant[1] | ~port_up_i;

  // ===========================================================================
  // Credits and round-robin pointers
  // ===========================================================================

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      used_d[l]  = step(used_q[l], |grant[l], release_i[l]);
      start_d[l] = (|grant[l]) ? grant_port[l] + PortW'(1) : start_q[l];
      for (int unsigned p = 0; p < NumPorts; p++) begin
        pending_d[p][l] =
            step(pending_q[p][l], grant[l][p], release_i[l] && (release_port_i[l] == PortW'(p)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      lane_valid_q <= '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        used_q[l]  <= '0;
        start_q[l] <= '0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          pending_q[p][l] <= '0;
        end
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        lane_valid_q[l] <= |grant[l];
        used_q[l]       <= used_d[l];
        start_q[l]      <= start_d[l];
        for (int unsigned p = 0; p < NumPorts; p++) begin
          pending_q[p][l] <= pending_d[p][l];
        end
      end
    end
  end

  // ===========================================================================
  // Lane registers
  // ===========================================================================

  // The header registers load whenever their lane could be granted, which
  // keeps the wide enable off the grant and so off the ready path. Only a
  // granted header is marked valid.
  logic [NumLanes-1:0] lane_load;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_load[l] = lane_open[l] && (|eligible[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lane_load[l]) begin
        lane_hdr_q[l]  <= hdr_i[grant_port[l]];
        lane_port_q[l] <= grant_port[l];
      end
    end
  end

  assign lane_valid_o = lane_valid_q;
  assign lane_hdr_o   = lane_hdr_q;
  assign lane_port_o  = lane_port_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_grant0_onehot, $onehot0(grant[0]), clk_i, rst_n_i)
  `SL_ASSERT(a_grant1_onehot, $onehot0(grant[1]), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_grant_twice, |(grant[0] & grant[1]), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_grant_no_hdr, |((grant[0] | grant[1]) & ~hdr_valid_i), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_grant_down, |((grant[0] | grant[1]) & ~port_up_i), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_grant_stolen, |(grant[0]) && steal_i[0] || |(grant[1]) && steal_i[1], clk_i,
                   rst_n_i)

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_checks
    `SL_ASSERT(a_used_bound, used_q[l] <= ResCntW'(ResFifoDepth), clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_release_empty, release_i[l] && (used_q[l] == '0), clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_release_port, release_i[l] && (pending_q[release_port_i[l]][l] == '0), clk_i,
                     rst_n_i)
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    `SL_ASSERT_NEVER(a_port_two_lanes, (pending_q[p][0] != '0) && (pending_q[p][1] != '0), clk_i,
                     rst_n_i)
  end

endmodule
