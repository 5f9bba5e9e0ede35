// =============================================================================
// sl_seq_regs.sv: sequence unit register access and timer tick
// =============================================================================

`include "sl_assert.svh"

module sl_seq_regs
  import sl_pkg::*;
  import sl_seq_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_n_i,
    // configuration bus
    input  sl_cfg_req_t        cfg_req_i,
    output sl_cfg_rsp_t        cfg_rsp_o,
    // accesses through the pipeline
    output logic               acc_valid_o,
    output seq_acc_t           acc_o,
    input  logic               acc_taken_i,
    input  logic               rd_valid_i,
    input  logic        [31:0] rd_data_i,
    // recovery timer tick
    output logic               tick_o
);

  localparam int unsigned StreamFieldW = 11;

  typedef enum logic [1:0] {
    DecError,
    DecTick,
    DecPipe
  } decode_e;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  decode_e                     decode;
  seq_acc_t                    decode_acc;
  logic     [    CfgAddrW-1:0] addr;
  logic     [StreamFieldW-1:0] stream_field;
  logic     [             7:0] count_field;
  logic     [             5:0] offset;
  logic     [    HistLenW-1:0] len_field;

  assign addr         = cfg_req_i.addr;
  assign stream_field = addr[16:6];
  assign count_field  = addr[13:6];
  assign offset       = addr[5:0];
  assign len_field    = cfg_req_i.wdata[CtrlLenLsb+:HistLenW];

  // Stream words at 0x20000 + s * 0x40 + 0x38 and 0x3C, stream counters at
  // 0x60000 + s * 0x40 + 0x20 to 0x38, and SEQ_TICK at 0x300
  always_comb begin
    decode = DecError;
    decode_acc = '0;
    decode_acc.write = cfg_req_i.write;
    decode_acc.stream = addr[6+:StreamW];
    decode_acc.count = offset[2+:CountIdxW];
    decode_acc.ctrl.hist_len  = (len_field > HistLenW'(MaxHistory)) ? HistLenW'(MaxHistory)
                                                                     : len_field;
    decode_acc.ctrl.timeout = cfg_req_i.wdata[CtrlTimeoutLsb+:TimeoutW];
    decode_acc.reg_kind = AccCtrl;

    if (addr[1:0] != 2'b00) begin
      decode = DecError;
    end else if (addr[19:8] == PageTick) begin
      if (addr[7:0] == OffTick) decode = DecTick;
    end else if (addr[19:17] == RegionStream) begin
      if (32'(stream_field) < NumStreams) begin
        if (offset == OffCtrl) begin
          decode              = DecPipe;
          decode_acc.reg_kind = AccCtrl;
        end else if (offset == OffStatus && !cfg_req_i.write) begin
          decode              = DecPipe;
          decode_acc.reg_kind = AccStatus;
        end
      end
    end else if (addr[19:16] == RegionCount && addr[15:14] == 2'b00) begin
      if (32'(count_field) < NumStreams && offset >= OffCountBase && offset < OffStatus &&
          !cfg_req_i.write) begin
        decode              = DecPipe;
        decode_acc.reg_kind = AccCount;
      end
    end
  end

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  logic                      busy_q;
  logic                      answered_q;
  logic                      pending_q;
  seq_acc_t                  acc_q;
  logic                      accept;
  logic                      tick_write;
  sl_cfg_rsp_t               rsp_q;
  logic        [TickNsW-1:0] tick_ns_q;

  assign accept     = cfg_req_i.valid && !busy_q && !answered_q;
  assign tick_write = accept && (decode == DecTick) && cfg_req_i.write;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q     <= 1'b0;
      answered_q <= 1'b0;
      pending_q  <= 1'b0;
      rsp_q      <= '0;
    end else begin
      if (accept) busy_q <= 1'b1;
      else if (cfg_rsp_o.done) busy_q <= 1'b0;
      if (cfg_rsp_o.done) answered_q <= 1'b1;
      else if (!cfg_req_i.valid) answered_q <= 1'b0;

      if (accept && decode == DecPipe) pending_q <= 1'b1;
      else if (acc_taken_i) pending_q <= 1'b0;

      rsp_q <= '0;
      if (accept && decode != DecPipe) begin
        rsp_q.done  <= 1'b1;
        rsp_q.err   <= decode == DecError;
        rsp_q.rdata <= (decode == DecTick && !cfg_req_i.write) ? tick_ns_q : '0;
      end else if (rd_valid_i) begin
        rsp_q.done  <= 1'b1;
        rsp_q.rdata <= acc_q.write ? '0 : rd_data_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) acc_q <= decode_acc;
  end

  assign cfg_rsp_o   = rsp_q;
  assign acc_valid_o = pending_q;
  assign acc_o       = acc_q;

  // ===========================================================================
  // Timer tick
  // ===========================================================================

  // The cycle count of the period is kept in half nanoseconds, five per
  // cycle. Cycle c of a period ends it when 5c >= 2 * SEQ_TICK - 2, which
  // gives round(SEQ_TICK / 2.5) cycles, and one cycle for SEQ_TICK of 1 ns.
  logic                run_q;
  logic [TickAccW-1:0] thr_q;
  logic [TickAccW-1:0] count_q;
  logic                tick_q;
  logic                period_end;

  assign period_end = run_q && (count_q >= thr_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tick_ns_q <= TickNsReset;
      run_q     <= 1'b1;
      thr_q     <= TickAccW'({TickNsReset, 1'b0}) - TickAccW'(2);
      count_q   <= TickAccW'(HalfNsPerCycle);
      tick_q    <= 1'b0;
    end else if (tick_write) begin
      tick_ns_q <= cfg_req_i.wdata;
      run_q     <= cfg_req_i.wdata != '0;
      thr_q     <= TickAccW'({cfg_req_i.wdata, 1'b0}) - TickAccW'(2);
      count_q   <= TickAccW'(HalfNsPerCycle);
      tick_q    <= 1'b0;
    end else begin
      count_q <= (period_end || !run_q) ? TickAccW'(HalfNsPerCycle)
                                        : count_q + TickAccW'(HalfNsPerCycle);
      tick_q <= period_end;
    end
  end

  assign tick_o = tick_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_done_pulse, cfg_rsp_o.done |=> !cfg_rsp_o.done, clk_i, rst_n_i)
  `SL_ASSERT(a_done_requested, cfg_rsp_o.done |-> cfg_req_i.valid, clk_i, rst_n_i)
  `SL_ASSERT(a_taken_pending, acc_taken_i |-> pending_q, clk_i, rst_n_i)
  `SL_ASSERT(a_read_waited, rd_valid_i |-> busy_q && !pending_q, clk_i, rst_n_i)
  `SL_ASSERT(a_answer_time, busy_q && !cfg_rsp_o.done |-> cfg_req_i.valid, clk_i, rst_n_i)

endmodule
