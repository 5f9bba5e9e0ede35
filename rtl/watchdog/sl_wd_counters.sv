// =============================================================================
// sl_wd_counters.sv: per-stream verdict counters
// =============================================================================

`include "sl_assert.svh"

module sl_wd_counters
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_n_i,
    // Steps: two verdict lanes, the service engine and dropped outcomes
    input  logic       [ 3:0] step_valid_i,
    input  sl_wd_cnt_t        step_i         [4],
    output logic              service_ready_o,
    // Register reads
    input  logic              rd_valid_i,
    input  sl_wd_cnt_t        rd_addr_i,
    output logic              rd_done_o,
    output logic       [31:0] rd_data_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned AddrW = StreamW + CntIdxW;
  localparam int unsigned ServiceQueue = 2;

  // ===========================================================================
  // Step queues
  // ===========================================================================

  logic       [3:0] queue_ready;
  logic       [3:0] queue_valid;
  logic       [3:0] queue_pop;
  sl_wd_cnt_t       queue_head  [4];

  for (genvar q = 0; q < 4; q++) begin : g_queue
    sl_wd_fifo #(
        .T    (sl_wd_cnt_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .flush_i(1'b0),
        .push_i (step_valid_i[q]),
        .data_i (step_i[q]),
        .ready_o(queue_ready[q]),
        .pop_i  (queue_pop[q]),
        .valid_o(queue_valid[q]),
        .data_o (queue_head[q])
    );
  end

  assign service_ready_o = queue_ready[ServiceQueue];

  // ===========================================================================
  // Counters written since reset
  // ===========================================================================

  // The RAM is not cleared. A counter reads zero until its first step, which
  // writes it whole, so steps are taken from the first cycle after reset.
  logic [NumStreams*NumCounters-1:0] written_q;

  // ===========================================================================
  // Read, add and write
  // ===========================================================================

  // A register read takes the RAM port ahead of the steps. The steps take
  // turns in a fixed rotation.
  logic [                       1:0] turn_q;
  logic                              a_step;
  logic [                       1:0] a_queue;
  logic [                 AddrW-1:0] a_addr;
  logic                              a_read;

  always_comb begin
    a_step  = 1'b0;
    a_queue = turn_q;
    for (int unsigned k = 0; k < 4; k++) begin
      logic [1:0] q;
      q = turn_q + 2'(k);
      if (!a_step && queue_valid[q]) begin
        a_step  = 1'b1;
        a_queue = q;
      end
    end
    a_read = rd_valid_i;
    if (a_read) begin
      a_step = 1'b0;
    end
    queue_pop = '0;
    queue_pop[a_queue] = a_step;
    a_addr = a_read ? {rd_addr_i.stream, rd_addr_i.index} :
        {queue_head[a_queue].stream, queue_head[a_queue].index};
  end

  // The chosen address is registered before the RAM read
  logic             r_step_q;
  logic             r_read_q;
  logic [AddrW-1:0] r_addr_q;
  logic             b_step_q;
  logic             b_read_q;
  logic [AddrW-1:0] b_addr_q;
  logic             b_fwd_q;
  logic             b_blank_q;
  logic [     31:0] b_old;
  logic [     31:0] b_new;
  logic [     31:0] last_new_q;
  logic [     31:0] last_old_q;
  logic [     31:0] ram_rdata;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      written_q <= '0;
    end else if (b_step_q) begin
      written_q[b_addr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      turn_q   <= '0;
      r_step_q <= 1'b0;
      r_read_q <= 1'b0;
      b_step_q <= 1'b0;
      b_read_q <= 1'b0;
    end else begin
      if (a_step) begin
        turn_q <= a_queue + 2'd1;
      end
      r_step_q <= a_step;
      r_read_q <= a_read;
      b_step_q <= r_step_q;
      b_read_q <= r_read_q;
    end
  end

  // A read of the counter that is being written in the same cycle takes the
  // value from the write stage: the new value for a step, the old for a
  // register read, which so sees the counter before that step
  always_ff @(posedge clk_i) begin
    r_addr_q   <= a_addr;
    b_addr_q   <= r_addr_q;
    b_fwd_q    <= b_step_q && (b_addr_q == r_addr_q);
    b_blank_q  <= !written_q[r_addr_q];
    last_new_q <= b_new;
    last_old_q <= b_old;
  end

  always_comb begin
    if (b_fwd_q) begin
      b_old = b_read_q ? last_old_q : last_new_q;
    end else if (b_blank_q) begin
      b_old = '0;
    end else begin
      b_old = ram_rdata;
    end
  end

  assign b_new = b_old + 32'd1;

  sl_ram_1r1w #(
      .Width(32),
      .Depth(NumStreams * NumCounters)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (b_step_q),
      .waddr_i(b_addr_q),
      .wdata_i(b_new),
      .re_i   (r_step_q || r_read_q),
      .raddr_i(r_addr_q),
      .rdata_o(ram_rdata)
  );

  assign rd_done_o = b_read_q;
  assign rd_data_o = b_old;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar q = 0; q < 4; q++) begin : g_checks
    `SL_ASSERT_NEVER(a_step_lost, step_valid_i[q] && !queue_ready[q], clk_i, rst_n_i)
  end

endmodule
