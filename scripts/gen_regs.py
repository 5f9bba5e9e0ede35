#!/usr/bin/env python3
# =============================================================================
# gen_regs.py: writes the C register header from the register map
# =============================================================================

"""Writes sw/sl_tsn_switch_regs.h, or checks it with --check."""

import argparse
import os
import sys

HEADER = "sw/sl_tsn_switch_regs.h"
COLUMN = 36

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

# Each section is a title and a list of items. An item is a define (name,
# value), a comment (a string), or None for a blank line.

REGIONS = [
    ("SL_GLOBAL_BASE", "0x00000u"),
    ("SL_PORT_BASE", "0x10000u"),
    ("SL_PORT_STRIDE", "0x00400u"),
    ("SL_STREAM_BASE", "0x20000u"),
    ("SL_STREAM_STRIDE", "0x00040u"),
    ("SL_GATE_BASE", "0x40000u"),
    ("SL_GATE_STRIDE", "0x00800u"),
    ("SL_COUNTER_BASE", "0x50000u"),
    ("SL_COUNTER_PORT_STRIDE", "0x00100u"),
    ("SL_QUEUE_DROP_BASE", "0x58000u"),
    ("SL_STREAM_COUNTER_BASE", "0x60000u"),
    ("SL_STREAM_COUNTER_STRIDE", "0x00040u"),
    ("SL_EVENT_LOG_BASE", "0x70000u"),
    ("SL_EVENT_LOG_ENTRIES", "512u"),
    ("SL_EVENT_LOG_STRIDE", "0x00010u"),
    None,
    ("SL_NUM_QUEUES", "8u"),
    ("SL_NUM_PCP", "8u"),
    ("SL_MAX_PORTS", "8u"),
    ("SL_MAX_STREAMS", "256u"),
]

GLOBAL = [
    ("SL_ID", "0x000u"),
    ("SL_VERSION", "0x004u"),
    ("SL_BUILD0", "0x008u"),
    ("SL_BUILD1", "0x00Cu"),
    ("SL_SCRATCH", "0x010u"),
    ("SL_IRQ_STATUS", "0x020u"),
    ("SL_IRQ_ENABLE", "0x024u"),
    ("SL_MAX_FRAME_LEN", "0x030u"),
    ("SL_ESTOP_DA_LO", "0x034u"),
    ("SL_ESTOP_DA_HI", "0x038u"),
    ("SL_ESTOP_CTRL", "0x03Cu"),
    ("SL_ESTOP_MASK", "0x040u"),
    ("SL_FREE_CELLS", "0x044u"),
    ("SL_PORT_STATUS", "0x048u"),
    ("SL_ESTOP_RECEIVED", "0x04Cu"),
    ("SL_TIME_STEP_THRESH", "0x050u"),
    ("SL_REARM_THRESH", "0x054u"),
    ("SL_TIME_STATUS", "0x058u"),
    None,
    "Values",
    ("SL_ID_VALUE", "0x534C5453u"),
    ("SL_VERSION_VALUE", "0x00010000u"),
    None,
    "BUILD0",
    ("SL_BUILD0_PORTS_SHIFT", "0u"),
    ("SL_BUILD0_PORTS_MASK", "0x000000FFu"),
    ("SL_BUILD0_STREAMS_SHIFT", "8u"),
    ("SL_BUILD0_STREAMS_MASK", "0x00FFFF00u"),
    None,
    "BUILD1",
    ("SL_BUILD1_CELLS_SHIFT", "0u"),
    ("SL_BUILD1_CELLS_MASK", "0x0000FFFFu"),
    ("SL_BUILD1_DESC_SHIFT", "16u"),
    ("SL_BUILD1_DESC_MASK", "0x00FF0000u"),
    None,
    "IRQ_STATUS and IRQ_ENABLE bits, IRQ_STATUS is write 1 to clear",
    ("SL_IRQ_INSTALL_ERR", "(1u << 0)"),
    ("SL_IRQ_WD_MISSING", "(1u << 1)"),
    ("SL_IRQ_WD_ALARM", "(1u << 2)"),
    ("SL_IRQ_EVLOG_OVF", "(1u << 3)"),
    ("SL_IRQ_ESTOP", "(1u << 4)"),
    ("SL_IRQ_PORT_DOWN", "(1u << 5)"),
    ("SL_IRQ_UNDERRUN", "(1u << 6)"),
    ("SL_IRQ_ALL", "0x0000007Fu"),
    None,
    "MAX_FRAME_LEN, bytes on the wire with the FCS. A written value outside\n"
    " * 64..2040 is stored as the nearer limit.",
    ("SL_MAX_FRAME_LEN_SHIFT", "0u"),
    ("SL_MAX_FRAME_LEN_MASK", "0x00000FFFu"),
    ("SL_MAX_FRAME_LEN_MIN", "64u"),
    ("SL_MAX_FRAME_LEN_MAX", "2040u"),
    ("SL_MAX_FRAME_LEN_RESET", "1528u"),
    None,
    "ESTOP_DA_LO holds DA[31:0] and ESTOP_DA_HI holds DA[47:32]. DA[47:40] is\n"
    " * the first byte on the wire.",
    ("SL_ESTOP_DA_HI_SHIFT", "0u"),
    ("SL_ESTOP_DA_HI_MASK", "0x0000FFFFu"),
    None,
    "ESTOP_CTRL",
    ("SL_ESTOP_CTRL_ENABLE", "(1u << 0)"),
    None,
    "ESTOP_MASK, PORT_STATUS and TIME_STATUS carry one bit per port",
    ("SL_PORT_BIT(p)", "(1u << (p))"),
    None,
    "TIME_STATUS",
    ("SL_TIME_STATUS_EPOCH_SHIFT", "16u"),
    ("SL_TIME_STATUS_EPOCH_MASK", "0x00FF0000u"),
    None,
    "Thresholds in ns",
    ("SL_TIME_STEP_THRESH_RESET", "8u"),
    ("SL_REARM_THRESH_RESET", "1024u"),
]

