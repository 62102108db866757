# Ovalle-FRB

Ovalle-FRB is a four-beam real-time fast-radio-burst search engine for the digital backend ASIC of a large radio array. It takes 8-bit filterbank spectra of four beams over AXI4-Stream, normalizes them, removes RFI, decimates them into five time resolutions, dedisperses every beam and resolution with one shared FDMT engine over a banked SRAM state memory, matched-filters every DM trial, clusters the detections, raises a bounded-latency trigger and writes candidate records into a host ring over AXI4. It runs on one 600 MHz clock in ASAP7 and is configured over APB4.

## Block diagram

```
           +--------+   +------------+   +-----+   +--------------+   +-----------+
 s_axis -->| ingest |-->| norm_stats |-->| rfi |-->| norm_requant |-->| decimator |--+
           +--------+   +------------+   +-----+   +--------------+   +-----------+  |
               |   round time queue                                      ^   |  jobs
               +---------------------------------------------------------+   v
  +---------+   +---------+   +------+   +------+   +-----------+       +-----------+
  | trigger |<--| cluster |<--| peak |<--|  mf  |<--| dd_engine |<----->| state_mem |
  +---------+   +---------+   +------+   +------+   +-----------+       | 16 banks  |
    trig_*           |                                                  +-----------+
                     +--> dma --> m_axi (host ring)
  APB4 --> regs: shadow, pending and active configuration, plan banks, counters, irq
```

## Features

- Four beams of 1,024 channels at 16,384 spectra per second, 64-bit AXI4-Stream input through a registered input stage, rounds assembled by sequence number with late, duplicate, wrong-length, gap-fill, lost-beam and resynchronization handling, rounds closed at full-rate pace when the input falls idle so that the pipeline runs on after a source stops, 64-bit sample-clock timestamps.
- Per-channel running mean and variance with seeding and variance floors, z-score through a shared pipelined reciprocal square root, zero-DM subtraction and 4-bit requantization.
- RFI excision: static channel masks, channel clip, spectrum clip against the zero-DM series' own statistics, spectral kurtosis over blocks of up to 16 spectra held in a delay buffer.
- Five resolutions (x1 to x16), each requantized to the base noise level and searched over 1,024 of its own samples.
- Plan-driven integer FDMT with four lanes shared by every beam and resolution, a level FIFO, rings of 2^k or 3 x 2^k words, a hazard scoreboard that also holds a LAG-0 ring read behind an in-flight write of its ring, and per-stream warm-up. The plan compiler corrects the rounding of its children at every merge.
- State memory of 16 single-port banks with an invertible XOR address hash, per-bank write buffers with forwarding and a fixed read delay of 10 cycles. Macro address, data and enables pass through registered copies, one per group of four macros, and read data returns through a registered mux tree. Every SRAM macro of the block is clocked through a clock gate enabled by its own access, so an idle or sleeping macro sees no clock edge.
- Matched filter with ten boxcar widths from 1 to 32, statistics from the value leaving a 31-deep history, held off for BOX_MAX steps after every candidate crossing so that a repeating burst keeps its S/N, per-trial noise seeds and per-width noise factors from the plan compiler. The best width is picked on the ten numerator-by-factor products, and only its product is multiplied by the reciprocal sigma.
- Local maxima over DM that are not below their trial's S/N at the stream's previous step, each carrying the run of adjacent trials within 1/16 of its S/N, friends-of-friends clustering across resolutions, whose delay reach grows with the rounds since a cluster's last member, in which a point whose box starts after a triggered cluster's peak opens a follower cluster with a trigger of its own, a trigger from the cluster peak after a hold, each event reported at its coarsest-resolution member within a quarter of the peak S/N, with the trial taken from the middle of the runs of the estimate and of the points and earlier estimates beside it (and the peak S/N), and 32-byte records written into a host ring with a separate issue pointer, in-order publication and a drain after errors.
- APB4 control with shadowed configuration taken at a round boundary through epoch markers, banked plan and mask windows, 20 saturating counters, eight interrupt sources, per-beam and per-resolution clock gating and SRAM sleep.

## Sizes

All sizes are top-level parameters fixed for the chip (N_CHAN = 1,024, N_DM = 1,024, STREAM_WORDS = 331,776). Every simulation and the formal proofs use the reduced size of the tests (N_CHAN = 64, N_DM = 128, STREAM_WORDS = 6,144) from the same RTL. `make synth` uses the chip size. `make pnr` lays the units out one by one from one configuration and SDC, because the whole block is past the flow's practical size. Units under 40,000 cells are laid out at the test size. Larger units are laid out at a reduced size of their own parameters (`PNR_PARAMS_<unit>` in the Makefile, table below), because detailed routing needs about 0.4 MB per cell at one thread. Each reduced size keeps every pipeline stage and every kind of memory, and the plan compiler fits its plan in the STREAM_WORDS given. The decimator's N_CHAN is raised to 128 so that its sum RAMs are macros as in the chip, and the state memory runs two beams, two lanes, four banks and a four-entry write buffer, because the detailed router's memory follows the core that its macro row needs (doc/implementation.rst, Router memory). ovf_dd_engine and ovf_mf are past the machine's memory even at their smallest legal size, so `make pnr` lays out each module of their hierarchy alone at the unit's layout parameters, with the same configuration and SDC (`SUB_BLOCKS_<unit>` in the Makefile). The glue logic of those two units' own top modules is then not laid out.

The table below gives the layout sizes and the cells after synthesis (`make pnr-synth-<unit>`).

| Unit | Layout parameters | Cells at the test size | Cells at the layout size | Macros |
|---|---|---|---|---|
| ovf_decimator | N_BEAM 4, N_CHAN 128, N_DM 128, STREAM_WORDS 6,144 | 48,248 | 19,958 | 2 |
| ovf_state_mem | N_BEAM 2, N_CHAN 64, N_DM 64, STREAM_WORDS 1,536, SM_LANES 2, SM_BANKS 4, SM_WBUF_DEPTH 4 | 105,381 | 12,665 | 8 |
| ovf_cluster | N_BEAM 2, N_CHAN 64, N_DM 128, STREAM_WORDS 6,144 | 78,446 | 48,805 | 0 |
| ovf_dd_engine | N_BEAM 2, N_CHAN 32, N_DM 64, STREAM_WORDS 1,536 | 200,054 | 93,535 | 16 |
| ovf_mf | N_BEAM 2, N_CHAN 32, N_DM 32, STREAM_WORDS 512 | 368,042 | 143,539 | 24 |
| ovf_mf_tables (module of ovf_mf) | N_BEAM 2, N_CHAN 32, N_DM 512, STREAM_WORDS 512 | | 5,765 | 44 |

The ovf_cluster test-size and ovf_dd_engine figures are from the RTL before the registered slot strobes and the issue window (ovf_cluster's layout-size figure is of this release's RTL, 43,149 before the joining rules and ridge ends), and the test-size figure of ovf_mf from before its S/N change (the layout-size figure is after it, 162,047 before). Smaller sets fail a parameter check of the RTL (ovf_cluster needs N_BEAM of at least 2, ovf_mf N_DM above 24, ovf_rfi N_CHAN of at least 64) or grow the unit, because memories then fall under 4,096 bits and become flop arrays (ovf_dd_engine below N_DM 64). ovf_rfi keeps the test size (45,479 cells), because its spectral-kurtosis and statistics logic is about 33,000 cells at every size. ovf_mf_tables is laid out at N_DM = 512, because at the unit's layout size its tables fall under 4,096 bits and become flops (70,304 cells), while at N_DM = 512 every table is a macro as at the chip size.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, lcov, Icarus Verilog, Python 3.11 with cocotb 2.1.0, pytest, pytest-xdist 3.9.0 and NumPy, and the OpenROAD flow scripts for ASAP7. The test command is `make test`. `.ci/run` installs the Python packages and any missing Debian package (SymbiYosys is not packaged by Debian and must come with the machine), then runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants` on a fresh clone.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the chip size and the test size, waivers in `rtl/lint_waivers.vlt` |
| `make test` | model tests, unit tests and every top-level scenario except the two sensitivity grids, false alarms and host-ring seeds 3 to 6, assertions on, random initial state, fixed seeds, every simulator built with Verilator line, branch and cover-point coverage and each run leaving its data in `build/coverage/data`; the entries run on `TEST_JOBS` pytest-xdist workers (default 4), the top-level entries together on one of them, whose scenarios run as parallel processes from one build (`OVF_TOP_JOBS`) |
| `make test-long` | test_sensitivity_grid (pulses narrow first), test_sensitivity_grid_shuffled (the same pulses in an order shuffled by a fixed seed), test_false_alarm_rate and seeds 3 to 6 of test_host_ring_stress |
| `make elab` | Yosys elaboration, failing on latches other than clock gates, loops, undriven and multiply driven nets |
| `make coverage` | merges the coverage data of the last `make test` and fails below 90% of the RTL's lines or branches, on a missed cover point (exclusions in `dv/coverage/exclusions.txt`), or when the data is missing or its tests failed or did not finish; it runs `make test` first only when no run has left data |
| `make formal` | SymbiYosys proofs of the FIFO, the DMA host ring, the level FIFO, the level hazard scoreboard and the state memory, failing on any result other than a pass |
| `make mutants` | the 30 drawn mutants of `dv/mutants/mutants.tsv` against their unit tests, after each distinct test command has passed on the unmutated tree (the targeted faults of `dv/mutants/targeted.tsv` run the same way with `scripts/run_mutants.py --table dv/mutants/targeted.tsv --all`, outside CI) |
| `make synth` | chip-size synthesis with the stock OpenROAD flow (`TOP` and `FILELIST` select one unit, `SYNTH_HIERARCHICAL=1` keeps the hierarchy) |
| `make pnr` | unit-by-unit layout at the test size, or at the unit's reduced size past 40,000 cells, with ovf_dd_engine and ovf_mf laid out as the modules of their hierarchy (`make pnr-sub-<unit>`), failing when any unit or module fails |
| `make power` | switching activity of test_pulses_full_rate and report_power of each unit, from its clean layout or else its netlist at the test size |
| `make gls` | test-size synthesis of `ovf_top` and the gate-level test from X in Icarus; with `GLS_ARGS=--verilator` Icarus stops after the X check at reset and the whole test runs in Verilator on the same netlist (`make gls-sim` runs on a netlist already built, `make gls-rtl` runs the same test in Verilator on the RTL) |

