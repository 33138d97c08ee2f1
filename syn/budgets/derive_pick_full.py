#!/usr/bin/env python3
"""Port budgets of the full-size stage-2 pick from the slow-corner Liberty and the wire RC."""
import bisect
import gzip
import math
import os
import re
import sys

platform = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7")
lib_dir = os.path.join(platform, "lib", "NLDM")
seq_lib = os.path.join(lib_dir, "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
buf_lib = os.path.join(lib_dir, "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz")
rc_file = os.path.join(platform, "setRC.tcl")

# Queue side sizes: the routed read queue at N 20, scaled by entries at the config's utilization
queue_area_n20 = 4459.0
utilization = 0.45
read_entries = 160
write_entries = 96

# Slews before clock tree synthesis, in ps
clock_slew = 40.0

repeaters = ["BUFx2_ASAP7_75t_R", "BUFx4_ASAP7_75t_R", "BUFx6f_ASAP7_75t_R", "BUFx8_ASAP7_75t_R",
             "BUFx12_ASAP7_75t_R"]
register = "DFFASRHQNx1_ASAP7_75t_R"


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def block(text, header):
    start = text.find(header)
    if start < 0:
        sys.exit(f"{header} not found")
    depth = 0
    for pos in range(text.find("{", start), len(text)):
        if text[pos] == "{":
            depth += 1
        elif text[pos] == "}":
            depth -= 1
            if depth == 0:
                return text[start:pos + 1]
    sys.exit(f"{header} not closed")


def timing_groups(pin_text):
    groups = []
    pos = 0
    while True:
        pos = pin_text.find("timing ()", pos)
        if pos < 0:
            return groups
        group = block(pin_text[pos:], "timing ()")
        groups.append(group)
        pos += len(group)


def table(group, name):
    body = block(group, f"{name} (")
    axes = [[float(v) for v in m.split(",")] for m in re.findall(r'index_\d \("([^"]*)"\)', body)]
    rows = re.findall(r'"([^"]*)"', body[body.find("values"):])
    values = [[float(v) for v in row.split(",")] for row in rows]
    return axes, values


def lookup(tab, x, y):
    (xs, ys), values = tab

    def around(axis, v):
        i = min(max(bisect.bisect_left(axis, v), 1), len(axis) - 1)
        return i - 1, i, (v - axis[i - 1]) / (axis[i] - axis[i - 1])

    i0, i1, fx = around(xs, x)
    j0, j1, fy = around(ys, y)
    low = values[i0][j0] + (values[i0][j1] - values[i0][j0]) * fy
    high = values[i1][j0] + (values[i1][j1] - values[i1][j0]) * fy
    return low + (high - low) * fx


def pin(cell_text, name):
    return block(cell_text, f"pin ({name})")


def arc(cell_text, out_pin, related, kind):
    for group in timing_groups(pin(cell_text, out_pin)):
        if f'related_pin : "{related}"' in group and f"timing_type : {kind}" in group:
            return group
    sys.exit(f"no {kind} arc {related} -> {out_pin}")


def capacitance(cell_text, name):
    return float(re.search(r"\n\s*capacitance : ([0-9.]+);", pin(cell_text, name)).group(1))


# Wire RC of signal nets, in kOhm and fF per um
rc = re.search(r"set_wire_rc -signal -resistance (\S+) -capacitance (\S+)", read_text(rc_file))
res_per_um, cap_per_um = float(rc.group(1)), float(rc.group(2))

seq_text = read_text(seq_lib)
buf_text = read_text(buf_lib)
reg_cell = block(seq_text, f"cell ({register})")


def buffer_arc(cell):
    cell_text = block(buf_text, f"cell ({cell})")
    group = timing_groups(pin(cell_text, "Y"))[0]
    return {
        "cin": capacitance(cell_text, "A"),
        "delay": [table(group, "cell_rise"), table(group, "cell_fall")],
        "slew": [table(group, "rise_transition"), table(group, "fall_transition")],
    }


def segment(buf, length, slew_in):
    load = cap_per_um * length + buf["cin"]
    delay = max(lookup(t, slew_in, load) for t in buf["delay"])
    slew = max(lookup(t, slew_in, load) for t in buf["slew"])
    elmore = res_per_um * length * (cap_per_um * length / 2 + buf["cin"])
    return delay + elmore, math.hypot(slew, math.log(9) * elmore)


def steady(buf, length):
    slew = 20.0
    for _ in range(20):
        delay, slew = segment(buf, length, slew)
    return delay, slew


# Repeater and segment length with the least delay per um
best = None
for cell in repeaters:
    buf = buffer_arc(cell)
    for length in range(10, 401, 5):
        delay, slew = steady(buf, length)
        if best is None or delay / length < best[0]:
            best = (delay / length, cell, buf, length, delay, slew)
per_um, rep_cell, rep, seg_length, seg_delay, seg_slew = best


def wire(length):
    count = max(1, math.ceil(length / seg_length))
    return count * steady(rep, length / count)[0], count


# Register clock-to-output into the first repeater, and setup behind the last
clk_q_arc = arc(reg_cell, "QN", "CLK", "rising_edge")
clk_to_q = max(lookup(table(clk_q_arc, n), clock_slew, rep["cin"]) for n in ("cell_rise", "cell_fall"))
setup_arc = arc(reg_cell, "D", "CLK", "setup_rising")
setup = max(lookup(table(setup_arc, n), seg_slew, clock_slew) for n in ("rise_constraint", "fall_constraint"))

sides = {}
for side, entries in (("read", read_entries), ("write", write_entries)):
    area = queue_area_n20 * entries / 20
    edge = math.sqrt(area / utilization)
    delay, count = wire(edge)
    sides[side] = (entries, area, edge, delay, count)

out_delay, _ = wire(seg_length)
read_in = clk_to_q + sides["read"][3]
write_in = clk_to_q + sides["write"][3]
out_max = setup + out_delay

print("# Generated by syn/budgets/derive_pick_full.py from the slow-corner Liberty and setRC.tcl")
print(f"# wire {res_per_um * 1000:.1f} Ohm/um {cap_per_um:.4f} fF/um")
print(f"# repeater {rep_cell}, {seg_length} um segments, {seg_delay:.1f} ps each ({per_um * 1000:.1f} ps/mm)")
print(f"# {register} clock to output {clk_to_q:.1f} ps, setup {setup:.1f} ps")
for side, (entries, area, edge, delay, count) in sides.items():
    print(f"# {side} side N {entries}: {area:,.0f} um2 cells, core edge {edge:.1f} um, "
          f"wire {delay:.1f} ps in {count} segments")

print(f"""set_input_delay  -max {read_in:.0f} -clock clk {{*}}$budget_options $ports_in
set_input_delay  -max {write_in:.0f} -clock clk {{*}}$budget_options [get_ports wr_*]
set_output_delay -max {out_max:.0f} -clock clk {{*}}$budget_options [all_outputs]""")
