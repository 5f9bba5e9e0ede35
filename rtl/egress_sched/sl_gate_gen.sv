// =============================================================================
// sl_gate_gen.sv: gate list walker that fills the schedule window
// =============================================================================

`include "sl_assert.svh"

module sl_gate_gen
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       run_i,
    input  logic                       load_i,
    input  logic                       load_half_i,
    input  logic        [ListLenW-1:0] load_len_i,
    input  logic        [  CycleW-1:0] load_cycle_i,
    input  logic        [    EndW-1:0] load_start_i,
    input  logic                       space_i,
    output logic                       rd_req_o,
    output logic        [RamAddrW-1:0] rd_addr_o,
    input  gate_entry_t                rd_data_i,
    output logic                       push_valid_o,
    output gate_slot_t                 push_o,
    output logic                       claim_o,
    output logic        [    EndW-1:0] push_start_o,
    output logic        [  CycleW-1:0] cycle_o
);

  // Sums are split after the cycle's width, and the top bits take the carry
  // a cycle later
  localparam int unsigned LowW = CycleW;
  localparam int unsigned TopW = EndW - LowW;

  // The offsets and closes serve the close lookups alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   CycleW-1:0]             offset_unused;
  logic [NumQueues-1:0][EntryW-1:0] close_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offset_unused = rd_data_i.offset;
  assign close_unused  = rd_data_i.close;

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic                 walk_q;
  logic                 half_q;
  logic [   EntryW-1:0] index_q;
  logic [   CycleW-1:0] offset_q;
  logic [     EndW-1:0] start_q;
  logic [ ListLenW-1:0] len_q;
  logic [   CycleW-1:0] cycle_q;
  logic                 first_q;

  // ===========================================================================
  // Entry pipeline
  // ===========================================================================

  // One entry at a time: read, sum, clamp, low half, high half. With a single
  // entry in flight, sum_q carries the interval sum, then the clamped end and
  // then the low half of the absolute end, and the clamped end becomes the
  // next offset at once.
  logic                 issue;
  logic                 busy;
  logic                 read_q;
  logic                 sum_valid_q;
  logic                 clamp_valid_q;
  logic                 low_valid_q;
  logic [     CycleW:0] sum_q;
  logic [NumQueues-1:0] gates_q;
  logic                 hold_q;
  logic                 last_q;
  logic                 empty_q;

  assign busy = read_q || sum_valid_q || clamp_valid_q || low_valid_q;
  assign issue = run_i && walk_q && !load_i && !busy && space_i;

  // The other readers of the list RAM yield whenever the walker may read,
  // whether or not a load stops it, so that they do not wait on the load
  assign claim_o = run_i && walk_q && !busy && space_i;

  assign rd_req_o = issue;
  assign rd_addr_o = {half_q, index_q};

  logic last_entry;
  logic past_cycle;

  // An entry ends at the cycle end when it is the last one or runs past it
  assign last_entry = ({1'b0, index_q} == ListLenW'(len_q - ListLenW'(1)));
  assign past_cycle = (sum_q >= {1'b0, cycle_q});

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_q        <= 1'b0;
      sum_valid_q   <= 1'b0;
      clamp_valid_q <= 1'b0;
      low_valid_q   <= 1'b0;
      sum_q         <= '0;
      gates_q       <= '0;
      hold_q        <= 1'b0;
      last_q        <= 1'b0;
      empty_q       <= 1'b0;
    end else begin
      read_q        <= issue;
      sum_valid_q   <= read_q && !load_i && run_i;
      clamp_valid_q <= sum_valid_q && !load_i && run_i;
      low_valid_q   <= clamp_valid_q && !load_i && run_i;

      // Sum of the intervals so far
      if (read_q) begin
        sum_q   <= {1'b0, offset_q} + {1'b0, rd_data_i.interval};
        gates_q <= rd_data_i.gates;
        hold_q  <= rd_data_i.hold;
      end

      // Clamp to the cycle end
      if (sum_valid_q) begin
        sum_q   <= (last_entry || past_cycle) ? {1'b0, cycle_q} : {1'b0, sum_q[CycleW-1:0]};
        last_q  <= last_entry || past_cycle;
        empty_q <= !(last_entry || past_cycle) && (sum_q[CycleW-1:0] == offset_q);
      end

      // Absolute end, low half then high half
      if (clamp_valid_q) begin
        sum_q <= {1'b0, start_q[LowW-1:0]} + {1'b0, sum_q[CycleW-1:0]};
      end
    end
  end

  // ===========================================================================
  // Push and next entry
  // ===========================================================================

  // An entry of zero length is never shown, so it is dropped here. The load
  // is left out of the valid because the window takes no push in the cycle
  // of its own cut, which is the load, and reading it here would put the cut
  // ahead of the window's slot selects.
  assign push_valid_o = low_valid_q && !empty_q && run_i;

  // The last entry of a cycle ends where the next cycle starts, so its end
  // also becomes the walk's next start
  logic [EndW-1:0] end_ns;

  assign end_ns = {start_q[EndW-1:LowW] + TopW'(sum_q[LowW]), sum_q[LowW-1:0]};

  assign push_o = '{
          end_ns: end_ns,
          gates: gates_q,
          hold: hold_q,
          index: index_q,
          half: half_q,
          first: first_q,
          endless: 1'b0
      };

  // The cycle start of the entry and the cycle, for the closes beyond the
  // window
  assign push_start_o = start_q;
  assign cycle_o = cycle_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      walk_q   <= 1'b0;
      half_q   <= 1'b0;
      index_q  <= '0;
      offset_q <= '0;
      start_q  <= '0;
      len_q    <= '0;
      cycle_q  <= '0;
      first_q  <= 1'b0;
    end else if (!run_i) begin
      walk_q  <= 1'b0;
      first_q <= 1'b0;
    end else if (load_i) begin
      walk_q   <= 1'b1;
      half_q   <= load_half_i;
      index_q  <= '0;
      offset_q <= '0;
      start_q  <= load_start_i;
      len_q    <= load_len_i;
      cycle_q  <= load_cycle_i;
      first_q  <= 1'b1;
    end else begin
      if (sum_valid_q) begin
        offset_q <= (last_entry || past_cycle) ? '0 : sum_q[CycleW-1:0];
      end
      if (low_valid_q) begin
        if (last_q) begin
          index_q <= '0;
          start_q <= end_ns;
        end else begin
          index_q <= index_q + EntryW'(1);
        end
        if (!empty_q) begin
          first_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT(a_len_range, walk_q |-> (len_q != '0) && (len_q <= ListLenW'(MaxEntries)), clk_i,
             rst_n_i)
  `SL_ASSERT(a_offset_in_cycle, walk_q |-> offset_q < cycle_q, clk_i, rst_n_i)
  `SL_ASSERT(a_index_in_list, walk_q |-> {1'b0, index_q} < len_q, clk_i, rst_n_i)
  // The offset and closes are filled in when the list is requested
  `SL_ASSERT(a_read_known, read_q |-> !$isunknown({rd_data_i.interval, rd_data_i.gates,
                                                   rd_data_i.hold}), clk_i, rst_n_i)
  `SL_ASSERT(a_last_at_cycle_end,
             low_valid_q && last_q |-> sum_q[CycleW-1:0] == CycleW'(start_q[LowW-1:0] + cycle_q),
             clk_i, rst_n_i)
  `SL_ASSERT(a_one_in_flight, $onehot0({read_q, sum_valid_q, clamp_valid_q, low_valid_q}), clk_i,
             rst_n_i)
`endif

endmodule
