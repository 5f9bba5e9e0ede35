// =============================================================================
// sl_wd_regs.sv: watchdog registers and stream configuration
// =============================================================================

`include "sl_assert.svh"

module sl_wd_regs
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  sl_cfg_req_t                   cfg_req_i,
    output sl_cfg_rsp_t                   cfg_rsp_o,
    // Stream settings
    output logic         [NumStreams-1:0] enable_o,
    output logic         [NumStreams-1:0] critical_o,
    output logic         [   ThreshW-1:0] thresh_o       [NumStreams],
    input  logic         [NumStreams-1:0] armed_i,
    output logic         [   StreamW-1:0] miss_raddr_o,
    input  logic         [     MissW-1:0] miss_rdata_i,
    // Commit of a stream's words
    output logic                          commit_valid_o,
    output logic         [   StreamW-1:0] commit_stream_o,
    output logic                          commit_enable_o,
    output sl_wd_sched_t                  commit_sched_o,
    // Alarm
    input  logic                          alarm_set_i,
    input  logic         [   StreamW-1:0] alarm_stream_i,
    output logic                          alarm_o,
    // Counters and the event log
    output logic                          cnt_rd_valid_o,
    output sl_wd_cnt_t                    cnt_rd_addr_o,
    input  logic                          cnt_rd_done_i,
    input  logic         [          31:0] cnt_rd_data_i,
    output logic                          log_on_time_o,
    output logic                          rptr_we_o,
    output logic         [   LogIdxW-1:0] rptr_o,
    input  logic         [   LogIdxW-1:0] wptr_i,
    input  logic         [   LogIdxW-1:0] rptr_i,
    input  logic                          full_i,
    input  logic         [          31:0] overflow_i,
    output logic                          log_rd_valid_o,
    output logic         [   LogIdxW-1:0] log_rd_index_o,
    input  logic                          log_rd_done_i,
    input  logic         [         127:0] log_rd_data_i
);

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [11:0] GlobalPage = 12'h001;
  localparam logic [7:0] OffCtrl = 8'h00;
  localparam logic [7:0] OffAlarm = 8'h04;
  localparam logic [7:0] OffWptr = 8'h10;
  localparam logic [7:0] OffRptr = 8'h14;
  localparam logic [7:0] OffOverflow = 8'h18;

  localparam logic [5:0] OffStartLo = 6'h20;
  localparam logic [5:0] OffStartHi = 6'h24;
  localparam logic [5:0] OffPeriod = 6'h28;
  localparam logic [5:0] OffWindow = 6'h2C;
  localparam logic [5:0] OffCtrlS = 6'h30;
  localparam logic [5:0] OffStatus = 6'h34;

  localparam logic [3:0] RegionCount = 4'h6;
  localparam logic [6:0] LogBlock = 7'h38;
  localparam int unsigned StreamIndexW = 11;
  localparam int unsigned CountIndexW = 8;
  localparam int unsigned NumWords = 4;

  typedef enum logic [3:0] {
    AccError,
    AccCtrl,
    AccAlarm,
    AccWptr,
    AccRptr,
    AccOverflow,
    AccStage,
    AccCtrlS,
    AccStatus,
    AccCounter,
    AccLog
  } access_e;

  typedef enum logic [2:0] {
    StIdle,
    StStageRead,
    StCommitRead,
    StCommit,
    StCounter,
    StLog,
    StReply
  } state_e;

  // ===========================================================================
  // Request register and decode
  // ===========================================================================

  sl_cfg_req_t req_q;
  sl_cfg_rsp_t rsp_q;

  sl_cfg_req u_req (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .cfg_req_i(cfg_req_i),
      .done_i   (rsp_q.done),
      .req_o    (req_q)
  );

  logic    [StreamIndexW-1:0] stream_index;
  logic    [ CountIndexW-1:0] count_index;
  logic    [     StreamW-1:0] stream_sel;
  access_e                    access;
  access_e                    access_q;

  assign stream_index = req_q.addr[16:6];
  assign count_index  = req_q.addr[13:6];

  always_comb begin
    access     = AccError;
    stream_sel = stream_index[StreamW-1:0];
    if (req_q.addr[19:8] == GlobalPage) begin
      unique case (req_q.addr[7:0])
        OffCtrl:     access = AccCtrl;
        OffAlarm:    access = AccAlarm;
        OffWptr:     access = req_q.write ? AccError : AccWptr;
        OffRptr:     access = AccRptr;
        OffOverflow: access = req_q.write ? AccError : AccOverflow;
        default:     access = AccError;
      endcase
    end else if (req_q.addr[19:17] == 3'b001 && stream_index < StreamIndexW'(NumStreams)) begin
      unique case (req_q.addr[5:0])
        OffStartLo, OffStartHi, OffPeriod, OffWindow: access = AccStage;
        OffCtrlS: access = AccCtrlS;
        OffStatus: access = req_q.write ? AccError : AccStatus;
        default: access = AccError;
      endcase
    end else if (req_q.addr[19:16] == RegionCount && req_q.addr[15:14] == '0 &&
                 {1'b0, count_index} < (CountIndexW + 1)'(NumStreams)) begin
      stream_sel = count_index[StreamW-1:0];
      if (!req_q.write && req_q.addr[5] == 1'b0 && req_q.addr[4:2] < 3'(CntUsed)) begin
        access = AccCounter;
      end
    end else if (req_q.addr[19:13] == LogBlock) begin
      access = req_q.write ? AccError : AccLog;
    end
    if (req_q.addr[1:0] != 2'b00) begin
      access = AccError;
    end
  end

  // ===========================================================================
  // Staging words
  // ===========================================================================

  // START_LO, START_HI, PERIOD and WINDOW, one RAM each. A word never written
  // reads zero.
  state_e                                state_q;
  logic                                  accept;
  logic   [NumWords-1:0]                 stage_req;
  logic   [NumWords-1:0]                 stage_we;
  logic   [        31:0]                 stage_rdata    [NumWords];
  logic   [NumWords-1:0][NumStreams-1:0] stage_set_q;
  logic   [NumWords-1:0]                 stage_set_rd_q;
  logic   [ StreamW-1:0]                 stream_q;
  logic   [         1:0]                 word_q;

  assign accept = req_q.valid && !rsp_q.done && (state_q == StIdle);

  always_comb begin
    stage_req = '0;
    stage_we  = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (accept && access == AccStage && req_q.addr[3:2] == 2'(w)) begin
        stage_req[w] = 1'b1;
        stage_we[w]  = req_q.write;
      end
      if (accept && access == AccCtrlS && req_q.write) begin
        stage_req[w] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w < NumWords; w++) begin : g_stage
    sl_ram_1rw #(
        .Width(32),
        .Depth(NumStreams)
    ) u_stage (
        .clk_i  (clk_i),
        .req_i  (stage_req[w]),
        .we_i   (stage_we[w]),
        .addr_i (stream_sel),
        .wdata_i(req_q.wdata),
        .rdata_o(stage_rdata[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_set_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWords; w++) begin
        if (stage_we[w]) begin
          stage_set_q[w][stream_sel] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stream_q <= stream_sel;
      access_q <= access;
      word_q   <= req_q.addr[3:2];
      for (int unsigned w = 0; w < NumWords; w++) begin
        stage_set_rd_q[w] <= stage_set_q[w][stream_sel];
      end
    end
  end

  logic [31:0] stage_word[NumWords];

  always_comb begin
    for (int unsigned w = 0; w < NumWords; w++) begin
      stage_word[w] = stage_set_rd_q[w] ? stage_rdata[w] : '0;
    end
  end

  // ===========================================================================
  // Committed settings
  // ===========================================================================

  // A commit with the period or window out of range stores enable 0
  logic [NumStreams-1:0] enable_q;
  logic [NumStreams-1:0] critical_q;
  logic [   ThreshW-1:0] thresh_q      [NumStreams];
  logic [   ThreshW-1:0] ctrl_thresh_q;
  logic [           1:0] ctrl_q;
  logic                  sched_ok;
  logic [          31:0] period;
  logic [          31:0] width;

  assign period = stage_word[2];
  assign width = stage_word[3];
  assign sched_ok = (period >= PeriodMin) && (period <= PeriodMax) && (width != '0) &&
      (width < period);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      enable_q   <= '0;
      critical_q <= '0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        thresh_q[s] <= '0;
      end
    end else if (state_q == StCommit) begin
      enable_q[stream_q]   <= ctrl_q[0] && sched_ok;
      critical_q[stream_q] <= ctrl_q[1];
      thresh_q[stream_q]   <= ctrl_thresh_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctrl_q        <= req_q.wdata[1:0];
      ctrl_thresh_q <= req_q.wdata[15:8];
    end
  end

  assign enable_o        = enable_q;
  assign critical_o      = critical_q;
  assign thresh_o        = thresh_q;
  assign commit_valid_o  = (state_q == StCommit);
  assign commit_stream_o = stream_q;
  assign commit_enable_o = ctrl_q[0] && sched_ok;
  assign commit_sched_o  = '{start: {stage_word[1], stage_word[0]}, period: period, width: width};

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic               log_on_time_q;
  logic               alarm_q;
  logic [StreamW-1:0] alarm_stream_q;
  logic               alarm_clear;

  assign alarm_clear = accept && access == AccAlarm && req_q.write && req_q.wdata[0];

  // A new alarm in the cycle of the clear keeps the alarm raised
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      log_on_time_q  <= 1'b0;
      alarm_q        <= 1'b0;
      alarm_stream_q <= '0;
    end else begin
      if (accept && access == AccCtrl && req_q.write) begin
        log_on_time_q <= req_q.wdata[0];
      end
      if (alarm_set_i) begin
        alarm_q <= 1'b1;
        if (!alarm_q || alarm_clear) begin
          alarm_stream_q <= alarm_stream_i;
        end
      end else if (alarm_clear) begin
        alarm_q        <= 1'b0;
        alarm_stream_q <= '0;
      end
    end
  end

  assign log_on_time_o = log_on_time_q;
  assign alarm_o       = alarm_q;
  assign rptr_we_o     = accept && access == AccRptr && req_q.write;
  assign rptr_o        = req_q.wdata[LogIdxW-1:0];

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  sl_cfg_rsp_t        rsp_d;
  state_e             state_d;
  logic        [31:0] read_word;

  assign miss_raddr_o   = stream_q;
  assign cnt_rd_valid_o = accept && access == AccCounter;
  assign cnt_rd_addr_o  = '{stream: stream_sel, index: req_q.addr[4:2]};
  assign log_rd_valid_o = accept && access == AccLog;
  assign log_rd_index_o = req_q.addr[4+:LogIdxW];

  always_comb begin
    read_word = '0;
    unique case (access_q)
      AccCtrl:     read_word = {31'b0, log_on_time_q};
      AccAlarm:    read_word = {16'(alarm_stream_q), 15'b0, alarm_q};
      AccWptr:     read_word = {15'b0, full_i, 7'b0, wptr_i};
      AccRptr:     read_word = {23'b0, rptr_i};
      AccOverflow: read_word = overflow_i;
      AccCtrlS: begin
        read_word = {16'b0, thresh_q[stream_q], 6'b0, critical_q[stream_q], enable_q[stream_q]};
      end
      AccStatus:   read_word = {16'b0, miss_rdata_i, 7'b0, armed_i[stream_q]};
      default:     read_word = '0;
    endcase
  end

  always_comb begin
    state_d = state_q;
    rsp_d   = '0;
    unique case (state_q)
      StIdle: begin
        if (accept) begin
          unique case (access)
            AccError:   rsp_d = '{done: 1'b1, err: 1'b1, rdata: '0};
            AccStage: begin
              if (req_q.write) begin
                rsp_d = '{done: 1'b1, err: 1'b0, rdata: '0};
              end else begin
                state_d = StStageRead;
              end
            end
            AccCtrlS: begin
              if (req_q.write) begin
                state_d = StCommitRead;
              end else begin
                state_d = StReply;
              end
            end
            AccCounter: state_d = StCounter;
            AccLog:     state_d = StLog;
            default: begin
              if (req_q.write) begin
                rsp_d = '{done: 1'b1, err: 1'b0, rdata: '0};
              end else begin
                state_d = StReply;
              end
            end
          endcase
        end
      end
      StStageRead: begin
        rsp_d   = '{done: 1'b1, err: 1'b0, rdata: stage_word[word_q]};
        state_d = StIdle;
      end
      StCommitRead: begin
        state_d = StCommit;
      end
      StCommit: begin
        rsp_d   = '{done: 1'b1, err: 1'b0, rdata: '0};
        state_d = StIdle;
      end
      StCounter: begin
        if (cnt_rd_done_i) begin
          rsp_d   = '{done: 1'b1, err: 1'b0, rdata: cnt_rd_data_i};
          state_d = StIdle;
        end
      end
      StReply: begin
        rsp_d   = '{done: 1'b1, err: 1'b0, rdata: read_word};
        state_d = StIdle;
      end
      StLog: begin
        if (log_rd_done_i) begin
          rsp_d   = '{done: 1'b1, err: 1'b0, rdata: log_rd_data_i[32*word_q+:32]};
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= StIdle;
      rsp_q   <= '0;
    end else begin
      state_q <= state_d;
      rsp_q   <= rsp_d;
    end
  end

  assign cfg_rsp_o = rsp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_done_pulse, rsp_q.done |=> !rsp_q.done, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_rsp_known, rsp_q, clk_i, rst_n_i)

endmodule