`make test-long`, `make synth`, `make pnr`, `make power` and `make gls` run outside CI.

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | ports, formats, exact arithmetic, registers, contention outcomes, errors, sensitivity reference |
| doc/microarchitecture.rst | units, internal buses, pipelines, observation points |
| doc/design_review.rst | review findings, fixes and covering tests |
| doc/model.rst | the reference model and plan compiler |
| doc/verification.rst | test plan, speed, coverage, formal proofs and status |
| doc/implementation.rst | constraints, flow settings, sign-off checks, power and gate-level method |
| sw/include/ovf_frb_regs.h | C register header |

## Measured results

Every figure below names the make target or test that measured it. Targets are the requirements' figures. The test size is N_CHAN = 64, N_DM = 128, the chip size N_CHAN = 1,024, N_DM = 1,024. The machine was shared by up to eight jobs during these runs, so wall times other than the CI run are several times those of an idle machine.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| lint at both sizes | clean | clean | `make lint` |
| elaboration | no unintended latch, loop, undriven or multiply driven net | 45 latches, all in clock gates, 0 problems | `make elab` |
| tests | pass | 217 passed and 14 strict expected failures (three top-level scenarios, known issues 2 to 4, eight review-finding model tests, known issue 5, the top-level review scenario of known issue 30, and the two rule scenarios of known issues 33 and 34), 923 s on 8 cores in the CI run, coverage build | `make test` |
| CI run time on 8 cores | about half an hour | 1,571 s, passed: tools 9, lint 30, test 923, elab 9, coverage 10 (merge only), formal 257, mutants 333, each test run once, on a fresh clone with an empty HOME, on a machine shared with two layouts' detailed routing and a `make test-long` run (known issue 21) | `.ci/run` on a fresh clone |
| top-level simulation speed | 50,000 cycles per second (aim) | 19,400 cycles per CPU second at full rate in an earlier release's plain build (4,650 with the runner's defaults), not measured again; `make test` now runs a coverage build, 3% to 35% slower | test_top.test_sim_speed |
| spectra dropped, four beams at full rate, random AW, W and B backpressure | none | none (input stall, late, bad-packet and gap counters zero) | test_top.test_pulses_full_rate |
| host ring under random AW, W and B stalls with software service over APB | every record once in ring order, ring full honoured, at most four outstanding | seeds 1 and 2 pass in `make test`, seeds 3 to 6 in `make test-long` | test_top_host.test_host_ring_stress |
| trigger latency after the spectrum completing the pulse at its widest box | 64 spectra | in the previous release's runs largest 21.7 spectra in test_repeat_pulse, 20.9 in test_pulses_full_rate, 20.8 in test_beams_without_plan, 20.7 in test_dm0_burst_on_pulse, 19.9 in test_beam_sleep_and_wake, 18.9 in test_gaps_and_restart, 18.7 in test_plan_change_in_flight and 17.6 in test_decimation_boundary (one pulse below THRESH.TRIG without a trigger, known issue 3); 20.9 spectra in both grids at full rate, where every trigger came within 19.9 spectra of its cluster's peak and 2 pulses of each grid had no matching trigger (known issue 1), the grids measured again on this release's final tree with the same figures; this release's short scenarios pass the same check | every top-level scenario with pulses; `make test-long` |
| trigger after every S/N at or above THRESH.TRIG at the matched filter (third invariant) | within 64 spectra of the crossing's round | no breach in any short scenario, largest 48.3 spectra in test_repeat_pulse, 45.2 in test_beam_sleep_and_wake and 37.4 in test_beams_without_plan, 34.6 or less in the others, none in test_false_alarm_rate (41.7) or host-ring seeds 3 to 6; missed in both sensitivity grids at full rate, 223 of 31,688 crossings narrow first and 218 of 30,550 shuffled without a trigger within 64 spectra, the latest 76.9 spectra after its crossing (known issue 8) | every top-level scenario but test_sim_speed, in `make test` |
| sensitivity, 38 pulses over DM, width and phase | mean at least 0.90 of the float64 optimum, none below 0.75 | narrow first: mean 0.920, lowest 0.777, none below 0.75, 2 pulses outside one trial or one sample and without a matching trigger; shuffled: mean 0.914, lowest 0.792, none below 0.75, 2 off and without a matching trigger (known issue 1) | test_top_detect.test_sensitivity_grid and test_sensitivity_grid_shuffled (`make test-long`) |
| ratio to the exact-template matched filter (information, not a target) |  | mean 0.881 narrow first, 0.872 shuffled | test_top_detect.test_sensitivity_grid |
| false events on pure noise | within a factor of two of about 100 expected | 137 against 100 at a threshold of 3.692 (28, 36 and 73 against 19, 29 and 52 by DM range, each within a factor of two); every one of 168 triggers within 20.3 spectra of its cluster's peak; no crossing of THRESH.TRIG without its trigger | test_top_detect.test_false_alarm_rate (`make test-long`) |
| DM within one trial and time within one sample at the reported resolution | every pulse | missed in four short scenarios: 2 of 16 pulses in test_pulses_full_rate, 2 of 8 in test_repeat_pulse, 7 of 23 in test_one_record_per_pulse and 2 of 4 in test_wide_pulse_position (known issues 2, 4, 33 and 34); every pulse within the bound in test_dm0_burst_on_pulse, test_gaps_and_restart, test_decimation_boundary, test_dma_ring_and_errors, test_beam_sleep_and_wake and test_plan_change_in_flight, which now judges three pulses after its plan swap | every top-level scenario with pulses |
| trials equal to the model | every warm trial | equal in every scenario run | test_engine; top-level observation point |
| plan path-delay error, largest and mean | reduce from 1.35 samples | 0.99 and 0.28 samples at the test size, 1.49 and 0.35 at the chip size | dv/model/tests/test_plan.py |
| engine load from the compiled plan | within a round | 26,046 of 36,621 cycles (71%) at the chip size, 1,757 of 2,289 (77%) at the test size | plan compiler (doc/model.rst) |
| coverage of the RTL | 90% of lines and of branches, every cover point hit | 99.3% of lines (3,744 of 3,772), 94.4% of branches (12,279 of 13,006), 15 of 15 cover points, 20 exclusions with reasons, from the data of the `make test` run | `make coverage` after `make test` |
| formal proofs | pass, depth stated | 17 tasks pass: FIFO (4 depths), DMA ring and drop count, level FIFO count, the state memory's flow (2 lanes), bank and return slots (4 lanes), each unbounded at read delay 10, the same three state-memory tasks at the layout's 2 lanes and write buffers of 4, and the matched filter's table bank select, unbounded at two sizes with a reach cover; level FIFO order and the issue stage's hazard scoreboard with its hold of LAG-0 ring reads bounded at 8 cycles (257 s in CI, 256 s of it the issue stage) | `make formal` |
| mutants | every mutant killed or proved equivalent | 27 killed, 1 proved equivalent by eqy, 2 waived with reasons (dv/mutants/waivers.tsv), every row's test first passing on the unmutated tree, 333 s | `make mutants` |
| targeted faults in logic added after the mutant draw (information, outside the drawn 30) |  | 25 rows run together on this release's final tree: 24 killed, among them T13 to T26, written in this release for the register stages, decode, RAM stages and macro clock gates of the previous one, with T19, T22 and T25 killed by unit checks added for them; T27 survives, equivalent at the ports by argument with the argument's rule asserted in ovf_mf_chk (known issue 25) | `scripts/run_mutants.py --table dv/mutants/targeted.tsv --all` |
| unit timing at 1,667 ps, slow corner, chip size | no negative slack | every unit meets, tightest ovf_mf with 26 ps flat (328 ps with its hierarchy kept) and ovf_state_mem with 46 ps (table below); ovf_cluster and ovf_dd_engine measured again on this release's final RTL with the port drive and load, ovf_ingest on its final RTL with the previous SDC | `make synth TOP=<unit> FILELIST=<its file list>` |
| whole-chip synthesis | no negative slack | met with the hierarchy kept, on the previous release's final RTL (not run again on this release's, whose changed units ovf_ingest, ovf_dd_engine and ovf_cluster meet in their own syntheses, known issue 10): 967,297 cells with 3,835 macros, 11,861,864 um^2, worst slack +34.95 ps, TNS 0, minimum period 1,632.05 ps, worst path from u_dd_engine/g_lane[1].u_lane/wb_valid to u_dd_engine/ev_err_pend[8] over 34 cells, 1 h 23 min (peak 6.3 GB); flat, for information only (known issue 10): 956,078 cells, worst slack -197.58 ps inside ovf_ingest's time accumulator, TNS -174,431 ps, minimum period 1,864.58 ps | `make synth SYNTH_HIERARCHICAL=1`, `make synth` |
| layout at the test size, or at a reduced size past 40,000 cells | every unit routed, clean | with the port drive and load of this release, ovf_trigger, ovf_peak, ovf_regs, ovf_norm_requant, ovf_norm_stats and ovf_dma and the modules ovf_dd_seq, ovf_dd_lane, ovf_dd_issue (on this release's RTL), ovf_mf_box and ovf_mf_snr are clean at WC and BC with 0 DRC and no slew or capacitance violation; the other five units and seven modules were last laid out with the old SDC, which timed every input with an ideal edge and every output with no load, so they are not signed off against the present constraints, and of those layouts ovf_rfi missed BC hold and ovf_mf_ram, ovf_mf_tables and ovf_state_mem were clean only through global routing (table below, known issue 11) | `make pnr-<unit>` |
| power, WC, activity of test_pulses_full_rate from 0 to 2,700.5 us | reported | 174.674 mW for the 13 units at the test size, ovf_peak from its clean layout and the other units from their netlists before placement (table below); ovf_peak 18.310 to 3.562 mW and ovf_dma 18.323 to 2.188 mW with the macro clocks gated (netlists), and ovf_peak 4.147 mW on its layout; at the chip size an estimated 764 mW, of which 56 mW of macro clocks against 6.19 W without the gates (doc/implementation.rst, Power) | `make power` (`make power-activity`, `make power-<unit>`, `make power-summary`) |
| gate-level test from X | control outputs known after reset, one top-level test on the netlist | not run on this release's RTL; passed on the test-size netlist of the previous release's final RTL (1,004,099 cells with 272 macros, synthesis 1 h 8 min). Started from X in Icarus, every control output (trig_valid, irq, pready, pslverr, s_axis_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready) was known from the first cycle of reset. The whole test then passed in Verilator on the two-state form of the same netlist: register reads and errors, 2,250 plan writes, commit, 116 rounds of spectra at 1,200 cycles a round with one pulse (delay 20, width 2, S/N 20), 250,177 ns of simulated time (about 150,000 cycles) in 783 s. 336 warm trial blocks at the engine's output, the trigger (beam 0, x1, trial 82, width 2) and its record equal the model's, in the same cycles as on the RTL, and 11 counters equal the model's (CNT_JOBS 116, CNT_POINTS 67, CNT_PLAN_ERR 0). Runs before this release left every clock gate of the netlist unconnected in simulation (known issue 13) | `make gls` (synthesis), `make gls-sim GLS_ARGS=--verilator`; on the RTL `make gls-rtl` (150,074 cycles in 13 s) |
| macro memory at the chip size | reported | 278.4 Mbit in 3,809 fakeram macros, of which 3,321 fakeram7_2048x39 | `make synth` |

Unit synthesis at the chip size gave the following (`make synth TOP=<unit> FILELIST=<its file list>`, before placement, slow corner, data pins only, macros included in the area). ovf_cluster and ovf_dd_engine were synthesized on this release's final RTL with the port drive and load of the SDC, ovf_ingest on its final RTL with the previous SDC, ovf_decimator and ovf_mf on the previous release's final RTL, ovf_regs (before an access without a setup phase got its second wait state), ovf_norm_stats and ovf_rfi on this release's RTL before those last changes, and the other units on RTL whose logic equals the previous release's (ovf_peak's before its box-width decode moved into an include file). With the hierarchy kept (`SYNTH_HIERARCHICAL=1`, previous release's RTL), ovf_ingest has 530 ps, ovf_norm_stats 351 ps, ovf_rfi 108 ps, ovf_decimator 421 ps (20,840 cells), ovf_mf 328 ps (315,349 cells) and ovf_cluster 231 ps (68,490 cells). Flat, ovf_mf's worst path now runs inside the squarer of its statistics (26 ps over 33 cells), the path that the flat whole-chip run of the previous release also reported, and the clusterer's from a registered view copy to the merge stage's estimate register (237 ps over 30 cells, 319 ps before the link reach and the estimate's own run ends). With the hierarchy kept, the clusterer's worst path still starts at a registered view copy (231 ps over 30 cells, against -63.52 ps before the copies). The worst paths are now the epoch input into the seeding count of ovf_norm_stats, a stage inside the RFI stage's reciprocal square root (flat) and the write-window valid into the spectral-kurtosis RAM's macro pins (hierarchical). In ovf_dd_engine the issue queue's worst register path has 368 ps of slack over 24 gates (157 ps over 30 gates before its head window), and the unit's worst path (93 ps, 117 ps before the hold of LAG-0 ring reads) runs from the state memory's read data into a lane's write-back value. In ovf_cluster no select or strobe decoded from the state drives the slots any more; the widest nets left are the beam view and the emission select read from the slots (235 to 313 loads). ovf_mf picks its best width on ten numerator-by-factor products and multiplies once by the reciprocal sigma, which took it from 347,021 cells (123 ps) to 328,579 (136 ps) and from 94 to 78 multiplier slices at the test size. Its previous worst path (113 ps), from the factor tables' copy select, one flop that drove the copy multiplexers of all ten widths, to width 0's first partial-product register, is gone with one registered select per width. ovf_peak holds the previous step's S/N of every stream and trial in two RAMs (10 macros at the chip size), and its window grew from 17 to 25 trials for the run of 12 trials on each side (4,728 cells and 427 ps before). ovf_cluster grew from 55,283 cells (286 ps) for the joining rules and the ridge ends of each slot, and from 65,926 to 69,346 for the link reach and the estimate's own run ends. ovf_ingest's worst path (409 ps, 535 ps before the idle close on the same SDC) runs from the epoch input into the emitter's time multiplier. The other wide operators of the datapath were reviewed for the same kind of saving (doc/implementation.rst, Wide operators). Narrower products, folded squarers, a table-assisted reciprocal square root and a region check formed at plan write would keep the specified arithmetic and save about 9,200 cells at the chip size, 2,760 of them in ovf_norm_stats. None of them was made in this release.

