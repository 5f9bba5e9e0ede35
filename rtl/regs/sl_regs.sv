// =============================================================================
// sl_regs.sv: register port, global registers and configuration bus
// =============================================================================

`include "sl_assert.svh"

module sl_regs
  import sl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_n_i,
    input  logic         [AxiAddrW-1:0] s_axil_awaddr_i,
    input  logic         [         2:0] s_axil_awprot_i,
    input  logic                        s_axil_awvalid_i,
    output logic                        s_axil_awready_o,
    input  logic         [        31:0] s_axil_wdata_i,
    input  logic         [         3:0] s_axil_wstrb_i,
    input  logic                        s_axil_wvalid_i,
    output logic                        s_axil_wready_o,
    output logic         [         1:0] s_axil_bresp_o,
    output logic                        s_axil_bvalid_o,
    input  logic                        s_axil_bready_i,
    input  logic         [AxiAddrW-1:0] s_axil_araddr_i,
    input  logic         [         2:0] s_axil_arprot_i,
    input  logic                        s_axil_arvalid_i,
    output logic                        s_axil_arready_o,
    output logic         [        31:0] s_axil_rdata_o,
    output logic         [         1:0] s_axil_rresp_o,
    output logic                        s_axil_rvalid_o,
    input  logic                        s_axil_rready_i,
    output sl_cfg_req_t                 cfg_req_o       [NumCfgTargets],
    input  sl_cfg_rsp_t                 cfg_rsp_i       [NumCfgTargets],
    output sl_port_cfg_t                port_cfg_o,
    output logic         [NumPorts-1:0] estop_mask_o,
    output logic         [        31:0] rearm_thresh_o,
    input  logic         [CellCntW-1:0] free_count_i,
    input  logic         [NumPorts-1:0] port_up_i,
    input  logic         [NumPorts-1:0] time_locked_i,
    input  logic         [  EpochW-1:0] time_epoch_i,
    input  logic         [  NumIrq-1:0] irq_event_i,
    input  logic                        estop_received_i,
    output logic                        irq_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  typedef logic [AxiAddrW-1:0] addr_t;

  // Global registers
  localparam addr_t AddrId = 20'h0_0000;
  localparam addr_t AddrVersion = 20'h0_0004;
  localparam addr_t AddrBuild0 = 20'h0_0008;
  localparam addr_t AddrBuild1 = 20'h0_000C;
  localparam addr_t AddrScratch = 20'h0_0010;
  localparam addr_t AddrIrqStatus = 20'h0_0020;
  localparam addr_t AddrIrqEnable = 20'h0_0024;
  localparam addr_t AddrMaxFrameLen = 20'h0_0030;
  localparam addr_t AddrEstopDaLo = 20'h0_0034;
  localparam addr_t AddrEstopDaHi = 20'h0_0038;
  localparam addr_t AddrEstopCtrl = 20'h0_003C;
  localparam addr_t AddrEstopMask = 20'h0_0040;
  localparam addr_t AddrFreeCells = 20'h0_0044;
  localparam addr_t AddrPortStatus = 20'h0_0048;
  localparam addr_t AddrEstopReceived = 20'h0_004C;
  localparam addr_t AddrTimeStepThresh = 20'h0_0050;
  localparam addr_t AddrRearmThresh = 20'h0_0054;
  localparam addr_t AddrTimeStatus = 20'h0_0058;

  localparam logic [31:0] IdValue = 32'h534C_5453;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] Build0Value = {8'h00, 16'(NumStreams), 8'(NumPorts)};
  localparam logic [31:0] Build1Value = {8'h00, 8'(DescPerQueue), 16'(NumCells)};

  localparam logic [31:0] TimeStepThreshReset = 32'd8;
  localparam logic [31:0] RearmThreshReset = 32'd1024;

  // Regions, selected by address bits [19:16]
  localparam logic [3:0] RegionGlobal = 4'h0;
  localparam logic [3:0] RegionPort = 4'h1;
  localparam logic [3:0] RegionStreamLow = 4'h2;
  localparam logic [3:0] RegionStreamHigh = 4'h3;
  localparam logic [3:0] RegionGates = 4'h4;
  localparam logic [3:0] RegionCountLow = 4'h5;
  localparam logic [3:0] RegionCountHigh = 4'h6;
  localparam logic [3:0] RegionEventLog = 4'h7;

  // Port region: 1 KiB per port
  localparam int unsigned PortOffsetW = 10;
  localparam int unsigned PortIndexW = 16 - PortOffsetW;
  localparam logic [PortOffsetW-1:0] PortSchedBase = 10'h040;
  localparam logic [PortOffsetW-1:0] PortQueueBase = 10'h080;
  localparam logic [PortOffsetW-1:0] PortSchedHighBase = 10'h100;

  // Global pages of the units behind the configuration bus
  localparam logic [3:0] GlobalPageWatchdog = 4'h1;
  localparam logic [3:0] GlobalPageEstop = 4'h2;
  localparam logic [3:0] GlobalPageSeq = 4'h3;

  // Stream region: 64 bytes per stream. The upper half belongs to the
  // watchdog, except its last two words, which belong to the sequence unit.
  localparam int unsigned StreamOffsetW = 6;
  localparam int unsigned StreamIndexW = 17 - StreamOffsetW;
  localparam logic [2:0] StreamSeqWords = 3'b111;

  // Stream counters: 64 bytes per stream from 0x60000, the lower half kept
  // by the watchdog and the upper half by the sequence unit
  localparam int unsigned CountIndexW = 14 - StreamOffsetW;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam int unsigned WaitW = $clog2(CfgTimeoutCycles);
  localparam int unsigned TargetW = $clog2(NumCfgTargets);

  typedef enum logic [2:0] {
    StIdle,
    StDecode,
    StDrainWait,
    StCfg,
    StResp
  } state_e;

  typedef enum logic [1:0] {
    DecLocal,
    DecTarget,
    DecError
  } decode_e;

  // Values outside 64..2040 are clamped to the nearer limit
  function automatic logic [LenW-1:0] clamp_frame_len(logic [31:0] value);
    if (value < 32'(MinFrameBytes)) begin
      return LenW'(MinFrameBytes);
    end
    if (value > 32'(MaxFrameLimit)) begin
      return LenW'(MaxFrameLimit);
    end
    return value[LenW-1:0];
  endfunction

  // ===========================================================================
  // Channel holding registers
  // ===========================================================================

  logic                  aw_full_q;
  logic   [AxiAddrW-1:0] aw_addr_q;
  logic                  w_full_q;
  logic   [        31:0] w_data_q;
  logic   [         3:0] w_strb_q;
  logic                  ar_full_q;
  logic   [AxiAddrW-1:0] ar_addr_q;

  state_e                state_q;
  state_e                state_d;
  logic                  start_write;
  logic                  start_read;

  // A write is pending once its address and data are both held. The write
  // is served first when a write and a read are both pending.
  assign start_write = (state_q == StIdle) && aw_full_q && w_full_q;
  assign start_read  = (state_q == StIdle) && !start_write && ar_full_q;

  // The ready outputs stay low until the cycle after reset ends, so nothing
  // is taken while the unit is in reset.
  logic awready;
  logic wready;
  logic arready;
  logic out_of_reset_q;

  assign awready = out_of_reset_q && !aw_full_q;
  assign wready = out_of_reset_q && !w_full_q;
  assign arready = out_of_reset_q && !ar_full_q;

  assign s_axil_awready_o = awready;
  assign s_axil_wready_o = wready;
  assign s_axil_arready_o = arready;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_of_reset_q <= 1'b0;
      aw_full_q      <= 1'b0;
      w_full_q       <= 1'b0;
      ar_full_q      <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;

      if (s_axil_awvalid_i && awready) begin
        aw_full_q <= 1'b1;
      end else if (start_write) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid_i && wready) begin
        w_full_q <= 1'b1;
      end else if (start_write) begin
        w_full_q <= 1'b0;
      end

      if (s_axil_arvalid_i && arready) begin
        ar_full_q <= 1'b1;
      end else if (start_read) begin
        ar_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && awready) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (s_axil_wvalid_i && wready) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (s_axil_arvalid_i && arready) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  // ===========================================================================
  // Access in progress
  // ===========================================================================

  logic         op_write_q;
  logic         op_strb_ok_q;
  addr_t        op_addr_q;
  logic  [31:0] op_wdata_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      op_write_q   <= 1'b0;
      op_strb_ok_q <= 1'b0;
    end else if (start_write || start_read) begin
      op_write_q   <= start_write;
      op_strb_ok_q <= !start_write || (w_strb_q == 4'hF);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_write) begin
      op_addr_q  <= aw_addr_q;
      op_wdata_q <= w_data_q;
    end else if (start_read) begin
      op_addr_q <= ar_addr_q;
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  decode_e                        decode;
  sl_cfg_tgt_e                    decode_target;
  logic        [             3:0] region;
  logic        [  PortIndexW-1:0] port_index;
  logic        [ PortOffsetW-1:0] port_offset;
  logic        [StreamIndexW-1:0] stream_index;
  logic                           stream_upper;
  logic                           stream_seq;
  logic        [ CountIndexW-1:0] count_index;
  logic        [             3:0] global_page;
  logic                           local_hit;

  assign region       = op_addr_q[19:16];
  assign port_index   = op_addr_q[15:PortOffsetW];
  assign port_offset  = op_addr_q[PortOffsetW-1:0];
  assign stream_index = op_addr_q[16:StreamOffsetW];
  assign stream_upper = op_addr_q[StreamOffsetW-1];
  assign stream_seq   = op_addr_q[StreamOffsetW-1:StreamOffsetW-3] == StreamSeqWords;
  assign count_index  = op_addr_q[13:StreamOffsetW];
  assign global_page  = op_addr_q[11:8];

  always_comb begin
    decode        = DecError;
    decode_target = CfgTgtClassifier;

    unique case (region)
      RegionGlobal: begin
        if (local_hit) begin
          decode = DecLocal;
        end else if (op_addr_q[15:12] == '0) begin
          unique case (global_page)
            GlobalPageWatchdog: begin
              decode        = DecTarget;
              decode_target = CfgTgtWatchdog;
            end
            GlobalPageEstop: begin
              decode        = DecTarget;
              decode_target = CfgTgtEstop;
            end
            GlobalPageSeq: begin
              decode        = DecTarget;
              decode_target = CfgTgtSeq;
            end
            default: begin
              decode = DecError;
            end
          endcase
        end
      end

      RegionPort: begin
        if (32'(port_index) < NumPorts) begin
          decode = DecTarget;
          if (port_offset < PortSchedBase) begin
            decode_target = CfgTgtClassifier;
          end else if (port_offset < PortQueueBase) begin
            decode_target = CfgTgtSched;
          end else if (port_offset < PortSchedHighBase) begin
            decode_target = CfgTgtQueueMgr;
          end else begin
            decode_target = CfgTgtSched;
          end
        end
      end

      RegionStreamLow, RegionStreamHigh: begin
        if (32'(stream_index) < NumStreams) begin
          decode = DecTarget;
          if (!stream_upper) begin
            decode_target = CfgTgtClassifier;
          end else if (stream_seq) begin
            decode_target = CfgTgtSeq;
          end else begin
            decode_target = CfgTgtWatchdog;
          end
        end
      end

      RegionGates: begin
        decode        = DecTarget;
        decode_target = CfgTgtSched;
      end

      RegionCountLow: begin
        decode        = DecTarget;
        decode_target = CfgTgtQueueMgr;
      end

      RegionCountHigh: begin
        if (op_addr_q[15:14] == '0 && 32'(count_index) < NumStreams) begin
          decode        = DecTarget;
          decode_target = stream_upper ? CfgTgtSeq : CfgTgtWatchdog;
        end
      end

      RegionEventLog: begin
        decode        = DecTarget;
        decode_target = CfgTgtWatchdog;
      end

      default: begin
        decode = DecError;
      end
    endcase

    // Unaligned addresses and partial writes reach no register
    if (op_addr_q[1:0] != 2'b00 || !op_strb_ok_q) begin
      decode = DecError;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic [NumCfgTargets-1:0] cfg_valid_q;
  logic [      TargetW-1:0] cfg_target_q;
  logic [        WaitW-1:0] cfg_wait_q;
  logic                     cfg_done;
  logic                     cfg_err;
  logic [             31:0] cfg_rdata;
  logic                     wait_expired;
  logic                     cfg_timeout;
  logic                     local_write;
  logic [             31:0] local_rdata;

  logic                     bvalid_q;
  logic                     rvalid_q;
  logic [              1:0] resp_q;
  logic [             31:0] rdata_q;

  always_comb begin
    cfg_done  = 1'b0;
    cfg_err   = 1'b0;
    cfg_rdata = '0;
    for (int unsigned target = 0; target < NumCfgTargets; target++) begin
      if (cfg_target_q == TargetW'(target)) begin
        cfg_done  = cfg_rsp_i[target].done;
        cfg_err   = cfg_rsp_i[target].err;
        cfg_rdata = cfg_rsp_i[target].rdata;
      end
    end
  end

  // One wait counter serves both the access and the drain wait
  assign wait_expired = cfg_wait_q == WaitW'(CfgTimeoutCycles - 1);
  assign cfg_timeout  = (state_q == StCfg) && !cfg_done && wait_expired;

  // A request that times out stays with its unit until the unit answers, and
  // that late answer is dropped. Without this a late answer could complete
  // the next access to the same unit. An access to a unit waits while a late
  // answer of that unit is outstanding, and gives up after the same time-out.
  logic [NumCfgTargets-1:0]               drain_q;
  logic [NumCfgTargets-1:0]               drain_write_q;
  logic [NumCfgTargets-1:0][AxiAddrW-1:0] drain_addr_q;
  logic [NumCfgTargets-1:0][        31:0] drain_wdata_q;
  logic [NumCfgTargets-1:0]               drain_done;
  logic                                   drain_target;
  logic                                   drain_timeout;

  for (genvar target = 0; target < NumCfgTargets; target++) begin : g_drain
    assign drain_done[target] = drain_q[target] && cfg_rsp_i[target].done;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        drain_q[target] <= 1'b0;
      end else if (cfg_timeout && cfg_target_q == TargetW'(target)) begin
        drain_q[target] <= 1'b1;
      end else if (drain_done[target]) begin
        drain_q[target] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cfg_timeout && cfg_target_q == TargetW'(target)) begin
        drain_write_q[target] <= op_write_q;
        drain_addr_q[target]  <= op_addr_q;
        drain_wdata_q[target] <= op_wdata_q;
      end
    end
  end

  assign drain_target  = drain_q[cfg_target_q];
  assign drain_timeout = (state_q == StDrainWait) && drain_target && wait_expired;

  assign local_write   = (state_q == StDecode) && (decode == DecLocal) && op_write_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start_write || start_read) begin
          state_d = StDecode;
        end
      end

      StDecode: begin
        if (decode != DecTarget) begin
          state_d = StResp;
        end else if (drain_q[decode_target]) begin
          state_d = StDrainWait;
        end else begin
          state_d = StCfg;
        end
      end

      StDrainWait: begin
        if (!drain_target) begin
          state_d = StCfg;
        end else if (drain_timeout) begin
          state_d = StResp;
        end
      end

      StCfg: begin
        if (cfg_done || cfg_timeout) begin
          state_d = StResp;
        end
      end

      StResp: begin
        if ((bvalid_q && s_axil_bready_i) || (rvalid_q && s_axil_rready_i)) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= StIdle;
      cfg_valid_q  <= '0;
      cfg_target_q <= '0;
      cfg_wait_q   <= '0;
      bvalid_q     <= 1'b0;
      rvalid_q     <= 1'b0;
      resp_q       <= RespOkay;
      rdata_q      <= '0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        StDecode: begin
          cfg_wait_q <= '0;
          if (decode == DecTarget) begin
            cfg_target_q               <= TargetW'(decode_target);
            cfg_valid_q[decode_target] <= !drain_q[decode_target];
          end else begin
            bvalid_q <= op_write_q;
            rvalid_q <= !op_write_q;
            resp_q   <= (decode == DecLocal) ? RespOkay : RespSlvErr;
            rdata_q  <= (decode == DecLocal && !op_write_q) ? local_rdata : '0;
          end
        end

        StDrainWait: begin
          cfg_wait_q <= cfg_wait_q + WaitW'(1);
          if (!drain_target) begin
            cfg_wait_q                <= '0;
            cfg_valid_q[cfg_target_q] <= 1'b1;
          end else if (drain_timeout) begin
            bvalid_q <= op_write_q;
            rvalid_q <= !op_write_q;
            resp_q   <= RespSlvErr;
            rdata_q  <= '0;
          end
        end

        StCfg: begin
          cfg_wait_q <= cfg_wait_q + WaitW'(1);
          if (cfg_done || cfg_timeout) begin
            cfg_valid_q <= '0;
            bvalid_q    <= op_write_q;
            rvalid_q    <= !op_write_q;
            resp_q      <= (cfg_done && !cfg_err) ? RespOkay : RespSlvErr;
            rdata_q     <= (cfg_done && !cfg_err && !op_write_q) ? cfg_rdata : '0;
          end
        end

        StResp: begin
          if (s_axil_bready_i) begin
            bvalid_q <= 1'b0;
          end
          if (s_axil_rready_i) begin
            rvalid_q <= 1'b0;
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = resp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = resp_q;
  assign s_axil_rdata_o  = rdata_q;

  for (genvar target = 0; target < NumCfgTargets; target++) begin : g_cfg_req
    assign cfg_req_o[target] = '{
            valid: cfg_valid_q[target] || drain_q[target],
            write: drain_q[target] ? drain_write_q[target] : op_write_q,
            addr: drain_q[target] ? drain_addr_q[target] : op_addr_q,
            wdata: drain_q[target] ? drain_wdata_q[target] : op_wdata_q
        };
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic [        31:0] scratch_q;
  logic [  NumIrq-1:0] irq_status_q;
  logic [  NumIrq-1:0] irq_enable_q;
  logic [    LenW-1:0] max_frame_len_q;
  logic [        31:0] estop_da_lo_q;
  logic [        15:0] estop_da_hi_q;
  logic                estop_enable_q;
  logic [NumPorts-1:0] estop_mask_q;
  logic [        31:0] estop_received_q;
  logic [        31:0] time_step_thresh_q;
  logic [        31:0] rearm_thresh_q;
  logic [  NumIrq-1:0] irq_clear;

  assign irq_clear = (local_write && op_addr_q == AddrIrqStatus) ? op_wdata_q[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      scratch_q          <= '0;
      irq_status_q       <= '0;
      irq_enable_q       <= '0;
      max_frame_len_q    <= LenW'(MaxFrameDefault);
      estop_da_lo_q      <= '0;
      estop_da_hi_q      <= '0;
      estop_enable_q     <= 1'b0;
      estop_mask_q       <= '0;
      estop_received_q   <= '0;
      time_step_thresh_q <= TimeStepThreshReset;
      rearm_thresh_q     <= RearmThreshReset;
    end else begin
      // An event in the cycle of its clear leaves the bit set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event_i;

      if (estop_received_i) begin
        estop_received_q <= estop_received_q + 32'd1;
      end

      if (local_write) begin
        unique case (op_addr_q)
          AddrScratch:        scratch_q <= op_wdata_q;
          AddrIrqEnable:      irq_enable_q <= op_wdata_q[NumIrq-1:0];
          AddrMaxFrameLen:    max_frame_len_q <= clamp_frame_len(op_wdata_q);
          AddrEstopDaLo:      estop_da_lo_q <= op_wdata_q;
          AddrEstopDaHi:      estop_da_hi_q <= op_wdata_q[15:0];
          AddrEstopCtrl:      estop_enable_q <= op_wdata_q[0];
          AddrEstopMask:      estop_mask_q <= op_wdata_q[NumPorts-1:0];
          AddrTimeStepThresh: time_step_thresh_q <= op_wdata_q;
          AddrRearmThresh:    rearm_thresh_q <= op_wdata_q;
          default: begin
            // Read-only registers ignore writes
          end
        endcase
      end
    end
  end

  always_comb begin
    local_hit   = 1'b1;
    local_rdata = '0;
    unique case (op_addr_q)
      AddrId:             local_rdata = IdValue;
      AddrVersion:        local_rdata = VersionValue;
      AddrBuild0:         local_rdata = Build0Value;
      AddrBuild1:         local_rdata = Build1Value;
      AddrScratch:        local_rdata = scratch_q;
      AddrIrqStatus:      local_rdata = 32'(irq_status_q);
      AddrIrqEnable:      local_rdata = 32'(irq_enable_q);
      AddrMaxFrameLen:    local_rdata = 32'(max_frame_len_q);
      AddrEstopDaLo:      local_rdata = estop_da_lo_q;
      AddrEstopDaHi:      local_rdata = 32'(estop_da_hi_q);
      AddrEstopCtrl:      local_rdata = 32'(estop_enable_q);
      AddrEstopMask:      local_rdata = 32'(estop_mask_q);
      AddrFreeCells:      local_rdata = 32'(free_count_i);
      AddrPortStatus:     local_rdata = 32'(port_up_i);
      AddrEstopReceived:  local_rdata = estop_received_q;
      AddrTimeStepThresh: local_rdata = time_step_thresh_q;
      AddrRearmThresh:    local_rdata = rearm_thresh_q;
      AddrTimeStatus:     local_rdata = {8'h00, 8'(time_epoch_i), 8'h00, 8'(time_locked_i)};
      default:            local_hit = 1'b0;
    endcase
  end

  // ===========================================================================
  // Outputs to the datapath
  // ===========================================================================

  assign rearm_thresh_o = rearm_thresh_q;

  assign port_cfg_o = '{
          max_frame_len: max_frame_len_q,
          estop_da: {estop_da_hi_q, estop_da_lo_q},
          estop_enable: estop_enable_q
      };

  assign estop_mask_o = estop_mask_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  // Protection attributes carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_HANDSHAKE(a_aw_hold, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i, clk_i,
                       rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_w_hold, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i
                       }, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_ar_hold, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i, clk_i,
                       rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_b_hold, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_r_hold, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o
                       }, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_valid_known, {s_axil_bvalid_o, s_axil_rvalid_o, cfg_valid_q}, clk_i, rst_n_i)
  `SL_ASSERT(a_one_access, $onehot0({s_axil_bvalid_o, s_axil_rvalid_o, |cfg_valid_q}), clk_i,
             rst_n_i)
  `SL_ASSERT(a_cfg_one_target, $onehot0(cfg_valid_q), clk_i, rst_n_i)

  `SL_ASSERT_NEVER(a_drain_alone, (drain_q & cfg_valid_q) != '0, clk_i, rst_n_i)

  for (genvar target = 0; target < NumCfgTargets; target++) begin : g_cfg_assert
    `SL_ASSERT(a_cfg_hold,
               cfg_valid_q[target] && !cfg_rsp_i[target].done && !cfg_timeout |=>
               cfg_valid_q[target] && $stable(
                   {op_write_q, op_addr_q, op_wdata_q}
               ),
               clk_i, rst_n_i)
    `SL_ASSERT(a_drain_hold,
               drain_q[target] && !cfg_rsp_i[target].done |=> drain_q[target] && $stable(
                   {drain_write_q[target], drain_addr_q[target], drain_wdata_q[target]}
               ),
               clk_i, rst_n_i)
    `SL_ASSERT(a_drain_takes_over,
               cfg_timeout && cfg_target_q == TargetW'(target) |=> drain_q[target] && {
                 drain_write_q[target], drain_addr_q[target], drain_wdata_q[target]
               } == $past(
                   {op_write_q, op_addr_q, op_wdata_q}
               ),
               clk_i, rst_n_i)
    `SL_ASSERT(a_cfg_release, cfg_rsp_i[target].done |=> !cfg_valid_q[target] && !drain_q[target],
               clk_i, rst_n_i)
    `SL_ASSERT(a_cfg_done_requested,
               cfg_rsp_i[target].done |-> cfg_valid_q[target] || drain_q[target], clk_i, rst_n_i)
  end

endmodule
