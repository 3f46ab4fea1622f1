"""Groups of the paths between clk_smp and clk_core and their delay bound.

The synthesis and layout summaries hand every crossing path they read to
check(), which sorts the paths into the groups below and fails on a group over
its bound, a group with a path missing, a path in no group and a direction
that was not reported.
"""

import re

# Every crossing path is held to one core period by the max-delay constraint
# of syn/lnt_top.sdc and syn/pnr/unit.sdc.in. The link state needs the most:
# the write pointer and the fired toggle take two flops more than the state,
# which keeps their order while the state arrives less than two core periods,
# less the flops' setup and hold window and the clock skew, after them.
CORE_PERIOD_PS = 2500.0

SMP = "clk_smp"
CORE = "clk_core"

# Name, launching clock, capturing clock, start and end register, paths
# expected (one a bit) and the bound in ps
GROUPS = (
    ("link state", SMP, CORE, r"u_fifo\.smp_state_q", r"u_fifo\.u_smp_state_sync\.chain_q\[0\]",
     2, CORE_PERIOD_PS),
    ("write pointer", SMP, CORE, r"u_fifo\.wptr(_gray)?_q", r"u_fifo\.u_wptr_sync\.chain_q\[0\]",
     5, CORE_PERIOD_PS),
    ("fired toggle", SMP, CORE, r"u_tmark\.fired_q", r"u_tmark\.u_fired_sync\.chain_q\[0\]",
     1, CORE_PERIOD_PS),
    ("arm acknowledge", SMP, CORE, r"u_tmark\.arm_ack_q", r"u_tmark\.u_ack_sync\.chain_q\[0\]",
     1, CORE_PERIOD_PS),
    ("armed status", SMP, CORE, r"u_tmark\.armed_q", r"u_tmark\.u_armed_sync\.chain_q\[0\]",
     1, CORE_PERIOD_PS),
    ("FIFO words", SMP, CORE, r"u_fifo\.u_ram\.g_flops\.array_q\[\d+\]", r"u_fifo\.u_ram\.rd_data",
     18, CORE_PERIOD_PS),
    ("flush request", CORE, SMP, r"u_fifo\.flush_req_q", r"u_fifo\.u_flush_req_sync\.chain_q\[0\]",
     1, CORE_PERIOD_PS),
    ("read pointer", CORE, SMP, r"u_fifo\.rptr(_gray)?_q", r"u_fifo\.u_rptr_sync\.chain_q\[0\]",
     5, CORE_PERIOD_PS),
    ("arm request", CORE, SMP, r"u_tmark\.arm_req_q", r"u_tmark\.u_req_sync\.chain_q\[0\]",
     1, CORE_PERIOD_PS),
    ("mark compare value", CORE, SMP, r"u_tmark\.compare_core_q", r"u_tmark\.compare_q",
     48, CORE_PERIOD_PS),
)


def pin_pattern(register):
    """One bit of the register, or a pin of it, in any instance and with any
    suffix that synthesis gives its cell."""
    return re.compile(r"(.*\.)?" + register + r"(\[\d+\])?[^./\[\]]*(/\w+)?$")


def directions(clocks):
    """Launching and capturing clock pairs that the groups need reported."""
    return sorted({(start, end) for _, start, end, _, _, _, _ in GROUPS
                   if start in clocks and end in clocks})


def check(paths, reported, clocks):
    """Lines for the summary and the faults of the crossing paths.

    paths holds (launching clock, capturing clock, start pin, end pin, delay,
    slack) for the worst path to each endpoint; reported holds the clock pairs
    whose paths were reported, and clocks the clocks of the design.
    """
    faults = []
    lines = []
    needed = directions(clocks)
    for pair in needed:
        if pair not in reported:
            faults.append(f"crossings {pair[0]} -> {pair[1]} not reported")

    compiled = [(name, start_clock, end_clock, pin_pattern(start), pin_pattern(end), count, bound)
                for name, start_clock, end_clock, start, end, count, bound in GROUPS]
    found = {name: [] for name, *_ in GROUPS}
    for start_clock, end_clock, start, end, delay, slack in paths:
        plain_start = start.replace("\\", "")
        plain_end = end.replace("\\", "")
        groups = [name for name, launch, capture, start_re, end_re, _, _ in compiled
                  if launch == start_clock and capture == end_clock
                  and start_re.match(plain_start) and end_re.match(plain_end)]
        if len(groups) != 1:
            faults.append(f"crossing path in {len(groups)} groups: {start} -> {end}")
            continue
        found[groups[0]].append((delay, slack, start, end))

    lines.append("crossing groups (paths found/expected, worst delay and its bound, worst slack, ps):")
    for name, start_clock, end_clock, _, _, count, bound in compiled:
        if (start_clock, end_clock) not in needed:
            continue
        group = found[name]
        if not group:
            faults.append(f"crossing group {name}: no path")
            lines.append(f"  {name:19s} {start_clock} -> {end_clock}  0/{count}")
            continue
        delay = max(path[0] for path in group)
        slack = min(path[1] for path in group)
        worst = max(group, key=lambda path: path[0])
        lines.append(f"  {name:19s} {start_clock} -> {end_clock}  {len(group)}/{count}, "
                     f"delay {delay:.1f} of {bound:.0f}, slack {slack:.1f}, "
                     f"{worst[2]} -> {worst[3]}")
        if len(group) != count:
            faults.append(f"crossing group {name}: {len(group)} paths, {count} expected")
        if delay > bound:
            faults.append(f"crossing group {name}: delay {delay:.1f} ps over {bound:.0f} ps")
        if slack < 0:
            faults.append(f"crossing group {name}: slack {slack:.1f} ps")
    return lines, faults