WATCHDOG = [
    ("SL_WD_CTRL", "0x100u"),
    ("SL_WD_ALARM", "0x104u"),
    ("SL_EVLOG_WPTR", "0x110u"),
    ("SL_EVLOG_RPTR", "0x114u"),
    ("SL_EVLOG_OVERFLOW", "0x118u"),
    None,
    "WD_CTRL",
    ("SL_WD_CTRL_LOG_ON_TIME", "(1u << 0)"),
    None,
    "WD_ALARM, bit 0 is write 1 to clear",
    ("SL_WD_ALARM_RAISED", "(1u << 0)"),
    ("SL_WD_ALARM_STREAM_SHIFT", "16u"),
    ("SL_WD_ALARM_STREAM_MASK", "0xFFFF0000u"),
    None,
    "EVLOG_WPTR and EVLOG_RPTR",
    ("SL_EVLOG_INDEX_MASK", "0x000001FFu"),
    ("SL_EVLOG_WPTR_FULL", "(1u << 16)"),
    None,
    "Event log entry i, four words",
    ("SL_EVLOG_ENTRY(i)", "(SL_EVENT_LOG_BASE + (i) * SL_EVENT_LOG_STRIDE)"),
    ("SL_EVLOG_INFO(i)", "(SL_EVLOG_ENTRY(i) + 0x0u)"),
    ("SL_EVLOG_STAMP_LO(i)", "(SL_EVLOG_ENTRY(i) + 0x4u)"),
    ("SL_EVLOG_STAMP_HI(i)", "(SL_EVLOG_ENTRY(i) + 0x8u)"),
    ("SL_EVLOG_STAMP_FRAC(i)", "(SL_EVLOG_ENTRY(i) + 0xCu)"),
    ("SL_EVLOG_INFO_STREAM_MASK", "0x0000FFFFu"),
    ("SL_EVLOG_INFO_VERDICT_SHIFT", "16u"),
    ("SL_EVLOG_INFO_VERDICT_MASK", "0x00070000u"),
    ("SL_EVLOG_INFO_PORT_SHIFT", "20u"),
    ("SL_EVLOG_INFO_PORT_MASK", "0x00700000u"),
    ("SL_EVLOG_INFO_LOCK", "(1u << 24)"),
    ("SL_EVLOG_INFO_VALID", "(1u << 31)"),
    None,
    "Verdict codes",
    ("SL_VERDICT_EARLY", "1u"),
    ("SL_VERDICT_ON_TIME", "2u"),
    ("SL_VERDICT_LATE", "3u"),
    ("SL_VERDICT_MISSING", "4u"),
]

