// =============================================================================
// sl_gate_table.sv: entry offsets and gate closes of a requested list
// =============================================================================

`include "sl_assert.svh"

module sl_gate_table
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       start_i,
    input  logic                       abort_i,
    input  logic                       half_i,
    input  logic        [ListLenW-1:0] len_i,
    input  logic        [  CycleW-1:0] cycle_i,
    output logic                       rd_req_o,
    output logic        [RamAddrW-1:0] rd_addr_o,
    input  logic                       rd_grant_i,
    input  gate_entry_t                rd_data_i,
    output logic                       wr_req_o,
    output logic        [RamAddrW-1:0] wr_addr_o,
    output gate_entry_t                wr_data_o,
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       half_o
);

  // A forward pass sums the intervals up to the last shown entry and finds
  // the first shown entry that shuts each queue. A backward pass then writes
  // every entry from the last shown one down, carrying the nearest shutting
  // entry behind it. The length and cycle are the administrative ones, which
  // stay as they are while a change is pending.
  typedef enum logic [1:0] {
    TblIdle,
    TblForward,
    TblBackward,
    TblDone
  } table_e;

  table_e                                  state_q;
  logic                                    half_q;
  logic                                    sent_q;
  logic                                    ended_q;
  logic        [   EntryW-1:0]             index_q;
  logic                                    data_q;
  logic        [   EntryW-1:0]             at_q;
  logic        [   EntryW-1:0]             last_q;
  logic        [     CycleW:0]             sum_q;
  logic        [NumQueues-1:0]             shut_known_q;
  logic        [NumQueues-1:0][EntryW-1:0] shut_q;

  logic                                    at_end;
  logic                                    shown;
  logic        [   CycleW-1:0]             start;
  gate_entry_t                             entry;
  logic                                    written;

  assign at_end = ({1'b0, at_q} == ListLenW'(len_i - ListLenW'(1)));

  // ===========================================================================
  // Forward pass
  // ===========================================================================

  // An entry is shown when the entries before it end inside the cycle and it
  // has a length, or it is the list's last. The sum holds the end of the
  // last shown entry as if uncut, so the backward pass starts from it.
  logic forward_beyond;
  logic forward_shown;
  logic forward_end;

  assign forward_beyond = (sum_q >= {1'b0, cycle_i});
  assign forward_shown = !forward_beyond && ((rd_data_i.interval != '0) || at_end);
  assign forward_end = (state_q == TblForward) && ended_q && !data_q;

  // ===========================================================================
  // Backward pass
  // ===========================================================================

  // The entries up to the last shown one are never cut, so each starts at
  // the next one's start less its own interval
  assign shown = (at_q == last_q) || (rd_data_i.interval != '0);
  assign start = sum_q[CycleW-1:0] - rd_data_i.interval;

  always_comb begin
    entry        = rd_data_i;
    entry.offset = start;
    for (int q = 0; q < NumQueues; q++) begin
      entry.close[q] = shut_known_q[q] ? shut_q[q] : at_q;
    end
  end

  // An entry is written only in a cycle in which the table has the read
  // port, so that no other reader meets the word being written. For the
  // last one the table reads a word it does not write.
  assign written   = (state_q == TblBackward) && data_q && rd_grant_i;
  assign wr_req_o  = written;
  assign wr_addr_o = {half_q, at_q};
  assign wr_data_o = entry;

  // ===========================================================================
  // Reads
  // ===========================================================================

  // A backward read asks for the entry below the one written in the same
  // cycle
  always_comb begin
    rd_req_o  = 1'b0;
    rd_addr_o = {half_q, index_q};
    if (state_q == TblForward) begin
      rd_req_o = !sent_q && !ended_q;
    end else if (state_q == TblBackward) begin
      if (data_q) begin
        rd_req_o  = 1'b1;
        rd_addr_o = {half_q, (at_q == '0) ? EntryW'(1) : at_q - EntryW'(1)};
      end else begin
        rd_req_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= TblIdle;
      half_q       <= 1'b0;
      sent_q       <= 1'b0;
      ended_q      <= 1'b0;
      index_q      <= '0;
      data_q       <= 1'b0;
      at_q         <= '0;
      last_q       <= '0;
      sum_q        <= '0;
      shut_known_q <= '0;
      shut_q       <= '0;
    end else if (abort_i) begin
      state_q <= TblIdle;
      data_q  <= 1'b0;
    end else if (start_i) begin
      state_q      <= TblForward;
      half_q       <= half_i;
      sent_q       <= 1'b0;
      ended_q      <= 1'b0;
      index_q      <= '0;
      data_q       <= 1'b0;
      sum_q        <= '0;
      shut_known_q <= '0;
    end else begin
      unique case (state_q)
        TblForward: begin
          data_q <= rd_req_o && rd_grant_i;
          if (rd_req_o && rd_grant_i) begin
            index_q <= index_q + EntryW'(1);
            at_q    <= index_q;
            if ({1'b0, index_q} == ListLenW'(len_i - ListLenW'(1))) begin
              sent_q <= 1'b1;
            end
          end

          // Reads in flight past the last shown entry are passed over
          if (data_q && !ended_q) begin
            if (forward_shown) begin
              sum_q  <= sum_q + {1'b0, rd_data_i.interval};
              last_q <= at_q;
              for (int q = 0; q < NumQueues; q++) begin
                if (!rd_data_i.gates[q] && !shut_known_q[q]) begin
                  shut_known_q[q] <= 1'b1;
                  shut_q[q]       <= at_q;
                end
              end
            end
            if (forward_beyond || at_end) begin
              ended_q <= 1'b1;
            end
          end

          if (forward_end) begin
            state_q <= TblBackward;
            index_q <= last_q;
          end
        end

        TblBackward: begin
          data_q <= rd_req_o && rd_grant_i && !(written && (at_q == '0));
          if (rd_req_o && rd_grant_i) begin
            at_q <= rd_addr_o[EntryW-1:0];
          end
          if (written) begin
            sum_q   <= {1'b0, start};
            index_q <= at_q - EntryW'(1);
            for (int q = 0; q < NumQueues; q++) begin
              if (shown && !rd_data_i.gates[q]) begin
                shut_known_q[q] <= 1'b1;
                shut_q[q]       <= at_q;
              end
            end
            if (at_q == '0) begin
              state_q <= TblDone;
            end
          end
        end

        default: begin
          data_q <= 1'b0;
        end
      endcase
    end
  end

  assign busy_o = (state_q == TblForward) || (state_q == TblBackward);
  assign done_o = (state_q == TblDone);
  assign half_o = half_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT(a_len_range, busy_o |-> (len_i != '0) && (len_i <= ListLenW'(MaxEntries)), clk_i,
             rst_n_i)
  `SL_ASSERT(a_data_known, data_q |-> !$isunknown({rd_data_i.interval, rd_data_i.gates,
                                                   rd_data_i.hold}), clk_i, rst_n_i)
  `SL_ASSERT(a_grant_asked, rd_grant_i |-> rd_req_o, clk_i, rst_n_i)
  `SL_ASSERT(a_start_in_cycle, written |-> start < cycle_i, clk_i, rst_n_i)
`endif

endmodule