| Unit | Cells | Area (um^2) | Macros | Worst slack (ps) |
|---|---|---|---|---|
| ovf_ingest | 9,785 | 4,049 | 8 | 409 |
| ovf_norm_stats | 23,624 | 16,652 | 4 | 94 |
| ovf_norm_requant | 10,519 | 4,100 | 8 | 281 |
| ovf_rfi | 41,846 | 71,423 | 25 | 222 |
| ovf_decimator | 20,995 | 9,670 | 2 | 277 |
| ovf_dd_engine | 92,150 | 140,915 | 96 | 93 |
| ovf_state_mem | 331,805 | 10,990,266 | 3,264 | 46 |
| ovf_mf | 328,618 | 570,245 | 408 | 26 |
| ovf_peak | 5,779 | 34,393 | 10 | 389 |
| ovf_cluster | 69,346 | 11,690 | 0 | 237 |
| ovf_trigger | 432 | 64 | 0 | 887 |
| ovf_dma | 8,123 | 1,875 | 10 | 374 |
| ovf_regs | 9,274 | 1,288 | 0 | 563 |

Layout gave the following (`make pnr-<unit>`, 1,667 ps, slack in ps, cell counts after layout, or after synthesis where the layout did not finish), at the test size or at the unit's layout size of the table in the section on sizes. Each row gives the best attempt and the release whose run it is, and the last column its state. A row whose state says with drive and load was laid out in this release with the present SDC, which drives every input but the clock from a BUFx2_ASAP7_75t_R and loads every output with 4 fF (implementation document, section Constraints). Those runs shared the machine with up to three other layouts and six simulation jobs, at a load of 2 to 11 on eight cores, and each peak is that of the run's largest process. Every other row was laid out with the old SDC, which timed every input with an ideal edge and every output with no load, so it does not show that the unit meets the present constraints (known issue 11). Those runs shared the machine with whole-chip and unit syntheses, up to four layouts and up to six simulation jobs, at a load of 2 to 26.