ESTOP = [
    ("SL_ESTOP_FORWARDED", "0x200u"),
    ("SL_ESTOP_INJECTED", "0x204u"),
    ("SL_ESTOP_TRUNCATED", "0x208u"),
    ("SL_ESTOP_TOO_LONG", "0x20Cu"),
    ("SL_ESTOP_BAD_END", "0x210u"),
    ("SL_INJ_CTRL", "0x220u"),
    ("SL_INJ_TEMPLATE(i)", "(0x240u + 4u * (i))"),
    None,
    "INJ_CTRL",
    ("SL_INJ_CTRL_ENABLE", "(1u << 0)"),
    None,
    "The template holds 60 bytes. Bytes 14 and 15 are replaced by the stream\n"
    " * handle and byte 16 by the reason code.",
    ("SL_INJ_TEMPLATE_WORDS", "15u"),
    ("SL_INJ_HANDLE_BYTE", "14u"),
    ("SL_INJ_REASON_BYTE", "16u"),
]

SEQUENCE = [
    ("SL_SEQ_TICK", "0x300u"),
    ("SL_SEQ_TICK_RESET", "1000u"),
]

PORT = [
    ("SL_PORT(p)", "(SL_PORT_BASE + (p) * SL_PORT_STRIDE)"),
    None,
    ("SL_PORT_DEFAULT_MASK(p)", "(SL_PORT(p) + 0x000u)"),
    ("SL_PORT_PCP_MAP(p)", "(SL_PORT(p) + 0x004u)"),
    ("SL_PORT_QUEUE_PREEMPT(p)", "(SL_PORT(p) + 0x040u)"),
    ("SL_PORT_LATENCY_COMP(p)", "(SL_PORT(p) + 0x044u)"),
    ("SL_PORT_HOLD_ADVANCE(p)", "(SL_PORT(p) + 0x048u)"),
    ("SL_PORT_QUEUE_LIMIT(p, q)", "(SL_PORT(p) + 0x080u + 4u * (q))"),
    ("SL_PORT_QUEUE_OCCUPANCY(p, q)", "(SL_PORT(p) + 0x0C0u + 4u * (q))"),
    ("SL_PORT_QUEUE_DEPTH(p, q)", "(SL_PORT(p) + 0x0E0u + 4u * (q))"),
    ("SL_PORT_GATE_CTRL(p)", "(SL_PORT(p) + 0x100u)"),
    ("SL_PORT_GATE_STATUS(p)", "(SL_PORT(p) + 0x104u)"),
    ("SL_PORT_ADMIN_BASE_LO(p)", "(SL_PORT(p) + 0x108u)"),
    ("SL_PORT_ADMIN_BASE_HI(p)", "(SL_PORT(p) + 0x10Cu)"),
    ("SL_PORT_ADMIN_CYCLE(p)", "(SL_PORT(p) + 0x110u)"),
    ("SL_PORT_ADMIN_LEN(p)", "(SL_PORT(p) + 0x114u)"),
    ("SL_PORT_OPER_BASE_LO(p)", "(SL_PORT(p) + 0x120u)"),
    ("SL_PORT_OPER_BASE_HI(p)", "(SL_PORT(p) + 0x124u)"),
    ("SL_PORT_OPER_CYCLE(p)", "(SL_PORT(p) + 0x128u)"),
    ("SL_PORT_OPER_LEN(p)", "(SL_PORT(p) + 0x12Cu)"),
    None,
    "PCP_MAP, three bits of queue per PCP, identity at reset",
    ("SL_PCP_MAP_SHIFT(pcp)", "(3u * (pcp))"),
    ("SL_PCP_MAP_MASK(pcp)", "(0x7u << SL_PCP_MAP_SHIFT(pcp))"),
    ("SL_PCP_MAP_RESET", "0x00FAC688u"),
    None,
    "QUEUE_PREEMPT, one bit per queue",
    ("SL_QUEUE_BIT(q)", "(1u << (q))"),
    None,
    "GATE_CTRL and GATE_STATUS",
    ("SL_GATE_CTRL_ENABLE", "(1u << 0)"),
    ("SL_GATE_CTRL_CHANGE", "(1u << 1)"),
    ("SL_GATE_STATUS_ACTIVE", "(1u << 0)"),
    ("SL_GATE_STATUS_PENDING", "(1u << 1)"),
    ("SL_GATE_STATUS_ENTRY_SHIFT", "8u"),
    ("SL_GATE_STATUS_ENTRY_MASK", "0x00003F00u"),
    ("SL_GATE_STATUS_GATES_SHIFT", "16u"),
    ("SL_GATE_STATUS_GATES_MASK", "0x00FF0000u"),
    ("SL_GATE_STATUS_HOLD", "(1u << 24)"),
    ("SL_GATE_CYCLE_MIN", "1024u"),
    ("SL_GATE_ENTRIES", "64u"),
    None,
    "Gate list entries, administrative and operational",
    ("SL_GATE(p)", "(SL_GATE_BASE + (p) * SL_GATE_STRIDE)"),
    ("SL_GATE_ADMIN_INTERVAL(p, e)", "(SL_GATE(p) + 8u * (e))"),
    ("SL_GATE_ADMIN_GATES(p, e)", "(SL_GATE(p) + 8u * (e) + 4u)"),
    ("SL_GATE_OPER_INTERVAL(p, e)", "(SL_GATE(p) + 0x400u + 8u * (e))"),
    ("SL_GATE_OPER_GATES(p, e)", "(SL_GATE(p) + 0x404u + 8u * (e))"),
    ("SL_GATE_ENTRY_GATES_MASK", "0x000000FFu"),
    ("SL_GATE_ENTRY_HOLD", "(1u << 8)"),
]

