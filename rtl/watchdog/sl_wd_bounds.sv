// =============================================================================
// sl_wd_bounds.sv: bounds of windows closed with pending frames
// =============================================================================

`include "sl_assert.svh"

module sl_wd_bounds
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    input  logic [DeadlineW-1:0] now_i,
    input  logic                 flush_i,
    input  logic                 push_valid_i,
    input  logic [  StreamW-1:0] push_stream_i,
    input  logic [   WdWinW-1:0] push_tag_i,
    input  logic [DeadlineW-1:0] push_time_i,
    output logic                 push_ready_o,
    output logic                 expire_valid_o,
    output logic [  StreamW-1:0] expire_stream_o,
    output logic [   WdWinW-1:0] expire_tag_o
);

  // Bounds are pushed in the order the windows are served, which follows
  // their closes closely, so the oldest bound is always at the head. A stream
  // has at most two bounds running, because its period is at least 1,024 ns.
  localparam int unsigned Depth = 2 * NumStreams;
  localparam int unsigned IndexW = $clog2(Depth);

  typedef struct packed {
    logic [StreamW-1:0]   stream;
    logic [WdWinW-1:0]    tag;
    logic [DeadlineW-1:0] deadline;
  } bound_t;

  logic   [   IndexW-1:0] wptr_q;
  logic   [   IndexW-1:0] rptr_q;
  logic   [     IndexW:0] count_q;
  logic                   pushed_q;
  logic                   fetch_q;
  logic                   head_valid_q;
  bound_t                 head_q;
  bound_t                 rdata;
  logic                   push;
  logic                   fetch;
  logic                   due;
  logic   [DeadlineW-1:0] late_by;
  bound_t                 wdata;

  // A push is counted a cycle later, which keeps the late push handshake off
  // the count's carry chain. Ready counts the push of the last cycle, and a
  // bound is fetched no sooner than a cycle after its write.
  assign push_ready_o = (count_q != (IndexW + 1)'(Depth)) &&
      !(pushed_q && count_q == (IndexW + 1)'(Depth - 1)) && !flush_i;
  assign push = push_valid_i && push_ready_o;
  assign fetch = !flush_i && !head_valid_q && !fetch_q && (count_q != '0);
  assign late_by = now_i - head_q.deadline;
  assign due = head_valid_q && !late_by[DeadlineW-1];

  always_comb begin
    wdata.stream   = push_stream_i;
    wdata.tag      = push_tag_i;
    wdata.deadline = push_time_i;
  end

  sl_ram_1r1w #(
      .Width($bits(bound_t)),
      .Depth(Depth)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wptr_q),
      .wdata_i(wdata),
      .re_i   (fetch),
      .raddr_i(rptr_q),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wptr_q       <= '0;
      rptr_q       <= '0;
      count_q      <= '0;
      pushed_q     <= 1'b0;
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (flush_i) begin
      wptr_q       <= '0;
      rptr_q       <= '0;
      count_q      <= '0;
      pushed_q     <= 1'b0;
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wptr_q <= wptr_q + IndexW'(1);
      end
      if (fetch) begin
        rptr_q <= rptr_q + IndexW'(1);
      end
      pushed_q <= push;
      count_q  <= count_q + (IndexW + 1)'(pushed_q) - (IndexW + 1)'(fetch);
      fetch_q  <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (due) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      head_q <= rdata;
    end
  end

  assign expire_valid_o  = due;
  assign expire_stream_o = head_q.stream;
  assign expire_tag_o    = head_q.tag;

  `SL_ASSERT_NEVER(a_fetch_and_head, fetch_q && head_valid_q, clk_i, rst_n_i)
  `SL_ASSERT(a_count_in_range, count_q + (IndexW + 1)'(pushed_q) <= (IndexW + 1)'(Depth), clk_i,
             rst_n_i)

endmodule
