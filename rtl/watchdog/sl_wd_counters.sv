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
  // Copies of the source select, one per byte of the counter
  localparam int unsigned SliceW = 8;
  localparam int unsigned Slices = 32 / SliceW;

  // One-hot source of the old value; none of them gives zero
  typedef struct packed {
    logic sum_old;
    logic sum_new;
    logic store;
    logic ram;
  } src_t;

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

  // The chosen address is registered before the RAM read, the sum is formed
  // when the read data arrives, and the write is registered once more, so the
  // sum drives one register ahead of the write data of the macros.
  logic             r_step_q;
  logic             r_read_q;
  logic [AddrW-1:0] r_addr_q;
  logic             b_step_q;
  logic             b_read_q;
  logic [AddrW-1:0] b_addr_q;
  src_t             b_src_q   [Slices];
  logic [     31:0] b_old;
  logic [     31:0] b_new;
  logic             c_step_q;
  logic [AddrW-1:0] c_addr_q;
  logic [     31:0] c_new_q;
  logic [     31:0] c_old_q;
  logic [     31:0] d_new_q;
  logic [     31:0] ram_rdata;
  logic             hit_sum;
  logic             hit_store;
  src_t             r_src;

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
      c_step_q <= 1'b0;
      for (int unsigned i = 0; i < Slices; i++) begin
        b_src_q[i] <= '0;
      end
    end else begin
      if (a_step) begin
        turn_q <= a_queue + 2'd1;
      end
      r_step_q <= a_step;
      r_read_q <= a_read;
      b_step_q <= r_step_q;
      b_read_q <= r_read_q;
      c_step_q <= b_step_q;
      for (int unsigned i = 0; i < Slices; i++) begin
        b_src_q[i] <= r_src;
      end
    end
  end

  // Source of the old value
  // A counter that the step one ahead writes is taken from that step's sum,
  // the new value for a step and the old for a register read, which so sees
  // the counter before that step. The step two ahead writes the RAM in the
  // cycle of the read, so its sum is taken from the register behind the write.
  assign hit_sum   = b_step_q && (b_addr_q == r_addr_q);
  assign hit_store = c_step_q && (c_addr_q == r_addr_q);

  always_comb begin
    r_src         = '0;
    r_src.sum_old = hit_sum && r_read_q;
    r_src.sum_new = hit_sum && !r_read_q;
    r_src.store   = !hit_sum && hit_store;
    r_src.ram     = !hit_sum && !hit_store && written_q[r_addr_q];
  end

  always_ff @(posedge clk_i) begin
    r_addr_q <= a_addr;
    b_addr_q <= r_addr_q;
    c_addr_q <= b_addr_q;
    c_new_q  <= b_new;
    c_old_q  <= b_old;
    d_new_q  <= c_new_q;
  end

  // Old value and sum
  // A counter not written since reset has no source and reads zero.
  always_comb begin
    for (int unsigned i = 0; i < Slices; i++) begin
      for (int unsigned b = i * SliceW; b < (i + 1) * SliceW; b++) begin
        b_old[b] = (b_src_q[i].sum_old && c_old_q[b]) || (b_src_q[i].sum_new && c_new_q[b]) ||
            (b_src_q[i].store && d_new_q[b]) || (b_src_q[i].ram && ram_rdata[b]);
      end
    end
  end

  assign b_new = b_old + 32'd1;

  sl_ram_1r1w #(
      .Width(32),
      .Depth(NumStreams * NumCounters)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (c_step_q),
      .waddr_i(c_addr_q),
      .wdata_i(c_new_q),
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

  `SL_ASSERT(a_src_onehot, $onehot0(b_src_q[0]), clk_i, rst_n_i)
  `SL_ASSERT(a_src_sum,
             b_src_q[0].sum_old || b_src_q[0].sum_new |-> c_step_q && c_addr_q == b_addr_q, clk_i,
             rst_n_i)
  `SL_ASSERT(a_src_store, b_src_q[0].store |-> !c_step_q || c_addr_q != b_addr_q, clk_i, rst_n_i)

endmodule