STREAM = [
    ("SL_STREAM(s)", "(SL_STREAM_BASE + (s) * SL_STREAM_STRIDE)"),
    None,
    ("SL_STREAM_KEY_DA_LO(s)", "(SL_STREAM(s) + 0x00u)"),
    ("SL_STREAM_KEY_DA_HI(s)", "(SL_STREAM(s) + 0x04u)"),
    ("SL_STREAM_KEY_CTRL(s)", "(SL_STREAM(s) + 0x08u)"),
    ("SL_STREAM_KEY_STATUS(s)", "(SL_STREAM(s) + 0x0Cu)"),
    ("SL_STREAM_FWD_MASK(s)", "(SL_STREAM(s) + 0x10u)"),
    ("SL_STREAM_FWD_CTRL(s)", "(SL_STREAM(s) + 0x14u)"),
    ("SL_STREAM_WD_START_LO(s)", "(SL_STREAM(s) + 0x20u)"),
    ("SL_STREAM_WD_START_HI(s)", "(SL_STREAM(s) + 0x24u)"),
    ("SL_STREAM_WD_PERIOD(s)", "(SL_STREAM(s) + 0x28u)"),
    ("SL_STREAM_WD_WINDOW(s)", "(SL_STREAM(s) + 0x2Cu)"),
    ("SL_STREAM_WD_CTRL(s)", "(SL_STREAM(s) + 0x30u)"),
    ("SL_STREAM_WD_STATUS(s)", "(SL_STREAM(s) + 0x34u)"),
    ("SL_STREAM_SEQ_CTRL(s)", "(SL_STREAM(s) + 0x38u)"),
    ("SL_STREAM_SEQ_STATUS(s)", "(SL_STREAM(s) + 0x3Cu)"),
    None,
    "KEY_DA_HI",
    ("SL_KEY_DA_HI_DA_SHIFT", "0u"),
    ("SL_KEY_DA_HI_DA_MASK", "0x0000FFFFu"),
    ("SL_KEY_DA_HI_VID_SHIFT", "16u"),
    ("SL_KEY_DA_HI_VID_MASK", "0x0FFF0000u"),
    None,
    "KEY_CTRL, a write installs (valid set) or removes (valid clear) the key",
    ("SL_KEY_CTRL_VALID", "(1u << 0)"),
    None,
    "KEY_STATUS",
    ("SL_KEY_STATUS_INSTALLED", "(1u << 0)"),
    ("SL_KEY_STATUS_NO_ROOM", "(1u << 1)"),
    ("SL_KEY_STATUS_PLACE_SHIFT", "2u"),
    ("SL_KEY_STATUS_PLACE_MASK", "0x0000000Cu"),
    ("SL_KEY_PLACE_TABLE_A", "0u"),
    ("SL_KEY_PLACE_TABLE_B", "1u"),
    ("SL_KEY_PLACE_OVERFLOW", "2u"),
    None,
    "FWD_CTRL, a write commits FWD_MASK and FWD_CTRL",
    ("SL_FWD_CTRL_QUEUE_SHIFT", "0u"),
    ("SL_FWD_CTRL_QUEUE_MASK", "0x00000007u"),
    ("SL_FWD_CTRL_SEQ_GEN", "(1u << 8)"),
    ("SL_FWD_CTRL_RECOVERY", "(1u << 9)"),
    ("SL_FWD_CTRL_DROP_ON_VERDICT", "(1u << 10)"),
    ("SL_FWD_CTRL_TAG_MASK_SHIFT", "16u"),
    ("SL_FWD_CTRL_TAG_MASK_MASK", "0x00FF0000u"),
    ("SL_FWD_CTRL_VALID", "(1u << 31)"),
    None,
    "WD_CTRL_S, a write commits the four watchdog words before it and arms\n"
    " * the stream",
    ("SL_WD_CTRL_S_ENABLE", "(1u << 0)"),
    ("SL_WD_CTRL_S_CRITICAL", "(1u << 1)"),
    ("SL_WD_CTRL_S_THRESHOLD_SHIFT", "8u"),
    ("SL_WD_CTRL_S_THRESHOLD_MASK", "0x0000FF00u"),
    ("SL_WD_PERIOD_MIN", "1024u"),
    None,
    "WD_STATUS",
    ("SL_WD_STATUS_ARMED", "(1u << 0)"),
    ("SL_WD_STATUS_MISSES_SHIFT", "8u"),
    ("SL_WD_STATUS_MISSES_MASK", "0x0000FF00u"),
    None,
    "SEQ_CTRL, a write resets the stream's recovery state",
    ("SL_SEQ_CTRL_HISTORY_SHIFT", "0u"),
    ("SL_SEQ_CTRL_HISTORY_MASK", "0x0000003Fu"),
    ("SL_SEQ_CTRL_TIMEOUT_SHIFT", "16u"),
    ("SL_SEQ_CTRL_TIMEOUT_MASK", "0xFFFF0000u"),
    ("SL_SEQ_HISTORY_MAX", "32u"),
    None,
    "SEQ_STATUS",
    ("SL_SEQ_STATUS_NEXT_SHIFT", "0u"),
    ("SL_SEQ_STATUS_NEXT_MASK", "0x0000FFFFu"),
    ("SL_SEQ_STATUS_LATEST_SHIFT", "16u"),
    ("SL_SEQ_STATUS_LATEST_MASK", "0xFFFF0000u"),
]

