// =============================================================================
// sl_estop.sv: emergency-stop path through the core
// =============================================================================

`include "sl_assert.svh"

module sl_estop
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic           [NumPorts-1:0] port_up_i,
    input  logic           [NumPorts-1:0] mask_i,
    // Stop words from the ingress crossings
    input  logic           [NumPorts-1:0] in_valid_i,
    input  sl_estop_word_t                in_i       [NumPorts],
    output logic           [NumPorts-1:0] in_ready_o,
    // Stop words toward the egress crossings
    output logic           [NumPorts-1:0] out_valid_o,
    output sl_estop_word_t                out_o      [NumPorts],
    input  logic           [NumPorts-1:0] out_ready_i,
    input  logic           [FifoCntW-1:0] out_free_i [NumPorts],
    // Injected stops
    input  logic                          inj_valid_i,
    input  sl_estop_inj_t                 inj_i,
    output logic                          inj_ready_o,
    // A stop frame ended on an ingress port
    output logic                          rx_event_o,
    input  sl_cfg_req_t                   cfg_req_i,
    output sl_cfg_rsp_t                   cfg_rsp_o
);

  // ===========================================================================
  // Signals
  // ===========================================================================

  // Rings and arrivals, one per source
  sl_estop_word_t                   ring       [      NumSrc] [RingWords];
  logic           [     NumSrc-1:0] write;
  logic           [       PtrW-1:0] wp         [      NumSrc];
  logic           [     NumSrc-1:0] alloc;
  logic           [       PtrW-1:0] alloc_start[      NumSrc];
  logic           [   NumPorts-1:0] alloc_bound[      NumSrc];
  logic           [EntryLocalW-1:0] alloc_slot [      NumSrc];
  logic           [     NumSrc-1:0] alloc_live;
  logic           [   NumPorts-1:0] too_long;
  logic           [   NumPorts-1:0] ended;

  // Egresses
  logic           [   NumPorts-1:0] sel_valid;
  logic           [     EntryW-1:0] sel_entry  [    NumPorts];
  logic           [       PtrW-1:0] sel_start  [    NumPorts];
  logic           [ NumEntries-1:0] reclaim;
  logic           [   NumPorts-1:0] take;
  logic           [   NumPorts-1:0] hold;
  logic           [     EntryW-1:0] hold_entry [    NumPorts];
  logic           [   NumPorts-1:0] first;
  logic           [     EntryW-1:0] first_entry[    NumPorts];
  logic           [   NumPorts-1:0] trunc;
  logic           [   NumPorts-1:0] claim;
  logic           [   NumPorts-1:0] want;
  logic           [       SrcW-1:0] rd_src     [    NumPorts];
  logic           [      RingW-1:0] rd_addr    [    NumPorts];
  logic           [   NumPorts-1:0] rd_end;
  logic           [   NumPorts-1:0] grant;
  logic           [   NumPorts-1:0] word_last;
  logic           [   NumPorts-1:0] issue;
  logic           [   NumPorts-1:0] lane_valid;
  logic           [   NumPorts-1:0] out_valid;

  // Registers
  logic                             inj_enable;
  logic           [           31:0] template   [TemplateRegs];
  logic           [       IncW-1:0] dropped;
  logic           [       IncW-1:0] forwarded;
  logic           [       IncW-1:0] injected;

  // ===========================================================================
  // Ingress buffers
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_writer
    sl_estop_writer u_writer (
        .clk_i     (clk_i),
        .rst_n_i   (rst_n_i),
        .port_up_i (port_up_i[p]),
        .in_valid_i(in_valid_i[p]),
        .in_i      (in_i[p]),
        .in_ready_o(in_ready_o[p]),
        .write_o   (write[p]),
        .wp_o      (wp[p]),
        .start_o   (alloc[p]),
        .too_long_o(too_long[p]),
        .ended_o   (ended[p]),
        .ring_o    (ring[p])
    );

    assign alloc_start[p] = wp[p];
    assign alloc_bound[p] = mask_i & port_up_i & ~(NumPorts'(1) << p);
  end

  // ===========================================================================
  // Injected stops
  // ===========================================================================

  sl_estop_inj u_inj (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .enable_i   (inj_enable),
      .template_i (template),
      .inj_valid_i(inj_valid_i),
      .inj_i      (inj_i),
      .inj_ready_o(inj_ready_o),
      .slot_i     (alloc_slot[GenSrc]),
      .slot_live_i(alloc_live[GenSrc]),
      .alloc_o    (alloc[GenSrc]),
      .start_o    (alloc_start[GenSrc]),
      .ring_o     (ring[GenSrc])
  );

  // The generator's slots are never overwritten by a ring write
  assign write[GenSrc]       = 1'b0;
  assign wp[GenSrc]          = '0;
  assign alloc_bound[GenSrc] = mask_i & port_up_i;

  // ===========================================================================
  // Stop entries
  // ===========================================================================

  sl_estop_entries u_entries (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .port_up_i    (port_up_i),
      .alloc_i      (alloc),
      .alloc_start_i(alloc_start),
      .alloc_bound_i(alloc_bound),
      .alloc_slot_o (alloc_slot),
      .alloc_live_o (alloc_live),
      .write_i      (write),
      .wp_i         (wp),
      .take_i       (take),
      .take_entry_i (sel_entry),
      .hold_i       (hold),
      .hold_entry_i (hold_entry),
      .first_i      (first),
      .first_entry_i(first_entry),
      .sel_valid_o  (sel_valid),
      .sel_entry_o  (sel_entry),
      .sel_start_o  (sel_start),
      .reclaim_o    (reclaim),
      .dropped_o    (dropped),
      .forwarded_o  (forwarded),
      .injected_o   (injected)
  );

  // ===========================================================================
  // Egresses and read lanes
  // ===========================================================================

  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  for (genvar e = 0; e < NumPorts; e++) begin : g_egress
    sl_estop_egress u_egress (
        .clk_i        (clk_i),
        .rst_n_i      (rst_n_i),
        .port_up_i    (port_up_i[e]),
        .sel_valid_i  (sel_valid[e]),
        .sel_entry_i  (sel_entry[e]),
        .sel_start_i  (sel_start[e]),
        .write_i      (write),
        .wp_i         (wp),
        .reclaim_i    (reclaim),
        .out_free_i   (out_free_i[e]),
        .pending_i    (lane_valid[e]),
        .claim_o      (claim[e]),
        .want_o       (want[e]),
        .src_o        (rd_src[e]),
        .addr_o       (rd_addr[e]),
        .end_o        (rd_end[e]),
        .grant_i      (grant[e]),
        .word_last_i  (word_last[e]),
        .issue_o      (issue[e]),
        .take_o       (take[e]),
        .hold_o       (hold[e]),
        .hold_entry_o (hold_entry[e]),
        .first_o      (first[e]),
        .first_entry_o(first_entry[e]),
        .trunc_o      (trunc[e])
    );
  end

  for (genvar l = 0; l < ReadLanes; l++) begin : g_lane
    logic           lane_last;
    sl_estop_word_t lane_word;

    sl_estop_lane u_lane (
        .clk_i      (clk_i),
        .rst_n_i    (rst_n_i),
        .phase_i    (phase_q),
        .ring_i     (ring),
        .claim_i    (claim[2*l+:2]),
        .want_i     (want[2*l+:2]),
        .src_i      (rd_src[2*l:2*l+1]),
        .addr_i     (rd_addr[2*l:2*l+1]),
        .end_i      (rd_end[2*l+:2]),
        .grant_o    (grant[2*l+:2]),
        .word_last_o(lane_last),
        .issue_i    (issue[2*l+:2]),
        .out_valid_o(lane_valid[2*l+:2]),
        .out_o      (lane_word)
    );

    assign word_last[2*l]   = lane_last;
    assign word_last[2*l+1] = lane_last;
    assign out_o[2*l]       = lane_word;
    assign out_o[2*l+1]     = lane_word;
  end

  // A port that went down takes nothing more
  assign out_valid   = lane_valid & port_up_i;
  assign out_valid_o = out_valid;

  // ===========================================================================
  // Counters
  // ===========================================================================

  function automatic logic [IncW-1:0] ones(logic [NumPorts-1:0] bits);
    logic [IncW-1:0] count;
    count = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      count += IncW'(bits[p]);
    end
    return count;
  endfunction

  logic [NumPorts-1:0] bad_end;
  logic [NumPorts-1:0] trunc_q;
  logic [    IncW-1:0] inc_forwarded_q;
  logic [    IncW-1:0] inc_injected_q;
  logic [    IncW-1:0] inc_truncated_q;
  logic [    IncW-1:0] inc_too_long_q;
  logic [    IncW-1:0] inc_bad_end_q;

  always_comb begin
    for (int unsigned e = 0; e < NumPorts; e++) begin
      bad_end[e] = out_valid[e] && out_ready_i[e] && out_o[e].last && out_o[e].bad;
    end
  end

  // Increments are registered, so a counter moves up to three cycles after its
  // event
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inc_forwarded_q <= '0;
      inc_injected_q  <= '0;
      inc_truncated_q <= '0;
      inc_too_long_q  <= '0;
      inc_bad_end_q   <= '0;
      trunc_q         <= '0;
    end else begin
      trunc_q         <= trunc;
      inc_forwarded_q <= forwarded;
      inc_injected_q  <= injected;
      inc_truncated_q <= dropped + ones(trunc_q);
      inc_too_long_q  <= ones(too_long);
      inc_bad_end_q   <= ones(bad_end);
    end
  end

  sl_estop_regs u_regs (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_o      (cfg_rsp_o),
      .inc_forwarded_i(inc_forwarded_q),
      .inc_injected_i (inc_injected_q),
      .inc_truncated_i(inc_truncated_q),
      .inc_too_long_i (inc_too_long_q),
      .inc_bad_end_i  (inc_bad_end_q),
      .inj_enable_o   (inj_enable),
      .template_o     (template)
  );

  // ===========================================================================
  // Received stops
  // ===========================================================================

  // Frames that end on several ports in one cycle leave one pulse each
  logic [EventCntW-1:0] events_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      events_q <= '0;
    end else begin
      events_q <= events_q + EventCntW'(ones(ended)) - EventCntW'(events_q != '0);
    end
  end

  assign rx_event_o = (events_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(OutTaken, (out_valid_o & ~out_ready_i) == '0, clk_i, rst_n_i)
  `SL_ASSERT(EventsBounded, events_q < {EventCntW{1'b1}} - EventCntW'(NumPorts), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(InReadyKnown, in_ready_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(InjReadyKnown, inj_ready_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(EventKnown, rx_event_o, clk_i, rst_n_i)

  if ((NumPorts % 2) != 0) begin : g_lane_check
    $error("read lanes serve egresses in pairs");
  end

endmodule
