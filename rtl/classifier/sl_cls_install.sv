// =============================================================================
// sl_cls_install.sv: stream key placement engine
// =============================================================================

`include "sl_assert.svh"

module sl_cls_install
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_n_i,
    // commands from the register block
    input  logic                                       cmd_valid_i,
    input  sl_cls_cmd_e                                cmd_i,
    input  logic           [ StreamW-1:0]              cmd_stream_i,
    input  sl_cls_key_t                                cmd_key_i,
    output logic                                       busy_o,
    output logic                                       status_valid_o,
    output sl_cls_status_t                             status_o,
    // table ports of the lanes
    input  logic           [NumLanes-1:0]              lane_busy_i,
    input  sl_cls_row_t                                row_a_i       [NumLanes],
    input  sl_cls_row_t                                row_b_i       [NumLanes],
    output sl_cls_tbl_op_t                             op_o          [NumLanes],
    output logic           [NumLanes-1:0]              steal_o,
    // table state seen by the lanes
    output logic           [ NumSets-1:0][NumWays-1:0] valid_a_o,
    output logic           [ NumSets-1:0][NumWays-1:0] valid_b_o,
    output logic           [  NumOvf-1:0]              ovf_valid_o,
    output sl_cls_entry_t  [  NumOvf-1:0]              ovf_entry_o,
    output logic                                       install_err_o
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [WayW-1:0] first_way(logic [NumWays-1:0] free);
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (free[w]) begin
        return WayW'(w);
      end
    end
    return '0;
  endfunction

  function automatic logic [OvfW-1:0] first_ovf(logic [NumOvf-1:0] free);
    for (int unsigned i = 0; i < NumOvf; i++) begin
      if (free[i]) begin
        return OvfW'(i);
      end
    end
    return '0;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  typedef enum logic [2:0] {
    StIdle,
    StStatus,
    StLoad,
    StProbe,
    StCheck,
    StClear,
    StWrite,
    StCommit
  } state_e;

  typedef enum logic [1:0] {
    OutcomePlace,
    OutcomeFail,
    OutcomeRemove
  } outcome_e;

  state_e                                        state_q;
  state_e                                        state_d;
  sl_cls_cmd_e                                   cmd_q;
  logic          [     StreamW-1:0]              stream_q;
  sl_cls_key_t                                   key_q;
  logic                                          old_valid_q;
  sl_cls_slot_t                                  old_slot_q;
  logic          [        SetW-1:0]              set_a_q;
  logic          [        SetW-1:0]              set_b_q;
  logic                                          probe_lane_q;
  outcome_e                                      outcome_q;
  sl_cls_slot_t                                  new_slot_q;
  sl_cls_row_t                                   new_row_q;
  logic          [    NumLanes-1:0]              written_q;
  logic          [InstallWaitW-1:0]              wait_q;

  logic          [     NumSets-1:0][NumWays-1:0] valid_a_q;
  logic          [     NumSets-1:0][NumWays-1:0] valid_b_q;
  logic          [      NumOvf-1:0]              ovf_valid_q;
  sl_cls_entry_t [      NumOvf-1:0]              ovf_entry_q;
  logic          [  NumStreams-1:0]              installed_q;
  logic          [  NumStreams-1:0]              no_room_q;
  logic                                          install_err_q;

  // ===========================================================================
  // Slot of each stream
  // ===========================================================================

  logic                                          slot_req;
  logic                                          slot_we;
  sl_cls_slot_t                                  slot_rdata;

  assign slot_req = (state_q == StIdle && cmd_valid_i) || (state_q == StCommit &&
                                                           outcome_q == OutcomePlace);
  assign slot_we = (state_q == StCommit) && (outcome_q == OutcomePlace);

  sl_ram_1rw #(
      .Width($bits(sl_cls_slot_t)),
      .Depth(NumStreams)
  ) u_slot (
      .clk_i  (clk_i),
      .req_i  (slot_req),
      .we_i   (slot_we),
      .addr_i (slot_we ? stream_q : cmd_stream_i),
      .wdata_i(new_slot_q),
      .rdata_o(slot_rdata)
  );

  // ===========================================================================
  // Probe decision
  // ===========================================================================

  sl_cls_row_t                probe_row_a;
  sl_cls_row_t                probe_row_b;
  logic         [NumWays-1:0] cur_valid_a;
  logic         [NumWays-1:0] cur_valid_b;
  logic         [NumWays-1:0] hit_a;
  logic         [NumWays-1:0] hit_b;
  logic         [ NumOvf-1:0] hit_ovf;
  logic                       hit_any;
  logic         [StreamW-1:0] hit_stream;
  logic         [NumWays-1:0] old_a;
  logic         [NumWays-1:0] old_b;
  logic         [ NumOvf-1:0] old_ovf;
  logic         [   WayW-1:0] way_a;
  logic         [   WayW-1:0] way_b;
  logic         [   OvfW-1:0] index_ovf;
  outcome_e                   check_outcome;
  logic                       check_keep;
  sl_cls_slot_t               check_slot;
  sl_cls_row_t                check_row;

  always_comb begin
    probe_row_a = probe_lane_q ? row_a_i[1] : row_a_i[0];
    probe_row_b = probe_lane_q ? row_b_i[1] : row_b_i[0];
    cur_valid_a = valid_a_q[set_a_q];
    cur_valid_b = valid_b_q[set_b_q];

    hit_stream  = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      hit_a[w] = cur_valid_a[w] && (probe_row_a[w].key == key_q);
      hit_b[w] = cur_valid_b[w] && (probe_row_b[w].key == key_q);
      hit_stream |= {StreamW{hit_a[w]}} & probe_row_a[w].stream;
      hit_stream |= {StreamW{hit_b[w]}} & probe_row_b[w].stream;
      old_a[w] = old_valid_q && (old_slot_q.place == PlaceTableA) &&
          (old_slot_q.index == {set_a_q, WayW'(w)});
      old_b[w] = old_valid_q && (old_slot_q.place == PlaceTableB) &&
          (old_slot_q.index == {set_b_q, WayW'(w)});
    end
    for (int unsigned i = 0; i < NumOvf; i++) begin
      hit_ovf[i] = ovf_valid_q[i] && (ovf_entry_q[i].key == key_q);
      hit_stream |= {StreamW{hit_ovf[i]}} & ovf_entry_q[i].stream;
      old_ovf[i] = old_valid_q && (old_slot_q.place == PlaceOvf) && (old_slot_q.index == SlotW'(i));
    end
    hit_any       = (|hit_a) || (|hit_b) || (|hit_ovf);

    // The stream's own slot counts as free, but an empty way is preferred so
    // that the old key can stay visible until the commit
    way_a         = (|(~cur_valid_a)) ? first_way(~cur_valid_a) : first_way(old_a);
    way_b         = (|(~cur_valid_b)) ? first_way(~cur_valid_b) : first_way(old_b);
    index_ovf     = (|(~ovf_valid_q)) ? first_ovf(~ovf_valid_q) : first_ovf(old_ovf);

    check_keep    = hit_any && (hit_stream == stream_q);
    check_outcome = OutcomePlace;
    check_slot    = '0;
    check_row     = probe_row_a;
    if (hit_any && (hit_stream != stream_q)) begin
      check_outcome = OutcomeFail;
    end else if (|(~cur_valid_a | old_a)) begin
      check_slot.place = PlaceTableA;
      check_slot.index = {set_a_q, way_a};
      check_row[way_a] = '{key: key_q, stream: stream_q};
    end else if (|(~cur_valid_b | old_b)) begin
      check_slot.place = PlaceTableB;
      check_slot.index = {set_b_q, way_b};
      check_row        = probe_row_b;
      check_row[way_b] = '{key: key_q, stream: stream_q};
    end else if (|(~ovf_valid_q | old_ovf)) begin
      check_slot.place = PlaceOvf;
      check_slot.index = SlotW'(index_ovf);
    end else begin
      check_outcome = OutcomeFail;
    end
  end

  // ===========================================================================
  // Table port requests
  // ===========================================================================

  logic [NumLanes-1:0] op_take;
  logic                probe_take;
  logic [NumLanes-1:0] probe_pick;

  always_comb begin
    probe_pick = '0;
    if (!lane_busy_i[0]) begin
      probe_pick[0] = 1'b1;
    end else if (!lane_busy_i[1]) begin
      probe_pick[1] = 1'b1;
    end
    probe_take = (state_q == StProbe) && (|probe_pick);

    for (int unsigned l = 0; l < NumLanes; l++) begin
      op_o[l]         = '0;
      op_o[l].set_a   = set_a_q;
      op_o[l].set_b   = set_b_q;
      op_o[l].row     = new_row_q;
      op_o[l].table_b = (new_slot_q.place == PlaceTableB);
      op_take[l]      = 1'b0;
      if (state_q == StProbe) begin
        op_o[l].req = probe_pick[l];
        op_take[l]  = probe_pick[l];
      end else if (state_q == StWrite && !written_q[l]) begin
        op_o[l].req   = !lane_busy_i[l];
        op_o[l].write = 1'b1;
        op_take[l]    = !lane_busy_i[l];
      end
    end

    // A lane is held off the header path once the wait is over; the port is
    // free two cycles later, when the last header has left the read stage
    steal_o = '0;
    if (wait_q == InstallWaitW'(InstallWait)) begin
      if (state_q == StProbe) begin
        steal_o[0] = 1'b1;
      end else if (state_q == StWrite) begin
        steal_o = ~written_q;
      end
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (cmd_valid_i) begin
          state_d = (cmd_i == CmdStatus) ? StStatus : StLoad;
        end
      end
      StStatus: state_d = StIdle;
      StLoad:   state_d = (cmd_q == CmdRemove) ? StCommit : StProbe;
      StProbe: begin
        if (probe_take) begin
          state_d = StCheck;
        end
      end
      StCheck: begin
        if (check_keep) begin
          state_d = StIdle;
        end else if (check_outcome == OutcomeFail || check_slot.place == PlaceOvf) begin
          state_d = StCommit;
        end else if (old_valid_q && check_slot == old_slot_q) begin
          state_d = StClear;
        end else begin
          state_d = StWrite;
        end
      end
      StClear:  state_d = StWrite;
      StWrite: begin
        if (&(written_q | op_take)) begin
          state_d = StCommit;
        end
      end
      StCommit: state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q       <= StIdle;
      written_q     <= '0;
      wait_q        <= '0;
      install_err_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      install_err_q <= (state_q == StCommit) && (outcome_q == OutcomeFail);

      if (state_q == StWrite) begin
        written_q <= written_q | op_take;
      end else begin
        written_q <= '0;
      end

      if (state_d != state_q) begin
        wait_q <= '0;
      end else if ((state_q == StProbe || state_q == StWrite) &&
                   wait_q != InstallWaitW'(InstallWait)) begin
        wait_q <= wait_q + InstallWaitW'(1);
      end
    end
  end

  // ===========================================================================
  // Command registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && cmd_valid_i) begin
      cmd_q    <= cmd_i;
      stream_q <= cmd_stream_i;
      key_q    <= cmd_key_i;
    end
    if (state_q == StLoad) begin
      old_valid_q <= installed_q[stream_q];
      old_slot_q  <= slot_rdata;
      set_a_q     <= hash_a(key_q);
      set_b_q     <= hash_b(key_q);
      outcome_q   <= (cmd_q == CmdRemove) ? OutcomeRemove : OutcomePlace;
    end
    if (probe_take) begin
      probe_lane_q <= probe_pick[1];
    end
    if (state_q == StCheck) begin
      outcome_q  <= check_outcome;
      new_slot_q <= check_slot;
      new_row_q  <= check_row;
    end
  end

  // ===========================================================================
  // Table state
  // ===========================================================================

  logic            clear_old;
  logic            set_new;
  logic [SetW-1:0] old_set;
  logic [WayW-1:0] old_way;
  logic [SetW-1:0] new_set;
  logic [WayW-1:0] new_way;

  assign {old_set, old_way} = old_slot_q.index;
  assign {new_set, new_way} = new_slot_q.index;

  assign clear_old = old_valid_q && (state_q == StClear || state_q == StCommit);
  assign set_new = (state_q == StCommit) && (outcome_q == OutcomePlace);

  // Clearing the old slot and setting the new one happen in one cycle, so a
  // lookup sees either the old key or the new one
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_a_q   <= '0;
      valid_b_q   <= '0;
      ovf_valid_q <= '0;
      installed_q <= '0;
      no_room_q   <= '0;
    end else begin
      if (clear_old) begin
        unique case (old_slot_q.place)
          PlaceTableA: valid_a_q[old_set][old_way] <= 1'b0;
          PlaceTableB: valid_b_q[old_set][old_way] <= 1'b0;
          default:     ovf_valid_q[old_slot_q.index[OvfW-1:0]] <= 1'b0;
        endcase
        installed_q[stream_q] <= 1'b0;
      end
      if (set_new) begin
        unique case (new_slot_q.place)
          PlaceTableA: valid_a_q[new_set][new_way] <= 1'b1;
          PlaceTableB: valid_b_q[new_set][new_way] <= 1'b1;
          default:     ovf_valid_q[new_slot_q.index[OvfW-1:0]] <= 1'b1;
        endcase
        installed_q[stream_q] <= 1'b1;
      end
      if (state_q == StCommit) begin
        no_room_q[stream_q] <= (outcome_q == OutcomeFail);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_new && new_slot_q.place == PlaceOvf) begin
      ovf_entry_q[new_slot_q.index[OvfW-1:0]] <= '{key: key_q, stream: stream_q};
    end
  end

  assign valid_a_o          = valid_a_q;
  assign valid_b_o          = valid_b_q;
  assign ovf_valid_o        = ovf_valid_q;
  assign ovf_entry_o        = ovf_entry_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy_o             = (state_q != StIdle);
  assign status_valid_o     = (state_q == StStatus);
  assign status_o.installed = installed_q[stream_q];
  assign status_o.no_room   = no_room_q[stream_q];
  assign status_o.place     = installed_q[stream_q] ? slot_rdata.place : PlaceTableA;
  assign install_err_o      = install_err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The new slot is empty before its commit, unless it is the stream's own
  logic new_free_before;

  always_comb begin
    unique case (new_slot_q.place)
      PlaceTableA: new_free_before = !valid_a_q[new_set][new_way];
      PlaceTableB: new_free_before = !valid_b_q[new_set][new_way];
      default:     new_free_before = !ovf_valid_q[new_slot_q.index[OvfW-1:0]];
    endcase
    if (old_valid_q && new_slot_q == old_slot_q) begin
      new_free_before = 1'b1;
    end
  end

  `SL_ASSERT(a_install_bound,
             state_q == StIdle && cmd_valid_i && cmd_i != CmdStatus |-> ##[1:62] state_q == StIdle,
             clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_cmd_busy, cmd_valid_i && busy_o, clk_i, rst_n_i)
  `SL_ASSERT(a_probe_unique, state_q != StCheck || $onehot0({hit_a, hit_b, hit_ovf}), clk_i,
             rst_n_i)
  `SL_ASSERT_NEVER(a_set_occupied, set_new && !new_free_before, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_check_known, state_q == StCheck ? {hit_any, check_outcome} : '0, clk_i,
                   rst_n_i)

  for (genvar l = 0; l < NumLanes; l++) begin : g_op_checks
    `SL_ASSERT_NEVER(a_op_busy, op_o[l].req && lane_busy_i[l], clk_i, rst_n_i)
  end

endmodule
