// =============================================================================
// sl_qm_free.sv: release requests, flush arbitration and credit
// =============================================================================

`include "sl_assert.svh"

module sl_qm_free
  import sl_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    // enqueue pipeline
    input  logic                          enq_valid_i,
    input  sl_free_req_t                  enq_i,
    input  logic         [           2:0] pipe_next_i,
    output logic                          issue_ok_o,
    // flush walks
    input  logic         [  NumPorts-1:0] flush_req_i,
    output logic         [  NumPorts-1:0] flush_grant_o,
    input  logic         [  NumPorts-1:0] flush_valid_i,
    input  sl_desc_t                      flush_desc_i  [NumPorts],
    input  logic         [FrameCellW-1:0] flush_ncells_i[NumPorts],
    // release port
    output logic                          free_valid_o,
    output sl_free_req_t                  free_o,
    input  logic                          free_ready_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned UsedW = CountW + 2;

  // ===========================================================================
  // Credit
  // ===========================================================================

  // Every frame past the join and every flush read in flight holds a slot, so
  // the pipeline behind the join never stalls. A new frame or flush read is
  // started only with two slots to spare, which covers both in one cycle.
  // The check is made on the state of the next cycle and registered, because
  // the flush grant must reach the ring read addresses in the same cycle.
  logic [CountW-1:0] count_q;
  logic [       1:0] flush_inflight_q;
  logic              credit_ok_q;
  logic [       2:0] pipe_count_q;
  logic [CountW-1:0] count_next;
  logic [       1:0] inflight_next;
  logic [ UsedW-1:0] used;
  logic [ UsedW-1:0] used_next;
  logic              flush_issue;
  logic              flush_any;
  logic              pop;

  assign used_next  = UsedW'(count_next) + UsedW'(pipe_next_i) + UsedW'(inflight_next);
  assign issue_ok_o = credit_ok_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      credit_ok_q  <= 1'b1;
      pipe_count_q <= '0;
    end else begin
      credit_ok_q  <= used_next <= UsedW'(Depth - 2);
      pipe_count_q <= pipe_next_i;
    end
  end

  // Slots in use, for the assertions
  assign used = UsedW'(count_q) + UsedW'(pipe_count_q) + UsedW'(flush_inflight_q);

  // ===========================================================================
  // Flush arbitration
  // ===========================================================================

  logic [NumPorts-1:0] rr_mask_q;
  logic [NumPorts-1:0] req_masked;
  logic [NumPorts-1:0] grant;

  always_comb begin
    req_masked = flush_req_i & rr_mask_q;
    grant = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (flush_req_i[p]) grant = NumPorts'(1) << p;
    end
    if (req_masked != '0) begin
      grant = '0;
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (req_masked[p]) grant = NumPorts'(1) << p;
      end
    end
  end

  assign flush_issue   = credit_ok_q && (flush_req_i != '0);
  assign flush_grant_o = flush_issue ? grant : '0;

  assign inflight_next = flush_inflight_q + 2'(flush_issue) - 2'(flush_valid_i != '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rr_mask_q        <= '1;
      flush_inflight_q <= '0;
    end else begin
      if (flush_issue) rr_mask_q <= ~((grant << 1) - NumPorts'(1));
      flush_inflight_q <= inflight_next;
    end
  end

  // ===========================================================================
  // Release FIFO, two writes per cycle
  // ===========================================================================

  sl_free_req_t            mem_q      [Depth];
  logic         [PtrW-1:0] rd_ptr_q;
  logic         [PtrW-1:0] wr_ptr_q;
  sl_free_req_t            flush_req;
  logic         [PtrW-1:0] flush_slot;

  always_comb begin
    flush_any = flush_valid_i != '0;
    flush_req = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (flush_valid_i[p]) begin
        flush_req.head      = flush_desc_i[p].head;
        flush_req.ncells    = flush_ncells_i[p];
        flush_req.multicast = flush_desc_i[p].multicast;
      end
    end
  end

  assign pop        = free_valid_o && free_ready_i;
  assign flush_slot = wr_ptr_q + PtrW'(enq_valid_i);
  assign count_next = count_q + CountW'(enq_valid_i) + CountW'(flush_any) - CountW'(pop);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      wr_ptr_q <= wr_ptr_q + PtrW'(enq_valid_i) + PtrW'(flush_any);
      count_q  <= count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid_i) mem_q[wr_ptr_q] <= enq_i;
    if (flush_any) mem_q[flush_slot] <= flush_req;
  end

  assign free_valid_o = count_q != '0;
  assign free_o       = mem_q[rd_ptr_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_count_bound, count_q <= CountW'(Depth), clk_i, rst_n_i)
  `SL_ASSERT(a_credit, credit_ok_q == (used <= UsedW'(Depth - 2)), clk_i, rst_n_i)
  `SL_ASSERT(a_flush_onehot, $onehot0(flush_valid_i), clk_i, rst_n_i)
  `SL_ASSERT(a_grant_onehot, $onehot0(flush_grant_o), clk_i, rst_n_i)
  `SL_ASSERT(a_inflight_bound, flush_inflight_q <= 2'd2, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_free_hold, free_valid_o, free_ready_i, free_o, clk_i, rst_n_i)

endmodule
