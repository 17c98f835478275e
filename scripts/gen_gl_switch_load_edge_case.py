#!/usr/bin/env python3
# Menu load edge case

import argparse
import json
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
OUT = ROOT / "dv/tests/cases/gl_switch_load_edge.json"
OUT_BEAT_NINE = ROOT / "dv/tests/cases/gl_switch_load_beat9.json"

XING = 10
ORBIT = 16
GL_LATENCY = 40
BEATS = 10
LAST_BEAT = GL_LATENCY + BEATS - 1
APB_CYCLES = 2
BASE_DELAY = 90

# Shadow registers rewritten from L, each toggling between two values
MENU_ID, INST_MENU_ID, MHT_JET_THR = 0x0800, 0x0804, 0x0808
COND_THR = [0x0C04 + 16 * index for index in range(3)]
PRESCALE_0, PRESCALE_3 = 0x0C0C, 0x0C3C
ORDER = [MENU_ID, INST_MENU_ID, MHT_JET_THR, COND_THR[0], COND_THR[1], COND_THR[2], PRESCALE_0, PRESCALE_3]
VALUES = {
    INST_MENU_ID: (2021, 2022),
    MHT_JET_THR: (0, 900000),
    COND_THR[0]: (24000000, 27000000),
    COND_THR[1]: (1950000, 2000000),
    COND_THR[2]: (5000000, 7000000),
    PRESCALE_0: (1, 2),
    PRESCALE_3: (3, 1),
}
MENU_ID_BASE = 0x5A00

# Switches every orbit: tick of the crossing with ID 0, FRAME_DELAY at its start, crossing
# (ticks after the switch) and delay that put one taking near L, first write at L or L + 1, the
# register written first, and the delay from the ninth crossing on, for the next switch
SWITCHES = [
    {"delay": 90, "move": (4, 98), "write": 0, "first": MENU_ID, "next": 90},
    {"delay": 90, "move": (4, 99), "write": 1, "first": INST_MENU_ID, "next": 90},
    {"delay": 90, "move": (4, 100), "write": 0, "first": COND_THR[0], "next": 90},
    {"delay": 90, "move": None, "write": 1, "first": MHT_JET_THR, "next": 90},
    {"delay": 90, "move": (4, 97), "write": 0, "first": PRESCALE_0, "next": 90},
    {"delay": 90, "move": (4, 101), "write": 1, "first": COND_THR[1], "next": 90},
    {"delay": 90, "move": (4, 98), "write": 1, "first": COND_THR[2], "next": 90},
    {"delay": 90, "move": (4, 99), "write": 0, "first": PRESCALE_3, "next": 90},
    {"delay": 90, "move": (4, 100), "write": 1, "first": MENU_ID, "next": 103},
    # Close follow: three writes and the arm right after L, and the next crossing ID 0 one cycle
    # after the arm. The delay drops to 20 after the crossing taken in L + 10, so that crossing
    # is the last of this menu and is taken after the next switch has started.
    {"delay": 103, "move": (4, 112), "drop": (6, 20), "write": 0, "first": MENU_ID,
     "registers": [MENU_ID, INST_MENU_ID, COND_THR[0]]},
    {"delay": 20, "move": (1, 59), "write": 1, "first": INST_MENU_ID, "next": 59},
    {"delay": 59, "move": (4, 67), "write": 0, "first": MHT_JET_THR, "next": 59},
    {"delay": 59, "move": None, "write": None},
]
FIRST_SWITCH = 1

# Beat 9 of a crossing taken in L - 11 reaches the sums unit in L. Takings in L - 12 to L - 10
# put beat 9 in L - 1 to L + 1, while the ring ET threshold is rewritten from L between a value
# that every crossing passes and one that none passes, so that a crossing judged with the
# rewritten shadow shows in its trigger bits.
BEAT_NINE_THR = (0, 4000000000)
SWITCHES_BEAT_NINE = [
    {"delay": 90, "move": (3, move), "write": 0, "first": COND_THR[0], "next": 90,
     "registers": [COND_THR[0], MENU_ID]}
    for move in (98, 97, 99, 98, 98, 97)
] + [{"delay": 90, "move": None, "write": None}]


