// =============================================================================
// sl_estop_regs.sv: emergency-stop registers and counters
// =============================================================================

`include "sl_assert.svh"

module sl_estop_regs
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    input  sl_cfg_req_t            cfg_req_i,
    output sl_cfg_rsp_t            cfg_rsp_o,
    input  logic        [IncW-1:0] inc_forwarded_i,
    input  logic        [IncW-1:0] inc_injected_i,
    input  logic        [IncW-1:0] inc_truncated_i,
    input  logic        [IncW-1:0] inc_too_long_i,
    input  logic        [IncW-1:0] inc_bad_end_i,
    output logic                   inj_enable_o,
    output logic        [    31:0] template_o     [TemplateRegs]
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam logic [11:0] Page = 12'h002;
  localparam logic [7:0] OffForwarded = 8'h00;
  localparam logic [7:0] OffInjected = 8'h04;
  localparam logic [7:0] OffTruncated = 8'h08;
  localparam logic [7:0] OffTooLong = 8'h0C;
  localparam logic [7:0] OffBadEnd = 8'h10;
  localparam logic [7:0] OffInjCtrl = 8'h20;
  localparam logic [7:0] OffTemplate = 8'h40;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned TemplateW = $clog2(TemplateRegs);

  typedef enum logic [2:0] {
    RegNone,
    RegCounter,
    RegInjCtrl,
    RegTemplate
  } reg_e;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [          7:0] offset;
  reg_e                 dec_reg;
  logic [          2:0] dec_counter;
  logic [TemplateW-1:0] dec_template;
  logic                 accept;
  logic                 done_q;
  logic                 answered_q;

  assign offset = cfg_req_i.addr[7:0];

  always_comb begin
    dec_reg      = RegNone;
    dec_counter  = offset[4:2];
    dec_template = TemplateW'((offset - OffTemplate) >> 2);
    if ((cfg_req_i.addr[CfgAddrW-1:8] == Page) && (offset[1:0] == 2'b00)) begin
      if (offset <= OffBadEnd) begin
        dec_reg = RegCounter;
      end else if (offset == OffInjCtrl) begin
        dec_reg = RegInjCtrl;
      end else if ((offset >= OffTemplate) && (offset < OffTemplate + 8'(4 * TemplateRegs))) begin
        dec_reg = RegTemplate;
      end
    end
  end

  // One answer per request, in the cycle after it is seen
  assign accept = cfg_req_i.valid && !done_q && !answered_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [    31:0] counter_q [ NumCounters];
  logic [IncW-1:0] inc       [ NumCounters];
  logic            enable_q;
  logic [    31:0] template_q[TemplateRegs];
  logic            write_ok;

  assign inc[OffForwarded[4:2]] = inc_forwarded_i;
  assign inc[OffInjected[4:2]]  = inc_injected_i;
  assign inc[OffTruncated[4:2]] = inc_truncated_i;
  assign inc[OffTooLong[4:2]]   = inc_too_long_i;
  assign inc[OffBadEnd[4:2]]    = inc_bad_end_i;

  assign write_ok = accept && cfg_req_i.write;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      enable_q <= 1'b0;
      for (int unsigned c = 0; c < NumCounters; c++) begin
        counter_q[c] <= '0;
      end
      for (int unsigned r = 0; r < TemplateRegs; r++) begin
        template_q[r] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCounters; c++) begin
        counter_q[c] <= counter_q[c] + 32'(inc[c]);
      end
      if (write_ok && (dec_reg == RegInjCtrl)) begin
        enable_q <= cfg_req_i.wdata[0];
      end
      for (int unsigned r = 0; r < TemplateRegs; r++) begin
        if (write_ok && (dec_reg == RegTemplate) && (dec_template == TemplateW'(r))) begin
          template_q[r] <= cfg_req_i.wdata;
        end
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic [31:0] rdata;
  logic        err;
  logic        err_q;
  logic [31:0] rdata_q;

  // Counters are read-only and answer a write with an error
  always_comb begin
    rdata = '0;
    err   = 1'b0;
    unique case (dec_reg)
      RegCounter: begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          if (dec_counter == 3'(c)) begin
            rdata = counter_q[c];
          end
        end
      end
      RegInjCtrl: rdata = 32'(enable_q);
      RegTemplate: begin
        for (int unsigned r = 0; r < TemplateRegs; r++) begin
          if (dec_template == TemplateW'(r)) begin
            rdata = template_q[r];
          end
        end
      end
      default: err = 1'b1;
    endcase
    if (cfg_req_i.write) begin
      rdata = '0;
      err   = (dec_reg == RegNone) || (dec_reg == RegCounter);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      done_q     <= 1'b0;
      answered_q <= 1'b0;
      err_q      <= 1'b0;
      rdata_q    <= '0;
    end else begin
      done_q  <= accept;
      err_q   <= accept && err;
      rdata_q <= accept ? rdata : '0;
      if (done_q) begin
        answered_q <= 1'b1;
      end else if (!cfg_req_i.valid) begin
        answered_q <= 1'b0;
      end
    end
  end

  assign cfg_rsp_o    = '{done: done_q, err: err_q, rdata: rdata_q};
  assign inj_enable_o = enable_q;
  assign template_o   = template_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(DonePulse, cfg_rsp_o.done |=> !cfg_rsp_o.done, clk_i, rst_n_i)
  `SL_ASSERT(DoneRequested, cfg_rsp_o.done |-> cfg_req_i.valid, clk_i, rst_n_i)

endmodule
