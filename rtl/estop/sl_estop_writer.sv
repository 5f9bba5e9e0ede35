// =============================================================================
// sl_estop_writer.sv: stop buffer of one ingress port
// =============================================================================

`include "sl_assert.svh"

module sl_estop_writer
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_n_i,
    input  logic                      port_up_i,
    input  logic                      in_valid_i,
    input  sl_estop_word_t            in_i,
    output logic                      in_ready_o,
    output logic                      write_o,
    output logic           [PtrW-1:0] wp_o,
    output logic                      start_o,
    output logic                      too_long_o,
    output logic                      ended_o,
    output sl_estop_word_t            ring_o    [RingWords]
);

  typedef enum logic [1:0] {
    WrIdle,
    WrStop,
    WrSkip
  } wr_state_e;

  // ===========================================================================
  // Framing
  // ===========================================================================

  wr_state_e                     state_q;
  wr_state_e                     state_d;
  logic           [StopCntW-1:0] count_q;
  logic           [StopCntW-1:0] count_d;
  logic           [    PtrW-1:0] wp_q;
  sl_estop_word_t                ring_q     [RingWords];

  logic                          in_ready;
  logic                          write;
  logic                          start;
  logic                          too_long;
  logic                          over_limit;
  sl_estop_word_t                word;

  // A zero-byte last word at the limit adds no byte, so it closes the stop
  assign over_limit = (count_q == StopCntW'(StopMaxWords)) && !(in_i.last && (in_i.nbytes == '0));

  always_comb begin
    state_d  = state_q;
    count_d  = count_q;
    in_ready = 1'b1;
    write    = 1'b0;
    start    = 1'b0;
    too_long = 1'b0;
    word     = in_i;

    if (!port_up_i) begin
      // Words of a port that is down are taken and dropped
      if (state_q == WrStop) begin
        write = 1'b1;
        word  = EndWord;
      end
      state_d = WrIdle;
    end else if (in_valid_i) begin
      unique case (state_q)
        WrStop: begin
          if (in_i.first) begin
            // A stop that never ended is closed first, and the new one is taken
            // in the next cycle
            in_ready = 1'b0;
            write    = 1'b1;
            word     = EndWord;
            state_d  = WrIdle;
          end else if (over_limit) begin
            write    = 1'b1;
            word     = EndWord;
            too_long = 1'b1;
            state_d  = in_i.last ? WrIdle : WrSkip;
          end else begin
            write   = 1'b1;
            count_d = count_q + StopCntW'(1);
            state_d = in_i.last ? WrIdle : WrStop;
          end
        end
        default: begin
          if (in_i.first) begin
            write   = 1'b1;
            start   = 1'b1;
            count_d = StopCntW'(1);
            state_d = in_i.last ? WrIdle : WrStop;
          end else if (in_i.last) begin
            state_d = WrIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= WrIdle;
      count_q <= '0;
      wp_q    <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      if (write) begin
        wp_q <= wp_q + PtrW'(1);
      end
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    if (write) begin
      ring_q[wp_q[RingW-1:0]] <= word;
    end
  end

  assign in_ready_o = in_ready;
  assign write_o    = write;
  assign wp_o       = wp_q;
  assign start_o    = start;
  assign too_long_o = too_long;
  assign ended_o    = in_valid_i && in_ready && in_i.last;
  assign ring_o     = ring_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(BadOnlyLast, in_valid_i && port_up_i |-> !in_i.bad || in_i.last, clk_i, rst_n_i)
  `SL_ASSERT(BytesRange, in_valid_i && port_up_i |-> in_i.nbytes <= 4'(StopWordBytes), clk_i,
             rst_n_i)
  `SL_ASSERT(FullUnlessLast,
             in_valid_i && port_up_i && !in_i.last |-> in_i.nbytes == 4'(StopWordBytes), clk_i,
             rst_n_i)
  `SL_ASSERT(StopWithinLimit, state_q == WrStop |-> count_q <= StopCntW'(StopMaxWords), clk_i,
             rst_n_i)
  `SL_ASSERT_KNOWN(ReadyKnown, in_ready_o, clk_i, rst_n_i)

endmodule
