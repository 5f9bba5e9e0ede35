// =============================================================================
// sl_gate_close.sv: gate close of each queue beyond the window
// =============================================================================

`include "sl_assert.svh"

module sl_gate_close
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_n_i,
    input  logic                             run_i,
    input  logic                             load_i,
    input  logic                             push_i,
    input  logic [   EntryW-1:0]             push_index_i,
    input  logic                             push_half_i,
    input  logic [NumQueues-1:0]             push_gates_i,
    input  logic [     EndW-1:0]             push_start_i,
    input  logic [ NumLists-1:0]             built_i,
    input  logic [   CycleW-1:0]             cycle_i,
    input  logic [         31:0]             latency_comp_i,
    input  logic [   RemLoW-1:0]             now_lo_i,
    input  logic [   RemHiW-1:0]             now_hi_i,
    output logic                             rd_req_o,
    output logic [ RamAddrW-1:0]             rd_addr_o,
    input  logic                             rd_grant_i,
    input  logic [NumQueues-1:0][EntryW-1:0] rd_close_i,
    input  logic [   CycleW-1:0]             rd_offset_i,
    output logic [NumQueues-1:0]             known_o,
    output logic [NumQueues-1:0]             never_o,
    output logic [   AvailW-1:0]             avail_o       [NumQueues]
);

  localparam int unsigned QueueIdW = $clog2(NumQueues);

  // ===========================================================================
  // Last entry placed in the window
  // ===========================================================================

  // A queue's close is kept for the run of open entries that holds the last
  // entry placed in the window, which is also the window's last slot
  logic                 last_valid_q;
  logic [   EntryW-1:0] last_index_q;
  logic                 last_half_q;
  logic [NumQueues-1:0] last_gates_q;
  logic [     EndW-1:0] last_start_q;
  logic [NumQueues-1:0] keep;

  for (genvar q = 0; q < NumQueues; q++) begin : g_keep
    assign keep[q] = last_valid_q && last_gates_q[q] && push_gates_i[q];
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      last_valid_q <= 1'b0;
      last_index_q <= '0;
      last_half_q  <= 1'b0;
      last_gates_q <= '0;
      last_start_q <= '0;
    end else if (!run_i || load_i) begin
      last_valid_q <= 1'b0;
    end else if (push_i) begin
      last_valid_q <= 1'b1;
      last_index_q <= push_index_i;
      last_half_q  <= push_half_i;
      last_gates_q <= push_gates_i;
      last_start_q <= push_start_i;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // One queue at a time: the last entry's word names the closing entry,
  // whose word gives its offset. The cycle start is taken with the first
  // read, so that a push after it changes nothing for a queue that stays
  // open. A queue that no entry shuts needs the first read only.
  typedef enum logic [2:0] {
    LkIdle,
    LkEntry,
    LkEntryData,
    LkBase,
    LkOffset,
    LkOffsetData
  } lookup_e;

  lookup_e                 lk_state_q;
  logic    [ QueueIdW-1:0] lk_queue_q;
  logic    [   EntryW-1:0] lk_index_q;
  logic    [   EntryW-1:0] lk_close_q;
  logic                    lk_wrap_q;
  logic    [     EndW-1:0] lk_base_q;
  logic    [NumQueues-1:0] valid_q;
  logic    [NumQueues-1:0] never_q;
  logic    [     EndW-1:0] close_q    [NumQueues];
  logic    [NumQueues-1:0] need;
  logic                    pick_valid;
  logic    [ QueueIdW-1:0] pick;
  logic                    flush;
  logic                    lk_drop;
  logic    [   EntryW-1:0] found;

  assign flush = !run_i || load_i;

  for (genvar q = 0; q < NumQueues; q++) begin : g_need
    assign need[q] = last_valid_q && last_gates_q[q] && !valid_q[q];
  end

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (need[q]) begin
        pick_valid = 1'b1;
        pick       = QueueIdW'(q);
      end
    end
  end

  // Until the closing entry is named, a push drops the lookup. After that
  // only a queue that shuts drops it.
  assign lk_drop = flush || (push_i && ((lk_state_q == LkEntry) || (lk_state_q == LkEntryData)
                                        || (lk_state_q == LkBase) || !keep[lk_queue_q]));

  assign found = rd_close_i[lk_queue_q];

  always_comb begin
    rd_req_o  = 1'b0;
    rd_addr_o = {last_half_q, last_index_q};
    if (lk_state_q == LkEntry) begin
      rd_req_o = 1'b1;
    end else if (lk_state_q == LkOffset) begin
      rd_req_o  = 1'b1;
      rd_addr_o = {last_half_q, lk_close_q};
    end
  end

  // Both sums are split after SplitW bits, and the upper part is formed with
  // and without the carry of the lower part, so that no carry chain runs the
  // full width
  localparam int unsigned SplitW = 18;
  localparam int unsigned UpW = EndW - SplitW;

  function automatic logic [EndW-1:0] split_add(logic [EndW-1:0] a, logic [EndW-1:0] b);
    logic [SplitW:0] low;
    logic [ UpW-1:0] up_plain;
    logic [ UpW-1:0] up_carry;
    low      = {1'b0, a[SplitW-1:0]} + {1'b0, b[SplitW-1:0]};
    up_plain = a[EndW-1:SplitW] + b[EndW-1:SplitW];
    up_carry = a[EndW-1:SplitW] + b[EndW-1:SplitW] + UpW'(1);
    return {low[SplitW] ? up_carry : up_plain, low[SplitW-1:0]};
  endfunction

  logic [EndW-1:0] base_sum;
  logic [EndW-1:0] close_sum;

  assign base_sum  = split_add(last_start_q, lk_wrap_q ? EndW'(cycle_i) : '0);
  assign close_sum = split_add(lk_base_q, EndW'(rd_offset_i));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      lk_state_q <= LkIdle;
      lk_queue_q <= '0;
      lk_index_q <= '0;
      lk_close_q <= '0;
      lk_wrap_q  <= 1'b0;
      lk_base_q  <= '0;
    end else if (lk_drop) begin
      lk_state_q <= LkIdle;
    end else begin
      unique case (lk_state_q)
        LkIdle: begin
          if (pick_valid && built_i[last_half_q]) begin
            lk_state_q <= LkEntry;
            lk_queue_q <= pick;
          end
        end
        LkEntry: begin
          if (rd_grant_i) begin
            lk_state_q <= LkEntryData;
            lk_index_q <= last_index_q;
          end
        end
        LkEntryData: begin
          lk_close_q <= found;
          lk_wrap_q  <= (found < lk_index_q);
          lk_state_q <= (found == lk_index_q) ? LkIdle : LkBase;
        end
        LkBase: begin
          lk_base_q  <= base_sum;
          lk_state_q <= LkOffset;
        end
        LkOffset: begin
          if (rd_grant_i) begin
            lk_state_q <= LkOffsetData;
          end
        end
        LkOffsetData: begin
          lk_state_q <= LkIdle;
        end
        default: begin
          lk_state_q <= LkIdle;
        end
      endcase
    end
  end

  // A push keeps the closes of the queues that stay open, also one found in
  // the same cycle
  logic [NumQueues-1:0] valid_set;
  logic [NumQueues-1:0] never_set;

  always_comb begin
    valid_set = '0;
    never_set = '0;
    if (!lk_drop && (lk_state_q == LkEntryData) && (found == lk_index_q)) begin
      valid_set[lk_queue_q] = 1'b1;
      never_set[lk_queue_q] = 1'b1;
    end
    if (!lk_drop && (lk_state_q == LkOffsetData)) begin
      valid_set[lk_queue_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
      never_q <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        close_q[q] <= '0;
      end
    end else begin
      if (flush) begin
        valid_q <= '0;
        never_q <= '0;
      end else if (push_i) begin
        valid_q <= (valid_q | valid_set) & keep;
        never_q <= (never_q | never_set) & keep;
      end else begin
        valid_q <= valid_q | valid_set;
        never_q <= never_q | never_set;
      end
      if (!lk_drop && (lk_state_q == LkOffsetData)) begin
        close_q[lk_queue_q] <= close_sum;
      end
    end
  end

  // ===========================================================================
  // Time left to each close
  // ===========================================================================

  // The time plus LATENCY_COMP is formed once for all queues, low bits then
  // high bits, and waits a cycle more, so that a queue's room comes from the
  // same time as a slot's room in the window
  localparam int unsigned SumLoW = RemLoW + 1;

  logic [SumLoW-1:0] late_lo_q;
  logic [RemLoW-1:0] late_lo_d_q;
  logic [RemHiW-1:0] late_hi_q;
  logic [  EndW-1:0] late_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      late_lo_q   <= '0;
      late_lo_d_q <= '0;
      late_hi_q   <= '0;
      late_q      <= '0;
    end else begin
      late_lo_q   <= {1'b0, now_lo_i} + {1'b0, latency_comp_i[RemLoW-1:0]};
      late_lo_d_q <= late_lo_q[RemLoW-1:0];
      late_hi_q   <= now_hi_i + RemHiW'(latency_comp_i[31:RemLoW]) + RemHiW'(late_lo_q[RemLoW]);
      late_q      <= {late_hi_q, late_lo_d_q};
    end
  end

  logic [NumQueues-1:0] live_q;
  logic [   AvailW-1:0] avail_q[NumQueues];

  // The difference is split as the sums are, and only its sign, whether it
  // exceeds the clamp, and its low bits are kept
  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    logic [SplitW:0] low;
    logic [ UpW-1:0] up_plain;
    logic [ UpW-1:0] up_borrow;
    logic [ UpW-1:0] up;

    assign low       = {1'b0, close_q[q][SplitW-1:0]} - {1'b0, late_q[SplitW-1:0]};
    assign up_plain  = close_q[q][EndW-1:SplitW] - late_q[EndW-1:SplitW];
    assign up_borrow = close_q[q][EndW-1:SplitW] - late_q[EndW-1:SplitW] - UpW'(1);
    assign up        = low[SplitW] ? up_borrow : up_plain;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        live_q[q]  <= 1'b0;
        avail_q[q] <= '0;
      end else begin
        live_q[q] <= valid_q[q];
        if (up[UpW-1]) begin
          avail_q[q] <= '0;
        end else if ((|up[UpW-2:0]) || (|low[SplitW-1:AvailW])) begin
          avail_q[q] <= '1;
        end else begin
          avail_q[q] <= low[AvailW-1:0];
        end
      end
    end

    assign known_o[q] = valid_q[q] && (never_q[q] || live_q[q]);
    assign avail_o[q] = avail_q[q];
  end

  assign never_o = never_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT(a_close_of_open, valid_q != '0 |-> last_valid_q, clk_i, rst_n_i)
  `SL_ASSERT(a_closing_known, lk_state_q == LkEntryData |-> !$isunknown(found), clk_i, rst_n_i)
  `SL_ASSERT(a_offset_known, lk_state_q == LkOffsetData |-> !$isunknown(rd_offset_i), clk_i,
             rst_n_i)
  `SL_ASSERT(a_offset_in_cycle, lk_state_q == LkOffsetData |-> rd_offset_i < cycle_i, clk_i,
             rst_n_i)
`endif

endmodule
