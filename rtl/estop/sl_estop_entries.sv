// =============================================================================
// sl_estop_entries.sv: stop entries, arrival order and egress selection
// =============================================================================

`include "sl_assert.svh"

module sl_estop_entries
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    input  logic [   NumPorts-1:0] port_up_i,
    // Stop arrivals, at most one per source and cycle
    input  logic [     NumSrc-1:0] alloc_i,
    input  logic [       PtrW-1:0] alloc_start_i[  NumSrc],
    input  logic [   NumPorts-1:0] alloc_bound_i[  NumSrc],
    output logic [EntryLocalW-1:0] alloc_slot_o [  NumSrc],
    output logic [     NumSrc-1:0] alloc_live_o,
    // Ring writes
    input  logic [     NumSrc-1:0] write_i,
    input  logic [       PtrW-1:0] wp_i         [  NumSrc],
    // Egresses
    input  logic [   NumPorts-1:0] take_i,
    input  logic [     EntryW-1:0] take_entry_i [NumPorts],
    input  logic [   NumPorts-1:0] hold_i,
    input  logic [     EntryW-1:0] hold_entry_i [NumPorts],
    input  logic [   NumPorts-1:0] first_i,
    input  logic [     EntryW-1:0] first_entry_i[NumPorts],
    output logic [   NumPorts-1:0] sel_valid_o,
    output logic [     EntryW-1:0] sel_entry_o  [NumPorts],
    output logic [       PtrW-1:0] sel_start_o  [NumPorts],
    output logic [ NumEntries-1:0] reclaim_o,
    // Counter increments
    output logic [       IncW-1:0] dropped_o,
    output logic [       IncW-1:0] forwarded_o,
    output logic [       IncW-1:0] injected_o
);

  localparam int unsigned NumPairs = NumEntries * (NumEntries - 1) / 2;
  localparam logic [PtrW-1:0] RingSpan = PtrW'(RingWords);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Bit of the upper triangle that holds the order of entries a < b
  function automatic int unsigned pair(int unsigned a, int unsigned b);
    return a * NumEntries - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  function automatic int unsigned src_of(int unsigned entry);
    return entry / EntriesPerSrc;
  endfunction

  function automatic logic [EntryLocalW-1:0] slot_of(logic [EntriesPerSrc-1:0] onehot);
    logic [EntryLocalW-1:0] slot;
    slot = '0;
    for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
      if (onehot[k]) begin
        slot |= EntryLocalW'(k);
      end
    end
    return slot;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic [  NumPorts-1:0] wait_q    [NumEntries];
  logic [      PtrW-1:0] start_q   [NumEntries];
  logic [NumEntries-1:0] sent_q;
  logic [  NumPairs-1:0] older_q;

  logic [NumEntries-1:0] older     [NumEntries];
  logic [NumEntries-1:0] held;
  logic [NumEntries-1:0] live;
  logic [NumEntries-1:0] alloc_vec;
  logic [NumEntries-1:0] overwrite;
  logic [NumEntries-1:0] kill;
  logic [NumEntries-1:0] first_hit;
  logic [  NumPorts-1:0] took      [NumEntries];
  logic [  NumPorts-1:0] wait_d    [NumEntries];
  logic [  NumPorts-1:0] dropped   [NumEntries];

  // Entry a arrived before entry b
  always_comb begin
    for (int unsigned a = 0; a < NumEntries; a++) begin
      for (int unsigned b = 0; b < NumEntries; b++) begin
        if (a < b) begin
          older[a][b] = older_q[pair(a, b)];
        end else if (a > b) begin
          older[a][b] = !older_q[pair(b, a)];
        end else begin
          older[a][b] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Holders and allocation
  // ===========================================================================

  always_comb begin
    for (int unsigned d = 0; d < NumEntries; d++) begin
      held[d]      = 1'b0;
      first_hit[d] = 1'b0;
      for (int unsigned e = 0; e < NumPorts; e++) begin
        took[d][e] = take_i[e] && (take_entry_i[e] == EntryW'(d));
        if (hold_i[e] && (hold_entry_i[e] == EntryW'(d))) begin
          held[d] = 1'b1;
        end
        if (first_i[e] && (first_entry_i[e] == EntryW'(d))) begin
          first_hit[d] = 1'b1;
        end
      end
      live[d] = (wait_q[d] != '0) || held[d];
    end
  end

  // A free entry is taken, lowest first, and the oldest when none is free
  logic [EntriesPerSrc-1:0] free  [NumSrc];
  logic [EntriesPerSrc-1:0] eldest[NumSrc];
  logic [EntriesPerSrc-1:0] chosen[NumSrc];

  always_comb begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
        free[s][k]   = !live[s*EntriesPerSrc+k];
        eldest[s][k] = &older[s*EntriesPerSrc+k][s*EntriesPerSrc+:EntriesPerSrc];
      end
      chosen[s] = (free[s] != '0) ? (free[s] & (~free[s] + EntriesPerSrc'(1))) : eldest[s];
      alloc_slot_o[s] = slot_of(chosen[s]);
      alloc_live_o[s] = (free[s] == '0);
      for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
        alloc_vec[s*EntriesPerSrc+k] = alloc_i[s] && chosen[s][k];
      end
    end
  end

  // ===========================================================================
  // Waiting copies
  // ===========================================================================

  // Copies that have not started lose their stop when its first word is
  // overwritten or its entry is taken back
  always_comb begin
    for (int unsigned d = 0; d < NumEntries; d++) begin
      overwrite[d] = write_i[src_of(d)] && (start_q[d] == (wp_i[src_of(d)] ^ RingSpan)) &&
          (wait_q[d] != '0);
      reclaim_o[d] = alloc_vec[d] && live[d];
      kill[d] = overwrite[d] || reclaim_o[d];
      dropped[d] = kill[d] ? (wait_q[d] & ~took[d] & port_up_i) : '0;

      if (alloc_vec[d]) begin
        wait_d[d] = alloc_bound_i[src_of(d)];
      end else if (kill[d]) begin
        wait_d[d] = '0;
      end else begin
        wait_d[d] = wait_q[d] & ~took[d] & port_up_i;
      end
    end
  end

  // Dropped and started copies are counted per entry first and summed a cycle
  // later, to keep the selection and the port state out of the long sums
  localparam int unsigned DropCntW = $clog2(NumPorts + 1);

  logic [  DropCntW-1:0] drop_count_q[NumEntries];
  logic [NumEntries-1:0] started_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      started_q <= '0;
      for (int unsigned d = 0; d < NumEntries; d++) begin
        drop_count_q[d] <= '0;
      end
    end else begin
      started_q <= first_hit & ~sent_q;
      for (int unsigned d = 0; d < NumEntries; d++) begin
        drop_count_q[d] <= DropCntW'($countones(dropped[d]));
      end
    end
  end

  always_comb begin
    dropped_o   = '0;
    forwarded_o = '0;
    injected_o  = '0;
    for (int unsigned d = 0; d < NumEntries; d++) begin
      dropped_o += IncW'(drop_count_q[d]);
      if (started_q[d]) begin
        if (src_of(d) == GenSrc) begin
          injected_o += IncW'(1);
        end else begin
          forwarded_o += IncW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sent_q  <= '0;
      older_q <= '0;
      for (int unsigned d = 0; d < NumEntries; d++) begin
        wait_q[d]  <= '0;
        start_q[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < NumEntries; d++) begin
        wait_q[d] <= wait_d[d];
        if (alloc_vec[d]) begin
          start_q[d] <= alloc_start_i[src_of(d)];
          sent_q[d]  <= 1'b0;
        end else if (first_hit[d]) begin
          sent_q[d] <= 1'b1;
        end
      end

      // A new entry is younger than every other, except one of a higher
      // source that arrives in the same cycle
      for (int unsigned a = 0; a < NumEntries; a++) begin
        for (int unsigned b = a + 1; b < NumEntries; b++) begin
          if (alloc_vec[b]) begin
            older_q[pair(a, b)] <= 1'b1;
          end else if (alloc_vec[a]) begin
            older_q[pair(a, b)] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Each egress takes the oldest stop that waits for it. The order is held in
  // registers, so each pick is a flat AND over the other waiting entries.
  always_comb begin
    for (int unsigned e = 0; e < NumPorts; e++) begin
      logic [NumEntries-1:0] cand;
      logic [NumEntries-1:0] pick;
      logic [    EntryW-1:0] index;
      logic [      PtrW-1:0] start;
      for (int unsigned d = 0; d < NumEntries; d++) begin
        cand[d] = wait_q[d][e];
      end
      index = '0;
      start = '0;
      for (int unsigned d = 0; d < NumEntries; d++) begin
        pick[d] = cand[d] && ((cand & ~older[d]) == '0);
        if (pick[d]) begin
          index |= EntryW'(d);
          start |= start_q[d];
        end
      end
      sel_valid_o[e] = (cand != '0);
      sel_entry_o[e] = index;
      sel_start_o[e] = start;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar e = 0; e < NumPorts; e++) begin : g_assert
    logic [NumEntries-1:0] waiting;
    always_comb begin
      for (int unsigned d = 0; d < NumEntries; d++) begin
        waiting[d] = wait_q[d][e];
      end
    end
    `SL_ASSERT(TakeWaiting, take_i[e] |-> waiting[take_entry_i[e]], clk_i, rst_n_i)
    `SL_ASSERT(HoldOutsideWait, hold_i[e] |-> !waiting[hold_entry_i[e]], clk_i, rst_n_i)
  end

  for (genvar s = 0; s < NumSrc; s++) begin : g_assert_src
    `SL_ASSERT_KNOWN(AllocKnown, alloc_i[s], clk_i, rst_n_i)
  end

endmodule
