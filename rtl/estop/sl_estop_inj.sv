// =============================================================================
// sl_estop_inj.sv: injected-frame generator and its slots
// =============================================================================

`include "sl_assert.svh"

module sl_estop_inj
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_n_i,
    input  logic                             enable_i,
    input  logic           [           31:0] template_i [TemplateRegs],
    input  logic                             inj_valid_i,
    input  sl_estop_inj_t                    inj_i,
    output logic                             inj_ready_o,
    input  logic           [EntryLocalW-1:0] slot_i,
    input  logic                             slot_live_i,
    output logic                             alloc_o,
    output logic           [       PtrW-1:0] start_o,
    output sl_estop_word_t                   ring_o     [   RingWords]
);

  localparam int unsigned FrameBits = 8 * InjBytes;

  // ===========================================================================
  // Request
  // ===========================================================================

  logic [    HoldW-1:0] hold_q  [EntriesPerSrc];
  logic                 expired;
  logic                 take;
  logic [  HandleW-1:0] handle;
  logic [FrameBits-1:0] frame;

  // The slot offered is free, or the oldest when none is, so an expired hold
  // there means every slot has waited its full time
  assign expired     = (hold_q[slot_i] == HoldW'(HoldCycles));
  assign inj_ready_o = !enable_i || !slot_live_i || expired;
  assign take        = inj_valid_i && inj_ready_o;
  assign alloc_o     = take && enable_i;
  assign start_o     = PtrW'({slot_i, InjWordW'(0)});

  // Template with the stream handle and the reason written in
  assign handle      = HandleW'(inj_i.stream);

  always_comb begin
    for (int unsigned r = 0; r < TemplateRegs; r++) begin
      frame[32*r+:32] = template_i[r];
    end
    frame[8*HandleByte+:8]     = handle[15:8];
    frame[8*(HandleByte+1)+:8] = handle[7:0];
    frame[8*ReasonByte+:8]     = 8'(inj_i.reason);
  end

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic [FrameBits-1:0] slot_q[EntriesPerSrc];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
        hold_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
        if (alloc_o && (slot_i == EntryLocalW'(k))) begin
          hold_q[k] <= '0;
        end else if (hold_q[k] != HoldW'(HoldCycles)) begin
          hold_q[k] <= hold_q[k] + HoldW'(1);
        end
      end
    end
  end

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
      if (alloc_o && (slot_i == EntryLocalW'(k))) begin
        slot_q[k] <= frame;
      end
    end
  end

  // ===========================================================================
  // Words
  // ===========================================================================

  always_comb begin
    for (int unsigned k = 0; k < EntriesPerSrc; k++) begin
      for (int unsigned j = 0; j < InjWords; j++) begin
        sl_estop_word_t word;
        word = '0;
        if (j == InjWords - 1) begin
          word.data   = XgmiiDataW'(slot_q[k][FrameBits-1:XgmiiDataW*(InjWords-1)]);
          word.nbytes = 4'(InjLastBytes);
          word.last   = 1'b1;
        end else begin
          word.data   = slot_q[k][XgmiiDataW*j+:XgmiiDataW];
          word.nbytes = 4'(StopWordBytes);
        end
        word.first           = (j == 0);
        ring_o[k*InjWords+j] = word;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_HANDSHAKE(RequestHeld, inj_valid_i, inj_ready_o, inj_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(ReadyKnown, inj_ready_o, clk_i, rst_n_i)

  if (EntriesPerSrc * InjWords != RingWords) begin : g_size_check
    $error("generator slots must fill one ring");
  end

endmodule
