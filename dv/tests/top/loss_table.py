#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# loss_table.py: S/N loss per approximation, boundary and grid pulses
# ----------------------------------------------------------------------------
"""Print the loss attribution table of the verification plan.

Runs the pulses of test_decimation_boundary and the five weakest pulses of
the sensitivity grid with template scaling through ovfmodel.loss, with each
approximation of the block replaced in turn by its exact counterpart, and
with every stage exact but one. Pass register overrides as NAME=VALUE (for
example NORM_CTRL=0x608) to tabulate another configuration.
"""
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parents[1] / "model", HERE.parents[1] / "bfm"):
    sys.path.insert(0, str(path))

import ovf_detect_scenarios as scenarios                         # noqa: E402
from ovf_top_bench import boundary_scenario, config_for         # noqa: E402
from ovfmodel import loss                                       # noqa: E402

BOUNDARY_RESOLUTIONS = (0, 1, 2)
WEAKEST = 5
MF_STAGES = ("mf_stats", "precision", "box_sigma")


def settings():
    table = {"block": ()}
    table.update({name: (name,) for name in loss.STAGES})
    table["every stage exact"] = loss.STAGES
    for name in loss.STAGES:
        if name not in MF_STAGES:
            table["only " + name] = tuple(s for s in loss.STAGES if s != name)
    table["only matched filter"] = tuple(s for s in loss.STAGES if s not in MF_STAGES)
    return table


def main(argv):
    overrides = {}
    for item in argv:
        name, number = item.split("=")
        overrides[name.lower()] = int(number, 0)
    table = settings()

    plan, pulses, _, data = boundary_scenario()
    config = config_for(plan, resolutions=0x7, **overrides)
    _, boundary = loss.attribute(data, plan, config, pulses, BOUNDARY_RESOLUTIONS, table)
    groups = [("boundary, width 2 and 4", [i for i, p in enumerate(pulses) if p.width < 8]),
              ("boundary, width 48 and 96", [i for i, p in enumerate(pulses) if p.width >= 8])]
    named = [(f"B{i}", pulses[i]) for i in range(len(pulses))]

    grid_plan, grid_pulses, _, grid_data = scenarios.grid_scenario(scaling="template")
    grid_resolutions = scenarios.resolution_list(scenarios.GRID_RESOLUTIONS)
    grid_config = config_for(grid_plan, resolutions=scenarios.GRID_RESOLUTIONS, **overrides)
    _, first = loss.attribute(grid_data, grid_plan, grid_config, grid_pulses, grid_resolutions,
                              {"block": ()})
    weakest = sorted(first["block"], key=first["block"].get)[:WEAKEST]
    _, grid = loss.attribute(grid_data, grid_plan, grid_config, grid_pulses, grid_resolutions,
                             table, weakest)
    named += [(f"G{i}", grid_pulses[i]) for i in weakest]

    print("pulses (beam, delay, width, end):")
    for label, pulse in named:
        print(f"  {label:4s} {pulse.beam} {pulse.dm_delay:6.1f} {pulse.width:5.1f} "
              f"{pulse.t_end:7.2f}")
    header = f"{'setting':22s}" + "".join(f"{label:>6s}" for label, _ in named)
    print(header + "  narrow    wide    grid    mean")
    for setting in table:
        row = [boundary[setting][i] for i in range(len(pulses))]
        row += [grid[setting][i] for i in weakest]
        means = [np.mean([boundary[setting][i] for i in group]) for _, group in groups]
        means.append(np.mean([grid[setting][i] for i in weakest]))
        means.append(np.mean(row))
        print(f"{setting:22s}" + "".join(f"{v:6.2f}" for v in row)
              + "".join(f"{v:8.3f}" for v in means))


if __name__ == "__main__":
    main(sys.argv[1:])
