// =============================================================================
// sl_wd_wheel.sv: timing wheel of window closes and its walker
// =============================================================================

`include "sl_assert.svh"

module sl_wd_wheel
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_n_i,
    // Engine time in slots, and a restart of the whole wheel from a slot
    input  logic                started_i,
    input  logic [SlotNumW-1:0] now_slot_i,
    input  logic                restart_i,
    // A stream's next close, and a close offered whether or not it is taken
    input  logic                link_req_i,
    input  logic                link_valid_i,
    input  logic [ StreamW-1:0] link_stream_i,
    input  logic [ TimeNsW-1:0] link_close_i,
    output logic                link_ready_o,
    // Removal of a stream that is being configured again
    input  logic                unlink_valid_i,
    input  logic [ StreamW-1:0] unlink_stream_i,
    // Due set insertion
    output logic                due_valid_o,
    output logic [ StreamW-1:0] due_stream_o,
    output logic [ TimeNsW-1:0] due_close_o,
    input  logic                due_ready_i
);

  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] stream;
  } ptr_t;

  // The link before a stream: another stream, or the head of a slot
  typedef struct packed {
    logic               is_head;
    logic [StreamW-1:0] index;
  } back_t;

  // ===========================================================================
  // Lists
  // ===========================================================================

  ptr_t                   head_q         [  NumSlots];
  ptr_t                   next_q         [NumStreams];
  back_t                  prev_q         [NumStreams];
  logic  [NumStreams-1:0] linked_q;
  logic  [  SlotNumW-1:0] walk_q;
  logic  [  SlotNumW-1:0] walk_next_q;
  logic                   walk_fix_q;
  logic                   behind_q;
  logic                   walking_q;
  ptr_t                   cursor_q;
  logic                   read_valid_q;
  logic  [   StreamW-1:0] read_stream_q;
  logic                   look_valid_q;
  logic  [   StreamW-1:0] look_stream_q;
  logic  [   TimeNsW-1:0] look_close_q;
  logic                   look_due_q;

  // ===========================================================================
  // List operation of this cycle
  // ===========================================================================

  // One change to the lists a cycle: a removal for a new configuration first,
  // then a new close, then the walker taking a due stream out of its slot.
  logic                   link_direct;
  logic  [  SlotNumW-1:0] link_slot;
  logic                   op_unlink_cfg;
  logic                   op_push;
  logic                   op_unlink_walk;
  logic  [   StreamW-1:0] unlink_id;
  logic  [   TimeNsW-1:0] close_rdata;
  logic  [  SlotNumW-1:0] close_slot;
  logic                   read_cut;
  logic                   look_due;
  logic                   look_cut;
  logic                   look_hold;
  logic                   direct_ins;
  logic                   due_free;

  assign link_slot = link_close_i[TimeNsW-1:SlotShift];
  assign link_direct = !time_below(TimeNsW'(walk_q), TimeNsW'(link_slot));
  assign op_unlink_cfg = unlink_valid_i && linked_q[unlink_stream_i] && !restart_i;
  assign op_push = link_valid_i && !link_direct && !unlink_valid_i && !restart_i;
  assign link_ready_o = !restart_i && (link_direct ? due_free : !unlink_valid_i);
  assign direct_ins = link_valid_i && link_direct && !restart_i;

  // The stream read has its close on the RAM's read port, and the close and
  // its test against the walker's slot are registered before the stream is
  // looked at. The RAM's bank select then stays off the link registers of
  // every stream. A due stream leaves its slot for the due set when the list
  // and the due port are free, else the walker holds. The walker yields to a
  // close that is offered, taken or not, to keep the link handshake off the
  // cursor.
  assign close_slot = close_rdata[TimeNsW-1:SlotShift];
  assign read_cut = op_unlink_cfg && (unlink_stream_i == read_stream_q);
  assign look_cut = op_unlink_cfg && (unlink_stream_i == look_stream_q);
  assign look_due = look_valid_q && !look_cut && look_due_q;
  assign op_unlink_walk = look_due && !unlink_valid_i && !link_req_i && due_free && !restart_i;
  assign look_hold = look_due && !op_unlink_walk;
  assign unlink_id = op_unlink_cfg ? unlink_stream_i : look_stream_q;

  // ===========================================================================
  // Due port
  // ===========================================================================

  // A close for the due set is registered before it is offered, which keeps
  // the links of this cycle off the due set's entry writes. A registered close
  // of a stream that is configured again, or of a restarted wheel, is dropped.
  logic               due_take;
  logic               due_cancel;
  logic               due_valid_q;
  logic [StreamW-1:0] due_stream_q;
  logic [TimeNsW-1:0] due_close_q;

  assign due_free   = !due_valid_q || due_ready_i;
  assign due_take   = direct_ins || op_unlink_walk;
  assign due_cancel = restart_i || (unlink_valid_i && unlink_stream_i == due_stream_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      due_valid_q <= 1'b0;
    end else if (due_take) begin
      due_valid_q <= 1'b1;
    end else if (due_ready_i || due_cancel) begin
      due_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct_ins) begin
      due_stream_q <= link_stream_i;
      due_close_q  <= link_close_i;
    end else if (op_unlink_walk) begin
      due_stream_q <= look_stream_q;
      due_close_q  <= look_close_q;
    end
  end

  assign due_valid_o  = due_valid_q && !due_cancel;
  assign due_stream_o = due_stream_q;
  assign due_close_o  = due_close_q;

  // ===========================================================================
  // List storage
  // ===========================================================================

  logic  [SlotIdxW-1:0] push_idx;
  ptr_t                 push_old;
  back_t                un_prev;
  ptr_t                 un_next;

  assign push_idx = link_slot[SlotIdxW-1:0];
  assign push_old = head_q[push_idx];
  assign un_prev  = prev_q[unlink_id];
  assign un_next  = next_q[unlink_id];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      linked_q <= '0;
      for (int unsigned i = 0; i < NumSlots; i++) begin
        head_q[i] <= '0;
      end
    end else if (restart_i) begin
      linked_q <= '0;
      for (int unsigned i = 0; i < NumSlots; i++) begin
        head_q[i] <= '0;
      end
    end else if (op_unlink_cfg || op_unlink_walk) begin
      linked_q[unlink_id] <= 1'b0;
      if (un_prev.is_head) begin
        head_q[un_prev.index[SlotIdxW-1:0]] <= un_next;
      end
    end else if (op_push) begin
      linked_q[link_stream_i] <= 1'b1;
      head_q[push_idx]        <= '{valid: 1'b1, stream: link_stream_i};
    end
  end

  // Links are meaningful only while their stream is linked
  always_ff @(posedge clk_i) begin
    if (!restart_i) begin
      if (op_unlink_cfg || op_unlink_walk) begin
        if (!un_prev.is_head) begin
          next_q[un_prev.index] <= un_next;
        end
        if (un_next.valid) begin
          prev_q[un_next.stream] <= un_prev;
        end
      end else if (op_push) begin
        next_q[link_stream_i] <= push_old;
        prev_q[link_stream_i] <= '{is_head: 1'b1, index: StreamW'(push_idx)};
        if (push_old.valid) begin
          prev_q[push_old.stream] <= '{is_head: 1'b0, index: link_stream_i};
        end
      end
    end
  end

  // ===========================================================================
  // Walker
  // ===========================================================================

  // While engine time lies in slot s, the walker goes through the list of slot
  // s + 1, one stream a cycle: the close of the stream at the cursor is read
  // while the cursor moves on, and the stream is looked at two cycles later.
  // Streams of later laps stay where they are. A slot is started only in a
  // cycle without a new close, so a close pushed into it is never missed.
  // The test of the walker's slot against engine time is registered, which
  // starts a slot a cycle later than the time allows.
  logic walk_step;
  logic walk_start;
  ptr_t cursor_next;
  assign walk_step = walking_q && cursor_q.valid && !look_hold;
  assign walk_start = !walking_q && !read_valid_q && !look_valid_q && behind_q && !link_req_i &&
      !unlink_valid_i;

  // The cursor steps past a stream that a new configuration takes out of the
  // list in this cycle
  always_comb begin
    cursor_next = next_q[cursor_q.stream];
    if (op_unlink_cfg && cursor_next.valid && cursor_next.stream == unlink_stream_i) begin
      cursor_next = next_q[unlink_stream_i];
    end
    if (op_unlink_cfg && cursor_q.valid && cursor_q.stream == unlink_stream_i) begin
      cursor_next = next_q[unlink_stream_i];
    end
  end

  sl_ram_1r1w #(
      .Width(TimeNsW),
      .Depth(NumStreams)
  ) u_close (
      .clk_i  (clk_i),
      .we_i   (op_push),
      .waddr_i(link_stream_i),
      .wdata_i(link_close_i),
      .re_i   (walk_step),
      .raddr_i(cursor_q.stream),
      .rdata_o(close_rdata)
  );

  // Slot increments
  // Synthesis shares the all-ones terms of a constant increment into one chain
  // through every bit. Each slot register therefore keeps a registered
  // all-ones flag per block, and a block takes its carry from the flags of
  // the blocks below it.
  localparam int unsigned SlotBlockW = 9;
  localparam int unsigned SlotBlocks = SlotNumW / SlotBlockW;

  function automatic logic [SlotBlocks-1:0] block_full(logic [SlotNumW-1:0] value);
    for (int unsigned b = 0; b < SlotBlocks; b++) begin
      block_full[b] = &value[b*SlotBlockW+:SlotBlockW];
    end
  endfunction

  function automatic logic [SlotNumW-1:0] slot_inc(logic [SlotNumW-1:0] value,
                                                   logic [SlotBlocks-1:0] full);
    logic carry;
    carry = 1'b1;
    for (int unsigned b = 0; b < SlotBlocks; b++) begin
      slot_inc[b*SlotBlockW+:SlotBlockW] = value[b*SlotBlockW+:SlotBlockW] + SlotBlockW'(carry);
      carry = carry && full[b];
    end
  endfunction

  if (SlotNumW % SlotBlockW != 0) begin : g_block_check
    $error("sl_wd_wheel needs whole blocks of the slot number");
  end

  logic [SlotBlocks-1:0] walk_full_q;
  logic [SlotBlocks-1:0] walk_next_full_q;
  logic [  SlotNumW-1:0] walk_after;
  logic [  SlotNumW-1:0] walk_after_next;

  assign walk_after      = slot_inc(walk_q, walk_full_q);
  assign walk_after_next = slot_inc(walk_next_q, walk_next_full_q);

  // A restart loads the walker's slot from engine time and its next slot one
  // edge later from that register, which keeps the engine time's fan-out off
  // the increment. The walker cannot start in that cycle, as a restart
  // clears behind_q.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      walk_q           <= '0;
      walk_next_q      <= SlotNumW'(1);
      walk_full_q      <= '0;
      walk_next_full_q <= '0;
      walk_fix_q       <= 1'b0;
      behind_q         <= 1'b0;
      walking_q        <= 1'b0;
      cursor_q         <= '0;
      read_valid_q     <= 1'b0;
      look_valid_q     <= 1'b0;
    end else if (restart_i || !started_i) begin
      walk_q       <= now_slot_i;
      walk_full_q  <= block_full(now_slot_i);
      walk_fix_q   <= 1'b1;
      behind_q     <= 1'b0;
      walking_q    <= 1'b0;
      cursor_q     <= '0;
      read_valid_q <= 1'b0;
      look_valid_q <= 1'b0;
    end else begin
      walk_fix_q <= 1'b0;
      if (walk_fix_q) begin
        walk_next_q      <= walk_after;
        walk_next_full_q <= block_full(walk_after);
      end
      behind_q <= !time_below(TimeNsW'(now_slot_i), TimeNsW'(walk_q));
      if (!look_hold) begin
        read_valid_q <= walk_step && !(op_unlink_cfg && unlink_stream_i == cursor_q.stream);
        look_valid_q <= read_valid_q && !read_cut;
      end else if (read_cut) begin
        read_valid_q <= 1'b0;
      end
      if (walk_start) begin
        walk_q           <= walk_next_q;
        walk_next_q      <= walk_after_next;
        walk_full_q      <= walk_next_full_q;
        walk_next_full_q <= block_full(walk_after_next);
        behind_q         <= 1'b0;
        walking_q        <= 1'b1;
        cursor_q         <= head_q[walk_next_q[SlotIdxW-1:0]];
      end else if (walking_q && !cursor_q.valid) begin
        walking_q <= 1'b0;
      end else if (walk_step) begin
        cursor_q <= cursor_next;
      end else if (walking_q && op_unlink_cfg && cursor_q.stream == unlink_stream_i) begin
        cursor_q <= cursor_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_step) begin
      read_stream_q <= cursor_q.stream;
    end
    if (!look_hold) begin
      look_stream_q <= read_stream_q;
      look_close_q  <= close_rdata;
      look_due_q    <= !time_below(TimeNsW'(walk_q), TimeNsW'(close_slot));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(a_push_linked, op_push && linked_q[link_stream_i], clk_i, rst_n_i)
  `SL_ASSERT(a_read_linked, !read_valid_q || linked_q[read_stream_q], clk_i, rst_n_i)
  `SL_ASSERT(a_look_linked, !look_valid_q || linked_q[look_stream_q], clk_i, rst_n_i)
  `SL_ASSERT(a_walk_next, walk_fix_q || walk_next_q == walk_q + SlotNumW'(1), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_walk_fix_start, walk_fix_q && walk_start, clk_i, rst_n_i)
  `SL_ASSERT(a_walk_full, walk_full_q == block_full(walk_q), clk_i, rst_n_i)
  `SL_ASSERT(a_walk_next_full, walk_fix_q || walk_next_full_q == block_full(walk_next_q), clk_i,
             rst_n_i)
  `SL_ASSERT_NEVER(a_two_ops, op_push && (op_unlink_cfg || op_unlink_walk), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_two_inserts, direct_ins && op_unlink_walk, clk_i, rst_n_i)
  `SL_ASSERT(a_link_req, !link_valid_i || link_req_i, clk_i, rst_n_i)

endmodule
