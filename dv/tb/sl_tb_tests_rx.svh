// =============================================================================
// sl_tb_tests_rx.svh: tests of the receive decoder
// =============================================================================

// =============================================================================
// top_errors_preamble: control characters in the preamble
// =============================================================================

// Every frame carries one control character in its preamble or delimiter,
// which makes it an XGMII error (interface sections 4.1 and 5.1). It must be
// counted once in RX_FRAMES and under reason 1, and must leave nowhere.
class sl_tb_test_errors_preamble extends sl_tb_test;
  localparam int Ingress = 0;
  localparam int Egress = 1;
  localparam int FrameLen = 100;

  int cases;

  function new(sl_tb_env env);
    super.new(env, "top_errors_preamble", 0);
  endfunction

  task read_counts(output bit [31:0] rx_frames, output bit [31:0] frame_err,
                   output bit [31:0] tx_frames);
    env.read_into(reg_counter(Ingress, CntRxFrames), rx_frames);
    env.read_into(reg_counter(Ingress, CntFrameErr), frame_err);
    env.read_into(reg_counter(Egress, CntTxFrames), tx_frames);
  endtask

  task one(int lane, int pos, bit [7:0] code);
    sl_tb_frame frame;
    bit  [31:0] rx_before;
    bit  [31:0] err_before;
    bit  [31:0] tx_before;
    bit  [31:0] rx_after;
    bit  [31:0] err_after;
    bit  [31:0] tx_after;
    string      who;

    who = $sformatf("%02h in preamble position %0d behind a Start in lane %0d", code, pos, lane);
    read_counts(rx_before, err_before, tx_before);
    frame                 = make(FrameLen, unicast_da());
    frame.force_lane      = lane;
    frame.preamble_ctl_at = pos;
    frame.preamble_ctl    = code;
    send(Ingress, frame);
    env.drain();
    read_counts(rx_after, err_after, tx_after);

    if (rx_after - rx_before != 1)
      sl_tb_log::error($sformatf("%s: RX_FRAMES rose by %0d, expected 1", who, rx_after - rx_before));
    if (err_after - err_before != 1)
      sl_tb_log::error($sformatf("%s: DROP_FRAME_ERR rose by %0d, expected 1", who,
                                 err_after - err_before));
    if (tx_after != tx_before)
      sl_tb_log::error($sformatf("%s: TX_FRAMES of port %0d rose by %0d, expected 0", who, Egress,
                                 tx_after - tx_before));
    cases++;
  endtask

  virtual task body();
    bit [7:0] others[$];
    sl_tb_frame frame;

    env.set_default_mask(Ingress, NumPorts'(1) << Egress);

    // Sequence character in positions 1, 3 and 5, from both start lanes
    for (int lane = 0; lane < XgmiiLanes; lane += 4) begin
      for (int pos = 1; pos <= 5; pos += 2) one(lane, pos, XgmiiSequence);
    end

    // Other control characters, the delimiter position, and the Error
    // character that the others must match
    others = '{XgmiiIdle, XgmiiStart, XgmiiTerminate, XgmiiError};
    for (int lane = 0; lane < XgmiiLanes; lane += 4) begin
      foreach (others[i]) begin
        one(lane, 3, others[i]);
        one(lane, 7, others[i]);
      end
      one(lane, 7, XgmiiSequence);
    end

    // The port still forwards a good frame
    frame = make(FrameLen, unicast_da());
    send(Ingress, frame);
    env.wait_delivered(frame);
    sl_tb_log::info($sformatf("top_errors_preamble: %0d frames with a control character in the preamble",
                              cases));
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_rx_test(string name, sl_tb_env env);
  sl_tb_test_errors_preamble errors_preamble;
  case (name)
    "top_errors_preamble": begin
      errors_preamble = new(env);
      return errors_preamble;
    end
    default: return null;
  endcase
endfunction