| Unit | Size | Cells | Cell area (um^2) | WC setup / hold | BC setup / hold | DRC | State |
|---|---|---|---|---|---|---|---|
| ovf_trigger | test | 790 | 86 | 718.2 / 25.5 | 932.5 / 38.3 | 0 | clean with drive and load (this release, no slew or capacitance violation, 4.9 min in all, 0.92 GB at one thread) |
| ovf_regs | test | 11,419 | 1,433 | 412.5 / 40.4 | 757.5 / 27.3 | 0 | clean with drive and load (this release, no slew or capacitance violation, 46.2 min in all, 3.46 GB at one thread) |
| ovf_norm_requant | test | 16,018 | 2,337 | 235.9 / 47.7 | 517.8 / 32.0 | 0 | clean with drive and load (this release, no slew or capacitance violation, 53.6 min in all, run as the flow to global routing and then `make pnr-ovf_norm_requant`, detailed routing 41.7 min and 5.30 GB at one thread) |
| ovf_norm_stats | test | 23,427 | 3,984 | 13.6 / 54.5 | 354.5 / 20.6 | 0 | clean with drive and load (this release, worst WC path from the input port ing_epoch into the seeding count, and 44.7 ps on the port-to-port path from ing_epoch to ing_ready; no slew or capacitance violation; 31.2 min in all, detailed routing 23.0 min and 8.70 GB at two threads); with the old SDC it had 65.4 ps of WC setup slack |
| ovf_ingest | test | 27,195 | 4,146 | 210.4 / 71.4 | 470.0 / 26.8 | 0 | clean with the old SDC (release before the previous one, third attempt, 11.7 GB) |
| ovf_peak | test | 6,400 | 4,409 with 10 macros | 168.1 / 58.4 | 407.8 / 14.8 | 0 | clean with drive and load (this release, with its ten macro clock gates resized to ICGx4 by the flow; no slew or capacitance violation; 24.7 min in all, 4.50 GB at two threads); with the old SDC it had 170.1 ps of WC setup slack |
| ovf_decimator | layout | 21,845 | 3,849 with 2 macros | 118.6 / 58.5 | 657.6 / 17.9 | 0 | clean with the old SDC (this release, fourth attempt, on this release's RTL with its skid buffers and split; 1,394 hold buffers after clock tree synthesis; detailed routing 31.5 min and 7.4 GB at two threads, after a first run on one thread ran out of a 6 GB limit at 75% of its first pass) |
| ovf_dma | test | 10,861 | 2,239 | 264.1 / 45.5 | 690.3 / 17.2 | 0 | clean with drive and load (this release, with the full hold-buffer allowance of its configuration, 2,247 hold buffers after layout; no slew or capacitance violation; 37.4 min in all, run as the flow to global routing and then `make pnr-ovf_dma`, detailed routing 29.7 min and 3.50 GB at one thread) |
| ovf_state_mem | layout | 13,555 after global routing |  | 276.5 / 30.8 after global routing | 435.7 / 20.1 after global routing |  | with the old SDC, fourth attempt, at a smaller layout size of two beams and 8 macros on a compact core: clean at both corners through global routing, then detailed routing ran out of a 5 GB limit at about 21% of its first pass on one thread (4.95 GB at 20%); the router's memory follows the core area (doc/implementation.rst, Router memory); the previous size of 16 macros was clean through global routing with 67.3 ps of WC setup on this release's RTL and ran out at 15% under the same limit; a run on two threads was stopped at its start to free memory for the other layouts |
| ovf_rfi | test | 46,607 | 10,080 with 10 macros | 89.6 / 46.7 | 380.5 / -39.7 | 0 | miss with the old SDC after two attempts (this release, whole unit): the second routed with no DRC, slew or capacitance violation and met setup at both corners, but eight outputs (rfi_epoch, rfi_chan, nst_ready and others) missed hold at BC by up to 39.7 ps (TNS -718.4 ps) against the 380 ps port latency of the gated-macro units; the same routed layout re-timed at a port latency of 300 ps meets setup and hold at both corners (BC hold 18.3 ps), and 300 ps is now the unit's setting, not yet run through the flow; through global routing 31.6 min at four threads, detailed routing 34.5 min at four threads with a peak of 16.3 GB; the first attempt, at the default 60 ps, missed setup by 104 ps on nst_ready after clock tree synthesis with 3,624 hold buffers and was stopped |
| ovf_cluster | layout | 55,842 | 8,241 | 27.5 / 57.8 | 682.0 / 24.9 | 0 | clean with the old SDC (this release, first attempt, whole unit; 5,631 hold buffers after clock tree synthesis; no slew or capacitance violation; through global routing 40.4 min at three threads, detailed routing 1 h 6 min at four threads with a peak of 19.4 GB, 1 h 23 min from global routing to the end) |
| ovf_dd_engine | sub-blocks | 93,535 whole |  |  |  |  | laid out as the modules of its hierarchy (`make pnr-sub-ovf_dd_engine`); every module clean, ovf_dd_seq and ovf_dd_lane with the drive and load and the others with the old SDC; the unit's own top module (about 9% of its cells, from the modules' syntheses) stays outside layout |
| ovf_dd_seq (module) | layout | 3,600 | 470 | 21.9 / 23.1 | 336.1 / 26.3 | 0 | clean with drive and load (this release, no slew or capacitance violation, 16.0 min, 1.54 GB at one thread); with the old SDC it had 18.7 ps of WC setup slack |
| ovf_dd_lane (module, four instances) | layout | 2,479 | 393 | 358.3 / 21.9 | 746.6 / 19.8 | 0 | clean with drive and load (this release, no slew or capacitance violation, 14.8 min, 1.32 GB at one thread) |
| ovf_dd_jobbuf (module) | layout | 11,859 | 1,883 | 300.7 / 51.5 | 722.3 / 37.3 | 0 | clean with the old SDC (this release, first attempt, 50.7 min, detailed routing 38.7 min and 4.48 GB at one thread) |
| ovf_dd_plan (module) | layout | 4,506 | 6,057 with 16 macros | 32.3 / 131.7 | 326.9 / 27.5 | 0 | clean with the old SDC (this release, second attempt, with the 380 ps port latency of the gated-macro modules, a hold margin of 70 ps and the full hold-buffer allowance, 1,713 hold buffers, 21.8 min, 4.54 GB at two threads); the first attempt routed clean but missed BC hold by 26.1 ps on 163 outputs |
| ovf_dd_trial_out (module) | layout | 20,885 | 2,818 | 183.8 / 65.5 | 479.7 / 39.6 | 0 | clean with the old SDC (this release, first attempt, resumed from the global routing of the previous release's tree, whose engine RTL and flow settings equal this release's; detailed routing 1 h 2 min and 6.53 GB at one thread) |
| ovf_dd_bank_fifo (module) | layout | 17,349 | 2,395 | 42.0 / 60.9 | 349.9 / 41.0 | 0 | clean with the old SDC (this release, first attempt; 34.2 min in all, detailed routing 32.9 min and 6.08 GB at two threads) |
| ovf_dd_issue (module) | layout | 23,195 | 2,748 | 22.0 / 51.1 | 325.1 / 27.2 | 0 | clean with drive and load (this release's RTL with the hold of LAG-0 ring reads, first attempt, with LVT cells beside RVT for this module; no slew or capacitance violation; 43.6 min in all, 7.45 GB at two threads); with the old SDC and the previous RTL it had 26.3 ps of WC setup slack |
| ovf_mf | sub-blocks | 143,539 whole |  |  |  |  | laid out as the modules of its hierarchy (`make pnr-sub-ovf_mf`), ovf_mf_tables at its own size; ovf_mf_box and ovf_mf_snr clean with the drive and load, ovf_mf_stats clean with the old SDC, ovf_mf_ram and ovf_mf_tables as in their rows; the unit's own top module (about 10% of its cells, from the modules' syntheses) stays outside layout |
| ovf_mf_stats (module) | layout | 14,630 | 2,212 | 17.7 / 49.2 | 587.5 / 18.2 | 0 | clean with the old SDC (this release, 1 h 47 min, 4.86 GB at one thread) |
| ovf_mf_box (module) | layout | 2,796 | 412 | 274.9 / 29.9 | 702.6 / 21.6 | 0 | clean with drive and load (this release, no slew or capacitance violation, 11.1 min, 1.33 GB at one thread) |
| ovf_mf_snr (module) | layout | 28,101 | 3,980 | 86.8 / 50.8 | 600.4 / 19.6 | 0 | clean with drive and load (this release, with LVT cells beside RVT for this module, 2,409 LVT cells after layout; worst WC path still from the input port sn_factors into width 6's first multiplier stage; no slew or capacitance violation; 43.0 min in all, detailed routing 25.7 min and 8.46 GB at two threads); with the old SDC it had 15.9 ps of WC setup slack |
| ovf_mf_ram (module) | layout | 23,833 after global routing | 11,934 with 24 macros | 536.7 / 39.2 after global routing | 624.0 / 18.1 after global routing |  | with the old SDC, second attempt, with the 380 ps port latency of the gated-macro modules: clean through global routing, then the router ran out of a 7 GB limit just past 10% of its first pass on one thread; the first attempt stopped in clock tree synthesis out of hold buffers at the default 60 ps |
| ovf_mf_tables (module) | layout at N_DM 512 | 11,159 after global routing | 16,575 with 44 macros | 448.9 / 31.9 after global routing | 601.4 / 20.2 after global routing |  | with the old SDC, second attempt, with the 380 ps port latency: clean through global routing, then the router ran out of a 7.5 GB limit after 20% of its first pass on one thread; a third run on two threads reached 90% of the first pass at 8.75 GB and was stopped to free memory for the other layouts; the first attempt stopped in clock tree synthesis |

The router's peak memory was measured against its thread count on ovf_regs (9,263 cells), with the flow's detailed routing alone at NUM_CORES = 1, 2, 4 and 8 from one global-routing result: 3.55, 3.85, 4.34 (stopped in its second pass) and 5.47 GB, or 0.38 to 0.59 MB per cell (doc/implementation.rst, Router memory). ovf_mf_stats (13,696 cells) peaked at 4.86 GB on one thread in this release, 0.35 MB per cell. ovf_rfi (45,236 cells) and ovf_cluster (48,805 cells at its layout size) were therefore estimated at about 17 and 19 GB, and their detailed routing peaked at 16.3 and 19.4 GB on four threads in this release, with the machine to themselves. Both are laid out whole on four threads (`PNR_CORES_<unit>` in the Makefile) rather than as sub-blocks, because their own top modules hold 45% of ovf_rfi's cells with 9 of its 10 macros and 28% of ovf_cluster's (doc/implementation.rst, the comparison of each unit with its modules).

Power at the slow corner is given below for every unit (`make power`), from the dump of test_pulses_full_rate from 0 to 2,700.5 us on this release's RTL (`make power-activity`, 473 s of simulation and 14.8 min with the build, largest process 0.76 GB). ovf_peak is measured on its clean layout at the test size, with routed parasitics and its clock tree (`make power-ovf_peak` with `POWER_PNR_HOME` at that layout). Every other row comes from the unit's netlist synthesized at the test size (`make power-synth-<unit>`), before placement, with pin loads only and an ideal clock, so its switching power is low and it has no clock tree power. Those rows were measured on an earlier run of the same dump, whose macro clock edges equal this one's. The drivers column gives the share of cell outputs and input ports that take their activity from the dump, the rest being propagated by report_power, and the flops column the share of flops annotated. Every SRAM macro is clocked through a clock gate enabled by its own access, so a macro's clock power follows its traffic.

| Unit | Source | Internal (mW) | Switching (mW) | Leakage (mW) | Total (mW) | Macros' share | Drivers from the dump | Flops from the dump |
|---|---|---|---|---|---|---|---|---|
| ovf_ingest | netlist | 3.041 | 0.009 | 0.064 | 3.115 | 0% | 22% | 100% |
| ovf_norm_stats | netlist | 2.345 | 0.215 | 0.309 | 2.869 | 21.6% | 14% | 100% |
| ovf_norm_requant | netlist | 1.484 | 0.040 | 0.039 | 1.562 | 0% | 17% | 100% |
| ovf_rfi | netlist | 3.783 | 0.046 | 1.391 | 5.220 | 31.8% | 15% | 100% |
| ovf_decimator | netlist | 5.827 | 0.251 | 0.130 | 6.208 | 0% | 20% | 100% |
| ovf_dd_engine | netlist | 36.740 | 4.864 | 4.593 | 46.197 | 30.6% | 19% | 100% |
| ovf_state_mem | netlist | 13.239 | 1.232 | 8.422 | 22.893 | 62.5% | 13% | 100% |
| ovf_mf | netlist | 55.043 | 2.337 | 19.550 | 76.929 | 30.8% | 25% | 98% |
| ovf_peak | layout | 2.502 | 0.340 | 1.305 | 4.147 | 65.0% | 23% | 100% |
| ovf_cluster | netlist | 2.130 | 0.021 | 0.176 | 2.328 | 0% | 22% | 100% |
| ovf_trigger | netlist | 0.060 | 0.000 | 0.001 | 0.061 | 0% | 57% | 100% |
| ovf_dma | netlist | 0.878 | 0.000 | 1.310 | 2.188 | 58.9% | 27% | 100% |
| ovf_regs | netlist | 0.938 | 0.000 | 0.018 | 0.957 | 0% | 25% | 100% |
| the block at the test size | | 128.010 | 9.355 | 37.308 | 174.674 | 33.5% | | |

On its clean layout ovf_peak takes 4.147 mW, of which 2.696 mW in its macros and 0.627 mW in its clock tree, against 3.516 mW on the netlist of the same synthesis, so its cells take 1.77 times the netlist's power. ovf_cluster's clean layout at its layout size (two beams) takes 4.202 mW against 2.002 mW on its netlist (2.10 times), 2.245 mW of it in the clock tree, and is not in the table, which is at the test size (`make power-ovf_cluster`, on that layout and on its netlist).

The macro clock gates were measured on ovf_peak and ovf_dma against the same dump, with netlists of the RTL before and after the gates. ovf_peak went from 18.310 to 3.562 mW and ovf_dma from 18.323 to 2.188 mW, because their ten macros each had drawn 1.61 mW of clock power whatever their traffic. In the dump the block's 272 macros at the test size see 14.4 clock edges per cycle, 5.3% of the edges of a free clock. At the chip size the 3,835 macros would draw about 6.19 W of clock power without the gates, and about 56 mW with them, from the access rates of the dump (doc/implementation.rst, Macro clocks). The block's chip-size total is estimated there at about 764 mW: about 214 mW in cells, scaled from each unit's test-size figure by its cell counts and doubled for wires and the clock tree where the figure comes from a netlist, 494 mW of macro leakage and 56 mW of macro clocks. Earlier releases measured the units with a clean layout on their layouts, which gave their cells 1.4 to 2.0 times the power of the netlists here.

The state memory uses 36% of its macro bits, because 14-bit words sit in fakeram7_2048x39 macros, and the flow's macro set forces this. Of the nine ASAP7 fakeram7 macros only the 2048x39 is deep. The 64-word and 256-word macros that waste fewer bits would need 103,680 or 25,920 instances instead of 3,264, each with its halo. Packing two words into one row would make every write a read-modify-write, because the macros have no write mask. A 2048x14 macro at the platform's 0.042 um^2 per bit would take 1,204 um^2 instead of 3,354 um^2, saving 7.0 of the 11.0 mm^2 of state-memory macros (64%). The fakeram Liberty files give every macro the same 128.9 uW of leakage whatever its size, so the model puts the state memory at 420.7 mW in either case. A real array, whose leakage follows its bit count, would save the same 64%.

## Known issues

Each line gives an issue and its reason. Top-level scenarios that fail on a detection target are marked strict expected failures in `dv/tests/top/test_top.py` and `dv/tests/top/test_top_rules.py`, and the review finding of known issue 30 in `dv/tests/top/test_top_review.py`, so that they stay in the suite without failing CI, and a scenario that starts to pass fails CI until its mark and its line here are removed. The mark of each short scenario excuses only its listed target misses, which are checked after every other check, so any other failed check, a crash, an assertion or the cycle watchdog still fails it. The marks of the two sensitivity grids excuse in the same way only their listed targets (known issues 1 and 8). A mark excuses a listed target whatever the number of pulses or crossings that miss it. The scenario figures below come from a run of every short top-level scenario on this release's RTL (`python3 -m pytest dv/tests/top -m "not long"`), whose records, triggers and trials equal the model's.

1. The sensitivity grids miss on this release's RTL (`make test-long` on the final tree, 874 s for the whole target with three scenarios at a time, 5 passed and the two grids strict expected failures, with the figures below unchanged from the previous release) through the estimate alone. They now send one round every 2,289 cycles, which is full rate at the test size, and CNT_STALL stays at zero. Earlier releases sent one every 1,800 cycles, above full rate, so the engine held the input back after about 200 rounds (CNT_STALL above 4.3 million) and their latency figures were counted from rounds sent late. The detection figures are the same at both rates. Narrow first, the mean is 0.920 and the lowest 0.777, with no pulse below 0.75, but 2 of 38 pulses are reported outside one trial or one sample and so have no matching trigger. Shuffled, the mean is 0.914 and the lowest 0.792, with no pulse below 0.75 and 2 off. Every pulse's trigger came within 20.9 spectra of the spectrum that completes it, and both grids also break the third invariant (known issue 8). No pulse is merged into an earlier pulse's cluster any more (follower clusters). Each grid's mark excuses only the pulses reported off in DM or time, with their missing triggers, and the crossings of known issue 8 whose trigger equals the model's but comes more than 64 spectra after them. A low mean or lowest ratio, a pulse reported in place without its trigger, any difference from the model in jobs, crossings, triggers, records or counters, a stalled input, a trigger more than 64 spectra after its cluster's peak, the watchdog or a dead simulator fails `make test-long`.
2. test_pulses_full_rate: two of 16 pulses are reported 1.15 and 1.20 trials off in DM at x4 (the second also one sample early), and their triggers match no pulse. The first is a low-DM width-12 pulse whose x1 and x2 points were within one trial but whose x4 member is the estimate; the second is an estimate one step early on a diagonal ridge. No spectrum is dropped.
3. test_decimation_boundary: the second width-48 and width-96 pulses reach only 0.66 and 0.52 of the float64 optimum (the others 0.77 to 1.03), and the second width-96 pulse, at S/N 7.9 below THRESH.TRIG, has no trigger. Wide low-DM pulses lose this to three roundings that zero-DM subtraction does not cancel (doc/verification.rst, Loss attribution). A second rounding-error carry, built and measured in the previous release, raised these pulses to 0.84 to 1.01 on the RTL and the narrow-first grid to a mean of 0.971 with no pulse off on the model, but was not taken, because test_beam_sleep_and_wake, which passes, then reports a width-12 pulse 1.28 trials and 2 samples off on a ridge flat within 1%. With it the width-48 pulse's leading edge also needs TRIG_HOLD 20. This release built the carry again in the requantizer, the decimator, the model and the plan compiler, with the RTL equal to the model in every crossing, trigger and record. test_decimation_boundary then passed (0.84 to 1.01 of the optimum, every pulse triggered), but test_dm0_burst_on_pulse (one pulse 1.64 trials off) and test_beam_sleep_and_wake (one pulse 1.28 trials and 2 samples off), which pass without it, failed under every estimate rule tried (known issue 29), so the carry is again not in this release.
4. test_repeat_pulse: both width-16 pulses are reported 2 and 3 trials off in DM and 3 samples early at x1, the only resolution the scenario enables. Their S/N ridge runs diagonally over trials and rounds and is flat within noise, so noise picks the estimate's step, and the ridge ends span only one sample around it (review finding ER-2, partly fixed). The pulses of a pair end 96 spectra apart.
5. The review of the estimate and clustering rules left findings open, each listed in doc/design_review.rst: ER-2 (a diagonal ridge still moves the trial by 2 with the peak in its first or last round), ER-6 and R-7 (a cluster that links two events reports one event's position with the other's S/N), ER-7 (a passed-over coarser member is forgotten when the peak rises), R-2 (two maxima of one step within 1/32 merge their runs and report a trial between them), R-3 (a weak second burst whose trial's best box still holds a bright first burst joins the triggered cluster and gets no trigger), R-4 (a burst with a long scattering tail can give a follower with a second trigger and record), R-5 (peaks that keep rising within TRIG_HOLD restart the hold, so the trigger latency has no bound, which breaks the third invariant for such bursts), R-6 (S/N saturated at 65535 over more than 13 trials reports a trial biased low and can split one pulse into two records), R-8 and R-11 (wording of the merged peak's tie and of an early close). ER-2, ER-6 and ER-7 have strict expected-failure model tests; R-2, R-3, R-5 and R-6 have them in dv/model/tests/test_rule_review.py.
6. Where a plan's trials are closer than one sample of delay (the 31-sample plan of the shorter scenarios), the accuracy check takes one sample of delay as the trial, because no plan resolves DM more finely than its sample.
7. SEED and FACTOR leave out the decimator's rounding, so the block reports the S/N of low-DM boxes at x2 and coarser about 6% high (14% for the wide boundary pulses); the carry of issue 3 counted it. During its warm-up of 2^NORM_CTRL.SHIFT spectra after a blank the normalizer does not clip, so RFI in that time enters its statistics in full. A wide low-DM pulse has two S/N peaks after zero-DM subtraction, at its leading and trailing edges, and TRIG_HOLD = 16 is shorter than the gap between them, so the trigger can report the leading edge.
8. Every top-level scenario now checks the third invariant at the matched filter's output (doc/verification.rst): the cluster that the model assigns to each S/N at or above THRESH.TRIG must raise its trigger within 64 spectra of the crossing's round. Every short scenario passes it with no breach in `make test`, the largest latency from a crossing to its trigger being 48.3 spectra (test_repeat_pulse). Both sensitivity grids break it (`make test-long`, at full rate): 223 of 31,688 crossings narrow first and 218 of 30,550 shuffled get their cluster's trigger later than 64 spectra after the crossing, up to 76.9 spectra, because the hold counts from the peak, and a wide or bright pulse crosses THRESH.TRIG long before its peak (R-5). The grids' marks excuse these late triggers, and only where the trigger equals the model's, so `make test-long` does not fail on them. The crossing hold of known issue 29 gave no breach in the same grids (largest 44.3 spectra).
9. The top level simulates at 19,400 cycles per CPU second (an earlier release, plain build), short of the 50,000 aim. `make test` builds with coverage, which simulates 3% to 35% slower and needs about 2.8 times the memory per build, so test_sim_speed in `make test` reports less than the plain build.
10. The whole chip meets 1,667 ps before placement with its hierarchy kept, which is the block's sign-off figure before layout, and misses it flat, which is reported for information. Both runs were made on the previous release's final RTL and were not repeated on this release's, because the hierarchical run takes about 1 h 25 min. The units that changed (ovf_ingest, ovf_dd_engine, ovf_cluster) meet in their own chip-size syntheses with 409, 93 and 237 ps of slack. With the hierarchy kept (`make synth SYNTH_HIERARCHICAL=1`, 1 h 23 min, of which 1 h 8 min in Yosys and ABC) the worst slack is +34.95 ps with no failing endpoint, on a path inside ovf_dd_engine from a lane's write-back valid to the error event register (34 cells). The previous release's failing group, from the clusterer's beam view into the estimate and ridge-end registers of ovf_cluster_merge (-16.26 ps, 144 endpoints), meets with the eight registered copies of the view.

    The flat run (`make synth`, 1 h 8 min) gives -197.58 ps, TNS -174,431 ps and a minimum period of 1,864.58 ps, with its worst path inside ovf_ingest's time accumulator (em_time to nx_time, 35 cells), which has 524 ps of slack in ovf_ingest's own synthesis. ABC maps the flat top as one network with one delay budget and recovers area on every path that is not its critical one, up to that budget, and OpenSTA then times those paths later than ABC estimated. On the previous release's netlists the ovf_mf path from the reciprocal square root to the sigma multiplier arrived at 1,258 ps over 28 cells in ovf_mf's own synthesis and at 1,938 ps over 41 weaker cells in the flat chip, and a copy of ovf_ingest with one single-stage 32 by 32 multiplier beside it dropped ovf_ingest's worst slack from +172 to -184 ps on paths the multiplier does not touch. The flat figure therefore follows the mapping more than the RTL. The RTL groups of the previous release's flat run (the stream input, the APB address decode, the RFI spectrum limit, the normalizer's reciprocal square root, ovf_mf's factor select and output FIFO) were put behind registers in this release, and its worst slack moved from -663.04 ps to -197.58 ps while its TNS grew from -73,603 ps to -174,431 ps. The failing endpoints of this run were not grouped by unit.
11. `make pnr` does not pass. The SDC now drives every input but the clock from a BUFx2_ASAP7_75t_R and loads every output with 4 fF (implementation document, section Constraints), and only layouts made with it time the ports as the sign-off rules require. In this release ovf_trigger, ovf_peak, ovf_regs, ovf_norm_requant, ovf_norm_stats and ovf_dma, and the modules ovf_dd_seq, ovf_dd_lane, ovf_dd_issue, ovf_mf_box and ovf_mf_snr, were laid out with the drive and load, each at its first attempt, and each is clean at WC and BC with no DRC, slew or capacitance violation (`make pnr-<unit>`). ovf_mf_snr keeps 86.8 ps of WC setup slack on its input path from sn_factors into width 6's first multiplier stage, against 15.9 ps with the old SDC, ovf_norm_stats keeps 13.6 ps on its input path from ing_epoch into the seeding count (65.4 ps with the old SDC), ovf_dd_seq keeps 21.9 ps, and ovf_dd_issue, on its final RTL with the hold of LAG-0 ring reads, 22.0 ps. The other units and modules were not laid out again and keep their rows of the old SDC, which do not hold the present constraints. ovf_ingest and ovf_cluster, whose RTL changed in this release, were not laid out again, because their RTL landed too late in the session for a layout to finish (ovf_ingest needed 11.7 GB and ovf_cluster 1 h 23 min from global routing with the machine to itself), so their rows are of the previous RTL and the old SDC. ovf_rfi and ovf_cluster each need the machine nearly to itself (16.3 and 19.4 GB). ovf_decimator, ovf_state_mem and the modules ovf_dd_jobbuf, ovf_dd_plan, ovf_dd_bank_fifo, ovf_dd_trial_out, ovf_mf_stats, ovf_mf_ram and ovf_mf_tables have no finished layout with the drive and load, for lack of time and of memory beside the simulations sharing the machine. The layout figure stays a miss, with the best figure of each unit in the table above.

    With the old SDC, the rows of earlier releases were clean at WC and BC for ovf_dma, ovf_trigger, ovf_regs, ovf_norm_requant, ovf_norm_stats and ovf_ingest, and the rows of this release were clean for ovf_cluster, ovf_peak and ovf_decimator, for every module of ovf_dd_engine and for three of ovf_mf's five modules. ovf_dd_issue was clean at its second attempt, with LVT cells beside RVT for its port-to-port path from lf_total to lf_pop, which the SDC charges with both port delays while in the engine it runs from register to register through the level FIFO. ovf_mf_snr was clean at its second attempt, with LVT cells beside RVT, after its first attempt missed WC setup by 19.7 ps on the input port sn_factors into width 7's first multiplier stage, whose 500 ps port budget leaves the multiplier too little of the cycle when the module is laid out alone. ovf_mf_ram and ovf_mf_tables stopped in clock tree synthesis at their first attempts and were clean through global routing at their second, with the 380 ps port latency, and their routers ran out of 7 and 7.5 GB limits in the first pass (a third run of ovf_mf_tables on two threads reached 90% of its first pass at 8.75 GB and was stopped to free memory). The detailed router keeps every finished worker of a batch until the batch is written back, so its memory follows the core area as well as the cells, and units whose cores macros fill need more than their cells suggest (implementation document, section Router memory). ovf_state_mem's fourth attempt, at two beams and 8 macros on a compact core, was clean at both corners through global routing and its router ran out of a 5 GB limit at about 21% of its first pass on one thread (a run on two threads was stopped at its start to free memory for the other layouts), so its best figure stays clean through global routing. Its port latency of 600 ps was chosen for the tree of 16 macros, and the two-beam tree reaches its sinks 355 to 446 ps (WC) and 196 to 274 ps (BC) from the port, so that value no longer stands for a neighbour on a tree like this one. ovf_decimator was clean on this release's RTL at its fourth attempt, with its router on two threads (7.4 GB), after a run on one thread had run out of a 6 GB limit. ovf_cluster and ovf_rfi were laid out whole, each with the machine to itself and its router on four threads (19.4 and 16.3 GB). ovf_cluster was clean at its first attempt. ovf_rfi was a miss after two attempts: at the default port latency of 60 ps its output nst_ready missed setup by 104 ps after clock tree synthesis, and at the 380 ps of the gated-macro units it routed with no DRC violation and met setup at both corners, but eight outputs missed hold at BC by up to 39.7 ps, because its flop tree, unlike theirs, is not delayed to its gated macros (149 to 215 ps at BC). The same routed layout re-timed at 300 ps meets setup and hold at both corners, and 300 ps is now the unit's setting, which a third run has to confirm (implementation document, section Constraints). Each module is timed against the SDC's port delays, so the paths between modules inside a unit are not timed at layout, and the glue of the split units' own top modules stays outside layout. ovf_mf_stats kept only 17.7 ps of WC setup slack.
12. Power is reported for ovf_peak from its clean layout and for the other units from their netlists at the test size before placement, because no other clean layout at the test size was at hand. That layout of ovf_peak is its run with the old SDC, and its layout with the drive and load has not been measured for power. ovf_cluster's clean layout is at two beams and is given beside the table. The layouts of ovf_decimator and of the split units' modules were not measured. Netlist figures have no wires and no clock tree, so they count the cells' switching and clock power low. The layouts give the cells 1.77 (ovf_peak) and 2.10 (ovf_cluster) times the power of the netlists of the same synthesis, mostly in the clock tree, against the factor of two that the chip-size estimate applies. The chip-size figures are estimates from the test-size dump and the macro and cell counts of `make synth`, not a simulation of the chip. In the dump's window only four records reach the DMA, and none passes its record RAM, so its power is that of a nearly idle host ring. ovf_mf takes 98% of its flops from the dump, and every other unit all of them.
13. The gate-level netlist rewrite of earlier releases read the pins of a cell from the first period of its statement, and every clock gate of the netlist carries an escaped hierarchical name with a period in it, so all 317 clock gates were left unconnected and every gated clock, macro clocks included, was dead in those simulations. Their four rounds reached no macro read, so they passed. The rewrite now reads the pins after the instance name and stops on any pin that a cell does not have, and the longer test of this release found the fault (before the fix the netlist gave 138,352 plan errors and no trial). The Icarus run checks reset only, because Icarus ran about one cycle per second on the netlist and had not finished the plan writes after 71 minutes. Verilator builds the five largest modules as libraries and sees a combinational loop across the wrappers of ovf_dd_engine and ovf_state_mem (eng_sm_rd_valid to sm_rd_stall), which it settles by iterating, because a wrapper hides that sm_rd_stall is a register. The gate-level test runs one resolution on the 31-sample plan at 1,200 cycles a round, so the other four resolutions, the RFI flags and DMA backpressure have not run as gates. The gate-level test was not run on this release's RTL, whose ingest, engine issue stage and clusterer changed, so the idle close and the new link and ridge logic have not run as gates.
14. Before placement the state memory meets 1,667 ps with 46 ps to spare in its own synthesis, on the input path from eng_sm_wr_addr to sm_rd_stall, which now starts at the engine's registered head row. ovf_rfi's buffer and flag RAMs now take their requests from registered copies, one per group of four macros, and return their data through a register stage, so the address net that drove 17 macros with a 1.18 ns slew is gone; no layout has checked the new stage. In ovf_dd_engine the widest nets after chip-size unit synthesis were the row FIFO's read pointer (2,421 loads behind 269 buffers, 10 deep), the issue queue's read pointer (1,327 to 1,678 loads) and the sm_rd_stall input (1,565 loads), before the registered head row; they were not measured again.
15. The decimator's input-to-output path from nrq_epoch through nrq_ready to rtq_ready (68 ps of slack in the previous release) and its combinational dec_time are removed: its inputs enter skid buffers whose readies are flops, and dec_time is read through a flop, so the clusterer takes a point's time one cycle after its tag. The decimator was not synthesized again in this release.
16. The state-memory stall bound is proved at two lanes; at four lanes abc pdr gave no result in 8 minutes, so there the bound is checked only in simulation (`a_stall_bounded`). That the bank proof justifies the slots proof's bank contract is argued in the verification plan, not machine-checked. The level FIFO order and hazard scoreboard proofs are bounded at 8 cycles, and their properties are checked without a bound in simulation.
17. The state memory uses 36% of its macro bits (see above).
18. The XOR hash spreads 2^k strides without conflict, but 3 x 2^k strides on all four lanes stall 11% to 15% of cycles in the state-memory test.
19. The DMA's record FIFO (`ovf_ram_fifo`) moves at most one record every two cycles while records wait in its RAM, because a record costs a RAM write and a read. The AXI side takes one record every four cycles, so only the head drop (one record per cycle, ring full or DMA disabled) can fall behind arrivals; every record is still written or counted as dropped exactly once.
20. The X check of test_reset_release cannot fire in Verilator, which is two-state; the gate-level test in Icarus checks the control outputs from X.
21. `.ci/run` took 1,571 s on this release's tree, within the half-hour aim, on eight cores shared with two layouts' detailed routing and a `make test-long` run. The commits after that run change the README, the documents, a comment in ovf_params.vh and the scenario runner of test_top_input.py, whose six scenarios passed again on the final tree (126 s). Earlier releases took up to 2,159 s on a machine shared with more jobs. It has been timed on eight cores only.
22. The checker of the RAM wrapper (`ovf_sram_sp_chk`) is armed from its second clock edge rather than the first reset, because `ovf_sram_sp` has no reset. Every bench asserts reset before the first edge.
23. Each beam's cluster slots sit behind eight per-slot clock gates inside the beam's gate. The gate-level test runs them on the netlist with its one pulse (67 points, one trigger and one record, equal to the model's), and clock tree synthesis has run on them in ovf_cluster's clean layout of this release, where the tree reaches its sinks 208 to 492 ps from the clock port. That layout keeps the default port latency of 60 ps, so its inputs needed hold buffers (5,631 after clock tree synthesis), and its port timing stands for a neighbour whose tree is shorter than its own. The port paths were not timed against a neighbour on a tree like this one.
24. ovf_peak grew from about 615 to 2,402 cells at the test size for its window and the previous step's S/N, and its window now holds 25 trials (RUN_REACH 12), shifting every trial. The previous-S/N RAMs are not reset; the specification relies on every stream running a blanked step before its first live one.
25. Targeted fault T27 of `dv/mutants/targeted.tsv` (ovf_mf_tables takes the factor bank of its output select one stage early) survives every matched-filter test and test_plan_change_in_flight. It changes nothing at the ports as long as the bank select never changes while a factor or seed read is in flight, which ovf_mf's drain before a new epoch provides, and ovf_mf_chk now asserts that rule (a planted fault that switches the bank mid-flight fires it). `make formal` (job mf_bank) proves that rule without a bound over ovf_mf at its layout size and at the test size, with the data path cut to free values. That the rule leaves the ports unchanged is argued from the RTL, not proved, and eqy on ovf_mf_tables alone cannot prove it, because the bank select is a free input there, so T27 is neither proved equivalent nor waived. The other 24 rows are killed. The RAM wrapper never picks fakeram7_64x256, because ten fakeram7_64x28 macros hold the same 64 words of up to 280 bits in a smaller footprint (1,860 against 1,892 um^2), so no memory of the design uses it. test_sram_macro_64x256 drives its instance in ovf_sram_macro directly, with both macro clock checkers bound. The targeted rows are not run in CI. Their COCOTB_TEST_FILTER matches every test whose name contains it, so a filter can select more than its named test. `xfail_strict = true` in pytest.ini makes every expected-failure mark strict.
26. The follower clusters add records: two more in the narrow-first grid and three in the shuffled one on the model, and a bright burst with a long tail can give a second record (R-4).
27. A wide pulse found at x4 can give several records, breaking one record per event, because LINK_DELAY = 8 base samples spans only two x4 trials while the points of a wide pulse lie 3 to 5 x4 trials apart along its ridge. The link's delay reach now grows with the rounds since a cluster's last member, which merges the later, wider boxes of one pulse at larger trials, and on the model the second width-96 pulse of test_decimation_boundary gives three records instead of four. It was not measured on the RTL, whose accuracy check takes the record that spans the pulse's delay.
28. The macro clock gates sit in the macro mapping of the RAM wrapper, which simulation uses only with `OVF_SRAM_MACROS`. `make test` runs that mapping in the macro cases of test_sram_sp alone, where the macro clock checker is bound. The unit tests of ovf_peak, ovf_norm, ovf_rfi, ovf_state_mem, ovf_dd_engine, ovf_mf, ovf_dma and ovf_ram_fifo passed in that mapping with the checker bound (with `-DOVF_SRAM_MACROS=1`, the macro models and the checker file added through `OVF_EXTRA_BUILD_ARGS` as absolute paths, the checker left out where the bench already lists it), and so did the top-level test_beam_sleep_and_wake, while test_pulses_full_rate failed as in issue 2, with a log equal line for line to that of the flop mapping (same triggers, records and cycles). Those runs are not part of CI. The gate-level test now runs the gated macro clocks on the netlist. Clock tree synthesis has run on them in the layouts of ovf_dd_plan, ovf_mf_ram and ovf_mf_tables, where it balances the flops against the gated macro branches and puts them 387 to 583 ps from the port at WC, so those modules are timed with a port latency of 380 ps, and in the layouts of ovf_peak and ovf_rfi, where it does not delay the flops to the gated macros (ovf_rfi's sinks sit 149 to 337 ps from the port at WC), so ovf_rfi now uses 300 ps (doc/implementation.rst, Constraints). No layout of a unit with gated macros has been taken through the whole chip's clock tree.
29. The clusterer's estimate was redesigned, reviewed and built in this release, and is not in it. Each cluster kept, for every resolution, its best member and a footprint of trials over the runs of the members within 1/32 of that best, reported the coarsest resolution within a quarter of the peak whose members lay beside the peak's in time, and took the trial from the middle of that footprint. The trigger hold counted from the round at which the cluster first reached THRESH.TRIG (TRIG_HOLD 26, a bound of 64 spectra from the crossing), and the S/N was carried unsaturated at 36 bits and saturated only in trig_snr and the record. The RTL equalled the model in every crossing, trigger and record of the short scenarios, with no crossing left without its trigger in time, and an independent review of the rule from the requirements and the specification found fifteen faults, of which three were then fixed in the rule and six in its text, and the model tests written for them found a sixteenth (later triggered records of a wide low-DM pulse). On the model no variant of the rule, with or without the carried rounding of known issue 3, kept every short scenario that passes today passing: without the carry test_gaps_and_restart reported a pulse 5.7 trials off at x2, and with it test_dm0_burst_on_pulse and test_beam_sleep_and_wake missed as in issue 3. The rule also grew ovf_cluster from 66,072 to 288,919 cells at the chip size (+303 ps). R-5 and R-6 therefore stay open (issue 5).
30. The same review found three faults in the rules (FR-8, FR-10 and FR-13 in doc/design_review.rst). FR-10 (no trigger or record when the input stops after a pulse) is fixed by the idle close of the ingest, and FR-13 in the specification. FR-8 is open and shown at the ports by a strict expected failure in `dv/tests/top/test_top_review.py`, whose jobs, triggers and records equal the model's. In test_early_close_in_pulse eight narrow pulses in low-DM lanes fill beam 0's cluster table while a pulse of delay 110 still crosses THRESH.TRIG, so its cluster closes early and triggers at once, and the rest of the pulse opens a second cluster, which gives two triggers 17.2 rounds apart and two records. Every top-level latency check requires CNT_STALL = 0 for its run, and test_stall_counts_only_full_queue shows that the block counts stalls above full rate and no spectrum is dropped.
31. A clock gate in front of a macro drives the macro's clock pin alone, and the ICGx1 that the wrapper instantiates reached 514 ps of slew at nine macro clock pins of ovf_dd_plan's layout against the library's 320 ps limit. The layout flow now resizes every such gate to ICGx4 before clock tree synthesis (doc/implementation.rst, Flow settings), and `make pnr` fails a unit on any maximum slew or capacitance violation. The synthesized netlist and the gate-level test keep ICGx1. The layouts of ovf_peak, ovf_cluster and ovf_rfi with the old SDC, and every layout with the drive and load in the table above, have no slew or capacitance violation (`make pnr-<unit>`). The layouts made before these checks were not checked for slew or capacitance, and of them ovf_dd_plan and ovf_decimator (clean) and ovf_mf_ram, ovf_mf_tables and ovf_state_mem (through global routing) have ICGx1 gates in front of their macros.
32. The state memory is laid out with two beams, two lanes, four banks and write buffers of four entries. `make formal` proves it at those lanes and that depth (the flow, bank and slots tasks of the state_mem_layout job, unbounded), and test_state_mem_layout_size runs the seven memory tests at the full layout parameter set, with a write buffer filling to its four entries. The proofs keep two rows per bank and small widths, because at the layout's RAM depth the wrapper maps to fakeram7_2048x39 macros that the bank proof cannot look into. `make test` runs the layout size in the flop mapping of the RAM wrapper. The macro mapping passed once outside CI with the macro clock checkers bound and with the same figures.
33. test_one_record_per_pulse (strict expected failure for accuracy alone): every isolated pulse now gives exactly one trigger and one record, but 7 of its 23 pulses of widths 5 to 9 at delays 4 to 40 are reported 1.1 to 3.6 trials off in DM, one also 2 samples early, as in known issues 2 and 4.
34. test_wide_pulse_position (strict expected failure for position, accuracy and the third invariant): of four bright 32-sample pulses at trials 105 to 123, two are in place, and two are reported off with one trigger and one record each. The pulse at trial 123 is reported at trial 127 and 3 samples late, because its ridge reaches the top of the trial range, where the point's own trial is kept, and the pulse at trial 108 at trial 104 and 3 samples early on a diagonal ridge (ER-2). Ridge ends are no longer handed on from estimate to estimate, which mends the case of a ridge end carried over from side lobes 30 rounds earlier (test_cluster.cluster_rising_ridge and the model's ridge tests), but not these two. 7,310 of its 21,461 crossings of THRESH.TRIG, all equal to the model, get their trigger later than 64 spectra (up to 122.2), because each pulse crosses THRESH.TRIG at low trials about 80 rounds before it ends and the hold counts from the peak (R-5).
35. The normalizer holds the ingest's output briefly at an epoch change, so a source running ahead of the ingest's pace at a commit can count a few cycles in CNT_STALL although the job queue is not full.
36. The idle close counts owed closes in 9 bits. If closes stayed owed through several idle stretches with the output held throughout, the count could pass IDLE_FILL_MAX, which ovf_ingest_chk asserts against rather than saturating, because saturating would drop closes.
37. When a beam or resolution is enabled again in the middle of an x2 to x16 sample, the first job's samples differ from the model, because the RTL's accumulators are clock gated while the model's are not. That job is blanked, so no output changes, and the specification does not state the samples of a blanked job. The scenario that showed it was aligned to x16 boundaries.
38. The engine tells rings apart by their base, so its hold of a LAG-0 read relies on the rings of a stream not overlapping, which the plan format now states and the plan compiler ensures.
