// =============================================================================
// sl_gate_engine.sv: gate control lists and hold of one port
// =============================================================================

`include "sl_assert.svh"

module sl_gate_engine
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    input  logic [  TimeNsW-1:0] now_i,
    input  logic [   RemHiW-1:0] now_mid_i,
    input  logic [TimeNsW/2-1:0] upper_i,
    input  logic [TimeNsW/2-1:0] upper_inc_i,
    input  logic [TimeNsW/2-1:0] upper_dec_i,
    input  logic                 time_jump_i,
    input  logic                 enable_i,
    input  logic                 enable_keep_i,
    input  logic                 change_i,
    input  logic [  TimeNsW-1:0] admin_base_i,
    input  logic [   CycleW-1:0] admin_cycle_i,
    input  logic [ ListLenW-1:0] admin_len_i,
    input  logic [         31:0] hold_advance_i,
    input  logic [         31:0] latency_comp_i,
    input  logic                 acc_req_i,
    input  logic                 acc_write_i,
    input  logic                 acc_oper_i,
    input  logic [   EntryW-1:0] acc_entry_i,
    input  logic                 acc_gates_i,
    input  logic [         31:0] acc_wdata_i,
    output logic                 acc_data_o,
    output logic                 acc_done_o,
    output logic [         31:0] acc_rdata_o,
    input  logic [     LenW-1:0] head_len_i    [NumQueues],
    output logic [NumQueues-1:0] gates_o,
    output logic                 hold_o,
    output logic [NumQueues-1:0] fit_o,
    output logic                 active_o,
    output logic                 pending_o,
    output logic [   EntryW-1:0] index_o,
    output logic [  TimeNsW-1:0] oper_base_o,
    output logic [   CycleW-1:0] oper_cycle_o,
    output logic [ ListLenW-1:0] oper_len_o
);

  // ===========================================================================
  // Change sequence
  // ===========================================================================

  typedef enum logic [2:0] {
    PhIdle,
    PhCompute,
    PhArmed,
    PhWindow,
    PhCopy
  } phase_e;

  phase_e                phase_q;
  logic                  restart_q;
  logic                  waiting_q;
  logic                  active_q;
  logic                  oper_half_q;
  logic   [ TimeNsW-1:0] oper_base_q;
  logic   [  CycleW-1:0] oper_cycle_q;
  logic   [ListLenW-1:0] oper_len_q;

  logic                  begin_change;
  logic                  begin_restart;
  logic                  start_done;
  logic   [ TimeNsW-1:0] start_time;
  logic                  cut;
  logic                  commit;
  logic                  commit_half;
  logic                  step;
  logic                  copy_done;
  logic                  jump_q;
  logic                  swap_near_q;

  assign begin_change = enable_i && (phase_q == PhIdle) && (change_i || waiting_q);
  assign begin_restart = enable_i && (phase_q == PhIdle) && !begin_change && active_q
                         && (step || jump_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q      <= PhIdle;
      restart_q    <= 1'b0;
      waiting_q    <= 1'b0;
      active_q     <= 1'b0;
      oper_half_q  <= 1'b0;
      oper_base_q  <= '0;
      oper_cycle_q <= '0;
      oper_len_q   <= '0;
    end else if (!enable_i) begin
      // A list copy in progress finishes, so the administrative list reads
      // back whole
      phase_q   <= (phase_q == PhCopy && !copy_done) ? PhCopy : PhIdle;
      restart_q <= 1'b0;
      waiting_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      if (change_i && phase_q != PhIdle) begin
        waiting_q <= 1'b1;
      end

      unique case (phase_q)
        PhIdle: begin
          if (begin_change) begin
            phase_q   <= PhCompute;
            restart_q <= 1'b0;
            waiting_q <= 1'b0;
          end else if (begin_restart) begin
            phase_q   <= PhCompute;
            restart_q <= 1'b1;
          end
        end

        PhCompute: begin
          if (start_done) begin
            phase_q <= PhArmed;
          end
        end

        PhArmed: begin
          if (cut) begin
            phase_q <= PhWindow;
          end
        end

        PhWindow: begin
          if (commit && restart_q) begin
            phase_q   <= PhIdle;
            restart_q <= 1'b0;
          end else if (commit) begin
            phase_q      <= PhCopy;
            active_q     <= 1'b1;
            oper_half_q  <= commit_half;
            oper_base_q  <= admin_base_i;
            oper_cycle_q <= admin_cycle_i;
            oper_len_q   <= admin_len_i;
          end
        end

        PhCopy: begin
          if (copy_done) begin
            phase_q <= PhIdle;
          end
        end

        default: begin
          phase_q <= PhIdle;
        end
      endcase
    end
  end

  // The window's arithmetic holds only part of the change time, so the change
  // is armed once the time's upper half is within one step of now
  logic [TimeNsW/2-1:0] swap_upper;

  assign swap_upper = start_time[TimeNsW-1:TimeNsW/2];

  // A time jump too large for the window's arithmetic restarts the list as a
  // step would. It is kept until the restart or a change begins.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      swap_near_q <= 1'b0;
      jump_q      <= 1'b0;
    end else begin
      swap_near_q <= (swap_upper == upper_i) || (swap_upper == upper_inc_i)
                     || (swap_upper == upper_dec_i);
      if (!enable_i || !active_q || begin_change || begin_restart) begin
        jump_q <= 1'b0;
      end else if (time_jump_i) begin
        jump_q <= 1'b1;
      end
    end
  end

  // First cycle start of the new list, or of the same list after a step. The
  // base and cycle are first read two cycles after the start, so they are
  // chosen a cycle ahead and kept in flops, off the adders' paths. The result
  // stays in the unit until the next start, which comes only after the change
  // has been taken, so it serves as the change time.
  logic [TimeNsW-1:0] start_base_q;
  logic [ CycleW-1:0] start_cycle_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      start_base_q  <= '0;
      start_cycle_q <= MinCycleNs;
    end else begin
      start_base_q  <= restart_q ? oper_base_q : admin_base_i;
      start_cycle_q <= restart_q ? oper_cycle_q : admin_cycle_i;
    end
  end

  sl_gate_start u_start (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .start_i(begin_change || begin_restart),
      .abort_i(!enable_i),
      .now_i  (now_i),
      .base_i (start_base_q),
      .cycle_i(start_cycle_q),
      .done_o (start_done),
      .time_o (start_time)
  );

  // The earliest change time, taken at the request, bounds the gates' closes
  // until the change time is known
  logic [EndW-1:0] early_time_q;
  logic            swap_new_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      early_time_q <= '0;
      swap_new_q   <= 1'b0;
    end else begin
      if (begin_change) begin
        early_time_q <= now_i[EndW-1:0] + EndW'(ChangeLeadNs);
      end
      swap_new_q <= (phase_q == PhCompute) && start_done;
    end
  end

  // ===========================================================================
  // List RAM
  // ===========================================================================

  // Two lists per port, selected by the top address bit. The operational
  // list is the half named by oper_half_q, and a change flips it.
  logic                       gen_rd_req;
  logic        [RamAddrW-1:0] gen_rd_addr;
  logic                       close_rd_req;
  logic        [RamAddrW-1:0] close_rd_addr;
  logic                       acc_rd_req;
  logic        [RamAddrW-1:0] acc_rd_addr;
  logic                       table_rd_req;
  logic        [RamAddrW-1:0] table_rd_addr;
  logic                       copy_rd_req;
  logic        [RamAddrW-1:0] copy_rd_addr;
  logic                       close_rd_grant;
  logic                       acc_rd_grant;
  logic                       table_rd_grant;
  logic                       copy_rd_grant;
  logic                       ram_re;
  logic        [RamAddrW-1:0] ram_raddr;
  gate_entry_t                ram_rdata;
  logic                       ram_we;
  logic        [RamAddrW-1:0] ram_waddr;
  gate_entry_t                ram_wdata;
  logic                       acc_we;
  logic        [RamAddrW-1:0] acc_waddr;
  gate_entry_t                acc_wentry;
  logic                       copy_we;
  logic        [RamAddrW-1:0] copy_waddr;
  logic                       table_wr_req;
  logic        [RamAddrW-1:0] table_waddr;
  gate_entry_t                table_wentry;
  logic                       table_we;

  // The walker first, then the close lookups, register accesses, the table
  // and the list copy. Only granted reads reach the RAM.
  logic                       gen_claim;

  assign close_rd_grant = close_rd_req && !gen_claim;
  assign acc_rd_grant = acc_rd_req && !gen_claim && !close_rd_req;
  assign table_rd_grant = table_rd_req && !gen_claim && !close_rd_req && !acc_rd_req;
  assign copy_rd_grant = copy_rd_req && !gen_claim && !close_rd_req && !acc_rd_req && !table_rd_req;
  assign ram_re = gen_rd_req || close_rd_grant || acc_rd_grant || table_rd_grant || copy_rd_grant;

  always_comb begin
    if (gen_rd_req) begin
      ram_raddr = gen_rd_addr;
    end else if (close_rd_req) begin
      ram_raddr = close_rd_addr;
    end else if (acc_rd_req) begin
      ram_raddr = acc_rd_addr;
    end else if (table_rd_req) begin
      ram_raddr = table_rd_addr;
    end else begin
      ram_raddr = copy_rd_addr;
    end
  end

  assign table_we = table_wr_req;
  assign ram_we   = acc_we || copy_we || table_we;

  always_comb begin
    if (acc_we) begin
      ram_waddr = acc_waddr;
      ram_wdata = acc_wentry;
    end else if (table_we) begin
      ram_waddr = table_waddr;
      ram_wdata = table_wentry;
    end else begin
      ram_waddr = copy_waddr;
      ram_wdata = ram_rdata;
    end
  end

  sl_ram_1r1w #(
      .Width(GateWordW),
      .Depth(RamDepth)
  ) u_lists (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Register access to the lists
  // ===========================================================================

  typedef enum logic [1:0] {
    AccIdle,
    AccRead,
    AccData,
    AccDone
  } acc_state_e;

  acc_state_e acc_state_q;
  logic       acc_half;

  // While the new list is copied back, both halves will hold it, and the
  // operational half already does
  assign acc_half    = (acc_oper_i || (phase_q == PhCopy)) ? oper_half_q : !oper_half_q;

  assign acc_rd_req  = (acc_state_q == AccRead);
  assign acc_rd_addr = {acc_half, acc_entry_i};
  assign acc_we      = (acc_state_q == AccData) && acc_write_i;
  assign acc_waddr   = {!oper_half_q, acc_entry_i};

  always_comb begin
    acc_wentry = ram_rdata;
    if (acc_gates_i) begin
      acc_wentry.gates = acc_wdata_i[NumQueues-1:0];
      acc_wentry.hold  = acc_wdata_i[NumQueues];
    end else begin
      acc_wentry.interval = acc_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      acc_state_q <= AccIdle;
    end else begin
      unique case (acc_state_q)
        AccIdle: begin
          if (acc_req_i) begin
            acc_state_q <= AccRead;
          end
        end
        AccRead: begin
          if (acc_rd_grant) begin
            acc_state_q <= AccData;
          end
        end
        AccData: begin
          acc_state_q <= AccDone;
        end
        AccDone: begin
          acc_state_q <= AccIdle;
        end
        default: begin
          acc_state_q <= AccIdle;
        end
      endcase
    end
  end

  // The read data is valid in the data cycle, and the register block holds
  // a single copy that the ports share
  assign acc_data_o  = (acc_state_q == AccData);
  assign acc_done_o  = (acc_state_q == AccDone);
  assign acc_rdata_o = acc_gates_i ? 32'({ram_rdata.hold, ram_rdata.gates}) : ram_rdata.interval;

  // ===========================================================================
  // Offsets and closes of a requested list
  // ===========================================================================

  logic table_busy;
  logic table_done;
  logic table_half;

  sl_gate_table u_table (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .start_i   (begin_change),
      .abort_i   (!enable_i),
      .half_i    (!oper_half_q),
      .len_i     (admin_len_i),
      .cycle_i   (admin_cycle_i),
      .rd_req_o  (table_rd_req),
      .rd_addr_o (table_rd_addr),
      .rd_grant_i(table_rd_grant),
      .rd_data_i (ram_rdata),
      .wr_req_o  (table_wr_req),
      .wr_addr_o (table_waddr),
      .wr_data_o (table_wentry),
      .busy_o    (table_busy),
      .done_o    (table_done),
      .half_o    (table_half)
  );

  // The table of a half holds from the end of its pass until the next change
  // request rewrites that half
  logic [NumLists-1:0] built_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      built_q <= '0;
    end else if (!enable_i) begin
      built_q <= '0;
    end else if (begin_change) begin
      built_q[!oper_half_q] <= 1'b0;
    end else if (table_done) begin
      built_q[table_half] <= 1'b1;
    end
  end

  // ===========================================================================
  // Copy of a new operational list into the other half
  // ===========================================================================

  // Once a new list is operational and its table is complete, its entries
  // are copied to the other half, so that the administrative list reads back
  // as written
  logic [  EntryW:0] copy_next_q;
  logic              copy_data_q;
  logic [EntryW-1:0] copy_entry_q;

  assign copy_rd_req  = (phase_q == PhCopy) && !table_busy
                        && (copy_next_q != (EntryW + 1)'(MaxEntries));
  assign copy_rd_addr = {oper_half_q, copy_next_q[EntryW-1:0]};
  assign copy_we = copy_data_q;
  assign copy_waddr = {!oper_half_q, copy_entry_q};
  assign copy_done = (phase_q == PhCopy) && !table_busy && !copy_rd_req && !copy_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      copy_next_q  <= '0;
      copy_data_q  <= 1'b0;
      copy_entry_q <= '0;
    end else begin
      copy_data_q <= copy_rd_grant;
      if (copy_rd_grant) begin
        copy_entry_q <= copy_next_q[EntryW-1:0];
        copy_next_q  <= copy_next_q + (EntryW + 1)'(1);
      end
      if (phase_q != PhCopy) begin
        copy_next_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Walker, window and closes
  // ===========================================================================

  logic                       space;
  logic                       push_valid;
  gate_slot_t                 push;
  logic       [     EndW-1:0] push_start;
  logic       [   CycleW-1:0] walk_cycle;
  logic                       window_push;
  logic       [NumQueues-1:0] close_known;
  logic       [NumQueues-1:0] close_never;
  logic       [   AvailW-1:0] close_avail  [NumQueues];
  logic                       restart_held;
  logic                       jump_held;
  logic                       swap_live;
  logic                       bound;

  sl_gate_gen u_gen (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .run_i       (enable_i),
      .load_i      (cut),
      .load_half_i (restart_q ? oper_half_q : !oper_half_q),
      .load_len_i  (restart_q ? oper_len_q : admin_len_i),
      .load_cycle_i(restart_q ? oper_cycle_q : admin_cycle_i),
      .load_start_i(start_time[EndW-1:0]),
      .space_i     (space),
      .rd_req_o    (gen_rd_req),
      .claim_o     (gen_claim),
      .rd_addr_o   (gen_rd_addr),
      .rd_data_i   (ram_rdata),
      .push_valid_o(push_valid),
      .push_o      (push),
      .push_start_o(push_start),
      .cycle_o     (walk_cycle)
  );

  // The restart after a step holds the entry until the list is cut at the
  // restart time. A jump holds it from the cycle it is seen, unless a change
  // is under way, which must still reach its commit.
  assign restart_held = restart_q && (phase_q == PhCompute || phase_q == PhArmed);
  assign jump_held = jump_q && (phase_q == PhIdle || phase_q == PhCopy);

  // A change closes the gates at its change time at the latest, once that
  // time is near enough for the window's arithmetic
  assign swap_live = (phase_q == PhArmed) || (!restart_q && (phase_q == PhCompute
                                                             || phase_q == PhWindow));
  assign bound     = !restart_q && ((phase_q == PhCompute) || (swap_near_q
                                     && (phase_q == PhArmed || phase_q == PhWindow)));

  sl_gate_window u_window (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .run_i         (enable_i),
      .enable_keep_i (enable_keep_i),
      .now_lo_i      (now_i[RemLoW-1:0]),
      .now_hi_i      (now_mid_i),
      .hold_advance_i(hold_advance_i),
      .latency_comp_i(latency_comp_i),
      .oper_cycle_i  (oper_cycle_q),
      .step_check_i  (active_q && (phase_q == PhIdle) && !waiting_q),
      .freeze_i      (restart_held),
      .jump_i        (jump_held),
      .judge_i       (!restart_held && !jump_held),
      .push_valid_i  (push_valid),
      .push_i        (push),
      .space_o       (space),
      .push_o        (window_push),
      .swap_live_i   (swap_live),
      .swap_new_i    (swap_new_q),
      .swap_armed_i  ((phase_q == PhArmed) && swap_near_q),
      .swap_force_i  (restart_q),
      .swap_time_i   ((phase_q == PhCompute) ? early_time_q : start_time[EndW-1:0]),
      .bound_i       (bound),
      .cut_o         (cut),
      .commit_o      (commit),
      .commit_half_o (commit_half),
      .step_o        (step),
      .gates_o       (gates_o),
      .hold_o        (hold_o),
      .index_o       (index_o),
      .head_len_i    (head_len_i),
      .close_known_i (close_known),
      .close_never_i (close_never),
      .close_avail_i (close_avail),
      .fit_o         (fit_o)
  );

  // The closes take the walker's valid rather than the window's push. The two
  // differ only in the cycle of a cut, which is the load and comes first
  // there, and the valid keeps the cut's select out of the closes.
  sl_gate_close u_close (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .run_i         (enable_i),
      .load_i        (cut),
      .push_i        (push_valid),
      .push_index_i  (push.index),
      .push_half_i   (push.half),
      .push_gates_i  (push.gates),
      .push_start_i  (push_start),
      .built_i       (built_q),
      .cycle_i       (walk_cycle),
      .latency_comp_i(latency_comp_i),
      .now_lo_i      (now_i[RemLoW-1:0]),
      .now_hi_i      (now_mid_i),
      .rd_req_o      (close_rd_req),
      .rd_addr_o     (close_rd_addr),
      .rd_grant_i    (close_rd_grant),
      .rd_close_i    (ram_rdata.close),
      .rd_offset_i   (ram_rdata.offset),
      .known_o       (close_known),
      .never_o       (close_never),
      .avail_o       (close_avail)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign active_o     = active_q;
  assign pending_o    = waiting_q || ((phase_q != PhIdle) && !restart_q);
  assign oper_base_o  = oper_base_q;
  assign oper_cycle_o = oper_cycle_q;
  assign oper_len_o   = oper_len_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT(a_one_writer, $onehot0({acc_we, copy_we, table_we}), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_table_pending, table_busy && !pending_o && !restart_q, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_read_own_write, ram_we && ram_re && (ram_waddr == ram_raddr), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_admin_write_pending, acc_we && pending_o, clk_i, rst_n_i)
  `SL_ASSERT(a_cut_armed, cut |-> phase_q == PhArmed, clk_i, rst_n_i)
  // The window takes every entry that the walker offers, but in a cut
  `SL_ASSERT(a_window_push, window_push == (push_valid && !cut), clk_i, rst_n_i)
  `SL_ASSERT(a_change_time_kept, phase_q == PhArmed |-> $stable(start_time), clk_i, rst_n_i)
  `SL_ASSERT(a_commit_window, commit |-> phase_q == PhWindow, clk_i, rst_n_i)
  `SL_ASSERT(a_acc_answer, acc_req_i && acc_state_q == AccIdle |-> ##[1:8] acc_done_o, clk_i,
             rst_n_i)
`endif

endmodule