COUNTERS = [
    "A 64-bit counter is read LO first, which latches HI for the next read",
    ("SL_COUNTER_PORT(p)", "(SL_COUNTER_BASE + (p) * SL_COUNTER_PORT_STRIDE)"),
    None,
    ("SL_CNT_RX_FRAMES(p)", "(SL_COUNTER_PORT(p) + 0x00u)"),
    ("SL_CNT_RX_BYTES_LO(p)", "(SL_COUNTER_PORT(p) + 0x04u)"),
    ("SL_CNT_RX_BYTES_HI(p)", "(SL_COUNTER_PORT(p) + 0x08u)"),
    ("SL_CNT_DROP_FRAME_ERR(p)", "(SL_COUNTER_PORT(p) + 0x10u)"),
    ("SL_CNT_DROP_OVERFLOW(p)", "(SL_COUNTER_PORT(p) + 0x14u)"),
    ("SL_CNT_DROP_NO_DEST(p)", "(SL_COUNTER_PORT(p) + 0x18u)"),
    ("SL_CNT_TX_FRAMES(p)", "(SL_COUNTER_PORT(p) + 0x20u)"),
    ("SL_CNT_TX_BYTES_LO(p)", "(SL_COUNTER_PORT(p) + 0x24u)"),
    ("SL_CNT_TX_BYTES_HI(p)", "(SL_COUNTER_PORT(p) + 0x28u)"),
    ("SL_CNT_DROP_PORT_DOWN(p)", "(SL_COUNTER_PORT(p) + 0x30u)"),
    None,
    ("SL_CNT_DROP_QUEUE_FULL(p, q)",
     "\\\n  (SL_QUEUE_DROP_BASE + (p) * SL_COUNTER_PORT_STRIDE + 4u * (q))"),
    None,
    "Stream counters",
    ("SL_STREAM_COUNTER(s)", "(SL_STREAM_COUNTER_BASE + (s) * SL_STREAM_COUNTER_STRIDE)"),
    ("SL_CNT_WD_EARLY(s)", "(SL_STREAM_COUNTER(s) + 0x00u)"),
    ("SL_CNT_WD_ON_TIME(s)", "(SL_STREAM_COUNTER(s) + 0x04u)"),
    ("SL_CNT_WD_LATE(s)", "(SL_STREAM_COUNTER(s) + 0x08u)"),
    ("SL_CNT_WD_MISSING(s)", "(SL_STREAM_COUNTER(s) + 0x0Cu)"),
    ("SL_CNT_DROP_WATCHDOG(s)", "(SL_STREAM_COUNTER(s) + 0x10u)"),
    ("SL_CNT_WD_NO_VERDICT(s)", "(SL_STREAM_COUNTER(s) + 0x14u)"),
    ("SL_CNT_SEQ_PASSED(s)", "(SL_STREAM_COUNTER(s) + 0x20u)"),
    ("SL_CNT_SEQ_DUPLICATE(s)", "(SL_STREAM_COUNTER(s) + 0x24u)"),
    ("SL_CNT_SEQ_OUT_OF_ORDER(s)", "(SL_STREAM_COUNTER(s) + 0x28u)"),
    ("SL_CNT_SEQ_ROGUE(s)", "(SL_STREAM_COUNTER(s) + 0x2Cu)"),
    ("SL_CNT_SEQ_LOST(s)", "(SL_STREAM_COUNTER(s) + 0x30u)"),
    ("SL_CNT_SEQ_RESETS(s)", "(SL_STREAM_COUNTER(s) + 0x34u)"),
    ("SL_CNT_DROP_RECOVERY(s)", "(SL_STREAM_COUNTER(s) + 0x38u)"),
    None,
    "Drop reasons counted above",
    ("SL_DROP_FRAME_ERR", "1u"),
    ("SL_DROP_OVERFLOW", "2u"),
    ("SL_DROP_NO_DEST", "3u"),
    ("SL_DROP_WATCHDOG", "4u"),
    ("SL_DROP_RECOVERY", "5u"),
    ("SL_DROP_QUEUE_FULL", "6u"),
    ("SL_DROP_PORT_DOWN", "7u"),
]

