// =============================================================================
// sl_wd_events.sv: event queues, event port and event log
// =============================================================================

`include "sl_assert.svh"

module sl_wd_events
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    // Verdict events of the two lanes, without backpressure
    input  logic         [        1:0] lane_valid_i,
    input  sl_wd_event_t               lane_ev_i       [2],
    // Missing events of the service engine
    input  logic                       svc_valid_i,
    input  sl_wd_event_t               svc_ev_i,
    output logic                       svc_ready_o,
    // Event port
    output logic                       event_valid_o,
    output sl_wd_event_t               event_o,
    // Log settings, pointers and reads
    input  logic                       log_on_time_i,
    input  logic                       rptr_we_i,
    input  logic         [LogIdxW-1:0] rptr_i,
    output logic         [LogIdxW-1:0] wptr_o,
    output logic         [LogIdxW-1:0] rptr_o,
    output logic                       full_o,
    output logic         [       31:0] overflow_o,
    output logic                       overflow_event_o,
    input  logic                       rd_valid_i,
    input  logic         [LogIdxW-1:0] rd_index_i,
    output logic                       rd_done_o,
    output logic         [      127:0] rd_data_o
);

  localparam int unsigned LaneQueue = 16;
  localparam int unsigned SvcQueue = 8;
  localparam int unsigned EntryW = StreamW + 3 + PortW + 1 + TimeW;

  // ===========================================================================
  // Queues
  // ===========================================================================

  // Three queues in four places, the last always empty, so that the turns
  // wrap on two bits
  localparam int unsigned Places = 4;

  logic         [       2:0] queue_ready;
  logic         [Places-1:0] queue_valid;
  logic         [Places-1:0] queue_pop;
  sl_wd_event_t              queue_head  [Places];
  logic         [       2:0] queue_push;
  sl_wd_event_t              queue_in    [     3];

  assign queue_push = {svc_valid_i, lane_valid_i};
  assign queue_in   = '{lane_ev_i[0], lane_ev_i[1], svc_ev_i};

  for (genvar q = 0; q < 3; q++) begin : g_queue
    sl_wd_fifo #(
        .T    (sl_wd_event_t),
        .Depth(q == 2 ? SvcQueue : LaneQueue)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .flush_i(1'b0),
        .push_i (queue_push[q]),
        .data_i (queue_in[q]),
        .ready_o(queue_ready[q]),
        .pop_i  (queue_pop[q]),
        .valid_o(queue_valid[q]),
        .data_o (queue_head[q])
    );
  end
  assign queue_valid[3] = 1'b0;
  assign queue_head[3]  = '0;
  assign svc_ready_o    = queue_ready[2];

  // ===========================================================================
  // Event port
  // ===========================================================================

  // The queues take turns, one event a cycle
  logic [1:0] turn_q;
  logic       pick_valid;
  logic [1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick       = turn_q;
    for (int unsigned k = 0; k < Places; k++) begin
      logic [1:0] q;
      q = turn_q + 2'(k);
      if (!pick_valid && queue_valid[q]) begin
        pick_valid = 1'b1;
        pick       = q;
      end
    end
    queue_pop       = '0;
    queue_pop[pick] = pick_valid;
  end

  logic         out_valid_q;
  sl_wd_event_t out_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      turn_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pick_valid;
      if (pick_valid) begin
        turn_q <= pick + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      out_q <= queue_head[pick];
    end
  end

  assign event_valid_o = out_valid_q;
  assign event_o       = out_q;

  // ===========================================================================
  // Log
  // ===========================================================================

  logic [ LogIdxW-1:0] wptr_q;
  logic [ LogIdxW-1:0] rptr_q;
  logic [   LogIdxW:0] count_q;
  logic [        31:0] overflow_q;
  logic [LogDepth-1:0] written_q;
  logic                log_take;
  logic                log_write;
  logic                log_lost;
  logic [  EntryW-1:0] entry;
  logic [   LogIdxW:0] consumed;
  logic [   LogIdxW:0] given_back;

  assign log_take   = out_valid_q && (log_on_time_i || out_q.verdict != VerdictOnTime);
  assign log_write  = log_take && (count_q != (LogIdxW + 1)'(LogDepth));
  assign log_lost   = log_take && !log_write;
  assign entry      = {out_q.stream, out_q.verdict, out_q.port, out_q.locked, out_q.stamp};

  // Software gives back the entries between the old and the new read pointer.
  // Writing the pointer unchanged gives back none, even from a full log.
  assign consumed   = (LogIdxW + 1)'(rptr_i - rptr_q);
  assign given_back = !rptr_we_i ? '0 : (consumed > count_q) ? count_q : consumed;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wptr_q     <= '0;
      rptr_q     <= '0;
      count_q    <= '0;
      overflow_q <= '0;
      written_q  <= '0;
    end else begin
      if (log_write) begin
        wptr_q            <= wptr_q + LogIdxW'(1);
        written_q[wptr_q] <= 1'b1;
      end
      if (log_lost) begin
        overflow_q <= overflow_q + 32'd1;
      end
      if (rptr_we_i) begin
        rptr_q <= rptr_i;
      end
      count_q <= count_q + (LogIdxW + 1)'(log_write) - given_back;
    end
  end

  logic [EntryW-1:0] log_rdata;
  logic              rd_fwd_q;
  logic [EntryW-1:0] rd_fwd_data_q;
  logic              rd_written_q;
  logic              rd_done_q;
  logic [EntryW-1:0] rd_entry;

  sl_ram_1r1w #(
      .Width(EntryW),
      .Depth(LogDepth)
  ) u_log (
      .clk_i  (clk_i),
      .we_i   (log_write),
      .waddr_i(wptr_q),
      .wdata_i(entry),
      .re_i   (rd_valid_i),
      .raddr_i(rd_index_i),
      .rdata_o(log_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_fwd_q      <= log_write && (wptr_q == rd_index_i);
      rd_fwd_data_q <= entry;
      rd_written_q  <= written_q[rd_index_i] || (log_write && (wptr_q == rd_index_i));
    end
  end

  // Entries never written read as zero
  always_comb begin
    rd_entry  = rd_fwd_q ? rd_fwd_data_q : log_rdata;
    rd_data_o = '0;
    if (rd_written_q) begin
      rd_data_o[15:0]   = 16'(rd_entry[EntryW-1-:StreamW]);
      rd_data_o[18:16]  = rd_entry[PortW+1+TimeW+:3];
      rd_data_o[22:20]  = 3'(rd_entry[1+TimeW+:PortW]);
      rd_data_o[24]     = rd_entry[TimeW];
      rd_data_o[31]     = 1'b1;
      rd_data_o[63:32]  = rd_entry[TimeFracW+:32];
      rd_data_o[95:64]  = rd_entry[TimeFracW+32+:32];
      rd_data_o[111:96] = rd_entry[TimeFracW-1:0];
    end
  end

  assign rd_done_o        = rd_done_q;
  assign wptr_o           = wptr_q;
  assign rptr_o           = rptr_q;
  assign full_o           = count_q == (LogIdxW + 1)'(LogDepth);
  assign overflow_o       = overflow_q;
  assign overflow_event_o = log_lost;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(a_lane_event_lost, |(lane_valid_i & ~queue_ready[1:0]), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_place_unused, queue_pop[3], clk_i, rst_n_i)
  `SL_ASSERT(a_count_bound, count_q <= (LogIdxW + 1)'(LogDepth), clk_i, rst_n_i)

endmodule
