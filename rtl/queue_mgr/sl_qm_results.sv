// =============================================================================
// sl_qm_results.sv: per-context classification result FIFOs
// =============================================================================

`include "sl_assert.svh"

module sl_qm_results
  import sl_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  logic           [ NumPorts-1:0] port_up_i,
    input  logic           [          1:0] res_valid_i,
    input  sl_cls_out_t                    res_i         [     2],
    output logic           [          1:0] res_ready_o,
    input  logic           [     CtxW-1:0] rd_ctx_i,
    output logic                           rd_valid_o,
    output sl_fwd_result_t                 rd_result_o,
    output logic           [   NumCtx-1:0] head_valid_o,
    output logic           [FrameNumW-1:0] head_num_o    [NumCtx],
    input  logic                           rd_pop_i,
    input  logic                           rd_void_i,
    // Failed outcomes of on-time frames whose results were voided
    output logic                           failed_valid_o,
    output sl_wd_outcome_t                 failed_o,
    input  logic                           failed_ready_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  sl_fwd_result_t              mem_q          [NumCtx] [Depth];
  logic           [ Depth-1:0] void_q         [NumCtx];
  logic           [  PtrW-1:0] rd_ptr_q       [NumCtx];
  logic           [  PtrW-1:0] wr_ptr_q       [NumCtx];
  logic           [CountW-1:0] count_q        [NumCtx];
  logic           [CountW-1:0] taken_q        [NumCtx];

  logic           [  CtxW-1:0] lane_ctx       [     2];
  logic           [       1:0] lane_flush;
  logic           [       1:0] lane_keep;
  logic           [       1:0] lane_write;
  logic                        lane_same;
  logic           [CountW-1:0] lane1_count;

  logic           [       1:0] wr_valid_q;
  logic           [  CtxW-1:0] wr_ctx_q       [     2];
  logic           [       1:0] wr_void_q;
  sl_fwd_result_t              wr_result_q    [     2];

  logic           [NumCtx-1:0] head_void;
  logic           [NumCtx-1:0] owed;
  logic           [NumCtx-1:0] grant;
  logic                        failed_free;
  logic                        failed_valid_q;
  sl_wd_outcome_t              failed_q;

  // ===========================================================================
  // Lane admission
  // ===========================================================================

  // Lane 1 is ordered behind lane 0, so it needs a second free slot when both
  // lanes carry a result for the same context in one cycle. A result of a port
  // that is down is dropped, except an on-time one, which is kept as a void
  // entry so that its outcome still reaches the watchdog.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_ctx[l]   = ctx_of(res_i[l].port, res_i[l].preemptable);
      lane_flush[l] = !port_up_i[res_i[l].port];
      lane_keep[l]  = res_valid_i[l] && (!lane_flush[l] || res_i[l].result.wd_pending);
    end

    // An idle lane is ready, so its payload fields never reach the output
    res_ready_o[0] = !lane_keep[0] || (taken_q[lane_ctx[0]] < CountW'(Depth));
    lane_write[0]  = lane_keep[0] && res_ready_o[0];

    lane_same      = lane_write[0] && (lane_ctx[0] == lane_ctx[1]);
    lane1_count    = taken_q[lane_ctx[1]] + CountW'(lane_same);
    res_ready_o[1] = !lane_keep[1] || (lane1_count < CountW'(Depth));
    lane_write[1]  = lane_keep[1] && res_ready_o[1];
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // An accepted result takes its slot at once (taken_q) and reaches the array
  // one cycle later, because decoding the context from the input ports straight
  // into the array's write enables misses the clock.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_valid_q <= '0;
    end else begin
      wr_valid_q <= lane_write;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    always_ff @(posedge clk_i) begin
      if (res_valid_i[l]) begin
        wr_ctx_q[l]    <= lane_ctx[l];
        wr_void_q[l]   <= lane_flush[l];
        wr_result_q[l] <= res_i[l].result;
      end
    end
  end

  // ===========================================================================
  // Per-context update
  // ===========================================================================

  // A port that is down voids every entry of its contexts, and so does a stale
  // head that the join names. Void entries leave from the head one a cycle,
  // and an on-time one only when its failed outcome is granted the outcome
  // register. The join never sees a void head.
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic              take0;
    logic              take1;
    logic              write0;
    logic              write1;
    logic              pop;
    logic              drop;
    logic              flush;
    logic              stale;
    logic [  PtrW-1:0] slot1;
    logic [CountW-1:0] num_takes;
    logic [CountW-1:0] num_writes;
    logic [CountW-1:0] taken_add;
    logic [CountW-1:0] count_add;

    assign take0 = lane_write[0] && (lane_ctx[0] == CtxW'(c));
    assign take1 = lane_write[1] && (lane_ctx[1] == CtxW'(c));
    assign write0 = wr_valid_q[0] && (wr_ctx_q[0] == CtxW'(c));
    assign write1 = wr_valid_q[1] && (wr_ctx_q[1] == CtxW'(c));
    assign pop = rd_pop_i && (rd_ctx_i == CtxW'(c)) && (count_q[c] != '0);
    assign flush = !port_up_i[c/NumClasses];
    assign stale = rd_void_i && (rd_ctx_i == CtxW'(c));
    assign slot1 = wr_ptr_q[c] + PtrW'(write0);
    assign num_takes = CountW'(take0) + CountW'(take1);
    assign num_writes = CountW'(write0) + CountW'(write1);

    // Void head
    assign head_void[c] = (count_q[c] != '0) && void_q[c][rd_ptr_q[c]];
    assign owed[c]      = head_void[c] && mem_q[c][rd_ptr_q[c]].is_stream &&
        mem_q[c][rd_ptr_q[c]].wd_pending;
    assign drop = head_void[c] && (!owed[c] || grant[c]);

    // The pop arrives late from the join, so it picks between sums formed
    // without it
    assign taken_add = taken_q[c] + num_takes;
    assign count_add = count_q[c] + num_writes;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        rd_ptr_q[c] <= '0;
        wr_ptr_q[c] <= '0;
        count_q[c]  <= '0;
        taken_q[c]  <= '0;
        void_q[c]   <= '0;
      end else begin
        rd_ptr_q[c] <= rd_ptr_q[c] + PtrW'(pop || drop);
        wr_ptr_q[c] <= wr_ptr_q[c] + PtrW'(num_writes);
        count_q[c]  <= (pop || drop) ? count_add - CountW'(1) : count_add;
        taken_q[c]  <= (pop || drop) ? taken_add - CountW'(1) : taken_add;
        if (flush) begin
          void_q[c] <= '1;
        end else begin
          if (stale) void_q[c][rd_ptr_q[c]] <= 1'b1;
          if (write0) void_q[c][wr_ptr_q[c]] <= wr_void_q[0];
          if (write1) void_q[c][slot1] <= wr_void_q[1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write0) mem_q[c][wr_ptr_q[c]] <= wr_result_q[0];
      if (write1) mem_q[c][slot1] <= wr_result_q[1];
    end

    `SL_ASSERT(a_taken_bound, taken_q[c] <= CountW'(Depth), clk_i, rst_n_i)
    `SL_ASSERT(a_taken_staged, taken_q[c] == count_q[c] + num_writes, clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_pop_void, pop && head_void[c], clk_i, rst_n_i)
  end

  // ===========================================================================
  // Failed outcomes
  // ===========================================================================

  // The lowest context with an on-time void head takes the outcome register
  // when it is free. Voids come only from resets and stale results, so the
  // fixed order starves no context for long.
  assign failed_free = !failed_valid_q || failed_ready_i;

  always_comb begin
    logic [NumCtx-1:0] lower;
    lower = owed << 1;
    for (int unsigned span = 1; span < NumCtx; span = span * 2) begin
      lower = lower | (lower << span);
    end
    grant = failed_free ? (owed & ~lower) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      failed_valid_q <= 1'b0;
      failed_q       <= '0;
    end else if (failed_free) begin
      failed_valid_q <= owed != '0;
      failed_q       <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (grant[c]) begin
          failed_q <= '{
              stream: mem_q[c][rd_ptr_q[c]].stream,
              pending: 1'b1,
              window: mem_q[c][rd_ptr_q[c]].wd_window,
              reason: DropFrameErr
          };
        end
      end
    end
  end

  assign failed_valid_o = failed_valid_q;
  assign failed_o       = failed_q;

  // ===========================================================================
  // Read port
  // ===========================================================================

  assign rd_valid_o     = head_valid_o[rd_ctx_i];
  assign rd_result_o    = mem_q[rd_ctx_i][rd_ptr_q[rd_ctx_i]];

  // Head of every context, for the frame number match of the join
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      head_valid_o[c] = (count_q[c] != '0) && !head_void[c];
      head_num_o[c]   = mem_q[c][rd_ptr_q[c]].frame_num;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_pop_valid, rd_pop_i |-> rd_valid_o, clk_i, rst_n_i)
  `SL_ASSERT(a_void_valid, rd_void_i |-> rd_valid_o, clk_i, rst_n_i)
  `SL_ASSERT(a_grant_one, $onehot0(grant), clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_failed_hold, failed_valid_o, failed_ready_i, failed_o, clk_i, rst_n_i)
  // Lane copies, because Verilator takes no $stable of an unpacked element
  sl_cls_out_t lane0_res;
  sl_cls_out_t lane1_res;

  assign lane0_res = res_i[0];
  assign lane1_res = res_i[1];

  `SL_ASSERT_HANDSHAKE(a_lane0_hold, res_valid_i[0], res_ready_o[0], lane0_res, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_lane1_hold, res_valid_i[1], res_ready_o[1], lane1_res, clk_i, rst_n_i)

endmodule