SECTIONS = [
    ("Regions", REGIONS),
    ("Global registers", GLOBAL),
    ("Watchdog registers", WATCHDOG),
    ("Emergency-stop registers", ESTOP),
    ("Sequence registers", SEQUENCE),
    ("Per-port registers", PORT),
    ("Stream table", STREAM),
    ("Counters", COUNTERS),
]

# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

RULE = "/* " + "=" * 77 + "\n"
RULE_END = " * " + "=" * 77 + " */\n"


def define(name, value):
    text = f"#define {name}"
    if value.startswith("\\"):
        return text + " " + value + "\n"
    return text.ljust(COLUMN - 1) + " " + value + "\n"


def render():
    out = [RULE, " * sl_tsn_switch_regs.h: register map of sl_tsn_switch\n", RULE_END, "\n"]
    out.append("/* Generated by scripts/gen_regs.py from its register map. Edit the\n"
               " * script, not this file. */\n\n")
    out.append("#ifndef SL_TSN_SWITCH_REGS_H\n#define SL_TSN_SWITCH_REGS_H\n\n")
    out.append("/* Byte offsets from the base of the AXI4-Lite register port. Every register\n"
               " * is 32 bits wide and must be written whole. Sizes of a build are read from\n"
               " * BUILD0 and BUILD1. */\n\n")
    for title, items in SECTIONS:
        out += [RULE, f" * {title}\n", RULE_END, "\n"]
        for item in items:
            if item is None:
                out.append("\n")
            elif isinstance(item, str):
                out.append(f"/* {item} */\n")
            else:
                out.append(define(*item))
        out.append("\n")
    out.append("#endif /* SL_TSN_SWITCH_REGS_H */\n")
    return "".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(__file__), ".."))
    parser.add_argument("--check", action="store_true",
                        help="fail when the header differs from the map")
    args = parser.parse_args()
    path = os.path.join(args.root, HEADER)
    text = render()
    if args.check:
        with open(path, encoding="utf-8") as handle:
            if handle.read() != text:
                print(f"error: {HEADER} differs from scripts/gen_regs.py", file=sys.stderr)
                return 1
        return 0
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