def first_menu(values):
    return {
        "menu_id": MENU_ID_BASE + 1,
        "inst_menu_id": VALUES[INST_MENU_ID][0],
        "mht_jet_thr": VALUES[MHT_JET_THR][0],
        "conds": [
            {"kind": 4, "thr": values[COND_THR[0]][0], "prescale": VALUES[PRESCALE_0][0]},
            {"kind": 0, "count": 1, "thr": VALUES[COND_THR[1]][0], "prescale": 1},
            {"kind": 7, "thr": VALUES[COND_THR[2]][0], "prescale": 1},
            {"kind": 6, "thr": 12000000, "prescale": VALUES[PRESCALE_3][0]},
            {"kind": 8, "prescale": 1},
            {"kind": 5, "thr": 3200000000, "prescale": 2},
        ],
    }


def relative(offset):
    return "L" if offset == 0 else f"L {'+' if offset > 0 else '-'} {abs(offset)}"


def delay_write(actions, tick, value):
    # Write in the crossing before, so the value applies from the crossing of tick
    actions.append({"tick": tick - 1, "do": "frame_delay", "value": value, "offset": 4, "exact": True})
    actions.append({"tick": tick, "do": "source_delay", "value": value})


def pinned(actions, cycle, action):
    action.update(tick=cycle // XING, offset=cycle % XING, exact=True)
    actions.append(action)


def build(switches, values):
    actions, faults, notes = [], [], []
    state = {address: 0 for address in values}
    menu_index = 1
    for index, switch in enumerate(switches):
        tick = (FIRST_SWITCH + index) * ORBIT
        start = XING * tick
        last = start + switch["delay"] + LAST_BEAT
        if index:
            actions.append({"tick": tick, "do": "source_menu", "value": values[INST_MENU_ID][state[INST_MENU_ID]]})

        # Takings placed around L by a FRAME_DELAY raise
        delay, taken = switch["delay"], []
        if switch["move"]:
            after, delay = switch["move"]
            delay_write(actions, tick + after, delay)
            taken.append((after, start + XING * after + delay - last))
        else:
            taken.append((5, start + XING * 5 + delay - last))
        following = (FIRST_SWITCH + index + 1) * ORBIT

        # Back to the next switch's delay; crossings that it skips carry no frames
        lowered = switch.get("drop") or ((9, switch["next"]) if switch.get("next", delay) != delay else None)
        if lowered:
            after, value = lowered
            delay_write(actions, tick + after, value)
            last_sent = start + XING * (after - 1) + delay
            for skipped in range(tick + after, following):
                if XING * skipped + value >= last_sent + BEATS:
                    break
                faults.append({"tick": skipped, "kind": "absent_valid"})
            if switch.get("drop"):
                taken.append((after - 1, last_sent - last))

        # Rewrite the shadow from L or L + 1, then arm the next menu
        if switch["write"] is None:
            notes.append(f"switch at tick {tick}: tick {tick + taken[0][0]} taken in {relative(taken[0][1])}, "
                         "no rewrite")
            continue
        registers = switch.get("registers", ORDER)
        shift = registers.index(switch["first"])
        cycle = last + switch["write"]
        menu_index += 1
        for address in registers[shift:] + registers[:shift]:
            if address == MENU_ID:
                value = MENU_ID_BASE + menu_index
            else:
                state[address] ^= 1
                value = values[address][state[address]]
            pinned(actions, cycle, {"do": "write", "addr": f"0x{address:04X}", "data": value})
            cycle += APB_CYCLES
        pinned(actions, cycle, {"do": "arm"})
        if cycle + 1 >= XING * following:
            raise SystemExit(f"arm of switch {index + 1} is not served before tick {following}")
        placed = " and ".join(f"tick {tick + after} taken in {relative(offset)}" for after, offset in taken)
        notes.append(f"switch at tick {tick}: {placed}, writes from {relative(switch['write'])}, "
                     f"arm in {relative(cycle - last)}")
    actions.sort(key=lambda action: (action["tick"], action.get("offset", 0)))
    return actions, faults, notes


def case():
    actions, faults, notes = build(SWITCHES, VALUES)
    description = ("Generated by scripts/gen_gl_switch_load_edge_case.py. Crossings taken (first input "
                   "beat E) around the cycle L of the last beat of each switch frame, placed by FRAME_DELAY "
                   "raised under traffic, while the shadow is rewritten from L or L + 1 (menu ID, instance "
                   "menu ID, MHT_JET_THR, thresholds and prescales) and armed again, the 10th switch arming "
                   "right after L so that the next starts in L + 8 while its last old crossing is taken in "
                   "L + 10. Placements by switch: " + "; ".join(notes))
    return {
        "kind": "global",
        "description": description,
        "seed": 5150,
        "orbit_length": ORBIT,
        "frame_delay": BASE_DELAY,
        "ticks": (FIRST_SWITCH + len(SWITCHES)) * ORBIT,
        "source_menu_id": VALUES[INST_MENU_ID][0],
        "first_menu": "first",
        "traffic": {"style": "random", "occupancy": 0.4, "flag_rate": 0.05},
        "menus": {"first": first_menu(VALUES)},
        "actions": actions,
        "faults": faults,
        "load_edges": {"reach": 10, "takings": [-2, -1, 0, 1, 2, 10], "writes": [0, 1]},
        "mixed": [0, 1, 2, 3, 5],
        "expect": {"switches": len(SWITCHES), "skipped": 10},
    }


def case_beat_nine():
    values = dict(VALUES)
    values[COND_THR[0]] = BEAT_NINE_THR
    actions, faults, notes = build(SWITCHES_BEAT_NINE, values)
    description = ("Generated by scripts/gen_gl_switch_load_edge_case.py --beat-nine. Crossings taken in "
                   "L - 12 to L - 10 of the cycle L of the last beat of each switch frame, so that their beat 9 "
                   "reaches the sums unit in L - 1 to L + 1, placed by FRAME_DELAY raised under traffic, while "
                   "the ring ET threshold of condition 0 is rewritten from L between 0 and 4,000,000,000 and "
                   "the next menu armed. Placements by switch: " + "; ".join(notes))
    return {
        "kind": "global",
        "description": description,
        "seed": 5151,
        "orbit_length": ORBIT,
        "frame_delay": BASE_DELAY,
        "ticks": (FIRST_SWITCH + len(SWITCHES_BEAT_NINE)) * ORBIT,
        "source_menu_id": values[INST_MENU_ID][0],
        "first_menu": "first",
        "traffic": {"style": "random", "occupancy": 0.4, "flag_rate": 0.05},
        "menus": {"first": first_menu(values)},
        "actions": actions,
        "faults": faults,
        "load_edges": {"reach": 12, "takings": [-12, -11, -10], "writes": [0]},
        "mixed": [0],
        "expect": {"switches": len(SWITCHES_BEAT_NINE) - 1},
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--beat-nine", action="store_true", help="write the case of beat 9 in the load cycle")
    parser.add_argument("--out")
    args = parser.parse_args()
    content = case_beat_nine() if args.beat_nine else case()
    args.out = args.out or str(OUT_BEAT_NINE if args.beat_nine else OUT)
    Path(args.out).write_text(json.dumps(content, indent=2) + "\n")
    print(f"gen_gl_switch_load_edge_case: {len(content['actions'])} actions written to {args.out}")


if __name__ == "__main__":
    main()
